// Peer-to-peer router
//
// Device requests that hit another port's memory window come in from the source port's receive
// parser, and completions for requester IDs below another port from the completing port. Posted
// requests and completions are buffered whole, then every egress port picks among the other
// ports by weighted round-robin for each class. A peer read takes an entry and a reservation of
// its worst-case completions at the requester port before it is forwarded, and its completions
// are looked up in one cycle and checked against the registered entry in the next. A read that
// times out or loses its target is answered from the entry with a completion without data.

module tcl_p2p_router
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type tlp_beat_t = logic,
    parameter type reg_req_t = tcl_reg_req_t,
    parameter type reg_resp_t = tcl_reg_resp_t,
    parameter int unsigned ReadEntries = 32,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned PortBits = Ports > 1 ? $clog2(Ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  tcl_port_ctrl_t [Ports-1:0] ctrl_i,
    input  logic           [Ports-1:0] contained_i,
    input  logic           [Ports-1:0] tick_i,
    input  reg_req_t                   reg_req_i,
    output reg_resp_t                  reg_resp_o,

    // Window decode for the receive parsers, one cycle after the address
    input  logic [Ports-1:0][AddrBits-1:0] decode_addr_i,
    output logic [Ports-1:0]               decode_hit_o,
    output logic [Ports-1:0]               decode_allowed_o,
    output logic [Ports-1:0][PortBits-1:0] decode_target_o,

    // Requests and completions from every port
    input  logic      [Ports-1:0]               posted_valid_i,
    input  tlp_beat_t [Ports-1:0]               posted_i,
    input  logic      [Ports-1:0]               posted_bad_i,
    input  logic      [Ports-1:0][PortBits-1:0] posted_target_i,
    output logic      [Ports-1:0]               posted_ready_o,
    output logic      [Ports-1:0]               posted_retire_o,
    input  logic      [Ports-1:0]               np_valid_i,
    input  tlp_beat_t [Ports-1:0]               np_i,
    input  logic      [Ports-1:0][PortBits-1:0] np_target_i,
    output logic      [Ports-1:0]               np_ready_o,
    input  logic      [Ports-1:0]               cpl_valid_i,
    input  tlp_beat_t [Ports-1:0]               cpl_i,
    input  logic      [Ports-1:0]               cpl_bad_i,
    output logic      [Ports-1:0]               cpl_ready_o,

    // Peer traffic toward every port's ordering queues
    output logic      [Ports-1:0]                 peer_posted_valid_o,
    output tlp_beat_t [Ports-1:0]                 peer_posted_o,
    input  logic      [Ports-1:0]                 peer_posted_ready_i,
    output logic      [Ports-1:0]                 peer_np_valid_o,
    output tlp_beat_t [Ports-1:0]                 peer_np_o,
    input  logic      [Ports-1:0]                 peer_np_ready_i,
    output logic      [Ports-1:0]                 peer_cpl_valid_o,
    output tlp_beat_t [Ports-1:0]                 peer_cpl_o,
    input  logic      [Ports-1:0]                 peer_cpl_ready_i,
    output logic      [Ports-1:0]                 peer_cpl_reserve_valid_o,
    output logic      [Ports-1:0][ CplDwBits-1:0] peer_cpl_reserve_dws_o,
    output logic      [Ports-1:0][CplTlpBits-1:0] peer_cpl_reserve_tlps_o,
    input  logic      [Ports-1:0]                 peer_cpl_grant_i,
    output logic      [Ports-1:0]                 peer_cpl_unused_valid_o,
    output logic      [Ports-1:0][ CplDwBits-1:0] peer_cpl_unused_dws_o,
    output logic      [Ports-1:0][CplTlpBits-1:0] peer_cpl_unused_tlps_o,

    // Events counted per port, with the header of an unexpected completion
    output logic         [Ports-1:0] unexpected_cpl_o,
    output tcl_tlp_hdr_t [Ports-1:0] unexpected_hdr_o,
    output logic         [Ports-1:0] timeout_o
);

  localparam int unsigned EntryBits = ReadEntries > 1 ? $clog2(ReadEntries) : 1;
  localparam int unsigned TlpBeats = Cfg.max_payload_bytes * 8 / Cfg.data_bits;
  localparam int unsigned IngressDepth = 2 * TlpBeats;
  localparam int unsigned CplSources = Ports + 1;
  localparam int unsigned LengthBits = 11;

  typedef struct packed {
    tlp_beat_t           beat;
    logic [PortBits-1:0] target;
  } routed_t;

  // Buffered beats without sop and eop, apart from the fields decided on
  typedef struct packed {
    logic [Cfg.data_bits-1:0] data;
    logic [DwCountBits-1:0]   dw_count;
  } payload_t;

  typedef struct packed {
    tcl_tlp_hdr_t hdr;
    payload_t     payload;
  } posted_body_t;

  typedef logic [LengthBits-1:0] length_t;

  // Beats as they land from the source pins, with the containment level of the cycle taken
  typedef struct packed {
    tlp_beat_t           beat;
    logic [PortBits-1:0] target;
    logic                bad;
    logic                contained;
  } posted_land_t;

  typedef struct packed {
    tlp_beat_t beat;
    logic      bad;
    logic      contained;
  } cpl_land_t;

  // Completion fields decided on, with the payload bytes worked out before the buffer
  typedef struct packed {
    tcl_tlp_hdr_t             hdr;
    logic [ByteCountBits-1:0] payload;
  } cpl_head_t;

  // Header fields, each function reading only its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic length_t header_dws(input tcl_tlp_hdr_t hdr);
    return {hdr[9:0] == '0, hdr[9:0]};
  endfunction

  function automatic logic [MaxTagBits-1:0] request_tag(input tcl_tlp_hdr_t hdr);
    return {hdr[23], hdr[19], hdr[47:40]};
  endfunction

  function automatic logic [MaxTagBits-1:0] completion_tag(input tcl_tlp_hdr_t hdr);
    return {hdr[23], hdr[19], hdr[79:72]};
  endfunction

  function automatic logic [6:2] request_addr_dw(input tcl_tlp_hdr_t hdr);
    return hdr[29] ? hdr[102:98] : hdr[70:66];
  endfunction

  function automatic logic [1:0] lowest_byte(input logic [3:0] enables);
    if (enables[0]) return 2'd0;
    if (enables[1]) return 2'd1;
    if (enables[2]) return 2'd2;
    if (enables[3]) return 2'd3;
    return 2'd0;
  endfunction

  function automatic logic [1:0] highest_byte(input logic [3:0] enables);
    if (enables[3]) return 2'd3;
    if (enables[2]) return 2'd2;
    if (enables[1]) return 2'd1;
    return 2'd0;
  endfunction

  // Payload bytes of a completion from its Length and the low bits of its Lower Address
  function automatic logic [ByteCountBits-1:0] completion_payload(input tcl_tlp_hdr_t hdr);
    return ByteCountBits'({header_dws(hdr), 2'b00}) - ByteCountBits'(hdr[65:64]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Byte Count of a read request, from its Length and byte enables
  function automatic logic [ByteCountBits-1:0] request_bytes(input tcl_tlp_hdr_t hdr);
    logic [3:0] first_be;
    logic [3:0] last_be;
    length_t    dws;
    first_be = hdr[35:32];
    last_be = hdr[39:36];
    dws = header_dws(hdr);
    if (dws == length_t'(1)) begin
      if (first_be == '0) return ByteCountBits'(1);
      return ByteCountBits'(highest_byte(
          first_be
      )) - ByteCountBits'(lowest_byte(
          first_be
      )) + ByteCountBits'(1);
    end
    return ByteCountBits'({dws, 2'b00}) - ByteCountBits'(lowest_byte(
        first_be
    )) - ByteCountBits'(2'd3 - highest_byte(
        last_be
    ));
  endfunction

  // Worst-case completion count: every 64-byte block the read touches can end a completion.
  // The sum is at most 1054, so the count fits CplTlpBits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CplTlpBits-1:0] request_blocks(input tcl_tlp_hdr_t hdr);
    logic [LengthBits:0] sum;
    sum = (LengthBits + 1)'(request_addr_dw(hdr) [5:2]) + (LengthBits + 1)'(header_dws(hdr)) +
        (LengthBits + 1)'(15);
    return sum[4+:CplTlpBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pair enables and egress weights
  logic [Ports-1:0][Ports-1:0]                       enable;
  logic [Ports-1:0][Ports-1:0][SourceWeightBits-1:0] weight;

  tcl_p2p_regs #(
      .Cfg       (Cfg),
      .reg_req_t (reg_req_t),
      .reg_resp_t(reg_resp_t)
  ) u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req_i),
      .reg_resp_o(reg_resp_o),
      .enable_o  (enable),
      .weight_o  (weight)
  );

  // Window decode
  for (genvar source = 0; source < Ports; source++) begin : gen_decode
    tcl_p2p_decode #(
        .Cfg   (Cfg),
        .Source(source)
    ) u_decode (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .ctrl_i   (ctrl_i),
        .enable_i (enable[source]),
        .addr_i   (decode_addr_i[source]),
        .hit_o    (decode_hit_o[source]),
        .allowed_o(decode_allowed_o[source]),
        .target_o (decode_target_o[source])
    );
  end

  // Requester port tables
  logic      [Ports-1:0]                                       alloc_valid;
  logic      [Ports-1:0]                                       alloc_fail;
  logic      [Ports-1:0]                                       alloc_ready;
  logic      [Ports-1:0]                                       alloc_take;
  logic      [Ports-1:0][        Ports-1:0]                    lookup_valid;
  logic      [Ports-1:0][        Ports-1:0]                    lookup_hit;
  logic      [Ports-1:0][        Ports-1:0][    EntryBits-1:0] lookup_index;
  logic      [Ports-1:0][        Ports-1:0][ByteCountBits-1:0] lookup_remaining;
  logic      [Ports-1:0][        Ports-1:0][              6:0] lookup_lower_addr;
  logic      [Ports-1:0][        Ports-1:0][    CplDwBits-1:0] lookup_dws;
  logic      [Ports-1:0][        Ports-1:0][   CplTlpBits-1:0] lookup_tlps;
  logic      [Ports-1:0][  ReadEntries-1:0]                    waiting;
  logic      [Ports-1:0][             15:0]                    lookup_requester_id;
  logic      [Ports-1:0][   MaxTagBits-1:0]                    lookup_tag;
  logic      [Ports-1:0]                                       update_valid;
  logic      [Ports-1:0][    EntryBits-1:0]                    update_index;
  logic      [Ports-1:0]                                       update_done;
  logic      [Ports-1:0][ByteCountBits-1:0]                    update_remaining;
  logic      [Ports-1:0][              6:0]                    update_lower_addr;
  logic      [Ports-1:0][    CplDwBits-1:0]                    update_dws;
  logic      [Ports-1:0][   CplTlpBits-1:0]                    update_tlps;
  logic      [Ports-1:0]                                       answer_valid;
  tlp_beat_t [Ports-1:0]                                       answer;
  logic      [Ports-1:0]                                       answer_ready;
  logic      [Ports-1:0][             15:0]                    port_id;
  routed_t   [Ports-1:0]                                       np_head;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      port_id[port] = ctrl_i[port].requester_id;
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_reads
    tcl_p2p_reads #(
        .Cfg       (Cfg),
        .tlp_beat_t(tlp_beat_t),
        .Entries   (ReadEntries)
    ) u_reads (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .tick_i(tick_i[port]),
        .timeout_ticks_i(ctrl_i[port].timeout_ticks),
        .self_contained_i(contained_i[port]),
        .contained_i(contained_i),
        .port_id_i(port_id),
        .alloc_valid_i(alloc_valid[port]),
        .alloc_fail_i(alloc_fail[port]),
        .alloc_requester_id_i(np_head[port].beat.hdr[63:48]),
        .alloc_tag_i(request_tag(np_head[port].beat.hdr)),
        .alloc_bytes_i(request_bytes(np_head[port].beat.hdr)),
        .alloc_lower_addr_i({
          request_addr_dw(np_head[port].beat.hdr), lowest_byte(np_head[port].beat.hdr[35:32])
        }),
        .alloc_target_i(np_head[port].target),
        .alloc_tc_i(np_head[port].beat.hdr[22:20]),
        .alloc_attr_i({np_head[port].beat.hdr[18], np_head[port].beat.hdr[13:12]}),
        .alloc_dws_i(CplDwBits'(header_dws(np_head[port].beat.hdr))),
        .alloc_tlps_i(request_blocks(np_head[port].beat.hdr)),
        .alloc_ready_o(alloc_ready[port]),
        .alloc_take_i(alloc_take[port]),
        .reserve_valid_o(peer_cpl_reserve_valid_o[port]),
        .reserve_dws_o(peer_cpl_reserve_dws_o[port]),
        .reserve_tlps_o(peer_cpl_reserve_tlps_o[port]),
        .grant_i(peer_cpl_grant_i[port]),
        .unused_valid_o(peer_cpl_unused_valid_o[port]),
        .unused_dws_o(peer_cpl_unused_dws_o[port]),
        .unused_tlps_o(peer_cpl_unused_tlps_o[port]),
        .lookup_valid_i(lookup_valid[port]),
        .lookup_requester_id_i(lookup_requester_id),
        .lookup_tag_i(lookup_tag),
        .lookup_hit_o(lookup_hit[port]),
        .lookup_index_o(lookup_index[port]),
        .lookup_remaining_o(lookup_remaining[port]),
        .lookup_lower_addr_o(lookup_lower_addr[port]),
        .lookup_dws_o(lookup_dws[port]),
        .lookup_tlps_o(lookup_tlps[port]),
        .waiting_o(waiting[port]),
        .update_valid_i(update_valid[port]),
        .update_index_i(update_index[port]),
        .update_done_i(update_done[port]),
        .update_remaining_i(update_remaining[port]),
        .update_lower_addr_i(update_lower_addr[port]),
        .update_dws_i(update_dws[port]),
        .update_tlps_i(update_tlps[port]),
        .answer_valid_o(answer_valid[port]),
        .answer_o(answer[port]),
        .answer_ready_i(answer_ready[port]),
        .timeout_o(timeout_o[port])
    );
  end

  // Sources: posted and completion TLPs buffered whole, non-posted in a small queue
  logic         [Ports-1:0]                    posted_head_valid;
  logic         [Ports-1:0]                    posted_sop;
  logic         [Ports-1:0]                    posted_eop;
  logic         [Ports-1:0][     PortBits-1:0] posted_head_target;
  posted_body_t [Ports-1:0]                    posted_body;
  tlp_beat_t    [Ports-1:0]                    posted_beat;
  logic         [Ports-1:0]                    posted_head_bad;
  logic         [Ports-1:0]                    posted_pop;
  logic         [Ports-1:0]                    posted_refused;
  logic         [Ports-1:0]                    posted_fenced;
  logic         [Ports-1:0]                    posted_drop;
  logic         [Ports-1:0]                    posted_drop_q;
  logic         [Ports-1:0]                    np_head_valid;
  logic         [Ports-1:0]                    np_pop;
  logic         [Ports-1:0]                    np_drop;
  logic         [Ports-1:0]                    np_forward;
  logic         [Ports-1:0]                    cpl_head_valid;
  logic         [Ports-1:0]                    cpl_sop;
  logic         [Ports-1:0]                    cpl_eop;
  cpl_head_t    [Ports-1:0]                    cpl_head;
  payload_t     [Ports-1:0]                    cpl_body;
  tlp_beat_t    [Ports-1:0]                    cpl_beat;
  logic         [Ports-1:0]                    cpl_head_bad;
  logic         [Ports-1:0]                    cpl_pop;
  logic         [Ports-1:0]                    cpl_refused;
  logic         [Ports-1:0]                    cpl_fenced;
  logic         [Ports-1:0]                    cpl_drop;
  logic         [Ports-1:0]                    cpl_drop_q;
  logic         [Ports-1:0][     PortBits-1:0] cpl_route;
  logic         [Ports-1:0][     PortBits-1:0] cpl_route_q;
  logic         [Ports-1:0]                    cpl_route_hit;
  logic         [Ports-1:0]                    cpl_check_ok;
  logic         [Ports-1:0][        Ports-1:0] posted_accept;
  logic         [Ports-1:0][        Ports-1:0] np_accept;
  logic         [Ports-1:0][        Ports-1:0] cpl_accept;
  logic         [Ports-1:0]                    source_done;
  logic         [Ports-1:0][ByteCountBits-1:0] source_remaining;
  logic         [Ports-1:0][              6:0] source_lower_addr;
  logic         [Ports-1:0][    CplDwBits-1:0] source_dws;
  logic         [Ports-1:0][   CplTlpBits-1:0] source_tlps;
  logic         [Ports-1:0][    EntryBits-1:0] source_index;

  for (genvar source = 0; source < Ports; source++) begin : gen_source
    posted_land_t posted_in;
    posted_land_t posted_land;
    logic         posted_land_valid;
    logic         posted_land_ready;
    posted_body_t posted_land_body;
    cpl_land_t    cpl_in;
    cpl_land_t    cpl_land;
    logic         cpl_land_valid;
    logic         cpl_land_ready;
    payload_t     cpl_land_body;
    cpl_head_t    cpl_land_head;
    logic         contained_q;
    routed_t      np_in;

    // Landing slices
    // Posted and completion beats are registered before anything looks at them, so that no
    // source pin reaches the buffer RAMs through logic. Each beat takes its containment level
    // along, and the level for fillers is registered too, which keeps every TLP's verdict what
    // it would be at the pins.
    assign posted_in.beat = posted_i[source];
    assign posted_in.target = posted_target_i[source];
    assign posted_in.bad = posted_bad_i[source];
    assign posted_in.contained = contained_i[source];
    assign cpl_in.beat = cpl_i[source];
    assign cpl_in.bad = cpl_bad_i[source];
    assign cpl_in.contained = contained_i[source];

    tcl_skid #(
        .T(posted_land_t)
    ) u_posted_land (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (posted_valid_i[source]),
        .in_ready_o (posted_ready_o[source]),
        .in_data_i  (posted_in),
        .out_valid_o(posted_land_valid),
        .out_ready_i(posted_land_ready),
        .out_data_o (posted_land)
    );

    tcl_skid #(
        .T(cpl_land_t)
    ) u_cpl_land (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (cpl_valid_i[source]),
        .in_ready_o (cpl_ready_o[source]),
        .in_data_i  (cpl_in),
        .out_valid_o(cpl_land_valid),
        .out_ready_i(cpl_land_ready),
        .out_data_o (cpl_land)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        contained_q <= 1'b0;
      end else begin
        contained_q <= contained_i[source];
      end
    end

    assign posted_land_body.hdr = posted_land.beat.hdr;
    assign posted_land_body.payload.data = posted_land.beat.data;
    assign posted_land_body.payload.dw_count = posted_land.beat.dw_count;
    assign cpl_land_body.data = cpl_land.beat.data;
    assign cpl_land_body.dw_count = cpl_land.beat.dw_count;
    assign cpl_land_head.hdr = cpl_land.beat.hdr;
    assign cpl_land_head.payload = completion_payload(cpl_land.beat.hdr);
    assign np_in.beat = np_i[source];
    assign np_in.target = np_target_i[source];

    tcl_p2p_ingress #(
        .head_t(logic [PortBits-1:0]),
        .body_t(posted_body_t),
        .Depth (IngressDepth)
    ) u_posted (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .contained_i   (contained_q),
        .in_valid_i    (posted_land_valid),
        .in_head_i     (posted_land.target),
        .in_body_i     (posted_land_body),
        .in_bad_i      (posted_land.bad),
        .in_contained_i(posted_land.contained),
        .in_sop_i      (posted_land.beat.sop),
        .in_eop_i      (posted_land.beat.eop),
        .in_ready_o    (posted_land_ready),
        .head_valid_o  (posted_head_valid[source]),
        .head_sop_o    (posted_sop[source]),
        .head_eop_o    (posted_eop[source]),
        .head_o        (posted_head_target[source]),
        .body_o        (posted_body[source]),
        .head_bad_o    (posted_head_bad[source]),
        .head_ready_i  (posted_pop[source])
    );

    tcl_p2p_ingress #(
        .head_t(cpl_head_t),
        .body_t(payload_t),
        .Depth (IngressDepth)
    ) u_cpl (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .contained_i   (contained_q),
        .in_valid_i    (cpl_land_valid),
        .in_head_i     (cpl_land_head),
        .in_body_i     (cpl_land_body),
        .in_bad_i      (cpl_land.bad),
        .in_contained_i(cpl_land.contained),
        .in_sop_i      (cpl_land.beat.sop),
        .in_eop_i      (cpl_land.beat.eop),
        .in_ready_o    (cpl_land_ready),
        .head_valid_o  (cpl_head_valid[source]),
        .head_sop_o    (cpl_sop[source]),
        .head_eop_o    (cpl_eop[source]),
        .head_o        (cpl_head[source]),
        .body_o        (cpl_body[source]),
        .head_bad_o    (cpl_head_bad[source]),
        .head_ready_i  (cpl_pop[source])
    );

    // Beats as they leave
    assign posted_beat[source].hdr = posted_body[source].hdr;
    assign posted_beat[source].data = posted_body[source].payload.data;
    assign posted_beat[source].sop = posted_sop[source];
    assign posted_beat[source].eop = posted_eop[source];
    assign posted_beat[source].dw_count = posted_body[source].payload.dw_count;
    assign cpl_beat[source].hdr = cpl_head[source].hdr;
    assign cpl_beat[source].data = cpl_body[source].data;
    assign cpl_beat[source].sop = cpl_sop[source];
    assign cpl_beat[source].eop = cpl_eop[source];
    assign cpl_beat[source].dw_count = cpl_body[source].dw_count;

    /* verilator lint_off PINCONNECTEMPTY */
    tcl_fifo #(
        .T    (routed_t),
        .Depth(2)
    ) u_np (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .push_valid_i(np_valid_i[source]),
        .push_ready_o(np_ready_o[source]),
        .push_data_i (np_in),
        .pop_valid_o (np_head_valid[source]),
        .pop_ready_i (np_pop[source]),
        .pop_data_o  (np_head[source]),
        .count_o     (),
        .full_o      (),
        .empty_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Posted: a TLP is dropped whole when bad, disabled or fenced at its first beat
    // Containment fences a first beat without taking back its egress request. It masks only the
    // grant, which keeps the flag off the arbiters, and the source drops the beat in that cycle.
    logic [PortBits-1:0] posted_target;

    assign posted_target = posted_head_target[source];
    assign posted_refused[source] = posted_sop[source] ?
        (posted_head_bad[source] || !enable[source][posted_target] ||
         32'(posted_target) == source) : posted_drop_q[source];
    assign posted_fenced[source] = posted_sop[source] &&
        (contained_i[source] || contained_i[posted_target]);
    assign posted_drop[source] = posted_refused[source] || posted_fenced[source];

    always_comb begin
      posted_pop[source] = posted_head_valid[source] && posted_drop[source];
      for (int unsigned egress = 0; egress < Ports; egress++) begin
        posted_pop[source] = posted_pop[source] || posted_accept[egress][source];
      end
    end

    assign posted_retire_o[source] = posted_pop[source] && posted_sop[source];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        posted_drop_q[source] <= 1'b0;
      end else if (posted_pop[source] && posted_sop[source]) begin
        posted_drop_q[source] <= posted_drop[source];
      end
    end

    // Non-posted: a read to a contained or disabled port is answered with UR from an entry
    logic [PortBits-1:0] np_target;

    assign np_target = np_head[source].target;
    assign np_drop[source] = np_head_valid[source] && contained_i[source];
    assign alloc_valid[source] = np_head_valid[source] && !contained_i[source];
    assign alloc_fail[source] = contained_i[np_target] || !enable[source][np_target] ||
        32'(np_target) == source;
    assign np_forward[source] = alloc_ready[source] && !alloc_fail[source];

    always_comb begin
      alloc_take[source] = alloc_ready[source] && alloc_fail[source];
      for (int unsigned egress = 0; egress < Ports; egress++) begin
        alloc_take[source] = alloc_take[source] || np_accept[egress][source];
      end
    end

    assign np_pop[source] = np_drop[source] || alloc_take[source];

    // Completions: routed by requester bus and looked up in the requester's table
    tcl_tlp_hdr_t                     cpl_hdr;
    logic         [        Ports-1:0] below;
    logic                             no_route;
    logic         [ByteCountBits-1:0] byte_count;
    logic         [ByteCountBits-1:0] payload;
    logic         [              6:0] lower_addr;
    length_t                          dws;
    logic                             with_data;
    logic                             success;
    logic                             final_cpl;
    logic         [    CplDwBits-1:0] used_dws;
    logic                             cpl_decided;

    assign cpl_hdr = cpl_head[source].hdr;

    always_comb begin
      for (int unsigned port = 0; port < Ports; port++) begin
        below[port] = port != source && cpl_hdr[95:88] >= ctrl_i[port].secondary_bus &&
            cpl_hdr[95:88] <= ctrl_i[port].subordinate_bus;
      end
    end

    tcl_lzc #(
        .Bits    (Ports),
        .Trailing(1'b1)
    ) u_route (
        .in_i   (below),
        .count_o(cpl_route[source]),
        .empty_o(no_route)
    );

    assign cpl_route_hit[source] = !no_route;
    assign lookup_requester_id[source] = cpl_hdr[95:80];
    assign lookup_tag[source] = completion_tag(cpl_hdr);

    always_comb begin
      for (int unsigned port = 0; port < Ports; port++) begin
        lookup_valid[port][source] = cpl_head_valid[source] && cpl_sop[source] &&
            cpl_route_hit[source] && 32'(cpl_route[source]) == port;
      end
    end

    // Registered lookup
    // The result is used while the same first beat is still at the head. Only a completion of
    // this source can update the entry, and the hand can only move it out of waiting, so the
    // registered fields are current when the entry still waits.
    logic                     looked_q;
    logic                     look_hit_q;
    logic                     route_hit_q;
    logic [    EntryBits-1:0] look_index_q;
    logic [ByteCountBits-1:0] look_remaining_q;
    logic [              6:0] look_lower_addr_q;
    logic [    CplDwBits-1:0] look_dws_q;
    logic [   CplTlpBits-1:0] look_tlps_q;
    logic                     still_waiting;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        looked_q <= 1'b0;
        look_hit_q <= 1'b0;
        route_hit_q <= 1'b0;
        look_index_q <= '0;
        look_remaining_q <= '0;
        look_lower_addr_q <= '0;
        look_dws_q <= '0;
        look_tlps_q <= '0;
      end else begin
        looked_q <= cpl_head_valid[source] && cpl_sop[source] && !cpl_pop[source];
        look_hit_q <= cpl_route_hit[source] && lookup_hit[cpl_route[source]][source];
        route_hit_q <= cpl_route_hit[source];
        look_index_q <= lookup_index[cpl_route[source]][source];
        look_remaining_q <= lookup_remaining[cpl_route[source]][source];
        look_lower_addr_q <= lookup_lower_addr[cpl_route[source]][source];
        look_dws_q <= lookup_dws[cpl_route[source]][source];
        look_tlps_q <= lookup_tlps[cpl_route[source]][source];
      end
    end

    assign still_waiting = waiting[cpl_route_q[source]][look_index_q];

    // Checks against the registered entry
    assign byte_count = {cpl_hdr[43:32] == '0, cpl_hdr[43:32]};
    assign lower_addr = cpl_hdr[70:64];
    assign dws = header_dws(cpl_hdr);
    assign with_data = cpl_hdr[30];
    assign success = cpl_hdr[47:45] == CPL_SC;
    assign payload = cpl_head[source].payload;
    assign final_cpl = !success || payload >= look_remaining_q;
    assign used_dws = with_data ? CplDwBits'(dws) : '0;

    assign cpl_check_ok[source] = looked_q && route_hit_q && look_hit_q && still_waiting &&
        byte_count == look_remaining_q &&
        (!success || lower_addr == look_lower_addr_q) && with_data == success &&
        (!success || !final_cpl || payload - look_remaining_q < ByteCountBits'(4)) &&
        used_dws <= look_dws_q &&
        look_tlps_q >= (final_cpl ? CplTlpBits'(1) : CplTlpBits'(2));

    assign source_done[source] = final_cpl;
    assign source_remaining[source] = final_cpl ? '0 : look_remaining_q - payload;
    assign source_lower_addr[source] = lower_addr + payload[6:0];
    assign source_dws[source] = look_dws_q - used_dws;
    assign source_tlps[source] = look_tlps_q - 1'b1;
    assign source_index[source] = look_index_q;

    // A first beat waits at the head for its lookup, unless it is dropped anyway. Containment
    // fences it as it fences a posted write.
    assign cpl_decided = !cpl_sop[source] || looked_q || cpl_head_bad[source] ||
        contained_i[source];
    assign cpl_refused[source] = cpl_sop[source] ?
        (cpl_head_bad[source] || !cpl_check_ok[source]) : cpl_drop_q[source];
    assign cpl_fenced[source] = cpl_sop[source] &&
        (contained_i[source] || contained_i[cpl_route_q[source]]);
    assign cpl_drop[source] = cpl_refused[source] || cpl_fenced[source];

    always_comb begin
      cpl_pop[source] = cpl_head_valid[source] && cpl_decided && cpl_drop[source];
      for (int unsigned egress = 0; egress < Ports; egress++) begin
        cpl_pop[source] = cpl_pop[source] || cpl_accept[egress][source];
      end
    end

    assign unexpected_hdr_o[source] = cpl_hdr;
    assign unexpected_cpl_o[source] = cpl_pop[source] && cpl_sop[source] &&
        cpl_drop[source] && !cpl_head_bad[source] && !contained_i[source] &&
        !(route_hit_q && contained_i[cpl_route_q[source]]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cpl_drop_q[source]  <= 1'b0;
        cpl_route_q[source] <= '0;
      end else begin
        if (cpl_pop[source] && cpl_sop[source]) begin
          cpl_drop_q[source] <= cpl_drop[source];
        end
        if (cpl_head_valid[source] && cpl_sop[source]) begin
          cpl_route_q[source] <= cpl_route[source];
        end
      end
    end

`ifndef SYNTHESIS
    tcl_tlp_hdr_t looked_hdr_q;

    always_ff @(posedge clk_i) begin
      looked_hdr_q <= cpl_hdr;
    end

    lookup_of_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        looked_q |-> cpl_head_valid[source] && cpl_sop[source] &&
        cpl_hdr == looked_hdr_q);
`endif
  end

  // Egress ports: weighted round-robin over the other ports, per class
  for (genvar egress = 0; egress < Ports; egress++) begin : gen_egress
    logic [             Ports-1:0]                       posted_request;
    logic [             Ports-1:0]                       posted_grant;
    logic [          PortBits-1:0]                       posted_index;
    logic [             Ports-1:0]                       np_request;
    logic [             Ports-1:0]                       np_grant;
    logic [          PortBits-1:0]                       np_index;
    logic [        CplSources-1:0]                       cpl_request;
    logic [        CplSources-1:0]                       cpl_grant;
    logic [$clog2(CplSources)-1:0]                       cpl_index;
    logic [        CplSources-1:0][SourceWeightBits-1:0] cpl_weight;
    logic                                                cpl_from_answer;
    logic                                                cpl_lock;
    logic                                                posted_valid;
    logic                                                posted_fence;
    logic                                                cpl_valid;
    logic                                                cpl_fence;

    always_comb begin
      for (int unsigned source = 0; source < Ports; source++) begin
        posted_request[source] = posted_head_valid[source] && !posted_refused[source] &&
            32'(posted_head_target[source]) == egress;
        np_request[source] = np_head_valid[source] && np_forward[source] &&
            32'(np_head[source].target) == egress;
        cpl_request[source] = cpl_head_valid[source] && !cpl_refused[source] &&
            32'(cpl_route_q[source]) == egress;
        cpl_weight[source] = weight[egress][source];
      end
      cpl_request[Ports] = answer_valid[egress];
      cpl_weight[Ports]  = SourceWeightBits'(1);
    end

    // A fenced winner is neither offered nor taken, and its source drops it
    tcl_wrr_arb #(
        .Requesters(Ports),
        .WeightBits(SourceWeightBits)
    ) u_posted_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (posted_request),
        .weight_i(weight[egress]),
        .lock_i  (!posted_eop[posted_index]),
        .ready_i (peer_posted_ready_i[egress] && !posted_fence),
        .valid_o (posted_valid),
        .grant_o (posted_grant),
        .index_o (posted_index)
    );

    assign posted_fence = posted_fenced[posted_index];
    assign peer_posted_valid_o[egress] = posted_valid && !posted_fence;
    assign peer_posted_o[egress] = posted_beat[posted_index];

    tcl_wrr_arb #(
        .Requesters(Ports),
        .WeightBits(SourceWeightBits)
    ) u_np_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (np_request),
        .weight_i(weight[egress]),
        .lock_i  (1'b0),
        .ready_i (peer_np_ready_i[egress]),
        .valid_o (peer_np_valid_o[egress]),
        .grant_o (np_grant),
        .index_o (np_index)
    );

    assign peer_np_o[egress] = np_head[np_index].beat;

    tcl_wrr_arb #(
        .Requesters(CplSources),
        .WeightBits(SourceWeightBits)
    ) u_cpl_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (cpl_request),
        .weight_i(cpl_weight),
        .lock_i  (cpl_lock),
        .ready_i (peer_cpl_ready_i[egress] && !cpl_fence),
        .valid_o (cpl_valid),
        .grant_o (cpl_grant),
        .index_o (cpl_index)
    );

    assign cpl_from_answer = 32'(cpl_index) == Ports;
    assign cpl_fence = !cpl_from_answer && cpl_fenced[PortBits'(cpl_index)];
    assign peer_cpl_valid_o[egress] = cpl_valid && !cpl_fence;
    assign peer_cpl_o[egress] = cpl_from_answer ? answer[egress] : cpl_beat[PortBits'(cpl_index)];
    assign cpl_lock = cpl_from_answer ? !answer[egress].eop : !cpl_eop[PortBits'(cpl_index)];
    assign answer_ready[egress] = cpl_grant[Ports] && peer_cpl_ready_i[egress];

    for (genvar source = 0; source < Ports; source++) begin : gen_accept
      assign posted_accept[egress][source] = posted_grant[source] &&
          peer_posted_ready_i[egress] && !posted_fenced[source];
      assign np_accept[egress][source] = np_grant[source] && peer_np_ready_i[egress];
      assign cpl_accept[egress][source] = cpl_grant[source] && peer_cpl_ready_i[egress] &&
          !cpl_fenced[source];
    end

    // A forwarded completion updates its entry at its first beat
    logic [PortBits-1:0] cpl_source;

    assign cpl_source = PortBits'(cpl_index);
    assign update_valid[egress] = peer_cpl_valid_o[egress] && peer_cpl_ready_i[egress] &&
        !cpl_from_answer && peer_cpl_o[egress].sop;
    assign update_index[egress] = source_index[cpl_source];
    assign update_done[egress] = source_done[cpl_source];
    assign update_remaining[egress] = source_remaining[cpl_source];
    assign update_lower_addr[egress] = source_lower_addr[cpl_source];
    assign update_dws[egress] = source_dws[cpl_source];
    assign update_tlps[egress] = source_tlps[cpl_source];
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < Ports; port++) begin : gen_assert
    peer_np_one_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        peer_np_valid_o[port] |-> peer_np_o[port].sop && peer_np_o[port].eop);

    np_input_one_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        np_valid_i[port] |-> np_i[port].sop && np_i[port].eop);

    retire_at_first_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        posted_retire_o[port] |-> posted_pop[port] && posted_sop[port]);

    answer_taken_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer_ready[port] |-> answer[port].sop && answer[port].eop);

    no_posted_start_when_contained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        peer_posted_valid_o[port] && peer_posted_o[port].sop |->
        !contained_i[port] && !contained_i[gen_egress[port].posted_index]);

    no_cpl_start_when_contained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        peer_cpl_valid_o[port] && peer_cpl_o[port].sop && !gen_egress[port].cpl_from_answer |->
        !contained_i[port] && !contained_i[PortBits'(gen_egress[port].cpl_index)]);

  end
`endif

endmodule
