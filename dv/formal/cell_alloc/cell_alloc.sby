[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tcl_cell_alloc_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_read_buffer.sv tcl_fifo.sv tcl_cell_alloc.sv tcl_cell_alloc_fv.sv
prep -top tcl_cell_alloc_fv

[files]
rtl/tcl_pkg.sv
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
rtl/asap7/tcl_asap7_sram_model.sv
rtl/asap7/tcl_asap7_regfile_model.sv
rtl/common/tcl_read_buffer.sv
rtl/common/tcl_fifo.sv
rtl/reasm/tcl_cell_alloc.sv
dv/formal/cell_alloc/tcl_cell_alloc_fv.sv
