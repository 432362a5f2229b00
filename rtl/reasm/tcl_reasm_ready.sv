// Ready FIFO of the reassembly engine: up to three tags in per cycle, one out.
// The two oldest tags sit in a front register that drives the output, and the
// rest wait in four RAM banks taken in turn. A tag goes straight to the front
// while the banks are empty, so it leaves one cycle after its push as from a
// flop FIFO. Otherwise the front is refilled one tag per cycle, read early
// enough that the front and the read in flight always hold two tags. The pushes
// may depend on the pop, so they come for both outcomes and the pop selects.
module tcl_reasm_ready #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned Pushes = 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Pushes in order, any of them, for a cycle without and with a pop
    input  logic [        1:0][ Pushes-1:0] push_valid_i,
    input  logic [ Pushes-1:0][TagBits-1:0] push_tag_i,
    output logic                            ready_valid_o,
    output logic [TagBits-1:0]              ready_tag_o,
    input  logic                            ready_pop_i,
    // Output of the next cycle
    output logic                            upcoming_valid_o,
    output logic [TagBits-1:0]              upcoming_tag_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankSelBits = $clog2(Banks);
  localparam int unsigned BankWords = Tags / Banks;
  localparam int unsigned RowBits = TagBits > BankSelBits ? TagBits - BankSelBits : 1;
  localparam int unsigned CountBits = TagBits + 1;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [1:0] spill_count_t;

  // Front register
  tag_t         [      Slots-1:0]             front_q;
  logic         [            1:0]             front_count_q;
  tag_t         [      Slots-1:0]             front_d;
  logic         [            1:0]             front_count_d;

  // Banks
  tag_t                                       write_slot_q;
  tag_t                                       write_slot_d;
  tag_t                                       read_slot_q;
  count_t                                     stored_q;
  logic                                       in_flight_q;
  logic         [BankSelBits-1:0]             read_bank_q;
  logic                                       read;
  tag_t         [      Banks-1:0]             bank_rdata;
  tag_t                                       arriving;

  // Pushes that go to the banks, in order
  logic         [     Pushes-1:0]             spill_valid;
  tag_t         [     Pushes-1:0]             spill_tag;
  spill_count_t                               spills;

  // Next state for a cycle without and with a pop
  tag_t         [            1:0][ Slots-1:0] outcome_front;
  logic         [            1:0][       1:0] outcome_count;
  logic         [            1:0][Pushes-1:0] outcome_spill_valid;
  tag_t         [            1:0][Pushes-1:0] outcome_spill_tag;

  assign arriving = bank_rdata[read_bank_q];

  // Front after the pop, then the tag arriving from a bank, then direct pushes while the banks
  // are empty. A tag in flight is older than any push, and the banks are empty only when every
  // stored tag has left them.
  for (genvar outcome = 0; outcome < 2; outcome++) begin : gen_outcome
    logic [Pushes-1:0] direct;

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
      for (int unsigned push = 0; push < Pushes; push++) begin
        if (push_valid_i[outcome][push] && stored_q == '0 && fill < 2'(Slots)) begin
          outcome_front[outcome][fill[0]] = push_tag_i[push];
          fill = fill + 1'b1;
          direct[push] = 1'b1;
        end
      end
      outcome_count[outcome] = fill;
    end

    always_comb begin
      spill_count_t count;
      outcome_spill_valid[outcome] = '0;
      outcome_spill_tag[outcome]   = push_tag_i;
      count                        = '0;
      for (int unsigned push = 0; push < Pushes; push++) begin
        if (push_valid_i[outcome][push] && !direct[push]) begin
          outcome_spill_valid[outcome][count] = 1'b1;
          outcome_spill_tag[outcome][count]   = push_tag_i[push];
          count                               = count + 1'b1;
        end
      end
    end
  end

  assign front_d = outcome_front[ready_pop_i];
  assign front_count_d = outcome_count[ready_pop_i];
  assign spill_valid = outcome_spill_valid[ready_pop_i];
  assign spill_tag = outcome_spill_tag[ready_pop_i];
  assign spills = spill_count_t'(spill_valid[0]) + spill_count_t'(spill_valid[1]) +
      spill_count_t'(spill_valid[2]);

  // The spills fill slots from the first, and their count arrives late, so it only selects
  // among slots added up in advance
  always_comb begin
    write_slot_d = write_slot_q;
    if (spill_valid[2]) write_slot_d = write_slot_q + TagBits'(3);
    else if (spill_valid[1]) write_slot_d = write_slot_q + TagBits'(2);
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
      read_bank_q <= '0;
    end else begin
      front_count_q <= front_count_d;
      write_slot_q <= write_slot_d;
      stored_q <= stored_q + count_t'(spills) - count_t'(read);
      in_flight_q <= read;
      if (read) begin
        read_slot_q <= read_slot_q + 1'b1;
        read_bank_q <= read_slot_q[BankSelBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    front_q <= front_d;
  end

  // Slot i of the ring sits in bank i mod 4, so the three spills of one cycle go to three
  // banks. A bank row is never read and written in one cycle, because the ring holds fewer
  // tags than it has slots.
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic               write;
    logic [RowBits-1:0] write_row;
    tag_t               write_tag;

    always_comb begin
      write = 1'b0;
      write_row = '0;
      write_tag = spill_tag[0];
      for (int unsigned spill = 0; spill < Pushes; spill++) begin
        tag_t slot;
        slot = write_slot_q + TagBits'(spill);
        if (spill_valid[spill] && slot[BankSelBits-1:0] == BankSelBits'(bank)) begin
          write = 1'b1;
          write_row = RowBits'(slot >> BankSelBits);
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
        .re_i   (read && read_slot_q[BankSelBits-1:0] == BankSelBits'(bank)),
        .raddr_i(RowBits'(read_slot_q >> BankSelBits)),
        .rdata_o(bank_rdata[bank])
    );
  end

  assign ready_valid_o = front_count_q != '0;
  assign ready_tag_o = front_q[0];
  assign upcoming_valid_o = front_count_d != '0;
  assign upcoming_tag_o = front_d[0];

  if (Tags < Banks) begin : gen_bad_tags
    $error("tcl_reasm_ready: needs at least as many tags as banks");
  end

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

  three_spills :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spill_valid[2]);
`endif

endmodule
