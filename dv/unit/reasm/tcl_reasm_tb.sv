`include "tcl_typedef.svh"

// Unit testbench wrapper of the reassembly engine with flat ports for cocotb
module tcl_reasm_tb #(
    parameter int unsigned DataBits = 512,
    parameter int unsigned TagCount = 256,
    parameter int unsigned BufferKib = 64,
    parameter int unsigned AxiIdBits = 8,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(
        1, DataBits, TagCount, BufferKib, AxiIdBits
    ),
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned IssueBits = TagBits + IdBits + 2 + 1 + 1 + 1 + 9 + 6 + 3 + 1 +
        tcl_pkg::ByteCountBits + 7 + 3 + 3 + tcl_pkg::PieceCellBits,
    localparam int unsigned WriteBits = 1 + TagBits + 3,
    localparam int unsigned EventBits = 2 + TagBits
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         rcb_128_i,
    input  logic                                         error_all_ones_i,
    input  logic                                         crs_visible_i,
    input  logic [                                  7:0] crs_retry_limit_i,
    input  logic                                         cpl_valid_i,
    output logic                                         cpl_ready_o,
    input  logic                                         cpl_sop_i,
    input  logic                                         cpl_eop_i,
    input  logic [             tcl_pkg::DwCountBits-1:0] cpl_dw_count_i,
    input  logic [                         DataBits-1:0] cpl_data_i,
    input  logic [    $bits(tcl_pkg::tcl_cpl_hdr_t)-1:0] cpl_hdr_i,
    input  logic                                         cpl_malformed_i,
    input  logic                                         issue_valid_i,
    input  logic [                        IssueBits-1:0] issue_i,
    output logic [                          TagBits-1:0] entry_read_tag_o,
    input  logic [                        IssueBits-1:0] entry_read_i,
    input  logic [                           3*Tags-1:0] tag_state_i,
    output logic [                        WriteBits-1:0] rmw_write_o,
    output logic [                        WriteBits-1:0] pick_write_o,
    output logic [                        WriteBits-1:0] retire_write_o,
    output logic [                        WriteBits-1:0] answer_write_o,
    input  logic                                         expire_valid_i,
    input  logic [                        EventBits-1:0] expire_i,
    output logic                                         expire_ready_o,
    input  logic                                         flush_valid_i,
    input  logic [                        EventBits-1:0] flush_i,
    output logic                                         flush_ready_o,
    output logic [                                  1:0] event_asks_o,
    output logic                                         pair_doubt_o,
    input  logic                                         contained_i,
    input  logic [           tcl_pkg::PostedSeqBits-1:0] cpl_posted_seq_i,
    input  logic [           tcl_pkg::PostedSeqBits-1:0] inbound_visible_seq_i,
    output logic [                           CellBits:0] release_cells_o,
    output logic                                         rd_valid_o,
    input  logic                                         rd_ready_i,
    output logic [                           IdBits-1:0] rd_id_o,
    output logic [                         DataBits-1:0] rd_data_o,
    output logic [                                  1:0] rd_resp_o,
    output logic                                         rd_last_o,
    output logic                                         rd_tag_end_o,
    output logic                                         rd_urgent_o,
    output logic                                         cfg_retire_o,
    output logic                                         cfg_wr_done_valid_o,
    output logic [                           IdBits-1:0] cfg_wr_done_id_o,
    output logic [                                  1:0] cfg_wr_done_resp_o,
    input  logic                                         cfg_wr_done_ready_i,
    output logic                                         crs_wait_valid_o,
    output logic [                          TagBits-1:0] crs_wait_tag_o,
    output logic                                         crs_reissue_o,
    output logic [$bits(tcl_pkg::tcl_port_events_t)-1:0] events_o,
    output logic [                                 12:0] free_cells_o
);

  typedef logic [IdBits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [DataBits-1:0] data_t;
  `TCL_TYPEDEF_RD_BEAT(rd_beat_t, id_t, data_t)
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
  `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)
  `TCL_TYPEDEF_CFG_WR_DONE(cfg_wr_done_t, id_t)

  tcl_pkg::tcl_tag_state_e [Tags-1:0] tag_state;

  assign tag_state = tag_state_i;

  tcl_pkg::tcl_port_ctrl_t ctrl;
  cpl_beat_t cpl;
  rd_beat_t rd_beat;
  tcl_pkg::tcl_port_events_t events;
  cfg_wr_done_t cfg_wr_done;

  always_comb begin
    ctrl = '0;
    ctrl.rcb_128 = rcb_128_i;
    ctrl.error_all_ones = error_all_ones_i;
    ctrl.crs_visible = crs_visible_i;
    ctrl.crs_retry_limit = crs_retry_limit_i;
  end

  assign cpl.hdr = cpl_hdr_i;
  assign cpl.data = cpl_data_i;
  assign cpl.sop = cpl_sop_i;
  assign cpl.eop = cpl_eop_i;
  assign cpl.dw_count = cpl_dw_count_i;

  tcl_cpl_reasm #(
      .Cfg          (Cfg),
      .cpl_beat_t   (cpl_beat_t),
      .tag_issue_t  (tag_issue_t),
      .tag_event_t  (tag_event_t),
      .tag_write_t  (tag_write_t),
      .rd_beat_t    (rd_beat_t),
      .cfg_wr_done_t(cfg_wr_done_t)
  ) u_reasm (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_i               (ctrl),
      .cpl_valid_i          (cpl_valid_i),
      .cpl_i                (cpl),
      .cpl_malformed_i      (cpl_malformed_i),
      .cpl_ready_o          (cpl_ready_o),
      .issue_valid_i        (issue_valid_i),
      .issue_i              (tag_issue_t'(issue_i)),
      .entry_read_tag_o     (entry_read_tag_o),
      .entry_read_i         (tag_issue_t'(entry_read_i)),
      .tag_state_i          (tag_state),
      .rmw_write_o          (rmw_write_o),
      .pick_write_o         (pick_write_o),
      .retire_write_o       (retire_write_o),
      .answer_write_o       (answer_write_o),
      .expire_valid_i       (expire_valid_i),
      .expire_i             (tag_event_t'(expire_i)),
      .expire_ready_o       (expire_ready_o),
      .flush_valid_i        (flush_valid_i),
      .flush_i              (tag_event_t'(flush_i)),
      .flush_ready_o        (flush_ready_o),
      .event_asks_o         (event_asks_o),
      .pair_doubt_o         (pair_doubt_o),
      .contained_i          (contained_i),
      .cpl_posted_seq_i     (cpl_posted_seq_i),
      .inbound_visible_seq_i(inbound_visible_seq_i),
      .release_cells_o      (release_cells_o),
      .rd_valid_o           (rd_valid_o),
      .rd_beat_o            (rd_beat),
      .rd_ready_i           (rd_ready_i),
      .rd_urgent_o          (rd_urgent_o),
      .cfg_retire_o         (cfg_retire_o),
      .cfg_wr_done_valid_o  (cfg_wr_done_valid_o),
      .cfg_wr_done_o        (cfg_wr_done),
      .cfg_wr_done_ready_i  (cfg_wr_done_ready_i),
      .crs_wait_valid_o     (crs_wait_valid_o),
      .crs_wait_tag_o       (crs_wait_tag_o),
      .crs_reissue_o        (crs_reissue_o),
      .events_o             (events),
      .free_cells_o         (free_cells_o)
  );

  assign rd_id_o = rd_beat.id;
  assign rd_data_o = rd_beat.data;
  assign rd_resp_o = rd_beat.resp;
  assign rd_last_o = rd_beat.last;
  assign rd_tag_end_o = rd_beat.tag_end;
  assign events_o = events;
  assign cfg_wr_done_id_o = cfg_wr_done.id;
  assign cfg_wr_done_resp_o = cfg_wr_done.resp;

endmodule

