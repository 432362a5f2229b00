`include "tcl_typedef.svh"

// One root port, with its outbound read engine, tag tracker, admission, reassembly, NP queue,
// transmit arbiter, credit manager, receive parser and inbound engine. The write and
// containment paths are not built yet, so their inputs to these units are tied off here.
module tcl_port
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type rd_req_t = logic,
    parameter type rd_beat_t = logic,
    parameter type wr_req_t = logic,
    parameter type wr_data_t = logic,
    parameter type wr_resp_t = logic,
    parameter type tlp_beat_t = logic,
    parameter type dma_ax_t = logic,
    parameter type dma_w_t = logic,
    parameter type dma_r_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and register readback
    input  tcl_port_ctrl_t   ctrl_i,
    input  tcl_ib_ctrl_t     ib_ctrl_i,
    input  logic [MaxPortBits-1:0] port_index_i,
    output tcl_port_status_t status_o,
    output tcl_port_events_t events_o,

    // Link state
    input  logic link_up_i,
    output logic link_disable_o,

    // Host reads from the front end
    input  logic    rd_req_valid_i,
    input  rd_req_t rd_req_i,
    output logic    rd_req_ready_o,

    // R beats to the front end
    output logic     rd_valid_o,
    output rd_beat_t rd_beat_o,
    input  logic     rd_ready_i,
    output logic     rd_urgent_o,

    // Host writes from the front end, and their B
    input  logic     wr_req_valid_i,
    input  wr_req_t  wr_req_i,
    output logic     wr_req_ready_o,
    input  logic     wr_data_valid_i,
    input  wr_data_t wr_data_i,
    output logic     wr_data_ready_o,
    output logic     wr_resp_valid_o,
    output wr_resp_t wr_resp_o,
    input  logic     wr_resp_ready_i,

    // Containment state and DMA transactions of this port still on AXI
    output logic contained_o,
    input  logic dma_busy_i,

    // DMA requests of this port and their responses
    output logic       dma_aw_valid_o,
    output dma_ax_t    dma_aw_o,
    input  logic       dma_aw_ready_i,
    output logic       dma_w_valid_o,
    output dma_w_t     dma_w_o,
    input  logic       dma_w_ready_i,
    input  logic       dma_b_valid_i,
    input  logic [1:0] dma_b_resp_i,
    output logic       dma_ar_valid_o,
    output dma_ax_t    dma_ar_o,
    input  logic       dma_ar_ready_i,
    input  logic       dma_r_valid_i,
    input  dma_r_t     dma_r_i,
    output logic       dma_r_ready_o,

    // Interrupt and message records, after their inbound posted barrier
    output logic            msg_valid_o,
    output tcl_irq_record_t msg_o,
    input  logic            msg_ready_i,

    // Error and containment registers of this port
    input  tcl_reg_req_t  reg_req_i,
    output tcl_reg_resp_t reg_resp_o,

    // Transmit TLP stream
    output logic      tx_valid_o,
    output tlp_beat_t tx_o,
    input  logic      tx_ready_i,

    // Receive TLP stream
    input  logic      rx_valid_i,
    input  tlp_beat_t rx_i,
    output logic      rx_ready_o,

    // Credit exchange
    input  tcl_fc_update_t  fc_update_i,
    output tcl_fc_release_t fc_release_o,
    output tcl_fc_advert_t  fc_advert_o
);

  localparam int unsigned TagBits = tcl_tag_bits(Cfg);
  localparam int unsigned CellBits = tcl_cell_bits(Cfg);

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [Cfg.data_bits-1:0] data_t;
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
  `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)

  // Tags and reservations
  logic                                                 free_valid;
  tag_t                                                 free_tag;
  logic                                                 reserve_valid;
  logic             [PieceCellBits-1:0]                 reserve_cells;
  logic                                                 reserve_grant;
  logic                                                 issue_valid;
  tag_issue_t                                           issue;
  logic                                                 cfg_retire;
  tag_t                                                 entry_read_tag;
  tag_issue_t                                           entry_read;
  tcl_tag_state_e   [     Cfg.tags-1:0]                 tag_state;
  tag_write_t                                           rmw_write;
  tag_write_t                                           pick_write;
  tag_write_t                                           retire_write;
  logic                                                 expire_valid;
  tag_event_t                                           expire;
  logic                                                 expire_ready;
  logic             [       CellBits:0]                 release_cells;
  logic             [             12:0]                 reserved_cells;
  logic             [             12:0]                 free_cells;
  logic             [     MaxTagBits:0]                 outstanding_tags;

  // Requests toward the link
  logic                                                 np_valid;
  tcl_tlp_hdr_t                                         np_hdr;
  logic                                                 np_ready;
  logic                                                 np_head_valid;
  tcl_tlp_hdr_t                                         np_head_hdr;
  logic                                                 np_head_ready;

  // Credits
  logic             [              2:0]                 tx_need_valid;
  logic             [              2:0][ FcHdrBits-1:0] tx_need_hdr;
  logic             [              2:0][FcDataBits-1:0] tx_need_data;
  logic             [              2:0]                 tx_ok;
  logic                                                 tx_consume_valid;
  tcl_fc_class_e                                        tx_consume_class;
  logic             [   FcDataBits-1:0]                 tx_consume_data;
  logic                                                 rx_take_valid;
  tcl_fc_class_e                                        rx_take_class;
  logic             [   FcDataBits-1:0]                 rx_take_data;
  logic                                                 rx_release_valid;
  tcl_fc_class_e                                        rx_release_class;
  logic             [   FcDataBits-1:0]                 rx_release_data;
  logic                                                 rx_overflow;

  // Completions
  logic                                                 cpl_valid;
  cpl_beat_t                                            cpl;
  logic                                                 cpl_malformed;
  logic                                                 cpl_ready;
  logic                                                 rx_malformed;
  logic                                                 rx_unexpected_cpl;
  logic                                                 rx_dropped_request;
  tcl_port_events_t                                     reasm_events;

  // Inbound requests
  logic                                                 ib_posted_data_valid;
  data_t                                                ib_posted_data;
  logic                                                 ib_posted_valid;
  tcl_ib_posted_t                                       ib_posted;
  logic                                                 ib_posted_room;
  logic                                                 ib_np_valid;
  tcl_ib_np_t                                           ib_np;
  logic                                                 ib_np_room;
  logic             [PostedSeqBits-1:0]                 inbound_posted_seq;
  logic             [PostedSeqBits-1:0]                 inbound_visible_seq;
  logic                                                 rx_parser_release_valid;
  tcl_fc_class_e                                        rx_parser_release_class;
  logic             [   FcDataBits-1:0]                 rx_parser_release_data;
  logic                                                 ib_release_valid;
  tcl_fc_class_e                                        ib_release_class;
  logic             [   FcDataBits-1:0]                 ib_release_data;
  logic                                                 ib_read_valid;
  tcl_ib_read_t                                         ib_read;
  logic                                                 ib_read_ready;
  logic                                                 ib_cpl_reserve_valid;
  logic             [             10:0]                 ib_cpl_reserve_dws;
  logic             [              5:0]                 ib_cpl_reserve_tlps;
  logic                                                 ib_cpl_grant;
  logic                                                 ib_cpl_valid;
  tlp_beat_t                                            ib_cpl;
  logic                                                 ib_cpl_ready;
  tcl_rx_errors_t                                       rx_errors;
  tcl_ib_errors_t                                       ib_errors;
  logic                                                 ib_read_axi_error;
  logic                                                 ib_cpl_unused_valid;
  logic             [             10:0]                 ib_cpl_unused_dws;
  logic             [              5:0]                 ib_cpl_unused_tlps;

  // Paths not built yet
  logic                                                 posted_ready;
  logic                                                 flush_ready;

  // Outbound reads
  tcl_ob_read #(
      .Cfg        (Cfg),
      .rd_req_t   (rd_req_t),
      .tag_issue_t(tag_issue_t)
  ) u_ob_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_req_ready_o (rd_req_ready_o),
      .free_valid_i   (free_valid),
      .free_tag_i     (free_tag),
      .reserve_valid_o(reserve_valid),
      .reserve_cells_o(reserve_cells),
      .reserve_grant_i(reserve_grant),
      .np_valid_o     (np_valid),
      .np_hdr_o       (np_hdr),
      .np_ready_i     (np_ready),
      .issue_valid_o  (issue_valid),
      .issue_o        (issue),
      .cfg_retire_i   (cfg_retire)
  );

  // Tags and timeouts
  tcl_tag_tracker #(
      .Cfg        (Cfg),
      .tag_issue_t(tag_issue_t),
      .tag_event_t(tag_event_t),
      .tag_write_t(tag_write_t)
  ) u_tag_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl_i),
      .free_valid_o    (free_valid),
      .free_tag_o      (free_tag),
      .issue_valid_i   (issue_valid),
      .issue_i         (issue),
      .entry_read_tag_i(entry_read_tag),
      .entry_read_o    (entry_read),
      .tag_state_o     (tag_state),
      .rmw_write_i     (rmw_write),
      .pick_write_i    (pick_write),
      .retire_write_i  (retire_write),
      .expire_valid_o  (expire_valid),
      .expire_o        (expire),
      .expire_ready_i  (expire_ready),
      .outstanding_o   (outstanding_tags)
  );

  // Cell reservations
  tcl_admission #(
      .Cfg(Cfg)
  ) u_admission (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i(reserve_valid),
      .reserve_cells_i(reserve_cells),
      .reserve_grant_o(reserve_grant),
      .reserve_take_i (issue_valid),
      .release_cells_i(release_cells),
      .reserved_o     (reserved_cells)
  );

  // Completion reassembly, with containment and the inbound barrier tied off
  tcl_cpl_reasm #(
      .Cfg        (Cfg),
      .cpl_beat_t (cpl_beat_t),
      .tag_issue_t(tag_issue_t),
      .tag_event_t(tag_event_t),
      .tag_write_t(tag_write_t),
      .rd_beat_t  (rd_beat_t)
  ) u_cpl_reasm (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_i               (ctrl_i),
      .cpl_valid_i          (cpl_valid),
      .cpl_i                (cpl),
      .cpl_malformed_i      (cpl_malformed),
      .cpl_ready_o          (cpl_ready),
      .issue_valid_i        (issue_valid),
      .issue_i              (issue),
      .entry_read_tag_o     (entry_read_tag),
      .entry_read_i         (entry_read),
      .tag_state_i          (tag_state),
      .rmw_write_o          (rmw_write),
      .pick_write_o         (pick_write),
      .retire_write_o       (retire_write),
      .expire_valid_i       (expire_valid),
      .expire_i             (expire),
      .expire_ready_o       (expire_ready),
      .flush_valid_i        (1'b0),
      .flush_i              ('0),
      .flush_ready_o        (flush_ready),
      .contained_i          (1'b0),
      .inbound_posted_seq_i (inbound_posted_seq),
      .inbound_visible_seq_i(inbound_visible_seq),
      .release_cells_o      (release_cells),
      .rd_valid_o           (rd_valid_o),
      .rd_beat_o            (rd_beat_o),
      .rd_ready_i           (rd_ready_i),
      .rd_urgent_o          (rd_urgent_o),
      .cfg_retire_o         (cfg_retire),
      .events_o             (reasm_events),
      .free_cells_o         (free_cells)
  );

  // Non-posted queue; no posted TLP exists yet, so every barrier is already passed
  tcl_np_queue #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t)
  ) u_np_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .np_valid_i       (np_valid),
      .np_hdr_i         (np_hdr),
      .np_ready_o       (np_ready),
      .posted_seq_i     ('0),
      .posted_sent_seq_i('0),
      .head_valid_o     (np_head_valid),
      .head_hdr_o       (np_head_hdr),
      .head_ready_i     (np_head_ready)
  );

  // Transmit arbiter
  tcl_tx_arb #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t)
  ) u_tx_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .posted_valid_i    (1'b0),
      .posted_i          ('0),
      .posted_ready_o    (posted_ready),
      .np_valid_i        (np_head_valid),
      .np_hdr_i          (np_head_hdr),
      .np_ready_o        (np_head_ready),
      .cpl_valid_i       (ib_cpl_valid),
      .cpl_i             (ib_cpl),
      .cpl_ready_o       (ib_cpl_ready),
      .tx_need_valid_o   (tx_need_valid),
      .tx_need_hdr_o     (tx_need_hdr),
      .tx_need_data_o    (tx_need_data),
      .tx_ok_i           (tx_ok),
      .tx_consume_valid_o(tx_consume_valid),
      .tx_consume_class_o(tx_consume_class),
      .tx_consume_data_o (tx_consume_data),
      .tx_valid_o        (tx_valid_o),
      .tx_o              (tx_o),
      .tx_ready_i        (tx_ready_i)
  );

  // Credits
  tcl_fc_manager #(
      .Cfg(Cfg)
  ) u_fc_manager (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_up_i         (link_up_i),
      .fc_update_i       (fc_update_i),
      .fc_advert_o       (fc_advert_o),
      .fc_release_o      (fc_release_o),
      .tx_need_valid_i   (tx_need_valid),
      .tx_need_hdr_i     (tx_need_hdr),
      .tx_need_data_i    (tx_need_data),
      .tx_ok_o           (tx_ok),
      .tx_consume_valid_i(tx_consume_valid),
      .tx_consume_class_i(tx_consume_class),
      .tx_consume_data_i (tx_consume_data),
      .rx_take_valid_i   (rx_take_valid),
      .rx_take_class_i   (rx_take_class),
      .rx_take_data_i    (rx_take_data),
      .rx_release_valid_i(rx_release_valid),
      .rx_release_class_i(rx_release_class),
      .rx_release_data_i (rx_release_data),
      .rx_overflow_o     (rx_overflow)
  );

  // Receive parser
  tcl_rx_parser #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .cpl_beat_t(cpl_beat_t)
  ) u_rx_parser (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .contained_i        (contained_o),
      .rx_valid_i         (rx_valid_i),
      .rx_i               (rx_i),
      .rx_ready_o         (rx_ready_o),
      .cpl_valid_o        (cpl_valid),
      .cpl_o              (cpl),
      .cpl_malformed_o    (cpl_malformed),
      .cpl_ready_i        (cpl_ready),
      .posted_data_valid_o(ib_posted_data_valid),
      .posted_data_o      (ib_posted_data),
      .posted_valid_o     (ib_posted_valid),
      .posted_o           (ib_posted),
      .posted_room_i      (ib_posted_room),
      .np_valid_o         (ib_np_valid),
      .np_o               (ib_np),
      .np_room_i          (ib_np_room),
      .posted_seq_o       (inbound_posted_seq),
      .rx_take_valid_o    (rx_take_valid),
      .rx_take_class_o    (rx_take_class),
      .rx_take_data_o     (rx_take_data),
      .rx_release_valid_o (rx_parser_release_valid),
      .rx_release_class_o (rx_parser_release_class),
      .rx_release_data_o  (rx_parser_release_data),
      .malformed_o        (rx_malformed),
      .unexpected_cpl_o   (rx_unexpected_cpl),
      .dropped_request_o  (rx_dropped_request),
      .errors_o           (rx_errors)
  );

  // Credits of dropped requests are released by the parser, and those of queued requests by
  // the engine, which waits a cycle when both release at once
  assign rx_release_valid = rx_parser_release_valid || ib_release_valid;
  assign rx_release_class = rx_parser_release_valid ? rx_parser_release_class : ib_release_class;
  assign rx_release_data = rx_parser_release_valid ? rx_parser_release_data : ib_release_data;

  // Inbound engine and its completer
  tcl_ib_engine #(
      .Cfg     (Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t (dma_w_t)
  ) u_ib_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .ib_ctrl_i          (ib_ctrl_i),
      .port_i             (port_index_i),
      .contained_i        (contained_o),
      .posted_data_valid_i(ib_posted_data_valid),
      .posted_data_i      (ib_posted_data),
      .posted_valid_i     (ib_posted_valid),
      .posted_i           (ib_posted),
      .posted_room_o      (ib_posted_room),
      .np_valid_i         (ib_np_valid),
      .np_i               (ib_np),
      .np_room_o          (ib_np_room),
      .release_valid_o    (ib_release_valid),
      .release_class_o    (ib_release_class),
      .release_data_o     (ib_release_data),
      .release_ready_i    (!rx_parser_release_valid),
      .aw_valid_o         (dma_aw_valid_o),
      .aw_o               (dma_aw_o),
      .aw_ready_i         (dma_aw_ready_i),
      .w_valid_o          (dma_w_valid_o),
      .w_o                (dma_w_o),
      .w_ready_i          (dma_w_ready_i),
      .b_valid_i          (dma_b_valid_i),
      .b_resp_i           (dma_b_resp_i),
      .ar_valid_o         (dma_ar_valid_o),
      .ar_o               (dma_ar_o),
      .ar_ready_i         (dma_ar_ready_i),
      .read_valid_o       (ib_read_valid),
      .read_o             (ib_read),
      .read_ready_i       (ib_read_ready),
      .cpl_reserve_valid_o(ib_cpl_reserve_valid),
      .cpl_reserve_dws_o  (ib_cpl_reserve_dws),
      .cpl_reserve_tlps_o (ib_cpl_reserve_tlps),
      .cpl_grant_i        (ib_cpl_grant),
      .msg_valid_o        (msg_valid_o),
      .msg_o              (msg_o),
      .msg_ready_i        (msg_ready_i),
      .visible_seq_o      (inbound_visible_seq),
      .errors_o           (ib_errors)
  );

  tcl_ib_completer #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .dma_r_t   (dma_r_t)
  ) u_ib_completer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .contained_i (contained_o),
      .read_valid_i(ib_read_valid),
      .read_i      (ib_read),
      .read_ready_o(ib_read_ready),
      .r_valid_i   (dma_r_valid_i),
      .r_i         (dma_r_i),
      .r_ready_o   (dma_r_ready_o),
      .cpl_valid_o (ib_cpl_valid),
      .cpl_o       (ib_cpl),
      .cpl_ready_i (ib_cpl_ready),
      .unused_valid_o(ib_cpl_unused_valid),
      .unused_dws_o  (ib_cpl_unused_dws),
      .unused_tlps_o (ib_cpl_unused_tlps),
      .axi_error_o (ib_read_axi_error)
  );

  // Until the ordering queues hold the completion buffer, every reservation is granted and
  // completions go straight to the transmit arbiter, so R can wait behind this port's link
  assign ib_cpl_grant = ib_cpl_reserve_valid;

  // Events; a parser pulse and a reassembly pulse of one kind in one cycle count once
  always_comb begin
    events_o = reasm_events;
    events_o.malformed_cpl = reasm_events.malformed_cpl || rx_malformed;
    events_o.unexpected_cpl = reasm_events.unexpected_cpl || rx_unexpected_cpl;
    events_o.rx_overflow = reasm_events.rx_overflow || rx_overflow;
    events_o.decode_error = reasm_events.decode_error || rx_dropped_request ||
        ib_errors.unsupported_req;
  end

  // Gauges
  always_comb begin
    status_o = '0;
    status_o.free_cells = free_cells;
    status_o.reserved_cells = reserved_cells;
    status_o.outstanding_tags = outstanding_tags;
    status_o.link_up = link_up_i;
    status_o.contained = 1'b0;
  end

  assign link_disable_o = 1'b0;

  // Write path and containment, not built yet
  assign wr_req_ready_o = 1'b0;
  assign wr_data_ready_o = 1'b0;
  assign wr_resp_valid_o = 1'b0;
  assign wr_resp_o = '0;
  assign contained_o = 1'b0;
  assign reg_resp_o.rdata = '0;
  assign reg_resp_o.error = 1'b1;

  // Outputs with no consumer yet
  logic unused_port;
  assign unused_port = ^{posted_ready, flush_ready, wr_req_valid_i, wr_req_i,
                        wr_data_valid_i, wr_data_i, wr_resp_ready_i, dma_busy_i, reg_req_i,
                        rx_errors, ib_errors, ib_read_axi_error, ib_cpl_reserve_dws,
                        ib_cpl_reserve_tlps, ib_cpl_unused_valid, ib_cpl_unused_dws,
                        ib_cpl_unused_tlps};

endmodule
