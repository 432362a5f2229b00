# Sign-off figures of one routed unit, read by syn/orfs/pnr_report.py

set report [open $::env(REPORTS_DIR)/6_tcl_signoff.rpt w]

# Cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $report "tcl_cells $cells"
puts $report "tcl_macros $macros"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "tcl_unrouted $unrouted"

# Setup and hold at each corner
foreach scene $::env(CORNERS) {
  set setup [worst_slack -scene $scene -max]
  puts $report [format "tcl_corner %s setup_wns %.1f setup_tns %.1f setup_worst %.1f hold_worst %.1f" \
    $scene [expr {min($setup, 0.0)}] [total_negative_slack -scene $scene -max] $setup \
    [worst_slack -scene $scene -min]]
}

close $report
