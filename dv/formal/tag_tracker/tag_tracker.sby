[options]
mode prove
depth 5
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top tcl_tag_tracker_fv tcl_pkg.sv tcl_common_pkg.sv tcl_ram_1r1w.sv tcl_ram_sp.sv tcl_sram_macro.sv tcl_regfile_macro.sv tcl_asap7_sram_model.sv tcl_asap7_regfile_model.sv tcl_read_buffer.sv tcl_fifo.sv tcl_tag_free_list.sv tcl_timer_wheel.sv tcl_tag_tracker.sv tcl_tag_tracker_fv.sv
prep -top tcl_tag_tracker_fv

[files]
rtl/tcl_pkg.sv
rtl/tcl_typedef.svh
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
rtl/asap7/tcl_asap7_sram_model.sv
rtl/asap7/tcl_asap7_regfile_model.sv
rtl/common/tcl_read_buffer.sv
rtl/common/tcl_fifo.sv
rtl/port/tcl_tag_free_list.sv
rtl/port/tcl_timer_wheel.sv
rtl/port/tcl_tag_tracker.sv
dv/formal/tag_tracker/tcl_tag_tracker_fv.sv
