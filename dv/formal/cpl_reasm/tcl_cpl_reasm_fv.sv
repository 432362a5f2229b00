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
    input logic                    [               SeqBits-1:0] inbound_posted_seq_i,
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

  // Completion beats carry no data here, since no property reads it
  cpl_beat_t cpl;

  always_comb begin
    cpl = '0;
    cpl.hdr = cpl_hdr_i;
    cpl.sop = cpl_beat_i[0];
    cpl.eop = cpl_beat_i[1];
    cpl.dw_count = cpl_dw_count_i;
  end

  // Issue records as the outbound read engine writes them: a memory read, a flush read, a
  // configuration read or a configuration write
  localparam logic [2:0] ShapeFlush = 3'd1;
  localparam logic [2:0] ShapeCfgRead = 3'd2;
  localparam logic [2:0] ShapeCfgWrite = 3'd3;

  tag_issue_t issue;
  logic [PieceCellBits-1:0] issue_cells;
  logic [ByteCountBits:0] issue_span;

  assign issue_span = (ByteCountBits + 1)'(issue_lower_addr_i[5:0]) +
      (ByteCountBits + 1)'(issue_byte_count_i) - 1'b1;

  always_comb begin
    issue = '0;
    issue.tag = issue_tag_i;
    issue.id = issue_id_i;
    issue.kind = REQ_MEM;
    issue.beats = issue_beats_i;
    issue.first_offset = issue_first_offset_i;
    issue.size = issue_size_i;
    issue.last = issue_last_i;
    issue.byte_count = issue_byte_count_i;
    issue.lower_addr = issue_lower_addr_i;
    issue.cells = PieceCellBits'(issue_span >> 6) + 1'b1;
    unique case (issue_shape_i)
      ShapeFlush: begin
        issue.flush = 1'b1;
        issue.byte_count = ByteCountBits'(1);
        issue.lower_addr = {issue_lower_addr_i[6:2], 2'b00};
        issue.cells = PieceCellBits'(1);
      end
      ShapeCfgRead: begin
        issue.kind = REQ_CFG0;
        issue.byte_count = ByteCountBits'(4);
        issue.lower_addr = '0;
        issue.cells = PieceCellBits'(1);
      end
      ShapeCfgWrite: begin
        issue.kind = REQ_CFG1;
        issue.write = 1'b1;
        issue.beats = 9'd1;
        issue.size = 3'd2;
        issue.last = 1'b1;
        issue.byte_count = ByteCountBits'(4);
        issue.lower_addr = '0;
        issue.cells = '0;
      end
      default: ;
    endcase
  end

  assign issue_cells = issue.cells;

  tag_event_t expire;
  tag_event_t flush;

  assign expire.kind = expire_retry_i ? EVENT_CRS_RETRY : EVENT_EXPIRE;
  assign expire.tag  = expire_tag_i;
  assign flush.kind  = EVENT_FLUSH;
  assign flush.tag   = flush_tag_i;

  // Tag tracker: tag states, the issue table and its registered read
  tcl_tag_state_e [Tags-1:0] state_q;
  tag_issue_t     [Tags-1:0] table_q;
  tag_t                      read_tag_q;
  tag_t                      entry_read_tag;
  tag_write_t                rmw_write;
  tag_write_t                pick_write;
  tag_write_t                retire_write;
  tag_write_t                answer_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {Tags{TAG_FREE}};
      table_q    <= '0;
      read_tag_q <= '0;
    end else begin
      read_tag_q <= entry_read_tag;
      if (issue_valid_i) begin
        state_q[issue.tag] <= TAG_WAITING;
        table_q[issue.tag] <= issue;
      end
      if (unquarantine_i) state_q[unquarantine_tag_i] <= TAG_FREE;
      if (rmw_write.valid) state_q[rmw_write.tag] <= rmw_write.state;
      if (pick_write.valid) state_q[pick_write.tag] <= pick_write.state;
      if (retire_write.valid) state_q[retire_write.tag] <= retire_write.state;
      if (answer_write.valid) state_q[answer_write.tag] <= answer_write.state;
    end
  end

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
      .entry_read_i         (table_q[read_tag_q]),
      .tag_state_i          (state_q),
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
      .inbound_posted_seq_i (inbound_posted_seq_i),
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

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // One configuration request outstanding, from its issue to its retire
  logic cfg_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pending_q <= 1'b0;
    end else if (issue_valid_i && issue_shape_i >= ShapeCfgRead) begin
      cfg_pending_q <= 1'b1;
    end else if (cfg_retire) begin
      cfg_pending_q <= 1'b0;
    end
  end

  // Reserved cells, taken at issue and given back by the sequencer
  logic [CellBits+1:0] reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (issue_valid_i ? (CellBits + 2)'(issue_cells) : '0) -
          (CellBits + 2)'(release_cells);
    end
  end

  // Completion packets start with sop and end with eop on the beat their Length gives, unless
  // the parser flags them malformed there. The parser holds a beat, an expiry and a flush until
  // each is taken.
  localparam int unsigned LaneBits = $clog2(DataBits / 32);

  logic           [         10:0] sop_length;
  logic           [10-LaneBits:0] sop_beats_left;
  logic           [10-LaneBits:0] beats_left_q;
  logic                           in_packet_q;
  logic                           cpl_held_q;
  logic           [          1:0] cpl_beat_q;
  tcl_cpl_hdr_t                   cpl_hdr_q;
  logic                           cpl_malformed_q;
  logic                           expire_held_q;
  tag_event_t                     expire_q;
  logic                           flush_held_q;
  tag_event_t                     flush_q;
  tcl_port_ctrl_t                 ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q     <= 1'b0;
      beats_left_q    <= '0;
      cpl_held_q      <= 1'b0;
      cpl_beat_q      <= '0;
      cpl_hdr_q       <= '0;
      cpl_malformed_q <= 1'b0;
      expire_held_q   <= 1'b0;
      expire_q        <= '0;
      flush_held_q    <= 1'b0;
      flush_q         <= '0;
    end else begin
      if (cpl_valid_i && cpl_ready) begin
        in_packet_q <= !cpl_beat_i[1];
        if (cpl_beat_i[0]) beats_left_q <= sop_beats_left;
        else if (beats_left_q != '0) beats_left_q <= beats_left_q - 1'b1;
      end
      cpl_held_q      <= cpl_valid_i && !cpl_ready;
      cpl_beat_q      <= cpl_beat_i;
      cpl_hdr_q       <= cpl_hdr_i;
      cpl_malformed_q <= cpl_malformed_i;
      expire_held_q   <= expire_valid_i && !expire_ready;
      expire_q        <= expire;
      flush_held_q    <= flush_valid_i && !flush_ready;
      flush_q         <= flush;
    end
  end

  // Port controls are register settings, held still here
  always_ff @(posedge clk_i) ctrl_q <= ctrl_i;

  assign sop_length = cpl_hdr_i.length == '0 ? 11'd1024 : {1'b0, cpl_hdr_i.length};
  assign sop_beats_left = cpl_hdr_i.with_data ? (11 - LaneBits)'((sop_length - 1'b1) >> LaneBits) :
      '0;

  always_comb begin
    if (rst_ni) begin
      assume (!started_q || ctrl_i == ctrl_q);

      // Outbound read to tracker: a FREE tag, and cells reserved by admission control
      assume (!issue_valid_i || state_q[issue_tag_i] == TAG_FREE);
      assume (!issue_valid_i || issue_shape_i <= ShapeCfgWrite);
      assume (!issue_valid_i || issue_beats_i != '0);
      assume (!issue_valid_i || issue_shape_i != 3'd0 ||
              issue_byte_count_i != '0 && issue_byte_count_i <= ByteCountBits'(4096));
      assume (!issue_valid_i || 32'(reserved_q) + 32'(issue_cells) <= Cells);
      assume (!issue_valid_i || issue_shape_i < ShapeCfgRead || !cfg_pending_q);
      assume (!unquarantine_i || state_q[unquarantine_tag_i] == TAG_QUARANTINED);
      assume (!(unquarantine_i && issue_valid_i && unquarantine_tag_i == issue_tag_i));

      // Receive parser
      assume (!cpl_valid_i || cpl_beat_i[0] == !in_packet_q);
      assume (!cpl_valid_i || !cpl_malformed_i || cpl_beat_i[1]);
      assume (!(cpl_valid_i && cpl_beat_i[1]) || cpl_malformed_i ||
              (cpl_beat_i[0] ? sop_beats_left == '0 : beats_left_q == 1'b1));
      assume (!cpl_held_q || cpl_valid_i && cpl_beat_i == cpl_beat_q && cpl_hdr_i == cpl_hdr_q &&
              cpl_malformed_i == cpl_malformed_q);

      // Timer wheel and containment
      assume (!expire_held_q || expire_valid_i && expire == expire_q);
      assume (!flush_held_q || flush_valid_i && flush == flush_q);
    end
  end

  // Ghost owner map: a cell is held from its take until the sequencer frees it
  logic  [Cells-1:0] held_q;
  logic              take;
  logic              want;
  cell_t             taken_cell;
  logic              free;
  cell_t             freed_cell;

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
    end
  end

  // Properties
  take_with_want :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || want);

  free_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free || held_q[freed_cell]);

  cell_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take || !held_q[taken_cell]);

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
