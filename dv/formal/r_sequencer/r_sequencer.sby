[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl -I rtl/reasm --top tcl_r_sequencer_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_r_sequencer.sv tcl_r_sequencer_fv.sv
prep -top tcl_r_sequencer_fv

[files]
rtl/tcl_pkg.sv
rtl/tcl_typedef.svh
rtl/reasm/tcl_reasm_typedef.svh
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
rtl/asap7/tcl_asap7_sram_model.sv
rtl/asap7/tcl_asap7_regfile_model.sv
rtl/reasm/tcl_r_sequencer.sv
dv/formal/r_sequencer/tcl_r_sequencer_fv.sv
