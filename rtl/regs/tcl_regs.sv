// APB4 register block
//
// A global block at 0x0000 holds identification, build readback and the ECAM window, and each
// port has a block at 0x1000 + 0x100 * port with its settings, gauges and counters. The peer
// router's block at 0x2000 and each port's error block at 0x3000 + 0x100 * port sit in their
// units behind a register sub-bus. The read word is picked in the APB setup phase and
// registered, here, in the error block or in the peer router, so an access completes with zero
// wait states once the block is out of reset. An address that holds no register answers PSLVERR.
module tcl_regs
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    localparam int unsigned Ports = Cfg.ports
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  tcl_apb_req_t  apb_req_i,
    output tcl_apb_resp_t apb_resp_o,

    // Settings
    output tcl_port_ctrl_t [   Ports-1:0] ctrl_o,
    output logic           [AddrBits-1:0] ecam_base_o,
    output logic                          ecam_enable_o,

    // Gauges and event pulses
    input tcl_port_status_t [Ports-1:0] status_i,
    input tcl_port_events_t [Ports-1:0] events_i,
    input tcl_port_events_t [Ports-1:0] rx_events_i,
    input tcl_port_stats_t  [Ports-1:0] stats_i,

    // Register blocks kept inside each port (errors and containment)
    output tcl_reg_req_t  [Ports-1:0] port_reg_req_o,
    input  tcl_reg_resp_t [Ports-1:0] port_reg_resp_i,

    // Register block kept inside the peer router
    output tcl_reg_req_t  peer_reg_req_o,
    input  tcl_reg_resp_t peer_reg_resp_i,

    // Inbound DMA and MSI windows, and the DMA master weight of each port
    output tcl_ib_ctrl_t                                ib_ctrl_o,
    output logic         [Ports-1:0][DmaWeightBits-1:0] dma_weight_o,

    input logic decode_error_i
);

  typedef logic [ApbDataBits-1:0] word_t;

  // Global block
  localparam logic [ApbAddrBits-1:0] AddrId = 16'h0000;
  localparam logic [ApbAddrBits-1:0] AddrBuild0 = 16'h0004;
  localparam logic [ApbAddrBits-1:0] AddrBuild1 = 16'h0008;
  localparam logic [ApbAddrBits-1:0] AddrBuild2 = 16'h000C;
  localparam logic [ApbAddrBits-1:0] AddrEcamCtrl = 16'h0010;
  localparam logic [ApbAddrBits-1:0] AddrEcamBaseLo = 16'h0014;
  localparam logic [ApbAddrBits-1:0] AddrEcamBaseHi = 16'h0018;
  localparam logic [ApbAddrBits-1:0] AddrDecodeErrors = 16'h0020;
  localparam word_t IdValue = 32'h5443_5243;

  // Inbound windows, global words from 0x040
  localparam logic [7:0] OffsetInbound = 8'h40;
  localparam int unsigned InboundWords = 9;
  localparam int unsigned WordDmaCtrl = 0;
  localparam word_t [InboundWords-1:0] InboundMask = '{
      32'hFFFF_FFFF,  // MSI_LIMIT_HI
      32'hFFFF_F000,  // MSI_LIMIT_LO
      32'hFFFF_FFFF,  // MSI_BASE_HI
      32'hFFFF_F000,  // MSI_BASE_LO
      32'hFFFF_FFFF,  // DMA_LIMIT_HI
      32'hFFFF_F000,  // DMA_LIMIT_LO
      32'hFFFF_FFFF,  // DMA_BASE_HI
      32'hFFFF_F000,  // DMA_BASE_LO
      32'h0000_0F07  // DMA_CTRL
  };
  // The DMA window covers all of memory at reset, the MSI window is off and the granule is 4 KiB
  localparam word_t [InboundWords-1:0] InboundReset = '{
      32'h0000_0000,
      32'h0000_0FFF,
      32'h0000_0000,
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0401
  };
  localparam word_t [InboundWords-1:0] InboundFixed = '{
      32'h0000_0000,
      32'h0000_0FFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0FFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  // DMA master weight in the port block
  localparam logic [7:0] OffsetDmaWeight = 8'h60;
  localparam logic [DmaWeightBits-1:0] DmaWeightReset = DmaWeightBits'(1);

  // Port blocks
  localparam logic [3:0] PortRegion = 4'h1;
  localparam int unsigned SettingWords = 15;
  localparam logic [7:0] OffsetStatus = 8'h40;
  localparam logic [7:0] OffsetCells = 8'h44;
  localparam logic [7:0] OffsetTagsOut = 8'h48;
  localparam logic [7:0] OffsetCounters = 8'h80;
  localparam int unsigned Counters = $bits(tcl_port_events_t);
  localparam logic [3:0] PortUnitRegion = 4'h3;
  localparam logic [7:0] PeerRegion = 8'h20;

  // Egress weights of the ordering queues
  localparam logic [7:0] OffsetOrderWeight = 8'h50;
  localparam int unsigned HostWeightLow = 0;
  localparam int unsigned PeerWeightLow = 8;
  localparam word_t OrderWeightMask = 32'h0000_0F0F;
  localparam word_t OrderWeightReset = 32'h0000_0101;

  // Traffic counters from 0xC0, TLPs and payload bytes by class, then the write engine's
  // bursts and responses
  localparam logic [1:0] StatisticRegion = 2'b11;
  localparam int unsigned Statistics = 14;
  localparam int unsigned StatTxTlps = 0;
  localparam int unsigned StatRxTlps = 3;
  localparam int unsigned StatTxBytes = 6;
  localparam int unsigned StatRxBytes = 9;
  localparam int unsigned StatWriteBursts = 12;
  localparam int unsigned StatWriteResponses = 13;

  // Setting words by index (offset / 4)
  localparam int unsigned WordCtrl = 8;
  localparam int unsigned WordRequesterId = 9;
  localparam int unsigned WordBus = 10;
  localparam int unsigned WordTagLimit = 11;
  localparam int unsigned WordTimeout = 12;
  localparam int unsigned WordPrescaler = 13;
  localparam int unsigned WordCrsRetry = 14;

  localparam word_t [SettingWords-1:0] SettingMask = '{
      32'h00FF_FFFF,  // CRS_RETRY
      32'h00FF_FFFF,  // PRESCALER
      32'h0000_FFFF,  // TIMEOUT
      32'h0000_07FF,  // TAG_LIMIT
      32'h0000_FFFF,  // BUS
      32'h0000_FFFF,  // REQUESTER_ID
      32'h0000_773F,  // CTRL
      32'hFFFF_FFFF,  // WIN1_LIMIT_HI
      32'hFFFF_F000,  // WIN1_LIMIT_LO
      32'hFFFF_FFFF,  // WIN1_BASE_HI
      32'hFFFF_F000,  // WIN1_BASE_LO
      32'hFFFF_FFFF,  // WIN0_LIMIT_HI
      32'hFFFF_F000,  // WIN0_LIMIT_LO
      32'hFFFF_FFFF,  // WIN0_BASE_HI
      32'hFFFF_F000  // WIN0_BASE_LO
  };

  // Limits read 0xFFF in their low bits. Requester ID resets per port (see below).
  localparam word_t [SettingWords-1:0] SettingReset = '{
      32'h0008_0064,  // CRS_RETRY, limit 8 and delay 100 ticks
      32'h0000_14D2,  // PRESCALER, 5330 cycles or 10 us at 533 MHz
      32'h0000_1388,  // TIMEOUT, 5000 ticks or 50 ms
      32'h0000_0000,  // TAG_LIMIT
      32'h0000_0000,  // BUS
      32'h0000_0000,  // REQUESTER_ID
      32'h0000_0200,  // CTRL, MRRS 512 bytes
      32'h0000_0000,
      32'h0000_0FFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0FFF,
      32'h0000_0000,
      32'h0000_0000
  };

  localparam int unsigned MrrsLow = 8;
  localparam int unsigned MpsLow = 12;
  localparam logic [2:0] MrrsMax = 3'd5;
  localparam logic [2:0] MpsMax = 3'd2;

  logic                                                active_q;
  word_t                                               rdata_q;
  logic                                                unmapped_q;
  logic                                                write_q;
  logic                                                unit_read_q;
  logic                                                peer_read_q;
  logic          [ MaxPortBits-1:0]                    port_q;
  tcl_reg_resp_t                                       unit_resp;
  logic                                                unit_answer;
  logic                                                peer_answer;

  logic                                                ecam_enable_q;
  logic          [           31:28]                    ecam_base_lo_q;
  word_t                                               ecam_base_hi_q;
  word_t                                               decode_errors_q;
  word_t         [InboundWords-1:0]                    inbound_q;
  logic          [       Ports-1:0][DmaWeightBits-1:0] dma_weight_q;
  logic                                                inbound_hit;
  logic          [             3:0]                    inbound_index;
  word_t         [       Ports-1:0][ SettingWords-1:0] setting_q;
  word_t         [       Ports-1:0][     Counters-1:0] counter_q;
  word_t         [       Ports-1:0]                    order_weight_q;
  word_t         [       Ports-1:0][   Statistics-1:0] statistic_q;

  logic                                                capture;
  logic                                                access_write;
  word_t                                               strobe_mask;
  logic                                                global_hit;
  logic                                                port_hit;
  logic          [ MaxPortBits-1:0]                    port;
  logic          [             7:0]                    offset;
  logic                                                setting_hit;
  logic                                                counter_hit;
  logic          [             3:0]                    word_index;
  logic          [             3:0]                    counter_index;
  logic                                                weight_hit;
  logic                                                statistic_hit;
  logic                                                local_mapped;
  word_t                                               local_word;
  logic                                                unit_hit;
  logic                                                peer_hit;

  // APB phases
  // The read word is also taken while an access phase waits for PREADY, which only happens
  // when an access starts in or right after reset. Local writes decode only local registers,
  // because the answers of the sub-bus blocks arrive late in the cycle.
  assign capture = apb_req_i.psel && (!apb_req_i.penable || !active_q);
  assign access_write = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite && active_q
      && local_mapped;

  always_comb begin
    for (int unsigned lane = 0; lane < ApbDataBits / 8; lane++) begin
      strobe_mask[8*lane+:8] = {8{apb_req_i.pstrb[lane]}};
    end
  end

  // Address decode
  assign port = apb_req_i.paddr[8+:MaxPortBits];
  assign offset = apb_req_i.paddr[7:0];
  assign word_index = offset[5:2];
  assign counter_index = offset[5:2];
  assign global_hit = apb_req_i.paddr[15:8] == '0;
  assign port_hit = apb_req_i.paddr[15:12] == PortRegion && !apb_req_i.paddr[11]
      && 32'(port) < Ports;
  assign setting_hit = offset[7:6] == 2'b00 && 32'(word_index) < SettingWords;
  assign counter_hit = offset[7:6] == OffsetCounters[7:6] && 32'(counter_index) < Counters;
  assign weight_hit = offset == OffsetOrderWeight;
  assign statistic_hit = offset[7:6] == StatisticRegion && 32'(counter_index) < Statistics;

  // Inbound words from 0x040
  assign inbound_index = offset[5:2];
  assign inbound_hit = global_hit && offset[7:6] == OffsetInbound[7:6]
      && 32'(inbound_index) < InboundWords;

  assign unit_hit = apb_req_i.paddr[15:12] == PortUnitRegion && !apb_req_i.paddr[11]
      && 32'(port) < Ports;

  assign peer_hit = apb_req_i.paddr[15:8] == PeerRegion;

  // Port register blocks see a read in its setup phase and a write in its access phase
  always_comb begin
    for (int unsigned index = 0; index < Ports; index++) begin
      port_reg_req_o[index].valid = unit_hit && port == MaxPortBits'(index)
          && apb_req_i.paddr[1:0] == '0 && apb_req_i.psel
          && (apb_req_i.pwrite ? apb_req_i.penable && active_q : capture);
      port_reg_req_o[index].write = apb_req_i.pwrite;
      port_reg_req_o[index].offset = offset;
      port_reg_req_o[index].wdata = apb_req_i.pwdata;
      port_reg_req_o[index].strb = apb_req_i.pstrb;
    end

    peer_reg_req_o.valid = peer_hit && apb_req_i.paddr[1:0] == '0 && apb_req_i.psel
        && (apb_req_i.pwrite ? apb_req_i.penable && active_q : capture);
    peer_reg_req_o.write = apb_req_i.pwrite;
    peer_reg_req_o.offset = offset;
    peer_reg_req_o.wdata = apb_req_i.pwdata;
    peer_reg_req_o.strb = apb_req_i.pstrb;
  end

  always_comb begin
    local_mapped = 1'b0;
    if (apb_req_i.paddr[1:0] == '0) begin
      if (global_hit) begin
        local_mapped = offset <= AddrEcamBaseHi[7:0] || offset == AddrDecodeErrors[7:0]
            || inbound_hit;
      end else if (port_hit) begin
        local_mapped = setting_hit || counter_hit || offset == OffsetStatus
            || offset == OffsetCells || offset == OffsetTagsOut || weight_hit || statistic_hit
            || offset == OffsetDmaWeight;
      end
    end
  end

  // Read word of the local registers
  always_comb begin
    local_word = '0;
    if (global_hit) begin
      case (apb_req_i.paddr)
        AddrId: local_word = IdValue;
        AddrBuild0: local_word = {16'(Cfg.data_bits), 8'h00, 8'(Cfg.ports)};
        AddrBuild1: local_word = {16'(Cfg.buffer_kib), 16'(Cfg.tags)};
        AddrBuild2: local_word = {16'h0000, 8'(Cfg.dma_slots), 8'(Cfg.axi_id_bits)};
        AddrEcamCtrl: local_word = {31'h0, ecam_enable_q};
        AddrEcamBaseLo: local_word = {ecam_base_lo_q, 28'h0};
        AddrEcamBaseHi: local_word = ecam_base_hi_q;
        AddrDecodeErrors: local_word = decode_errors_q;
        default: local_word = inbound_hit ? inbound_q[inbound_index] : '0;
      endcase
    end else begin
      for (int unsigned index = 0; index < Ports; index++) begin
        if (port_hit && port == MaxPortBits'(index)) begin
          if (setting_hit) begin
            local_word = setting_q[index][word_index];
          end else if (counter_hit) begin
            local_word = counter_q[index][counter_index];
          end else if (offset == OffsetStatus) begin
            local_word = {30'h0, status_i[index].contained, status_i[index].link_up};
          end else if (offset == OffsetCells) begin
            local_word = {3'h0, status_i[index].reserved_cells, 3'h0, status_i[index].free_cells};
          end else if (offset == OffsetTagsOut) begin
            local_word = 32'(status_i[index].outstanding_tags);
          end else if (weight_hit) begin
            local_word = order_weight_q[index];
          end else if (statistic_hit) begin
            local_word = statistic_q[index][counter_index];
          end else if (offset == OffsetDmaWeight) begin
            local_word = 32'(dma_weight_q[index]);
          end
        end
      end
    end
  end

  // The error blocks and the peer router register their answers themselves, so those answers
  // are used as they arrive in the access phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      rdata_q     <= '0;
      unmapped_q  <= 1'b0;
      write_q     <= 1'b0;
      unit_read_q <= 1'b0;
      peer_read_q <= 1'b0;
      port_q      <= '0;
    end else begin
      active_q <= 1'b1;
      if (capture) begin
        rdata_q     <= apb_req_i.pwrite || !local_mapped ? '0 : local_word;
        unmapped_q  <= !local_mapped && !(apb_req_i.paddr[1:0] == '0 && (unit_hit || peer_hit));
        write_q     <= apb_req_i.pwrite;
        unit_read_q <= apb_req_i.paddr[1:0] == '0 && unit_hit;
        peer_read_q <= apb_req_i.paddr[1:0] == '0 && peer_hit;
        port_q      <= port;
      end
    end
  end

  always_comb begin
    unit_resp = '0;
    for (int unsigned index = 0; index < Ports; index++) begin
      if (port_q == MaxPortBits'(index)) begin
        unit_resp = port_reg_resp_i[index];
      end
    end
  end

  assign unit_answer = unit_read_q && !unit_resp.error;
  assign peer_answer = peer_read_q && !peer_reg_resp_i.error;

  assign apb_resp_o.pready = active_q;
  assign apb_resp_o.prdata = rdata_q | (unit_answer && !write_q ? unit_resp.rdata : '0)
      | (peer_answer && !write_q ? peer_reg_resp_i.rdata : '0);
  assign apb_resp_o.pslverr = unmapped_q || (unit_read_q && unit_resp.error)
      || (peer_read_q && peer_reg_resp_i.error);

  // Global settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecam_enable_q  <= 1'b0;
      ecam_base_lo_q <= '0;
      ecam_base_hi_q <= '0;
    end else if (access_write && global_hit) begin
      if (apb_req_i.paddr == AddrEcamCtrl && apb_req_i.pstrb[0]) begin
        ecam_enable_q <= apb_req_i.pwdata[0];
      end
      if (apb_req_i.paddr == AddrEcamBaseLo && apb_req_i.pstrb[3]) begin
        ecam_base_lo_q <= apb_req_i.pwdata[31:28];
      end
      if (apb_req_i.paddr == AddrEcamBaseHi) begin
        ecam_base_hi_q <= (ecam_base_hi_q & ~strobe_mask) | (apb_req_i.pwdata & strobe_mask);
      end
    end
  end

  // Inbound windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned word = 0; word < InboundWords; word++) begin
        inbound_q[word] <= InboundReset[word];
      end
    end else if (access_write && inbound_hit) begin
      inbound_q[inbound_index] <= (inbound_q[inbound_index] & ~(strobe_mask &
          InboundMask[inbound_index])) | (apb_req_i.pwdata & strobe_mask &
          InboundMask[inbound_index]) | InboundFixed[inbound_index];
    end
  end

  always_comb begin
    ib_ctrl_o.dma_enable = inbound_q[WordDmaCtrl][0];
    ib_ctrl_o.msi_enable = inbound_q[WordDmaCtrl][1];
    ib_ctrl_o.dma_base = {inbound_q[2], inbound_q[1]};
    ib_ctrl_o.dma_limit = {inbound_q[4], inbound_q[3]};
    ib_ctrl_o.msi_base = {inbound_q[6], inbound_q[5]};
    ib_ctrl_o.msi_limit = {inbound_q[8], inbound_q[7]};
    ib_ctrl_o.write_order = inbound_q[WordDmaCtrl][2];
    ib_ctrl_o.granule = inbound_q[WordDmaCtrl][11:8];
  end

  // DMA master weights
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Ports; index++) begin
        dma_weight_q[index] <= DmaWeightReset;
      end
    end else if (access_write && port_hit && offset == OffsetDmaWeight && apb_req_i.pstrb[0]) begin
      for (int unsigned index = 0; index < Ports; index++) begin
        if (port == MaxPortBits'(index)) begin
          dma_weight_q[index] <= apb_req_i.pwdata[DmaWeightBits-1:0];
        end
      end
    end
  end

  assign dma_weight_o = dma_weight_q;

  // Reads answered by the local responder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_errors_q <= '0;
    end else if (access_write && apb_req_i.paddr == AddrDecodeErrors) begin
      decode_errors_q <= decode_error_i ? 32'd1 : 32'd0;
    end else if (decode_error_i && decode_errors_q != '1) begin
      decode_errors_q <= decode_errors_q + 1'b1;
    end
  end

  // Port settings
  // A MRRS or MPS code above the largest legal size is stored as the largest.
  for (genvar index = 0; index < Ports; index++) begin : gen_port
    word_t            [SettingWords-1:0]                setting_d;
    logic             [    Counters-1:0]                clear;
    logic             [    Counters-1:0][          1:0] count;
    logic             [    Counters-1:0][ApbDataBits:0] sum;
    tcl_port_events_t                                   events_q;
    tcl_port_events_t                                   rx_events_q;

    always_comb begin
      setting_d = setting_q[index];
      for (int unsigned word = 0; word < SettingWords; word++) begin
        if (access_write && port_hit && setting_hit && port == MaxPortBits'(index)
            && word_index == 4'(word)) begin
          setting_d[word] = (setting_q[index][word] & ~(strobe_mask & SettingMask[word]))
              | (apb_req_i.pwdata & strobe_mask & SettingMask[word]);
        end
      end
      if (setting_d[WordCtrl][MrrsLow+:3] > MrrsMax) setting_d[WordCtrl][MrrsLow+:3] = MrrsMax;
      if (setting_d[WordCtrl][MpsLow+:3] > MpsMax) setting_d[WordCtrl][MpsLow+:3] = MpsMax;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned word = 0; word < SettingWords; word++) begin
          setting_q[index][word] <= SettingReset[word];
        end
        setting_q[index][WordRequesterId] <= 32'(index << 3);
      end else begin
        setting_q[index] <= setting_d;
      end
    end

    // Event counters
    // A write clears a counter, and an event in the same cycle is counted after the clear. The
    // receive side and the reassembly engine may both report one kind in a cycle. The pulses
    // are registered first, because those of the peer router arrive late in the cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        events_q    <= '0;
        rx_events_q <= '0;
      end else begin
        events_q    <= events_i[index];
        rx_events_q <= rx_events_i[index];
      end
    end

    always_comb begin
      for (int unsigned counter = 0; counter < Counters; counter++) begin
        clear[counter] = access_write && port_hit && counter_hit && port == MaxPortBits'(index)
            && counter_index == 4'(counter);
        count[counter] = 2'(events_q[Counters-1-counter]) + 2'(rx_events_q[Counters-1-counter]);
        sum[counter] = {1'b0, counter_q[index][counter]} + (ApbDataBits + 1)'(count[counter]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[index] <= '0;
      end else begin
        for (int unsigned counter = 0; counter < Counters; counter++) begin
          if (clear[counter]) begin
            counter_q[index][counter] <= word_t'(count[counter]);
          end else begin
            counter_q[index][counter] <= sum[counter][ApbDataBits] ? '1 :
                sum[counter][ApbDataBits-1:0];
          end
        end
      end
    end

    // Egress weights
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        order_weight_q[index] <= OrderWeightReset;
      end else if (access_write && port_hit && weight_hit && port == MaxPortBits'(index)) begin
        order_weight_q[index] <= (order_weight_q[index] & ~(strobe_mask & OrderWeightMask))
            | (apb_req_i.pwdata & strobe_mask & OrderWeightMask);
      end
    end

    // Traffic counters
    // Byte counters add up to 4096 a cycle. Clearing follows the event counters above.
    logic [Statistics-1:0]                      statistic_clear;
    logic [Statistics-1:0][PayloadByteBits-1:0] statistic_step;
    logic [Statistics-1:0][      ApbDataBits:0] statistic_sum;

    always_comb begin
      statistic_step = '0;
      if (stats_i[index].tx_tlp) begin
        statistic_step[StatTxTlps+32'(stats_i[index].tx_class)]  = PayloadByteBits'(1);
        statistic_step[StatTxBytes+32'(stats_i[index].tx_class)] = stats_i[index].tx_bytes;
      end
      if (stats_i[index].rx_tlp) begin
        statistic_step[StatRxTlps+32'(stats_i[index].rx_class)]  = PayloadByteBits'(1);
        statistic_step[StatRxBytes+32'(stats_i[index].rx_class)] = stats_i[index].rx_bytes;
      end
      statistic_step[StatWriteBursts] = PayloadByteBits'(stats_i[index].write_burst);
      statistic_step[StatWriteResponses] = PayloadByteBits'(stats_i[index].write_response);

      for (int unsigned counter = 0; counter < Statistics; counter++) begin
        statistic_clear[counter] = access_write && port_hit && statistic_hit
            && port == MaxPortBits'(index) && counter_index == 4'(counter);
        statistic_sum[counter] = {1'b0, statistic_q[index][counter]}
            + (ApbDataBits + 1)'(statistic_step[counter]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        statistic_q[index] <= '0;
      end else begin
        for (int unsigned counter = 0; counter < Statistics; counter++) begin
          if (statistic_clear[counter]) begin
            statistic_q[index][counter] <= word_t'(statistic_step[counter]);
          end else begin
            statistic_q[index][counter] <= statistic_sum[counter][ApbDataBits] ? '1 :
                statistic_sum[counter][ApbDataBits-1:0];
          end
        end
      end
    end

    // Settings out
    always_comb begin
      ctrl_o[index] = '0;
      ctrl_o[index].window0_base = {setting_q[index][1], setting_q[index][0]};
      ctrl_o[index].window0_limit = {setting_q[index][3], setting_q[index][2]};
      ctrl_o[index].window1_base = {setting_q[index][5], setting_q[index][4]};
      ctrl_o[index].window1_limit = {setting_q[index][7], setting_q[index][6]};
      ctrl_o[index].window0_enable = setting_q[index][WordCtrl][0];
      ctrl_o[index].window1_enable = setting_q[index][WordCtrl][1];
      ctrl_o[index].rcb_128 = setting_q[index][WordCtrl][2];
      ctrl_o[index].ten_bit_tags = setting_q[index][WordCtrl][3];
      ctrl_o[index].error_all_ones = setting_q[index][WordCtrl][4];
      ctrl_o[index].crs_visible = setting_q[index][WordCtrl][5];
      ctrl_o[index].max_read_request = setting_q[index][WordCtrl][MrrsLow+:3];
      ctrl_o[index].max_payload = setting_q[index][WordCtrl][MpsLow+:3];
      ctrl_o[index].requester_id = setting_q[index][WordRequesterId][15:0];
      ctrl_o[index].secondary_bus = setting_q[index][WordBus][7:0];
      ctrl_o[index].subordinate_bus = setting_q[index][WordBus][15:8];
      ctrl_o[index].tag_limit = setting_q[index][WordTagLimit][MaxTagBits:0];
      ctrl_o[index].timeout_ticks = setting_q[index][WordTimeout][TickBits-1:0];
      ctrl_o[index].tick_prescaler = setting_q[index][WordPrescaler][23:0];
      ctrl_o[index].crs_retry_delay = setting_q[index][WordCrsRetry][15:0];
      ctrl_o[index].crs_retry_limit = setting_q[index][WordCrsRetry][23:16];
      ctrl_o[index].order_host_weight = order_weight_q[index][HostWeightLow+:OrderWeightBits];
      ctrl_o[index].order_peer_weight = order_weight_q[index][PeerWeightLow+:OrderWeightBits];
    end
  end

  assign ecam_base_o   = {ecam_base_hi_q, ecam_base_lo_q, 28'h0};
  assign ecam_enable_o = ecam_enable_q;

  logic unused_apb;
  assign unused_apb = ^apb_req_i.pprot;

`ifndef SYNTHESIS
  // APB4 rules on the requester side
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable
      && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ))
  else $error("APB access phase does not follow its setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("APB PENABLE without PSEL");

  // A sub-bus answer belongs to the request of the cycle before
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && active_q && (unit_read_q || peer_read_q) |-> $past(
      capture
  ))
  else $error("sub-bus answer used outside the cycle after its setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inbound_hit |-> offset >= OffsetInbound && 32'(offset) < 32'(OffsetInbound) + 4 * InboundWords)
  else $error("inbound word decoded outside its window");

  for (genvar index = 0; index < Ports; index++) begin : gen_port_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_o[index].window0_base[11:0] == '0 && ctrl_o[index].window0_limit[11:0] == '1
        && ctrl_o[index].window1_base[11:0] == '0 && ctrl_o[index].window1_limit[11:0] == '1)
    else $error("window bounds off the 4 KiB grid");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctrl_o[index].max_read_request <= MrrsMax && ctrl_o[index].max_payload <= MpsMax)
    else $error("size code out of range");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (stats_i[index].tx_tlp |-> stats_i[index].tx_class != 2'd3)
        and (stats_i[index].rx_tlp |-> stats_i[index].rx_class != 2'd3))
    else $error("traffic pulse without a flow-control class");
  end
`endif

endmodule
