// One port's inbound path for the unit bench: receive parser, inbound engine and completer
`include "tcl_typedef.svh"

module tb_ib_port
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type dma_ax_t = logic,
    parameter type dma_w_t = logic,
    parameter type dma_r_t = logic,
    localparam int unsigned DataBits = Cfg.data_bits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [         2:0] port_i,
    input logic [        15:0] requester_id_i,
    input logic [         2:0] max_payload_i,
    input logic                contained_i,
    input logic                dma_enable_i,
    input logic [AddrBits-1:0] dma_base_i,
    input logic [AddrBits-1:0] dma_limit_i,
    input logic                msi_enable_i,
    input logic [AddrBits-1:0] msi_base_i,
    input logic [AddrBits-1:0] msi_limit_i,
    input logic                write_order_i,
    input logic [         3:0] granule_i,

    input  logic                           rx_valid_i,
    input  tcl_tlp_hdr_t                   rx_hdr_i,
    input  logic         [   DataBits-1:0] rx_data_i,
    input  logic                           rx_sop_i,
    input  logic                           rx_eop_i,
    input  logic         [DwCountBits-1:0] rx_dw_count_i,
    output logic                           rx_ready_o,

    output logic host_cpl_valid_o,
    input  logic host_cpl_ready_i,

    output logic                           cpl_valid_o,
    output tcl_tlp_hdr_t                   cpl_hdr_o,
    output logic         [   DataBits-1:0] cpl_data_o,
    output logic                           cpl_sop_o,
    output logic                           cpl_eop_o,
    output logic         [DwCountBits-1:0] cpl_dw_count_o,
    input  logic                           cpl_ready_i,

    output logic        reserve_valid_o,
    output logic [10:0] reserve_dws_o,
    output logic [ 5:0] reserve_tlps_o,
    input  logic        grant_i,
    output logic        completer_busy_o,

    output logic                msg_valid_o,
    output logic [         3:0] msg_kind_o,
    output logic [         2:0] msg_port_o,
    output logic [        15:0] msg_requester_id_o,
    output logic [AddrBits-1:0] msg_address_o,
    output logic [        31:0] msg_data_o,
    input  logic                msg_ready_i,

    output logic                  release_valid_o,
    output logic [           1:0] release_class_o,
    output logic [FcDataBits-1:0] release_data_o,
    output logic                  take_valid_o,
    output logic [           1:0] take_class_o,
    output logic [FcDataBits-1:0] take_data_o,

    output logic [PostedSeqBits-1:0] cpl_posted_seq_o,
    output logic [PostedSeqBits-1:0] visible_seq_o,

    output logic malformed_o,
    output logic unsupported_o,
    output logic poisoned_o,
    output logic late_o,
    output logic engine_unsupported_o,
    output logic axi_error_o,
    output logic write_error_o,
    output logic msg_err_cor_o,
    output logic msg_err_nonfatal_o,
    output logic msg_err_fatal_o,

    // DMA side
    output logic    aw_valid_o,
    output dma_ax_t aw_o,
    input  logic    aw_ready_i,
    output logic    w_valid_o,
    output dma_w_t  w_o,
    input  logic    w_ready_i,
    input  logic    b_valid_i,
    input  logic [1:0] b_resp_i,
    output logic    ar_valid_o,
    output dma_ax_t ar_o,
    input  logic    ar_ready_i,
    input  logic    r_valid_i,
    input  dma_r_t  r_i,
    output logic    r_ready_o
);

  typedef logic [DataBits-1:0] data_t;
  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)

  tcl_port_ctrl_t ctrl;
  tcl_ib_ctrl_t ib_ctrl;
  tlp_beat_t rx;
  tlp_beat_t cpl;
  cpl_beat_t host_cpl;
  logic host_cpl_malformed;
  tcl_irq_record_t msg;
  tcl_fc_class_e take_class;
  tcl_fc_class_e parser_release_class;
  tcl_fc_class_e engine_release_class;
  logic parser_release_valid;
  logic [FcDataBits-1:0] parser_release_data;
  logic engine_release_valid;
  logic [FcDataBits-1:0] engine_release_data;
  logic posted_data_valid;
  data_t posted_data;
  logic posted_valid;
  tcl_ib_posted_t posted;
  logic posted_room;
  logic np_valid;
  tcl_ib_np_t np;
  logic np_room;
  logic read_valid;
  tcl_ib_read_t read;
  logic read_ready;
  tcl_rx_errors_t rx_errors;
  tcl_ib_errors_t ib_errors;
  logic parser_malformed;
  logic parser_dropped;

  always_comb begin
    ctrl = '0;
    ctrl.requester_id = requester_id_i;
    ctrl.max_payload = max_payload_i;
    ib_ctrl.dma_enable = dma_enable_i;
    ib_ctrl.dma_base = dma_base_i;
    ib_ctrl.dma_limit = dma_limit_i;
    ib_ctrl.msi_enable = msi_enable_i;
    ib_ctrl.msi_base = msi_base_i;
    ib_ctrl.msi_limit = msi_limit_i;
    ib_ctrl.write_order = write_order_i;
    ib_ctrl.granule = granule_i;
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
  ) u_rx_parser (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl),
      .contained_i         (contained_i),
      .rx_valid_i          (rx_valid_i),
      .rx_i                (rx),
      .rx_ready_o          (rx_ready_o),
      .cpl_valid_o         (host_cpl_valid_o),
      .cpl_o               (host_cpl),
      .cpl_malformed_o     (host_cpl_malformed),
      .cpl_ready_i         (host_cpl_ready_i),
      .event_asks_i        ('0),
      .pair_doubt_i        (1'b0),
      .posted_data_valid_o (posted_data_valid),
      .posted_data_o       (posted_data),
      .posted_valid_o      (posted_valid),
      .posted_o            (posted),
      .posted_room_i       (posted_room),
      .np_valid_o          (np_valid),
      .np_o                (np),
      .np_room_i           (np_room),
      .cpl_posted_seq_o    (cpl_posted_seq_o),
      .rx_take_valid_o     (take_valid_o),
      .rx_take_class_o     (take_class),
      .rx_take_data_o      (take_data_o),
      .rx_release_valid_o  (parser_release_valid),
      .rx_release_class_o  (parser_release_class),
      .rx_release_data_o   (parser_release_data),
      .decode_addr_o       (),
      .decode_hit_i        (1'b0),
      .decode_allowed_i    (1'b0),
      .decode_target_i     ('0),
      .peer_posted_valid_o (),
      .peer_posted_o       (),
      .peer_posted_target_o(),
      .peer_posted_bad_o   (),
      .peer_posted_ready_i (1'b1),
      .peer_np_valid_o     (),
      .peer_np_o           (),
      .peer_np_target_o    (),
      .peer_np_ready_i     (1'b1),
      .peer_cpl_valid_o    (),
      .peer_cpl_o          (),
      .peer_cpl_bad_o      (),
      .peer_cpl_ready_i    (1'b1),
      .malformed_o         (parser_malformed),
      .dropped_request_o   (parser_dropped),
      .errors_o            (rx_errors)
  );

  tcl_ib_engine #(
      .Cfg     (Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t (dma_w_t)
  ) u_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ib_ctrl_i          (ib_ctrl),
      .port_i             (port_i),
      .contained_i        (contained_i),
      .posted_data_valid_i(posted_data_valid),
      .posted_data_i      (posted_data),
      .posted_valid_i     (posted_valid),
      .posted_i           (posted),
      .posted_room_o      (posted_room),
      .np_valid_i         (np_valid),
      .np_i               (np),
      .np_room_o          (np_room),
      .release_valid_o    (engine_release_valid),
      .release_class_o    (engine_release_class),
      .release_data_o     (engine_release_data),
      .release_ready_i    (!parser_release_valid),
      .aw_valid_o         (aw_valid_o),
      .aw_o               (aw_o),
      .aw_ready_i         (aw_ready_i),
      .w_valid_o          (w_valid_o),
      .w_o                (w_o),
      .w_ready_i          (w_ready_i),
      .b_valid_i          (b_valid_i),
      .b_resp_i           (b_resp_i),
      .read_valid_o       (read_valid),
      .read_o             (read),
      .read_ready_i       (read_ready),
      .msg_valid_o        (msg_valid_o),
      .msg_o              (msg),
      .msg_ready_i        (msg_ready_i),
      .visible_seq_o      (visible_seq_o),
      .peer_retire_i      (1'b0),
      .errors_o           (ib_errors)
  );

  tcl_ib_completer #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .dma_ax_t  (dma_ax_t),
      .dma_r_t   (dma_r_t)
  ) u_completer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl),
      .contained_i        (contained_i),
      .read_valid_i       (read_valid),
      .read_i             (read),
      .read_ready_o       (read_ready),
      .ar_valid_o         (ar_valid_o),
      .ar_o               (ar_o),
      .ar_ready_i         (ar_ready_i),
      .r_valid_i          (r_valid_i),
      .r_i                (r_i),
      .r_ready_o          (r_ready_o),
      .cpl_valid_o        (cpl_valid_o),
      .cpl_o              (cpl),
      .cpl_ready_i        (cpl_ready_i),
      .cpl_reserve_valid_o(reserve_valid_o),
      .cpl_reserve_dws_o  (reserve_dws_o),
      .cpl_reserve_tlps_o (reserve_tlps_o),
      .cpl_grant_i        (grant_i),
      .busy_o             (completer_busy_o),
      .axi_error_o        (axi_error_o)
  );

  assign cpl_hdr_o = cpl.hdr;
  assign cpl_data_o = cpl.data;
  assign cpl_sop_o = cpl.sop;
  assign cpl_eop_o = cpl.eop;
  assign cpl_dw_count_o = cpl.dw_count;
  assign msg_kind_o = msg.kind;
  assign msg_port_o = msg.port;
  assign msg_requester_id_o = msg.requester_id;
  assign msg_address_o = msg.address;
  assign msg_data_o = msg.data;
  assign take_class_o = take_class;
  assign release_valid_o = parser_release_valid || engine_release_valid;
  assign release_class_o = parser_release_valid ? parser_release_class : engine_release_class;
  assign release_data_o = parser_release_valid ? parser_release_data : engine_release_data;
  assign malformed_o = rx_errors.malformed_tlp;
  assign unsupported_o = rx_errors.unsupported_req;
  assign poisoned_o = rx_errors.poisoned_req;
  assign late_o = rx_errors.late_dropped;
  assign engine_unsupported_o = ib_errors.unsupported_req;
  assign write_error_o = ib_errors.dma_axi_error;
  assign msg_err_cor_o = ib_errors.msg_err_cor;
  assign msg_err_nonfatal_o = ib_errors.msg_err_nonfatal;
  assign msg_err_fatal_o = ib_errors.msg_err_fatal;

  logic unused;
  assign unused = ^{host_cpl, host_cpl_malformed, parser_malformed,
                   parser_dropped, ib_errors.hdr, rx_errors.hdr};

endmodule
