// Store-and-forward TLP buffer of one router source
//
// A TLP is offered at the head only once its last beat is buffered, so a source that stops or
// is contained halfway can never leave an egress merge locked on a partial TLP. Every TLP gets
// a verdict when its last beat enters, and it is bad if its source was contained at any of its
// beats or its source marks its last beat bad. When containment cuts a TLP, a filler beat ends it
// at once, and beats that arrive without an open TLP are the tail of a cut TLP and are dropped.
// Beats sit in a RAM. Sop, eop and the narrow fields that the router decides on (head_t) leave
// it through a three-entry prefetch buffer whose read start comes from flops, and the wide body
// lands in three registers used in turn, so the pop reaches neither the RAM nor a wide register.
// The head's verdict is held in a flop.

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
  localparam bit UseRam = $bits(slot_t) * Depth > tcl_common_pkg::FlopRamMaxBits;

  logic                   open_q;
  logic                   bad_q;
  logic                   filler;
  logic                   tail;
  logic                   push_valid;
  logic                   push_ready;
  slot_t                  push_slot;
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
  assign verdict_bad = filler || bad_q || contained_i || in_bad_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      bad_q  <= 1'b0;
    end else if (push_valid && push_ready) begin
      open_q <= !push_slot.front.eop;
      bad_q  <= !push_slot.front.eop && (bad_q || contained_i);
    end
  end

  // Beats
  if (UseRam) begin : gen_ram
    localparam int unsigned PtrBits = Depth > 1 ? $clog2(Depth) : 1;

    logic                  push;
    logic                  fetch;
    logic                  pending_q;
    logic  [CountBits-1:0] count_q;
    logic  [CountBits-1:0] stored_q;
    logic  [  PtrBits-1:0] write_ptr_q;
    logic  [  PtrBits-1:0] read_ptr_q;
    slot_t                 ram_slot;
    logic  [          1:0] buffered;
    logic  [          1:0] held;
    logic  [          1:0] fill_q;
    logic  [          1:0] take_q;
    body_t                 body_q      [3];

    assign push = push_valid && push_ready;
    assign push_ready = count_q != CountBits'(Depth);
    assign beat_count = count_q;

    // Occupancy and the words still in the RAM
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q     <= '0;
        stored_q    <= '0;
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        count_q  <= count_q + CountBits'(push) - CountBits'(pop);
        stored_q <= stored_q + CountBits'(push) - CountBits'(fetch);
        if (push) write_ptr_q <= write_ptr_q == PtrBits'(Depth - 1) ? '0 : write_ptr_q + 1'b1;
        if (fetch) read_ptr_q <= read_ptr_q == PtrBits'(Depth - 1) ? '0 : read_ptr_q + 1'b1;
      end
    end

    // A word is read only in a cycle after it was written, so the two never meet
    tcl_ram_1r1w #(
        .Words          (Depth),
        .Bits           ($bits(slot_t)),
        .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (push),
        .waddr_i(write_ptr_q),
        .wdata_i(push_slot),
        .re_i   (fetch),
        .raddr_i(read_ptr_q),
        .rdata_o(ram_slot)
    );

    // Front fields in order
    tcl_prefetch_buffer #(
        .T(front_t)
    ) u_front (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .available_i(stored_q != '0),
        .fetch_o    (fetch),
        .rdata_i    (ram_slot.front),
        .valid_o    (beat_valid),
        .data_o     (head_front),
        .pop_i      (pop),
        .buffered_o (buffered)
    );

    // Body registers used in turn, loaded as each word arrives
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        fill_q    <= '0;
        take_q    <= '0;
      end else begin
        pending_q <= fetch;
        if (pending_q) fill_q <= fill_q == 2'd2 ? '0 : fill_q + 1'b1;
        if (pop) take_q <= take_q == 2'd2 ? '0 : take_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (pending_q) body_q[fill_q] <= ram_slot.body;
    end

    assign body_o = body_q[take_q];
    assign held   = buffered - 2'(pending_q);

`ifndef SYNTHESIS
    body_follows_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(fill_q) == (32'(take_q) + 32'(held)) % 3);

    body_index_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q != 2'd3 && take_q != 2'd3);

    stored_within_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(stored_q) + 32'(buffered) == 32'(count_q));
`endif
  end else begin : gen_flops
    slot_t head_slot;

    /* verilator lint_off PINCONNECTEMPTY */
    tcl_fifo #(
        .T    (slot_t),
        .Depth(Depth)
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
  end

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
