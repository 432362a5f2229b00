[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I rtl --top tcl_contain_fv tcl_pkg.sv tcl_contain.sv tcl_contain_fv.sv
prep -top tcl_contain_fv

[files]
rtl/tcl_pkg.sv
rtl/tcl_typedef.svh
rtl/port/tcl_contain.sv
dv/formal/contain/tcl_contain_fv.sv
