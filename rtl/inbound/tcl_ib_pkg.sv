// Inbound path helpers: window comparison and request header fields

package tcl_ib_pkg;

  import tcl_pkg::*;

  // Window comparison in two 32-bit halves, combined a stage later
  typedef struct packed {
    logic base_hi_above;
    logic base_hi_equal;
    logic base_lo_at_or_above;
    logic limit_hi_below;
    logic limit_hi_equal;
    logic limit_lo_at_or_below;
  } tcl_window_flags_t;

  function automatic tcl_window_flags_t tcl_window_flags(input logic [AddrBits-1:0] addr,
                                                         input logic [AddrBits-1:0] base,
                                                         input logic [AddrBits-1:0] limit);
    tcl_window_flags_t flags;
    flags.base_hi_above = addr[63:32] > base[63:32];
    flags.base_hi_equal = addr[63:32] == base[63:32];
    flags.base_lo_at_or_above = addr[31:0] >= base[31:0];
    flags.limit_hi_below = addr[63:32] < limit[63:32];
    flags.limit_hi_equal = addr[63:32] == limit[63:32];
    flags.limit_lo_at_or_below = addr[31:0] <= limit[31:0];
    return flags;
  endfunction

  function automatic logic tcl_window_hit(input tcl_window_flags_t flags);
    return (flags.base_hi_above || (flags.base_hi_equal && flags.base_lo_at_or_above)) &&
        (flags.limit_hi_below || (flags.limit_hi_equal && flags.limit_lo_at_or_below));
  endfunction

  // Header fields, each function reading only its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrBits-1:0] tcl_request_addr(input tcl_tlp_hdr_t hdr);
    if (hdr[29]) return {hdr[95:64], hdr[127:98], 2'b00};
    return {32'h0, hdr[95:66], 2'b00};
  endfunction

  function automatic logic [10:0] tcl_request_dws(input tcl_tlp_hdr_t hdr);
    return {hdr[9:0] == '0, hdr[9:0]};
  endfunction

  function automatic logic [FcDataBits-1:0] tcl_request_credits(input tcl_tlp_hdr_t hdr);
    if (!hdr[30]) return '0;
    return FcDataBits'((tcl_request_dws(hdr) + 11'd3) >> 2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI length of a burst covering dws DWs from DW lane first_lane of a bus of 2^lane_bits DWs
  function automatic logic [7:0] tcl_burst_len(input logic [9:0] first_lane, input logic [10:0] dws,
                                               input int unsigned lane_bits);
    return 8'(({1'b0, first_lane} + dws - 11'd1) >> lane_bits);
  endfunction

endpackage
