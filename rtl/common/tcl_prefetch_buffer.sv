// Three-entry output buffer behind a RAM read of one cycle latency
//
// A read starts whenever the RAM holds a word and fewer than three words are held or on their
// way, so the read enable comes from flops alone and a pop never reaches the RAM or its
// pointers. Three entries keep pops at one per cycle with that rule. Only the upper FrontBits
// of a word shift toward the head, and the rest lands in three registers used in turn, so a
// pop enables no register of the wide part when an owner keeps its late fields in the front.

module tcl_prefetch_buffer #(
    parameter type T = logic,
    parameter int unsigned FrontBits = $bits(T)
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       available_i,
    output logic       fetch_o,
    input  T           rdata_i,
    output logic       valid_o,
    output T           data_o,
    input  logic       pop_i,
    output logic [1:0] buffered_o
);

  localparam int unsigned Slots = 3;
  localparam int unsigned Bits = $bits(T);
  localparam int unsigned BodyBits = Bits - FrontBits;

  typedef logic [FrontBits-1:0] front_t;

  logic   [     1:0] held_q;
  logic              pending_q;
  logic   [     1:0] arrival;
  logic   [Bits-1:0] word;
  logic   [Bits-1:0] head;
  front_t            slot_q    [Slots];

  // Words held or on their way from the RAM
  assign buffered_o = held_q + 2'(pending_q);
  assign fetch_o = available_i && buffered_o != 2'(Slots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      held_q    <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      held_q    <= '0;
    end else begin
      pending_q <= fetch_o;
      held_q    <= held_q - 2'(pop_i) + 2'(pending_q);
    end
  end

  // Front slots shift toward the head on a pop, and a word from the RAM lands behind the last one
  assign word = rdata_i;
  assign arrival = held_q - 2'(pop_i);

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    front_t behind;

    if (slot + 1 < Slots) begin : gen_shift
      assign behind = slot_q[slot+1];
    end else begin : gen_last
      assign behind = slot_q[slot];
    end

    always_ff @(posedge clk_i) begin
      if (pending_q && arrival == 2'(slot)) slot_q[slot] <= word[Bits-1-:FrontBits];
      else if (pop_i) slot_q[slot] <= behind;
    end
  end

  assign head[Bits-1-:FrontBits] = slot_q[0];

  // Body registers used in turn, loaded as each word arrives
  if (BodyBits > 0) begin : gen_body
    logic [         1:0] fill_q;
    logic [         1:0] take_q;
    logic [BodyBits-1:0] body_q [Slots];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q <= '0;
        take_q <= '0;
      end else if (clear_i) begin
        fill_q <= '0;
        take_q <= '0;
      end else begin
        if (pending_q) fill_q <= fill_q == 2'(Slots - 1) ? '0 : fill_q + 1'b1;
        if (pop_i) take_q <= take_q == 2'(Slots - 1) ? '0 : take_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pending_q) body_q[fill_q] <= word[BodyBits-1:0];
    end

    assign head[BodyBits-1:0] = body_q[take_q];

`ifndef SYNTHESIS
    body_follows_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(fill_q) == (32'(take_q) + 32'(held_q)) % Slots);

    body_index_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(fill_q) < Slots && 32'(take_q) < Slots);
`endif
  end

  assign valid_o = held_q != '0;
  assign data_o  = T'(head);

`ifndef SYNTHESIS
  pop_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);

  never_four :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 3'(held_q) + 3'(pending_q) <= 3'(Slots));

  head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !pop_i && !clear_i |=> valid_o && $stable(
      data_o
  ));
`endif

  if (FrontBits < 1 || FrontBits > Bits) begin : gen_bad_front
    $error("tcl_prefetch_buffer: FrontBits must be between one and the width of T");
  end

endmodule
