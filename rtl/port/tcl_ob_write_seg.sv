// Write TLP segmenter
//
// Buffered rows are cut into MWr TLPs, one per run of strobed bytes, where runs that end inside
// one QW share an MWr. The first stage tabulates, for an MWr starting at each byte of a row,
// where it ends and where the next run starts, and the second walks the row with those tables
// at one MWr per cycle. The third builds the header and holds the newest TLP back until the
// next one or the end of its burst shows whether it carries seq_last.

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
  localparam int unsigned RowBytes = Cfg.data_bits / 8;
  localparam int unsigned ByteBits = $clog2(RowBytes);
  localparam int unsigned RowShift = $clog2(RowBytes);
  localparam int unsigned RowAddrBits = AddrBits - RowShift;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [LaneBits-1:0] lane_t;
  typedef logic [RowBytes-1:0] bytes_t;
  typedef logic [ByteBits-1:0] byte_t;

  // A byte position and whether there is one
  typedef struct packed {
    logic  found;
    byte_t index;
  } spot_t;

  // Stage 1: current row, with the FIFO head as the row after it
  logic   current_valid_q;
  row_t   current_q;
  ptr_t   current_ptr_q;
  logic   join_in_q;
  logic   join_out;
  logic   mark_go;
  logic   mark_ready;

  bytes_t enabled;
  bytes_t starts;
  bytes_t ends;

  assign enabled  = current_q.strb;
  assign join_out = current_q.link_next && enabled[RowBytes-1] && row_i.strb[0];

  // Runs of enabled bytes; a run goes on into the next row when the run continues there
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < RowBytes; byte_index++) begin
      if (byte_index == 0) starts[byte_index] = enabled[0] && !join_in_q;
      else starts[byte_index] = enabled[byte_index] && !enabled[byte_index-1];
      if (byte_index == RowBytes - 1) ends[byte_index] = enabled[byte_index] && !join_out;
      else ends[byte_index] = enabled[byte_index] && !enabled[byte_index+1];
    end
  end

  // Nearest start and end at or after each byte, by doubling scans
  spot_t [RowBytes-1:0] start_from;
  spot_t [RowBytes-1:0] end_from;

  always_comb begin
    spot_t [RowBytes-1:0] start_scan;
    spot_t [RowBytes-1:0] end_scan;
    for (int unsigned byte_index = 0; byte_index < RowBytes; byte_index++) begin
      start_scan[byte_index] = '{found: starts[byte_index], index: byte_t'(byte_index)};
      end_scan[byte_index]   = '{found: ends[byte_index], index: byte_t'(byte_index)};
    end
    for (int unsigned step = 1; step < RowBytes; step *= 2) begin
      for (int unsigned byte_index = 0; byte_index + step < RowBytes; byte_index++) begin
        if (!start_scan[byte_index].found) start_scan[byte_index] = start_scan[byte_index+step];
        if (!end_scan[byte_index].found) end_scan[byte_index] = end_scan[byte_index+step];
      end
    end
    start_from = start_scan;
    end_from   = end_scan;
  end

  // For a run starting at each byte: the last byte of its MWr, and the next run after a byte.
  // A run that ends inside the QW where it starts takes every later run ending in that QW.
  byte_t  [RowBytes-1:0] tlp_end;
  bytes_t                tlp_runs;
  spot_t  [RowBytes-1:0] start_after;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < RowBytes; byte_index++) begin
      byte_t qw_top;
      byte_t last_in_qw;
      qw_top = byte_t'(byte_index | 7);
      last_in_qw = end_from[byte_index].index;
      for (int unsigned offset = 0; offset < 8; offset++) begin
        if ((byte_index & ~7) + offset >= byte_index && ends[(byte_index&~7)+offset]) begin
          last_in_qw = byte_t'((byte_index & ~7) + offset);
        end
      end
      tlp_runs[byte_index] = !end_from[byte_index].found;
      if (end_from[byte_index].index <= qw_top) tlp_end[byte_index] = last_in_qw;
      else tlp_end[byte_index] = end_from[byte_index].index;
      if (byte_index + 1 < RowBytes) start_after[byte_index] = start_from[byte_index+1];
      else start_after[byte_index] = '0;
    end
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
      if (mark_go) join_in_q <= join_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_ready_o && row_valid_i) current_q <= row_i;
  end

  // Stage 2: one MWr per cycle from the tables
  logic                     walk_valid_q;
  byte_t  [   RowBytes-1:0] tlp_end_q;
  bytes_t                   tlp_runs_q;
  spot_t  [   RowBytes-1:0] start_after_q;
  spot_t                    first_end_q;
  spot_t                    next_q;
  bytes_t                   walk_strb_q;
  logic   [RowAddrBits-1:0] walk_row_q;
  ptr_t                     walk_ptr_q;
  logic                     walk_last_q;

  logic                     open_q;
  ptr_t                     open_ptr_q;
  lane_t                    open_lane_q;
  logic   [RowAddrBits-1:0] open_row_q;
  logic   [            3:0] open_be_q;
  ptr_t                     free_base_q;

  byte_t                    start_byte;
  byte_t                    end_byte;
  lane_t                    start_lane;
  lane_t                    end_lane;
  logic                     runs_on;
  logic                     has_end;
  spot_t                    next_after;
  logic                     row_done;
  logic                     walk_go;
  logic                     emit_ready;
  logic   [            3:0] start_mask;
  logic   [            3:0] end_mask;
  logic                     same_dw;

  assign start_byte = next_q.index;
  assign runs_on = open_q ? !first_end_q.found : tlp_runs_q[start_byte];
  assign end_byte = open_q ? first_end_q.index : tlp_end_q[start_byte];
  assign has_end = (open_q || next_q.found) && !runs_on;
  assign next_after = start_after_q[end_byte];
  assign row_done = !has_end || !next_after.found;
  assign walk_go = walk_valid_q && emit_ready;
  assign mark_ready = !walk_valid_q || (walk_go && row_done);

  assign start_lane = lane_t'(start_byte >> 2);
  assign end_lane = lane_t'(end_byte >> 2);
  assign same_dw = !open_q && start_lane == end_lane;
  assign start_mask = (4'b1111 << start_byte[1:0]) & (same_dw ? 4'b1111 >> (2'd3 - end_byte[1:0]) :
      4'b1111);
  assign end_mask = (4'b1111 >> (2'd3 - end_byte[1:0])) & (same_dw ? 4'b1111 << start_byte[1:0] :
      4'b1111);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else if (mark_ready) begin
      walk_valid_q <= mark_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mark_go) begin
      tlp_end_q <= tlp_end;
      tlp_runs_q <= tlp_runs;
      start_after_q <= start_after;
      first_end_q <= end_from[0];
      next_q <= start_from[0];
      walk_strb_q <= current_q.strb;
      walk_row_q <= current_q.row;
      walk_ptr_q <= current_ptr_q;
      walk_last_q <= current_q.burst_last;
    end else if (walk_go) begin
      next_q <= next_after;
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
      end else if (!open_q && next_q.found) begin
        open_q <= 1'b1;
        open_ptr_q <= walk_ptr_q;
        open_lane_q <= start_lane;
        open_row_q <= walk_row_q;
        open_be_q <= walk_strb_q[4*start_lane+:4] & start_mask;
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
    found.first_be = open_q ? open_be_q : walk_strb_q[4*start_lane+:4] & start_mask;
    found.last_be = walk_strb_q[4*end_lane+:4] & end_mask;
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
      mark_go && !current_q.link_next |-> !join_out);

  pair_with_hole :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      found_valid_q && found_q.has_tlp && dw_length == 10'd2 && !found_q.first_be[3]);

  dw_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      walk_go && has_end && !open_q &&
      (walk_strb_q[4*start_lane+:4] & ~(4'b1111 << start_byte[1:0])) != '0);

  tlp_across_rows :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      found_valid_q && found_q.has_tlp && row_span != '0);

  wide_address_tlp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) found_valid_q && found_q.has_tlp && wide);

  last_rows_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) found_take && closes_held);

  start_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_go && has_end && !open_q |-> end_byte >= start_byte);
`endif

endmodule
