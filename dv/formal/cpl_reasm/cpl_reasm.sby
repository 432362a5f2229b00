[tasks]
take
bounded
reach
free_unguarded

[options]
take: mode prove
take: depth 1
bounded: mode bmc
bounded: depth 12
reach: mode cover
reach: depth 12
free_unguarded: mode bmc
free_unguarded: depth 9
free_unguarded: skip 8
free_unguarded: expect fail
timeout 300

[engines]
take: smtbmc bitwuzla
bounded: smtbmc bitwuzla
reach: smtbmc yices
free_unguarded: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I rtl/reasm --top tcl_cpl_reasm_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_fifo.sv tcl_cpl_align.sv tcl_cell_alloc.sv tcl_cell_buffer.sv tcl_reasm_rmw.sv tcl_reasm_barrier.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_r_sequencer.sv tcl_cpl_reasm.sv tcl_fv_reasm_inputs.sv tcl_cpl_reasm_fv.sv
prep -top tcl_cpl_reasm_fv
take: chformal -assert -remove t:$check n:take_with_want %d
free_unguarded: chformal -assert -remove t:$check n:free_only_held %d

[files]
rtl/tcl_pkg.sv
rtl/tcl_typedef.svh
rtl/reasm/tcl_reasm_typedef.svh
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_fifo.sv
rtl/reasm/tcl_cpl_align.sv
rtl/reasm/tcl_cell_alloc.sv
rtl/reasm/tcl_cell_buffer.sv
rtl/reasm/tcl_reasm_rmw.sv
rtl/reasm/tcl_reasm_barrier.sv
rtl/reasm/tcl_reasm_ready.sv
rtl/reasm/tcl_reasm_order.sv
~free_unguarded: rtl/reasm/tcl_r_sequencer.sv
free_unguarded: $FORMAL_COPIES/free_unguarded/tcl_r_sequencer.sv
rtl/reasm/tcl_cpl_reasm.sv
dv/formal/common/tcl_fv_reasm_inputs.sv
dv/formal/cpl_reasm/tcl_cpl_reasm_fv.sv
