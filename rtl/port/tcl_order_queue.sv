// Outbound queue with a posted barrier
//
// Every TLP is pushed with the per-source posted counts it has to wait for, and its first beat
// is offered only once every source has retired that many posted TLPs. Later beats of the TLP
// follow without a check. While the port is contained the queue takes and drops every beat
// offered and pops one beat per cycle whatever the barrier, so its source keeps flowing.

module tcl_order_queue
  import tcl_pkg::*;
#(
    parameter type entry_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic contained_i,

    input  logic              push_valid_i,
    input  entry_t            push_entry_i,
    input  logic              push_sop_i,
    input  tcl_posted_count_t push_barrier_i,
    output logic              push_ready_o,

    input tcl_posted_count_t retired_i,

    output logic   head_valid_o,
    output entry_t head_entry_o,
    output logic   head_sop_o,
    input  logic   head_ready_i,

    output logic                 pop_o,
    output logic [CountBits-1:0] count_o,
    output logic                 empty_o
);

  typedef struct packed {
    entry_t            entry;
    logic              sop;
    tcl_posted_count_t barrier;
  } slot_t;

  slot_t push_slot;
  slot_t head;
  logic  fifo_valid;
  logic  fifo_ready;
  logic  barrier_met;
  logic  pop;

  assign push_slot.entry = push_entry_i;
  assign push_slot.sop = push_sop_i;
  assign push_slot.barrier = push_barrier_i;

  // Full flag is the inverse of push_ready_o
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (slot_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid_i && !contained_i),
      .push_ready_o(fifo_ready),
      .push_data_i (push_slot),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (count_o),
      .full_o      (),
      .empty_o     (empty_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Barrier, per source and modulo 2^OrderSeqBits
  always_comb begin
    barrier_met = 1'b1;
    for (int unsigned source = 0; source < OrderSources; source++) begin
      logic [OrderSeqBits-1:0] distance;
      distance = retired_i[source] - head.barrier[source];
      if (distance[OrderSeqBits-1]) barrier_met = 1'b0;
    end
  end

  assign push_ready_o = fifo_ready || contained_i;
  assign head_valid_o = fifo_valid && !contained_i && (barrier_met || !head.sop);
  assign pop = fifo_valid && (contained_i || (head_ready_i && (barrier_met || !head.sop)));
  assign head_entry_o = head.entry;
  assign head_sop_o = head.sop;
  assign pop_o = pop;

`ifndef SYNTHESIS
  head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && !head_ready_i && !contained_i |=>
      contained_i || (head_valid_o && $stable(
      head_entry_o
  ) && $stable(
      head_sop_o
  )));

  barrier_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && head_sop_o |-> barrier_met);

  // Formal properties, as proved in dv/formal/order_queue
  first_beat_waits_for_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && !contained_i && head.sop |-> barrier_met);

  nothing_leaves_while_contained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) contained_i |-> !head_valid_o);
`endif

endmodule
