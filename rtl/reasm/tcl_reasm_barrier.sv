// Inbound posted barrier of the reassembly engine. A commit whose posted number is already
// visible goes straight to the per-ID order, and one that must wait is queued here with its
// stamp. The queue releases its head once that number is visible, or at once while the port is
// contained. A releasable head always takes the output, and a direct commit in that cycle joins
// the queue behind it, so a stream of direct commits can never starve a held read. Tags waiting
// here hold nothing else back, so other IDs and completions that pass the barrier go ahead.
module tcl_reasm_barrier #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned SeqBits = tcl_pkg::PostedSeqBits
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               contained_i,
    input  logic [SeqBits-1:0] inbound_visible_seq_i,
    input  logic               commit_valid_i,
    input  logic [TagBits-1:0] commit_tag_i,
    input  logic               commit_hold_i,
    input  logic [SeqBits-1:0] commit_stamp_i,
    output logic               done_valid_o,
    output logic [TagBits-1:0] done_tag_o
);

  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic [SeqBits-1:0] stamp;
    logic               passed;
  } held_t;

  logic                direct;
  logic                push;
  logic                push_ready;
  held_t               push_entry;
  logic                head_valid;
  held_t               head;
  logic  [SeqBits-1:0] head_gap;
  logic                release_head;

  // A commit queued behind a releasable head is marked as passed, because its stamp may be
  // stale or unused, and it leaves as soon as it reaches the head. The per-ID order sorts by
  // issue, so the later commit does no harm.
  assign head_gap = inbound_visible_seq_i - head.stamp;
  assign release_head = head_valid && (contained_i || head.passed || !head_gap[SeqBits-1]);

  assign direct = commit_valid_i && !commit_hold_i && !release_head;
  assign push = commit_valid_i && (commit_hold_i || release_head);
  assign push_entry = '{tag: commit_tag_i, stamp: commit_stamp_i, passed: !commit_hold_i};

  // Every tag is held at most once, so the queue never fills
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (held_t),
      .Depth(Cfg.tags)
  ) u_held (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (release_head),
      .pop_data_o  (head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign done_valid_o = direct || release_head;
  assign done_tag_o   = release_head ? head.tag : commit_tag_i;

`ifndef SYNTHESIS
  never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);

  // A passed head, one whose stamp is visible, or any head while contained leaves at once
  released_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && (contained_i || head.passed || !head_gap[SeqBits-1]) |->
      done_valid_o && done_tag_o == head.tag)
  else $error("tcl_reasm_barrier: releasable tag %0d held back", head.tag);

  held_while_other_passes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_valid && direct);

  direct_queued_behind_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      release_head && commit_valid_i && !commit_hold_i);
`endif

endmodule
