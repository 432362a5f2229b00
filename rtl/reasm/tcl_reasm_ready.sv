// Ready FIFO of the reassembly engine: up to two tags in per cycle, one out.
// The two oldest tags sit in a front register that drives the output, and the
// rest wait in two RAM banks taken in turn. A tag goes straight to the front
// while the banks are empty, so it leaves one cycle after its push as from a
// flop FIFO. Otherwise the front is refilled one tag per cycle, read early
// enough that the front and the read in flight always hold two tags. The pushes
// may depend on the pop, so they come for both outcomes and the pop selects.
module tcl_reasm_ready #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Pushes in order, either or both, for a cycle without and with a pop
    input  logic [        1:0][        1:0] push_valid_i,
    input  logic [        1:0][TagBits-1:0] push_tag_i,
    output logic                            ready_valid_o,
    output logic [TagBits-1:0]              ready_tag_o,
    input  logic                            ready_pop_i,
    // Output of the next cycle
    output logic                            upcoming_valid_o,
    output logic [TagBits-1:0]              upcoming_tag_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned BankWords = Tags / 2;
  localparam int unsigned RowBits = TagBits - 1;
  localparam int unsigned CountBits = TagBits + 1;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [CountBits-1:0] count_t;

  // Front register
  tag_t   [Slots-1:0]            front_q;
  logic   [      1:0]            front_count_q;
  tag_t   [Slots-1:0]            front_d;
  logic   [      1:0]            front_count_d;

  // Banks
  tag_t                          write_slot_q;
  tag_t                          write_slot_d;
  tag_t                          read_slot_q;
  count_t                        stored_q;
  logic                          in_flight_q;
  logic                          read_bank_q;
  logic                          read;
  tag_t   [      1:0]            bank_rdata;
  tag_t                          arriving;

  // Pushes that go to the banks, in order
  logic   [      1:0]            spill_valid;
  tag_t   [      1:0]            spill_tag;
  logic   [      1:0]            spills;

  // Next state for a cycle without and with a pop
  tag_t   [      1:0][Slots-1:0] outcome_front;
  logic   [      1:0][      1:0] outcome_count;
  logic   [      1:0][      1:0] outcome_spill_valid;
  tag_t   [      1:0][      1:0] outcome_spill_tag;

  assign arriving = bank_rdata[read_bank_q];

  // Front after the pop, then the tag arriving from a bank, then direct pushes while the banks
  // are empty. A tag in flight is older than any push, and the banks are empty only when every
  // stored tag has left them.
  for (genvar outcome = 0; outcome < 2; outcome++) begin : gen_outcome
    logic [1:0] direct;

    always_comb begin
      logic [1:0] fill;
      outcome_front[outcome] = front_q;
      if (outcome == 1) outcome_front[outcome][0] = front_q[1];
      fill   = front_count_q - 2'(outcome);
      direct = '0;
      if (in_flight_q) begin
        outcome_front[outcome][fill[0]] = arriving;
        fill = fill + 1'b1;
      end
      for (int unsigned push = 0; push < 2; push++) begin
        if (push_valid_i[outcome][push] && stored_q == '0 && fill < 2'(Slots)) begin
          outcome_front[outcome][fill[0]] = push_tag_i[push];
          fill = fill + 1'b1;
          direct[push] = 1'b1;
        end
      end
      outcome_count[outcome] = fill;
    end

    always_comb begin
      logic count;
      outcome_spill_valid[outcome] = '0;
      outcome_spill_tag[outcome]   = push_tag_i;
      count                        = 1'b0;
      for (int unsigned push = 0; push < 2; push++) begin
        if (push_valid_i[outcome][push] && !direct[push]) begin
          outcome_spill_valid[outcome][count] = 1'b1;
          outcome_spill_tag[outcome][count]   = push_tag_i[push];
          count                               = 1'b1;
        end
      end
    end
  end

  assign front_d = outcome_front[ready_pop_i];
  assign front_count_d = outcome_count[ready_pop_i];
  assign spill_valid = outcome_spill_valid[ready_pop_i];
  assign spill_tag = outcome_spill_tag[ready_pop_i];
  assign spills = 2'(spill_valid[0]) + 2'(spill_valid[1]);

  // The spill count arrives late, so it only selects among slots added up in advance
  always_comb begin
    write_slot_d = write_slot_q;
    if (spill_valid[1]) write_slot_d = write_slot_q + TagBits'(2);
    else if (spill_valid[0]) write_slot_d = write_slot_q + TagBits'(1);
  end

  // One bank read per cycle while the front and the read in flight hold fewer than two tags
  assign read = stored_q != '0 && front_count_d < 2'(Slots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_count_q <= '0;
      write_slot_q <= '0;
      read_slot_q <= '0;
      stored_q <= '0;
      in_flight_q <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      front_count_q <= front_count_d;
      write_slot_q <= write_slot_d;
      stored_q <= stored_q + count_t'(spills) - count_t'(read);
      in_flight_q <= read;
      if (read) begin
        read_slot_q <= read_slot_q + 1'b1;
        read_bank_q <= read_slot_q[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    front_q <= front_d;
  end

  // Slot i of the ring sits in bank i mod 2, so the two spills of one cycle go to both banks.
  // A bank row is never read and written in one cycle, because the ring holds fewer tags than
  // it has slots.
  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic               write;
    logic [RowBits-1:0] write_row;
    tag_t               write_tag;

    always_comb begin
      write = 1'b0;
      write_row = '0;
      write_tag = spill_tag[0];
      for (int unsigned spill = 0; spill < 2; spill++) begin
        tag_t slot;
        slot = write_slot_q + TagBits'(spill);
        if (spill_valid[spill] && slot[0] == 1'(bank)) begin
          write = 1'b1;
          write_row = slot[TagBits-1:1];
          write_tag = spill_tag[spill];
        end
      end
    end

    tcl_ram_1r1w #(
        .Words          (BankWords),
        .Bits           (TagBits),
        .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write),
        .waddr_i(write_row),
        .wdata_i(write_tag),
        .re_i   (read && read_slot_q[0] == 1'(bank)),
        .raddr_i(read_slot_q[TagBits-1:1]),
        .rdata_o(bank_rdata[bank])
    );
  end

  assign ready_valid_o = front_count_q != '0;
  assign ready_tag_o = front_q[0];
  assign upcoming_valid_o = front_count_d != '0;
  assign upcoming_tag_o = front_d[0];

`ifndef SYNTHESIS
  front_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_count_q <= 2'(Slots));

  // A read lands in the cycle after it is made, always into a free front slot
  in_flight_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q |-> front_count_q < 2'(Slots));

  // Whenever a tag waits in a bank, the front and the read in flight hold two tags, so the
  // output never runs dry while tags are stored
  front_primed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stored_q != '0 || in_flight_q |-> 32'(front_count_q) + 32'(in_flight_q) == Slots);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_pop_i |-> ready_valid_o);

  ring_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stored_q) + 32'(spills) - 32'(read) <= Tags - Slots);
`endif

endmodule
