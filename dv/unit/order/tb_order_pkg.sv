// Per-port types of the default build, declared as tcl_port declares them
`include "tcl_typedef.svh"

package tb_order_pkg;

  localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault;

  typedef logic [Cfg.data_bits-1:0] data_t;

  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)
  `TCL_TYPEDEF_POSTED_BEAT(posted_beat_t, tlp_beat_t)

endpackage
