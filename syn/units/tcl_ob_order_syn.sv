`include "tcl_typedef.svh"

// Layout top of tcl_ob_order
module tcl_ob_order_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type tlp_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::tlp_beat_t,
    localparam type posted_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::posted_beat_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              [               15:0]                       port_id_i,
    input  logic                                                          contained_i,
    input  logic                                                          link_up_i,
    input  logic              [   OrderSources-1:0][SourceWeightBits-1:0] weight_i,
    input  logic              [CreditStallBits-1:0]                       credit_stall_cycles_i,
    output logic                                                          credit_stall_o,
    output logic                                                          queues_empty_o,
    output tcl_posted_count_t                                             posted_seq_o,
    output tcl_posted_count_t                                             posted_sent_seq_o,

    input  logic         posted_valid_i,
    input  posted_beat_t posted_i,
    output logic         posted_ready_o,
    input  logic         posted_take_i,

    input  logic         np_valid_i,
    input  tcl_tlp_hdr_t np_hdr_i,
    input  tcl_np_data_t np_data_i,
    output logic         np_ready_o,

    input  logic                       ib_cpl_valid_i,
    input  tlp_beat_t                  ib_cpl_i,
    output logic                       ib_cpl_ready_o,
    input  logic                       ib_cpl_reserve_valid_i,
    input  logic      [ CplDwBits-1:0] ib_cpl_reserve_dws_i,
    input  logic      [CplTlpBits-1:0] ib_cpl_reserve_tlps_i,
    output logic                       ib_cpl_grant_o,
    input  logic                       ib_cpl_unused_valid_i,
    input  logic      [ CplDwBits-1:0] ib_cpl_unused_dws_i,
    input  logic      [CplTlpBits-1:0] ib_cpl_unused_tlps_i,

    input  logic                       peer_posted_valid_i,
    input  tlp_beat_t                  peer_posted_i,
    output logic                       peer_posted_ready_o,
    input  logic                       peer_np_valid_i,
    input  tlp_beat_t                  peer_np_i,
    output logic                       peer_np_ready_o,
    input  logic                       peer_cpl_valid_i,
    input  tlp_beat_t                  peer_cpl_i,
    output logic                       peer_cpl_ready_o,
    input  logic                       peer_cpl_reserve_valid_i,
    input  logic      [ CplDwBits-1:0] peer_cpl_reserve_dws_i,
    input  logic      [CplTlpBits-1:0] peer_cpl_reserve_tlps_i,
    output logic                       peer_cpl_grant_o,
    input  logic                       peer_cpl_unused_valid_i,
    input  logic      [ CplDwBits-1:0] peer_cpl_unused_dws_i,
    input  logic      [CplTlpBits-1:0] peer_cpl_unused_tlps_i,

    output logic          [           2:0]                 tx_need_valid_o,
    output logic          [           2:0][ FcHdrBits-1:0] tx_need_hdr_o,
    output logic          [           2:0][FcDataBits-1:0] tx_need_data_o,
    input  logic          [           2:0]                 tx_ok_i,
    output logic                                           tx_consume_valid_o,
    output tcl_fc_class_e                                  tx_consume_class_o,
    output logic          [FcDataBits-1:0]                 tx_consume_data_o,

    output logic      tx_valid_o,
    output tlp_beat_t tx_o,
    input  logic      tx_ready_i
);

  tcl_ob_order #(
      .Cfg(Cfg),
      .tlp_beat_t(tlp_beat_t),
      .posted_beat_t(posted_beat_t)
  ) u_unit (
      .*
  );

endmodule

