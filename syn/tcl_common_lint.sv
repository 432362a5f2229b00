// Lint and elaboration top holding every common block in its corner configurations
module tcl_common_lint
  import tcl_common_pkg::*;
#(
    localparam int unsigned SpConfigs = 6,
    localparam int unsigned DualConfigs = 9,
    localparam int unsigned FifoConfigs = 7,
    localparam int unsigned WideBits = 512,
    localparam int unsigned AddrBits = 12
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 en_i,
    input  logic                                 we_i,
    input  logic                                 re_i,
    input  logic [   AddrBits-1:0]               waddr_i,
    input  logic [   AddrBits-2:0]               raddr_i,
    input  logic [   WideBits-1:0]               wdata_i,
    input  logic                                 sop_i,
    input  logic                                 eop_i,
    input  logic [            3:0]               first_lane_i,
    input  logic [            3:0]               last_lane_i,
    input  logic [            3:0]               target_lane_i,
    input  logic [            7:0]               req_i,
    input  logic [            7:0][         3:0] weight_i,
    input  logic                                 lock_i,
    output logic [  SpConfigs-1:0][WideBits-1:0] sp_rdata_o,
    output logic [DualConfigs-1:0][WideBits-1:0] dual_rdata_o,
    output logic [FifoConfigs-1:0][WideBits-1:0] fifo_data_o,
    output logic [FifoConfigs-1:0]               fifo_valid_o,
    output logic [FifoConfigs-1:0]               fifo_ready_o,
    output logic [FifoConfigs-1:0][        10:0] fifo_count_o,
    output logic [FifoConfigs-1:0][         1:0] fifo_flags_o,
    output logic [            1:0]               realign_ready_o,
    output logic [            1:0]               realign_valid_o,
    output logic [            1:0][WideBits-1:0] realign_data_o,
    output logic [            1:0][         7:0] realign_flags_o,
    output logic [            2:0]               arb_valid_o,
    output logic [            2:0][         7:0] arb_grant_o,
    output logic [            2:0][         2:0] arb_index_o,
    output logic                                 skid_ready_o,
    output logic                                 skid_valid_o,
    output logic [   WideBits-1:0]               skid_data_o,
    output logic [            1:0]               rst_no,
    output logic [            8:0]               popcount_o,
    output logic [            8:0]               lzc_o,
    output logic [            1:0]               lzc_empty_o
);

  // Single-port RAMs: flops, one wide macro pair, padded width, stacked
  // depth, a forced small macro and the 64-word macro
  localparam int unsigned SpWords[SpConfigs] = '{64, 256, 600, 4096, 100, 64};
  localparam int unsigned SpBits[SpConfigs] = '{32, 512, 40, 39, 8, 256};
  localparam tcl_ram_impl_e SpImpl[SpConfigs] = '{
      RamAuto,
      RamAuto,
      RamAuto,
      RamAuto,
      RamMacro,
      RamAuto
  };

  for (genvar index = 0; index < SpConfigs; index++) begin : gen_sp
    localparam int unsigned Words = SpWords[index];
    localparam int unsigned Bits = SpBits[index];
    localparam int unsigned Address = $clog2(Words);

    logic [Bits-1:0] rdata;

    tcl_ram_sp #(
        .Words(Words),
        .Bits (Bits),
        .Impl (SpImpl[index])
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (waddr_i[Address-1:0]),
        .wdata_i(wdata_i[Bits-1:0]),
        .rdata_o(rdata)
    );

    assign sp_rdata_o[index] = WideBits'(rdata);
  end

  // 1R1W RAMs: every read-during-write choice on flops, register files
  // (packed and stacked) and SRAM pairs
  localparam int unsigned DualWords[DualConfigs] = '{48, 48, 48, 1024, 300, 2048, 32, 300, 256};
  localparam int unsigned DualBits[DualConfigs] = '{32, 32, 32, 10, 40, 128, 46, 48, 64};
  localparam tcl_rdw_e DualRdw[DualConfigs] = '{
      RdwOldData,
      RdwNewData,
      RdwUndefined,
      RdwOldData,
      RdwNewData,
      RdwUndefined,
      RdwOldData,
      RdwOldData,
      RdwNewData
  };
  localparam tcl_ram_impl_e DualImpl[DualConfigs] = '{
      RamAuto,
      RamAuto,
      RamAuto,
      RamAuto,
      RamAuto,
      RamAuto,
      RamMacro,
      RamSramPair,
      RamSramPair
  };

  for (genvar index = 0; index < DualConfigs; index++) begin : gen_dual
    localparam int unsigned Words = DualWords[index];
    localparam int unsigned Bits = DualBits[index];
    localparam int unsigned Address = $clog2(Words);

    logic [Bits-1:0] rdata;

    tcl_ram_1r1w #(
        .Words          (Words),
        .Bits           (Bits),
        .ReadDuringWrite(DualRdw[index]),
        .Impl           (DualImpl[index])
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we_i),
        .waddr_i(waddr_i[Address-1:0]),
        .wdata_i(wdata_i[Bits-1:0]),
        .re_i   (re_i),
        .raddr_i(raddr_i[Address-1:0]),
        .rdata_o(rdata)
    );

    assign dual_rdata_o[index] = WideBits'(rdata);
  end

  // FIFOs: registered, fall-through, depth one, RAM backed on flops and on macros, and RAM
  // backed behind the prefetch buffer, whole and with a narrow front
  localparam int unsigned FifoDepth[FifoConfigs] = '{4, 5, 1, 64, 1024, 64, 16};
  localparam int unsigned FifoBits[FifoConfigs] = '{16, 16, 512, 96, 40, 96, 512};
  localparam bit FifoFallThrough[FifoConfigs] = '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0};
  localparam bit FifoRam[FifoConfigs] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};
  localparam bit FifoPrefetch[FifoConfigs] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
  localparam int unsigned FifoFrontBits[FifoConfigs] = '{16, 16, 512, 96, 40, 96, 12};

  for (genvar index = 0; index < FifoConfigs; index++) begin : gen_fifo
    localparam int unsigned Bits = FifoBits[index];
    localparam int unsigned CountBits = $clog2(FifoDepth[index] + 1);

    logic [     Bits-1:0] data;
    logic [CountBits-1:0] count;

    tcl_fifo #(
        .T          (logic [Bits-1:0]),
        .Depth      (FifoDepth[index]),
        .FallThrough(FifoFallThrough[index]),
        .UseRam     (FifoRam[index]),
        .Prefetch   (FifoPrefetch[index]),
        .FrontBits  (FifoFrontBits[index])
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (lock_i),
        .push_valid_i(we_i),
        .push_ready_o(fifo_ready_o[index]),
        .push_data_i (wdata_i[Bits-1:0]),
        .pop_valid_o (fifo_valid_o[index]),
        .pop_ready_i (re_i),
        .pop_data_o  (data),
        .count_o     (count),
        .full_o      (fifo_flags_o[index][0]),
        .empty_o     (fifo_flags_o[index][1])
    );

    assign fifo_data_o[index]  = WideBits'(data);
    assign fifo_count_o[index] = 11'(count);
  end

  // Realigners at both data widths
  for (genvar index = 0; index < 2; index++) begin : gen_realign
    localparam int unsigned DataBits = index == 0 ? 256 : 512;
    localparam int unsigned LaneBits = $clog2(DataBits / 32);

    logic [DataBits-1:0] data;
    logic [LaneBits-1:0] last_lane;
    logic [         1:0] side;

    tcl_realign #(
        .DataBits(DataBits),
        .SideT   (logic [1:0])
    ) u_realign (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_valid_i     (we_i),
        .in_ready_o     (realign_ready_o[index]),
        .in_data_i      (wdata_i[DataBits-1:0]),
        .in_sop_i       (sop_i),
        .in_eop_i       (eop_i),
        .in_first_lane_i(first_lane_i[LaneBits-1:0]),
        .in_last_lane_i (last_lane_i[LaneBits-1:0]),
        .target_lane_i  (target_lane_i[LaneBits-1:0]),
        .in_side_i      (waddr_i[1:0]),
        .out_valid_o    (realign_valid_o[index]),
        .out_ready_i    (re_i),
        .out_data_o     (data),
        .out_sop_o      (realign_flags_o[index][0]),
        .out_eop_o      (realign_flags_o[index][1]),
        .out_last_lane_o(last_lane),
        .out_side_o     (side)
    );

    assign realign_data_o[index] = WideBits'(data);
    assign realign_flags_o[index][7:2] = {side, 4'(last_lane)};
  end

  // Arbiters: one requester, eight, and weighted eight
  logic index_single;

  tcl_rr_arb #(
      .Requesters(1)
  ) u_rr_single (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i[0]),
      .lock_i (lock_i),
      .ready_i(re_i),
      .valid_o(arb_valid_o[0]),
      .grant_o(arb_grant_o[0][0]),
      .index_o(index_single)
  );

  assign arb_grant_o[0][7:1] = '0;
  assign arb_index_o[0] = 3'(index_single);

  tcl_rr_arb #(
      .Requesters(8)
  ) u_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .lock_i (lock_i),
      .ready_i(re_i),
      .valid_o(arb_valid_o[1]),
      .grant_o(arb_grant_o[1]),
      .index_o(arb_index_o[1])
  );

  tcl_wrr_arb #(
      .Requesters(8),
      .WeightBits(4)
  ) u_wrr (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .weight_i(weight_i),
      .lock_i  (lock_i),
      .ready_i (re_i),
      .valid_o (arb_valid_o[2]),
      .grant_o (arb_grant_o[2]),
      .index_o (arb_index_o[2])
  );

  // Register slice, synchronizers and counters
  tcl_skid #(
      .T(logic [WideBits-1:0])
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (we_i),
      .in_ready_o (skid_ready_o),
      .in_data_i  (wdata_i),
      .out_valid_o(skid_valid_o),
      .out_ready_i(re_i),
      .out_data_o (skid_data_o)
  );

  tcl_reset_sync #(
      .Stages(2)
  ) u_reset_sync2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no[0])
  );

  tcl_reset_sync #(
      .Stages(3)
  ) u_reset_sync3 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no[1])
  );

  tcl_popcount #(
      .Bits(WideBits - 1)
  ) u_popcount (
      .in_i   (wdata_i[WideBits-2:0]),
      .count_o(popcount_o)
  );

  tcl_lzc #(
      .Bits    (WideBits),
      .Trailing(1'b0)
  ) u_leading (
      .in_i   (wdata_i),
      .count_o(lzc_o),
      .empty_o(lzc_empty_o[0])
  );

  logic [4:0] trailing;

  tcl_lzc #(
      .Bits    (20),
      .Trailing(1'b1)
  ) u_trailing (
      .in_i   (wdata_i[19:0]),
      .count_o(trailing),
      .empty_o(lzc_empty_o[1])
  );

  logic unused_trailing;
  assign unused_trailing = ^trailing;

endmodule
