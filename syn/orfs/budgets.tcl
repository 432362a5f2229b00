# Port budgets of the unit layouts from the whole-block synthesis, run by OpenSTA

# Whole block, setup at WC and hold at BC
foreach lib $::env(TCL_LIBS) {
  read_liberty -max $lib
}
foreach lib $::env(TCL_LIBS_MIN) {
  read_liberty -min $lib
}
read_verilog $::env(TCL_NETLIST)
link_design tcl_rc_syn
set_operating_conditions -analysis_type bc_wc
set ::env(DESIGN_NAME) tcl_rc_syn
read_sdc $::env(TCL_SDC)
set ::sta_recovery_removal_checks_enabled 0

set period [get_property [get_clocks clk_i] period]
set wire $::env(TCL_BUDGET_WIRE)
set floor $::env(TCL_BUDGET_FLOOR)
set io_max [expr {0.3 * $period}]
set reset_default [expr {($period + $wire) / 2.0}]

# Laid-out units: name, modules and the ports of the layout top
set units {}
foreach spec $::env(TCL_BUDGET_UNITS) {
  lassign [split $spec :] unit modules
  set top [file join $::env(TCL_ROOT) syn units tcl_${unit}_syn.sv]
  set text [read [set file [open $top]]]
  close $file
  set ports {}
  foreach {- direction name} [regexp -all -inline -line {^\s*(input|output)\s.*?(\w+)\s*,?\s*$} $text] {
    dict set ports $name $direction
  }
  dict set units $unit modules [split $modules ,]
  dict set units $unit ports $ports
}

# Hierarchical instances of the block, from the top and one level into each port
proc tcl_children {path} {
  set pattern [expr {$path eq "" ? "*" : "[string map {[ \\[ ] \\]} $path]/*"}]
  set children {}
  foreach cell [get_cells -quiet $pattern] {
    if {[get_property $cell is_hierarchical]} {
      lappend children $cell
    }
  }
  return $children
}

set module_instances {}
set queue [tcl_children ""]
while {[llength $queue] > 0} {
  set cell [lindex $queue 0]
  set queue [lrange $queue 1 end]
  set module [lindex [split [get_property $cell ref_name] $] 0]
  dict lappend module_instances $module $cell
  if {$module eq "tcl_port"} {
    lappend queue {*}[tcl_children [get_full_name $cell]]
  }
}

# One region per laid-out unit instance, named by the unit and the instance above it, so
# that the two modules of a unit within one port share their region
set regions {}
set missing {}
dict for {unit spec} $units {
  foreach module [dict get $spec modules] {
    if {![dict exists $module_instances $module]} {
      lappend missing "$unit ($module)"
      continue
    }
    foreach cell [dict get $module_instances $module] {
      set path [get_full_name $cell]
      set parent [expr {[string first / $path] < 0 ? "" : [string range $path 0 [string last / $path]-1]}]
      dict lappend regions "$unit@$parent" $cell
    }
  }
}
if {[llength $missing] > 0} {
  puts "tcl_budget_error no instance of [join $missing {, }] in the netlist, whose synthesis must keep them whole (TCL_KEEP_UNITS)"
}

set prefixes {}
dict for {region cells} $regions {
  foreach cell $cells {
    lappend prefixes [list "[get_full_name $cell]/" $region]
  }
}
set prefixes [lsort -decreasing -command {apply {{x y} {
  expr {[string length [lindex $x 0]] - [string length [lindex $y 0]]}
}}} $prefixes]

proc tcl_region {name} {
  foreach entry $::prefixes {
    if {[string first [lindex $entry 0] $name] == 0} {
      return [lindex $entry 1]
    }
  }
  return ""
}

proc tcl_finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Leaf pins and block ports of a net, with their regions. A net whose driver is on no
# timed path (the reset, before placement) is left empty, which spares the regions and
# wires of its many loads.
set nets {}
proc tcl_net {pin} {
  set net [$pin net]
  if {$net eq "NULL"} {
    return {}
  }
  set key [get_full_name $net]
  if {[dict exists $::nets $key]} {
    return [dict get $::nets $key]
  }
  set pins {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set leaf [$iterator next]
    if {[$leaf is_top_level_port] || [$leaf is_leaf]} {
      lappend pins $leaf
    }
  }
  $iterator finish

  set timed 1
  foreach leaf $pins {
    if {[$leaf is_driver] && ![$leaf is_top_level_port]} {
      set timed [expr {[tcl_finite [get_property $leaf slack_max_rise]] ||
        [tcl_finite [get_property $leaf slack_max_fall]]}]
    }
  }
  set leaves {}
  if {$timed} {
    foreach leaf $pins {
      if {[$leaf is_top_level_port]} {
        lappend leaves [list $leaf port [$leaf is_driver]]
      } else {
        lappend leaves [list $leaf [tcl_region [get_full_name $leaf]] [$leaf is_driver]]
      }
    }
  }
  dict set ::nets $key $leaves
  return $leaves
}

# Boundary pins of every region, then the wire allowance on every edge that
# crosses from one region to another, block ports left out
set boundary {}
dict for {region cells} $regions {
  set unit [lindex [split $region @] 0]
  set ports [dict get $units $unit ports]
  foreach cell $cells {
    foreach pin [get_pins -of_objects $cell] {
      set name [string range [get_full_name $pin] [string length [get_full_name $cell]]+1 end]
      regexp {^([^\[]+)} $name -> base
      if {$base eq "clk_i" || ![dict exists $ports $base]} {
        continue
      }
      lappend boundary [list $region $name [get_property $pin direction] [tcl_net $pin]]
    }
  }
}

set assigned 0
dict for {key leaves} $nets {
  set driver {}
  foreach leaf $leaves {
    if {[lindex $leaf 2]} {
      set driver $leaf
    }
  }
  if {$driver eq "" || [lindex $driver 1] eq "port"} {
    continue
  }
  foreach leaf $leaves {
    lassign $leaf pin region is_driver
    if {!$is_driver && $region ne "port" && $region ne [lindex $driver 1]} {
      set_assigned_delay -net -from [lindex $driver 0] -to $pin -max $wire
      set_assigned_delay -net -from [lindex $driver 0] -to $pin -min 0
      incr assigned
    }
  }
}
puts "tcl_budget_wires $assigned"

# Worst arrival at a driver, the latest at WC (max) or the earliest at BC (min)
proc tcl_arrival {pin side} {
  set worst ""
  foreach rf {rise fall} {
    set value [get_property $pin arrival_${side}_$rf]
    if {[tcl_finite $value] &&
        ($worst eq "" || ($side eq "max" ? $value > $worst : $value < $worst))} {
      set worst $value
    }
  }
  return $worst
}

# Worst delay from a load to its capturing flops at WC (max), or the least hold margin that
# the load leaves to the arrival at its pin at BC (min), which is the minimum output delay of
# the driving side
proc tcl_downstream {pin side} {
  set worst ""
  foreach rf {rise fall} {
    set arrival [get_property $pin arrival_${side}_$rf]
    set slack [get_property $pin slack_${side}_$rf]
    if {[tcl_finite $arrival] && [tcl_finite $slack]} {
      set value [expr {$side eq "max" ? $::period - $arrival - $slack : $slack - $arrival}]
      if {$worst eq "" || ($side eq "max" ? $value > $worst : $value < $worst)} {
        set worst $value
      }
    }
  }
  return $worst
}

# Budget of each boundary pin. The input delay at the receiving side stands for the logic
# before the pin and its wire, stretched to the period, and the output delay at the driving
# side for the wire and the logic after it.
set budgets {}
set details {}
set failing {}
foreach entry $boundary {
  lassign $entry region name direction leaves
  set unit [lindex [split $region @] 0]
  set driver {}
  set near {}
  set far {}
  foreach leaf $leaves {
    lassign $leaf pin leaf_region is_driver
    if {$is_driver} {
      set driver $leaf
    } elseif {$leaf_region eq $region} {
      lappend near $pin
    } else {
      lappend far $leaf
    }
  }

  # A pin on no timed path carries no path across the boundary in the whole block, so it
  # takes the allowance alone. The reset meets only recovery checks, which are not timed
  # before placement, and it takes half of the period and allowance at either side.
  set kind default
  set value [expr {$name eq "rst_ni" ? $reset_default : $wire}]
  set arrival ""
  set downstream ""
  set minimum ""
  if {$direction eq "input"} {
    # A unit of two modules whose top leaves a join between them at its pins (the link-down
    # report of containment into the error log) sees that path as a pin; it crosses no
    # boundary, so the pin takes the allowance alone
    if {$driver ne "" && [lindex $driver 1] eq $region} {
      puts "tcl_budget_internal $region $name is driven from inside its own unit"
      set driver ""
    }
    if {$driver ne "" && [lindex $driver 1] eq "port"} {
      set kind port
      set value $io_max
    } elseif {$driver ne ""} {
      set arrival [tcl_arrival [lindex $driver 0] max]
      set minimum [tcl_arrival [lindex $driver 0] min]
      foreach pin $near {
        set delay [tcl_downstream $pin max]
        if {$delay ne "" && ($downstream eq "" || $delay > $downstream)} {
          set downstream $delay
        }
      }
    }
  } else {
    if {$driver ne "" && [lindex $driver 1] ne $region} {
      puts "tcl_budget_error $region $name is driven from outside its own unit"
      continue
    }
    if {$driver ne ""} {
      set arrival [tcl_arrival [lindex $driver 0] max]
    }
    set port_load 0
    foreach leaf $far {
      if {[lindex $leaf 1] eq "port"} {
        set port_load 1
        continue
      }
      set delay [tcl_downstream [lindex $leaf 0] max]
      if {$delay ne "" && ($downstream eq "" || $delay > $downstream)} {
        set downstream $delay
      }
      set margin [tcl_downstream [lindex $leaf 0] min]
      if {$margin ne "" && ($minimum eq "" || $margin < $minimum)} {
        set minimum $margin
      }
    }
    if {$port_load} {
      set kind port
      set value $io_max
      if {$minimum eq "" || $minimum > 0} {
        set minimum 0
      }
    }
  }
  if {$minimum eq ""} {
    set minimum 0
  }

  # The driving side's share is what its logic took in the block, stretched to the period,
  # and likewise the receiving side's. A side below the floor takes the difference from
  # the other side's share, as far as that stays above its own floor.
  if {$arrival ne "" && $downstream ne ""} {
    set total [expr {$arrival + $wire + $downstream}]
    set scale [expr {$period / $total}]
    set drive_share [expr {$arrival * $scale}]
    set receive_share [expr {$downstream * $scale}]
    set tight [expr {$drive_share + $receive_share < 2 * $floor}]
    if {!$tight && $drive_share < $floor} {
      set receive_share [expr {$receive_share - ($floor - $drive_share)}]
      set drive_share $floor
    } elseif {!$tight && $receive_share < $floor} {
      set drive_share [expr {$drive_share - ($floor - $receive_share)}]
      set receive_share $floor
    }
    set scaled [expr {$period - ($direction eq "input" ? $receive_share : $drive_share)}]
    if {$kind ne "port" || $scaled > $value} {
      set kind derived
      set value $scaled
    }
    if {$total > $period || $tight} {
      lappend failing [list $unit $region $name $total [expr {$tight ? "floors" : "period"}]]
    }
  } else {
    set total ""
  }

  dict set details [list $region $name] [list $value $minimum $kind $arrival $downstream $total]

  # The worst instance of a unit sets its budget, the latest maximum and the earliest minimum
  set key [list $unit $direction $name]
  if {![dict exists $budgets $key]} {
    dict set budgets $key [list $value $minimum $kind $region $arrival $downstream $total]
  } else {
    set previous [dict get $budgets $key]
    if {[lindex $previous 0] < $value} {
      set previous [list $value [lindex $previous 1] $kind $region $arrival $downstream $total]
    }
    if {$minimum < [lindex $previous 1]} {
      lset previous 1 $minimum
    }
    dict set budgets $key $previous
  }
}

# Budget files and the summary
dict for {unit spec} $units {
  if {[lsearch -glob $missing "$unit *"] >= 0} {
    continue
  }
  set found {}
  foreach key [dict keys $budgets [list $unit *]] {
    regexp {^([^\[]+)} [lindex $key 2] -> base
    dict set found $base 1
  }
  # A port that synthesis removed from every instance is one that the block leaves
  # unconnected, so all of its bits take the default
  set absent {}
  foreach port [dict keys [dict get $spec ports]] {
    if {$port ne "clk_i" && ![dict exists $found $port]} {
      lappend absent $port
    }
  }

  set path [file join $::env(TCL_BUDGET_DIR) ${unit}_$::env(TCL_BUDGET_VARIANT).sdc]
  set file [open $path.tmp w]
  puts $file "# Generated by syn/orfs/budgets.tcl (make budgets) from the $::env(TCL_BUDGET_VARIANT) synthesis of tcl_rc_syn at commit $::env(TCL_BUDGET_COMMIT)"
  puts $file [format "# Period %.1f ps, wire allowance %.1f ps, floor %.1f ps, block ports %.1f ps, reset %.1f ps" \
    $period $wire $floor $io_max $reset_default]
  puts $file "# Each port: maximum delay at WC, minimum delay at BC"
  set counts {derived 0 port 0 default 0}
  set worst {}
  foreach direction {input output} {
    puts $file "set tcl_budget_$direction {"
    foreach key [lsort -dictionary [dict keys $budgets [list $unit $direction *]]] {
      lassign [dict get $budgets $key] value minimum kind region arrival downstream total
      dict incr counts $kind
      puts $file [format "  {%s} {%.1f %.1f}" [lindex $key 2] $value $minimum]
      if {$total ne "" && ($worst eq "" || $total > [lindex $worst 0])} {
        set worst [list $total [lindex $key 2] $region $arrival $downstream]
      }
    }
    foreach port $absent {
      if {[dict get $spec ports $port] eq $direction} {
        puts $file [format "  {%s} {%.1f 0.0}" $port $wire]
      }
    }
    puts $file "}"
  }
  close $file
  file rename -force $path.tmp $path
  set line [format "tcl_budget_unit %s derived %d port %d default %d absent %d" $unit \
    [dict get $counts derived] [dict get $counts port] [dict get $counts default] [llength $absent]]
  if {$worst ne ""} {
    lassign $worst total name region arrival downstream
    append line [format " worst %s %s arrival %.1f downstream %.1f total %.1f" \
      $name $region $arrival $downstream $total]
  }
  puts $line
}

# Every pin whose paths miss the period with the wire allowance counted, or leave too little
# for both floors
foreach entry [lsort -real -decreasing -index 3 $failing] {
  lassign $entry unit region name total reason
  puts [format "tcl_budget_failing %s %s %s total %.1f %s" $unit $region $name $total $reason]
}

# Boundary pins asked for by name, with their figures
dict for {key detail} $details {
  lassign $key region name
  foreach pattern $::env(TCL_BUDGET_SHOW) {
    if {[string match $pattern "[lindex [split $region @] 0]/$name"]} {
      lassign $detail value minimum kind arrival downstream total
      puts "tcl_budget_pin $region $name $kind [format "%.1f %.1f" $value $minimum] arrival $arrival downstream $downstream total $total"
    }
  }
}

if {[llength $missing] > 0} {
  exit 1
}
