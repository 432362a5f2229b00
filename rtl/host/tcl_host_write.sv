// Host write path behind the AW decoder
//
// The decoded AW at the head goes to its port once the per-ID target rule allows it and the
// port takes it, or is answered here, and leaves a route record that W beats follow in AW order.
// An ECAM write waits at the head until its one W beat is in front of the router, so its strobes
// are checked before the port sees it. B from each port lands in a slice of its own, and those
// slices and the local answers are merged round-robin.
module tcl_host_write
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type aw_t = logic,
    parameter type w_t = logic,
    parameter type b_t = logic,
    parameter type wr_req_t = logic,
    parameter type wr_data_t = logic,
    parameter type wr_resp_t = logic,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned TargetBits = $clog2(Cfg.ports + 1),
    localparam int unsigned StrbBits = Cfg.data_bits / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoded AW
    input  logic                           dec_valid_i,
    input  aw_t                            dec_aw_i,
    input  logic          [TargetBits-1:0] dec_target_i,
    input  tcl_req_kind_e                  dec_kind_i,
    input  logic          [           1:0] dec_resp_i,
    output logic                           dec_ready_o,

    // W from the input slice
    input  logic w_valid_i,
    input  w_t   w_i,
    output logic w_ready_o,

    // Merged B
    output logic b_valid_o,
    output b_t   b_o,
    input  logic b_ready_i,

    // Ports
    output logic     [Ports-1:0] wr_req_valid_o,
    output wr_req_t  [Ports-1:0] wr_req_o,
    input  logic     [Ports-1:0] wr_req_ready_i,
    output logic     [Ports-1:0] wr_data_valid_o,
    output wr_data_t [Ports-1:0] wr_data_o,
    input  logic     [Ports-1:0] wr_data_ready_i,
    input  logic     [Ports-1:0] wr_resp_valid_i,
    input  wr_resp_t [Ports-1:0] wr_resp_i,
    output logic     [Ports-1:0] wr_resp_ready_o,
    input  logic     [Ports-1:0] contained_i,

    // A write answered locally for a decode error, and whether one more may be reported
    output logic decode_error_o,
    input  logic decode_error_room_i
);

  localparam int unsigned PortBits = Ports > 1 ? $clog2(Ports) : 1;
  localparam int unsigned Targets = 2 * Ports + 1;
  localparam int unsigned RuleBits = $clog2(Targets);
  localparam logic [RuleBits-1:0] LocalRule = RuleBits'(2 * Ports);
  localparam logic [TargetBits-1:0] LocalTarget = TargetBits'(Ports);
  localparam int unsigned RouteDepth = 8;
  localparam int unsigned LocalDepth = 4;
  localparam int unsigned LocalCountBits = $clog2(LocalDepth + 1);
  localparam int unsigned LaneBits = $clog2(StrbBits);
  localparam int unsigned Sources = Ports + 1;

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [PortBits-1:0] port_t;

  typedef struct packed {
    logic local_sink;
    port_t port;
    id_t id;
    logic [1:0] resp;
  } route_t;

  // Head decision
  logic                              is_port;
  port_t                             head_port;
  logic                              is_ecam;
  logic                              w_here;
  logic                              strobes_ok;
  logic                              decided;
  logic                              go_local;
  logic                              counted;
  logic   [                     1:0] local_resp;
  logic   [            RuleBits-1:0] rule_target;
  logic                              allow;
  logic                              route_empty;
  logic                              route_room;
  logic                              local_room;
  logic                              go;
  logic                              take;
  logic                              local_take;
  logic                              offered_q;
  logic   [      LocalCountBits-1:0] local_count_q;

  // Routing
  logic                              route_valid;
  route_t                            route;
  route_t                            route_in;
  logic                              route_pop;
  logic                              w_fire;
  logic   [$clog2(RouteDepth+1)-1:0] route_count;
  logic                              route_full;

  // Port B slices
  logic   [               Ports-1:0] port_b_valid;
  b_t     [               Ports-1:0] port_b;
  logic   [               Ports-1:0] port_b_ready;

  // Local answers and B merge
  logic                              local_b_valid;
  b_t                                local_b;
  b_t                                b_pick_local;
  logic                              local_b_room;
  logic   [      LocalCountBits-1:0] local_b_count;
  logic                              local_b_full;
  logic                              local_b_empty;
  logic                              local_b_pop;
  logic   [             Sources-1:0] b_request;
  logic                              b_pick_valid;
  logic   [             Sources-1:0] b_grant;
  logic   [     $clog2(Sources)-1:0] b_index;
  logic                              b_slot_ready;
  b_t                                b_pick;
  logic                              b_done;

  assign is_port = dec_target_i != LocalTarget;
  assign head_port = port_t'(dec_target_i);
  assign is_ecam = is_port && dec_kind_i != REQ_MEM;

  // The router is empty, so the next W beat belongs to the head
  assign w_here = route_empty && w_valid_i;

  // Strobes must stay inside the DW that the address names
  always_comb begin
    logic [StrbBits-1:0] lanes;
    lanes = StrbBits'(4'hF) << {dec_aw_i.addr[LaneBits-1:2], 2'b00};
    strobes_ok = (w_i.strb & ~lanes) == '0;
  end

  // An offered AW keeps its port, so a containment that starts meanwhile does not withdraw it
  always_comb begin
    decided = 1'b1;
    go_local = 1'b0;
    counted = 1'b0;
    local_resp = dec_resp_i;
    if (!is_port) begin
      go_local = 1'b1;
      counted  = 1'b1;
    end else if (is_ecam && !w_here) begin
      decided = 1'b0;
    end else if (is_ecam && !strobes_ok) begin
      go_local = 1'b1;
      counted = 1'b1;
      local_resp = AxiRespSlverr;
    end else if (contained_i[head_port] && !offered_q) begin
      go_local   = 1'b1;
      local_resp = AxiRespSlverr;
    end
  end

  always_comb begin
    if (go_local) begin
      rule_target = LocalRule;
    end else if (is_ecam) begin
      rule_target = RuleBits'(Ports) + RuleBits'(head_port);
    end else begin
      rule_target = RuleBits'(head_port);
    end
  end

  tcl_id_target #(
      .Cfg    (Cfg),
      .Targets(Targets)
  ) u_id_target (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .check_id_i    (dec_aw_i.id),
      .check_target_i(rule_target),
      .allow_o       (allow),
      .take_i        (take),
      .take_id_i     (dec_aw_i.id),
      .take_target_i (rule_target),
      .extra_take_i  (1'b0),
      .extra_id_i    ('0),
      .extra_target_i('0),
      .done_i        (b_done),
      .done_id_i     (b_o.id)
  );

  assign local_room = local_count_q != LocalCountBits'(LocalDepth)
      && (!counted || decode_error_room_i);
  assign go = dec_valid_i && decided && allow && route_room && (!go_local || local_room);
  assign take = go && (go_local || wr_req_ready_i[head_port]);
  assign local_take = take && go_local;
  assign dec_ready_o = take;
  assign decode_error_o = local_take && counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= go && !go_local && !take;
    end
  end

  // AW to the ports
  for (genvar port = 0; port < Ports; port++) begin : gen_port_req
    assign wr_req_valid_o[port] = go && !go_local && head_port == port_t'(port);
    always_comb begin
      wr_req_o[port].id    = dec_aw_i.id;
      wr_req_o[port].addr  = dec_aw_i.addr;
      wr_req_o[port].len   = dec_aw_i.len;
      wr_req_o[port].size  = dec_aw_i.size;
      wr_req_o[port].burst = dec_aw_i.burst;
      wr_req_o[port].kind  = dec_kind_i;
    end
  end

  // Route records in AW order
  always_comb begin
    route_in.local_sink = go_local;
    route_in.port = head_port;
    route_in.id = dec_aw_i.id;
    route_in.resp = local_resp;
  end

  tcl_fifo #(
      .T    (route_t),
      .Depth(RouteDepth)
  ) u_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(take),
      .push_ready_o(route_room),
      .push_data_i (route_in),
      .pop_valid_o (route_valid),
      .pop_ready_i (route_pop),
      .pop_data_o  (route),
      .count_o     (route_count),
      .full_o      (route_full),
      .empty_o     (route_empty)
  );

  // W beats follow their record
  assign w_ready_o = route_valid && (route.local_sink || wr_data_ready_i[route.port]);
  assign w_fire = w_valid_i && w_ready_o;
  assign route_pop = w_fire && w_i.last;

  for (genvar port = 0; port < Ports; port++) begin : gen_port_data
    assign wr_data_valid_o[port] = w_valid_i && route_valid && !route.local_sink
        && route.port == port_t'(port);
    always_comb begin
      wr_data_o[port].data = w_i.data;
      wr_data_o[port].strb = w_i.strb;
      wr_data_o[port].last = w_i.last;
    end
  end

  // Local B once the burst's last W beat is in
  always_comb begin
    local_b.id   = route.id;
    local_b.resp = route.resp;
  end

  tcl_fifo #(
      .T    (b_t),
      .Depth(LocalDepth)
  ) u_local_b (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(route_pop && route.local_sink),
      .push_ready_o(local_b_room),
      .push_data_i (local_b),
      .pop_valid_o (local_b_valid),
      .pop_ready_i (local_b_pop),
      .pop_data_o  (b_pick_local),
      .count_o     (local_b_count),
      .full_o      (local_b_full),
      .empty_o     (local_b_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_count_q <= '0;
    end else if (local_take && !local_b_pop) begin
      local_count_q <= local_count_q + 1'b1;
    end else if (!local_take && local_b_pop) begin
      local_count_q <= local_count_q - 1'b1;
    end
  end

  // Port B slices
  // The ready toward a port comes from its slice's flop, because a ready taken from the
  // arbiter's grant would run from the port's valid back to the port within one cycle.
  for (genvar port = 0; port < Ports; port++) begin : gen_port_b
    b_t port_b_in;

    assign port_b_in.id   = wr_resp_i[port].id;
    assign port_b_in.resp = wr_resp_i[port].resp;

    tcl_skid #(
        .T(b_t)
    ) u_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_resp_valid_i[port]),
        .in_ready_o (wr_resp_ready_o[port]),
        .in_data_i  (port_b_in),
        .out_valid_o(port_b_valid[port]),
        .out_ready_i(port_b_ready[port]),
        .out_data_o (port_b[port])
    );
  end

  // B merge
  assign b_request = {local_b_valid, port_b_valid};

  tcl_rr_arb #(
      .Requesters(Sources)
  ) u_b_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (b_request),
      .lock_i (1'b0),
      .ready_i(b_slot_ready),
      .valid_o(b_pick_valid),
      .grant_o(b_grant),
      .index_o(b_index)
  );

  always_comb begin
    b_pick = b_pick_local;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (b_grant[port]) begin
        b_pick = port_b[port];
      end
    end
  end

  assign port_b_ready = b_grant[Ports-1:0] & {Ports{b_slot_ready}};
  assign local_b_pop  = b_grant[Ports] && b_slot_ready;

  tcl_skid #(
      .T(b_t)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_pick_valid),
      .in_ready_o (b_slot_ready),
      .in_data_i  (b_pick),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o (b_o)
  );

  assign b_done = b_valid_o && b_ready_i;

  // Occupancy is tracked by the credit count, and a write AW never carries the flush bit
  logic unused_status;
  assign unused_status = ^{b_index, route_count, route_full, local_b_room, local_b_count,
                           local_b_full, local_b_empty, dec_aw_i.flush};

  // The rule needs only the ID of a B, so the port's ECAM flag is not used here
  logic [Ports-1:0] unused_ecam;
  for (genvar port = 0; port < Ports; port++) begin : gen_unused_ecam
    assign unused_ecam[port] = wr_resp_i[port].ecam;
  end

`ifndef SYNTHESIS
  // Port handshakes
  for (genvar port = 0; port < Ports; port++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_req_valid_o[port] && !wr_req_ready_i[port] |=> wr_req_valid_o[port] && $stable(
        wr_req_o[port]
    ))
    else $error("port write request changed while stalled");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_data_valid_o[port] && !wr_data_ready_i[port] |=> wr_data_valid_o[port] && $stable(
        wr_data_o[port]
    ))
    else $error("port write data changed while stalled");
  end

  // B from the ports, held while stalled
  for (genvar port = 0; port < Ports; port++) begin : gen_b_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_resp_valid_i[port] && !wr_resp_ready_o[port] |=> wr_resp_valid_i[port] && $stable(
        wr_resp_i[port]
    ))
    else $error("port B changed while stalled");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ))
  else $error("host B changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({local_take, wr_req_valid_o}))
  else $error("write offered to two targets");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      route_pop && route.local_sink |-> local_count_q != '0 && local_b_room)
  else $error("local write answered without a credit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_ecam && take && !go_local |-> dec_aw_i.len == '0 && w_here && strobes_ok)
  else $error("ECAM write handed on without its checked W beat");

  // W beats per burst as AWLEN says, counted against the routed records in simulation
  logic [8:0] w_beats_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
    end else if (w_fire) begin
      w_beats_q <= w_i.last ? '0 : w_beats_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_beats_q != 9'd256)
  else $error("host W burst without WLAST");
`endif

endmodule
