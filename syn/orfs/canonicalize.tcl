# Share one port module and keep the large units whole for hierarchical synthesis

# slang elaborates every instance into its own module, even when the
# parameters are equal. The ports differ only in their index input, so we
# point every port at the module of port 0 once the bodies are shown to be
# equal. ABC then maps a port once.
proc tcl_modules {} {
  return [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
}

# Generated names carry a design-wide counter and the dump order follows
# them, so a body is compared as its sorted lines with those numbers taken
# out. That still catches any difference in a width, constant or cell.
proc tcl_dump {module {names {}}} {
  set text [tee -q -s result.string dump =[string map {[ ? ] ?} $module]]
  return [lsort [split [regsub -all {\$[0-9]+} [string map $names $text] {$}] "\n"]]
}

set modules [tcl_modules]
set ports [lsort -dictionary [lsearch -all -inline -regexp $modules {^tcl_port\$.*\.gen_port\[[0-9]+\]\.u_port$}]]
if {[llength $ports] < 2} {
  set ports {}
} else {
  set first [lindex $ports 0]
  regexp {^tcl_port\$(.*)\.gen_port\[([0-9]+)\]\.u_port$} $first -> parent first_index
  set parent_module [lsearch -inline -glob $modules "*\$$parent"]
}

foreach port [lrange $ports 1 end] {
  regexp {\.gen_port\[([0-9]+)\]\.u_port$} $port -> index
  set from ".gen_port\[$index\].u_port"
  set to ".gen_port\[$first_index\].u_port"

  # Compare every module below the port with its counterpart in port 0
  set differs ""
  foreach module $modules {
    if {[string first $from $module] < 0} {
      continue
    }
    set counterpart [string map [list $from $to] $module]
    if {[lsearch -exact $modules $counterpart] < 0} {
      set differs $module
      break
    }
    set body [tcl_dump $module [list $from $to]]
    if {[llength $body] < 2 || $body ne [tcl_dump $counterpart]} {
      set differs $module
      break
    }
  }

  if {$differs eq ""} {
    puts "tcl_share $port -> $first"
    chtype -set $first "[string map {[ ? ] ?} $parent_module]/gen_port?$index?.u_port"
  } else {
    puts "tcl_share $port keeps its own module, because $differs differs from port $first_index"
  }
}
hierarchy -top $::env(DESIGN_NAME)

# Units kept whole, each mapped by ABC on its own
foreach unit $::env(TCL_KEEP_UNITS) {
  foreach module [lsearch -all -inline -glob [tcl_modules] "$unit\$*"] {
    puts "tcl_keep $module"
    setattr -mod -set keep_hierarchy 1 =[string map {[ ? ] ?} $module]
  }
}
