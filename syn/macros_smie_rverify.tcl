# The register file macros have every pin on one side edge, so facing macros side by side leave
# their pins in a channel a few microns wide. Each bank is placed as two stacks of four, back to
# back, with the pins of every stack facing open logic.
set rverify_columns {{40.014 R0} {52.374 MY} {110.010 R0} {122.370 MY}}
set rverify_rows {9.990 42.120 74.250 106.110}

for {set bank 0} {$bank < 2} {incr bank} {
  for {set slice 0} {$slice < 8} {incr slice} {
    lassign [lindex $rverify_columns [expr {2 * $bank + $slice / 4}]] x orient
    set y [lindex $rverify_rows [expr {$slice % 4}]]
    set name "g_bank\\\[$bank\\\].u_rbuf.g_macro.g_bank\\\[0\\\].g_slice\\\[$slice\\\].g_shallow.u_macro"
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
  }
}
