# Cells, flops and macros of every instance after generic synthesis
yosys -import

set top tcl_rc_syn
set arguments [list -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top -f rtl/tcl_rc.f \
  syn/tcl_rc_syn.sv]
foreach item $::env(SIZE_PARAMS) {
  lappend arguments -G $item
}
foreach macro $::env(SIZE_MACROS) {
  lappend arguments --blackboxed-module $macro
}
read_slang {*}$arguments
hierarchy -check -top $top

# Ports after the first are the same module
set ::env(DESIGN_NAME) $top
set ::env(TCL_KEEP_UNITS) {}
source syn/orfs/canonicalize.tcl

# Macro of every RAM tile, by the path of the module around it
set report [open $::env(SIZE_MACRO_REPORT) w]
foreach macro $::env(SIZE_MACROS) {
  foreach cell [split [string trim [tee -q -s result.string select -list t:$macro]] "\n"] {
    if {$cell eq ""} {
      continue
    }
    set module [lindex [split $cell /] 0]
    puts $report "tcl_macro [string range $module [expr {[string first \$ $module] + 1}] end] $macro"
  }
}
close $report

synth -top $top -noabc -run :check
opt_clean -purge

# Own counts per module. slang names every module after the path of its
# instance, so the path is the part of the name after the first $.
proc count {selection} {
  return [llength [split [string trim [tee -q -s result.string select -list {*}$selection]] "\n"]]
}
set own [dict create]
foreach module [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
  set pattern =[string map {[ ? ] ?} $module]
  set cells [count [list $pattern/c:* $pattern/t:tcl_* %d $pattern/t:fake* %d]]
  set flops [count [list $pattern/t:\$_*DFF*]]
  set macros [count [list $pattern/t:fake*]]
  if {$module eq $top} {
    set path $top
  } else {
    set path [string range $module [expr {[string first \$ $module] + 1}] end]
  }
  dict set own $path [list [lindex [split $module \$] 0] $cells $flops $macros]
}

# Totals per instance, its own logic and everything below it
set report [open $::env(SIZE_REPORT) w]
foreach path [lsort [dict keys $own]] {
  set total {0 0 0}
  dict for {other counts} $own {
    if {$other eq $path || [string first "$path." $other] == 0} {
      set total [lmap sum $total value [lrange $counts 1 3] {expr {$sum + $value}}]
    }
  }
  puts $report [format "tcl_size %-60s %-20s %8d %8d %4d %8d %8d" $path [lindex [dict get $own $path] 0] \
    {*}$total {*}[lrange [dict get $own $path] 1 2]]
}
close $report
