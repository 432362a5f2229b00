+incdir+rtl
-f rtl/tcl_common.f
-f rtl/tcl_asap7_models.f
rtl/tcl_pkg.sv
-f rtl/p2p/tcl_p2p.f
syn/tcl_p2p_lint.sv
