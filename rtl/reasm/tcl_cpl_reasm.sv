`include "tcl_reasm_typedef.svh"

// Completion reassembly engine of one root port. Completions are checked
// against their tag in a read-modify-write pipeline and their payload is
// written, realigned, into 64-byte cells linked per tag. A finished tag at
// the head of its AXI ID chain and past its inbound posted barrier enters the
// ready FIFO, and the R sequencer streams its cells as R beats and frees them.
// A configuration write past its barrier is answered beside the FIFO.
module tcl_cpl_reasm #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    parameter type cpl_beat_t = logic,
    parameter type tag_issue_t = logic,
    parameter type tag_event_t = logic,
    parameter type tag_write_t = logic,
    parameter type rd_beat_t = logic,
    parameter type cfg_wr_done_t = logic,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned SeqBits = tcl_pkg::PostedSeqBits
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  tcl_pkg::tcl_port_ctrl_t                 ctrl_i,
    input  logic                                    cpl_valid_i,
    input  cpl_beat_t                               cpl_i,
    input  logic                                    cpl_malformed_i,
    input  logic                      [SeqBits-1:0] cpl_posted_seq_i,
    output logic                                    cpl_ready_o,
    input  logic                                    issue_valid_i,
    input  tag_issue_t                              issue_i,
    output logic                      [TagBits-1:0] entry_read_tag_o,
    input  tag_issue_t                              entry_read_i,
    input  tcl_pkg::tcl_tag_state_e   [   Tags-1:0] tag_state_i,
    output tag_write_t                              rmw_write_o,
    output tag_write_t                              pick_write_o,
    output tag_write_t                              retire_write_o,
    output tag_write_t                              answer_write_o,
    input  logic                                    expire_valid_i,
    input  tag_event_t                              expire_i,
    output logic                                    expire_ready_o,
    input  logic                                    flush_valid_i,
    input  tag_event_t                              flush_i,
    output logic                                    flush_ready_o,
    output logic                      [        1:0] event_asks_o,
    output logic                                    pair_doubt_o,
    input  logic                                    contained_i,
    input  logic                      [SeqBits-1:0] inbound_visible_seq_i,
    output logic                      [ CellBits:0] release_cells_o,
    output logic                                    rd_valid_o,
    output rd_beat_t                                rd_beat_o,
    input  logic                                    rd_ready_i,
    output logic                                    rd_urgent_o,
    output logic                                    cfg_retire_o,
    output logic                                    cfg_wr_done_valid_o,
    output cfg_wr_done_t                            cfg_wr_done_o,
    input  logic                                    cfg_wr_done_ready_i,
    output logic                                    crs_wait_valid_o,
    output logic                      [TagBits-1:0] crs_wait_tag_o,
    output logic                                    crs_reissue_o,
    output tcl_pkg::tcl_port_events_t               events_o,
    output logic                      [       12:0] free_cells_o
);

  localparam int unsigned DataBits = Cfg.data_bits;
  localparam int unsigned BankBits = $clog2(tcl_pkg::CellBanks);

  `TCL_TYPEDEF_REASM_DONE(done_t, Cfg.axi_id_bits, CellBits)

  logic                 row_want_cell;
  logic                 row_take_cell;
  logic  [CellBits-1:0] alloc_cell;
  logic                 row_valid;
  logic                 row_hold;
  logic  [CellBits-1:0] row_cell;
  logic                 row_select;
  logic  [DataBits-1:0] row_data;
  logic                 row_poison;
  logic                 link_write;
  logic                 link_odd;
  logic  [CellBits-1:0] link_waddr;
  logic  [CellBits-1:0] link_wdata;
  logic                 pair_want;
  logic                 pair_take;
  logic  [CellBits-1:0] pair_cell;
  logic                 pair_ready;
  logic  [DataBits-1:0] spill_data;
  logic                 spill_row;
  logic                 spill_link_write;
  logic                 spill_link_odd;
  logic  [CellBits-1:0] spill_link_waddr;
  logic  [CellBits-1:0] spill_link_wdata;
  logic                 commit_valid;
  logic  [ TagBits-1:0] commit_tag;
  logic                 commit_hold;
  logic  [ SeqBits-1:0] commit_stamp;
  logic                 pass_valid;
  logic  [ TagBits-1:0] pass_tag;
  logic                 release_valid;
  logic  [ TagBits-1:0] release_tag;
  logic                 done_write;
  logic  [ TagBits-1:0] done_tag;
  done_t                done;
  logic                 ready_valid;
  logic  [ TagBits-1:0] ready_tag;
  logic                 ready_pop;
  logic                 write_done_valid;
  logic  [ TagBits-1:0] write_done_tag;
  logic                 read_want;
  logic  [BankBits-1:0] read_bank;
  logic                 read_yield;
  logic                 cell_read;
  logic  [CellBits-1:0] read_cell;
  logic                 read_row;
  logic  [DataBits-1:0] cell_data;
  logic                 cell_poison;
  logic                 link_read;
  logic                 link_read_odd;
  logic  [CellBits-1:0] link_raddr;
  logic  [CellBits-1:0] link_rdata;
  logic                 free_valid;
  logic  [CellBits-1:0] free_cell;

  tcl_reasm_rmw #(
      .Cfg        (Cfg),
      .cpl_beat_t (cpl_beat_t),
      .tag_issue_t(tag_issue_t),
      .tag_event_t(tag_event_t),
      .tag_write_t(tag_write_t),
      .done_t     (done_t)
  ) u_rmw (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_i               (ctrl_i),
      .cpl_valid_i          (cpl_valid_i),
      .cpl_i                (cpl_i),
      .cpl_malformed_i      (cpl_malformed_i),
      .cpl_posted_seq_i     (cpl_posted_seq_i),
      .cpl_ready_o          (cpl_ready_o),
      .issue_valid_i        (issue_valid_i),
      .issue_i              (issue_i),
      .entry_read_tag_o     (entry_read_tag_o),
      .entry_read_i         (entry_read_i),
      .tag_state_i          (tag_state_i),
      .rmw_write_o          (rmw_write_o),
      .expire_valid_i       (expire_valid_i),
      .expire_i             (expire_i),
      .expire_ready_o       (expire_ready_o),
      .flush_valid_i        (flush_valid_i),
      .flush_i              (flush_i),
      .flush_ready_o        (flush_ready_o),
      .event_asks_o         (event_asks_o),
      .inbound_visible_seq_i(inbound_visible_seq_i),
      .crs_wait_valid_o     (crs_wait_valid_o),
      .crs_wait_tag_o       (crs_wait_tag_o),
      .crs_reissue_o        (crs_reissue_o),
      .row_want_cell_o      (row_want_cell),
      .row_take_cell_o      (row_take_cell),
      .alloc_cell_i         (alloc_cell),
      .row_valid_o          (row_valid),
      .row_hold_o           (row_hold),
      .row_cell_o           (row_cell),
      .row_select_o         (row_select),
      .row_data_o           (row_data),
      .row_poison_o         (row_poison),
      .link_write_o         (link_write),
      .link_odd_o           (link_odd),
      .link_waddr_o         (link_waddr),
      .link_wdata_o         (link_wdata),
      .pair_want_o          (pair_want),
      .pair_take_o          (pair_take),
      .pair_cell_i          (pair_cell),
      .pair_ready_i         (pair_ready),
      .spill_data_o         (spill_data),
      .spill_row_o          (spill_row),
      .spill_link_write_o   (spill_link_write),
      .spill_link_odd_o     (spill_link_odd),
      .spill_link_waddr_o   (spill_link_waddr),
      .spill_link_wdata_o   (spill_link_wdata),
      .commit_valid_o       (commit_valid),
      .commit_tag_o         (commit_tag),
      .commit_hold_o        (commit_hold),
      .commit_stamp_o       (commit_stamp),
      .done_write_o         (done_write),
      .done_tag_o           (done_tag),
      .done_o               (done),
      .events_o             (events_o)
  );

  tcl_cell_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .want_cell_i (row_want_cell),
      .take_cell_i (row_take_cell),
      .cell_o      (alloc_cell),
      .want_pair_i (pair_want),
      .take_pair_i (pair_take),
      .pair_cell_o (pair_cell),
      .pair_ready_o(pair_ready),
      .pair_doubt_o(pair_doubt_o),
      .read_want_i (read_want),
      .read_bank_i (read_bank),
      .read_yield_o(read_yield),
      .free_valid_i(free_valid),
      .free_cell_i (free_cell),
      .free_cells_o(free_cells_o)
  );

  tcl_cell_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_valid_i     (row_valid),
      .write_hold_i      (row_hold),
      .write_cell_i      (row_cell),
      .write_row_i       (row_select),
      .write_data_i      (row_data),
      .write_poison_i    (row_poison),
      .spill_data_i      (spill_data),
      .spill_row_i       (spill_row),
      .spill_valid_i     (pair_take),
      .spill_cell_i      (pair_cell),
      .read_valid_i      (cell_read),
      .read_cell_i       (read_cell),
      .read_row_i        (read_row),
      .read_data_o       (cell_data),
      .read_poison_o     (cell_poison),
      .link_write_i      (link_write),
      .link_odd_i        (link_odd),
      .link_waddr_i      (link_waddr),
      .link_wdata_i      (link_wdata),
      .spill_link_write_i(spill_link_write),
      .spill_link_odd_i  (spill_link_odd),
      .spill_link_waddr_i(spill_link_waddr),
      .spill_link_wdata_i(spill_link_wdata),
      .link_read_i       (link_read),
      .link_read_odd_i   (link_read_odd),
      .link_raddr_i      (link_raddr),
      .link_rdata_o      (link_rdata)
  );

  tcl_reasm_barrier #(
      .Cfg(Cfg)
  ) u_barrier (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .contained_i          (contained_i),
      .inbound_visible_seq_i(inbound_visible_seq_i),
      .commit_valid_i       (commit_valid),
      .commit_tag_i         (commit_tag),
      .commit_hold_i        (commit_hold),
      .commit_stamp_i       (commit_stamp),
      .pass_valid_o         (pass_valid),
      .pass_tag_o           (pass_tag),
      .release_valid_o      (release_valid),
      .release_tag_o        (release_tag)
  );

  tcl_reasm_order #(
      .Cfg(Cfg)
  ) u_order (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (issue_valid_i),
      .issue_tag_i       (issue_i.tag),
      .issue_id_i        (issue_i.id),
      .issue_write_i     (issue_i.write),
      .commit_valid_i    (pass_valid),
      .commit_tag_i      (pass_tag),
      .release_valid_i   (release_valid),
      .release_tag_i     (release_tag),
      .ready_valid_o     (ready_valid),
      .ready_tag_o       (ready_tag),
      .ready_pop_i       (ready_pop),
      .write_done_valid_o(write_done_valid),
      .write_done_tag_o  (write_done_tag)
  );

  tcl_r_sequencer #(
      .Cfg          (Cfg),
      .rd_beat_t    (rd_beat_t),
      .tag_write_t  (tag_write_t),
      .done_t       (done_t),
      .cfg_wr_done_t(cfg_wr_done_t)
  ) u_sequencer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .contained_i        (contained_i),
      .ready_valid_i      (ready_valid),
      .ready_tag_i        (ready_tag),
      .ready_pop_o        (ready_pop),
      .done_write_i       (done_write),
      .done_tag_i         (done_tag),
      .done_i             (done),
      .pick_write_o       (pick_write_o),
      .retire_write_o     (retire_write_o),
      .cfg_retire_o       (cfg_retire_o),
      .write_done_valid_i (write_done_valid),
      .write_done_tag_i   (write_done_tag),
      .answer_write_o     (answer_write_o),
      .read_want_o        (read_want),
      .read_bank_o        (read_bank),
      .read_yield_i       (read_yield),
      .cell_read_o        (cell_read),
      .cell_o             (read_cell),
      .row_o              (read_row),
      .cell_data_i        (cell_data),
      .cell_poison_i      (cell_poison),
      .link_read_o        (link_read),
      .link_read_odd_o    (link_read_odd),
      .link_raddr_o       (link_raddr),
      .link_rdata_i       (link_rdata),
      .free_valid_o       (free_valid),
      .free_cell_o        (free_cell),
      .release_cells_o    (release_cells_o),
      .rd_valid_o         (rd_valid_o),
      .rd_beat_o          (rd_beat_o),
      .rd_ready_i         (rd_ready_i),
      .rd_urgent_o        (rd_urgent_o),
      .cfg_wr_done_valid_o(cfg_wr_done_valid_o),
      .cfg_wr_done_o      (cfg_wr_done_o),
      .cfg_wr_done_ready_i(cfg_wr_done_ready_i)
  );

`ifndef SYNTHESIS
  // A piece of a contained port may borrow a quarantined tag
  issue_of_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> tag_state_i[issue_i.tag] == tcl_pkg::TAG_FREE ||
      contained_i && tag_state_i[issue_i.tag] == tcl_pkg::TAG_QUARANTINED);

  one_state_write_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rmw_write_o.valid && pick_write_o.valid && rmw_write_o.tag == pick_write_o.tag) &&
      !(rmw_write_o.valid && retire_write_o.valid && rmw_write_o.tag == retire_write_o.tag) &&
      !(pick_write_o.valid && retire_write_o.valid && pick_write_o.tag == retire_write_o.tag) &&
      !(answer_write_o.valid && rmw_write_o.valid && answer_write_o.tag == rmw_write_o.tag) &&
      !(answer_write_o.valid && pick_write_o.valid && answer_write_o.tag == pick_write_o.tag) &&
      !(answer_write_o.valid && retire_write_o.valid && answer_write_o.tag == retire_write_o.tag));

  pick_out_of_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_write_o.valid |-> tag_state_i[pick_write_o.tag] == tcl_pkg::TAG_COMPLETE ||
      tag_state_i[pick_write_o.tag] == tcl_pkg::TAG_FAILED);

  retire_out_of_streaming :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_write_o.valid |-> tag_state_i[retire_write_o.tag] == tcl_pkg::TAG_STREAMING);

  answer_out_of_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_write_o.valid |-> tag_state_i[answer_write_o.tag] == tcl_pkg::TAG_COMPLETE ||
      tag_state_i[answer_write_o.tag] == tcl_pkg::TAG_FAILED);

  release_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(release_cells_o) <= 2 ** tcl_pkg::PieceCellBits);

  // Cell ownership across the row write, the allocator and the sequencer, as run in
  // dv/formal/cpl_reasm. A cell is held from its take until the sequencer frees it.
  localparam int unsigned Cells = tcl_pkg::tcl_cells(Cfg);

  logic [Cells-1:0] cell_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_held_q <= '0;
    end else begin
      if (free_valid) cell_held_q[free_cell] <= 1'b0;
      if (row_take_cell) cell_held_q[alloc_cell] <= 1'b1;
      if (pair_take) cell_held_q[pair_cell] <= 1'b1;
    end
  end

  take_with_want :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_take_cell |-> row_want_cell);

  free_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid |-> cell_held_q[free_cell])
  else $error("tcl_cpl_reasm: cell %0d freed while not held", free_cell);

  cell_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_take_cell |-> !cell_held_q[alloc_cell])
  else $error("tcl_cpl_reasm: cell %0d taken while held", alloc_cell);

  pair_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_take |-> !cell_held_q[pair_cell] && pair_cell != alloc_cell && pair_want);

  // A tag whose final completion beat is taken reaches the per-ID order by the second cycle
  // after, unless it is held in the posted barrier queue or its configuration request goes back
  // for a CRS re-issue. With done_enters_ready of the per-ID order, this is the property of
  // dv/formal/reasm_latency. A final completion is one whose sop header ends the request.
  localparam int unsigned Bound = 2;

  logic                              final_hdr_ends;
  logic [tcl_pkg::ByteCountBits-1:0] final_hdr_avail;
  logic                              final_hdr_waiting;
  logic [                       2:0] issue_tc_q        [Tags];
  logic                              packet_waiting_q;
  logic                              packet_ends_q;
  logic [               TagBits-1:0] packet_tag_q;
  logic [               TagBits-1:0] final_tag;
  logic                              final_taken;
  logic [                  Tags-1:0] final_open;
  logic [                  Tags-1:0] final_late;
  logic [                  Tags-1:0] final_excused;
  logic [                  Tags-1:0] final_open_q;
  logic [                  Tags-1:0] barrier_held_q;
  logic                              commit_held;
  logic [                       1:0] final_age_q       [Tags];

  assign final_hdr_avail = tcl_pkg::ByteCountBits'({
    cpl_i.hdr.length == '0 ? 11'd1024 : {1'b0, cpl_i.hdr.length}, 2'b00
  }) - tcl_pkg::ByteCountBits'(cpl_i.hdr.lower_addr[1:0]);
  assign final_hdr_ends = cpl_i.hdr.status != tcl_pkg::CPL_SC || !cpl_i.hdr.with_data ||
      final_hdr_avail >= cpl_i.hdr.byte_count;
  assign final_hdr_waiting = 32'(cpl_i.hdr.tag) < Tags &&
      tag_state_i[TagBits'(cpl_i.hdr.tag)] == tcl_pkg::TAG_WAITING &&
      cpl_i.hdr.tc == issue_tc_q[TagBits'(cpl_i.hdr.tag)];
  assign final_tag = cpl_i.sop ? TagBits'(cpl_i.hdr.tag) : packet_tag_q;
  assign final_taken = cpl_valid_i && cpl_ready_o && cpl_i.eop &&
      tag_state_i[final_tag] == tcl_pkg::TAG_WAITING &&
      (cpl_i.sop ? final_hdr_waiting && final_hdr_ends : packet_waiting_q && packet_ends_q);

  assign commit_held = commit_valid && commit_hold;

  always_comb begin
    final_open = final_open_q;
    if (final_taken) final_open[final_tag] = 1'b1;
    final_excused = barrier_held_q;
    if (commit_held) final_excused[commit_tag] = 1'b1;
    if (pass_valid) final_excused[pass_tag] = 1'b1;
    if (release_valid) final_excused[release_tag] = 1'b1;
    if (crs_wait_valid_o) final_excused[crs_wait_tag_o] = 1'b1;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      final_late[tag] = final_open_q[tag] && 32'(final_age_q[tag]) >= Bound;
      if (tag_state_i[tag] == tcl_pkg::TAG_RETRY) final_excused[tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_waiting_q <= 1'b0;
      packet_ends_q <= 1'b0;
      packet_tag_q <= '0;
      final_open_q <= '0;
      barrier_held_q <= '0;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        issue_tc_q[tag]  <= '0;
        final_age_q[tag] <= '0;
      end
    end else begin
      if (cpl_valid_i && cpl_ready_o && cpl_i.sop) begin
        packet_waiting_q <= final_hdr_waiting;
        packet_ends_q <= final_hdr_ends;
        packet_tag_q <= TagBits'(cpl_i.hdr.tag);
      end else if (issue_valid_i && issue_i.tag == packet_tag_q) begin
        packet_waiting_q <= 1'b0;
      end
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        final_age_q[tag] <= final_open[tag] ? final_age_q[tag] + 2'(final_age_q[tag] != 2'd3) : '0;
      end
      final_open_q <= final_open;
      if (pass_valid) final_open_q[pass_tag] <= 1'b0;
      if (release_valid) begin
        final_open_q[release_tag]   <= 1'b0;
        barrier_held_q[release_tag] <= 1'b0;
      end
      if (commit_held) barrier_held_q[commit_tag] <= 1'b1;
      if (crs_wait_valid_o) final_open_q[crs_wait_tag_o] <= 1'b0;
      if (issue_valid_i) begin
        issue_tc_q[issue_i.tag] <= issue_i.tc;
        final_open_q[issue_i.tag] <= 1'b0;
        barrier_held_q[issue_i.tag] <= 1'b0;
      end
    end
  end

  final_reaches_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (final_late & ~final_excused) == '0)
  else
    $error("tcl_cpl_reasm: tags %h held after their final completion", final_late & ~final_excused);
`endif

endmodule
