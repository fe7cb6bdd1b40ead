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
  append line [format " setup_%s %.1f hold_%s %.1f" $corner $setup $corner $hold]
  if { $setup < 0 } {
    lappend failures "setup slack at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold slack at $corner"
  }
}

set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [$master isCore] && ![$master isFiller] && ![$master isEndCap] } {
    incr cells
  }
}
append line " cells $cells macros $macros"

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
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pins > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  append line " unrouted $unrouted"
  if { $unrouted > 0 } {
    lappend failures "unrouted nets"
  }
}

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
