// Cell buffer of the reassembly engine: four single-port banks of 64-byte
// cells, a poison flag per cell and the link table. A bank takes either one
// cell write or one row read per cycle, and the allocator keeps the two apart.
// A 256-bit build holds the first row of a cell here and writes both rows at once.
// A row that spills over from a completion's last beat is written in the same
// cycle, into the same cell or into a second one in another bank.
// The link table holds for every cell the cell two places further down its
// list, so the sequencer can walk one cell per cycle with registered addresses.
// It is kept in two halves by the cell's place in its list, even and odd, so a
// spill can write the links of two neighbours in one cycle.
module tcl_cell_buffer #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned Cells = tcl_pkg::tcl_cells(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned Banks = tcl_pkg::CellBanks,
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned IndexBits = CellBits - BankBits,
    localparam int unsigned RowsPerCell = tcl_pkg::tcl_rows_per_cell(Cfg),
    localparam int unsigned BankCells = Cells / Banks,
    localparam int unsigned CellDataBits = DataBits * RowsPerCell
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Cell write, or a first row held for it
    input  logic                write_valid_i,
    input  logic                write_hold_i,
    input  logic [CellBits-1:0] write_cell_i,
    input  logic                write_row_i,
    input  logic [DataBits-1:0] write_data_i,
    input  logic                write_poison_i,
    // Spilled row, as the second row of the cell above or in a cell of its own
    input  logic [DataBits-1:0] spill_data_i,
    input  logic                spill_row_i,
    input  logic                spill_valid_i,
    input  logic [CellBits-1:0] spill_cell_i,
    // Row read, data one cycle later
    input  logic                read_valid_i,
    input  logic [CellBits-1:0] read_cell_i,
    input  logic                read_row_i,
    output logic [DataBits-1:0] read_data_o,
    output logic                read_poison_o,
    // Link table
    input  logic                link_write_i,
    input  logic                link_odd_i,
    input  logic [CellBits-1:0] link_waddr_i,
    input  logic [CellBits-1:0] link_wdata_i,
    input  logic                spill_link_write_i,
    input  logic                spill_link_odd_i,
    input  logic [CellBits-1:0] spill_link_waddr_i,
    input  logic [CellBits-1:0] spill_link_wdata_i,
    input  logic                link_read_i,
    input  logic                link_read_odd_i,
    input  logic [CellBits-1:0] link_raddr_i,
    output logic [CellBits-1:0] link_rdata_o
);

  logic [    BankBits-1:0]                   write_bank;
  logic [    BankBits-1:0]                   spill_bank;
  logic [    BankBits-1:0]                   read_bank;
  logic [    BankBits-1:0]                   read_bank_q;
  logic [   IndexBits-1:0]                   write_addr;
  logic [   IndexBits-1:0]                   spill_addr;
  logic [   IndexBits-1:0]                   read_addr;
  logic [CellDataBits-1:0]                   write_word;
  logic [CellDataBits-1:0]                   spill_word;
  logic [       Banks-1:0]                   bank_poison;
  logic [       Banks-1:0][CellDataBits-1:0] bank_rdata;
  logic [CellDataBits-1:0]                   read_word;

  assign write_bank = write_cell_i[CellBits-1-:BankBits];
  assign spill_bank = spill_cell_i[CellBits-1-:BankBits];
  assign read_bank  = read_cell_i[CellBits-1-:BankBits];
  assign write_addr = write_cell_i[IndexBits-1:0];
  assign spill_addr = spill_cell_i[IndexBits-1:0];
  assign read_addr  = read_cell_i[IndexBits-1:0];
  assign read_word  = bank_rdata[read_bank_q];

  // A 256-bit build keeps both rows of a cell in one bank word. A cell that
  // ends in its first row, or starts in its second, leaves the other row
  // undefined, and the sequencer never reads it.
  if (RowsPerCell > 1) begin : gen_two_rows
    logic [DataBits-1:0] held_q;
    logic                read_row_q;

    always_ff @(posedge clk_i) begin
      if (write_hold_i) held_q <= write_data_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= 1'b0;
      end else if (read_valid_i) begin
        read_row_q <= read_row_i;
      end
    end

    always_comb begin
      if (write_row_i) write_word = {write_data_i, held_q};
      else if (spill_row_i) write_word = {spill_data_i, write_data_i};
      else write_word = {write_data_i, write_data_i};
    end

    assign spill_word  = {spill_data_i, spill_data_i};
    assign read_data_o = read_row_q ? read_word[DataBits+:DataBits] : read_word[DataBits-1:0];
  end else begin : gen_one_row
    logic unused_rows;
    assign unused_rows = write_row_i ^ read_row_i ^ write_hold_i ^ spill_row_i;
    assign write_word  = write_data_i;
    assign spill_word  = spill_data_i;
    assign read_data_o = read_word;
  end

  // Banks, each with its poison flags. A cell is never read and written in one cycle, because
  // its bank takes only one of the two.
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic                    bank_write;
    logic                    bank_spill;
    logic                    bank_read;
    logic                    bank_first;
    logic [   IndexBits-1:0] bank_waddr;
    logic [CellDataBits-1:0] bank_wdata;

    assign bank_write = write_valid_i && write_bank == BankBits'(b);
    assign bank_spill = spill_valid_i && spill_bank == BankBits'(b);
    assign bank_read  = read_valid_i && read_bank == BankBits'(b);
    // The write port is picked by the cells' banks alone, so the late take only enables it
    assign bank_first = write_bank == BankBits'(b);
    assign bank_waddr = bank_first ? write_addr : spill_addr;
    assign bank_wdata = bank_first ? write_word : spill_word;

    tcl_ram_sp #(
        .Words(BankCells),
        .Bits (CellDataBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_write || bank_spill || bank_read),
        .we_i   (bank_write || bank_spill),
        .addr_i (bank_write || bank_spill ? bank_waddr : read_addr),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[b])
    );

    tcl_ram_1r1w #(
        .Words          (BankCells),
        .Bits           (1),
        .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
    ) u_poison (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (bank_write || bank_spill),
        .waddr_i(bank_waddr),
        .wdata_i(write_poison_i),
        .re_i   (bank_read),
        .raddr_i(read_addr),
        .rdata_o(bank_poison[b])
    );
  end

  assign read_poison_o = bank_poison[read_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else if (read_valid_i) begin
      read_bank_q <= read_bank;
    end
  end

  // Link table halves. Both are read at once and the half of the read cell's place is kept.
  logic [1:0][CellBits-1:0] half_rdata;
  logic                     read_odd_q;

  for (genvar h = 0; h < 2; h++) begin : gen_link
    logic half_write;
    logic half_spill;

    assign half_write = link_write_i && link_odd_i == 1'(h);
    assign half_spill = spill_link_write_i && spill_link_odd_i == 1'(h);

    tcl_ram_1r1w #(
        .Words(Cells),
        .Bits (CellBits)
    ) u_link (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (half_write || half_spill),
        .waddr_i(half_spill ? spill_link_waddr_i : link_waddr_i),
        .wdata_i(half_spill ? spill_link_wdata_i : link_wdata_i),
        .re_i   (link_read_i),
        .raddr_i(link_raddr_i),
        .rdata_o(half_rdata[h])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_odd_q <= 1'b0;
    end else if (link_read_i) begin
      read_odd_q <= link_read_odd_i;
    end
  end

  assign link_rdata_o = half_rdata[read_odd_q];

`ifndef SYNTHESIS
  bank_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && read_valid_i |-> write_bank != read_bank)
  else $error("tcl_cell_buffer: bank %0d read and written in one cycle", write_bank);

  spill_bank_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill_valid_i |-> write_valid_i && !spill_row_i && spill_bank != write_bank &&
      (!read_valid_i || spill_bank != read_bank))
  else $error("tcl_cell_buffer: spilled row meets another access of bank %0d", spill_bank);

  link_halves_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_write_i && spill_link_write_i |-> link_odd_i != spill_link_odd_i);

  if (RowsPerCell > 1) begin : gen_hold_check
    hold_without_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_hold_i |-> !write_valid_i && !write_row_i);

    spill_row_beside_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        spill_row_i |-> write_valid_i && !write_row_i && !spill_valid_i);
  end else begin : gen_no_hold
    no_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !write_hold_i);
  end

  controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        write_valid_i,
        write_hold_i,
        read_valid_i,
        link_write_i,
        link_read_i,
        spill_valid_i,
        spill_row_i,
        spill_link_write_i
      }
  ));
`endif

endmodule
