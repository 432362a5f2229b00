`include "tcl_typedef.svh"

// Peer read table of a 32-tag build, elaborated with a chosen entry count
module tb_p2p_reads_guard
  import tcl_pkg::*;
#(
    parameter int unsigned Entries = 64,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(2, 256, 32, 8, 4)
) (
    input logic clk_i,
    input logic rst_ni
);

  typedef logic [Cfg.data_bits-1:0] data_t;
  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)

  // Only elaborated, so the table's other ports are left open
  tcl_p2p_reads #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .Entries   (Entries)
  ) u_reads (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
