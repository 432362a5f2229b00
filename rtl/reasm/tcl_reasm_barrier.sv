// Inbound posted barrier of the reassembly engine. A commit whose posted number is already
// visible passes straight on to the per-ID order, and one that must wait is queued here with
// its stamp. The queue releases its head once that number is visible, or at once while the port
// is contained. The release has an output of its own beside the passing commit, so neither ever
// waits for the other. Tags waiting here hold nothing else back, so other IDs and completions
// that pass the barrier go ahead.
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
    output logic               pass_valid_o,
    output logic [TagBits-1:0] pass_tag_o,
    output logic               release_valid_o,
    output logic [TagBits-1:0] release_tag_o
);

  typedef struct packed {
    logic [TagBits-1:0] tag;
    logic [SeqBits-1:0] stamp;
  } held_t;

  logic                push;
  logic                push_ready;
  held_t               push_entry;
  logic                head_valid;
  held_t               head;
  logic  [SeqBits-1:0] head_gap;
  logic                release_head;

  assign push = commit_valid_i && commit_hold_i;
  assign push_entry = '{tag: commit_tag_i, stamp: commit_stamp_i};

  assign head_gap = inbound_visible_seq_i - head.stamp;
  assign release_head = head_valid && (contained_i || !head_gap[SeqBits-1]);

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

  assign pass_valid_o = commit_valid_i && !commit_hold_i;
  assign pass_tag_o = commit_tag_i;
  assign release_valid_o = release_head;
  assign release_tag_o = head.tag;

`ifndef SYNTHESIS
  never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);

  // A tag is either queued or passes, so the two outputs never name one tag
  pass_apart_from_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o && release_valid_o |-> pass_tag_o != release_tag_o);

  held_while_other_passes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_valid && pass_valid_o);

  release_beside_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o && pass_valid_o);
`endif

endmodule
