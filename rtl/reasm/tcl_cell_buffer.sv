// Cell buffer of the reassembly engine: four single-port banks of 64-byte
// cells, a poison flag per cell and the link table. A bank takes either one
// cell write or one row read per cycle, and the allocator keeps the two apart.
// A 256-bit build holds the first row of a cell here and writes both rows at once.
// The link table holds for every cell the cell two places further down its
// list, so the sequencer can walk one cell per cycle with registered addresses.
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
    // Row read, data one cycle later
    input  logic                read_valid_i,
    input  logic [CellBits-1:0] read_cell_i,
    input  logic                read_row_i,
    output logic [DataBits-1:0] read_data_o,
    output logic                read_poison_o,
    // Link table
    input  logic                link_write_i,
    input  logic [CellBits-1:0] link_waddr_i,
    input  logic [CellBits-1:0] link_wdata_i,
    input  logic                link_read_i,
    input  logic [CellBits-1:0] link_raddr_i,
    output logic [CellBits-1:0] link_rdata_o
);

  logic [    BankBits-1:0]                   write_bank;
  logic [    BankBits-1:0]                   read_bank;
  logic [    BankBits-1:0]                   read_bank_q;
  logic [   IndexBits-1:0]                   write_addr;
  logic [   IndexBits-1:0]                   read_addr;
  logic [CellDataBits-1:0]                   write_word;
  logic [       Banks-1:0][CellDataBits-1:0] bank_rdata;
  logic [CellDataBits-1:0]                   read_word;

  assign write_bank = write_cell_i[CellBits-1-:BankBits];
  assign read_bank  = read_cell_i[CellBits-1-:BankBits];
  assign write_addr = write_cell_i[IndexBits-1:0];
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

    assign write_word  = {write_data_i, write_row_i ? held_q : write_data_i};
    assign read_data_o = read_row_q ? read_word[DataBits+:DataBits] : read_word[DataBits-1:0];
  end else begin : gen_one_row
    logic unused_rows;
    assign unused_rows = write_row_i ^ read_row_i ^ write_hold_i;
    assign write_word  = write_data_i;
    assign read_data_o = read_word;
  end

  // Banks
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = write_valid_i && write_bank == BankBits'(b);
    assign bank_read  = read_valid_i && read_bank == BankBits'(b);

    tcl_ram_sp #(
        .Words(BankCells),
        .Bits (CellDataBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_write || bank_read),
        .we_i   (bank_write),
        .addr_i (bank_write ? write_addr : read_addr),
        .wdata_i(write_word),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else if (read_valid_i) begin
      read_bank_q <= read_bank;
    end
  end

  // Poison flags, one per cell, written with the cell. A cell is never read and written in one
  // cycle, because its bank takes only one of the two.
  tcl_ram_1r1w #(
      .Words          (Cells),
      .Bits           (1),
      .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
  ) u_poison (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_valid_i),
      .waddr_i(write_cell_i),
      .wdata_i(write_poison_i),
      .re_i   (read_valid_i),
      .raddr_i(read_cell_i),
      .rdata_o(read_poison_o)
  );

  // Link table
  tcl_ram_1r1w #(
      .Words(Cells),
      .Bits (CellBits)
  ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (link_write_i),
      .waddr_i(link_waddr_i),
      .wdata_i(link_wdata_i),
      .re_i   (link_read_i),
      .raddr_i(link_raddr_i),
      .rdata_o(link_rdata_o)
  );

`ifndef SYNTHESIS
  bank_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && read_valid_i |-> write_bank != read_bank)
  else $error("tcl_cell_buffer: bank %0d read and written in one cycle", write_bank);

  if (RowsPerCell > 1) begin : gen_hold_check
    hold_without_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_hold_i |-> !write_valid_i && !write_row_i);
  end else begin : gen_no_hold
    no_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !write_hold_i);
  end

  controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {write_valid_i, write_hold_i, read_valid_i, link_write_i, link_read_i}
  ));
`endif

endmodule
