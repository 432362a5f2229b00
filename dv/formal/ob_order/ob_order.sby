[tasks]
prove
wrong_ro_bit

[options]
prove: mode prove
prove: depth 1
wrong_ro_bit: mode bmc
wrong_ro_bit: depth 3
wrong_ro_bit: expect fail
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top tcl_ob_order_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tcl_read_buffer.sv tcl_fifo.sv tcl_skid.sv tcl_lzc.sv tcl_rr_arb.sv tcl_wrr_arb.sv tcl_order_queue.sv tcl_np_queue.sv tcl_ob_seq.sv tcl_tx_arb.sv tcl_ob_order.sv tcl_ob_order_fv.sv
prep -top tcl_ob_order_fv

[files]
rtl/tcl_pkg.sv
rtl/tcl_typedef.svh
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
dv/formal/common/tcl_asap7_regfile_model.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/common/tcl_read_buffer.sv
rtl/common/tcl_fifo.sv
rtl/common/tcl_skid.sv
rtl/common/tcl_lzc.sv
rtl/common/tcl_rr_arb.sv
rtl/common/tcl_wrr_arb.sv
rtl/port/tcl_order_queue.sv
rtl/port/tcl_np_queue.sv
rtl/port/tcl_ob_seq.sv
rtl/port/tcl_tx_arb.sv
prove: rtl/port/tcl_ob_order.sv
wrong_ro_bit: $FORMAL_COPIES/wrong_ro_bit/tcl_ob_order.sv
dv/formal/ob_order/tcl_ob_order_fv.sv
