# Worst setup slack of the paths the timing chapter follows by name
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(TCL_ODB) $::env(TCL_SDC)
set ::sta_recovery_removal_checks_enabled 0

proc tcl_cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    foreach cell [get_cells -quiet $pattern] {
      lappend cells $cell
    }
  }
  return $cells
}

proc tcl_pins {patterns} {
  set pins {}
  foreach cell [tcl_cells $patterns] {
    foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
      lappend pins $pin
    }
  }
  return $pins
}

# Name, then start, through and end as a kind and its name patterns. An empty
# side is any.
set groups {
  apb_to_counters    {ports apb_*}                     {}                                {cells *u_regs/counter_q*}
  counter_clears     {}                                {}                                {cells *u_regs/counter_q*}
  ready_fifo_pick    {cells *u_cpl_reasm/u_order*}     {}                                {}
  rready_to_id_counts {ports s_axi_rready}             {}                                {cells *u_id_target*count_q*}
  id_count_tables    {}                                {}                                {cells *u_id_target*count_q*}
  rx_ready           {}                                {}                                {ports rx_ready_o*}
  queue_head_barrier {cells {*u_ob_order/*u_queue*mem_q* *u_ob_order/*u_queue*u_buffer*}} {} {}
  peer_decode        {cells *u_rx_parser*}             {cells u_rc.u_p2p_router/*}       {}
}

foreach {name from through to} $groups {
  set arguments [list -path_delay max -group_path_count 1 -endpoint_path_count 1]
  set empty 0
  foreach {side spec} [list -from $from -through $through -to $to] {
    if {$spec eq ""} {
      continue
    }
    lassign $spec kind patterns
    if {$kind eq "ports"} {
      set objects [get_ports -quiet $patterns]
    } elseif {$side eq "-to"} {
      set objects [tcl_pins $patterns]
    } else {
      set objects [tcl_cells $patterns]
    }
    if {[llength $objects] == 0} {
      set empty 1
    }
    lappend arguments $side $objects
  }
  set paths {}
  if {!$empty} {
    set paths [find_timing_paths {*}$arguments]
  }
  if {[llength $paths] == 0} {
    puts "tcl_path $name none"
    continue
  }
  set path [lindex $paths 0]
  puts [format "tcl_path %s %.1f %s -> %s" $name [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  report_checks {*}$arguments -format full -fields {fanout} -digits 1
}
