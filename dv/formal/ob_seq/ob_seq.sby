[tasks]
prove_4 prove
prove_6 prove
old_eviction

[options]
prove: mode prove
prove: depth 2
old_eviction: mode bmc
old_eviction: depth 19
old_eviction: skip 18
old_eviction: expect fail
timeout 300

[engines]
prove: smtbmc bitwuzla
old_eviction: smtbmc bitwuzla

[script]
prove_6: read_slang -D SYNTHESIS -D FORMAL -G CountBits=6 --top tcl_ob_seq_fv tcl_pkg.sv tcl_ob_seq.sv tcl_ob_seq_fv.sv
~prove_6: read_slang -D SYNTHESIS -D FORMAL -G CountBits=4 --top tcl_ob_seq_fv tcl_pkg.sv tcl_ob_seq.sv tcl_ob_seq_fv.sv
prep -top tcl_ob_seq_fv
old_eviction: chformal -assert -remove t:$check n:ido_covers_own_peer_writes %d

[files]
rtl/tcl_pkg.sv
prove: rtl/port/tcl_ob_seq.sv
old_eviction: $FORMAL_COPIES/old_eviction/tcl_ob_seq.sv
dv/formal/ob_seq/tcl_ob_seq_fv.sv
