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

  // One tracked request, the one pushed when the push count equals an arbitrary constant held
  // in a register that keeps its start value. Counts wrap at four times the depth.
  logic [5:0] track;

  always_ff @(posedge clk_i) track <= track;

  logic                    stored_push;
  logic                    leave;
  logic              [5:0] push_count_q;
  logic              [5:0] pop_count_q;
  logic                    tracked_q;
  tcl_posted_count_t       tracked_barrier_q;
  logic                    tracked_leave;

  assign stored_push = np_valid_i && np_ready && !contained_i;
  assign leave = dut.u_queue.pop;
  assign tracked_leave = leave && tracked_q && pop_count_q == track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= '0;
      pop_count_q <= '0;
      tracked_q <= 1'b0;
      tracked_barrier_q <= '0;
    end else begin
      if (stored_push) push_count_q <= push_count_q + 6'd1;
      if (leave) pop_count_q <= pop_count_q + 6'd1;
      if (stored_push && push_count_q == track) begin
        tracked_q <= 1'b1;
        tracked_barrier_q <= posted_seq_i;
      end else if (tracked_leave) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // Barrier of the tracked request, per source and modulo 2^32
  logic barrier_met;

  always_comb begin
    barrier_met = 1'b1;
    for (int unsigned source = 0; source < OrderSources; source++) begin
      logic [OrderSeqBits-1:0] distance;
      distance = posted_sent_seq_i[source] - tracked_barrier_q[source];
      if (distance[OrderSeqBits-1]) barrier_met = 1'b0;
    end
  end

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
  assign ahead = track - pop_count_q;
  assign tracked_slot = dut.u_queue.u_fifo.read_ptr_q + ahead[3:0];

  fifo_holds_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tracked_q || 32'(ahead) < 32'(count) &&
      slots[tracked_slot][$bits(
      tcl_posted_count_t
  ):0] == {1'b1, tracked_barrier_q});

  fifo_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count) <= Depth && 6'(count) == push_count_q - pop_count_q &&
      dut.u_queue.u_fifo.write_ptr_q == dut.u_queue.u_fifo.read_ptr_q + 4'(count) &&
      tracked_q == (6'(push_count_q - track - 6'd1) < 6'(count)));

endmodule
