// Write TLP segmenter
//
// Buffered rows are cut into MWr TLPs, each as long as the byte-enable rules allow from the
// lowest address up. The first stage tabulates, for a TLP starting at each DW of a row, where
// it ends and where the next enabled DW is, and the second walks the row with those tables at
// one TLP per cycle. The third builds the header and holds the newest TLP back until the next
// one or the end of its burst shows whether it carries seq_last.

module tcl_ob_write_seg
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type row_t = logic,
    parameter type desc_t = logic,
    localparam int unsigned PtrBits = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [15:0] requester_id_i,

    input  logic row_valid_i,
    input  row_t row_i,
    output logic row_ready_o,

    output logic  desc_valid_o,
    output desc_t desc_o,
    input  logic  desc_ready_i
);

  localparam int unsigned Lanes = Cfg.data_bits / 32;
  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned RowShift = $clog2(Cfg.data_bits / 8);
  localparam int unsigned RowAddrBits = AddrBits - RowShift;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [Lanes-1:0] lanes_t;
  typedef logic [LaneBits-1:0] lane_t;

  // Byte-enable shapes of one DW
  function automatic logic reaches_top(input logic [3:0] be);
    return be inside {4'b1000, 4'b1100, 4'b1110, 4'b1111};
  endfunction

  function automatic logic starts_bottom(input logic [3:0] be);
    return be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};
  endfunction

  // Stage 1: current row, with the FIFO head as the row after it
  logic   current_valid_q;
  row_t   current_q;
  ptr_t   current_ptr_q;
  logic   mark_go;
  logic   mark_ready;

  lanes_t nonzero;
  lanes_t top;
  lanes_t bottom;
  lanes_t joins;

  always_comb begin
    for (int unsigned dw = 0; dw < Lanes; dw++) begin
      nonzero[dw] = current_q.strb[4*dw+:4] != '0;
      top[dw] = reaches_top(current_q.strb[4*dw+:4]);
      bottom[dw] = starts_bottom(current_q.strb[4*dw+:4]);
    end
  end

  // joins[k] links DW k to DW k+1; the last one looks at the next row's DW 0
  always_comb begin
    for (int unsigned dw = 0; dw + 1 < Lanes; dw++) joins[dw] = top[dw] && bottom[dw+1];
    joins[Lanes-1] = current_q.link_next && top[Lanes-1] && starts_bottom(row_i.strb[3:0]);
  end

  // For a TLP starting at each DW: where its chain ends, or that it runs into the next row. A
  // chain of one DW at an even DW takes the next DW as a QW-aligned pair.
  lanes_t chain_runs;
  lanes_t pair;
  lane_t  chain_end [Lanes];
  lane_t  tlp_end   [Lanes];
  lanes_t tlp_runs;
  lane_t  first_from[Lanes];
  lanes_t any_from;

  for (genvar dw = 0; dw < Lanes; dw++) begin : gen_from
    lanes_t stops;
    lanes_t enabled;

    assign stops = ~joins & ({Lanes{1'b1}} << dw);
    assign enabled = nonzero & ({Lanes{1'b1}} << dw);
    assign chain_runs[dw] = stops == '0;
    assign any_from[dw] = enabled != '0;

    /* verilator lint_off PINCONNECTEMPTY */
    tcl_lzc #(
        .Bits    (Lanes),
        .Trailing(1'b1)
    ) u_chain_end (
        .in_i   (stops),
        .count_o(chain_end[dw]),
        .empty_o()
    );

    tcl_lzc #(
        .Bits    (Lanes),
        .Trailing(1'b1)
    ) u_first_from (
        .in_i   (enabled),
        .count_o(first_from[dw]),
        .empty_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    if (dw % 2 == 0) begin : gen_pair
      assign pair[dw] = !joins[dw] && nonzero[dw+1];
    end else begin : gen_no_pair
      assign pair[dw] = 1'b0;
    end

    assign tlp_end[dw]  = pair[dw] ? lane_t'(dw + 1) : chain_end[dw];
    assign tlp_runs[dw] = chain_runs[dw] && !pair[dw];
  end

  assign mark_go = current_valid_q && (!current_q.link_next || row_valid_i) && mark_ready;
  assign row_ready_o = !current_valid_q || mark_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_ptr_q   <= '0;
    end else begin
      if (row_ready_o) current_valid_q <= row_valid_i;
      if (mark_go) current_ptr_q <= current_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_ready_o && row_valid_i) current_q <= row_i;
  end

  // Stage 2: one TLP per cycle, each as long as the byte-enable rules allow
  logic                         walk_valid_q;
  lane_t                        chain_end_q  [Lanes];
  lane_t                        tlp_end_q    [Lanes];
  lane_t                        first_from_q [Lanes];
  lanes_t                       tlp_runs_q;
  lanes_t                       any_from_q;
  logic                         row_runs_q;
  logic   [Cfg.data_bits/8-1:0] walk_strb_q;
  logic   [    RowAddrBits-1:0] walk_row_q;
  ptr_t                         walk_ptr_q;
  logic                         walk_last_q;
  lane_t                        position_q;

  logic                         open_q;
  ptr_t                         open_ptr_q;
  lane_t                        open_lane_q;
  logic   [    RowAddrBits-1:0] open_row_q;
  logic   [                3:0] open_be_q;
  ptr_t                         free_base_q;

  logic                         avail;
  lane_t                        start_lane;
  lane_t                        end_lane;
  logic                         runs_on;
  logic                         has_end;
  logic                         more_after;
  logic                         row_done;
  logic                         walk_go;
  logic                         emit_ready;

  assign avail = any_from_q[position_q];
  assign start_lane = first_from_q[position_q];
  assign runs_on = open_q ? row_runs_q : tlp_runs_q[start_lane];
  assign end_lane = open_q ? chain_end_q[0] : tlp_end_q[start_lane];
  assign has_end = (open_q || avail) && !runs_on;
  assign more_after = end_lane != lane_t'(Lanes - 1) && any_from_q[end_lane+1'b1];
  assign row_done = !has_end || !more_after;
  assign walk_go = walk_valid_q && emit_ready;
  assign mark_ready = !walk_valid_q || (walk_go && row_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else if (mark_ready) begin
      walk_valid_q <= mark_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mark_go) begin
      chain_end_q <= chain_end;
      tlp_end_q <= tlp_end;
      first_from_q <= first_from;
      tlp_runs_q <= tlp_runs;
      any_from_q <= any_from;
      row_runs_q <= chain_runs[0];
      walk_strb_q <= current_q.strb;
      walk_row_q <= current_q.row;
      walk_ptr_q <= current_ptr_q;
      walk_last_q <= current_q.burst_last;
      position_q <= '0;
    end else if (walk_go) begin
      position_q <= end_lane + 1'b1;
    end
  end

  // Open TLP and the first row not yet given to a descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_ptr_q <= '0;
      open_lane_q <= '0;
      open_row_q <= '0;
      open_be_q <= '0;
      free_base_q <= '0;
    end else if (walk_go) begin
      if (has_end) begin
        open_q <= 1'b0;
      end else if (!open_q && avail) begin
        open_q <= 1'b1;
        open_ptr_q <= walk_ptr_q;
        open_lane_q <= start_lane;
        open_row_q <= walk_row_q;
        open_be_q <= walk_strb_q[4*start_lane+:4];
      end
      if (row_done && walk_last_q) free_base_q <= walk_ptr_q + 1'b1;
      else if (has_end) free_base_q <= walk_ptr_q;
    end
  end

  // TLP found this cycle
  typedef struct packed {
    logic                   has_tlp;
    logic                   burst_end;
    ptr_t                   start_ptr;
    ptr_t                   end_ptr;
    lane_t                  start_lane;
    lane_t                  end_lane;
    logic [RowAddrBits-1:0] start_row;
    logic [3:0]             first_be;
    logic [3:0]             last_be;
    ptr_t                   release_rows;
    ptr_t                   end_release;
  } found_t;

  found_t found;

  always_comb begin
    found.has_tlp = has_end;
    found.burst_end = row_done && walk_last_q;
    found.start_ptr = open_q ? open_ptr_q : walk_ptr_q;
    found.end_ptr = walk_ptr_q;
    found.start_lane = open_q ? open_lane_q : start_lane;
    found.end_lane = end_lane;
    found.start_row = open_q ? open_row_q : walk_row_q;
    found.first_be = open_q ? open_be_q : walk_strb_q[4*start_lane+:4];
    found.last_be = walk_strb_q[4*end_lane+:4];
    found.release_rows = walk_ptr_q - free_base_q;
    found.end_release = has_end ? PtrBits'(1) : walk_ptr_q + 1'b1 - free_base_q;
  end

  // Stage 3: header and the held descriptor
  logic   found_valid_q;
  found_t found_q;
  logic   found_take;

  assign emit_ready = !found_valid_q || found_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_valid_q <= 1'b0;
    end else if (emit_ready) begin
      found_valid_q <= walk_go && (has_end || (row_done && walk_last_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_go) found_q <= found;
  end

  logic [AddrBits-1:0] address;
  logic [9:0] dw_length;
  logic wide;
  logic one_dw;
  tcl_hdr_dw0_t dw0;
  tcl_req_dw1_t dw1;
  tcl_tlp_hdr_t header;
  ptr_t row_span;

  assign row_span = found_q.end_ptr - found_q.start_ptr;
  assign dw_length = (10'(row_span) << LaneBits) + 10'(found_q.end_lane) -
      10'(found_q.start_lane) + 10'd1;
  assign address = {found_q.start_row, found_q.start_lane, 2'b00};
  assign wide = address[AddrBits-1:32] != '0;
  assign one_dw = dw_length == 10'd1;

  always_comb begin
    dw0 = '0;
    dw0.fmt = wide ? 3'b011 : 3'b010;
    dw0.length = dw_length;
    dw1 = '0;
    dw1.requester_id = requester_id_i;
    dw1.first_be = found_q.first_be;
    dw1.last_be = one_dw ? 4'b0000 : found_q.last_be;
    header = '0;
    header[31:0] = dw0;
    header[63:32] = dw1;
    if (wide) begin
      header[95:64]  = address[63:32];
      header[127:96] = address[31:0];
    end else begin
      header[95:64] = address[31:0];
    end
  end

  // The held descriptor leaves when the next one arrives or its burst ends
  logic  held_valid_q;
  logic  held_final_q;
  desc_t held_q;
  desc_t incoming;
  logic  push;
  desc_t push_desc;

  always_comb begin
    incoming = '0;
    incoming.has_tlp = found_q.has_tlp;
    incoming.start_ptr = found_q.start_ptr;
    incoming.end_ptr = found_q.end_ptr;
    incoming.first_lane = found_q.start_lane;
    incoming.last_lane = found_q.end_lane;
    incoming.hdr = header;
    incoming.seq_last = found_q.has_tlp && found_q.burst_end;
    incoming.release_rows = found_q.has_tlp ? found_q.release_rows : '0;
    if (found_q.burst_end) incoming.release_rows = incoming.release_rows + found_q.end_release;
  end

  // A burst end without a TLP closes the held TLP of that burst, if it has one
  logic closes_held;

  assign closes_held = held_valid_q && !held_final_q && !found_q.has_tlp;
  assign found_take  = found_valid_q && desc_ready_i;

  always_comb begin
    push_desc = held_q;
    push_desc.seq_last = held_q.has_tlp && (held_final_q || closes_held);
    if (closes_held) push_desc.release_rows = held_q.release_rows + found_q.end_release;
    push = held_valid_q && desc_ready_i && (found_valid_q || held_final_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_final_q <= 1'b0;
    end else if (found_take) begin
      held_valid_q <= !closes_held;
      held_final_q <= found_q.burst_end;
    end else if (push) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (found_take) held_q <= incoming;
  end

  assign desc_valid_o = push;
  assign desc_o = push_desc;

`ifndef SYNTHESIS
  push_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_o |-> desc_ready_i);

  tlp_within_mps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      found_valid_q && found_q.has_tlp |-> dw_length >= 10'd1 && dw_length <= 10'd128);

  release_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o |-> desc_o.release_rows <= PtrBits'(256));

  open_only_with_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_go && !current_q.link_next |-> !joins[Lanes-1]);

  open_row_continues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_go && open_q |-> position_q == '0);
`endif

endmodule
