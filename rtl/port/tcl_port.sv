`include "tcl_typedef.svh"

// One root port, with its outbound read and write engines, tag tracker, admission, reassembly,
// ordering queues and transmit arbiter, credit manager, receive parser, inbound engine, error
// log and containment. Peer traffic enters and leaves through the shared router.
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
    parameter type dma_r_t = logic,
    localparam int unsigned PortBits = Cfg.ports > 1 ? $clog2(Cfg.ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and register readback
    input  tcl_port_ctrl_t                     ctrl_i,
    input  tcl_ib_ctrl_t                       ib_ctrl_i,
    input  logic             [MaxPortBits-1:0] port_index_i,
    output tcl_port_status_t                   status_o,
    output tcl_port_events_t                   events_o,
    output tcl_port_events_t                   rx_events_o,
    output tcl_port_stats_t                    stats_o,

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
    output logic          dma_aw_valid_o,
    output dma_ax_t       dma_aw_o,
    input  logic          dma_aw_ready_i,
    output logic          dma_w_valid_o,
    output dma_w_t        dma_w_o,
    input  logic          dma_w_ready_i,
    input  logic          dma_b_valid_i,
    input  logic    [1:0] dma_b_resp_i,
    output logic          dma_ar_valid_o,
    output dma_ax_t       dma_ar_o,
    input  logic          dma_ar_ready_i,
    input  logic          dma_r_valid_i,
    input  dma_r_t        dma_r_i,
    output logic          dma_r_ready_o,

    // Message records after their inbound barrier, and block events, to the message unit
    output logic            msg_valid_o,
    output tcl_irq_record_t msg_o,
    input  logic            msg_ready_i,
    output logic            event_valid_o,
    output tcl_irq_record_t event_o,
    input  logic            event_ready_i,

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
    output tcl_fc_advert_t  fc_advert_o,

    // Peer router: window decode and the requests and completions the receive side sends it
    output logic      [AddrBits-1:0] decode_addr_o,
    input  logic                     decode_hit_i,
    input  logic                     decode_allowed_i,
    input  logic      [PortBits-1:0] decode_target_i,
    output logic                     p2p_posted_valid_o,
    output tlp_beat_t                p2p_posted_o,
    output logic      [PortBits-1:0] p2p_posted_target_o,
    output logic                     p2p_posted_bad_o,
    input  logic                     p2p_posted_ready_i,
    input  logic                     p2p_posted_retire_i,
    output logic                     p2p_np_valid_o,
    output tlp_beat_t                p2p_np_o,
    output logic      [PortBits-1:0] p2p_np_target_o,
    input  logic                     p2p_np_ready_i,
    output logic                     p2p_cpl_valid_o,
    output tlp_beat_t                p2p_cpl_o,
    output logic                     p2p_cpl_bad_o,
    input  logic                     p2p_cpl_ready_i,

    // Peer router: traffic for this port's ordering queues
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

    // Peer router: its events at this port, and this port's timer wheel tick
    input  logic         peer_unexpected_i,
    input  tcl_tlp_hdr_t peer_unexpected_hdr_i,
    input  logic         peer_timeout_i,
    output logic         tick_o
);

  localparam int unsigned TagBits = tcl_tag_bits(Cfg);
  localparam int unsigned CellBits = tcl_cell_bits(Cfg);
  // Cycles from a completion beat entering the reassembly engine to its event pulse
  localparam int unsigned ReasmStages = 3;
  // Cycles the receive side must have held no completion before a quarantined tag is lent
  localparam int unsigned LendDelay = ReasmStages + 1;

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [Cfg.data_bits-1:0] data_t;
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
  `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)
  `TCL_TYPEDEF_CFG_WR(cfg_wr_t, id_t)
  `TCL_TYPEDEF_CFG_WR_DONE(cfg_wr_done_t, id_t)
  `TCL_TYPEDEF_POSTED_BEAT(posted_beat_t, tlp_beat_t)

  // Tags and reservations
  logic                                                           free_valid;
  tag_t                                                           free_tag;
  logic                                                           reserve_valid;
  logic               [  PieceCellBits-1:0]                       reserve_cells;
  logic                                                           reserve_grant;
  logic                                                           issue_valid;
  tag_issue_t                                                     issue;
  logic                                                           cfg_retire;
  logic                                                           reserve_take;
  logic                                                           crs_wait_valid;
  tag_t                                                           crs_wait_tag;
  logic                                                           crs_reissue;
  tag_t                                                           entry_read_tag;
  tag_issue_t                                                     entry_read;
  tcl_tag_state_e     [       Cfg.tags-1:0]                       tag_state;
  tag_write_t                                                     rmw_write;
  tag_write_t                                                     pick_write;
  tag_write_t                                                     retire_write;
  tag_write_t                                                     answer_write;
  logic                                                           expire_valid;
  tag_event_t                                                     expire;
  logic                                                           expire_ready;
  logic               [         CellBits:0]                       release_cells;
  logic               [               12:0]                       reserved_cells;
  logic               [               12:0]                       free_cells;
  logic               [       MaxTagBits:0]                       outstanding_tags;

  // Requests toward the link
  logic                                                           np_valid;
  tcl_tlp_hdr_t                                                   np_hdr;
  tcl_np_data_t                                                   np_data;
  logic                                                           np_ready;

  // Credits
  logic               [                2:0]                       tx_need_valid;
  logic               [                2:0][       FcHdrBits-1:0] tx_need_hdr;
  logic               [                2:0][      FcDataBits-1:0] tx_need_data;
  logic               [                2:0]                       tx_ok;
  logic                                                           tx_consume_valid;
  tcl_fc_class_e                                                  tx_consume_class;
  logic               [     FcDataBits-1:0]                       tx_consume_data;
  logic                                                           rx_take_valid;
  tcl_fc_class_e                                                  rx_take_class;
  logic               [     FcDataBits-1:0]                       rx_take_data;
  logic                                                           rx_release_valid;
  tcl_fc_class_e                                                  rx_release_class;
  logic               [     FcDataBits-1:0]                       rx_release_data;
  logic                                                           rx_overflow;
  logic                                                           rx_owed;
  logic                                                           link_hold;

  // Completions
  logic                                                           cpl_valid;
  cpl_beat_t                                                      cpl;
  logic                                                           cpl_malformed;
  logic                                                           cpl_ready;
  logic               [                1:0]                       event_asks;
  logic                                                           pair_doubt;
  logic                                                           rx_malformed;
  logic                                                           rx_dropped_request;
  tcl_port_events_t                                               reasm_events;

  // Inbound requests
  logic                                                           ib_posted_data_valid;
  data_t                                                          ib_posted_data;
  logic                                                           ib_posted_valid;
  tcl_ib_posted_t                                                 ib_posted;
  logic                                                           ib_posted_room;
  logic                                                           ib_np_valid;
  tcl_ib_np_t                                                     ib_np;
  logic                                                           ib_np_room;
  logic               [  PostedSeqBits-1:0]                       cpl_posted_seq;
  logic               [  PostedSeqBits-1:0]                       inbound_visible_seq;
  logic                                                           rx_parser_release_valid;
  tcl_fc_class_e                                                  rx_parser_release_class;
  logic               [     FcDataBits-1:0]                       rx_parser_release_data;
  logic                                                           ib_release_valid;
  tcl_fc_class_e                                                  ib_release_class;
  logic               [     FcDataBits-1:0]                       ib_release_data;
  logic                                                           ib_read_valid;
  tcl_ib_read_t                                                   ib_read;
  logic                                                           ib_read_ready;
  logic                                                           ib_cpl_reserve_valid;
  logic               [               10:0]                       ib_cpl_reserve_dws;
  logic               [                5:0]                       ib_cpl_reserve_tlps;
  logic                                                           ib_cpl_valid;
  tlp_beat_t                                                      ib_cpl;
  tcl_rx_errors_t                                                 rx_errors;
  tcl_ib_errors_t                                                 ib_errors;
  logic                                                           ib_read_axi_error;
  logic                                                           ib_completer_busy;

  // Host writes
  logic                                                           posted_valid;
  posted_beat_t                                                   posted;
  logic                                                           posted_take;
  logic                                                           write_idle;
  logic                                                           cfg_wr_valid;
  cfg_wr_t                                                        cfg_wr;
  logic                                                           cfg_wr_ready;
  logic                                                           cfg_wr_done_valid;
  cfg_wr_done_t                                                   cfg_wr_done;
  logic                                                           cfg_wr_done_ready;

  // Errors and containment
  tcl_err_report_t    [     ErrSources-1:0]                       err_report;
  tcl_tlp_hdr_t                                                   rx_hdr_q;
  tcl_tlp_hdr_t                                                   rx_hdr_prev_q;
  tcl_cpl_hdr_t       [    ReasmStages-1:0]                       cpl_hdr_q;
  logic               [    ReasmStages-1:0]                       cpl_sop_q;
  logic                                                           contain_trigger;
  logic                                                           release_request;
  logic                                                           release_pending;
  logic                                                           contain_entered;
  tcl_contain_state_e                                             contain_state;
  logic                                                           contained;
  logic                                                           link_down;
  logic                                                           link_lost;
  logic                                                           rx_open_q;
  logic               [      LendDelay-1:0]                       rx_drained_q;
  logic                                                           lend;
  logic                                                           flush_valid;
  tag_event_t                                                     flush;
  logic                                                           flush_ready;
  logic               [CreditStallBits-1:0]                       credit_stall_cycles;

  // Traffic statistics
  tcl_fc_class_e                                                  tx_class_q;
  logic               [PayloadByteBits-1:0]                       tx_bytes_q;
  tcl_fc_class_e                                                  rx_class_q;
  logic               [PayloadByteBits-1:0]                       rx_bytes_q;
  tcl_port_stats_t                                                stats_q;
  tcl_hdr_dw0_t                                                   tx_dw0;
  tcl_hdr_dw0_t                                                   rx_dw0;

  // Inbound error reports
  tcl_err_report_t                                                inbound_report;
  logic                                                           dma_write_error;
  logic                                                           dma_read_error;
  logic                                                           late_dropped;

  // Ordering queues
  logic               [   OrderSources-1:0][SourceWeightBits-1:0] order_weight;
  logic                                                           posted_ready;
  logic                                                           ib_cpl_ready;
  logic                                                           ib_cpl_grant;
  logic                                                           credit_stall;
  logic                                                           queues_empty;

  assign order_weight[OrderHost] = ctrl_i.order_host_weight;
  assign order_weight[OrderPeer] = ctrl_i.order_peer_weight;

  // Outbound reads
  tcl_ob_read #(
      .Cfg        (Cfg),
      .rd_req_t   (rd_req_t),
      .cfg_wr_t   (cfg_wr_t),
      .tag_issue_t(tag_issue_t)
  ) u_ob_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_req_ready_o (rd_req_ready_o),
      .cfg_wr_valid_i (cfg_wr_valid),
      .cfg_wr_i       (cfg_wr),
      .cfg_wr_ready_o (cfg_wr_ready),
      .free_valid_i   (free_valid),
      .free_tag_i     (free_tag),
      .reserve_valid_o(reserve_valid),
      .reserve_cells_o(reserve_cells),
      .reserve_grant_i(reserve_grant),
      .reserve_take_o (reserve_take),
      .np_valid_o     (np_valid),
      .np_hdr_o       (np_hdr),
      .np_data_o      (np_data),
      .np_ready_i     (np_ready),
      .issue_valid_o  (issue_valid),
      .issue_o        (issue),
      .cfg_retire_i   (cfg_retire),
      .crs_reissue_i  (crs_reissue)
  );

  // Host writes
  tcl_ob_write #(
      .Cfg          (Cfg),
      .wr_req_t     (wr_req_t),
      .wr_data_t    (wr_data_t),
      .wr_resp_t    (wr_resp_t),
      .cfg_wr_t     (cfg_wr_t),
      .cfg_wr_done_t(cfg_wr_done_t),
      .posted_beat_t(posted_beat_t)
  ) u_ob_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .contained_i        (contained),
      .wr_req_valid_i     (wr_req_valid_i),
      .wr_req_i           (wr_req_i),
      .wr_req_ready_o     (wr_req_ready_o),
      .wr_data_valid_i    (wr_data_valid_i),
      .wr_data_i          (wr_data_i),
      .wr_data_ready_o    (wr_data_ready_o),
      .wr_resp_valid_o    (wr_resp_valid_o),
      .wr_resp_o          (wr_resp_o),
      .wr_resp_ready_i    (wr_resp_ready_i),
      .cfg_wr_valid_o     (cfg_wr_valid),
      .cfg_wr_o           (cfg_wr),
      .cfg_wr_ready_i     (cfg_wr_ready),
      .cfg_wr_done_valid_i(cfg_wr_done_valid),
      .cfg_wr_done_i      (cfg_wr_done),
      .cfg_wr_done_ready_o(cfg_wr_done_ready),
      .posted_valid_o     (posted_valid),
      .posted_o           (posted),
      .posted_ready_i     (posted_ready),
      .posted_take_o      (posted_take),
      .idle_o             (write_idle)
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
      .contained_i     (contained),
      .link_lost_i     (link_lost),
      .lend_i          (lend),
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
      .answer_write_i  (answer_write),
      .expire_valid_o  (expire_valid),
      .expire_o        (expire),
      .expire_ready_i  (expire_ready),
      .crs_wait_valid_i(crs_wait_valid),
      .crs_wait_tag_i  (crs_wait_tag),
      .outstanding_o   (outstanding_tags),
      .tick_o          (tick_o)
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
      .reserve_take_i (reserve_take),
      .release_cells_i(release_cells),
      .reserved_o     (reserved_cells)
  );

  // Completion reassembly
  tcl_cpl_reasm #(
      .Cfg          (Cfg),
      .cpl_beat_t   (cpl_beat_t),
      .tag_issue_t  (tag_issue_t),
      .tag_event_t  (tag_event_t),
      .tag_write_t  (tag_write_t),
      .rd_beat_t    (rd_beat_t),
      .cfg_wr_done_t(cfg_wr_done_t)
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
      .answer_write_o       (answer_write),
      .expire_valid_i       (expire_valid),
      .expire_i             (expire),
      .expire_ready_o       (expire_ready),
      .flush_valid_i        (flush_valid),
      .flush_i              (flush),
      .flush_ready_o        (flush_ready),
      .event_asks_o         (event_asks),
      .pair_doubt_o         (pair_doubt),
      .contained_i          (contained),
      .cpl_posted_seq_i     (cpl_posted_seq),
      .inbound_visible_seq_i(inbound_visible_seq),
      .release_cells_o      (release_cells),
      .rd_valid_o           (rd_valid_o),
      .rd_beat_o            (rd_beat_o),
      .rd_ready_i           (rd_ready_i),
      .rd_urgent_o          (rd_urgent_o),
      .cfg_retire_o         (cfg_retire),
      .cfg_wr_done_valid_o  (cfg_wr_done_valid),
      .cfg_wr_done_o        (cfg_wr_done),
      .cfg_wr_done_ready_i  (cfg_wr_done_ready),
      .crs_wait_valid_o     (crs_wait_valid),
      .crs_wait_tag_o       (crs_wait_tag),
      .crs_reissue_o        (crs_reissue),
      .events_o             (reasm_events),
      .free_cells_o         (free_cells)
  );

  // Ordering queues and transmit arbiter
  tcl_ob_order #(
      .Cfg          (Cfg),
      .tlp_beat_t   (tlp_beat_t),
      .posted_beat_t(posted_beat_t)
  ) u_ob_order (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .port_id_i               (ctrl_i.requester_id),
      .contained_i             (contained),
      .link_up_i               (link_up_i),
      .weight_i                (order_weight),
      .credit_stall_cycles_i   (credit_stall_cycles),
      .credit_stall_o          (credit_stall),
      .queues_empty_o          (queues_empty),
      .posted_valid_i          (posted_valid),
      .posted_i                (posted),
      .posted_ready_o          (posted_ready),
      .posted_take_i           (posted_take),
      .np_valid_i              (np_valid),
      .np_hdr_i                (np_hdr),
      .np_data_i               (np_data),
      .np_ready_o              (np_ready),
      .ib_cpl_valid_i          (ib_cpl_valid),
      .ib_cpl_i                (ib_cpl),
      .ib_cpl_ready_o          (ib_cpl_ready),
      .ib_cpl_reserve_valid_i  (ib_cpl_reserve_valid),
      .ib_cpl_reserve_dws_i    (ib_cpl_reserve_dws),
      .ib_cpl_reserve_tlps_i   (CplTlpBits'(ib_cpl_reserve_tlps)),
      .ib_cpl_grant_o          (ib_cpl_grant),
      .ib_cpl_unused_valid_i   (1'b0),
      .ib_cpl_unused_dws_i     ('0),
      .ib_cpl_unused_tlps_i    ('0),
      .peer_posted_valid_i     (peer_posted_valid_i),
      .peer_posted_i           (peer_posted_i),
      .peer_posted_ready_o     (peer_posted_ready_o),
      .peer_np_valid_i         (peer_np_valid_i),
      .peer_np_i               (peer_np_i),
      .peer_np_ready_o         (peer_np_ready_o),
      .peer_cpl_valid_i        (peer_cpl_valid_i),
      .peer_cpl_i              (peer_cpl_i),
      .peer_cpl_ready_o        (peer_cpl_ready_o),
      .peer_cpl_reserve_valid_i(peer_cpl_reserve_valid_i),
      .peer_cpl_reserve_dws_i  (peer_cpl_reserve_dws_i),
      .peer_cpl_reserve_tlps_i (peer_cpl_reserve_tlps_i),
      .peer_cpl_grant_o        (peer_cpl_grant_o),
      .peer_cpl_unused_valid_i (peer_cpl_unused_valid_i),
      .peer_cpl_unused_dws_i   (peer_cpl_unused_dws_i),
      .peer_cpl_unused_tlps_i  (peer_cpl_unused_tlps_i),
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
      .rx_overflow_o     (rx_overflow),
      .rx_owed_o         (rx_owed),
      .link_hold_o       (link_hold)
  );

  // Receive parser
  tcl_rx_parser #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .cpl_beat_t(cpl_beat_t)
  ) u_rx_parser (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl_i),
      .contained_i         (contained_o),
      .rx_valid_i          (rx_valid_i),
      .rx_i                (rx_i),
      .rx_ready_o          (rx_ready_o),
      .cpl_valid_o         (cpl_valid),
      .cpl_o               (cpl),
      .cpl_malformed_o     (cpl_malformed),
      .cpl_ready_i         (cpl_ready),
      .event_asks_i        (event_asks),
      .pair_doubt_i        (pair_doubt),
      .cpl_posted_seq_o    (cpl_posted_seq),
      .posted_data_valid_o (ib_posted_data_valid),
      .posted_data_o       (ib_posted_data),
      .posted_valid_o      (ib_posted_valid),
      .posted_o            (ib_posted),
      .posted_room_i       (ib_posted_room),
      .np_valid_o          (ib_np_valid),
      .np_o                (ib_np),
      .np_room_i           (ib_np_room),
      .rx_take_valid_o     (rx_take_valid),
      .rx_take_class_o     (rx_take_class),
      .rx_take_data_o      (rx_take_data),
      .rx_release_valid_o  (rx_parser_release_valid),
      .rx_release_class_o  (rx_parser_release_class),
      .rx_release_data_o   (rx_parser_release_data),
      .decode_addr_o       (decode_addr_o),
      .decode_hit_i        (decode_hit_i),
      .decode_allowed_i    (decode_allowed_i),
      .decode_target_i     (decode_target_i),
      .peer_posted_valid_o (p2p_posted_valid_o),
      .peer_posted_o       (p2p_posted_o),
      .peer_posted_target_o(p2p_posted_target_o),
      .peer_posted_bad_o   (p2p_posted_bad_o),
      .peer_posted_ready_i (p2p_posted_ready_i),
      .peer_np_valid_o     (p2p_np_valid_o),
      .peer_np_o           (p2p_np_o),
      .peer_np_target_o    (p2p_np_target_o),
      .peer_np_ready_i     (p2p_np_ready_i),
      .peer_cpl_valid_o    (p2p_cpl_valid_o),
      .peer_cpl_o          (p2p_cpl_o),
      .peer_cpl_bad_o      (p2p_cpl_bad_o),
      .peer_cpl_ready_i    (p2p_cpl_ready_i),
      .malformed_o         (rx_malformed),
      .dropped_request_o   (rx_dropped_request),
      .errors_o            (rx_errors)
  );

  // Credits of dropped requests are released by the parser, and those of queued requests by
  // the engine, which waits a cycle when both release at once
  assign rx_release_valid = rx_parser_release_valid || ib_release_valid;
  assign rx_release_class = rx_parser_release_valid ? rx_parser_release_class : ib_release_class;
  assign rx_release_data  = rx_parser_release_valid ? rx_parser_release_data : ib_release_data;

  // Inbound engine and its completer
  tcl_ib_engine #(
      .Cfg     (Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t (dma_w_t)
  ) u_ib_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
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
      .read_valid_o       (ib_read_valid),
      .read_o             (ib_read),
      .read_ready_i       (ib_read_ready),
      .msg_valid_o        (msg_valid_o),
      .msg_o              (msg_o),
      .msg_ready_i        (msg_ready_i),
      .visible_seq_o      (inbound_visible_seq),
      .peer_retire_i      (p2p_posted_retire_i),
      .errors_o           (ib_errors)
  );

  tcl_ib_completer #(
      .Cfg       (Cfg),
      .tlp_beat_t(tlp_beat_t),
      .dma_ax_t  (dma_ax_t),
      .dma_r_t   (dma_r_t)
  ) u_ib_completer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .contained_i        (contained_o),
      .read_valid_i       (ib_read_valid),
      .read_i             (ib_read),
      .read_ready_o       (ib_read_ready),
      .ar_valid_o         (dma_ar_valid_o),
      .ar_o               (dma_ar_o),
      .ar_ready_i         (dma_ar_ready_i),
      .r_valid_i          (dma_r_valid_i),
      .r_i                (dma_r_i),
      .r_ready_o          (dma_r_ready_o),
      .cpl_reserve_valid_o(ib_cpl_reserve_valid),
      .cpl_reserve_dws_o  (ib_cpl_reserve_dws),
      .cpl_reserve_tlps_o (ib_cpl_reserve_tlps),
      .cpl_grant_i        (ib_cpl_grant),
      .cpl_valid_o        (ib_cpl_valid),
      .cpl_o              (ib_cpl),
      .cpl_ready_i        (ib_cpl_ready),
      .busy_o             (ib_completer_busy),
      .axi_error_o        (ib_read_axi_error)
  );

  // Events
  // The receive side and the router count beside the reassembly engine, so two pulses count
  // two. The inbound engine's unsupported requests ride on the reassembly engine's vector,
  // which never sets decode_error, so a parser drop in the same cycle counts on its own.
  always_comb begin
    events_o = reasm_events;
    events_o.decode_error = ib_errors.unsupported_req;
  end

  always_comb begin
    rx_events_o = '0;
    rx_events_o.malformed_cpl = rx_malformed;
    rx_events_o.unexpected_cpl = peer_unexpected_i;
    rx_events_o.timeout = peer_timeout_i;
    rx_events_o.rx_overflow = rx_overflow;
    rx_events_o.decode_error = rx_dropped_request;
  end

  // Traffic statistics
  // Class and size are taken from the sop header and counted at the eop beat, one flop behind
  // the handshake to keep the counters off the stream paths.
  assign tx_dw0 = tx_o.hdr[31:0];
  assign rx_dw0 = rx_i.hdr[31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_class_q <= FC_POSTED;
      tx_bytes_q <= '0;
      rx_class_q <= FC_POSTED;
      rx_bytes_q <= '0;
      stats_q <= '0;
    end else begin
      if (tx_valid_o && tx_ready_i && tx_o.sop) begin
        tx_class_q <= tcl_tlp_class(tx_dw0.fmt[1], tx_dw0.kind);
        tx_bytes_q <= tcl_tlp_payload_bytes(tx_dw0.fmt[1], tx_dw0.length);
      end
      if (rx_valid_i && rx_ready_o && rx_i.sop) begin
        rx_class_q <= tcl_tlp_class(rx_dw0.fmt[1], rx_dw0.kind);
        rx_bytes_q <= tcl_tlp_payload_bytes(rx_dw0.fmt[1], rx_dw0.length);
      end

      stats_q.tx_tlp <= tx_valid_o && tx_ready_i && tx_o.eop;
      stats_q.tx_class <= tx_o.sop ? tcl_tlp_class(tx_dw0.fmt[1], tx_dw0.kind) : tx_class_q;
      stats_q.tx_bytes <= tx_o.sop ? tcl_tlp_payload_bytes(
          tx_dw0.fmt[1], tx_dw0.length
      ) : tx_bytes_q;
      stats_q.rx_tlp <= rx_valid_i && rx_ready_o && rx_i.eop;
      stats_q.rx_class <= rx_i.sop ? tcl_tlp_class(rx_dw0.fmt[1], rx_dw0.kind) : rx_class_q;
      stats_q.rx_bytes <= rx_i.sop ? tcl_tlp_payload_bytes(
          rx_dw0.fmt[1], rx_dw0.length
      ) : rx_bytes_q;
      stats_q.write_burst <= wr_req_valid_i && wr_req_ready_o;
      stats_q.write_response <= wr_resp_valid_o && wr_resp_ready_i;
    end
  end

  assign stats_o = stats_q;

  logic unused_statistics;
  assign unused_statistics = ^{tx_dw0, rx_dw0};

  // Headers of the TLPs at fault
  // The parser pulses one cycle after the sop beat or the eop beat of a TLP, and the credit
  // manager one cycle later, so the last sop header and the one before serve both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_hdr_q <= '0;
      rx_hdr_prev_q <= '0;
      cpl_hdr_q <= '0;
      cpl_sop_q <= '0;
    end else begin
      if (rx_valid_i && rx_ready_o && rx_i.sop) rx_hdr_q <= rx_i.hdr;
      rx_hdr_prev_q <= rx_hdr_q;
      cpl_hdr_q <= {cpl_hdr_q[ReasmStages-2:0], cpl.hdr};
      cpl_sop_q <= {cpl_sop_q[ReasmStages-2:0], cpl_valid && cpl_ready && cpl.sop};
    end
  end

  // Error reports, one per source
  always_comb begin
    err_report = '0;

    err_report[ErrSrcParser].kinds[ERR_MALFORMED_TLP] = rx_malformed;
    err_report[ErrSrcParser].kinds[ERR_POISONED_REQ] = rx_errors.poisoned_req;
    err_report[ErrSrcParser].kinds[ERR_UNSUPPORTED_REQ] = rx_errors.unsupported_req;
    err_report[ErrSrcParser].hdr = rx_hdr_q;

    // A status the request does not allow is a CRS misuse or a malformed completion
    err_report[ErrSrcReasm].kinds[ERR_MALFORMED_TLP] = reasm_events.malformed_cpl
        && cpl_hdr_q[ReasmStages-1].status != CPL_CRS;
    err_report[ErrSrcReasm].kinds[ERR_CRS_CPL] = reasm_events.malformed_cpl
        && cpl_hdr_q[ReasmStages-1].status == CPL_CRS;
    err_report[ErrSrcReasm].kinds[ERR_UNEXPECTED_CPL] = reasm_events.unexpected_cpl;
    err_report[ErrSrcReasm].kinds[ERR_POISONED_CPL] = reasm_events.poisoned_cpl;
    err_report[ErrSrcReasm].kinds[ERR_UR_CPL] = reasm_events.ur_cpl;
    err_report[ErrSrcReasm].kinds[ERR_CA_CPL] = reasm_events.ca_cpl;
    err_report[ErrSrcReasm].kinds[ERR_TIMEOUT] = reasm_events.timeout;
    err_report[ErrSrcReasm].kinds[ERR_CPL_MISMATCH] = reasm_events.byte_count_error
        || reasm_events.lower_addr_error || reasm_events.rcb_error || reasm_events.payload_error;
    err_report[ErrSrcReasm].hdr = reasm_events.timeout ? '0 :
        tcl_cpl_hdr_encode(cpl_hdr_q[ReasmStages-1]);

    err_report[ErrSrcCredits].kinds[ERR_RX_OVERFLOW] = rx_overflow;
    err_report[ErrSrcCredits].hdr = rx_hdr_prev_q;

    err_report[ErrSrcQueues].kinds[ERR_CREDIT_STALL] = credit_stall;
    err_report[ErrSrcInbound] = inbound_report;
    err_report[ErrSrcDmaWrite].kinds[ERR_DMA_AXI_ERROR] = dma_write_error;
    err_report[ErrSrcDmaRead].kinds[ERR_DMA_AXI_ERROR] = dma_read_error;
    err_report[ErrSrcLink].kinds[ERR_LINK_DOWN] = link_down;

    err_report[ErrSrcPeer].kinds[ERR_UNEXPECTED_CPL] = peer_unexpected_i;
    err_report[ErrSrcPeer].kinds[ERR_TIMEOUT] = peer_timeout_i;
    err_report[ErrSrcPeer].hdr = peer_unexpected_i ? peer_unexpected_hdr_i : '0;
  end

  // Error records and registers
  tcl_err_log #(
      .Cfg(Cfg)
  ) u_err_log (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .reg_req_i            (reg_req_i),
      .reg_resp_o           (reg_resp_o),
      .report_i             (err_report),
      .late_dropped_i       (late_dropped),
      .contain_state_i      (contain_state),
      .contain_entered_i    (contain_entered),
      .release_pending_i    (release_pending),
      .trigger_o            (contain_trigger),
      .release_request_o    (release_request),
      .credit_stall_cycles_o(credit_stall_cycles),
      .event_valid_o        (event_valid_o),
      .event_o              (event_o),
      .event_ready_i        (event_ready_i)
  );

  // Containment
  tcl_contain #(
      .Cfg        (Cfg),
      .tag_event_t(tag_event_t)
  ) u_contain (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .trigger_i        (contain_trigger),
      .release_request_i(release_request),
      .link_up_i        (link_up_i),
      .link_hold_i      (link_hold),
      .dma_busy_i       (dma_busy_i || ib_completer_busy || rx_owed),
      .queues_empty_i   (queues_empty),
      .write_idle_i     (write_idle),
      .issue_valid_i    (issue_valid),
      .issue_tag_i      (issue.tag),
      .tag_state_i      (tag_state),
      .flush_valid_o    (flush_valid),
      .flush_o          (flush),
      .flush_ready_i    (flush_ready),
      .state_o          (contain_state),
      .contained_o      (contained),
      .link_disable_o   (link_disable_o),
      .release_pending_o(release_pending),
      .entered_o        (contain_entered),
      .link_down_o      (link_down),
      .link_lost_o      (link_lost)
  );

  assign contained_o = contained;

  // Tag loans. A completion received before the trigger can still be in the parser's FIFO,
  // or arrive as the rest of a TLP that began before it, and it must not meet a lent tag. Once
  // the port is contained with no TLP open and the FIFO empty, no completion can follow, and we
  // lend after the engine's stages have drained too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open_q <= 1'b0;
      rx_drained_q <= '0;
    end else begin
      if (rx_valid_i && rx_ready_o) rx_open_q <= !rx_i.eop;
      rx_drained_q <= contained ? {rx_drained_q[LendDelay-2:0],
          rx_drained_q[0] || (!rx_open_q && !cpl_valid)} : '0;
    end
  end

  assign lend = contained && rx_drained_q[LendDelay-1];

  // Inbound errors; the parser's share joins the parser report above
  always_comb begin
    inbound_report = '0;
    inbound_report.kinds[ERR_UNSUPPORTED_REQ] = ib_errors.unsupported_req;
    inbound_report.kinds[ERR_MSG_ERR_COR] = ib_errors.msg_err_cor;
    inbound_report.kinds[ERR_MSG_ERR_NONFATAL] = ib_errors.msg_err_nonfatal;
    inbound_report.kinds[ERR_MSG_ERR_FATAL] = ib_errors.msg_err_fatal;
    inbound_report.hdr = ib_errors.hdr;
  end

  assign dma_write_error = ib_errors.dma_axi_error;
  assign dma_read_error = ib_read_axi_error;
  assign late_dropped = rx_errors.late_dropped;

  // Gauges
  always_comb begin
    status_o = '0;
    status_o.free_cells = free_cells;
    status_o.reserved_cells = reserved_cells;
    status_o.outstanding_tags = outstanding_tags;
    status_o.link_up = link_up_i;
    status_o.contained = contained;
  end

  // Outputs with no consumer yet
  logic unused_port;
  assign unused_port = ^{rx_errors.hdr, rx_errors.malformed_tlp};

  if (OrderWeightBits != SourceWeightBits) begin : gen_weight_bits_check
    $error("ORDER_WEIGHT fields and the ordering queues' weights differ in width");
  end

`ifndef SYNTHESIS
  // The completion header delay line lines up with the reassembly engine's event pulses
  reasm_event_has_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reasm_events.unexpected_cpl || reasm_events.malformed_cpl || reasm_events.poisoned_cpl
      || reasm_events.ur_cpl || reasm_events.ca_cpl || reasm_events.byte_count_error
      || reasm_events.lower_addr_error || reasm_events.rcb_error || reasm_events.payload_error
      |-> cpl_sop_q[ReasmStages-1]);

  reasm_no_decode_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reasm_events.decode_error);

  stats_class_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stats_o.tx_class != 2'd3 && stats_o.rx_class != 2'd3);
`endif

endmodule
