// Non-posted lane of the inbound engine
//
// Non-posted requests wait in a queue sized by the credits we advertise. A decode register
// compares the address with the windows in two halves and works out the byte range and the AXI
// burst, and the request then waits in it for its posted barrier. Every request that is
// answered hands a record to the completer in arrival order, which sends the reads to AXI. A
// request can leave the decode register every cycle, so single-beat reads keep the completion
// stream full.

module tcl_ib_np_lane
  import tcl_pkg::*;
  import tcl_ib_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the windows are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tcl_ib_ctrl_t ib_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         contained_i,

    // Queue filled by the receive parser; room must allow two more pushes
    input  logic       np_valid_i,
    input  tcl_ib_np_t np_i,
    output logic       np_room_o,

    // Inbound posted number retired last
    input logic [PostedSeqBits-1:0] visible_seq_i,

    // Credits of the request that has left, held until taken
    output logic                  release_valid_o,
    output logic [FcDataBits-1:0] release_data_o,
    input  logic                  release_taken_i,

    output logic         read_valid_o,
    output tcl_ib_read_t read_o,
    input  logic         read_ready_i,

    // Read outside the DMA window, with its header
    output logic         unsupported_o,
    output tcl_tlp_hdr_t unsupported_hdr_o
);

  localparam int unsigned LaneBits = $clog2(tcl_beat_dws(Cfg));
  localparam int unsigned NpDepth = 40;
  localparam int unsigned RoomSlack = 4;
  localparam int unsigned QueueFrontBits = 1;

  typedef logic [PostedSeqBits-1:0] seq_t;

  // Queue
  tcl_ib_np_t                         np_head;
  logic                               np_head_valid;
  logic                               np_pop;
  logic       [$clog2(NpDepth+1)-1:0] np_count;
  logic                               np_push_ready;
  logic                               np_release_q;
  logic       [       FcDataBits-1:0] np_release_data_q;
  logic                               np_done;

  // The push lands in flops before the FIFO macros, as the posted pushes do, and the pop
  // follows read_ready_i and contained_i, so the macros are read ahead. Only one bit shifts in
  // the prefetch buffer, because nothing is decided on the head before the decode register.
  logic                               np_land_valid_q;
  tcl_ib_np_t                         np_land_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) np_land_valid_q <= 1'b0;
    else np_land_valid_q <= np_valid_i;
  end

  always_ff @(posedge clk_i) begin
    np_land_q <= np_i;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T        (tcl_ib_np_t),
      .Depth    (NpDepth),
      .Prefetch (1'b1),
      .FrontBits(QueueFrontBits)
  ) u_np_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(np_land_valid_q),
      .push_ready_o(np_push_ready),
      .push_data_i (np_land_q),
      .pop_valid_o (np_head_valid),
      .pop_ready_i (np_pop),
      .pop_data_o  (np_head),
      .count_o     (np_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The parser registers its pushes, so room covers the pushes already on their way. A push in
  // the landing register counts as queued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) np_room_o <= 1'b0;
    else np_room_o <= 32'(np_count) + 32'(np_land_valid_q) + RoomSlack <= NpDepth;
  end

  // Non-posted decode stage
  logic                     nd_valid_q;
  tcl_ib_np_t               nd_q;
  tcl_window_flags_t        nd_msi_q;
  tcl_window_flags_t        nd_dma_q;
  logic              [10:0] nd_dw_last_q;
  logic              [ 7:0] nd_len_q;
  logic              [ 1:0] nd_first_offset_q;
  logic              [ 1:0] nd_last_offset_q;
  logic                     nd_advance;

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

  assign np_head_addr = tcl_request_addr(np_head.hdr);
  assign np_head_dws = tcl_request_dws(np_head.hdr);
  assign np_pop = np_head_valid && (!nd_valid_q || nd_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) nd_valid_q <= 1'b0;
    else if (!nd_valid_q || nd_advance) nd_valid_q <= np_head_valid;
  end

  always_ff @(posedge clk_i) begin
    if (np_pop) begin
      nd_q <= np_head;
      nd_msi_q <= tcl_window_flags(np_head_addr, ib_ctrl_i.msi_base, ib_ctrl_i.msi_limit);
      nd_dma_q <= tcl_window_flags(np_head_addr, ib_ctrl_i.dma_base, ib_ctrl_i.dma_limit);
      nd_dw_last_q <= {1'b0, np_head_addr[11:2]} + np_head_dws - 11'd1;
      nd_len_q <= tcl_burst_len(10'(np_head_addr[2+:LaneBits]), np_head_dws, LaneBits);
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
  logic                      nd_window_ur;
  logic                      nd_memory;
  logic                      release_free;
  seq_t                      nd_passed;

  assign nd_addr = tcl_request_addr(nd_q.hdr);
  assign nd_dws = tcl_request_dws(nd_q.hdr);
  assign nd_zero = nd_dws == 11'd1 && nd_q.hdr[35:32] == '0;
  assign nd_passed = visible_seq_i - nd_q.barrier;
  assign nd_barrier = !nd_passed[PostedSeqBits-1];
  // A memory read refused by the peer decode is answered as one that misses every window
  assign nd_memory = nd_q.kind inside {IB_MEM_READ, IB_PEER_REFUSE};
  assign nd_window_ur = nd_q.kind == IB_PEER_REFUSE || (nd_q.kind == IB_MEM_READ && (
      (ib_ctrl_i.msi_enable && tcl_window_hit(
      nd_msi_q
  )) || !(ib_ctrl_i.dma_enable && tcl_window_hit(
      nd_dma_q
  ))));

  always_comb begin
    if (contained_i) nd_action = NP_DISCARD;
    else if (!nd_memory || nd_window_ur) nd_action = NP_UR;
    else nd_action = NP_READ;
  end

  // Byte range within the 4 KiB page; a zero-length read covers its first byte
  assign nd_start = {1'b0, nd_addr[11:2], nd_zero ? 2'b00 : nd_first_offset_q};
  assign nd_last_byte = {nd_dw_last_q[10:0], nd_zero ? 2'b00 : nd_last_offset_q};
  assign nd_finish = nd_last_byte + 13'd1;

  // Every term only turns true while the request waits, so valid is held until taken. The
  // release register frees in the cycle its credits are taken.
  assign release_free = !np_release_q || release_taken_i;

  assign read_valid_o = nd_valid_q && nd_action != NP_DISCARD && release_free &&
      (nd_action == NP_UR || nd_barrier);

  assign np_done = nd_valid_q && (nd_action == NP_DISCARD ?
      release_free : read_valid_o && read_ready_i);
  assign nd_advance = np_done;

  always_comb begin
    read_o.requester_id = nd_q.hdr[63:48];
    read_o.tag = {nd_q.hdr[23], nd_q.hdr[19], nd_q.hdr[47:40]};
    read_o.tc = nd_q.hdr[22:20];
    read_o.attr = {nd_q.hdr[18], nd_q.hdr[13:12]};
    read_o.axi = nd_action == NP_READ && !nd_zero;
    read_o.zero = nd_action == NP_READ && nd_zero;
    read_o.status = nd_action == NP_UR ? CPL_UR : CPL_SC;
    read_o.start = nd_memory ? nd_start : 13'd0;
    read_o.finish = nd_memory ? nd_finish : 13'd4;
    read_o.addr = nd_addr;
    read_o.len = nd_len_q;
  end

  // Credit release, one request a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_release_q <= 1'b0;
    end else if (np_done) begin
      np_release_q <= 1'b1;
    end else if (release_taken_i) begin
      np_release_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (np_done) np_release_data_q <= tcl_request_credits(nd_q.hdr);
  end

  assign release_valid_o = np_release_q;
  assign release_data_o = np_release_data_q;
  assign unsupported_o = np_done && nd_action == NP_UR && nd_window_ur;
  assign unsupported_hdr_o = nd_q.hdr;

`ifndef SYNTHESIS
  np_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_land_valid_q |-> np_push_ready);

  read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_o && !read_ready_i && !contained_i |=> contained_i || (read_valid_o && $stable(
      read_o
  )));

  release_taken_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_taken_i |-> release_valid_o);
`endif

endmodule
