`include "tcl_typedef.svh"

// Formal wrapper of the whole reassembly engine with a model of the tag tracker

module tcl_cpl_reasm_fv #(
    parameter int unsigned Tags = 8,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(1, 256, Tags, 1, 1),
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned Cells = tcl_pkg::tcl_cells(Cfg),
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned SeqBits = tcl_pkg::PostedSeqBits
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input tcl_pkg::tcl_port_ctrl_t                              ctrl_i,
    input logic                                                 cpl_valid_i,
    input logic                    [                       1:0] cpl_beat_i,
    input tcl_pkg::tcl_cpl_hdr_t                                cpl_hdr_i,
    input logic                    [  tcl_pkg::DwCountBits-1:0] cpl_dw_count_i,
    input logic                                                 cpl_malformed_i,
    input logic                                                 issue_valid_i,
    input logic                    [               TagBits-1:0] issue_tag_i,
    input logic                                                 issue_id_i,
    input logic                    [                       2:0] issue_shape_i,
    input logic                    [                       8:0] issue_beats_i,
    input logic                    [                       5:0] issue_first_offset_i,
    input logic                    [                       2:0] issue_size_i,
    input logic                                                 issue_last_i,
    input logic                    [tcl_pkg::ByteCountBits-1:0] issue_byte_count_i,
    input logic                    [                       6:0] issue_lower_addr_i,
    input logic                                                 unquarantine_i,
    input logic                    [               TagBits-1:0] unquarantine_tag_i,
    input logic                                                 expire_valid_i,
    input logic                                                 expire_retry_i,
    input logic                    [               TagBits-1:0] expire_tag_i,
    input logic                                                 flush_valid_i,
    input logic                    [               TagBits-1:0] flush_tag_i,
    input logic                                                 contained_i,
    input logic                    [               SeqBits-1:0] cpl_posted_seq_i,
    input logic                    [               SeqBits-1:0] inbound_visible_seq_i,
    input logic                                                 rd_ready_i,
    input logic                                                 cfg_wr_done_ready_i
);

  import tcl_pkg::*;

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [CellBits-1:0] cell_t;
  typedef logic [DataBits-1:0] data_t;
  `TCL_TYPEDEF_RD_BEAT(rd_beat_t, id_t, data_t)
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
  `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)
  `TCL_TYPEDEF_CFG_WR_DONE(cfg_wr_done_t, id_t)

  // Legal inputs and the tag tracker
  cpl_beat_t                     cpl;
  tag_issue_t                    issue;
  tag_event_t                    expire;
  tag_event_t                    flush;
  tag_t                          entry_read_tag;
  tag_issue_t                    entry_read;
  tcl_tag_state_e   [  Tags-1:0] tag_state;
  tag_write_t                    rmw_write;
  tag_write_t                    pick_write;
  tag_write_t                    retire_write;
  tag_write_t                    answer_write;

  // Engine
  logic                          cpl_ready;
  logic                          expire_ready;
  logic                          flush_ready;
  logic             [CellBits:0] release_cells;
  logic                          rd_valid;
  rd_beat_t                      rd_beat;
  logic                          rd_urgent;
  logic                          cfg_retire;
  logic                          cfg_wr_done_valid;
  cfg_wr_done_t                  cfg_wr_done;
  logic                          crs_wait_valid;
  tag_t                          crs_wait_tag;
  logic                          crs_reissue;
  tcl_port_events_t              events;
  logic             [      12:0] free_cells;

  tcl_cpl_reasm #(
      .Cfg          (Cfg),
      .cpl_beat_t   (cpl_beat_t),
      .tag_issue_t  (tag_issue_t),
      .tag_event_t  (tag_event_t),
      .tag_write_t  (tag_write_t),
      .rd_beat_t    (rd_beat_t),
      .cfg_wr_done_t(cfg_wr_done_t)
  ) dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_i               (ctrl_i),
      .cpl_valid_i          (cpl_valid_i),
      .cpl_i                (cpl),
      .cpl_malformed_i      (cpl_malformed_i),
      .cpl_ready_o          (cpl_ready),
      .issue_valid_i        (issue_valid_i),
      .issue_i              (issue),
      .entry_read_tag_o     (entry_read_tag),
      .entry_read_i         (entry_read),
      .tag_state_i          (tag_state),
      .rmw_write_o          (rmw_write),
      .pick_write_o         (pick_write),
      .retire_write_o       (retire_write),
      .answer_write_o       (answer_write),
      .expire_valid_i       (expire_valid_i),
      .expire_i             (expire),
      .expire_ready_o       (expire_ready),
      .flush_valid_i        (flush_valid_i),
      .flush_i              (flush),
      .flush_ready_o        (flush_ready),
      .contained_i          (contained_i),
      .cpl_posted_seq_i     (cpl_posted_seq_i),
      .inbound_visible_seq_i(inbound_visible_seq_i),
      .release_cells_o      (release_cells),
      .rd_valid_o           (rd_valid),
      .rd_beat_o            (rd_beat),
      .rd_ready_i           (rd_ready_i),
      .rd_urgent_o          (rd_urgent),
      .cfg_retire_o         (cfg_retire),
      .cfg_wr_done_valid_o  (cfg_wr_done_valid),
      .cfg_wr_done_o        (cfg_wr_done),
      .cfg_wr_done_ready_i  (cfg_wr_done_ready_i),
      .crs_wait_valid_o     (crs_wait_valid),
      .crs_wait_tag_o       (crs_wait_tag),
      .crs_reissue_o        (crs_reissue),
      .events_o             (events),
      .free_cells_o         (free_cells)
  );

  tcl_fv_reasm_inputs #(
      .Cfg        (Cfg),
      .cpl_beat_t (cpl_beat_t),
      .tag_issue_t(tag_issue_t),
      .tag_event_t(tag_event_t),
      .tag_write_t(tag_write_t)
  ) u_inputs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_i              (ctrl_i),
      .cpl_valid_i         (cpl_valid_i),
      .cpl_beat_i          (cpl_beat_i),
      .cpl_hdr_i           (cpl_hdr_i),
      .cpl_dw_count_i      (cpl_dw_count_i),
      .cpl_malformed_i     (cpl_malformed_i),
      .cpl_ready_i         (cpl_ready),
      .cpl_o               (cpl),
      .cpl_length_o        (),
      .issue_valid_i       (issue_valid_i),
      .issue_tag_i         (issue_tag_i),
      .issue_id_i          (issue_id_i),
      .issue_shape_i       (issue_shape_i),
      .issue_beats_i       (issue_beats_i),
      .issue_first_offset_i(issue_first_offset_i),
      .issue_size_i        (issue_size_i),
      .issue_last_i        (issue_last_i),
      .issue_byte_count_i  (issue_byte_count_i),
      .issue_lower_addr_i  (issue_lower_addr_i),
      .issue_o             (issue),
      .unquarantine_i      (unquarantine_i),
      .unquarantine_tag_i  (unquarantine_tag_i),
      .entry_read_tag_i    (entry_read_tag),
      .entry_read_o        (entry_read),
      .rmw_write_i         (rmw_write),
      .pick_write_i        (pick_write),
      .retire_write_i      (retire_write),
      .answer_write_i      (answer_write),
      .tag_state_o         (tag_state),
      .table_o             (),
      .expire_valid_i      (expire_valid_i),
      .expire_retry_i      (expire_retry_i),
      .expire_tag_i        (expire_tag_i),
      .expire_ready_i      (expire_ready),
      .expire_o            (expire),
      .flush_valid_i       (flush_valid_i),
      .flush_tag_i         (flush_tag_i),
      .flush_ready_i       (flush_ready),
      .flush_o             (flush)
  );

  // Reserved cells, taken at issue and given back by the sequencer
  logic [PieceCellBits-1:0] issue_cells;
  logic [     CellBits+1:0] reserved_q;

  assign issue_cells = issue.cells;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (issue_valid_i ? (CellBits + 2)'(issue_cells) : '0) -
          (CellBits + 2)'(release_cells);
    end
  end

  // One configuration request outstanding, from its issue to its retire
  logic cfg_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pending_q <= 1'b0;
    end else if (issue_valid_i && issue.kind != REQ_MEM) begin
      cfg_pending_q <= 1'b1;
    end else if (cfg_retire) begin
      cfg_pending_q <= 1'b0;
    end
  end

  // Admission control: an issue only when its cells are free, and the outbound read engine's
  // single configuration request
  always_comb begin
    if (rst_ni) begin
      assume (!issue_valid_i || 32'(reserved_q) + 32'(issue_cells) <= Cells);
      assume (!issue_valid_i || issue.kind == REQ_MEM || !cfg_pending_q);
    end
  end

  // Ghost owner map: a cell is held from its take until the sequencer frees it
  logic  [Cells-1:0] held_q;
  logic              take;
  logic              want;
  cell_t             taken_cell;
  logic              free;
  cell_t             freed_cell;
  logic              pair_take;
  logic              pair_want;
  cell_t             pair_cell;

  assign pair_take  = dut.pair_take;
  assign pair_want  = dut.pair_want;
  assign pair_cell  = dut.pair_cell;
  assign take       = dut.row_take_cell;
  assign want       = dut.row_want_cell;
  assign taken_cell = dut.alloc_cell;
  assign free       = dut.free_valid;
  assign freed_cell = dut.free_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (free) held_q[freed_cell] <= 1'b0;
      if (take) held_q[taken_cell] <= 1'b1;
      if (pair_take) held_q[pair_cell] <= 1'b1;
    end
  end

  // Properties
  take_with_want :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || want);

  free_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free || held_q[freed_cell]);

  cell_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || !held_q[taken_cell]);

  pair_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pair_take || (pair_want && take && !held_q[pair_cell] && pair_cell != taken_cell));

  // Reach: cells freed by two different tags within the depth of the bounded check
  logic first_freed_q;
  tag_t first_tag_q;
  tag_t free_tag;

  assign free_tag = dut.u_sequencer.stream_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_freed_q <= 1'b0;
      first_tag_q   <= '0;
    end else if (free && !first_freed_q) begin
      first_freed_q <= 1'b1;
      first_tag_q   <= free_tag;
    end
  end

  cell_freed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free);

  second_tag_freed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      free && first_freed_q && free_tag != first_tag_q);

endmodule
