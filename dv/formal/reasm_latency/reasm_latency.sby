[tasks]
bounded
reach
promotion_dropped
queued_beside_release

[options]
bounded: mode bmc
bounded: depth 9
reach: mode cover
reach: depth 9
promotion_dropped: mode bmc
promotion_dropped: depth 9
promotion_dropped: expect fail
queued_beside_release: mode bmc
queued_beside_release: depth 9
queued_beside_release: expect fail
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I rtl/reasm -G Tags=4 --top tcl_reasm_latency_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_fifo.sv tcl_cpl_align.sv tcl_reasm_rmw.sv tcl_reasm_barrier.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_fv_reasm_inputs.sv tcl_reasm_latency_fv.sv
prep -top tcl_reasm_latency_fv

[files]
rtl/tcl_pkg.sv
rtl/tcl_typedef.svh
rtl/reasm/tcl_reasm_typedef.svh
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_fifo.sv
rtl/reasm/tcl_cpl_align.sv
rtl/reasm/tcl_reasm_rmw.sv
~queued_beside_release: rtl/reasm/tcl_reasm_barrier.sv
queued_beside_release: $FORMAL_COPIES/queued_beside_release/tcl_reasm_barrier.sv
rtl/reasm/tcl_reasm_ready.sv
~promotion_dropped: rtl/reasm/tcl_reasm_order.sv
promotion_dropped: $FORMAL_COPIES/promotion_dropped/tcl_reasm_order.sv
dv/formal/common/tcl_fv_reasm_inputs.sv
dv/formal/reasm_latency/tcl_reasm_latency_fv.sv
