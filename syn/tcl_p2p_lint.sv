// Lint and elaboration top for the peer-to-peer router, which the top level does not hold yet
`include "tcl_typedef.svh"

module tcl_p2p_lint
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, 256, 64, 8),
    localparam int unsigned PortBits = PORTS > 1 ? $clog2(PORTS) : 1,
    localparam type data_t = logic [DATA_BITS-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  tcl_port_ctrl_t [PORTS-1:0] ctrl_i,
    input  tcl_reg_req_t               reg_req_i,
    output tcl_reg_resp_t              reg_resp_o,
    input  logic           [PORTS-1:0] contained_i,
    input  logic           [PORTS-1:0] tick_i,

    input  logic [PORTS-1:0][AddrBits-1:0] decode_addr_i,
    output logic [PORTS-1:0]               decode_hit_o,
    output logic [PORTS-1:0]               decode_allowed_o,
    output logic [PORTS-1:0][PortBits-1:0] decode_target_o,

    input  logic [PORTS-1:0]                                       posted_valid_i,
    input  logic [PORTS-1:0][HeaderBits+DATA_BITS+DwCountBits+1:0] posted_i,
    input  logic [PORTS-1:0][                        PortBits-1:0] posted_target_i,
    output logic [PORTS-1:0]                                       posted_ready_o,
    output logic [PORTS-1:0]                                       posted_retire_o,
    input  logic [PORTS-1:0]                                       np_valid_i,
    input  logic [PORTS-1:0][HeaderBits+DATA_BITS+DwCountBits+1:0] np_i,
    input  logic [PORTS-1:0][                        PortBits-1:0] np_target_i,
    output logic [PORTS-1:0]                                       np_ready_o,
    input  logic [PORTS-1:0]                                       cpl_valid_i,
    input  logic [PORTS-1:0][HeaderBits+DATA_BITS+DwCountBits+1:0] cpl_i,
    output logic [PORTS-1:0]                                       cpl_ready_o,

    output logic [PORTS-1:0]                                       peer_posted_valid_o,
    output logic [PORTS-1:0][HeaderBits+DATA_BITS+DwCountBits+1:0] peer_posted_o,
    input  logic [PORTS-1:0]                                       peer_posted_ready_i,
    output logic [PORTS-1:0]                                       peer_np_valid_o,
    output logic [PORTS-1:0][HeaderBits+DATA_BITS+DwCountBits+1:0] peer_np_o,
    input  logic [PORTS-1:0]                                       peer_np_ready_i,
    output logic [PORTS-1:0]                                       peer_cpl_valid_o,
    output logic [PORTS-1:0][HeaderBits+DATA_BITS+DwCountBits+1:0] peer_cpl_o,
    input  logic [PORTS-1:0]                                       peer_cpl_ready_i,
    output logic [PORTS-1:0]                                       peer_cpl_reserve_valid_o,
    output logic [PORTS-1:0][                     CplLineBits-1:0] peer_cpl_reserve_lines_o,
    input  logic [PORTS-1:0]                                       peer_cpl_grant_i,

    output logic [PORTS-1:0] unexpected_cpl_o,
    output logic [PORTS-1:0] timeout_o
);

  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)

  tcl_p2p_router #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t)
  ) u_router (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .ctrl_i                  (ctrl_i),
      .reg_req_i               (reg_req_i),
      .reg_resp_o              (reg_resp_o),
      .contained_i             (contained_i),
      .tick_i                  (tick_i),
      .decode_addr_i           (decode_addr_i),
      .decode_hit_o            (decode_hit_o),
      .decode_allowed_o        (decode_allowed_o),
      .decode_target_o         (decode_target_o),
      .posted_valid_i          (posted_valid_i),
      .posted_i                (posted_i),
      .posted_target_i         (posted_target_i),
      .posted_ready_o          (posted_ready_o),
      .posted_retire_o         (posted_retire_o),
      .np_valid_i              (np_valid_i),
      .np_i                    (np_i),
      .np_target_i             (np_target_i),
      .np_ready_o              (np_ready_o),
      .cpl_valid_i             (cpl_valid_i),
      .cpl_i                   (cpl_i),
      .cpl_ready_o             (cpl_ready_o),
      .peer_posted_valid_o     (peer_posted_valid_o),
      .peer_posted_o           (peer_posted_o),
      .peer_posted_ready_i     (peer_posted_ready_i),
      .peer_np_valid_o         (peer_np_valid_o),
      .peer_np_o               (peer_np_o),
      .peer_np_ready_i         (peer_np_ready_i),
      .peer_cpl_valid_o        (peer_cpl_valid_o),
      .peer_cpl_o              (peer_cpl_o),
      .peer_cpl_ready_i        (peer_cpl_ready_i),
      .peer_cpl_reserve_valid_o(peer_cpl_reserve_valid_o),
      .peer_cpl_reserve_lines_o(peer_cpl_reserve_lines_o),
      .peer_cpl_grant_i        (peer_cpl_grant_i),
      .unexpected_cpl_o        (unexpected_cpl_o),
      .timeout_o               (timeout_o)
  );

endmodule
