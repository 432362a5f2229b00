// Three-entry output buffer behind a RAM read of one cycle latency
//
// A read starts whenever the RAM holds a word and fewer than three words are held or on their
// way, so the read enable comes from flops alone and a pop never reaches the RAM or its
// pointers. Three entries keep pops at one per cycle with that rule.

module tcl_prefetch_buffer #(
    parameter type T = logic
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       available_i,
    output logic       fetch_o,
    input  T           rdata_i,
    output logic       valid_o,
    output T           data_o,
    input  logic       pop_i,
    output logic [1:0] buffered_o
);

  localparam int unsigned Slots = 3;

  logic [1:0] held_q;
  logic       pending_q;
  logic [1:0] arrival;
  T           slot_q    [Slots];

  // Words held or on their way from the RAM
  assign buffered_o = held_q + 2'(pending_q);
  assign fetch_o = available_i && buffered_o != 2'(Slots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      held_q    <= '0;
    end else begin
      pending_q <= fetch_o;
      held_q    <= held_q - 2'(pop_i) + 2'(pending_q);
    end
  end

  // Slots shift toward the head on a pop, and a word from the RAM lands behind the last one held
  assign arrival = held_q - 2'(pop_i);

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    T behind;

    if (slot + 1 < Slots) begin : gen_shift
      assign behind = slot_q[slot+1];
    end else begin : gen_last
      assign behind = slot_q[slot];
    end

    always_ff @(posedge clk_i) begin
      if (pending_q && arrival == 2'(slot)) slot_q[slot] <= rdata_i;
      else if (pop_i) slot_q[slot] <= behind;
    end
  end

  assign valid_o = held_q != '0;
  assign data_o  = slot_q[0];

`ifndef SYNTHESIS
  pop_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);

  never_four :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 3'(held_q) + 3'(pending_q) <= 3'(Slots));

  head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !pop_i |=> valid_o && $stable(
      data_o
  ));
`endif

endmodule
