rtl/common/tcl_common_pkg.sv
rtl/common/tcl_lzc.sv
rtl/common/tcl_popcount.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_read_buffer.sv
rtl/common/tcl_prefetch_buffer.sv
rtl/common/tcl_fifo.sv
rtl/common/tcl_skid.sv
rtl/common/tcl_realign.sv
rtl/common/tcl_rr_arb.sv
rtl/common/tcl_wrr_arb.sv
rtl/common/tcl_reset_sync.sv
