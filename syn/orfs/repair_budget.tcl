# Buffer budget of timing repair, sourced before clock tree synthesis and global routing

# Hold repair of a unit delays every input bit that goes straight into a flop, which in the
# error log takes more buffers than the resizer's default limit of 20% of the instances.
# The flow has no setting for the limit, so we raise it on every repair_timing call.
if {[info procs tcl_repair_timing_stock] eq ""} {
  rename repair_timing tcl_repair_timing_stock
  proc repair_timing {args} {
    tcl_repair_timing_stock -max_buffer_percent 40 {*}$args
  }
}
