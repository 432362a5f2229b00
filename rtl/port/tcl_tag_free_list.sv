// Free list of one tag range
//
// Tags that were never used since reset come from a fill counter, so the list needs no
// initialization time. Returned tags go into a FIFO of two interleaved 1R1W banks, which takes
// two pushes per cycle with one write port per bank, and the two-entry tcl_read_buffer hides the
// read latency so that a tag can be taken every cycle.
module tcl_tag_free_list #(
    parameter int unsigned TagBits = 8,
    parameter int unsigned Base = 0,
    parameter int unsigned Count = 256,
    localparam int unsigned CountBits = $clog2(Count + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [          1:0]              push_valid_i,
    input  logic [          1:0][TagBits-1:0] push_tag_i,
    output logic                              head_valid_o,
    output logic [  TagBits-1:0]              head_tag_o,
    input  logic                              pop_i,
    output logic [CountBits-1:0]              free_count_o
);

  localparam int unsigned Rows = Count / 2;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned SlotBits = $clog2(Count);
  localparam int unsigned FillBits = $clog2(Base + Count + 1);

  // Fill counter
  logic [FillBits-1:0] fill_next_q;
  logic                fill_active;
  logic                fill_pop;

  assign fill_active = fill_next_q != FillBits'(Base + Count);
  assign fill_pop = pop_i && fill_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_next_q <= FillBits'(Base);
    end else if (fill_pop) begin
      fill_next_q <= fill_next_q + 1'b1;
    end
  end

  // Pushes packed into the next free slots
  logic               first_valid;
  logic               second_valid;
  logic [TagBits-1:0] first_tag;
  logic [TagBits-1:0] second_tag;

  assign first_valid = |push_valid_i;
  assign second_valid = &push_valid_i;
  assign first_tag = push_valid_i[0] ? push_tag_i[0] : push_tag_i[1];
  assign second_tag = push_tag_i[1];

  // Slot pointers, bit 0 is the bank
  logic [ SlotBits-1:0] write_slot_q;
  logic [ SlotBits-1:0] read_slot_q;
  logic [ SlotBits-1:0] write_slot_one;
  logic [ SlotBits-1:0] write_slot_two;
  logic [ SlotBits-1:0] read_slot_one;
  logic [CountBits-1:0] stored_q;
  logic                 fetch;

  assign write_slot_one = write_slot_q == SlotBits'(Count - 1) ? '0 : write_slot_q + 1'b1;
  assign write_slot_two = write_slot_one == SlotBits'(Count - 1) ? '0 : write_slot_one + 1'b1;
  assign read_slot_one  = read_slot_q == SlotBits'(Count - 1) ? '0 : read_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      stored_q     <= '0;
    end else begin
      if (second_valid) write_slot_q <= write_slot_two;
      else if (first_valid) write_slot_q <= write_slot_one;
      if (fetch) read_slot_q <= read_slot_one;
      stored_q <= stored_q + CountBits'(first_valid) + CountBits'(second_valid) - CountBits'(fetch);
    end
  end

  // Banks
  logic [1:0][TagBits-1:0] bank_rdata;
  logic                    pending_bank_q;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    localparam logic BankBit = bank == 1;

    logic               bank_first;
    logic               write;
    logic [RowBits-1:0] write_row;
    logic [TagBits-1:0] write_tag;
    logic               read;

    assign bank_first = write_slot_q[0] == BankBit;
    assign write = bank_first ? first_valid : second_valid;
    assign write_row = bank_first ? write_slot_q[SlotBits-1:1] : write_slot_one[SlotBits-1:1];
    assign write_tag = bank_first ? first_tag : second_tag;
    assign read = fetch && read_slot_q[0] == BankBit;

    // A slot is read only in a cycle after the one that wrote it
    tcl_ram_1r1w #(
        .Words          (Rows),
        .Bits           (TagBits),
        .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write),
        .waddr_i(write_row),
        .wdata_i(write_tag),
        .re_i   (read),
        .raddr_i(read_slot_q[SlotBits-1:1]),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_bank_q <= 1'b0;
    end else if (fetch) begin
      pending_bank_q <= read_slot_q[0];
    end
  end

  // Output buffer
  logic               head_valid_q;
  logic [TagBits-1:0] head_q;
  logic [        1:0] buffered;
  logic               buffer_pop;

  assign buffer_pop = pop_i && !fill_active;

  tcl_read_buffer #(
      .T(logic [TagBits-1:0])
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .available_i(stored_q != '0),
      .fetch_o    (fetch),
      .rdata_i    (bank_rdata[pending_bank_q]),
      .valid_o    (head_valid_q),
      .data_o     (head_q),
      .pop_i      (buffer_pop),
      .buffered_o (buffered)
  );

  // Head and count
  assign head_valid_o = fill_active || head_valid_q;
  assign head_tag_o = fill_active ? TagBits'(fill_next_q) : head_q;
  assign free_count_o = CountBits'(FillBits'(Base + Count) - fill_next_q) + stored_q
      + CountBits'(buffered);

`ifndef SYNTHESIS
  pop_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  never_overfull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_count_o) + 32'(first_valid) + 32'(second_valid) <= Count);

  // Offsets from the base wrap around below it, so one compare checks both ends
  fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_next_q) - Base <= Count);

  push_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!push_valid_i[0] || 32'(push_tag_i[0]) - Base < Count) &&
      (!push_valid_i[1] || 32'(push_tag_i[1]) - Base < Count));

  distinct_pushes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_valid |-> push_tag_i[0] != push_tag_i[1]);

  head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o |-> !$isunknown(head_tag_o));

  initial begin
    assert (Count >= 4 && Count % 2 == 0)
    else $error("tcl_tag_free_list: Count must be even and at least four");
  end
`endif

endmodule
