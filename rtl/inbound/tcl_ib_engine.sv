// Inbound request engine of one root port
//
// Device requests wait in a posted and a non-posted queue sized by the credits we advertise.
// Posted requests are handled in order, one at a time: a memory write becomes one AXI burst
// with its payload realigned to the bus, an MSI write or a message becomes a record once every
// earlier posted request is visible, and anything we drop retires at once. Every posted request
// takes an inbound posted number on arrival and retires it when it is visible, which for a
// write is its B. A device read waits for the numbers before it, reserves its completion space
// and goes to AXI, and the completer answers it.

module tcl_ib_engine
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type dma_ax_t = logic,
    parameter type dma_w_t = logic,
    localparam type data_t = logic [Cfg.data_bits-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the MPS code is used
    /* verilator lint_off UNUSEDSIGNAL */
    input tcl_port_ctrl_t                   ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input tcl_ib_ctrl_t                     ib_ctrl_i,
    input logic           [MaxPortBits-1:0] port_i,
    input logic                             contained_i,

    // Queues filled by the receive parser
    input  logic           posted_data_valid_i,
    input  data_t          posted_data_i,
    input  logic           posted_valid_i,
    input  tcl_ib_posted_t posted_i,
    output logic           posted_room_o,
    input  logic           np_valid_i,
    input  tcl_ib_np_t     np_i,
    output logic           np_room_o,

    // Receive credits of queued requests, freed as they leave
    output logic                           release_valid_o,
    output tcl_fc_class_e                  release_class_o,
    output logic          [FcDataBits-1:0] release_data_o,
    input  logic                           release_ready_i,

    // DMA writes
    output logic          aw_valid_o,
    output dma_ax_t       aw_o,
    input  logic          aw_ready_i,
    output logic          w_valid_o,
    output dma_w_t        w_o,
    input  logic          w_ready_i,
    input  logic          b_valid_i,
    input  logic    [1:0] b_resp_i,

    // DMA reads and their completion records
    output logic         ar_valid_o,
    output dma_ax_t      ar_o,
    input  logic         ar_ready_i,
    output logic         read_valid_o,
    output tcl_ib_read_t read_o,
    input  logic         read_ready_i,

    // Completion space in the outbound completion queue
    output logic        cpl_reserve_valid_o,
    output logic [10:0] cpl_reserve_dws_o,
    output logic [ 5:0] cpl_reserve_tlps_o,
    input  logic        cpl_grant_i,

    // Interrupt and message records
    output logic            msg_valid_o,
    output tcl_irq_record_t msg_o,
    input  logic            msg_ready_i,

    // Inbound posted number retired last
    output logic [PostedSeqBits-1:0] visible_seq_o,

    output tcl_ib_errors_t errors_o
);

  localparam int unsigned BeatDws = tcl_beat_dws(Cfg);
  localparam int unsigned LaneBits = $clog2(BeatDws);
  localparam int unsigned PostedDepth = 72;
  localparam int unsigned PostedDataDepth = 8192 / (Cfg.data_bits / 8) + 72;
  localparam int unsigned NpDepth = 40;
  localparam int unsigned RoomSlack = 4;
  localparam int unsigned WriteSlots = 16;
  localparam int unsigned BeatCountBits = 11 - LaneBits + 1;

  typedef logic [PostedSeqBits-1:0] seq_t;
  typedef logic [BeatCountBits-1:0] beat_count_t;

  // Window comparison in two 32-bit halves, combined a stage later
  typedef struct packed {
    logic base_hi_above;
    logic base_hi_equal;
    logic base_lo_at_or_above;
    logic limit_hi_below;
    logic limit_hi_equal;
    logic limit_lo_at_or_below;
  } window_flags_t;

  function automatic window_flags_t window_flags(input logic [AddrBits-1:0] addr,
                                                 input logic [AddrBits-1:0] base,
                                                 input logic [AddrBits-1:0] limit);
    window_flags_t flags;
    flags.base_hi_above = addr[63:32] > base[63:32];
    flags.base_hi_equal = addr[63:32] == base[63:32];
    flags.base_lo_at_or_above = addr[31:0] >= base[31:0];
    flags.limit_hi_below = addr[63:32] < limit[63:32];
    flags.limit_hi_equal = addr[63:32] == limit[63:32];
    flags.limit_lo_at_or_below = addr[31:0] <= limit[31:0];
    return flags;
  endfunction

  function automatic logic window_hit(input window_flags_t flags);
    return (flags.base_hi_above || (flags.base_hi_equal && flags.base_lo_at_or_above)) &&
        (flags.limit_hi_below || (flags.limit_hi_equal && flags.limit_lo_at_or_below));
  endfunction

  // Header fields, each function reading only its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrBits-1:0] request_addr(input tcl_tlp_hdr_t hdr);
    if (hdr[29]) return {hdr[95:64], hdr[127:98], 2'b00};
    return {32'h0, hdr[95:66], 2'b00};
  endfunction

  function automatic logic [10:0] request_dws(input tcl_tlp_hdr_t hdr);
    return {hdr[9:0] == '0, hdr[9:0]};
  endfunction

  function automatic logic [FcDataBits-1:0] request_credits(input tcl_tlp_hdr_t hdr);
    if (!hdr[30]) return '0;
    return FcDataBits'((request_dws(hdr) + 11'd3) >> 2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Queues
  tcl_ib_posted_t                                 posted_head;
  logic                                           posted_head_valid;
  logic                                           posted_pop;
  data_t                                          data_head;
  logic                                           data_head_valid;
  logic                                           data_pop;
  tcl_ib_np_t                                     np_head;
  logic                                           np_head_valid;
  logic                                           np_pop;
  logic           [    $clog2(PostedDepth+1)-1:0] posted_count;
  logic           [$clog2(PostedDataDepth+1)-1:0] data_count;
  logic           [        $clog2(NpDepth+1)-1:0] np_count;
  logic                                           posted_push_ready;
  logic                                           data_push_ready;
  logic                                           np_push_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (tcl_ib_posted_t),
      .Depth(PostedDepth)
  ) u_posted_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(posted_valid_i),
      .push_ready_o(posted_push_ready),
      .push_data_i (posted_i),
      .pop_valid_o (posted_head_valid),
      .pop_ready_i (posted_pop),
      .pop_data_o  (posted_head),
      .count_o     (posted_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (data_t),
      .Depth(PostedDataDepth)
  ) u_posted_data_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(posted_data_valid_i),
      .push_ready_o(data_push_ready),
      .push_data_i (posted_data_i),
      .pop_valid_o (data_head_valid),
      .pop_ready_i (data_pop),
      .pop_data_o  (data_head),
      .count_o     (data_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (tcl_ib_np_t),
      .Depth(NpDepth)
  ) u_np_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(np_valid_i),
      .push_ready_o(np_push_ready),
      .push_data_i (np_i),
      .pop_valid_o (np_head_valid),
      .pop_ready_i (np_pop),
      .pop_data_o  (np_head),
      .count_o     (np_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The parser registers its pushes, so room covers the pushes already on their way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_room_o <= 1'b0;
      np_room_o <= 1'b0;
    end else begin
      posted_room_o <= 32'(posted_count) + RoomSlack <= PostedDepth &&
          32'(data_count) + RoomSlack <= PostedDataDepth;
      np_room_o <= 32'(np_count) + RoomSlack <= NpDepth;
    end
  end

  // Posted numbering and visibility
  seq_t issued_seq_q;
  seq_t visible_seq_q;
  logic posted_done;
  logic write_issue;
  logic writes_empty;
  logic writes_push_ready;
  seq_t oldest_write;
  logic b_error;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (seq_t),
      .Depth(WriteSlots)
  ) u_write_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(write_issue),
      .push_ready_o(writes_push_ready),
      .push_data_i (issued_seq_q + 1'b1),
      .pop_valid_o (),
      .pop_ready_i (b_valid_i),
      .pop_data_o  (oldest_write),
      .count_o     (),
      .full_o      (),
      .empty_o     (writes_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_seq_q  <= '0;
      visible_seq_q <= '0;
    end else begin
      if (posted_done) issued_seq_q <= issued_seq_q + 1'b1;
      visible_seq_q <= writes_empty ? issued_seq_q : oldest_write - 1'b1;
    end
  end

  assign visible_seq_o = visible_seq_q;
  assign b_error = b_valid_i && b_resp_i inside {AxiRespSlverr, AxiRespDecerr};

  // Credit releases, posted before non-posted
  logic posted_release_q;
  logic [FcDataBits-1:0] posted_release_data_q;
  logic np_release_q;
  logic [FcDataBits-1:0] np_release_data_q;
  logic posted_release_taken;
  logic np_release_taken;
  logic np_done;

  assign release_valid_o = posted_release_q || np_release_q;
  assign release_class_o = posted_release_q ? FC_POSTED : FC_NONPOSTED;
  assign release_data_o = posted_release_q ? posted_release_data_q : np_release_data_q;
  assign posted_release_taken = posted_release_q && release_ready_i;
  assign np_release_taken = !posted_release_q && np_release_q && release_ready_i;

  // Posted decode stage
  typedef enum logic [1:0] {
    POSTED_DROP  = 2'd0,
    POSTED_WRITE = 2'd1,
    POSTED_MSI   = 2'd2,
    POSTED_MSG   = 2'd3
  } posted_action_e;

  logic                  pd_valid_q;
  tcl_ib_posted_t        pd_q;
  window_flags_t         pd_msi_q;
  window_flags_t         pd_dma_q;
  logic                  pd_advance;

  logic                  pe_valid_q;
  // The drop flag and beat count are taken from the decode stage
  /* verilator lint_off UNUSEDSIGNAL */
  tcl_ib_posted_t        pe_q;
  /* verilator lint_on UNUSEDSIGNAL */
  posted_action_e        pe_action_q;
  logic                  pe_unsupported;
  beat_count_t           pe_beats_q;
  logic                  pe_aw_done_q;
  logic                  pe_first_beat_q;
  logic           [31:0] pe_msi_data_q;
  logic                  pe_load;

  assign posted_pop = posted_head_valid && (!pd_valid_q || pd_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pd_valid_q <= 1'b0;
    else if (!pd_valid_q || pd_advance) pd_valid_q <= posted_head_valid;
  end

  always_ff @(posedge clk_i) begin
    if (posted_pop) begin
      pd_q <= posted_head;
      pd_msi_q <= window_flags(
          request_addr(posted_head.hdr), ib_ctrl_i.msi_base, ib_ctrl_i.msi_limit
      );
      pd_dma_q <= window_flags(
          request_addr(posted_head.hdr), ib_ctrl_i.dma_base, ib_ctrl_i.dma_limit
      );
    end
  end

  // Posted action, settled when the request enters the execute stage
  posted_action_e pd_action;
  logic pd_zero_write;
  logic pd_msi_hit;
  logic pd_dma_hit;

  assign pd_msi_hit = ib_ctrl_i.msi_enable && window_hit(pd_msi_q);
  assign pd_dma_hit = ib_ctrl_i.dma_enable && window_hit(pd_dma_q);
  assign pd_zero_write = request_dws(pd_q.hdr) == 11'd1 && pd_q.hdr[35:32] == '0;

  always_comb begin
    pd_action = POSTED_DROP;
    if (!pd_q.drop && !contained_i) begin
      case (pd_q.kind)
        IB_MEM_WRITE: begin
          if (pd_msi_hit) pd_action = POSTED_MSI;
          else if (pd_dma_hit && !pd_zero_write) pd_action = POSTED_WRITE;
        end
        IB_MSG_INTX, IB_MSG_ERR: pd_action = POSTED_MSG;
        default: pd_action = POSTED_DROP;
      endcase
    end
  end

  assign pe_unsupported = !pd_q.drop && !contained_i && pd_q.kind == IB_MEM_WRITE &&
      !pd_msi_hit && !pd_dma_hit;

  // Posted execute stage
  logic pe_data_pop;
  logic pe_last_pop;
  logic pe_beats_done;
  logic pe_drop_now;
  logic pe_barrier;
  logic pe_msg_taken;
  logic aw_valid_q;
  dma_ax_t aw_q;
  logic realign_ready;
  logic [AddrBits-1:0] pe_addr;
  logic [10:0] pe_dws;
  logic [LaneBits-1:0] pe_lane;

  assign pe_addr = request_addr(pe_q.hdr);
  assign pe_dws = request_dws(pe_q.hdr);
  assign pe_lane = pe_addr[2+:LaneBits];

  // Containment turns what has not reached AXI into a drop
  assign pe_drop_now = pe_action_q == POSTED_DROP ||
      (contained_i && !(pe_action_q == POSTED_WRITE && pe_aw_done_q));
  assign pe_barrier = writes_empty;

  always_comb begin
    pe_data_pop = 1'b0;
    if (pe_valid_q && pe_beats_q != '0 && data_head_valid) begin
      if (pe_drop_now || pe_action_q == POSTED_MSI) pe_data_pop = 1'b1;
      else if (pe_action_q == POSTED_WRITE) pe_data_pop = pe_aw_done_q && realign_ready;
    end
  end

  assign data_pop = pe_data_pop;
  assign pe_last_pop = pe_data_pop && pe_beats_q == beat_count_t'(1);
  assign pe_beats_done = pe_beats_q == '0 || pe_last_pop;

  assign msg_valid_o = pe_valid_q && !pe_drop_now && !posted_release_q &&
      (pe_action_q == POSTED_MSI || pe_action_q == POSTED_MSG) && pe_beats_q == '0 &&
      pe_barrier;
  assign pe_msg_taken = msg_valid_o && msg_ready_i;

  always_comb begin
    posted_done = 1'b0;
    if (pe_valid_q && (!posted_release_q || posted_release_taken)) begin
      if (pe_drop_now) posted_done = pe_beats_done;
      else if (pe_action_q == POSTED_WRITE) posted_done = pe_aw_done_q && pe_beats_done;
      else posted_done = pe_msg_taken;
    end
  end

  assign pd_advance = pd_valid_q && (!pe_valid_q || posted_done);
  assign pe_load = pd_advance;

  assign write_issue = pe_valid_q && !pe_drop_now && pe_action_q == POSTED_WRITE &&
      !pe_aw_done_q && writes_push_ready && (!aw_valid_q || aw_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_valid_q <= 1'b0;
      pe_action_q <= POSTED_DROP;
      pe_beats_q <= '0;
      pe_aw_done_q <= 1'b0;
      pe_first_beat_q <= 1'b0;
    end else begin
      if (pe_load) begin
        pe_valid_q <= 1'b1;
        pe_action_q <= pd_action;
        pe_beats_q <= beat_count_t'(pd_q.beats);
        pe_aw_done_q <= 1'b0;
        pe_first_beat_q <= 1'b1;
      end else begin
        if (posted_done) pe_valid_q <= 1'b0;
        if (pe_data_pop) begin
          pe_beats_q <= pe_beats_q - 1'b1;
          pe_first_beat_q <= 1'b0;
        end
        if (write_issue) pe_aw_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pe_load) pe_q <= pd_q;
    if (pe_data_pop && pe_first_beat_q) pe_msi_data_q <= data_head[31:0];
  end

  // AW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_valid_q <= 1'b0;
    else if (write_issue) aw_valid_q <= 1'b1;
    else if (aw_ready_i) aw_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (write_issue) begin
      aw_q.addr <= pe_addr;
      aw_q.len  <= 8'((({1'b0, 10'(pe_lane)} + pe_dws - 11'd1) >> LaneBits));
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  // W: payload moved from lane 0 to the lane of its address, strobes from the byte enables
  typedef struct packed {
    logic [LaneBits-1:0] first_lane;
    logic [3:0]          first_be;
    logic [3:0]          last_be;
    logic                single;
  } w_side_t;

  w_side_t w_side;
  w_side_t w_side_out;
  logic [Cfg.data_bits-1:0] w_data;
  logic w_sop;
  logic w_eop;
  logic [LaneBits-1:0] w_last_lane;
  logic write_pop;

  assign write_pop = pe_data_pop && !pe_drop_now && pe_action_q == POSTED_WRITE;

  always_comb begin
    w_side.first_lane = pe_lane;
    w_side.first_be = pe_q.hdr[35:32];
    w_side.last_be = pe_q.hdr[39:36];
    w_side.single = pe_dws == 11'd1;
  end

  tcl_realign #(
      .DataBits(Cfg.data_bits),
      .SideT   (w_side_t)
  ) u_w_realign (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (write_pop),
      .in_ready_o     (realign_ready),
      .in_data_i      (data_head),
      .in_sop_i       (pe_first_beat_q),
      .in_eop_i       (pe_last_pop),
      .in_first_lane_i('0),
      .in_last_lane_i (LaneBits'(pe_dws - 11'd1)),
      .target_lane_i  (pe_lane),
      .in_side_i      (w_side),
      .out_valid_o    (w_valid_o),
      .out_ready_i    (w_ready_i),
      .out_data_o     (w_data),
      .out_sop_o      (w_sop),
      .out_eop_o      (w_eop),
      .out_last_lane_o(w_last_lane),
      .out_side_o     (w_side_out)
  );

  always_comb begin
    w_o.data = w_data;
    w_o.last = w_eop;
    for (int unsigned lane = 0; lane < BeatDws; lane++) begin
      logic [3:0] be;
      logic lane_on;
      lane_on = (!w_sop || LaneBits'(lane) >= w_side_out.first_lane) &&
          (!w_eop || LaneBits'(lane) <= w_last_lane);
      be = 4'hF;
      if (w_sop && LaneBits'(lane) == w_side_out.first_lane) be = w_side_out.first_be;
      else if (w_eop && LaneBits'(lane) == w_last_lane && !w_side_out.single) begin
        be = w_side_out.last_be;
      end
      w_o.strb[4*lane+:4] = lane_on ? be : 4'h0;
    end
  end

  // Records
  always_comb begin
    msg_o = '0;
    msg_o.port = port_i;
    msg_o.requester_id = pe_q.hdr[63:48];
    if (pe_action_q == POSTED_MSI) begin
      msg_o.kind = IRQ_MSI;
      msg_o.address = pe_addr;
      msg_o.data = pe_msi_data_q;
    end else if (pe_q.kind == IB_MSG_INTX) begin
      msg_o.kind = IRQ_INTX;
      msg_o.data = {29'h0, !pe_q.hdr[34], pe_q.hdr[33:32]};
    end else begin
      case (pe_q.hdr[39:32])
        MsgErrCor: msg_o.kind = IRQ_ERR_COR;
        MsgErrNonfatal: msg_o.kind = IRQ_ERR_NONFATAL;
        default: msg_o.kind = IRQ_ERR_FATAL;
      endcase
    end
  end

  // Posted release, once the request has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_release_q <= 1'b0;
    end else if (posted_done) begin
      posted_release_q <= 1'b1;
    end else if (posted_release_taken) begin
      posted_release_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (posted_done) posted_release_data_q <= request_credits(pe_q.hdr);
  end

  // Non-posted decode stage
  logic                 nd_valid_q;
  tcl_ib_np_t           nd_q;
  window_flags_t        nd_msi_q;
  window_flags_t        nd_dma_q;
  logic          [10:0] nd_dw_last_q;
  logic          [10:0] nd_lane_sum_q;
  logic          [ 1:0] nd_first_offset_q;
  logic          [ 1:0] nd_last_offset_q;
  logic                 nd_advance;

  function automatic logic [1:0] low_byte(input logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] high_byte(input logic [3:0] be);
    if (be[3]) return 2'd3;
    if (be[2]) return 2'd2;
    if (be[1]) return 2'd1;
    return 2'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [AddrBits-1:0] np_head_addr;
  logic [10:0] np_head_dws;

  assign np_head_addr = request_addr(np_head.hdr);
  assign np_head_dws = request_dws(np_head.hdr);
  assign np_pop = np_head_valid && (!nd_valid_q || nd_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) nd_valid_q <= 1'b0;
    else if (!nd_valid_q || nd_advance) nd_valid_q <= np_head_valid;
  end

  always_ff @(posedge clk_i) begin
    if (np_pop) begin
      nd_q <= np_head;
      nd_msi_q <= window_flags(np_head_addr, ib_ctrl_i.msi_base, ib_ctrl_i.msi_limit);
      nd_dma_q <= window_flags(np_head_addr, ib_ctrl_i.dma_base, ib_ctrl_i.dma_limit);
      nd_dw_last_q <= {1'b0, np_head_addr[11:2]} + np_head_dws - 11'd1;
      nd_lane_sum_q <= 11'(np_head_addr[2+:LaneBits]) + np_head_dws - 11'd1;
      nd_first_offset_q <= low_byte(np_head.hdr[35:32]);
      nd_last_offset_q <= high_byte(np_head_dws == 11'd1 ? np_head.hdr[35:32] : np_head.hdr[39:36]);
    end
  end

  // Non-posted execute: the decode register is the execute stage
  typedef enum logic [1:0] {
    NP_DISCARD = 2'd0,
    NP_UR      = 2'd1,
    NP_READ    = 2'd2
  } np_action_e;

  np_action_e                nd_action;
  logic       [AddrBits-1:0] nd_addr;
  logic       [        10:0] nd_dws;
  logic                      nd_zero;
  logic                      nd_barrier;
  logic       [        12:0] nd_start;
  logic       [        12:0] nd_finish;
  logic       [        12:0] nd_last_byte;
  logic       [         5:0] nd_tlps;
  logic                      nd_ready;
  logic                      nd_window_ur;
  logic                      ar_valid_q;
  dma_ax_t                   ar_q;
  seq_t                      nd_passed;

  assign nd_addr = request_addr(nd_q.hdr);
  assign nd_dws = request_dws(nd_q.hdr);
  assign nd_zero = nd_dws == 11'd1 && nd_q.hdr[35:32] == '0;
  assign nd_passed = visible_seq_q - nd_q.barrier;
  assign nd_barrier = !nd_passed[PostedSeqBits-1];
  assign nd_window_ur = nd_q.kind == IB_MEM_READ && ((ib_ctrl_i.msi_enable && window_hit(
      nd_msi_q
  )) || !(ib_ctrl_i.dma_enable && window_hit(
      nd_dma_q
  )));

  always_comb begin
    if (contained_i) nd_action = NP_DISCARD;
    else if (nd_q.kind != IB_MEM_READ || nd_window_ur) nd_action = NP_UR;
    else nd_action = NP_READ;
  end

  // Byte range within the 4 KiB page; a zero-length read covers its first byte
  assign nd_start = {1'b0, nd_addr[11:2], nd_zero ? 2'b00 : nd_first_offset_q};
  assign nd_last_byte = {nd_dw_last_q[10:0], nd_zero ? 2'b00 : nd_last_offset_q};
  assign nd_finish = nd_last_byte + 13'd1;

  // One completion per MPS-aligned block the range touches
  always_comb begin
    logic [12:0] first_block;
    logic [12:0] last_block;
    first_block = nd_start >> (7 + 32'(ctrl_i.max_payload));
    last_block = nd_last_byte >> (7 + 32'(ctrl_i.max_payload));
    nd_tlps = 6'(last_block - first_block + 13'd1);
  end

  // Every term only turns true while the reservation waits, so valid is held until granted
  assign nd_ready = !np_release_q && read_ready_i && !ar_valid_q;

  assign cpl_reserve_valid_o = nd_valid_q && nd_action != NP_DISCARD && nd_ready &&
      (nd_action == NP_UR || nd_barrier);
  assign cpl_reserve_dws_o = nd_action == NP_UR ? 11'd0 : nd_dws;
  assign cpl_reserve_tlps_o = nd_action == NP_UR ? 6'd1 : nd_tlps;

  assign np_done = nd_valid_q && (nd_action == NP_DISCARD ?
      (!np_release_q || np_release_taken) : cpl_reserve_valid_o && cpl_grant_i);
  assign nd_advance = np_done;

  assign read_valid_o = np_done && nd_action != NP_DISCARD;

  always_comb begin
    read_o.requester_id = nd_q.hdr[63:48];
    read_o.tag = {nd_q.hdr[23], nd_q.hdr[19], nd_q.hdr[47:40]};
    read_o.tc = nd_q.hdr[22:20];
    read_o.attr = {nd_q.hdr[18], nd_q.hdr[13:12]};
    read_o.axi = nd_action == NP_READ && !nd_zero;
    read_o.zero = nd_action == NP_READ && nd_zero;
    read_o.status = nd_action == NP_UR ? CPL_UR : CPL_SC;
    read_o.start = nd_q.kind == IB_MEM_READ ? nd_start : 13'd0;
    read_o.finish = nd_q.kind == IB_MEM_READ ? nd_finish : 13'd4;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_valid_q <= 1'b0;
    else if (read_valid_o && read_o.axi) ar_valid_q <= 1'b1;
    else if (ar_ready_i) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_o && read_o.axi) begin
      ar_q.addr <= nd_addr;
      ar_q.len  <= 8'(nd_lane_sum_q >> LaneBits);
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_release_q <= 1'b0;
    end else if (np_done) begin
      np_release_q <= 1'b1;
    end else if (np_release_taken) begin
      np_release_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (np_done) np_release_data_q <= request_credits(nd_q.hdr);
  end

  // Error pulses
  logic np_unsupported;
  logic unsupported_req_q;
  logic dma_axi_error_q;
  logic msg_err_cor_q;
  logic msg_err_nonfatal_q;
  logic msg_err_fatal_q;
  tcl_tlp_hdr_t error_hdr_q;

  assign np_unsupported = np_done && nd_action == NP_UR && nd_window_ur;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsupported_req_q <= 1'b0;
      dma_axi_error_q <= 1'b0;
      msg_err_cor_q <= 1'b0;
      msg_err_nonfatal_q <= 1'b0;
      msg_err_fatal_q <= 1'b0;
    end else begin
      unsupported_req_q <= (pe_load && pe_unsupported) || np_unsupported;
      dma_axi_error_q <= b_error;
      msg_err_cor_q <= pe_load && pd_action == POSTED_MSG && pd_q.kind == IB_MSG_ERR &&
          pd_q.hdr[39:32] == MsgErrCor;
      msg_err_nonfatal_q <= pe_load && pd_action == POSTED_MSG &&
          pd_q.kind == IB_MSG_ERR && pd_q.hdr[39:32] == MsgErrNonfatal;
      msg_err_fatal_q <= pe_load && pd_action == POSTED_MSG && pd_q.kind == IB_MSG_ERR &&
          pd_q.hdr[39:32] == MsgErrFatal;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pe_load) error_hdr_q <= pd_q.hdr;
    else if (np_unsupported) error_hdr_q <= nd_q.hdr;
    else if (b_error) error_hdr_q <= '0;
  end

  always_comb begin
    errors_o.unsupported_req = unsupported_req_q;
    errors_o.dma_axi_error = dma_axi_error_q;
    errors_o.msg_err_cor = msg_err_cor_q;
    errors_o.msg_err_nonfatal = msg_err_nonfatal_q;
    errors_o.msg_err_fatal = msg_err_fatal_q;
    errors_o.hdr = error_hdr_q;
  end

`ifndef SYNTHESIS
  posted_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (posted_valid_i |-> posted_push_ready) and (posted_data_valid_i |-> data_push_ready));

  np_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_valid_i |-> np_push_ready);

  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> !writes_empty);

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && !msg_ready_i && !contained_i |=> msg_valid_o && $stable(
      msg_o
  ));

  reserve_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_reserve_valid_o && !cpl_grant_i && !contained_i |=> cpl_reserve_valid_o && $stable(
      cpl_reserve_dws_o
  ));

  visible_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issued_seq_q - visible_seq_q >= seq_t'(1 << (PostedSeqBits - 1))));

  write_data_follows_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_pop |-> pe_aw_done_q);
`endif

endmodule
