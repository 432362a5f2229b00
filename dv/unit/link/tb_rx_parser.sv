// Testbench top for tcl_rx_parser, structs opened into fields
`include "tcl_typedef.svh"

module tb_rx_parser
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    localparam int unsigned DataBits = Cfg.data_bits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [15:0] requester_id_i,
    input logic [ 2:0] max_payload_i,
    input logic        contained_i,

    input  logic                           rx_valid_i,
    input  tcl_tlp_hdr_t                   rx_hdr_i,
    input  logic         [   DataBits-1:0] rx_data_i,
    input  logic                           rx_sop_i,
    input  logic                           rx_eop_i,
    input  logic         [DwCountBits-1:0] rx_dw_count_i,
    output logic                           rx_ready_o,

    output logic                     cpl_valid_o,
    output logic                     cpl_with_data_o,
    output logic                     cpl_locked_o,
    output logic [              2:0] cpl_tc_o,
    output logic [              2:0] cpl_attr_o,
    output logic                     cpl_ep_o,
    output logic [              9:0] cpl_length_o,
    output logic [             15:0] cpl_completer_id_o,
    output logic [              2:0] cpl_status_o,
    output logic                     cpl_bcm_o,
    output logic [ByteCountBits-1:0] cpl_byte_count_o,
    output logic [             15:0] cpl_requester_id_o,
    output logic [   MaxTagBits-1:0] cpl_tag_o,
    output logic [              6:0] cpl_lower_addr_o,
    output logic [     DataBits-1:0] cpl_data_o,
    output logic                     cpl_sop_o,
    output logic                     cpl_eop_o,
    output logic [  DwCountBits-1:0] cpl_dw_count_o,
    output logic                     cpl_malformed_o,
    input  logic                     cpl_ready_i,
    input  logic [              1:0] event_asks_i,
    input  logic                     pair_doubt_i,
    output logic [PostedSeqBits-1:0] cpl_posted_seq_o,

    output logic                             posted_data_valid_o,
    output logic         [     DataBits-1:0] posted_data_o,
    output logic                             posted_valid_o,
    output tcl_tlp_hdr_t                     posted_hdr_o,
    output logic         [              2:0] posted_kind_o,
    output logic                             posted_drop_o,
    output logic         [              5:0] posted_beats_o,
    input  logic                             posted_room_i,
    output logic                             np_valid_o,
    output tcl_tlp_hdr_t                     np_hdr_o,
    output logic         [              2:0] np_kind_o,
    output logic         [PostedSeqBits-1:0] np_barrier_o,
    input  logic                             np_room_i,

    output logic                  rx_take_valid_o,
    output logic [           1:0] rx_take_class_o,
    output logic [FcDataBits-1:0] rx_take_data_o,
    output logic                  rx_release_valid_o,
    output logic [           1:0] rx_release_class_o,
    output logic [FcDataBits-1:0] rx_release_data_o,

    // Window decode result for every memory request, and the peer read queue toward the router
    input  logic         peer_hit_i,
    input  logic         peer_np_ready_i,
    output logic         peer_np_valid_o,
    output tcl_tlp_hdr_t peer_np_hdr_o,

    output logic malformed_o,
    output logic peer_cpl_sop_o,
    output logic dropped_request_o,
    output logic malformed_tlp_o,
    output logic unsupported_req_o,
    output logic poisoned_req_o,
    output logic late_dropped_o
);

  typedef logic [DataBits-1:0] data_t;
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)

  tcl_port_ctrl_t ctrl;
  tlp_beat_t rx;
  cpl_beat_t cpl;
  tcl_fc_class_e take_class;
  tcl_fc_class_e release_class;
  tcl_ib_posted_t posted;
  tcl_ib_np_t np;
  tcl_rx_errors_t errors;
  logic peer_cpl_valid;
  tlp_beat_t peer_cpl;
  tlp_beat_t peer_np;

  always_comb begin
    ctrl = '0;
    ctrl.requester_id = requester_id_i;
    ctrl.max_payload = max_payload_i;
    rx.hdr = rx_hdr_i;
    rx.data = rx_data_i;
    rx.sop = rx_sop_i;
    rx.eop = rx_eop_i;
    rx.dw_count = rx_dw_count_i;
  end

  tcl_rx_parser #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .cpl_beat_t(cpl_beat_t)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl),
      .contained_i         (contained_i),
      .rx_valid_i          (rx_valid_i),
      .rx_i                (rx),
      .rx_ready_o          (rx_ready_o),
      .cpl_valid_o         (cpl_valid_o),
      .cpl_o               (cpl),
      .cpl_malformed_o     (cpl_malformed_o),
      .cpl_ready_i         (cpl_ready_i),
      .event_asks_i        (event_asks_i),
      .pair_doubt_i        (pair_doubt_i),
      .cpl_posted_seq_o    (cpl_posted_seq_o),
      .posted_data_valid_o (posted_data_valid_o),
      .posted_data_o       (posted_data_o),
      .posted_valid_o      (posted_valid_o),
      .posted_o            (posted),
      .posted_room_i       (posted_room_i),
      .np_valid_o          (np_valid_o),
      .np_o                (np),
      .np_room_i           (np_room_i),
      .rx_take_valid_o     (rx_take_valid_o),
      .rx_take_class_o     (take_class),
      .rx_take_data_o      (rx_take_data_o),
      .rx_release_valid_o  (rx_release_valid_o),
      .rx_release_class_o  (release_class),
      .rx_release_data_o   (rx_release_data_o),
      .decode_addr_o       (),
      .decode_hit_i        (peer_hit_i),
      .decode_allowed_i    (peer_hit_i),
      .decode_target_i     ('0),
      .peer_posted_valid_o (),
      .peer_posted_o       (),
      .peer_posted_target_o(),
      .peer_posted_bad_o   (),
      .peer_posted_ready_i (1'b1),
      .peer_np_valid_o     (peer_np_valid_o),
      .peer_np_o           (peer_np),
      .peer_np_target_o    (),
      .peer_np_ready_i     (peer_np_ready_i),
      .peer_cpl_valid_o    (peer_cpl_valid),
      .peer_cpl_o          (peer_cpl),
      .peer_cpl_bad_o      (),
      .peer_cpl_ready_i    (1'b1),
      .malformed_o         (malformed_o),
      .dropped_request_o   (dropped_request_o),
      .errors_o            (errors)
  );

  // Completions for other requester IDs, counted once per TLP as the router takes them
  assign peer_cpl_sop_o = peer_cpl_valid && peer_cpl.sop;
  assign peer_np_hdr_o = peer_np.hdr;

  assign posted_hdr_o = posted.hdr;
  assign posted_kind_o = posted.kind;
  assign posted_drop_o = posted.drop;
  assign posted_beats_o = posted.beats;
  assign np_hdr_o = np.hdr;
  assign np_kind_o = np.kind;
  assign np_barrier_o = np.barrier;
  assign malformed_tlp_o = errors.malformed_tlp;
  assign unsupported_req_o = errors.unsupported_req;
  assign poisoned_req_o = errors.poisoned_req;
  assign late_dropped_o = errors.late_dropped;

  logic unused_errors;
  assign unused_errors = ^errors.hdr;

  assign rx_take_class_o = take_class;
  assign rx_release_class_o = release_class;
  assign cpl_with_data_o = cpl.hdr.with_data;
  assign cpl_locked_o = cpl.hdr.locked;
  assign cpl_tc_o = cpl.hdr.tc;
  assign cpl_attr_o = cpl.hdr.attr;
  assign cpl_ep_o = cpl.hdr.ep;
  assign cpl_length_o = cpl.hdr.length;
  assign cpl_completer_id_o = cpl.hdr.completer_id;
  assign cpl_status_o = cpl.hdr.status;
  assign cpl_bcm_o = cpl.hdr.bcm;
  assign cpl_byte_count_o = cpl.hdr.byte_count;
  assign cpl_requester_id_o = cpl.hdr.requester_id;
  assign cpl_tag_o = cpl.hdr.tag;
  assign cpl_lower_addr_o = cpl.hdr.lower_addr;
  assign cpl_data_o = cpl.data;
  assign cpl_sop_o = cpl.sop;
  assign cpl_eop_o = cpl.eop;
  assign cpl_dw_count_o = cpl.dw_count;

endmodule
