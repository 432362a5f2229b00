// Formal wrapper of the host non-posted queue
`include "tcl_typedef.svh"

module tcl_np_queue_fv (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       contained_i,
    input logic                       np_valid_i,
    input tcl_pkg::tcl_tlp_hdr_t      np_hdr_i,
    input tcl_pkg::tcl_np_data_t      np_data_i,
    input tcl_pkg::tcl_posted_count_t posted_seq_i,
    input tcl_pkg::tcl_posted_count_t posted_sent_seq_i,
    input logic                       head_ready_i
);

  import tcl_pkg::*;
  import tcl_fv_pkg::*;

  localparam int unsigned Depth = 16;

  typedef logic [255:0] data_t;
  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)

  logic      np_ready;
  logic      head_valid;
  tlp_beat_t head;
  logic      empty;

  tcl_np_queue #(
      .tlp_beat_t(tlp_beat_t)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .contained_i      (contained_i),
      .np_valid_i       (np_valid_i),
      .np_hdr_i         (np_hdr_i),
      .np_data_i        (np_data_i),
      .np_ready_o       (np_ready),
      .posted_seq_i     (posted_seq_i),
      .posted_sent_seq_i(posted_sent_seq_i),
      .head_valid_o     (head_valid),
      .head_o           (head),
      .head_ready_i     (head_ready_i),
      .empty_o          (empty)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // The read engine pushes only into a free slot
  always_comb if (rst_ni) assume (!np_valid_i || np_ready);

  // One tracked request. Counts wrap at four times the depth.
  logic                    stored_push;
  logic                    leave;
  logic              [5:0] track;
  logic              [5:0] push_count;
  logic              [5:0] pop_count;
  logic                    tracked;
  tcl_posted_count_t       tracked_barrier;
  logic                    tracked_leave;

  assign stored_push = np_valid_i && np_ready && !contained_i;
  assign leave = dut.u_queue.pop;

  tcl_fv_tracked_entry #(
      .CountBits(6),
      .entry_t  (tcl_posted_count_t)
  ) u_tracked (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (stored_push),
      .entry_i      (posted_seq_i),
      .pop_i        (leave),
      .track_o      (track),
      .push_count_o (push_count),
      .pop_count_o  (pop_count),
      .tracked_o    (tracked),
      .entry_o      (tracked_barrier),
      .tracked_pop_o(tracked_leave)
  );

  logic barrier_met;

  assign barrier_met = tcl_fv_barrier_met(posted_sent_seq_i, tracked_barrier);

  // Properties
  request_waits_for_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracked_leave && !contained_i) || barrier_met);

  // The tracked request sits in its FIFO slot unchanged
  localparam int unsigned SlotBits = $bits(
      tcl_tlp_hdr_t
  ) + $bits(
      tcl_np_data_t
  ) + 1 + $bits(
      tcl_posted_count_t
  );

  logic [Depth-1:0][SlotBits-1:0] slots;
  logic [3:0] tracked_slot;
  logic [5:0] ahead;
  logic [4:0] count;

  for (genvar slot = 0; slot < Depth; slot++) begin : gen_peek
    assign slots[slot] = dut.u_queue.u_fifo.gen_flops.mem_q[slot];
  end

  assign count = dut.u_queue.u_fifo.count_q;
  assign ahead = track - pop_count;
  assign tracked_slot = dut.u_queue.u_fifo.read_ptr_q + ahead[3:0];

  fifo_holds_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked || 32'(ahead) < 32'(count) &&
      slots[tracked_slot][$bits(
      tcl_posted_count_t
  ):0] == {1'b1, tracked_barrier});

  fifo_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count) <= Depth && 6'(count) == push_count - pop_count &&
      dut.u_queue.u_fifo.write_ptr_q == dut.u_queue.u_fifo.read_ptr_q + 4'(count) &&
      tracked == (6'(push_count - track - 6'd1) < 6'(count)));

endmodule
