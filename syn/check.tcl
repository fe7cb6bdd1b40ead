source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(SMIE_CHECK_STAGE)
set unit $::env(DESIGN_NAME)
set failures {}

if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc

  # the reset tree is built at placement, so only data pins are timed here
  set sta_recovery_removal_checks_enabled 0
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
    lappend failures "no extracted parasitics"
  } else {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  }
}

# slack per corner
set line "$unit $stage"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set tns [total_negative_slack -max -corner $corner]
  append line [format " setup_%s %.1f tns_%s %.1f hold_%s %.1f" $corner $setup $corner $tns $corner $hold]
  if { $setup < 0 } {
    lappend failures "setup slack at $corner"
  }
  # hold is repaired after the clock tree is built, so before placement it is only reported
  if { $hold < 0 && $stage != "synth" } {
    lappend failures "hold slack at $corner"
  }
}

set block [ord::get_db_block]
set cells 0
set macros 0
set area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] } {
    continue
  }
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isCore] && ![$master isEndCap] } {
    incr cells
  }
}
append line " cells $cells macros $macros"
append line [format " area %.0f" [expr { $area / double([$block getDbUnitsPerMicron]) ** 2 }]]

if { $stage != "synth" } {
  # router violations
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if { [file exists $drc_file] } {
    set handle [open $drc_file r]
    set violations [regexp -all -line {^\s*violation type:} [read $handle]]
    close $handle
    append line " drc $violations"
    if { $violations > 0 } {
      lappend failures "router drc"
    }
  } else {
    lappend failures "no router drc report"
  }

  # every signal net with two or more pins carries wire
  set routed 0
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pins < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr unrouted
    } else {
      incr routed
    }
  }
  append line " routed $routed unrouted $unrouted"
  if { $unrouted > 0 } {
    lappend failures "unrouted nets"
  }
}

# worst setup path into each unit, by the first u_ instance on the endpoint name
set endpoints [dict create]
set macro_cells [get_cells -quiet -filter "ref_name =~ fake*"]
set macro_pins [get_pins -quiet -of_objects $macro_cells -filter "direction == input"]
foreach pin [concat [all_registers -data_pins] $macro_pins] {
  set name [get_full_name $pin]
  set name [string range $name 0 [expr { [string last / $name] - 1 }]]
  set unit_name top
  if { [string first / $name] > 0 } {
    # stitched design: the instance of smie_top that holds the pin
    set unit_name [string range $name 0 [expr { [string first / $name] - 1 }]]
  } else {
    foreach part [split $name .] {
      if { [string match u_* $part] } {
        set unit_name $part
        break
      }
    }
  }
  dict lappend endpoints $unit_name $pin
}
dict set endpoints ports [all_outputs]

set paths [open $::env(REPORTS_DIR)/smie_paths_$stage.txt w]
foreach unit_name [lsort [dict keys $endpoints]] {
  set path_end [lindex [find_timing_paths -path_delay max -sort_by_slack \
    -corner [lindex $::env(CORNERS) 0] -to [dict get $endpoints $unit_name]] 0]
  if { $path_end == "" } {
    continue
  }
  # data pins only, as the clock tree is part of the path once it is propagated
  set points [get_property $path_end points]
  set text [format "%-24s slack %7.1f pins %3d %s -> %s" $unit_name \
    [expr { [$path_end slack] * 1e12 }] [llength $points] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
  puts "smie-path: $text"
  puts $paths $text
}
close $paths

puts "smie-check: $line"
set report [open $::env(REPORTS_DIR)/smie_check_$stage.txt w]
puts $report $line
if { [llength $failures] > 0 } {
  puts $report "failed: [join $failures {, }]"
  close $report
  puts "smie-check: $unit failed: [join $failures {, }]"
  exit 1
}
close $report
exit 0
