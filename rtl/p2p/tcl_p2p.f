rtl/p2p/tcl_p2p_regs.sv
rtl/p2p/tcl_p2p_decode.sv
rtl/p2p/tcl_p2p_ingress.sv
rtl/p2p/tcl_p2p_reads.sv
rtl/p2p/tcl_p2p_router.sv
