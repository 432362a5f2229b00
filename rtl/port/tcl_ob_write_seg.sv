// Write TLP segmenter
//
// Buffered rows are cut into MWr TLPs by their strobes. The first stage marks, for every DW of
// a row, whether it starts or ends a TLP, which needs the first DW of the following row when
// the run goes on. The second stage walks those marks and emits one TLP per cycle, so a row
// with full strobes passes in one cycle. The third builds the header and holds back the newest
// TLP until the next one or the end of its burst shows whether it carries seq_last. Every
// descriptor also says how many rows may be freed once it has been read.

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
  logic current_valid_q;
  row_t current_q;
  ptr_t current_ptr_q;
  logic join_in_q;
  logic mark_go;
  logic mark_ready;

  lanes_t nonzero;
  lanes_t top;
  lanes_t bottom;
  logic [Lanes:0] joined;
  lanes_t pair;
  lanes_t link;
  lanes_t starts;
  lanes_t ends;

  always_comb begin
    for (int unsigned dw = 0; dw < Lanes; dw++) begin
      nonzero[dw] = current_q.strb[4*dw+:4] != '0;
      top[dw] = reaches_top(current_q.strb[4*dw+:4]);
      bottom[dw] = starts_bottom(current_q.strb[4*dw+:4]);
    end
  end

  // joined[k] links DW k-1 to DW k; joined[Lanes] links to the next row's DW 0
  always_comb begin
    joined[0] = join_in_q;
    for (int unsigned dw = 1; dw < Lanes; dw++) joined[dw] = top[dw-1] && bottom[dw];
    joined[Lanes] = current_q.link_next && top[Lanes-1] && starts_bottom(row_i.strb[3:0]);
  end

  // Two lone DWs of one QW make a two-DW TLP with any byte enables
  always_comb begin
    pair = '0;
    for (int unsigned dw = 0; dw < Lanes; dw += 2) begin
      pair[dw] = nonzero[dw] && nonzero[dw+1] && !joined[dw] && !joined[dw+1] && !joined[dw+2];
    end
    for (int unsigned dw = 0; dw < Lanes; dw++) link[dw] = joined[dw+1] || pair[dw];
    starts[0] = nonzero[0] && !join_in_q;
    for (int unsigned dw = 1; dw < Lanes; dw++) starts[dw] = nonzero[dw] && !link[dw-1];
    ends = nonzero & ~link;
  end

  assign mark_go = current_valid_q && (!current_q.link_next || row_valid_i) && mark_ready;
  assign row_ready_o = !current_valid_q || mark_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_ptr_q <= '0;
      join_in_q <= 1'b0;
    end else begin
      if (row_ready_o) current_valid_q <= row_valid_i;
      if (mark_go) current_ptr_q <= current_ptr_q + 1'b1;
      if (mark_go) join_in_q <= joined[Lanes];
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_ready_o && row_valid_i) current_q <= row_i;
  end

  // Stage 2: one TLP end per cycle
  logic                         walk_valid_q;
  lanes_t                       starts_q;
  lanes_t                       ends_q;
  lanes_t                       remain_q;
  logic   [Cfg.data_bits/8-1:0] walk_strb_q;
  logic   [    RowAddrBits-1:0] walk_row_q;
  ptr_t                         walk_ptr_q;
  logic                         walk_last_q;

  logic                         open_q;
  ptr_t                         open_ptr_q;
  lane_t                        open_lane_q;
  logic   [    RowAddrBits-1:0] open_row_q;
  logic   [                3:0] open_be_q;
  ptr_t                         free_base_q;

  lanes_t                       end_mask;
  lanes_t                       start_mask;
  lanes_t                       through_end;
  lanes_t                       remain_next;
  lanes_t                       later_starts;
  logic                         has_end;
  logic                         row_done;
  lane_t                        end_lane;
  lane_t                        start_lane;
  lane_t                        later_lane;
  logic                         later_start;
  logic                         walk_go;
  logic                         emit_ready;

  assign end_mask = ends_q & remain_q;
  assign start_mask = starts_q & remain_q;
  assign has_end = end_mask != '0;
  assign through_end = end_mask ^ (end_mask - 1'b1);
  assign remain_next = remain_q & ~through_end;
  assign later_starts = starts_q & remain_next;
  assign row_done = !has_end || (ends_q & remain_next) == '0;

  // Lane indices are don't-care when their mask is empty
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_lzc #(
      .Bits    (Lanes),
      .Trailing(1'b1)
  ) u_end_lane (
      .in_i   (end_mask),
      .count_o(end_lane),
      .empty_o()
  );

  tcl_lzc #(
      .Bits    (Lanes),
      .Trailing(1'b1)
  ) u_start_lane (
      .in_i   (start_mask),
      .count_o(start_lane),
      .empty_o()
  );

  tcl_lzc #(
      .Bits    (Lanes),
      .Trailing(1'b1)
  ) u_later_lane (
      .in_i   (later_starts),
      .count_o(later_lane),
      .empty_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign later_start = later_starts != '0;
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
      starts_q <= starts;
      ends_q <= ends;
      remain_q <= '1;
      walk_strb_q <= current_q.strb;
      walk_row_q <= current_q.row;
      walk_ptr_q <= current_ptr_q;
      walk_last_q <= current_q.burst_last;
    end else if (walk_go) begin
      remain_q <= remain_next;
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
        open_q <= row_done && later_start;
        open_lane_q <= later_lane;
        open_be_q <= walk_strb_q[4*later_lane+:4];
      end else if (!open_q && start_mask != '0) begin
        open_q <= 1'b1;
        open_lane_q <= start_lane;
        open_be_q <= walk_strb_q[4*start_lane+:4];
      end
      if ((has_end && row_done && later_start) || (!has_end && !open_q)) begin
        open_ptr_q <= walk_ptr_q;
        open_row_q <= walk_row_q;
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
  logic   found_from_open;

  assign found_from_open = open_q;

  always_comb begin
    found.has_tlp = has_end;
    found.burst_end = row_done && walk_last_q;
    found.start_ptr = found_from_open ? open_ptr_q : walk_ptr_q;
    found.end_ptr = walk_ptr_q;
    found.start_lane = found_from_open ? open_lane_q : start_lane;
    found.end_lane = end_lane;
    found.start_row = found_from_open ? open_row_q : walk_row_q;
    found.first_be = found_from_open ? open_be_q : walk_strb_q[4*start_lane+:4];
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
      mark_go && !current_q.link_next |-> !joined[Lanes]);
`endif

endmodule
