// Host AR address decode
//
// An accepted AR is registered, then decoded in two registered stages. The first compares the
// 32-bit halves of the address with every port's window bounds and the ECAM window, the second
// combines the halves and picks the target. Memory windows and bus ranges are searched from
// port 0 upwards and the first hit wins. The ECAM window is tested before the memory windows.
// The ports' containment flags are sampled with the AR and travel with it, so a read accepted
// while its port is contained is answered locally even when it leaves the pipeline after release.
module tcl_ar_decode
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type ar_t = logic,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned TargetBits = $clog2(Cfg.ports + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Host AR
    input  logic ar_valid_i,
    input  ar_t  ar_i,
    output logic ar_ready_o,

    // Room behind the decode stages for one more request, from a flop
    input logic room_i,

    // Ports that are flushing or contained
    input logic [Ports-1:0] contained_i,

    // Run-time windows
    input tcl_port_ctrl_t [   Ports-1:0] ctrl_i,
    input logic           [AddrBits-1:0] ecam_base_i,
    input logic                          ecam_enable_i,

    // Decoded request
    output logic                           dec_valid_o,
    output ar_t                            dec_ar_o,
    output logic          [TargetBits-1:0] dec_target_o,
    output tcl_req_kind_e                  dec_kind_o,
    output logic          [           1:0] dec_resp_o,
    output logic          [     Ports-1:0] dec_contained_o,
    input  logic                           dec_ready_i
);

  localparam int unsigned HalfBits = AddrBits / 2;
  localparam int unsigned EcamBits = 28;
  localparam int unsigned BusBits = 8;
  localparam logic [TargetBits-1:0] LocalTarget = TargetBits'(Ports);

  typedef logic [HalfBits-1:0] half_t;

  // Half-word compare results of one bound
  typedef struct packed {
    logic high_above;
    logic high_equal;
    logic low_pass;
  } half_cmp_t;

  typedef struct packed {
    half_cmp_t win0_base;
    half_cmp_t win0_limit;
    half_cmp_t win1_base;
    half_cmp_t win1_limit;
    logic      win0_enable;
    logic      win1_enable;
    logic      bus_claimed;
    logic      bus_secondary;
  } port_cmp_t;

  // Lower bound: address >= bound, upper bound: address <= bound
  function automatic half_cmp_t cmp_lower(input logic [AddrBits-1:0] addr,
                                          input logic [AddrBits-1:0] bound);
    half_cmp_t result;
    result.high_above = half_t'(addr >> HalfBits) > half_t'(bound >> HalfBits);
    result.high_equal = half_t'(addr >> HalfBits) == half_t'(bound >> HalfBits);
    result.low_pass   = half_t'(addr) >= half_t'(bound);
    return result;
  endfunction

  function automatic half_cmp_t cmp_upper(input logic [AddrBits-1:0] addr,
                                          input logic [AddrBits-1:0] bound);
    half_cmp_t result;
    result.high_above = half_t'(addr >> HalfBits) < half_t'(bound >> HalfBits);
    result.high_equal = half_t'(addr >> HalfBits) == half_t'(bound >> HalfBits);
    result.low_pass   = half_t'(addr) <= half_t'(bound);
    return result;
  endfunction

  function automatic logic cmp_pass(input half_cmp_t cmp);
    return cmp.high_above || (cmp.high_equal && cmp.low_pass);
  endfunction

  typedef struct packed {
    ar_t              ar;
    logic [Ports-1:0] contained;
  } accepted_t;

  logic                           active_q;

  accepted_t                      accepted;
  accepted_t                      in_slot;
  logic                           in_valid;
  ar_t                            in_ar;
  logic                           skid_ready;

  logic                           cmp_valid_q;
  ar_t                            cmp_ar_q;
  port_cmp_t     [     Ports-1:0] cmp_port_q;
  logic                           cmp_ecam_q;
  logic                           cmp_cfg_shape_q;
  logic          [     Ports-1:0] cmp_contained_q;
  logic                           cmp_ready;
  port_cmp_t     [     Ports-1:0] cmp_port_d;
  logic                           cmp_ecam_d;
  logic                           cmp_cfg_shape_d;

  logic                           dec_valid_q;
  ar_t                            dec_ar_q;
  logic          [TargetBits-1:0] dec_target_q;
  tcl_req_kind_e                  dec_kind_q;
  logic          [           1:0] dec_resp_q;
  logic          [     Ports-1:0] dec_contained_q;
  logic                           dec_ready;
  logic          [TargetBits-1:0] dec_target_d;
  tcl_req_kind_e                  dec_kind_d;
  logic          [           1:0] dec_resp_d;

  // Ready chain
  // AR ready stays low in reset and in the first cycle after it, as the reset rules ask.
  assign dec_ready  = !dec_valid_q || dec_ready_i;
  assign cmp_ready  = !cmp_valid_q || dec_ready;
  assign ar_ready_o = active_q && room_i && skid_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Input skid slice, so AR ready comes from a flop
  assign accepted.ar = ar_i;
  assign accepted.contained = contained_i;

  tcl_skid #(
      .T(accepted_t)
  ) u_input (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_valid_i && active_q && room_i),
      .in_ready_o (skid_ready),
      .in_data_i  (accepted),
      .out_valid_o(in_valid),
      .out_ready_i(cmp_ready),
      .out_data_o (in_slot)
  );

  assign in_ar = in_slot.ar;

  // Stage 1: half-word compares
  always_comb begin
    logic      [BusBits-1:0] bus;
    port_cmp_t               compare;
    bus = in_ar.addr[EcamBits-1-:BusBits];
    for (int unsigned port = 0; port < Ports; port++) begin
      compare.win0_base = cmp_lower(in_ar.addr, ctrl_i[port].window0_base);
      compare.win0_limit = cmp_upper(in_ar.addr, ctrl_i[port].window0_limit);
      compare.win1_base = cmp_lower(in_ar.addr, ctrl_i[port].window1_base);
      compare.win1_limit = cmp_upper(in_ar.addr, ctrl_i[port].window1_limit);
      compare.win0_enable = ctrl_i[port].window0_enable;
      compare.win1_enable = ctrl_i[port].window1_enable;
      // Bus 0 is our own, so a secondary bus of 0 claims nothing
      compare.bus_claimed = ctrl_i[port].secondary_bus != '0
          && bus >= ctrl_i[port].secondary_bus && bus <= ctrl_i[port].subordinate_bus;
      compare.bus_secondary = bus == ctrl_i[port].secondary_bus;
      // One write per element, as Verilator 5.052 --public-flat-rw blows up on 1-port field writes
      cmp_port_d[port] = compare;
    end
    cmp_ecam_d = ecam_enable_i
        && in_ar.addr[AddrBits-1:EcamBits] == ecam_base_i[AddrBits-1:EcamBits];
    cmp_cfg_shape_d = in_ar.len == '0 && in_ar.size <= 3'd2 && !in_ar.flush;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else if (cmp_ready) begin
      cmp_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmp_ready && in_valid) begin
      cmp_ar_q <= in_ar;
      cmp_port_q <= cmp_port_d;
      cmp_ecam_q <= cmp_ecam_d;
      cmp_cfg_shape_q <= cmp_cfg_shape_d;
      cmp_contained_q <= in_slot.contained;
    end
  end

  // Stage 2: target pick
  always_comb begin
    logic [     Ports-1:0] window_hit;
    logic [     Ports-1:0] bus_hit;
    logic                  window_found;
    logic                  bus_found;
    logic                  bus_secondary;
    logic [TargetBits-1:0] window_port;
    logic [TargetBits-1:0] bus_port;

    for (int unsigned port = 0; port < Ports; port++) begin
      window_hit[port] = (cmp_port_q[port].win0_enable && cmp_pass(cmp_port_q[port].win0_base) &&
                          cmp_pass(cmp_port_q[port].win0_limit)) ||
          (cmp_port_q[port].win1_enable && cmp_pass(cmp_port_q[port].win1_base) &&
           cmp_pass(cmp_port_q[port].win1_limit));
      bus_hit[port] = cmp_port_q[port].bus_claimed;
    end

    window_found = 1'b0;
    bus_found = 1'b0;
    bus_secondary = 1'b0;
    window_port = '0;
    bus_port = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (window_hit[port]) begin
        window_found = 1'b1;
        window_port  = TargetBits'(port);
      end
      if (bus_hit[port]) begin
        bus_found = 1'b1;
        bus_port = TargetBits'(port);
        bus_secondary = cmp_port_q[port].bus_secondary;
      end
    end

    dec_target_d = LocalTarget;
    dec_kind_d   = REQ_LOCAL;
    dec_resp_d   = AxiRespDecerr;
    if (cmp_ecam_q) begin
      if (!cmp_cfg_shape_q) begin
        dec_resp_d = AxiRespSlverr;
      end else if (bus_found) begin
        dec_target_d = bus_port;
        dec_kind_d   = bus_secondary ? REQ_CFG0 : REQ_CFG1;
        dec_resp_d   = AxiRespOkay;
      end
    end else if (window_found) begin
      dec_target_d = window_port;
      dec_kind_d   = REQ_MEM;
      dec_resp_d   = AxiRespOkay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else if (dec_ready) begin
      dec_valid_q <= cmp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_ready && cmp_valid_q) begin
      dec_ar_q <= cmp_ar_q;
      dec_target_q <= dec_target_d;
      dec_kind_q <= dec_kind_d;
      dec_resp_q <= dec_resp_d;
      dec_contained_q <= cmp_contained_q;
    end
  end

  // The ECAM window sits on a 256 MiB grid
  logic unused_ecam_low;
  assign unused_ecam_low = ^ecam_base_i[EcamBits-1:0];

  assign dec_valid_o = dec_valid_q;
  assign dec_ar_o = dec_ar_q;
  assign dec_target_o = dec_target_q;
  assign dec_kind_o = dec_kind_q;
  assign dec_resp_o = dec_resp_q;
  assign dec_contained_o = dec_contained_q;

`ifndef SYNTHESIS
  // Host AR handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(
      ar_i
  ))
  else $error("host AR changed while stalled");

  // Host AR rules the specification asks of the host
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i |-> 32'(ar_i.size) <= $clog2(
      Cfg.data_bits / 8
  ) && ar_i.burst != 2'b11)
  else $error("host AR with a size above the bus or a reserved burst type");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && ar_i.flush |-> ar_i.len == '0)
  else $error("host flush read with more than one beat");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && ar_i.burst == AxiBurstWrap |-> ar_i.len inside {8'd1, 8'd3, 8'd7, 8'd15}
      && (ar_i.addr & ((64'd1 << ar_i.size) - 64'd1)) == '0)
  else $error("host WRAP burst with an illegal length or an unaligned address");

  // Decoded output handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(
      dec_ar_o
  ) && $stable(
      dec_target_o
  ) && $stable(
      dec_kind_o
  ) && $stable(
      dec_resp_o
  ) && $stable(
      dec_contained_o
  ))
  else $error("decoded AR changed while stalled");

  if (2 ** TargetBits != Ports + 1) begin : gen_range_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_valid_o |-> dec_target_o <= LocalTarget)
    else $error("decoded target out of range");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_o |-> (dec_target_o == LocalTarget) == (dec_kind_o == REQ_LOCAL))
  else $error("local target and kind disagree");
`endif

endmodule
