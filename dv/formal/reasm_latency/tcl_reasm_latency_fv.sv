`include "tcl_typedef.svh"
`include "tcl_reasm_typedef.svh"

// Formal wrapper of the reassembly engine's path from a completion beat to the ready FIFO

module tcl_reasm_latency_fv #(
    parameter int unsigned Tags = 8,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(1, 256, Tags, 1, 1),
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned Ids = 2 ** IdBits,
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
    input logic                    [                IdBits-1:0] issue_id_i,
    input logic                    [                       2:0] issue_shape_i,
    input logic                    [                       8:0] issue_beats_i,
    input logic                    [tcl_pkg::ByteCountBits-1:0] issue_byte_count_i,
    input logic                    [                       6:0] issue_lower_addr_i,
    input logic                                                 retire_valid_i,
    input logic                                                 retire_quarantine_i,
    input logic                    [               TagBits-1:0] retire_tag_i,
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
    input logic                    [              CellBits-1:0] alloc_cell_i,
    input logic                    [              CellBits-1:0] pair_cell_i,
    input logic                                                 pair_ready_i,
    input logic                                                 ready_pop_i
);

  import tcl_pkg::*;

  typedef logic [IdBits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [DataBits-1:0] data_t;
  typedef logic [ByteCountBits-1:0] bytes_t;
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
  `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
  `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)
  `TCL_TYPEDEF_REASM_DONE(done_t, IdBits, CellBits)

  // Legal inputs and the tag tracker. The pick write is the sequencer's, made at every pop, and
  // the retire write comes later at any time. It also stands for the answer of a configuration
  // write, which frees the tag from its done state.
  cpl_beat_t                 cpl;
  logic           [    10:0] cpl_length;
  tag_issue_t                issue;
  tag_event_t                expire;
  tag_event_t                flush;
  tag_t                      entry_read_tag;
  tag_issue_t                entry_read;
  tcl_tag_state_e [Tags-1:0] tag_state;
  tag_issue_t     [Tags-1:0] issue_table;
  tag_write_t                rmw_write;
  tag_write_t                pick_write;
  tag_write_t                retire_write;
  logic                      ready_valid;
  tag_t                      ready_tag;
  logic                      pop;
  logic                      write_done;
  tag_t                      write_done_tag;

  assign pop = ready_pop_i && ready_valid;
  assign pick_write.valid = pop;
  assign pick_write.tag = ready_tag;
  assign pick_write.state = TAG_STREAMING;
  assign retire_write.valid = retire_valid_i;
  assign retire_write.tag = retire_tag_i;
  assign retire_write.state = retire_quarantine_i ? TAG_QUARANTINED : TAG_FREE;

  // Configuration writes from their issue to their retire, and done writes that may be answered
  logic [Tags-1:0] writes_open_q;
  logic [Tags-1:0] answerable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
      answerable_q  <= '0;
    end else begin
      if (write_done) answerable_q[write_done_tag] <= 1'b1;
      if (retire_valid_i) begin
        writes_open_q[retire_tag_i] <= 1'b0;
        answerable_q[retire_tag_i]  <= 1'b0;
      end
      if (issue_valid_i) begin
        writes_open_q[issue_tag_i] <= issue.write;
        answerable_q[issue_tag_i]  <= 1'b0;
      end
    end
  end

  // Read-modify-write stage, barrier and per-ID order, wired as in the engine
  logic               cpl_ready;
  logic               expire_ready;
  logic               flush_ready;
  logic               crs_wait_valid;
  tag_t               crs_wait_tag;
  logic               commit_valid;
  tag_t               commit_tag;
  logic               commit_hold;
  logic [SeqBits-1:0] commit_stamp;
  logic               pass_valid;
  tag_t               pass_tag;
  logic               release_valid;
  tag_t               release_tag;

  /* verilator lint_off PINCONNECTEMPTY */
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
      .cpl_i                (cpl),
      .cpl_malformed_i      (cpl_malformed_i),
      .cpl_ready_o          (cpl_ready),
      .issue_valid_i        (issue_valid_i),
      .issue_i              (issue),
      .entry_read_tag_o     (entry_read_tag),
      .entry_read_i         (entry_read),
      .tag_state_i          (tag_state),
      .rmw_write_o          (rmw_write),
      .expire_valid_i       (expire_valid_i),
      .expire_i             (expire),
      .expire_ready_o       (expire_ready),
      .flush_valid_i        (flush_valid_i),
      .flush_i              (flush),
      .flush_ready_o        (flush_ready),
      .cpl_posted_seq_i     (cpl_posted_seq_i),
      .inbound_visible_seq_i(inbound_visible_seq_i),
      .crs_wait_valid_o     (crs_wait_valid),
      .crs_wait_tag_o       (crs_wait_tag),
      .crs_reissue_o        (),
      .row_want_cell_o      (),
      .row_take_cell_o      (),
      .alloc_cell_i         (alloc_cell_i),
      .row_valid_o          (),
      .row_hold_o           (),
      .row_cell_o           (),
      .row_select_o         (),
      .row_data_o           (),
      .row_poison_o         (),
      .link_write_o         (),
      .link_odd_o           (),
      .link_waddr_o         (),
      .link_wdata_o         (),
      .pair_want_o          (),
      .pair_take_o          (),
      .pair_cell_i          (pair_cell_i),
      .pair_ready_i         (pair_ready_i),
      .spill_data_o         (),
      .spill_row_o          (),
      .spill_link_write_o   (),
      .spill_link_odd_o     (),
      .spill_link_waddr_o   (),
      .spill_link_wdata_o   (),
      .commit_valid_o       (commit_valid),
      .commit_tag_o         (commit_tag),
      .commit_hold_o        (commit_hold),
      .commit_stamp_o       (commit_stamp),
      .done_write_o         (),
      .done_tag_o           (),
      .done_o               (),
      .events_o             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
      .issue_tag_i       (issue.tag),
      .issue_id_i        (issue.id),
      .issue_write_i     (issue.write),
      .commit_valid_i    (pass_valid),
      .commit_tag_i      (pass_tag),
      .release_valid_i   (release_valid),
      .release_tag_i     (release_tag),
      .ready_valid_o     (ready_valid),
      .ready_tag_o       (ready_tag),
      .ready_pop_i       (ready_pop_i),
      .write_done_valid_o(write_done),
      .write_done_tag_o  (write_done_tag)
  );

  // Every read is one last piece of whole 32-byte beats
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
      .cpl_length_o        (cpl_length),
      .issue_valid_i       (issue_valid_i),
      .issue_tag_i         (issue_tag_i),
      .issue_id_i          (issue_id_i),
      .issue_shape_i       (issue_shape_i),
      .issue_beats_i       (issue_beats_i),
      .issue_first_offset_i('0),
      .issue_size_i        (3'd5),
      .issue_last_i        (1'b1),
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
      .answer_write_i      ('0),
      .tag_state_o         (tag_state),
      .table_o             (issue_table),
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

  // Sequencer: it pops only a shown tag, and retires only a tag it streams or a configuration
  // write that is done. One configuration write is outstanding at a time.
  always_comb begin
    if (rst_ni) begin
      assume (!ready_pop_i || ready_valid);
      assume (!retire_valid_i || tag_state[retire_tag_i] == TAG_STREAMING ||
              answerable_q[retire_tag_i] && tag_state[retire_tag_i] inside {TAG_COMPLETE, TAG_FAILED});
      assume (!issue_valid_i || !issue.write || writes_open_q == '0);
    end
  end

  // Ghost per-ID order: the ID of every tag, and whether it is a read issued and not yet
  // popped from the ready FIFO
  id_t  [Tags-1:0] ghost_id_q;
  logic [Tags-1:0] unpopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_id_q <= '0;
      unpopped_q <= '0;
    end else begin
      if (pop) unpopped_q[ready_tag] <= 1'b0;
      if (issue_valid_i) begin
        ghost_id_q[issue_tag_i] <= issue_id_i;
        unpopped_q[issue_tag_i] <= !issue.write;
      end
    end
  end

  // One watched tag, an arbitrary constant held in a register that keeps its start value
  tag_t watched;

  always_ff @(posedge clk_i) watched <= watched;

  // Its final completion beat: the eop of a completion taken while the tag waits, with the
  // request's TC, whose sop header ends the request. That is an error status or no data, or
  // data that covers the Byte Count. A packet whose tag is issued again before its eop was
  // meant for the tag's previous life.
  logic   sop_take;
  logic   eop_take;
  logic   hdr_watched;
  logic   hdr_final;
  bytes_t hdr_avail;
  logic   packet_watched_q;
  logic   packet_final_q;
  logic   final_beat;

  assign sop_take = cpl_valid_i && cpl_ready && cpl_beat_i[0];
  assign eop_take = cpl_valid_i && cpl_ready && cpl_beat_i[1];
  assign hdr_watched = cpl_hdr_i.tag == MaxTagBits'(watched) &&
      tag_state[watched] == TAG_WAITING && cpl_hdr_i.tc == issue_table[watched].tc;
  assign hdr_avail = bytes_t'({cpl_length, 2'b00}) - bytes_t'(cpl_hdr_i.lower_addr[1:0]);
  assign hdr_final = cpl_hdr_i.status != CPL_SC || !cpl_hdr_i.with_data ||
      hdr_avail >= cpl_hdr_i.byte_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_watched_q <= 1'b0;
      packet_final_q   <= 1'b0;
    end else if (sop_take) begin
      packet_watched_q <= hdr_watched;
      packet_final_q   <= hdr_final;
    end else if (issue_valid_i && issue_tag_i == watched) begin
      packet_watched_q <= 1'b0;
    end
  end

  assign final_beat = eop_take && tag_state[watched] == TAG_WAITING &&
      (cpl_beat_i[0] ? hdr_watched && hdr_final : packet_watched_q && packet_final_q);

  // Named conditions that hold the watched tag back: an earlier read of its ID has not yet been
  // popped from the ready FIFO, its commit is held in the inbound posted barrier queue, or its
  // configuration request met CRS and waits for its re-issue
  logic [Tags-1:0] ahead_q;
  logic [Tags-1:0] same_id;
  logic            barrier_held_q;
  logic            order_hold;
  logic            barrier_hold;
  logic            watched_queued;
  logic            retry_hold;
  logic            held;
  logic            watched_issue;
  logic            watched_crs;

  assign watched_issue = issue_valid_i && issue_tag_i == watched;
  assign watched_crs = crs_wait_valid && crs_wait_tag == watched;
  assign watched_queued = commit_valid && commit_tag == watched && commit_hold;

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_same_id
    assign same_id[tag] = ghost_id_q[tag] == issue_id_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q        <= '0;
      barrier_held_q <= 1'b0;
    end else begin
      if (watched_issue) ahead_q <= issue.write ? '0 : unpopped_q & same_id;
      if (pop) ahead_q[ready_tag] <= 1'b0;
      if (watched_issue) begin
        barrier_held_q <= 1'b0;
      end else if (watched_queued) begin
        barrier_held_q <= 1'b1;
      end else if (release_valid && release_tag == watched) begin
        barrier_held_q <= 1'b0;
      end
    end
  end

  assign order_hold = ahead_q != '0;
  assign barrier_hold = barrier_held_q || watched_queued;
  assign retry_hold = watched_crs || tag_state[watched] == TAG_RETRY;
  assign held = order_hold || barrier_hold || retry_hold;

  // Pushes of the watched tag into the ready FIFO, or for a configuration write, its exit
  // toward the answer beside the FIFO
  logic push;

  assign push = u_order.push_commit && pass_tag == watched ||
      u_order.push_promote && u_order.promote_tag == watched ||
      u_order.push_release && release_tag == watched || write_done && write_done_tag == watched;

  // Cycles since the final beat was taken, while the tag has not entered the ready FIFO. A CRS
  // re-issue or a new issue ends the wait.
  localparam int unsigned Bound = 2;

  logic       pending_q;
  logic [1:0] age_q;
  logic       pending;
  logic [1:0] age;

  assign pending = final_beat || pending_q;
  assign age = pending_q ? age_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      age_q     <= '0;
    end else begin
      pending_q <= pending && !push && !watched_crs && !watched_issue;
      age_q     <= age == 2'd3 ? age : age + 1'b1;
    end
  end

  // Property, checked in the cycle itself so that the last step of the bounded check counts
  always_comb begin
    if (rst_ni) begin
      enters_ready_in_bound : assert (!(pending && 32'(age) >= Bound && !push && !held));
    end
  end

  // Cases the check must reach: the push in the bound cycle, a push at the pop of an earlier
  // read of the ID, a push at the release from the barrier, a commit that meets the promotion
  // of its tag, a commit that passes the barrier as another tag is released, and a configuration
  // write that leaves toward its answer
  always_comb begin
    if (rst_ni) begin
      pushed_in_bound : cover (pending && 32'(age) == Bound && push && !held);
      pushed_at_predecessor_pop : cover (pending && push && order_hold);
      pushed_at_barrier_release : cover (pending && push && barrier_held_q);
      pushed_as_commit_meets_promotion :
      cover (pending && push && u_order.commit_promoted && pass_tag == watched);
      pushed_beside_release :
      cover (pending && push && pass_valid && pass_tag == watched && release_valid);
      write_left_toward_answer : cover (pending && write_done && write_done_tag == watched);
    end
  end

endmodule
