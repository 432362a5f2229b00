// Write beat packer
//
// W beats of the burst at the head of the AW queue are merged into buffer rows. Consecutive
// beats in one data_bits-aligned row share it, and a row is written the cycle after its last
// beat with its masked strobes and whether the next row continues it. The last beat of a burst
// also queues its B, takes a posted number when any strobe was set, and returns unused rows.

module tcl_ob_write_pack
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type burst_t = logic,
    parameter type wr_data_t = logic,
    parameter type row_t = logic,
    parameter type cfg_wr_t = logic,
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned RowBytes = Cfg.data_bits / 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   burst_valid_i,
    input  burst_t burst_i,
    output logic   burst_pop_o,

    input  logic     wr_data_valid_i,
    input  wr_data_t wr_data_i,
    output logic     wr_data_ready_o,

    output logic                     row_valid_o,
    output logic [Cfg.data_bits-1:0] row_data_o,
    output row_t                     row_o,

    output logic              b_valid_o,
    output logic [IdBits-1:0] b_id_o,
    output logic              posted_take_o,

    output logic       surplus_valid_o,
    output logic [8:0] surplus_rows_o,

    output logic    cfg_valid_o,
    output cfg_wr_t cfg_o
);

  localparam int unsigned RowShift = $clog2(RowBytes);
  localparam int unsigned RowIndexBits = 12 - RowShift;
  localparam int unsigned LaneBits = $clog2(Cfg.data_bits / 32);

  typedef logic [RowBytes-1:0] strb_t;
  typedef logic [RowBytes-1:0][7:0] bytes_t;

  // Burst progress
  logic                           first_q;
  logic   [                 11:0] position_q;
  logic   [                  7:0] beat_q;
  logic   [                  8:0] spare_q;
  logic                           any_q;

  // Row being filled, and the row written this cycle
  logic                           fresh_q;
  bytes_t                         row_data_q;
  strb_t                          row_strb_q;
  logic   [AddrBits-RowShift-1:0] row_addr_q;
  logic                           row_link_q;
  logic                           row_last_q;
  logic                           row_valid_q;

  // Beat position and lanes
  logic                           accept;
  logic                           is_cfg;
  logic                           is_fixed;
  logic   [                 11:0] position;
  logic   [                  7:0] size_bytes;
  logic   [                 11:0] aligned;
  logic   [         RowShift-1:0] low_lane;
  logic   [           RowShift:0] high_lane;
  strb_t                          lane_mask;
  strb_t                          strb;
  logic   [                 11:0] step;
  logic   [                 11:0] next_position;
  logic                           last_beat;
  logic   [     RowIndexBits-1:0] row_here;
  logic   [     RowIndexBits-1:0] row_next;
  logic   [     RowIndexBits-1:0] row_after;
  logic                           mps_cut;
  logic                           wrapped;
  logic                           row_end;
  logic                           link;
  logic   [                  8:0] spare_next;
  logic                           any_next;

  assign accept = wr_data_valid_i && burst_valid_i;
  assign wr_data_ready_o = burst_valid_i;
  assign is_cfg = burst_i.kind != REQ_MEM;
  assign is_fixed = burst_i.burst == AxiBurstFixed;

  assign position = first_q ? burst_i.start : position_q;
  assign size_bytes = 8'd1 << burst_i.size;
  assign aligned = position & ~12'(size_bytes - 1'b1);
  assign low_lane = position[RowShift-1:0];
  assign high_lane = (RowShift + 1)'(aligned[RowShift-1:0]) + (RowShift + 1)'(size_bytes);
  assign lane_mask = ({RowBytes{1'b1}} << low_lane) & ~({RowBytes{1'b1}} << high_lane);
  assign strb = wr_data_i.strb & lane_mask;

  // Next beat address: WRAP keeps the bits above its wrap mask
  assign step = aligned + 12'(size_bytes);

  always_comb begin
    if (is_fixed) next_position = position;
    else if (burst_i.burst == AxiBurstWrap)
      next_position = (position & ~burst_i.wrap_mask) | (step & burst_i.wrap_mask);
    else next_position = step;
  end

  assign last_beat = (first_q ? 8'd0 : beat_q) == burst_i.len;
  assign row_here = position[11:RowShift];
  assign row_next = next_position[11:RowShift];
  assign row_after = row_here + 1'b1;
  assign mps_cut = (4'(row_here) & burst_i.mps_rows) == burst_i.mps_rows;
  assign wrapped = burst_i.burst == AxiBurstWrap && next_position < position;
  assign row_end = last_beat || is_fixed || wrapped || row_next != row_here;
  assign link = !last_beat && !is_fixed && row_next == row_after && !mps_cut;
  assign spare_next = (first_q ? 9'd0 : spare_q) + 9'(!row_end);
  assign any_next = (first_q ? 1'b0 : any_q) || |strb;

  assign burst_pop_o = accept && (last_beat || is_cfg);

  // Burst progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      position_q <= '0;
      beat_q <= '0;
      spare_q <= '0;
      any_q <= 1'b0;
    end else if (accept) begin
      first_q <= last_beat || is_cfg;
      position_q <= next_position;
      beat_q <= (first_q ? 8'd0 : beat_q) + 1'b1;
      spare_q <= spare_next;
      any_q <= any_next;
    end
  end

  // Row merge; bytes without a strobe are sent as zero
  bytes_t wr_bytes;

  assign wr_bytes = wr_data_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      row_valid_q <= 1'b0;
      row_strb_q <= '0;
      row_link_q <= 1'b0;
      row_last_q <= 1'b0;
    end else if (accept && !is_cfg) begin
      fresh_q <= row_end;
      row_valid_q <= row_end;
      row_strb_q <= (fresh_q ? '0 : row_strb_q) | strb;
      row_link_q <= link;
      row_last_q <= last_beat;
    end else begin
      row_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !is_cfg) begin
      row_addr_q <= {burst_i.page, row_here};
      for (int unsigned lane = 0; lane < RowBytes; lane++) begin
        if (strb[lane]) row_data_q[lane] <= wr_bytes[lane];
        else if (fresh_q) row_data_q[lane] <= '0;
      end
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_data_o  = row_data_q;

  always_comb begin
    row_o = '0;
    row_o.strb = row_strb_q;
    row_o.row = row_addr_q;
    row_o.link_next = row_link_q;
    row_o.burst_last = row_last_q;
  end

  // Burst end: B, posted number and unused rows
  logic              end_valid_q;
  logic [IdBits-1:0] end_id_q;
  logic              take_q;
  logic [       8:0] surplus_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      take_q <= 1'b0;
    end else begin
      end_valid_q <= accept && !is_cfg && last_beat;
      take_q <= accept && !is_cfg && last_beat && any_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !is_cfg && last_beat) begin
      end_id_q  <= burst_i.id;
      surplus_q <= spare_next;
    end
  end

  assign b_valid_o = end_valid_q;
  assign b_id_o = end_id_q;
  assign posted_take_o = take_q;
  assign surplus_valid_o = end_valid_q;
  assign surplus_rows_o = surplus_q;

  // Configuration write record
  logic                cfg_valid_q;
  logic [LaneBits-1:0] dw_lane;
  logic [        31:0] dw_data;
  logic [         3:0] dw_strb;

  assign dw_lane = position[RowShift-1:2];
  assign dw_data = wr_data_i.data[32*dw_lane+:32];
  assign dw_strb = strb[4*dw_lane+:4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cfg_valid_q <= 1'b0;
    else cfg_valid_q <= accept && is_cfg;
  end

  always_ff @(posedge clk_i) begin
    if (accept && is_cfg) begin
      cfg_o.id <= burst_i.id;
      cfg_o.addr <= {burst_i.page, position};
      cfg_o.kind <= burst_i.kind;
      cfg_o.first_be <= dw_strb;
      cfg_o.data <= dw_data;
    end
  end

  assign cfg_valid_o = cfg_valid_q;

`ifndef SYNTHESIS
  localparam int unsigned MaxSize = $clog2(RowBytes);

  data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_i && !wr_data_ready_o |=> wr_data_valid_i && $stable(
      wr_data_i
  ));

  last_matches_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> wr_data_i.last == (last_beat || is_cfg));

  size_fits_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_i |-> burst_i.size <= 3'(MaxSize));

  cfg_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_i && is_cfg |-> burst_i.len == '0);

  wrap_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && wrapped && !last_beat);

  incr_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !is_cfg && !last_beat && burst_i.burst == AxiBurstIncr |->
      next_position > position);
`endif

endmodule
