# Every register file macro has its pins on one side edge, so the seven columns stand back to
# back in pairs with their pins facing the channels between them. Slice s of each RAM lies at
# about the same height, because the write buffer and merge queue fill their two columns in
# half steps of 15.12 um and the write queue fills its three columns in steps of 12.96 um.
# Every y is a multiple of 2.16 um, which keeps the macro pins on M4 tracks.
proc wpath_column { ram slices x orient y pitch } {
  foreach slice $slices {
    set name "$ram.g_macro.g_bank\\\[0\\\].g_slice\\\[$slice\\\].g_shallow.u_macro"
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
    set y [expr {$y + $pitch}]
  }
}

# write buffer and merge queue, even slices facing each other
wpath_column u_wbuf {0 2 4 6 8} 6.048 MY 10.80 30.24
wpath_column u_merge_q.u_ram {0 2 4 6 8} 43.416 R0 10.80 30.24

# odd slices facing each other
wpath_column u_merge_q.u_ram {1 3 5 7} 55.782 MY 25.92 30.24
wpath_column u_wbuf {1 3 5 7} 91.152 R0 25.92 30.24

# write queue
wpath_column u_wq.u_ram {0 3 6 9} 103.518 MY 10.80 36.72
wpath_column u_wq.u_ram {1 4 7 10} 133.866 R0 23.76 36.72
wpath_column u_wq.u_ram {2 5 8} 146.232 MY 36.72 36.72
