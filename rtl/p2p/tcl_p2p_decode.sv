// Peer window decode of one source port
//
// The request address is compared with both memory windows of every other port in two 32-bit
// halves, the flags are registered, and the next cycle combines them into the target port and
// whether the source may reach it. The lowest port wins if windows overlap.

module tcl_p2p_decode
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter int unsigned Source = 0,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned PortBits = Ports > 1 ? $clog2(Ports) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input tcl_port_ctrl_t [Ports-1:0] ctrl_i,
    input logic           [Ports-1:0] enable_i,

    input  logic [AddrBits-1:0] addr_i,
    output logic                hit_o,
    output logic                allowed_o,
    output logic [PortBits-1:0] target_o
);

  localparam int unsigned Windows = 2;
  localparam int unsigned HalfBits = AddrBits / 2;

  typedef struct packed {
    logic enable;
    logic base_high_above;
    logic base_high_equal;
    logic base_low_at_or_above;
    logic limit_high_below;
    logic limit_high_equal;
    logic limit_low_at_or_below;
  } flags_t;

  function automatic flags_t compare(input logic [AddrBits-1:0] addr,
                                     input logic [AddrBits-1:0] base,
                                     input logic [AddrBits-1:0] limit, input logic enable);
    flags_t flags;
    flags.enable = enable;
    flags.base_high_above = addr[AddrBits-1:HalfBits] > base[AddrBits-1:HalfBits];
    flags.base_high_equal = addr[AddrBits-1:HalfBits] == base[AddrBits-1:HalfBits];
    flags.base_low_at_or_above = addr[HalfBits-1:0] >= base[HalfBits-1:0];
    flags.limit_high_below = addr[AddrBits-1:HalfBits] < limit[AddrBits-1:HalfBits];
    flags.limit_high_equal = addr[AddrBits-1:HalfBits] == limit[AddrBits-1:HalfBits];
    flags.limit_low_at_or_below = addr[HalfBits-1:0] <= limit[HalfBits-1:0];
    return flags;
  endfunction

  function automatic logic inside_window(input flags_t flags);
    return flags.enable &&
        (flags.base_high_above || (flags.base_high_equal && flags.base_low_at_or_above)) &&
        (flags.limit_high_below || (flags.limit_high_equal && flags.limit_low_at_or_below));
  endfunction

  // Half compares
  flags_t [Ports-1:0][Windows-1:0] flags_q;
  logic   [Ports-1:0]              enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q  <= '0;
      enable_q <= '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        flags_q[port][0] <= compare(
            addr_i,
            ctrl_i[port].window0_base,
            ctrl_i[port].window0_limit,
            ctrl_i[port].window0_enable && port != Source
        );
        flags_q[port][1] <= compare(
            addr_i,
            ctrl_i[port].window1_base,
            ctrl_i[port].window1_limit,
            ctrl_i[port].window1_enable && port != Source
        );
        enable_q[port] <= enable_i[port] && port != Source;
      end
    end
  end

  // Target pick
  logic [Ports-1:0] in_window;
  logic             none;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      in_window[port] = inside_window(flags_q[port][0]) || inside_window(flags_q[port][1]);
    end
  end

  tcl_lzc #(
      .Bits    (Ports),
      .Trailing(1'b1)
  ) u_pick (
      .in_i   (in_window),
      .count_o(target_o),
      .empty_o(none)
  );

  assign hit_o = !none;
  assign allowed_o = !none && enable_q[target_o];

`ifndef SYNTHESIS
  never_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> 32'(target_o) != Source);
`endif

endmodule
