// Formal wrapper of the cell allocator

module tcl_cell_alloc_fv #(
    parameter int unsigned BufferKib = 1,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(1, 512, 16, BufferKib, 2),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                want_cell_i,
    input logic                take_cell_i,
    input logic                want_pair_i,
    input logic                take_pair_i,
    input logic                read_want_i,
    input logic [         1:0] read_bank_i,
    input logic                free_valid_i,
    input logic [CellBits-1:0] free_cell_i
);

  localparam int unsigned Cells = tcl_pkg::tcl_cells(Cfg);

  logic [CellBits-1:0] taken_cell;
  logic [CellBits-1:0] pair_cell;
  logic                pair_ready;
  logic                read_yield;
  logic [        12:0] free_cells;

  tcl_cell_alloc #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .want_cell_i (want_cell_i),
      .take_cell_i (take_cell_i),
      .cell_o      (taken_cell),
      .want_pair_i (want_pair_i),
      .take_pair_i (take_pair_i),
      .pair_cell_o (pair_cell),
      .pair_ready_o(pair_ready),
      .read_want_i (read_want_i),
      .read_bank_i (read_bank_i),
      .read_yield_o(read_yield),
      .free_valid_i(free_valid_i),
      .free_cell_i (free_cell_i),
      .free_cells_o(free_cells)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Ghost owner map, one bit per cell held by a tag or the drain
  logic [Cells-1:0] held_q;
  logic [      5:0] held_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else begin
      if (free_valid_i) held_q[free_cell_i] <= 1'b0;
      if (take_cell_i) held_q[taken_cell] <= 1'b1;
      if (take_pair_i) held_q[pair_cell] <= 1'b1;
      held_count_q <= held_count_q + 6'(take_cell_i) + 6'(take_pair_i) - 6'(free_valid_i);
    end
  end

  // A pair is wanted only in the cycle after the allocator promised one
  logic pair_promised_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pair_promised_q <= 1'b0;
    else pair_promised_q <= pair_ready;
  end

  // Interface rules
  always_comb begin
    if (rst_ni) begin
      assume (!take_cell_i || want_cell_i);
      assume (!want_cell_i || held_count_q < 6'(Cells));
      assume (!take_pair_i || (want_pair_i && take_cell_i));
      assume (!want_pair_i || (want_cell_i && pair_promised_q && held_count_q + 6'd1 < 6'(Cells)));
      assume (!free_valid_i || held_q[free_cell_i]);
    end
  end

  // Properties
  cell_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !take_cell_i || !held_q[taken_cell]);

  pair_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !take_pair_i || (!held_q[pair_cell] && pair_cell != taken_cell));

  cell_found_without_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(want_cell_i && !read_want_i) || !read_yield);

  gauge_matches_owners :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_cells) + 32'(held_count_q) == Cells);

  // Every cell sits in exactly one place: held, unused behind the fill counter, or once in its
  // bank's free FIFO
  localparam int unsigned Banks = tcl_pkg::CellBanks;
  localparam int unsigned BankCells = Cells / Banks;
  localparam int unsigned IndexBits = CellBits - 2;

  logic [Banks-1:0][IndexBits:0] fill;
  logic [Banks-1:0][IndexBits:0] fifo_count;
  logic [Banks-1:0][IndexBits-1:0] fifo_read;
  logic [Banks-1:0][IndexBits-1:0] fifo_write;
  logic [Banks-1:0][BankCells-1:0][IndexBits-1:0] fifo_entry;

  for (genvar b = 0; b < Banks; b++) begin : gen_peek
    assign fill[b] = dut.fill_q[b];
    assign fifo_count[b] = dut.gen_bank[b].u_free.count_q;
    assign fifo_read[b] = dut.gen_bank[b].u_free.read_ptr_q;
    assign fifo_write[b] = dut.gen_bank[b].u_free.write_ptr_q;
    for (genvar e = 0; e < BankCells; e++) begin : gen_entry
      assign fifo_entry[b][e] = dut.gen_bank[b].u_free.gen_flops.mem_q[e];
    end
  end

  logic [Cells-1:0] placed_once;

  // Bank sizes are powers of two, so FIFO slots wrap in IndexBits
  always_comb begin
    for (int unsigned c = 0; c < Cells; c++) begin
      logic [4:0] places;
      logic [IndexBits-1:0] index;
      index  = IndexBits'(c % BankCells);
      places = 5'(held_q[c]) + 5'(fill[c/BankCells] <= (IndexBits + 1)'(index));
      for (int unsigned e = 0; e < BankCells; e++) begin
        if ((IndexBits + 1)'(e) < fifo_count[c/BankCells] &&
            fifo_entry[c/BankCells][fifo_read[c/BankCells]+IndexBits'(e)] == index) begin
          places = places + 5'd1;
        end
      end
      placed_once[c] = places == 5'd1;
    end
  end

  cell_in_one_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &placed_once);

  for (genvar b = 0; b < Banks; b++) begin : gen_fifo_shape
    fifo_pointers_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fifo_write[b] == fifo_read[b] + IndexBits'(fifo_count[b]));

    fill_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill[b] <= (IndexBits + 1)'(BankCells));

    fifo_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count[b] <= (IndexBits + 1)'(BankCells));

    bank_free_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dut.bank_free_q[b] == (IndexBits + 1)'(BankCells) - fill[b] + fifo_count[b]);

    // The pair promise reads the reachable count, which is the plain one while the free FIFOs
    // are flops, as at this size
    bank_ready_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dut.bank_ready_q[b] == dut.bank_free_q[b]);
  end

  held_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_count_q) == $countones(held_q));

endmodule
