// Inbound request engine of one root port
//
// Posted requests wait in a queue sized by the credits we advertise and are handled in order,
// one at a time: a memory write becomes one AXI burst with its payload realigned to the bus, an
// MSI write or a message becomes a record once every earlier posted request is visible, and
// anything we drop retires at once. Every posted request takes an inbound posted number on
// arrival and retires it when it is visible, which for a write is its B. A write waiting behind
// another write sends its AW early, so W carries back-to-back writes without a gap. Non-posted
// requests run in their own lane (tcl_ib_np_lane), so a read waiting for its barrier never
// holds a write, and the completer sends the reads to AXI. With the ordered-write mode on, a write to another interleave granule than the
// writes waiting for B waits until their B responses have returned.

module tcl_ib_engine
  import tcl_pkg::*;
  import tcl_ib_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type dma_ax_t = logic,
    parameter type dma_w_t = logic,
    localparam type data_t = logic [Cfg.data_bits-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input tcl_ib_ctrl_t                   ib_ctrl_i,
    input logic         [MaxPortBits-1:0] port_i,
    input logic                           contained_i,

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

    // Device requests to answer, in arrival order
    output logic         read_valid_o,
    output tcl_ib_read_t read_o,
    input  logic         read_ready_i,

    // Interrupt and message records
    output logic            msg_valid_o,
    output tcl_irq_record_t msg_o,
    input  logic            msg_ready_i,

    // Inbound posted number retired last
    output logic [PostedSeqBits-1:0] visible_seq_o,

    // A peer-bound write of this port left the router's source queue
    input logic peer_retire_i,

    output tcl_ib_errors_t errors_o
);

  localparam int unsigned BeatDws = tcl_beat_dws(Cfg);
  localparam int unsigned LaneBits = $clog2(BeatDws);
  localparam int unsigned PostedDepth = 72;
  localparam int unsigned PostedDataDepth = 8192 / (Cfg.data_bits / 8) + 72;
  localparam int unsigned RoomSlack = 4;
  localparam int unsigned WriteSlots = 512;
  localparam int unsigned GranuleLow = 8;
  localparam int unsigned IntxLevelBit = 8;
  localparam int unsigned BeatCountBits = 11 - LaneBits + 1;
  localparam int unsigned QueueFrontBits = 1;

  typedef logic [PostedSeqBits-1:0] seq_t;
  typedef logic [BeatCountBits-1:0] beat_count_t;

  // Queue landing registers
  // Both pushes land in flops with no enable before they reach the FIFOs, because the FIFO
  // macros are clocked late in the unit's tree and a pin straight into them fails hold. The
  // header and its beats land together, so a header still follows its last beat.
  logic           posted_land_valid_q;
  tcl_ib_posted_t posted_land_q;
  logic           data_land_valid_q;
  data_t          data_land_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_land_valid_q <= 1'b0;
      data_land_valid_q   <= 1'b0;
    end else begin
      posted_land_valid_q <= posted_valid_i;
      data_land_valid_q   <= posted_data_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    posted_land_q <= posted_i;
    data_land_q   <= posted_data_i;
  end

  // Queues
  tcl_ib_posted_t                                 posted_head;
  logic                                           posted_head_valid;
  logic                                           posted_pop;
  data_t                                          data_head;
  logic                                           data_head_valid;
  logic                                           data_pop;
  logic           [    $clog2(PostedDepth+1)-1:0] posted_count;
  logic           [$clog2(PostedDataDepth+1)-1:0] data_count;
  logic                                           posted_push_ready;
  logic                                           data_push_ready;

  // Both FIFOs read their macros ahead of the pop, because the pop follows msg_ready_i,
  // release_ready_i, w_ready_i and contained_i late in the cycle. Nothing is decided on a head
  // before it leaves, so one bit shifts and the rest waits in body registers that a pop never
  // enables.
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T        (tcl_ib_posted_t),
      .Depth    (PostedDepth),
      .Prefetch (1'b1),
      .FrontBits(QueueFrontBits)
  ) u_posted_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(posted_land_valid_q),
      .push_ready_o(posted_push_ready),
      .push_data_i (posted_land_q),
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
      .T        (data_t),
      .Depth    (PostedDataDepth),
      .Prefetch (1'b1),
      .FrontBits(QueueFrontBits)
  ) u_posted_data_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(data_land_valid_q),
      .push_ready_o(data_push_ready),
      .push_data_i (data_land_q),
      .pop_valid_o (data_head_valid),
      .pop_ready_i (data_pop),
      .pop_data_o  (data_head),
      .count_o     (data_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */


  // The parser registers its pushes, so room covers the pushes already on their way. A push in
  // a landing register counts as queued, which keeps the slack what it was without them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_room_o <= 1'b0;
    end else begin
      posted_room_o <= 32'(posted_count) + 32'(posted_land_valid_q) + RoomSlack <= PostedDepth &&
          32'(data_count) + 32'(data_land_valid_q) + RoomSlack <= PostedDataDepth;
    end
  end

  // Posted numbering and visibility
  seq_t issued_seq_q;
  seq_t visible_seq_q;
  logic posted_done;
  logic write_issue;
  logic pd_write_issue;
  logic aw_issue;
  logic writes_empty;
  logic writes_push_ready;
  seq_t oldest_write;
  logic oldest_valid;
  logic b_error;

  // Write numbers land in a register before their FIFO, because the issue follows contained_i
  // and the control inputs. The landed number counts as waiting, so writes_empty and the room
  // for 512 writes are as without it. The head shows a number four cycles after its issue, and
  // its B comes back no sooner than five, through the AW slice, the DMA master's W order FIFO
  // and its W and B slices.
  logic write_land_valid_q;
  seq_t write_land_q;
  logic writes_fifo_empty;
  logic [$clog2(WriteSlots+1)-1:0] writes_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_land_valid_q <= 1'b0;
    else write_land_valid_q <= aw_issue;
  end

  always_ff @(posedge clk_i) begin
    write_land_q <= pd_write_issue ? issued_seq_q + seq_t'(2) : issued_seq_q + seq_t'(1);
  end

  assign writes_push_ready = 32'(writes_count) + 32'(write_land_valid_q) < WriteSlots;
  assign writes_empty = writes_fifo_empty && !write_land_valid_q;

  // B pops straight from the pin, so the macro is read ahead
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T       (seq_t),
      .Depth   (WriteSlots),
      .Prefetch(1'b1)
  ) u_write_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(write_land_valid_q),
      .push_ready_o(),
      .push_data_i (write_land_q),
      .pop_valid_o (oldest_valid),
      .pop_ready_i (b_valid_i),
      .pop_data_o  (oldest_write),
      .count_o     (writes_count),
      .full_o      (),
      .empty_o     (writes_fifo_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_seq_q  <= '0;
      visible_seq_q <= '0;
    end else begin
      if (posted_done) issued_seq_q <= issued_seq_q + 1'b1;
      // The held value stays below every number still waiting
      if (writes_empty) visible_seq_q <= issued_seq_q;
      else if (oldest_valid) visible_seq_q <= oldest_write - 1'b1;
    end
  end

  assign visible_seq_o = visible_seq_q;
  assign b_error = b_valid_i && b_resp_i inside {AxiRespSlverr, AxiRespDecerr};

  // Credit releases, posted before non-posted
  logic                          np_release;
  logic         [FcDataBits-1:0] np_release_data;
  logic                          np_unsupported;
  tcl_tlp_hdr_t                  np_unsupported_hdr;
  logic                          posted_release_q;
  logic         [FcDataBits-1:0] posted_release_data_q;
  logic                          posted_release_taken;
  logic                          np_release_taken;

  assign release_valid_o = posted_release_q || np_release;
  assign release_class_o = posted_release_q ? FC_POSTED : FC_NONPOSTED;
  assign release_data_o = posted_release_q ? posted_release_data_q : np_release_data;
  assign posted_release_taken = posted_release_q && release_ready_i;
  assign np_release_taken = !posted_release_q && np_release && release_ready_i;

  // Posted decode stage
  typedef enum logic [1:0] {
    POSTED_DROP  = 2'd0,
    POSTED_WRITE = 2'd1,
    POSTED_MSI   = 2'd2,
    POSTED_MSG   = 2'd3
  } posted_action_e;

  logic                     pd_valid_q;
  tcl_ib_posted_t           pd_q;
  tcl_window_flags_t        pd_msi_q;
  tcl_window_flags_t        pd_dma_q;
  logic                     pd_aw_done_q;
  // Bits 5:0 never reach the granule compare
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [ 9:0] pd_last_dw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     pd_advance;

  logic                     pe_valid_q;
  // The drop flag and beat count are taken from the decode stage
  /* verilator lint_off UNUSEDSIGNAL */
  tcl_ib_posted_t           pe_q;
  /* verilator lint_on UNUSEDSIGNAL */
  posted_action_e           pe_action_q;
  logic                     pe_unsupported;
  beat_count_t              pe_beats_q;
  logic                     pe_aw_done_q;
  logic                     pe_first_beat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [ 9:0] pe_last_dw_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [31:0] pe_msi_data_q;
  logic                     pe_load;

  assign posted_pop = posted_head_valid && (!pd_valid_q || pd_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_valid_q   <= 1'b0;
      pd_aw_done_q <= 1'b0;
    end else if (!pd_valid_q || pd_advance) begin
      pd_valid_q   <= posted_head_valid;
      pd_aw_done_q <= 1'b0;
    end else if (pd_write_issue) begin
      pd_aw_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (posted_pop) begin
      pd_q <= posted_head;
      pd_msi_q <= tcl_window_flags(
          tcl_request_addr(posted_head.hdr), ib_ctrl_i.msi_base, ib_ctrl_i.msi_limit
      );
      pd_dma_q <= tcl_window_flags(
          tcl_request_addr(posted_head.hdr), ib_ctrl_i.dma_base, ib_ctrl_i.dma_limit
      );
      pd_last_dw_q <= 10'({1'b0, tcl_request_addr(
          posted_head.hdr
      ) [11:2]} + tcl_request_dws(
          posted_head.hdr
      ) - 11'd1);
    end
  end

  // Posted action, settled when the request enters the execute stage
  posted_action_e pd_action;
  logic pd_zero_write;
  logic pd_msi_hit;
  logic pd_dma_hit;

  assign pd_msi_hit = ib_ctrl_i.msi_enable && tcl_window_hit(pd_msi_q);
  assign pd_dma_hit = ib_ctrl_i.dma_enable && tcl_window_hit(pd_dma_q);
  assign pd_zero_write = tcl_request_dws(pd_q.hdr) == 11'd1 && pd_q.hdr[35:32] == '0;

  always_comb begin
    pd_action = POSTED_DROP;
    if (!pd_q.drop) begin
      case (pd_q.kind)
        IB_MEM_WRITE: begin
          if (contained_i) pd_action = POSTED_DROP;
          else if (pd_msi_hit) pd_action = POSTED_MSI;
          else if (pd_dma_hit && !pd_zero_write) pd_action = POSTED_WRITE;
        end
        IB_MSG_INTX: if (!contained_i) pd_action = POSTED_MSG;
        IB_MSG_ERR: pd_action = POSTED_MSG;
        default: pd_action = POSTED_DROP;
      endcase
    end
  end

  assign pe_unsupported = !pd_q.drop && !contained_i &&
      ((pd_q.kind == IB_MEM_WRITE && !pd_msi_hit && !pd_dma_hit) || pd_q.kind == IB_PEER_REFUSE);

  // Peer-bound writes
  // A peer write is queued here without payload only to hold its posted number, which retires
  // with the router's pulse for it. Pulses may come before their entry, so they are counted.
  // The pulse is registered before the count, so its write retires a cycle later, which only
  // holds back the reads and records behind it. The match only selects between two sums formed
  // from flops, because it follows release_ready_i.
  seq_t peer_retired_q;
  logic peer_retire_q;
  seq_t peer_kept;
  seq_t peer_taken;
  logic peer_wait;
  logic peer_match;

  assign peer_wait = pe_valid_q && pe_q.kind == IB_PEER_WRITE;
  assign peer_match = peer_wait && peer_retired_q != '0 &&
      (!posted_release_q || posted_release_taken);
  assign peer_kept = peer_retired_q + seq_t'(peer_retire_q);
  assign peer_taken = peer_retire_q ? peer_retired_q : peer_retired_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_retire_q  <= 1'b0;
      peer_retired_q <= '0;
    end else begin
      peer_retire_q  <= peer_retire_i;
      peer_retired_q <= peer_match ? peer_taken : peer_kept;
    end
  end

  // Posted execute stage
  logic pe_data_pop;
  logic pe_last_pop;
  logic pe_beats_done;
  logic pe_drop_now;
  logic pe_barrier;
  logic pe_msg_taken;
  logic aw_slice_ready;
  logic pe_aw_started;
  dma_ax_t aw_next;
  logic realign_ready;
  logic [AddrBits-1:0] pe_addr;
  logic [10:0] pe_dws;
  logic [LaneBits-1:0] pe_lane;
  logic [AddrBits-1:0] pd_addr;
  logic [10:0] pd_dws;

  assign pe_addr = tcl_request_addr(pe_q.hdr);
  assign pe_dws  = tcl_request_dws(pe_q.hdr);
  assign pd_addr = tcl_request_addr(pd_q.hdr);
  assign pd_dws  = tcl_request_dws(pd_q.hdr);
  assign pe_lane = pe_addr[2+:LaneBits];

  // Containment turns what has not reached AXI into a drop, except an error message record
  logic pe_error_msg;

  assign pe_error_msg = pe_action_q == POSTED_MSG && pe_q.kind == IB_MSG_ERR;
  assign pe_drop_now = pe_action_q == POSTED_DROP ||
      (contained_i && !(pe_action_q == POSTED_WRITE && pe_aw_done_q) && !pe_error_msg);
  assign pe_barrier = writes_empty;

  always_comb begin
    pe_data_pop = 1'b0;
    if (pe_valid_q && pe_beats_q != '0 && data_head_valid) begin
      if (pe_drop_now || pe_action_q == POSTED_MSI) pe_data_pop = 1'b1;
      else if (pe_action_q == POSTED_WRITE) pe_data_pop = pe_aw_started && realign_ready;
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
    if (peer_wait) begin
      posted_done = peer_match;
    end else if (pe_valid_q && (!posted_release_q || posted_release_taken)) begin
      if (pe_drop_now) posted_done = pe_beats_done;
      else if (pe_action_q == POSTED_WRITE) posted_done = pe_aw_started && pe_beats_done;
      else posted_done = pe_msg_taken;
    end
  end

  assign pd_advance = pd_valid_q && (!pe_valid_q || posted_done);
  assign pe_load = pd_advance;

  // Ordered writes
  // The writes waiting for B lie in the granule of order_base_q unless order_mixed_q is set.
  // A change of GRANULE shows as a new code, so writes sent before it count as another granule.
  typedef logic [AddrBits-1:GranuleLow] granule_t;

  granule_t granule_mask_q;
  logic [3:0] granule_code_q;
  granule_t order_base_q;
  logic [3:0] order_code_q;
  logic order_mixed_q;
  logic pd_span;
  logic pe_span;
  logic pd_join;
  logic pe_join;
  logic pd_order_ok;
  logic pe_order_ok;

  function automatic logic granule_span(input logic [11:GranuleLow] first,
                                        input logic [11:GranuleLow] last,
                                        input logic [11:GranuleLow] mask);
    return |((first ^ last) & mask);
  endfunction

  function automatic logic granule_join(input granule_t granule, input logic span,
                                        input granule_t base, input granule_t mask,
                                        input logic same_code, input logic mixed);
    return !mixed && same_code && !span && ((granule ^ base) & mask) == '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granule_mask_q <= '1;
      granule_code_q <= '0;
    end else begin
      granule_mask_q <= '1 << ib_ctrl_i.granule;
      granule_code_q <= ib_ctrl_i.granule;
    end
  end

  assign pd_span = granule_span(
      pd_addr[11:GranuleLow], pd_last_dw_q[9:GranuleLow-2], granule_mask_q[11:GranuleLow]
  );
  assign pe_span = granule_span(
      pe_addr[11:GranuleLow], pe_last_dw_q[9:GranuleLow-2], granule_mask_q[11:GranuleLow]
  );
  assign pd_join = granule_join(
      pd_addr[AddrBits-1:GranuleLow],
      pd_span,
      order_base_q,
      granule_mask_q,
      order_code_q == granule_code_q,
      order_mixed_q
  );
  assign pe_join = granule_join(
      pe_addr[AddrBits-1:GranuleLow],
      pe_span,
      order_base_q,
      granule_mask_q,
      order_code_q == granule_code_q,
      order_mixed_q
  );
  assign pd_order_ok = !ib_ctrl_i.write_order || writes_empty || pd_join;
  assign pe_order_ok = !ib_ctrl_i.write_order || writes_empty || pe_join;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_base_q  <= '0;
      order_code_q  <= '0;
      order_mixed_q <= 1'b0;
    end else if (aw_issue) begin
      if (writes_empty) begin
        order_base_q  <= pd_write_issue ? pd_addr[AddrBits-1:GranuleLow] :
            pe_addr[AddrBits-1:GranuleLow];
        order_code_q <= granule_code_q;
        order_mixed_q <= pd_write_issue ? pd_span : pe_span;
      end else begin
        order_mixed_q <= order_mixed_q || !(pd_write_issue ? pd_join : pe_join);
      end
    end
  end

  // The first W beat may go in the cycle its AW does, so back-to-back writes leave no gap on W.
  // The DMA master passes W only once the AW is granted.
  assign write_issue = pe_valid_q && !pe_drop_now && pe_action_q == POSTED_WRITE &&
      !pe_aw_done_q && writes_push_ready && aw_slice_ready && pe_order_ok;
  assign pe_aw_started = pe_aw_done_q || write_issue;

  // A write in the decode stage sends its AW only behind a write whose AW has gone, so every
  // number below its own is a write in the write FIFO or already retired. Its number is two
  // above issued_seq_q, because the write ahead of it has not finished yet.
  assign pd_write_issue = pd_valid_q && !pd_aw_done_q && pd_action == POSTED_WRITE &&
      pe_valid_q && pe_action_q == POSTED_WRITE && pe_aw_done_q && writes_push_ready &&
      aw_slice_ready && pd_order_ok;
  assign aw_issue = write_issue || pd_write_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_valid_q <= 1'b0;
      pe_action_q <= POSTED_DROP;
      pe_beats_q <= '0;
      pe_aw_done_q <= 1'b0;
      pe_first_beat_q <= 1'b0;
    end else begin
      if (pe_load) begin
        // A write whose AW has gone stays a write under containment, so its W beats follow
        pe_valid_q <= 1'b1;
        pe_action_q <= pd_aw_done_q || pd_write_issue ? POSTED_WRITE : pd_action;
        pe_beats_q <= beat_count_t'(pd_q.beats);
        pe_aw_done_q <= pd_aw_done_q || pd_write_issue;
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
    if (pe_load) begin
      pe_q <= pd_q;
      pe_last_dw_q <= pd_last_dw_q;
    end
    if (pe_data_pop && pe_first_beat_q) pe_msi_data_q <= data_head[31:0];
  end

  // AW, from the execute stage or early from the decode stage
  // Both lengths are formed from flops, so the choice, which follows contained_i, only selects.
  logic [7:0] pd_len;
  logic [7:0] pe_len;

  assign pd_len = tcl_burst_len(10'(pd_addr[2+:LaneBits]), pd_dws, LaneBits);
  assign pe_len = tcl_burst_len(10'(pe_lane), pe_dws, LaneBits);

  always_comb begin
    aw_next = '0;
    aw_next.addr = pd_write_issue ? pd_addr : pe_addr;
    aw_next.len = pd_write_issue ? pd_len : pe_len;
  end

  tcl_skid #(
      .T(dma_ax_t)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_issue),
      .in_ready_o (aw_slice_ready),
      .in_data_i  (aw_next),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_o)
  );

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
      msg_o.data[IntxLevelBit] = !pe_q.hdr[34];
      msg_o.data[1:0] = pe_q.hdr[33:32];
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
    if (posted_done) posted_release_data_q <= tcl_request_credits(pe_q.hdr);
  end

  // Non-posted lane

  tcl_ib_np_lane #(
      .Cfg(Cfg)
  ) u_np_lane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ib_ctrl_i        (ib_ctrl_i),
      .contained_i      (contained_i),
      .np_valid_i       (np_valid_i),
      .np_i             (np_i),
      .np_room_o        (np_room_o),
      .visible_seq_i    (visible_seq_q),
      .release_valid_o  (np_release),
      .release_data_o   (np_release_data),
      .release_taken_i  (np_release_taken),
      .read_valid_o     (read_valid_o),
      .read_o           (read_o),
      .read_ready_i     (read_ready_i),
      .unsupported_o    (np_unsupported),
      .unsupported_hdr_o(np_unsupported_hdr)
  );

  // Error pulses
  // A UR of the same cycle as an error message owns the header, since the log takes the lowest
  // kind.
  logic unsupported_req_q;
  logic dma_axi_error_q;
  logic msg_err_cor_q;
  logic msg_err_nonfatal_q;
  logic msg_err_fatal_q;
  tcl_tlp_hdr_t error_hdr_q;
  logic arrival_err;
  logic pe_unsupported_now;

  // Error messages are logged on arrival. The parser has already marked one whose first beat
  // came while contained, and the engine sees a message a cycle later, so contained_i here
  // would lose one received in the cycle before containment.
  assign arrival_err = posted_valid_i && !posted_i.drop && posted_i.kind == IB_MSG_ERR;
  assign pe_unsupported_now = pe_load && pe_unsupported;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsupported_req_q <= 1'b0;
      dma_axi_error_q <= 1'b0;
      msg_err_cor_q <= 1'b0;
      msg_err_nonfatal_q <= 1'b0;
      msg_err_fatal_q <= 1'b0;
    end else begin
      unsupported_req_q <= pe_unsupported_now || np_unsupported;
      dma_axi_error_q <= b_error;
      msg_err_cor_q <= arrival_err && posted_i.hdr[39:32] == MsgErrCor;
      msg_err_nonfatal_q <= arrival_err && posted_i.hdr[39:32] == MsgErrNonfatal;
      msg_err_fatal_q <= arrival_err && posted_i.hdr[39:32] == MsgErrFatal;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pe_unsupported_now) error_hdr_q <= pd_q.hdr;
    else if (np_unsupported) error_hdr_q <= np_unsupported_hdr;
    else if (arrival_err) error_hdr_q <= posted_i.hdr;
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
      (posted_land_valid_q |-> posted_push_ready) and (data_land_valid_q |-> data_push_ready));

  write_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_land_valid_q |-> 32'(writes_count) < WriteSlots);

  b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> !writes_empty);

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_o && !msg_ready_i |=> contained_i || (msg_valid_o && $stable(
      msg_o
  )));

  visible_not_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issued_seq_q - visible_seq_q >= seq_t'(1 << (PostedSeqBits - 1))));

  early_aw_stays_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pe_load && (pd_aw_done_q || pd_write_issue) |=> pe_action_q == POSTED_WRITE && pe_aw_done_q);

  b_has_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> oldest_valid);

  ordered_write_joins_granule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_issue && ib_ctrl_i.write_order && !writes_empty |->
      (pd_write_issue ? pd_join : pe_join));

  peer_count_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(peer_retire_q && !peer_match && peer_retired_q == '1));

  write_data_follows_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_pop |-> pe_aw_started);
`endif

endmodule
