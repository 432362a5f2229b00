`include "tcl_typedef.svh"

// Layout top of tcl_p2p_router
module tcl_p2p_router_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type tlp_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::tlp_beat_t,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned PortBits = Ports > 1 ? $clog2(Ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  tcl_port_ctrl_t [Ports-1:0] ctrl_i,
    input  logic           [Ports-1:0] contained_i,
    input  logic           [Ports-1:0] tick_i,
    input  tcl_reg_req_t               reg_req_i,
    output tcl_reg_resp_t              reg_resp_o,

    input  logic [Ports-1:0][AddrBits-1:0] decode_addr_i,
    output logic [Ports-1:0]               decode_hit_o,
    output logic [Ports-1:0]               decode_allowed_o,
    output logic [Ports-1:0][PortBits-1:0] decode_target_o,

    input  logic      [Ports-1:0]               posted_valid_i,
    input  tlp_beat_t [Ports-1:0]               posted_i,
    input  logic      [Ports-1:0]               posted_bad_i,
    input  logic      [Ports-1:0][PortBits-1:0] posted_target_i,
    output logic      [Ports-1:0]               posted_ready_o,
    output logic      [Ports-1:0]               posted_retire_o,
    input  logic      [Ports-1:0]               np_valid_i,
    input  tlp_beat_t [Ports-1:0]               np_i,
    input  logic      [Ports-1:0][PortBits-1:0] np_target_i,
    output logic      [Ports-1:0]               np_ready_o,
    input  logic      [Ports-1:0]               cpl_valid_i,
    input  tlp_beat_t [Ports-1:0]               cpl_i,
    input  logic      [Ports-1:0]               cpl_bad_i,
    output logic      [Ports-1:0]               cpl_ready_o,

    output logic      [Ports-1:0]                 peer_posted_valid_o,
    output tlp_beat_t [Ports-1:0]                 peer_posted_o,
    input  logic      [Ports-1:0]                 peer_posted_ready_i,
    output logic      [Ports-1:0]                 peer_np_valid_o,
    output tlp_beat_t [Ports-1:0]                 peer_np_o,
    input  logic      [Ports-1:0]                 peer_np_ready_i,
    output logic      [Ports-1:0]                 peer_cpl_valid_o,
    output tlp_beat_t [Ports-1:0]                 peer_cpl_o,
    input  logic      [Ports-1:0]                 peer_cpl_ready_i,
    output logic      [Ports-1:0]                 peer_cpl_reserve_valid_o,
    output logic      [Ports-1:0][ CplDwBits-1:0] peer_cpl_reserve_dws_o,
    output logic      [Ports-1:0][CplTlpBits-1:0] peer_cpl_reserve_tlps_o,
    input  logic      [Ports-1:0]                 peer_cpl_grant_i,
    output logic      [Ports-1:0]                 peer_cpl_unused_valid_o,
    output logic      [Ports-1:0][ CplDwBits-1:0] peer_cpl_unused_dws_o,
    output logic      [Ports-1:0][CplTlpBits-1:0] peer_cpl_unused_tlps_o,

    output logic         [Ports-1:0] unexpected_cpl_o,
    output tcl_tlp_hdr_t [Ports-1:0] unexpected_hdr_o,
    output logic         [Ports-1:0] timeout_o
);

  tcl_p2p_router #(
      .Cfg(Cfg),
      .tlp_beat_t(tlp_beat_t)
  ) u_unit (
      .*
  );

endmodule

