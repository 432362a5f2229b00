[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 10
timeout 300

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top tcl_reasm_order_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_reasm_order_fv.sv
prep -top tcl_reasm_order_fv

[files]
rtl/tcl_pkg.sv
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
rtl/asap7/tcl_asap7_sram_model.sv
rtl/asap7/tcl_asap7_regfile_model.sv
rtl/reasm/tcl_reasm_ready.sv
rtl/reasm/tcl_reasm_order.sv
dv/formal/reasm_order/tcl_reasm_order_fv.sv
