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
  import tcl_fv_pkg::*;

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

  // One tracked entry. Counts wrap at four times the depth, so the tracked push and its pop
  // always pair up.
  typedef struct packed {
    entry_t            entry;
    logic              sop;
    tcl_posted_count_t barrier;
  } tracked_t;

  logic           stored_push;
  tracked_t       pushed;
  logic     [3:0] track;
  logic     [3:0] push_count;
  logic     [3:0] pop_count;
  logic           tracked;
  tracked_t       tracked_entry;
  logic           tracked_pop;

  assign stored_push = push_valid_i && push_ready && !contained_i;
  assign pushed = '{entry: push_entry_i, sop: push_sop_i, barrier: push_barrier_i};

  tcl_fv_tracked_entry #(
      .CountBits(4),
      .entry_t  (tracked_t)
  ) u_tracked (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (stored_push),
      .entry_i      (pushed),
      .pop_i        (pop),
      .track_o      (track),
      .push_count_o (push_count),
      .pop_count_o  (pop_count),
      .tracked_o    (tracked),
      .entry_o      (tracked_entry),
      .tracked_pop_o(tracked_pop)
  );

  logic barrier_met;

  assign barrier_met = tcl_fv_barrier_met(retired_i, tracked_entry.barrier);

  // Properties
  first_beat_waits_for_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracked_pop && !contained_i && tracked_entry.sop) || barrier_met);

  entries_leave_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked_pop || head_entry == tracked_entry.entry && head_sop == tracked_entry.sop);

  nothing_leaves_while_contained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !contained_i || !head_valid);

  // The tracked entry sits in its FIFO slot unchanged
  logic [1:0] tracked_slot;
  logic [3:0] ahead;

  logic [Depth-1:0][$bits(entry_t)+1+$bits(tcl_posted_count_t)-1:0] slots;

  for (genvar slot = 0; slot < Depth; slot++) begin : gen_peek
    assign slots[slot] = dut.u_fifo.gen_flops.mem_q[slot];
  end

  assign ahead = track - pop_count;
  assign tracked_slot = dut.u_fifo.read_ptr_q + ahead[1:0];

  fifo_holds_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked || 32'(ahead) < 32'(count) &&
      slots[tracked_slot] == tracked_entry);

  fifo_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count) <= Depth && 4'(count) == push_count - pop_count &&
      dut.u_fifo.write_ptr_q == dut.u_fifo.read_ptr_q + 2'(count) &&
      tracked == (4'(push_count - track - 4'd1) < 4'(count)));

endmodule
