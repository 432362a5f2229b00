// Cell allocator of the reassembly engine. Each of the four banks hands out
// its never-used cells from a fill counter first and then recycled cells from
// its own free FIFO, so nothing is initialized after reset. A new cell comes
// from a bank that the R sequencer does not want to read in this cycle, and
// the sequencer is asked to yield only when that bank holds the only free cells.
// Every write takes a new cell, so none is tied to the bank being read. A
// completion whose last row spills over takes a second cell, from another bank,
// in the same cycle.
module tcl_cell_alloc #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    localparam int unsigned Cells = tcl_pkg::tcl_cells(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned Banks = tcl_pkg::CellBanks,
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned IndexBits = CellBits - BankBits,
    localparam int unsigned BankCells = Cells / Banks,
    localparam int unsigned PairAhead = 5,
    localparam bit FreeInRam = BankCells * IndexBits > tcl_common_pkg::FlopTableMaxBits
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Cell write of this cycle, known early
    input  logic                want_cell_i,
    input  logic                take_cell_i,
    output logic [CellBits-1:0] cell_o,
    // Second cell of this cycle, for a spilled row
    input  logic                want_pair_i,
    input  logic                take_pair_i,
    output logic [CellBits-1:0] pair_cell_o,
    output logic                pair_ready_o,
    output logic                pair_doubt_o,
    // Sequencer read of this cycle
    input  logic                read_want_i,
    input  logic [BankBits-1:0] read_bank_i,
    output logic                read_yield_o,
    // Cells drained by the sequencer
    input  logic                free_valid_i,
    input  logic [CellBits-1:0] free_cell_i,
    output logic [        12:0] free_cells_o
);

  logic [    Banks-1:0]                available;
  logic [    Banks-1:0]                candidate;
  logic [    Banks-1:0]                fresh;
  logic [    Banks-1:0]                fifo_valid;
  logic [    Banks-1:0]                fifo_pop;
  logic [    Banks-1:0][IndexBits-1:0] fifo_head;
  logic [    Banks-1:0][  IndexBits:0] fill_q;
  logic [ BankBits-1:0]                rotate_q;
  logic [ BankBits-1:0]                bank;
  logic                                found;
  logic [IndexBits-1:0]                index;
  logic [ BankBits-1:0]                pair_bank;
  logic                                pair_found;
  logic [IndexBits-1:0]                pair_index;
  logic [    Banks-1:0]                bank_take;
  logic [    Banks-1:0][  IndexBits:0] bank_free_q;
  logic [    Banks-1:0][  IndexBits:0] bank_ready_q;
  logic [    Banks-1:0]                bank_pair;
  logic [    Banks-1:0]                bank_ahead;
  logic                                pair_doubt_q;
  logic [         12:0]                free_cells_q;
  logic                                take;

  // Free FIFOs and fill counters
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic push;

    assign push = free_valid_i && free_cell_i[CellBits-1-:BankBits] == BankBits'(b);
    assign fresh[b] = fill_q[b] != (IndexBits + 1)'(BankCells);
    assign available[b] = fresh[b] || fifo_valid[b];
    assign bank_take[b] = (take && bank == BankBits'(b)) ||
        (take_pair_i && pair_bank == BankBits'(b));
    assign fifo_pop[b] = bank_take[b] && !fresh[b];

    // The fill counter and the reservation bound the FIFO, so its flags are not needed. A
    // freed cell reaches the head of a RAM FIFO two cycles later than in flops. That is
    // harmless for a single cell, because the space is handed back to admission with the
    // cell, and the read it admits needs a round trip on the link before it writes a cell.
    /* verilator lint_off PINCONNECTEMPTY */
    tcl_fifo #(
        .T     (logic [IndexBits-1:0]),
        .Depth (BankCells),
        .UseRam(FreeInRam)
    ) u_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .push_valid_i(push),
        .push_ready_o(),
        .push_data_i (free_cell_i[IndexBits-1:0]),
        .pop_valid_o (fifo_valid[b]),
        .pop_ready_i (fifo_pop[b]),
        .pop_data_o  (fifo_head[b]),
        .count_o     (),
        .full_o      (),
        .empty_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[b] <= '0;
      end else if (bank_take[b] && fresh[b]) begin
        fill_q[b] <= fill_q[b] + 1'b1;
      end
    end

    // Free cells of the bank, counted apart from the FIFO for the gauge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_free_q[b] <= (IndexBits + 1)'(BankCells);
      end else begin
        bank_free_q[b] <= bank_free_q[b] + (IndexBits + 1)'(push) - (IndexBits + 1)'(bank_take[b]);
      end
    end

    // Free cells that a take can reach now or in the cycles after. A cell freed into a RAM
    // FIFO joins them two cycles late, when it can be at the head, because the pair promise
    // counts on the cells it sees being there in the next cycle.
    logic settle;

    if (FreeInRam) begin : gen_settle_late
      logic [1:0] freed_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) freed_q <= '0;
        else freed_q <= {freed_q[0], push};
      end

      assign settle = freed_q[1];
    end else begin : gen_settle_now
      assign settle = push;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_ready_q[b] <= (IndexBits + 1)'(BankCells);
      end else begin
        bank_ready_q[b] <= bank_ready_q[b] + (IndexBits + 1)'(settle) -
            (IndexBits + 1)'(bank_take[b]);
      end
    end

    assign bank_pair[b]  = bank_ready_q[b] >= (IndexBits + 1)'(2);
    assign bank_ahead[b] = bank_ready_q[b] >= (IndexBits + 1)'(PairAhead);
  end

  // Bank choice, rotating from the last bank used
  assign candidate = available & ~({Banks{read_want_i}} & (Banks'(1) << read_bank_i));

  always_comb begin
    bank  = read_bank_i;
    found = 1'b0;
    for (int unsigned step = 0; step < Banks; step++) begin
      if (!found && candidate[BankBits'(rotate_q+BankBits'(step))]) begin
        bank  = BankBits'(rotate_q + BankBits'(step));
        found = 1'b1;
      end
    end
  end

  // Pair bank, the next candidate after the first
  always_comb begin
    pair_bank  = read_bank_i;
    pair_found = 1'b0;
    for (int unsigned step = 1; step < Banks; step++) begin
      if (!pair_found && candidate[BankBits'(bank+BankBits'(step))]) begin
        pair_bank  = BankBits'(bank + BankBits'(step));
        pair_found = 1'b1;
      end
    end
  end

  assign read_yield_o = (want_cell_i && !found) || (want_pair_i && !pair_found);
  assign take = take_cell_i;
  assign index = fresh[bank] ? fill_q[bank][IndexBits-1:0] : fifo_head[bank];
  assign cell_o = {bank, index};
  assign pair_index = fresh[pair_bank] ? fill_q[pair_bank][IndexBits-1:0] : fifo_head[pair_bank];
  assign pair_cell_o = {pair_bank, pair_index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else if (take_pair_i) begin
      rotate_q <= pair_bank + 1'b1;
    end else if (take) begin
      rotate_q <= bank + 1'b1;
    end
  end

  // A pair promise in cycle t holds for a take in cycle t+1. Only the take of cycle t still
  // draws on the counts, at most one cell a bank, so three banks with two free cells leave
  // two apart from the read. The promise reads the count flops and stays off the take path.
  assign pair_ready_o = $countones(bank_pair) >= 3;

  // The receive parser leaves a gap behind a spilling completion while we are in doubt, and it
  // decides that two cycles before the promise above is read. Up to three takes fall between
  // the counts seen here and that promise, at most one per bank and cycle, so a bank needs
  // five free cells to keep two. The flag leaves a flop because the parser's ready reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_doubt_q <= 1'b1;
    end else begin
      pair_doubt_q <= $countones(bank_ahead) < 3;
    end
  end

  assign pair_doubt_o = pair_doubt_q;

  // Free cell gauge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cells_q <= 13'(Cells);
    end else begin
      free_cells_q <= free_cells_q + 13'(free_valid_i) - 13'(take) - 13'(take_pair_i);
    end
  end

  assign free_cells_o = free_cells_q;

`ifndef SYNTHESIS
  logic [Cells-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (free_valid_i) owned_q[free_cell_i] <= 1'b0;
      if (take) owned_q[cell_o] <= 1'b1;
      if (take_pair_i) owned_q[pair_cell_o] <= 1'b1;
    end
  end

  pair_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (want_pair_i |-> want_cell_i) and (take_pair_i |-> take_cell_i && want_pair_i));

  pair_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      want_pair_i |-> found && pair_found && available[pair_bank] && pair_bank != bank)
  else $error("tcl_cell_alloc: no second bank apart from the read for a spilled row");

  pair_cell_not_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_pair_i |-> !owned_q[pair_cell_o]);

  int unsigned bank_free_sum;

  always_comb begin
    bank_free_sum = 0;
    for (int unsigned b = 0; b < Banks; b++) bank_free_sum += 32'(bank_free_q[b]);
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_ready_checks
    ready_within_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_ready_q[b] <= bank_free_q[b]);

    take_of_ready_cell :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_take[b] |-> bank_ready_q[b] != '0);
  end

  bank_gauge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_cells_q) == bank_free_sum);

  take_only_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cell_i |-> want_cell_i);

  cell_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) want_cell_i |-> available[bank])
  else $error("tcl_cell_alloc: no free cell in any bank");

  cell_not_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !owned_q[cell_o])
  else $error("tcl_cell_alloc: cell %0d allocated twice", cell_o);

  free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> owned_q[free_cell_i])
  else $error("tcl_cell_alloc: cell %0d freed while not allocated", free_cell_i);

  free_cells_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_cells_q <= 13'(Cells));

  // Formal properties, as proved in dv/formal/cell_alloc
  gauge_matches_owners :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_cells_q) + $countones(
      owned_q
  ) == Cells);

  cell_found_without_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      want_cell_i && !read_want_i |-> !read_yield_o);

  // A spill that the parser let through without a gap finds the promise two cycles later
  logic [1:0] doubt_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) doubt_seen_q <= '1;
    else doubt_seen_q <= {doubt_seen_q[0], pair_doubt_q};
  end

  doubt_covers_promise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !doubt_seen_q[1] |-> pair_ready_o);
`endif

endmodule
