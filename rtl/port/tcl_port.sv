`include "tcl_typedef.svh"

// One root port, with its outbound read engine, tag tracker, admission, reassembly, ordering
// queues and transmit arbiter, credit manager and receive parser. The write, inbound and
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
    parameter type tlp_beat_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and register readback
    input  tcl_port_ctrl_t   ctrl_i,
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
  `TCL_TYPEDEF_POSTED_BEAT(posted_beat_t, tlp_beat_t)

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

  // Paths not built yet
  logic                                                 flush_ready;

  // Ordering queues; weights and the stall limit at their register reset values
  localparam logic [CreditStallBits-1:0] CreditStallReset = 24'h10_0000;

  logic              [OrderSources-1:0][SourceWeightBits-1:0] order_weight;
  logic                                                       posted_ready;
  logic                                                       ib_cpl_ready;
  logic                                                       ib_cpl_grant;
  logic                                                       peer_posted_ready;
  logic                                                       peer_np_ready;
  logic                                                       peer_cpl_ready;
  logic                                                       peer_cpl_grant;
  logic                                                       credit_stall;
  logic                                                       queues_empty;
  tcl_posted_count_t                                          posted_seq;
  tcl_posted_count_t                                          posted_sent_seq;

  assign order_weight = {OrderSources{SourceWeightBits'(1)}};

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
      .inbound_posted_seq_i ('0),
      .inbound_visible_seq_i('0),
      .release_cells_o      (release_cells),
      .rd_valid_o           (rd_valid_o),
      .rd_beat_o            (rd_beat_o),
      .rd_ready_i           (rd_ready_i),
      .rd_urgent_o          (rd_urgent_o),
      .cfg_retire_o         (cfg_retire),
      .events_o             (reasm_events),
      .free_cells_o         (free_cells)
  );

  // Ordering queues and transmit arbiter; the write, inbound, peer and containment inputs are
  // tied off until those units connect them
  tcl_ob_order #(
      .Cfg          (Cfg),
      .tlp_beat_t   (tlp_beat_t),
      .posted_beat_t(posted_beat_t)
  ) u_ob_order (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .port_id_i               (ctrl_i.requester_id),
      .contained_i             (1'b0),
      .weight_i                (order_weight),
      .credit_stall_cycles_i   (CreditStallReset),
      .credit_stall_o          (credit_stall),
      .queues_empty_o          (queues_empty),
      .posted_seq_o            (posted_seq),
      .posted_sent_seq_o       (posted_sent_seq),
      .posted_valid_i          (1'b0),
      .posted_i                ('0),
      .posted_ready_o          (posted_ready),
      .posted_take_i           (1'b0),
      .np_valid_i              (np_valid),
      .np_hdr_i                (np_hdr),
      .np_data_i               ('0),
      .np_ready_o              (np_ready),
      .ib_cpl_valid_i          (1'b0),
      .ib_cpl_i                ('0),
      .ib_cpl_ready_o          (ib_cpl_ready),
      .ib_cpl_reserve_valid_i  (1'b0),
      .ib_cpl_reserve_dws_i    ('0),
      .ib_cpl_reserve_tlps_i   ('0),
      .ib_cpl_grant_o          (ib_cpl_grant),
      .ib_cpl_unused_valid_i   (1'b0),
      .ib_cpl_unused_dws_i     ('0),
      .ib_cpl_unused_tlps_i    ('0),
      .peer_posted_valid_i     (1'b0),
      .peer_posted_i           ('0),
      .peer_posted_ready_o     (peer_posted_ready),
      .peer_np_valid_i         (1'b0),
      .peer_np_i               ('0),
      .peer_np_ready_o         (peer_np_ready),
      .peer_cpl_valid_i        (1'b0),
      .peer_cpl_i              ('0),
      .peer_cpl_ready_o        (peer_cpl_ready),
      .peer_cpl_reserve_valid_i(1'b0),
      .peer_cpl_reserve_dws_i  ('0),
      .peer_cpl_reserve_tlps_i ('0),
      .peer_cpl_grant_o        (peer_cpl_grant),
      .peer_cpl_unused_valid_i (1'b0),
      .peer_cpl_unused_dws_i   ('0),
      .peer_cpl_unused_tlps_i  ('0),
      .tx_need_valid_o         (tx_need_valid),
      .tx_need_hdr_o           (tx_need_hdr),
      .tx_need_data_o          (tx_need_data),
      .tx_ok_i                 (tx_ok),
      .tx_consume_valid_o      (tx_consume_valid),
      .tx_consume_class_o      (tx_consume_class),
      .tx_consume_data_o       (tx_consume_data),
      .tx_valid_o              (tx_valid_o),
      .tx_o                    (tx_o),
      .tx_ready_i              (tx_ready_i)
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
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl_i),
      .rx_valid_i        (rx_valid_i),
      .rx_i              (rx_i),
      .rx_ready_o        (rx_ready_o),
      .cpl_valid_o       (cpl_valid),
      .cpl_o             (cpl),
      .cpl_malformed_o   (cpl_malformed),
      .cpl_ready_i       (cpl_ready),
      .rx_take_valid_o   (rx_take_valid),
      .rx_take_class_o   (rx_take_class),
      .rx_take_data_o    (rx_take_data),
      .rx_release_valid_o(rx_release_valid),
      .rx_release_class_o(rx_release_class),
      .rx_release_data_o (rx_release_data),
      .malformed_o       (rx_malformed),
      .unexpected_cpl_o  (rx_unexpected_cpl),
      .dropped_request_o (rx_dropped_request)
  );

  // Events; a parser pulse and a reassembly pulse of one kind in one cycle count once
  always_comb begin
    events_o = reasm_events;
    events_o.malformed_cpl = reasm_events.malformed_cpl || rx_malformed;
    events_o.unexpected_cpl = reasm_events.unexpected_cpl || rx_unexpected_cpl;
    events_o.rx_overflow = reasm_events.rx_overflow || rx_overflow;
    events_o.decode_error = reasm_events.decode_error || rx_dropped_request;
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
  assign unused_port = ^{flush_ready, wr_req_valid_i, wr_req_i, wr_data_valid_i, wr_data_i,
                        wr_resp_ready_i, dma_busy_i, reg_req_i, posted_ready, ib_cpl_ready,
                        ib_cpl_grant, peer_posted_ready, peer_np_ready, peer_cpl_ready,
                        peer_cpl_grant, credit_stall, queues_empty, posted_seq,
                        posted_sent_seq};

endmodule
