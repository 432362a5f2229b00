[options]
mode bmc
depth 6
timeout 300

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL --top tcl_ob_seq_fv tcl_pkg.sv tcl_ob_seq.sv tcl_ob_seq_fv.sv
prep -top tcl_ob_seq_fv

[files]
rtl/tcl_pkg.sv
rtl/port/tcl_ob_seq.sv
dv/formal/ob_seq/tcl_ob_seq_fv.sv
