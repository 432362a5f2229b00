// Store-and-forward TLP buffer of one router source
//
// A TLP is offered at the head only once its last beat is buffered, so a source that stops or
// is contained halfway can never leave an egress merge locked on a partial TLP. Every TLP gets
// a verdict when its last beat enters, and it is bad if any of its beats comes with its
// containment flag set or its source marks its last beat bad. While the containment level is
// high, a filler beat ends an open TLP at once, and beats that arrive without an open TLP are the
// tail of a cut TLP and are dropped.
// Beats sit in a tcl_fifo with RAM storage and a prefetch buffer, whose read start comes from
// flops. Only sop, eop and the narrow fields that the router decides on (head_t) shift through
// its front, and the wide body lands in three registers used in turn, so the pop reaches neither
// the RAM nor a wide register. The head's verdict is held in a flop.

module tcl_p2p_ingress #(
    parameter type head_t = logic,
    parameter type body_t = logic,
    parameter int unsigned Depth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic contained_i,

    input  logic  in_valid_i,
    input  head_t in_head_i,
    input  body_t in_body_i,
    input  logic  in_bad_i,
    input  logic  in_contained_i,
    input  logic  in_sop_i,
    input  logic  in_eop_i,
    output logic  in_ready_o,

    output logic  head_valid_o,
    output logic  head_sop_o,
    output logic  head_eop_o,
    output head_t head_o,
    output body_t body_o,
    output logic  head_bad_o,
    input  logic  head_ready_i
);

  typedef struct packed {
    head_t head;
    logic  sop;
    logic  eop;
  } front_t;

  typedef struct packed {
    front_t front;
    body_t  body;
  } slot_t;

  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic                   open_q;
  logic                   bad_q;
  logic                   filler;
  logic                   tail;
  logic                   push_valid;
  logic                   push_ready;
  slot_t                  push_slot;
  slot_t                  head_slot;
  front_t                 head_front;
  logic                   beat_valid;
  logic                   verdict_push;
  logic                   verdict_bad;
  logic                   verdict_valid;
  logic                   verdict_head;
  logic                   verdict_ready;
  logic                   verdict_load;
  logic                   verdict_held_q;
  logic                   verdict_q;
  logic                   pop;
  logic   [CountBits-1:0] beat_count;
  logic   [CountBits-1:0] verdict_count;

  // Input side
  assign filler = contained_i && open_q;
  assign tail = in_valid_i && !in_sop_i && !open_q;
  assign push_valid = filler || (in_valid_i && !tail);
  assign push_slot.front.head = filler ? '0 : in_head_i;
  assign push_slot.front.sop = !filler && in_sop_i;
  assign push_slot.front.eop = filler || in_eop_i;
  assign push_slot.body = filler ? '0 : in_body_i;
  assign in_ready_o = !filler && (tail || push_ready);
  assign verdict_push = push_valid && push_ready && push_slot.front.eop;
  assign verdict_bad = filler || bad_q || in_contained_i || in_bad_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      bad_q  <= 1'b0;
    end else if (push_valid && push_ready) begin
      open_q <= !push_slot.front.eop;
      bad_q  <= !push_slot.front.eop && (bad_q || in_contained_i);
    end
  end

  // Beats, with sop, eop and head_t in the prefetch buffer's front
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T        (slot_t),
      .Depth    (Depth),
      .Prefetch (1'b1),
      .FrontBits($bits(front_t))
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_slot),
      .pop_valid_o (beat_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head_slot),
      .count_o     (beat_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_front = head_slot.front;
  assign body_o = head_slot.body;

  // Verdicts, the head's one in a flop
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T          (logic),
      .Depth      (Depth),
      .FallThrough(1'b1)
  ) u_verdicts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(verdict_push),
      .push_ready_o(verdict_ready),
      .push_data_i (verdict_bad),
      .pop_valid_o (verdict_valid),
      .pop_ready_i (verdict_load),
      .pop_data_o  (verdict_head),
      .count_o     (verdict_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign verdict_load = !verdict_held_q || (pop && head_front.eop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_held_q <= 1'b0;
      verdict_q      <= 1'b0;
    end else if (verdict_load) begin
      verdict_held_q <= verdict_valid;
      verdict_q      <= verdict_head;
    end
  end

  // Head side: a TLP leaves only with its verdict known
  assign head_valid_o = beat_valid && verdict_held_q;
  assign head_sop_o = head_front.sop;
  assign head_eop_o = head_front.eop;
  assign head_o = head_front.head;
  assign head_bad_o = verdict_q;
  assign pop = head_valid_o && head_ready_i;

`ifndef SYNTHESIS
  logic flagged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flagged_q <= 1'b0;
    end else if (push_valid && push_ready) begin
      flagged_q <= !push_slot.front.eop && (flagged_q || (!filler && in_contained_i));
    end
  end

  flagged_tlp_bad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      verdict_push && (flagged_q || (!filler && in_contained_i)) |-> verdict_bad);

  verdict_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_push |-> verdict_ready);

  bad_at_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && in_bad_i |-> in_eop_i);

  verdicts_within_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(verdict_count) + 32'(verdict_held_q) <= 32'(beat_count));

  head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o && !head_ready_i |=> head_valid_o && $stable(
      head_front
  ) && $stable(
      body_o
  ));
`endif

endmodule
