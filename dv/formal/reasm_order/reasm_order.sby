[tasks]
bmc
once
cover
next_kept

[options]
bmc: mode bmc
once: mode bmc
next_kept: mode bmc
next_kept: expect fail
cover: mode cover
depth 10
timeout 300

[engines]
bmc: smtbmc bitwuzla
once: smtbmc bitwuzla
next_kept: smtbmc bitwuzla
cover: smtbmc yices

[script]
once: read_slang -D SYNTHESIS -D FORMAL -G Tags=4 --top tcl_reasm_order_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_reasm_order_fv.sv
next_kept: read_slang -D SYNTHESIS -D FORMAL -G Tags=4 --top tcl_reasm_order_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_reasm_order_fv.sv
bmc: read_slang -D SYNTHESIS -D FORMAL --top tcl_reasm_order_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_reasm_order_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -G IdBits=2 --top tcl_reasm_order_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_reasm_ready.sv tcl_reasm_order.sv tcl_reasm_order_fv.sv
prep -top tcl_reasm_order_fv
bmc: chformal -assert -remove n:enter_once_* n:one_push_per_tag %u
once: chformal -assert -remove t:$check n:enter_once_* n:one_push_per_tag %u %d
next_kept: chformal -assert -remove t:$check n:enter_once_* n:one_push_per_tag %u %d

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
~next_kept: rtl/reasm/tcl_reasm_order.sv
next_kept: $FORMAL_COPIES/next_kept/tcl_reasm_order.sv
dv/formal/reasm_order/tcl_reasm_order_fv.sv
