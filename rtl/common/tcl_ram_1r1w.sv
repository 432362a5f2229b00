// RAM with one read and one write port on one clock and one cycle of read
// latency. Small arrays are flops, larger ones are tiled from ASAP7 register
// file macros (several words share a macro row through the write mask where
// they fit), and where two single-port SRAM banks are smaller a live value
// table picks the bank that holds each word and writes go to the bank not
// being read. ReadDuringWrite sets what a read of the address written in the
// same cycle returns: the old word, the new word, or undefined (X in
// simulation), and a bypass register supplies it where the array cannot.
// Writes to shared rows are held for a cycle, so that the row's write mask
// comes from a lane register and not from the write address.
module tcl_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits = 32,
    parameter tcl_common_pkg::tcl_rdw_e ReadDuringWrite = tcl_common_pkg::RdwOldData,
    parameter tcl_common_pkg::tcl_ram_impl_e Impl = tcl_common_pkg::RamAuto,
    localparam int unsigned AddrBits = Words > 1 ? $clog2(Words) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [    Bits-1:0] wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [    Bits-1:0] rdata_o
);

  localparam tcl_common_pkg::tcl_ram_impl_e Resolved = tcl_common_pkg::ram_1r1w_impl(
      Impl, Words, Bits
  );
  localparam bit NewData = ReadDuringWrite == tcl_common_pkg::RdwNewData;
  localparam bit OldData = ReadDuringWrite == tcl_common_pkg::RdwOldData;
  localparam bit Regfile = Resolved == tcl_common_pkg::RamMacro;
  localparam int unsigned Pack = Regfile ? tcl_common_pkg::regfile_pack(
      tcl_common_pkg::regfile_pick(Words, Bits), Bits
  ) : 1;
  localparam int unsigned LaneBits = Pack > 1 ? $clog2(Pack) : 1;
  localparam bit HeldWrite = Regfile && (OldData || Pack > 1);

  if (Resolved == tcl_common_pkg::RamFlops) begin : gen_flops
    logic [Bits-1:0] mem_q     [Words];
    logic [Bits-1:0] rdata_q;
    logic            collision;

    assign collision = re_i && we_i && raddr_i == waddr_i;

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= NewData && collision ? wdata_i : mem_q[raddr_i];
    end

    // Simulation poisons read data outside the cycle after a read, and an
    // undefined read-during-write, to match the macros.
`ifndef SYNTHESIS
    logic read_q;

    always_ff @(posedge clk_i)
      read_q <= re_i && !(ReadDuringWrite == tcl_common_pkg::RdwUndefined && collision);

    assign rdata_o = read_q ? rdata_q : 'x;
`else
    assign rdata_o = rdata_q;
`endif

  end else begin : gen_array
    logic                array_we;
    logic [AddrBits-1:0] array_waddr;
    logic [    Bits-1:0] array_wdata;
    logic [    Pack-1:0] array_lanes;
    logic [    Bits-1:0] array_rdata;
    logic                bypass;
    logic                bypass_load;
    logic [    Bits-1:0] bypass_wdata;
    logic                bypass_q;
    logic [    Bits-1:0] bypass_data_q;

    // Write and bypass source. The macros return X for the written bits when
    // one address is read and written in the same cycle, so for old data on
    // the register files every write is held one cycle and a read of the
    // held address is taken from the holding register. Shared rows hold
    // their writes too, whatever ReadDuringWrite is, and decode the lane
    // into a register on the way, because a lane decode of the write address
    // would drive every mask pin of the row.
    if (HeldWrite) begin : gen_held_write
      logic                held_q;
      logic [AddrBits-1:0] held_addr_q;
      logic [    Bits-1:0] held_data_q;
      logic                write_hit;
      logic                held_hit;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          held_q <= 1'b0;
        end else begin
          held_q <= we_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (we_i) begin
          held_addr_q <= waddr_i;
          held_data_q <= wdata_i;
        end
      end

      // The lanes are reset, which also keeps synthesis from merging a lane
      // with the address bit that it equals.
      if (Pack > 1) begin : gen_lanes
        logic [Pack-1:0] held_lanes_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            held_lanes_q <= '0;
          end else if (we_i) begin
            held_lanes_q <= Pack'(1) << waddr_i[LaneBits-1:0];
          end
        end

        assign array_lanes = held_lanes_q;
      end else begin : gen_one_lane
        assign array_lanes = 1'b1;
      end

      // A new word written in the read cycle wins over the held one
      assign write_hit = NewData && we_i && raddr_i == waddr_i;
      assign held_hit = held_q && raddr_i == held_addr_q;

      assign array_we = held_q;
      assign array_waddr = held_addr_q;
      assign array_wdata = held_data_q;
      assign bypass = re_i && (write_hit || held_hit);
      assign bypass_wdata = write_hit ? wdata_i : held_data_q;

      // Loaded every cycle, so that the address compare drives one flop and
      // not the enables of the whole word
      assign bypass_load = 1'b1;

    end else begin : gen_direct_write
      assign array_we = we_i;
      assign array_waddr = waddr_i;
      assign array_wdata = wdata_i;
      assign array_lanes = 1'b1;
      assign bypass = NewData && re_i && we_i && raddr_i == waddr_i;
      assign bypass_wdata = wdata_i;
      assign bypass_load = bypass;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q <= 1'b0;
      end else if (re_i) begin
        bypass_q <= bypass;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bypass_load) bypass_data_q <= bypass_wdata;
    end

    assign rdata_o = bypass_q ? bypass_data_q : array_rdata;

    if (Regfile) begin : gen_regfile
      localparam int unsigned Kind = tcl_common_pkg::regfile_pick(Words, Bits);
      localparam int unsigned RowBits = Pack * Bits;
      localparam int unsigned Rows = tcl_common_pkg::ceil_div(Words, Pack);
      localparam int unsigned TileWords = tcl_common_pkg::regfile_words(Kind);
      localparam int unsigned TileBits = tcl_common_pkg::regfile_bits(Kind);
      localparam int unsigned TileAddrBits = $clog2(TileWords);
      localparam int unsigned Banks = tcl_common_pkg::ceil_div(Rows, TileWords);
      localparam int unsigned Columns = tcl_common_pkg::ceil_div(RowBits, TileBits);
      localparam int unsigned PaddedBits = Columns * TileBits;
      localparam int unsigned BankBits = Banks > 1 ? $clog2(Banks) : 1;
      localparam int unsigned WideBits = AddrBits + TileAddrBits + BankBits + LaneBits;
      localparam int unsigned LaneShift = Pack > 1 ? LaneBits : 0;

      logic [    WideBits-1:0]           write_wide;
      logic [    WideBits-1:0]           read_wide;
      logic [TileAddrBits-1:0]           write_row;
      logic [TileAddrBits-1:0]           read_row;
      logic [    BankBits-1:0]           write_bank;
      logic [    BankBits-1:0]           read_bank;
      logic [    LaneBits-1:0]           read_lane;
      logic [    BankBits-1:0]           read_bank_q;
      logic [    LaneBits-1:0]           read_lane_q;
      logic [  PaddedBits-1:0]           row_wdata;
      logic [  PaddedBits-1:0]           row_wmask;
      logic [  PaddedBits-1:0]           bank_rdata  [Banks];
      logic [  PaddedBits-1:0]           row_rdata;
      logic [        Pack-1:0][Bits-1:0] row_words;

      // Address split into bank, row and lane
      assign write_wide = WideBits'(array_waddr);
      assign read_wide  = WideBits'(raddr_i);
      assign read_lane  = Pack > 1 ? read_wide[LaneBits-1:0] : '0;
      assign write_row  = write_wide[LaneShift+:TileAddrBits];
      assign read_row   = read_wide[LaneShift+:TileAddrBits];
      assign write_bank = Banks > 1 ? write_wide[LaneShift+TileAddrBits+:BankBits] : '0;
      assign read_bank  = Banks > 1 ? read_wide[LaneShift+TileAddrBits+:BankBits] : '0;

      // Word placed in its lane
      always_comb begin
        row_wdata = '0;
        row_wmask = '0;
        for (int unsigned lane = 0; lane < Pack; lane++) begin
          row_wdata[lane*Bits+:Bits] = array_wdata;
          row_wmask[lane*Bits+:Bits] = {Bits{array_lanes[lane]}};
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_bank_q <= '0;
          read_lane_q <= '0;
        end else if (re_i) begin
          read_bank_q <= read_bank;
          read_lane_q <= read_lane;
        end
      end

      // Tiles
      for (genvar row = 0; row < Banks; row++) begin : gen_bank
        logic bank_we;
        logic bank_re;

        assign bank_we = array_we && (write_bank == BankBits'(row));
        assign bank_re = re_i && (read_bank == BankBits'(row));

        for (genvar column = 0; column < Columns; column++) begin : gen_column
          tcl_regfile_macro #(
              .Kind(Kind)
          ) u_macro (
              .clk_i  (clk_i),
              .re_i   (bank_re),
              .raddr_i(read_row),
              .rdata_o(bank_rdata[row][column*TileBits+:TileBits]),
              .we_i   (bank_we),
              .waddr_i(write_row),
              .wdata_i(row_wdata[column*TileBits+:TileBits]),
              .wmask_i(row_wmask[column*TileBits+:TileBits])
          );
        end
      end

      // Read bank and lane mux
      assign row_rdata   = bank_rdata[read_bank_q];
      assign row_words   = row_rdata[RowBits-1:0];
      assign array_rdata = row_words[read_lane_q];

      if (PaddedBits > RowBits) begin : gen_unused
        logic unused_padding;
        assign unused_padding = ^row_rdata[PaddedBits-1:RowBits];
      end

      logic unused_addr;
      assign unused_addr = ^{write_wide[WideBits-1:LaneShift+TileAddrBits+BankBits],
                             read_wide[WideBits-1:LaneShift+TileAddrBits+BankBits]};

      // The held lanes stand for the low address bits of a write
      if (Pack > 1) begin : gen_unused_lane
        logic unused_lane;
        assign unused_lane = ^write_wide[LaneBits-1:0];
      end

    end else begin : gen_sram_pair
      logic [Words-1:0] live_q;
      logic             read_bank;
      logic             write_bank;
      logic             read_bank_q;
      logic [ Bits-1:0] bank_rdata  [2];

      // Live value table
      assign read_bank  = live_q[raddr_i];
      assign write_bank = re_i ? !read_bank : 1'b0;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          live_q <= '0;
          read_bank_q <= 1'b0;
        end else begin
          if (array_we) live_q[array_waddr] <= write_bank;
          if (re_i) read_bank_q <= read_bank;
        end
      end

      for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
        logic bank_read;
        logic bank_write;

        assign bank_read  = re_i && read_bank == 1'(bank);
        assign bank_write = array_we && write_bank == 1'(bank);

        tcl_ram_sp #(
            .Words(Words),
            .Bits (Bits)
        ) u_bank (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .en_i   (bank_read || bank_write),
            .we_i   (bank_write),
            .addr_i (bank_read ? raddr_i : array_waddr),
            .wdata_i(array_wdata),
            .rdata_o(bank_rdata[bank])
        );
      end

      assign array_rdata = bank_rdata[read_bank_q];

      logic unused_lanes;
      assign unused_lanes = ^array_lanes;
    end
  end

`ifndef SYNTHESIS
  write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Words);

  read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Words);

  control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}));

  if (HeldWrite && Pack > 1) begin : gen_lane_checks
    held_lane_one_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gen_array.gen_held_write.held_q |-> $onehot(
        gen_array.gen_held_write.gen_lanes.held_lanes_q
    ));
  end
`endif

endmodule
