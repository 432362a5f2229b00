// Formal wrapper of the 1R1W RAM, checked on one tracked address

module tcl_ram_1r1w_fv #(
    parameter int unsigned Words = 8,
    parameter int unsigned Bits = 4,
    parameter tcl_common_pkg::tcl_rdw_e ReadDuringWrite = tcl_common_pkg::RdwOldData,
    parameter tcl_common_pkg::tcl_ram_impl_e Impl = tcl_common_pkg::RamAuto,
    localparam int unsigned AddrBits = Words > 1 ? $clog2(Words) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                we_i,
    input logic [AddrBits-1:0] waddr_i,
    input logic [    Bits-1:0] wdata_i,
    input logic                re_i,
    input logic [AddrBits-1:0] raddr_i
);

  import tcl_common_pkg::*;

  localparam tcl_ram_impl_e Resolved = ram_1r1w_impl(Impl, Words, Bits);
  localparam bit Regfile = Resolved == RamMacro;
  localparam int unsigned Kind = regfile_pick(Words, Bits);
  localparam int unsigned Pack = Regfile ? regfile_pack(Kind, Bits) : 1;
  localparam bit HeldWrite = Regfile && (ReadDuringWrite == RdwOldData || Pack > 1);

  logic [Bits-1:0] rdata;

  tcl_ram_1r1w #(
      .Words          (Words),
      .Bits           (Bits),
      .ReadDuringWrite(ReadDuringWrite),
      .Impl           (Impl)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Tracked address, a register that keeps its unknown start value
  logic [AddrBits-1:0] track_q;

  always_ff @(posedge clk_i) track_q <= track_q;

  always_comb begin
    assume (32'(track_q) < Words);
    if (we_i) assume (32'(waddr_i) < Words);
    if (re_i) assume (32'(raddr_i) < Words);
  end

  // Ghost of the tracked word. A reset ends what is known of the array, because it drops a
  // write held in the register files and clears the live value table of the SRAM pair.
  logic            track_write;
  logic            track_read;
  logic            written_q;
  logic [Bits-1:0] word_q;

  assign track_write = we_i && waddr_i == track_q;
  assign track_read  = re_i && raddr_i == track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (track_write) begin
      written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_write) word_q <= wdata_i;
  end

  // Word the rule gives for a read of the tracked address
  logic            specified;
  logic [Bits-1:0] expected;
  logic            check_q;
  logic [Bits-1:0] expected_q;

  always_comb begin
    specified = written_q;
    expected  = word_q;
    if (track_write && ReadDuringWrite == RdwNewData) begin
      specified = 1'b1;
      expected  = wdata_i;
    end else if (track_write && ReadDuringWrite == RdwUndefined) begin
      specified = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= track_read && specified;
    end
  end

  always_ff @(posedge clk_i) expected_q <= expected;

  // Property
  read_follows_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !check_q || rdata == expected_q);

  // Tracked word in the array
  logic [Bits-1:0] array_word;

  if (Resolved == RamFlops) begin : gen_flops
    assign array_word = dut.gen_flops.mem_q[track_q];

  end else if (Regfile) begin : gen_regfile
    localparam int unsigned TileWords = regfile_words(Kind);
    localparam int unsigned TileBits = regfile_bits(Kind);
    localparam int unsigned Banks = ceil_div(ceil_div(Words, Pack), TileWords);
    localparam int unsigned Columns = ceil_div(Pack * Bits, TileBits);

    int unsigned                                   track_lane;
    int unsigned                                   track_row;
    int unsigned                                   track_bank;
    logic        [Banks-1:0][Columns*TileBits-1:0] rows;

    assign track_lane = 32'(track_q) % Pack;
    assign track_row  = 32'(track_q) / Pack % TileWords;
    assign track_bank = 32'(track_q) / Pack / TileWords;

    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (Kind == 0) begin : gen_128x64
          assign rows[bank][column*TileBits+:TileBits] = dut.gen_array.gen_regfile.gen_bank[bank]
              .gen_column[column].u_macro.gen_128x64.u_macro.u_model.mem[track_row];
        end else if (Kind == 1) begin : gen_64x64
          assign rows[bank][column*TileBits+:TileBits] = dut.gen_array.gen_regfile.gen_bank[bank]
              .gen_column[column].u_macro.gen_64x64.u_macro.u_model.mem[track_row];
        end else begin : gen_32x46
          assign rows[bank][column*TileBits+:TileBits] = dut.gen_array.gen_regfile.gen_bank[bank]
              .gen_column[column].u_macro.gen_32x46.u_macro.u_model.mem[track_row];
        end
      end
    end

    assign array_word = rows[track_bank][track_lane*Bits+:Bits];

  end else begin : gen_sram_pair
    // Each bank must be one fakeram7_128x64, the only SRAM that this wrapper looks into
    localparam bit OneMacro = ram_sp_impl(
        RamAuto, Words, Bits
    ) == RamMacro && sram_pick(
        Words, Bits
    ) == 2 && Words <= 128 && Bits <= 64;

    if (!OneMacro) begin : gen_unsupported
      $error("tcl_ram_1r1w_fv: SRAM pair banks must be one fakeram7_128x64");
    end

    logic [1:0][Bits-1:0] copies;

    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      logic [63:0] copy;

      assign copy = dut.gen_array.gen_sram_pair.gen_bank[bank].u_bank.gen_macro.gen_bank[0]
          .gen_column[0].u_macro.gen_128x64.u_macro.u_model.mem[track_q];
      assign copies[bank] = copy[Bits-1:0];
    end

    assign array_word = copies[dut.gen_array.gen_sram_pair.live_q[track_q]];
  end

  // Invariants for the induction. A held write to the tracked address is its newest word, and
  // the array holds it otherwise.
  if (HeldWrite) begin : gen_held
    logic held_newest;

    assign held_newest = dut.gen_array.gen_held_write.held_q &&
        dut.gen_array.gen_held_write.held_addr_q == track_q;

    held_word_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held_newest || written_q && dut.gen_array.gen_held_write.held_data_q == word_q);

    array_word_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !written_q || held_newest || array_word == word_q);

    if (Pack > 1) begin : gen_lanes
      held_lane_from_address :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !dut.gen_array.gen_held_write.held_q ||
          dut.gen_array.gen_held_write.gen_lanes.held_lanes_q ==
          Pack'(1) << 32'(dut.gen_array.gen_held_write.held_addr_q) % Pack);
    end

  end else begin : gen_direct
    array_word_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !written_q || array_word == word_q);
  end

  // Reach, for the cover task: a read of the tracked word in the cycle its write is held, beside
  // a held write to another word of its row, and in the cycle of a new write to it
  logic                write_q;
  logic [AddrBits-1:0] waddr_q;
  logic                held_read_q;
  logic                row_read_q;
  logic                collision_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    waddr_q <= waddr_i;
    held_read_q <= write_q && waddr_q == track_q && !track_write;
    row_read_q <= write_q && waddr_q != track_q && 32'(waddr_q) / Pack == 32'(track_q) / Pack;
    collision_read_q <= track_write && written_q && wdata_i != word_q;
  end

  read_while_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_q && held_read_q);

  read_beside_row_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_q && row_read_q);

  read_during_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_q && collision_read_q);

endmodule
