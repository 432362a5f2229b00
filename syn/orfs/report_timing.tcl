# Setup timing of one flow result at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(TCL_ODB) $::env(TCL_SDC)

# Recovery and removal are not timed before placement because the reset tree
# is not buffered yet. They come back with the layout flow.
set ::sta_recovery_removal_checks_enabled 0


# Cells and macros
set block [ord::get_db_block]
set cells 0
set flops 0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros "[$inst getName] [$master getName]"
  } elseif {![$master isFiller]} {
    incr cells
    if {[$master isSequential]} {
      incr flops
    }
  }
}
puts "tcl_cells $cells"
puts "tcl_flops $flops"
puts "tcl_macros [llength $macros]"
foreach macro [lsort $macros] {
  puts "tcl_macro $macro"
}

# Slack summary
report_wns -max -digits 1
report_tns -max -digits 1
set worst [worst_slack -scene WC -max]
set tns [total_negative_slack -scene WC -max]
puts [format "tcl_slack wns %.1f tns %.1f worst %.1f" [expr {min($worst, 0.0)}] $tns $worst]

# Worst endpoints, one line each
set paths [find_timing_paths -scenes WC -path_delay max -group_path_count 400 -endpoint_path_count 1 \
  -sort_by_slack]
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts [format "tcl_endpoint %8.1f %s -> %s" [get_property $path slack] $start $end]
}

# Worst paths in full
report_checks -scenes WC -path_delay max -group_path_count 20 -format full -fields {fanout} -digits 1
