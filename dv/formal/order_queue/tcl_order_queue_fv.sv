// Formal wrapper of the ordering queue with a posted barrier

module tcl_order_queue_fv (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             contained_i,
    input logic                             push_valid_i,
    input logic                       [3:0] push_entry_i,
    input logic                             push_sop_i,
    input tcl_pkg::tcl_posted_count_t       push_barrier_i,
    input tcl_pkg::tcl_posted_count_t       retired_i,
    input logic                             head_ready_i
);

  import tcl_pkg::*;

  localparam int unsigned Depth = 4;

  typedef logic [3:0] entry_t;

  logic push_ready;
  logic head_valid;
  entry_t head_entry;
  logic head_sop;
  logic pop;
  logic [2:0] count;
  logic empty;

  tcl_order_queue #(
      .entry_t(entry_t),
      .Depth  (Depth)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .contained_i   (contained_i),
      .push_valid_i  (push_valid_i),
      .push_entry_i  (push_entry_i),
      .push_sop_i    (push_sop_i),
      .push_barrier_i(push_barrier_i),
      .push_ready_o  (push_ready),
      .retired_i     (retired_i),
      .head_valid_o  (head_valid),
      .head_entry_o  (head_entry),
      .head_sop_o    (head_sop),
      .head_ready_i  (head_ready_i),
      .pop_o         (pop),
      .count_o       (count),
      .empty_o       (empty)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // One tracked entry, the one pushed when the push count equals an arbitrary constant. Counts
  // wrap at four times the depth, so the tracked push and its pop always pair up. The constant
  // is a register that keeps its unknown start value, because read_slang leaves an anyconst
  // attribute on a wire without effect.
  logic [3:0] track;

  always_ff @(posedge clk_i) track <= track;

  logic                    stored_push;
  logic              [3:0] push_count_q;
  logic              [3:0] pop_count_q;
  logic                    tracked_q;
  entry_t                  tracked_entry_q;
  logic                    tracked_sop_q;
  tcl_posted_count_t       tracked_barrier_q;
  logic                    tracked_pop;

  assign stored_push = push_valid_i && push_ready && !contained_i;
  assign tracked_pop = pop && tracked_q && pop_count_q == track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= '0;
      pop_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_entry_q <= '0;
      tracked_sop_q <= 1'b0;
      tracked_barrier_q <= '0;
    end else begin
      if (stored_push) push_count_q <= push_count_q + 4'd1;
      if (pop) pop_count_q <= pop_count_q + 4'd1;
      if (stored_push && push_count_q == track) begin
        tracked_q <= 1'b1;
        tracked_entry_q <= push_entry_i;
        tracked_sop_q <= push_sop_i;
        tracked_barrier_q <= push_barrier_i;
      end else if (tracked_pop) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // Barrier of the tracked entry, per source and modulo 2^32
  logic barrier_met;

  always_comb begin
    barrier_met = 1'b1;
    for (int unsigned source = 0; source < OrderSources; source++) begin
      logic [OrderSeqBits-1:0] distance;
      distance = retired_i[source] - tracked_barrier_q[source];
      if (distance[OrderSeqBits-1]) barrier_met = 1'b0;
    end
  end

  // Properties
  first_beat_waits_for_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracked_pop && !contained_i && tracked_sop_q) || barrier_met);

  entries_leave_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked_pop || head_entry == tracked_entry_q && head_sop == tracked_sop_q);

  nothing_leaves_while_contained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !contained_i || !head_valid);

  // The tracked entry sits in its FIFO slot unchanged
  logic [1:0] tracked_slot;
  logic [3:0] ahead;

  logic [Depth-1:0][$bits(entry_t)+1+$bits(tcl_posted_count_t)-1:0] slots;

  for (genvar slot = 0; slot < Depth; slot++) begin : gen_peek
    assign slots[slot] = dut.u_fifo.gen_flops.mem_q[slot];
  end

  assign ahead = track - pop_count_q;
  assign tracked_slot = dut.u_fifo.read_ptr_q + ahead[1:0];

  fifo_holds_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked_q || 32'(ahead) < 32'(count) &&
      slots[tracked_slot] == {tracked_entry_q, tracked_sop_q, tracked_barrier_q});

  fifo_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count) <= Depth && 4'(count) == push_count_q - pop_count_q &&
      dut.u_fifo.write_ptr_q == dut.u_fifo.read_ptr_q + 2'(count) &&
      tracked_q == (4'(push_count_q - track - 4'd1) < 4'(count)));

endmodule
