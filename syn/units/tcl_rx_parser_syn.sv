`include "tcl_typedef.svh"

// Layout top of tcl_rx_parser
module tcl_rx_parser_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type tlp_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::tlp_beat_t,
    localparam type cpl_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::cpl_beat_t,
    localparam type data_t = logic [Cfg.data_bits-1:0],
    localparam int unsigned PortBits = Cfg.ports > 1 ? $clog2(Cfg.ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input tcl_port_ctrl_t ctrl_i,
    input logic           contained_i,

    input  logic      rx_valid_i,
    input  tlp_beat_t rx_i,
    output logic      rx_ready_o,

    output logic            cpl_valid_o,
    output cpl_beat_t       cpl_o,
    output logic            cpl_malformed_o,
    input  logic            cpl_ready_i,
    input  logic      [1:0] event_asks_i,
    input  logic            pair_doubt_i,

    output logic           posted_data_valid_o,
    output data_t          posted_data_o,
    output logic           posted_valid_o,
    output tcl_ib_posted_t posted_o,
    input  logic           posted_room_i,
    output logic           np_valid_o,
    output tcl_ib_np_t     np_o,
    input  logic           np_room_i,

    output logic [PostedSeqBits-1:0] cpl_posted_seq_o,

    output logic                           rx_take_valid_o,
    output tcl_fc_class_e                  rx_take_class_o,
    output logic          [FcDataBits-1:0] rx_take_data_o,

    output logic                           rx_release_valid_o,
    output tcl_fc_class_e                  rx_release_class_o,
    output logic          [FcDataBits-1:0] rx_release_data_o,

    output logic      [AddrBits-1:0] decode_addr_o,
    input  logic                     decode_hit_i,
    input  logic                     decode_allowed_i,
    input  logic      [PortBits-1:0] decode_target_i,
    output logic                     peer_posted_valid_o,
    output tlp_beat_t                peer_posted_o,
    output logic      [PortBits-1:0] peer_posted_target_o,
    output logic                     peer_posted_bad_o,
    input  logic                     peer_posted_ready_i,
    output logic                     peer_np_valid_o,
    output tlp_beat_t                peer_np_o,
    output logic      [PortBits-1:0] peer_np_target_o,
    input  logic                     peer_np_ready_i,
    output logic                     peer_cpl_valid_o,
    output tlp_beat_t                peer_cpl_o,
    output logic                     peer_cpl_bad_o,
    input  logic                     peer_cpl_ready_i,

    output logic           malformed_o,
    output logic           dropped_request_o,
    output tcl_rx_errors_t errors_o
);

  tcl_rx_parser #(
      .Cfg(Cfg),
      .tlp_beat_t(tlp_beat_t),
      .cpl_beat_t(cpl_beat_t)
  ) u_unit (
      .*
  );

endmodule

