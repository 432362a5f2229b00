// Receive parser
//
// The header is decoded on the sop beat and the TLP is sorted by class. Completions for our
// requester ID go to the reassembly engine and all others to the peer router. Posted and
// non-posted requests go to their own inbound queues, whose space follows the credits we
// advertise, unless the router's window decode, one cycle later, sends a memory request to a
// peer port or refuses it. Requests we do not support,
// poisoned writes and malformed TLPs are dropped here and their credits released at once. A
// Length that only the later beats break is flagged at eop, so a queued request is marked for
// dropping and a completion is failed by the reassembly engine. rx_ready_o is a flop that
// promises room in every output for the next beat.

module tcl_rx_parser
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type tlp_beat_t = logic,
    parameter type cpl_beat_t = logic,
    localparam type data_t = logic [Cfg.data_bits-1:0],
    localparam int unsigned PortBits = Cfg.ports > 1 ? $clog2(Cfg.ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only requester_id and max_payload are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tcl_port_ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           contained_i,

    input  logic      rx_valid_i,
    input  tlp_beat_t rx_i,
    output logic      rx_ready_o,

    output logic      cpl_valid_o,
    output cpl_beat_t cpl_o,
    output logic      cpl_malformed_o,
    input  logic      cpl_ready_i,

    // Gaps for the reassembly engine: events it accepted and its doubt about a spill cell
    input logic [1:0] event_asks_i,
    input logic       pair_doubt_i,

    // Inbound posted number current at each completion's arrival
    output logic [PostedSeqBits-1:0] cpl_posted_seq_o,

    // Inbound queues; the room levels must allow two more pushes
    output logic           posted_data_valid_o,
    output data_t          posted_data_o,
    output logic           posted_valid_o,
    output tcl_ib_posted_t posted_o,
    input  logic           posted_room_i,
    output logic           np_valid_o,
    output tcl_ib_np_t     np_o,
    input  logic           np_room_i,

    output logic                           rx_take_valid_o,
    output tcl_fc_class_e                  rx_take_class_o,
    output logic          [FcDataBits-1:0] rx_take_data_o,

    output logic                           rx_release_valid_o,
    output tcl_fc_class_e                  rx_release_class_o,
    output logic          [FcDataBits-1:0] rx_release_data_o,

    // Peer router: window decode, peer-bound requests and completions for other requester IDs.
    // The bad flag marks a last beat that breaks the Length.
    output logic      [AddrBits-1:0] decode_addr_o,
    input  logic                     decode_hit_i,
    input  logic                     decode_allowed_i,
    input  logic      [PortBits-1:0] decode_target_i,
    output logic                     peer_posted_valid_o,
    output tlp_beat_t                peer_posted_o,
    output logic      [PortBits-1:0] peer_posted_target_o,
    output logic                     peer_posted_bad_o,
    input  logic                     peer_posted_ready_i,
    output logic                     peer_np_valid_o,
    output tlp_beat_t                peer_np_o,
    output logic      [PortBits-1:0] peer_np_target_o,
    input  logic                     peer_np_ready_i,
    output logic                     peer_cpl_valid_o,
    output tlp_beat_t                peer_cpl_o,
    output logic                     peer_cpl_bad_o,
    input  logic                     peer_cpl_ready_i,

    output logic           malformed_o,
    output logic           dropped_request_o,
    output tcl_rx_errors_t errors_o
);

  localparam int unsigned BeatDws = tcl_beat_dws(Cfg);
  localparam int unsigned LengthBits = 11;
  localparam int unsigned CplDepth = 3;
  localparam int unsigned PeerDepth = 4;

  // Peer reads keep their header credit until they leave for the router, so this queue holds
  // the 32 non-posted header credits we advertise, the 4 spare headers that a link cycle can
  // hand out as the minimum advertisement and the two beats in flight. A device that keeps to
  // its credits never fills it, however long the router holds its reads.
  localparam int unsigned PeerReadDepth = 38;

  typedef logic [LengthBits-1:0] length_t;

  typedef enum logic [2:0] {
    ROUTE_DROP     = 3'd0,
    ROUTE_CPL      = 3'd1,
    ROUTE_POSTED   = 3'd2,
    ROUTE_NP       = 3'd3,
    ROUTE_PEER_CPL = 3'd4
  } route_e;

  // Header decode
  logic [2:0] fmt;
  logic [4:0] kind;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] dw0;
  logic [31:0] dw2;
  logic [31:0] dw3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] dw1;
  length_t length;
  logic is_cpl;
  logic is_posted;
  logic is_nonposted;
  logic has_data;
  logic [FcDataBits-1:0] data_credits;
  logic sop_shape_bad;
  logic ours;
  tcl_cpl_hdr_t cpl_hdr;

  assign dw0 = tcl_hdr_dw(rx_i.hdr, 0);
  assign dw1 = tcl_hdr_dw(rx_i.hdr, 1);
  assign dw2 = tcl_hdr_dw(rx_i.hdr, 2);
  assign dw3 = tcl_hdr_dw(rx_i.hdr, 3);
  assign fmt = dw0[31:29];
  assign kind = dw0[28:24];
  assign has_data = fmt[1];
  assign length = {dw0[9:0] == '0, dw0[9:0]};
  assign data_credits = has_data ? FcDataBits'((length + LengthBits'(3)) >> 2) : '0;

  // Classes by type; a TLP prefix or an unknown type is malformed
  assign is_cpl = !fmt[2] && kind[4:1] == 4'b0101;
  assign is_posted = !fmt[2] && ((kind == 5'b00000 && fmt[1]) || kind[4:3] == 2'b10);
  assign is_nonposted = !fmt[2] && ((kind == 5'b00000 && !fmt[1]) ||
                                    kind inside {5'b00001, 5'b00010, 5'b00100, 5'b00101,
                                                 5'b01100, 5'b01101, 5'b01110});

  // Payload shape that the sop beat settles
  always_comb begin
    if (!has_data) begin
      sop_shape_bad = !rx_i.eop || rx_i.dw_count != '0;
    end else if (length <= LengthBits'(BeatDws)) begin
      sop_shape_bad = !rx_i.eop || LengthBits'(rx_i.dw_count) != length;
    end else begin
      sop_shape_bad = rx_i.eop || rx_i.dw_count != DwCountBits'(BeatDws);
    end
  end

  // Request decode
  logic       is_memory;
  logic       is_message;
  logic       is_io_cfg;
  logic [3:0] first_be;
  logic [3:0] last_be;
  logic [9:0] addr_dw;
  logic       addr_qw_odd;
  logic       be_bad;
  logic       crosses_4k;
  logic       over_mps;
  logic       request_bad;
  logic [7:0] msg_code;
  logic       msg_intx;
  logic       msg_err;
  logic       msg_silent;
  logic       supported;
  logic       poisoned;

  assign is_memory = kind == 5'b00000;
  assign is_message = kind[4:3] == 2'b10;
  assign is_io_cfg = kind inside {5'b00010, 5'b00100, 5'b00101};
  assign first_be = dw1[3:0];
  assign last_be = dw1[7:4];
  assign addr_dw = fmt[0] ? dw3[11:2] : dw2[11:2];
  assign addr_qw_odd = fmt[0] ? dw3[2] : dw2[2];
  assign msg_code = dw1[7:0];

  // Byte enables: Last BE zero exactly for one DW, First BE set beyond one DW, and both
  // contiguous unless the request is one DW or two QW-aligned DWs
  always_comb begin
    be_bad = 1'b0;
    if (length == LengthBits'(1)) begin
      be_bad = last_be != '0;
    end else begin
      be_bad = first_be == '0 || last_be == '0;
      if (length > LengthBits'(2) || addr_qw_odd) begin
        if (!(first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000})) be_bad = 1'b1;
        if (!(last_be inside {4'b1111, 4'b0111, 4'b0011, 4'b0001})) be_bad = 1'b1;
      end
    end
  end

  assign crosses_4k = {1'b0, addr_dw} + length > LengthBits'(1024);
  assign over_mps = has_data && length > (LengthBits'(32) << ctrl_i.max_payload);

  assign request_bad = (is_memory && (be_bad || crosses_4k || over_mps)) ||
      (is_io_cfg && (fmt[0] || length != LengthBits'(1) || last_be != '0));

  // Messages we act on: INTx routed locally and error messages routed to the root, both
  // without data. Vendor-defined Type 1 messages are dropped silently, as PCIe allows.
  assign msg_intx = !has_data && kind[2:0] == 3'b100 && msg_code[7:3] == 5'b00100;
  assign msg_err = !has_data && kind[2:0] == 3'b000 &&
      msg_code inside {MsgErrCor, MsgErrNonfatal, MsgErrFatal};
  assign msg_silent = msg_code == 8'h7F;
  assign supported = is_memory || (is_message && (msg_intx || msg_err));
  assign poisoned = is_posted && has_data && dw0[14];

  logic header_bad;

  assign header_bad = !(is_cpl || is_posted || is_nonposted) || sop_shape_bad ||
      (is_cpl && (fmt[0] || kind[0])) || (!is_cpl && request_bad);
  assign ours = dw2[31:16] == ctrl_i.requester_id;

  always_comb begin
    cpl_hdr.with_data = has_data;
    cpl_hdr.locked = kind[0];
    cpl_hdr.tc = dw0[22:20];
    cpl_hdr.attr = '0;
    cpl_hdr.attr[AttrIdo] = dw0[18];
    cpl_hdr.attr[AttrRo] = dw0[13];
    cpl_hdr.attr[AttrNs] = dw0[12];
    cpl_hdr.ep = dw0[14];
    cpl_hdr.length = dw0[9:0];
    cpl_hdr.completer_id = dw1[31:16];
    cpl_hdr.status = tcl_cpl_status_e'(dw1[15:13]);
    cpl_hdr.bcm = dw1[12];
    cpl_hdr.byte_count = {dw1[11:0] == '0, dw1[11:0]};
    cpl_hdr.requester_id = dw2[31:16];
    cpl_hdr.tag = {dw0[23], dw0[19], dw2[15:8]};
    cpl_hdr.lower_addr = dw2[6:0];
  end

  // Route chosen on sop
  route_e route;
  tcl_ib_kind_e request_kind;
  logic silent_drop;

  always_comb begin
    route = ROUTE_DROP;
    request_kind = IB_UNSUPPORTED;
    silent_drop = 1'b0;
    if (!header_bad && !contained_i) begin
      if (is_cpl) begin
        route = ours ? ROUTE_CPL : ROUTE_PEER_CPL;
      end else if (is_nonposted) begin
        route = ROUTE_NP;
        request_kind = is_memory ? IB_MEM_READ : IB_UNSUPPORTED;
      end else if (supported && !poisoned) begin
        route = ROUTE_POSTED;
        if (is_memory) request_kind = IB_MEM_WRITE;
        else if (msg_intx) request_kind = IB_MSG_INTX;
        else request_kind = IB_MSG_ERR;
      end else begin
        silent_drop = is_message && msg_silent;
      end
    end
  end

  // Stream state, held from sop to eop
  logic open_q;
  route_e route_q;
  tcl_ib_kind_e kind_q;
  tcl_tlp_hdr_t hdr_q;
  length_t expected_q;
  length_t received_q;
  logic shape_bad_q;
  logic [FcDataBits-1:0] credits_q;
  logic [5:0] data_beats_q;
  logic data_push;
  logic first;
  route_e current_route;
  logic accept;
  length_t received;
  logic beat_bad;
  logic length_bad;
  logic late_bad;

  assign first = !open_q;
  assign current_route = first ? route : route_q;

  // Ready stays low in reset and for the cycle after, because rx_ready_o is a block output
  logic running_q;
  logic ready_q;
  logic cpl_push;
  logic cpl_push_ready;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  logic peer_cpl_push;
  logic peer_posted_push;
  logic peer_np_push;
  logic [$clog2(PeerDepth+1)-1:0] peer_cpl_count;
  logic [$clog2(PeerDepth+1)-1:0] peer_posted_count;
  logic [$clog2(PeerReadDepth+1)-1:0] peer_np_count;

  // Gaps for the reassembly engine
  localparam int unsigned LaneBits = $clog2(BeatDws);
  localparam int unsigned OwedBits = 3;
  localparam int unsigned MaxOwed = 4;

  logic sop_spills;
  logic spills_q;
  logic spill_gap;
  logic next_first;
  logic event_gap;
  logic event_gap_made;
  logic event_gap_q;
  logic [OwedBits-1:0] owed_q;
  logic [OwedBits-1:0] owed_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      running_q <= 1'b1;
      ready_q <= running_q && posted_room_i && np_room_i && !spill_gap && !event_gap &&
          32'(cpl_count) + 32'(cpl_push) < CplDepth &&
          32'(peer_cpl_count) + 32'(peer_cpl_push) < PeerDepth &&
          32'(peer_posted_count) + 32'(peer_posted_push) + 32'(accept) < PeerDepth &&
          32'(peer_np_count) + 32'(peer_np_push) + 32'(accept) < PeerReadDepth;
    end
  end

  assign rx_ready_o = ready_q;
  assign accept = rx_valid_i && rx_ready_o;

  // Payload length, checked per beat and at eop
  assign received = (first ? '0 : received_q) + LengthBits'(rx_i.dw_count);
  assign beat_bad = !rx_i.eop && rx_i.dw_count != DwCountBits'(BeatDws);
  assign length_bad = received > (first ? length : expected_q);
  assign late_bad = !first && (shape_bad_q || beat_bad || length_bad || received != expected_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      route_q <= ROUTE_DROP;
    end else if (accept) begin
      open_q <= !rx_i.eop;
      if (first) route_q <= route;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      received_q  <= received;
      shape_bad_q <= (!first && shape_bad_q) || beat_bad || length_bad;
      if (first) begin
        expected_q <= has_data ? length : '0;
        hdr_q <= rx_i.hdr;
        kind_q <= request_kind;
        credits_q <= data_credits;
      end
    end
  end

  // Completion output FIFO; its input side replaces the former output register
  cpl_beat_t cpl_beat;
  logic cpl_beat_malformed;

  typedef struct packed {
    cpl_beat_t                beat;
    logic                     malformed;
    logic [PostedSeqBits-1:0] posted_seq;
  } cpl_entry_t;

  logic [PostedSeqBits-1:0] posted_seq_q;

  cpl_entry_t cpl_entry;
  cpl_entry_t cpl_head;

  always_comb begin
    cpl_beat.hdr = cpl_hdr;
    cpl_beat.data = rx_i.data;
    cpl_beat.sop = rx_i.sop;
    cpl_beat.eop = rx_i.eop;
    cpl_beat.dw_count = rx_i.dw_count;
    cpl_beat_malformed = rx_i.eop && late_bad;
    cpl_entry.beat = cpl_beat;
    cpl_entry.malformed = cpl_beat_malformed;
    cpl_entry.posted_seq = posted_seq_q;
  end

  assign cpl_push = accept && current_route == ROUTE_CPL;

  // Gaps in the receive stream for the reassembly engine. A completion beat taken in cycle t is
  // at the engine's input in t+1 and the engine never makes it wait, so a cycle with ready low
  // is a free input slot one cycle later. A completion whose last row spills into a second cell
  // gets that slot right behind it while the allocator doubts it can give both cells at once,
  // so the engine can write the row there. Each event the engine accepts gets one such slot at
  // the next TLP boundary, never two in a row, so an event never pushes a completion beat back.
  assign sop_spills = has_data &&
      ({1'b0, dw2[2+:LaneBits]} + {1'b0, LaneBits'(length - LengthBits'(1))}) >=
      (LaneBits + 1)'(BeatDws);
  assign spill_gap = cpl_push && rx_i.eop && (first ? sop_spills : spills_q) && pair_doubt_i;
  assign next_first = accept ? rx_i.eop : first;
  assign event_gap = (owed_q != '0 || event_asks_i != '0) && next_first && !event_gap_q;
  // A gap that the spill needs does not count for an event
  assign event_gap_made = event_gap && !spill_gap;
  assign owed_next = owed_q + OwedBits'(event_asks_i) - OwedBits'(event_gap_made);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spills_q <= 1'b0;
      event_gap_q <= 1'b0;
      owed_q <= '0;
    end else begin
      if (accept && first) spills_q <= sop_spills;
      event_gap_q <= event_gap_made;
      // Asks beyond the events the engine can hold are already covered
      owed_q <= owed_next > OwedBits'(MaxOwed) ? OwedBits'(MaxOwed) : owed_next;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T          (cpl_entry_t),
      .Depth      (CplDepth),
      .FallThrough(1'b0),
      .UseRam     (1'b0)
  ) u_cpl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cpl_push),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_entry),
      .pop_valid_o (cpl_valid_o),
      .pop_ready_i (cpl_ready_i),
      .pop_data_o  (cpl_head),
      .count_o     (cpl_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cpl_o = cpl_head.beat;
  assign cpl_malformed_o = cpl_head.malformed;
  assign cpl_posted_seq_o = cpl_head.posted_seq;

  // Peer router
  typedef struct packed {
    tlp_beat_t           beat;
    logic [PortBits-1:0] target;
    logic                bad;
  } peer_entry_t;

  // A peer read is one beat without payload, so only its header is queued
  typedef struct packed {
    tcl_tlp_hdr_t        hdr;
    logic [PortBits-1:0] target;
  } peer_read_t;

  peer_entry_t peer_cpl_entry;
  peer_entry_t peer_cpl_head;

  assign decode_addr_o = fmt[0] ? {dw2, dw3[31:2], 2'b00} : {32'h0, dw2[31:2], 2'b00};

  always_comb begin
    peer_cpl_entry.beat = rx_i;
    peer_cpl_entry.target = '0;
    peer_cpl_entry.bad = rx_i.eop && late_bad;
  end

  assign peer_cpl_push = accept && current_route == ROUTE_PEER_CPL;

  // Memory request beats wait one cycle here for the decode of their sop beat
  logic                       stage_valid_q;
  logic                       stage_sop_q;
  logic                       stage_np_q;
  tlp_beat_t                  stage_beat_q;
  logic                       stage_bad_q;
  logic                       memory_q;
  logic                       hit_q;
  logic                       allowed_q;
  logic        [PortBits-1:0] target_q;
  logic                       peer_hit;
  logic                       peer_allowed;
  logic        [PortBits-1:0] peer_target;
  logic                       peer_forward;
  logic                       peer_refused;
  peer_entry_t                peer_stage_entry;
  peer_entry_t                peer_posted_head;
  peer_read_t                 peer_read_entry;
  peer_read_t                 peer_np_head;
  logic                       peer_np_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_sop_q <= 1'b0;
      stage_np_q <= 1'b0;
      memory_q <= 1'b0;
      hit_q <= 1'b0;
      allowed_q <= 1'b0;
      target_q <= '0;
    end else begin
      stage_valid_q <= accept && current_route inside {ROUTE_POSTED, ROUTE_NP} &&
          (first ? is_memory : memory_q);
      stage_sop_q <= first;
      stage_np_q <= current_route == ROUTE_NP;
      if (accept && first) memory_q <= is_memory;
      if (stage_valid_q && stage_sop_q) begin
        hit_q <= decode_hit_i;
        allowed_q <= decode_allowed_i;
        target_q <= decode_target_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_beat_q <= rx_i;
      stage_bad_q  <= rx_i.eop && late_bad;
    end
  end

  assign peer_hit = stage_valid_q && (stage_sop_q ? decode_hit_i : hit_q);
  assign peer_allowed = stage_sop_q ? decode_allowed_i : allowed_q;
  assign peer_target = stage_sop_q ? decode_target_i : target_q;
  assign peer_forward = peer_hit && peer_allowed;
  assign peer_refused = peer_hit && !peer_allowed;
  assign peer_posted_push = peer_forward && !stage_np_q;
  assign peer_np_push = peer_forward && stage_np_q;

  always_comb begin
    peer_stage_entry.beat = stage_beat_q;
    peer_stage_entry.target = peer_target;
    peer_stage_entry.bad = stage_bad_q;
    peer_read_entry.hdr = stage_beat_q.hdr;
    peer_read_entry.target = peer_target;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T          (peer_entry_t),
      .Depth      (PeerDepth),
      .FallThrough(1'b0),
      .UseRam     (1'b0)
  ) u_peer_posted_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(peer_posted_push),
      .push_ready_o(),
      .push_data_i (peer_stage_entry),
      .pop_valid_o (peer_posted_valid_o),
      .pop_ready_i (peer_posted_ready_i),
      .pop_data_o  (peer_posted_head),
      .count_o     (peer_posted_count),
      .full_o      (),
      .empty_o     ()
  );

  tcl_fifo #(
      .T          (peer_read_t),
      .Depth      (PeerReadDepth),
      .FallThrough(1'b0)
  ) u_peer_np_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(peer_np_push),
      .push_ready_o(),
      .push_data_i (peer_read_entry),
      .pop_valid_o (peer_np_valid_o),
      .pop_ready_i (peer_np_ready_i),
      .pop_data_o  (peer_np_head),
      .count_o     (peer_np_count),
      .full_o      (),
      .empty_o     ()
  );

  tcl_fifo #(
      .T          (peer_entry_t),
      .Depth      (PeerDepth),
      .FallThrough(1'b0),
      .UseRam     (1'b0)
  ) u_peer_cpl_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(peer_cpl_push),
      .push_ready_o(),
      .push_data_i (peer_cpl_entry),
      .pop_valid_o (peer_cpl_valid_o),
      .pop_ready_i (peer_cpl_ready_i),
      .pop_data_o  (peer_cpl_head),
      .count_o     (peer_cpl_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign peer_posted_o = peer_posted_head.beat;
  assign peer_posted_target_o = peer_posted_head.target;
  assign peer_posted_bad_o = peer_posted_head.bad;
  assign peer_np_target_o = peer_np_head.target;
  assign peer_np_pop = peer_np_valid_o && peer_np_ready_i;
  assign peer_cpl_o = peer_cpl_head.beat;
  assign peer_cpl_bad_o = peer_cpl_head.bad;

  // Peer read beat rebuilt from its header
  always_comb begin
    peer_np_o = '0;
    peer_np_o.hdr = peer_np_head.hdr;
    peer_np_o.sop = 1'b1;
    peer_np_o.eop = 1'b1;
  end

  logic unused_peer;
  assign unused_peer = ^peer_cpl_head.target;

  // Inbound queue pushes, one cycle after the beat
  logic posted_eop;
  logic np_eop;

  assign posted_eop = accept && rx_i.eop && current_route == ROUTE_POSTED;

  // Payload beats past Length are never queued
  assign data_push = accept && current_route == ROUTE_POSTED && rx_i.dw_count != '0 &&
      (first || received_q < expected_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_beats_q <= '0;
    else if (accept) data_beats_q <= rx_i.eop ? '0 : data_beats_q + 6'(data_push);
  end
  assign np_eop = accept && rx_i.eop && current_route == ROUTE_NP && !late_bad;

  logic           posted_data_valid_q;
  logic           posted_valid_q;
  logic           np_valid_q;
  tcl_ib_posted_t posted_q;
  tcl_ib_np_t     np_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_data_valid_q <= 1'b0;
      posted_valid_q <= 1'b0;
      np_valid_q <= 1'b0;
      posted_seq_q <= '0;
    end else begin
      posted_data_valid_q <= data_push;
      posted_valid_q <= posted_eop;
      np_valid_q <= np_eop;
      if (posted_eop) posted_seq_q <= posted_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) posted_data_o <= rx_i.data;
    if (posted_eop) begin
      posted_q.hdr   <= first ? rx_i.hdr : hdr_q;
      posted_q.kind  <= first ? request_kind : kind_q;
      posted_q.drop  <= late_bad;
      posted_q.beats <= data_beats_q + 6'(data_push);
    end
    if (np_eop) begin
      np_q.hdr <= first ? rx_i.hdr : hdr_q;
      np_q.kind <= first ? request_kind : kind_q;
      np_q.barrier <= posted_seq_q;
    end
  end

  // A peer-bound write keeps only its posted number in the inbound queue, and a refused
  // request goes on as an unsupported one
  always_comb begin
    posted_data_valid_o = posted_data_valid_q && !peer_hit;
    posted_valid_o = posted_valid_q;
    posted_o = posted_q;
    if (peer_hit) begin
      posted_o.kind  = peer_allowed ? IB_PEER_WRITE : IB_PEER_REFUSE;
      posted_o.beats = '0;
    end
    np_valid_o = np_valid_q && !peer_forward;
    np_o = np_q;
    if (peer_refused) np_o.kind = IB_PEER_REFUSE;
  end

  // Credits: taken at sop, released here for every request that is not queued
  logic sop_accept;
  logic release_sop;
  logic release_eop;
  tcl_fc_class_e tlp_class;
  tcl_fc_class_e class_q;

  assign sop_accept = accept && first;
  assign release_sop = sop_accept && (is_posted || is_nonposted) &&
      !(route inside {ROUTE_POSTED, ROUTE_NP});
  assign release_eop = accept && rx_i.eop && current_route == ROUTE_NP && late_bad;

  // A peer read's header credit is released as it leaves for the router, in a cycle without
  // another release
  localparam int unsigned PeerReleaseBits = $clog2(PeerReadDepth + 2) + 1;

  logic [PeerReleaseBits-1:0] peer_release_q;
  logic                       peer_release;

  assign peer_release = peer_release_q != '0 && !release_sop && !release_eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) peer_release_q <= '0;
    else
      peer_release_q <= peer_release_q + PeerReleaseBits'(peer_np_pop) -
        PeerReleaseBits'(peer_release);
  end

  always_comb begin
    if (is_posted) tlp_class = FC_POSTED;
    else if (is_nonposted) tlp_class = FC_NONPOSTED;
    else tlp_class = FC_COMPLETION;
  end

  always_ff @(posedge clk_i) begin
    if (sop_accept) class_q <= tlp_class;
  end

  // Event pulses and the header at fault
  logic malformed_now;
  logic unsupported_now;
  logic malformed_tlp_q;
  logic unsupported_req_q;
  logic poisoned_req_q;
  logic late_dropped_q;
  tcl_tlp_hdr_t error_hdr_q;

  assign malformed_now = (sop_accept && header_bad && !contained_i) ||
      (accept && rx_i.eop && current_route != ROUTE_DROP && late_bad);
  assign unsupported_now = sop_accept && !header_bad && !contained_i && !silent_drop &&
      ((is_posted && !supported) || (is_nonposted && request_kind == IB_UNSUPPORTED));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_take_valid_o <= 1'b0;
      rx_release_valid_o <= 1'b0;
      malformed_o <= 1'b0;
      dropped_request_o <= 1'b0;
      malformed_tlp_q <= 1'b0;
      unsupported_req_q <= 1'b0;
      poisoned_req_q <= 1'b0;
      late_dropped_q <= 1'b0;
    end else begin
      rx_take_valid_o <= sop_accept && (is_cpl || is_posted || is_nonposted);
      rx_release_valid_o <= release_sop || release_eop || peer_release;
      malformed_o <= malformed_now;
      dropped_request_o <= unsupported_now;
      malformed_tlp_q <= malformed_now;
      unsupported_req_q <= unsupported_now;
      poisoned_req_q <= sop_accept && !header_bad && !contained_i && poisoned && supported;
      late_dropped_q <= sop_accept && contained_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sop_accept) begin
      rx_take_class_o <= tlp_class;
      rx_take_data_o  <= data_credits;
    end
    if (release_sop) begin
      rx_release_class_o <= tlp_class;
      rx_release_data_o  <= data_credits;
    end else if (release_eop) begin
      rx_release_class_o <= class_q;
      rx_release_data_o  <= credits_q;
    end else if (peer_release) begin
      rx_release_class_o <= FC_NONPOSTED;
      rx_release_data_o  <= '0;
    end
    if (accept) error_hdr_q <= first ? rx_i.hdr : hdr_q;
  end

  always_comb begin
    errors_o.malformed_tlp = malformed_tlp_q;
    errors_o.unsupported_req = unsupported_req_q;
    errors_o.poisoned_req = poisoned_req_q;
    errors_o.late_dropped = late_dropped_q;
    errors_o.hdr = error_hdr_q;
  end

`ifndef SYNTHESIS
  rx_starts_with_sop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_i && first |-> rx_i.sop);

  rx_sop_only_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_valid_i && !first |-> !rx_i.sop);

  rx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid_i && !rx_ready_o |=> rx_valid_i && $stable(
      rx_i
  ));

  cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ) && $stable(
      cpl_malformed_o
  ));

  cpl_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_push |-> cpl_push_ready);

  dw_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid_i |-> rx_i.dw_count <= DwCountBits'(BeatDws));

  peer_pushes_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (peer_posted_push |-> 32'(peer_posted_count) < PeerDepth) and
      (peer_np_push |-> 32'(peer_np_count) < PeerReadDepth) and
      (peer_cpl_push |-> 32'(peer_cpl_count) < PeerDepth));

  peer_read_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_np_push |-> stage_beat_q.sop && stage_beat_q.eop);

  peer_release_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(peer_release_q) <= PeerReadDepth + 2);

  owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= OwedBits'(MaxOwed));

  event_gap_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_gap_q |-> first && !rx_ready_o);

  malformed_only_at_eop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && cpl_malformed_o |-> cpl_o.eop);
`endif

endmodule
