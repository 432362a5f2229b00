// Write TLP reader
//
// Each descriptor's rows are read from the posted buffer one per cycle and shifted down so that
// the TLP's first DW lands in lane 0. A read is started only with room for its row in the
// output FIFO, because the RAM holds its read data for one cycle. Once the last row of a
// descriptor has been read, the rows it releases go back to the intake's row count.

module tcl_ob_write_read
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type desc_t = logic,
    parameter type posted_beat_t = logic,
    localparam int unsigned RowIndexBits = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  desc_valid_i,
    input  desc_t desc_i,
    output logic  desc_ready_o,

    output logic                     ram_re_o,
    output logic [ RowIndexBits-1:0] ram_raddr_o,
    input  logic [Cfg.data_bits-1:0] ram_rdata_i,

    output logic       release_valid_o,
    output logic [8:0] release_rows_o,

    output logic         posted_valid_o,
    output posted_beat_t posted_o,
    input  logic         posted_ready_i
);

  localparam int unsigned Lanes = Cfg.data_bits / 32;
  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned Depth = 4;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef logic [LaneBits-1:0] lane_t;

  typedef struct packed {
    tcl_tlp_hdr_t hdr;
    logic         seq_last;
  } side_t;

  typedef struct packed {
    logic  sop;
    logic  eop;
    lane_t first_lane;
    lane_t last_lane;
    side_t side;
  } row_side_t;

  typedef struct packed {
    logic [Cfg.data_bits-1:0] data;
    row_side_t                info;
  } row_beat_t;

  // Row reads
  logic                      started_q;
  logic      [          8:0] ptr_q;
  logic      [          8:0] row_ptr;
  logic                      last_row;
  logic                      credit;
  logic                      issue;
  logic                      read_q;
  row_side_t                 read_side_q;
  logic      [CountBits-1:0] fifo_count;

  assign row_ptr = started_q ? ptr_q : desc_i.start_ptr;
  assign last_row = row_ptr == desc_i.end_ptr;
  assign credit = CountBits'(fifo_count + CountBits'(read_q)) < CountBits'(Depth);
  assign issue = desc_valid_i && desc_i.has_tlp && credit;
  assign desc_ready_o = desc_valid_i && (!desc_i.has_tlp || (issue && last_row));

  assign ram_re_o = issue;
  assign ram_raddr_o = row_ptr[RowIndexBits-1:0];
  assign release_valid_o = desc_ready_o;
  assign release_rows_o = desc_i.release_rows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      ptr_q <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= issue;
      if (issue) begin
        started_q <= !last_row;
        ptr_q <= row_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_side_q.sop <= !started_q;
      read_side_q.eop <= last_row;
      read_side_q.first_lane <= desc_i.first_lane;
      read_side_q.last_lane <= desc_i.last_lane;
      read_side_q.side.hdr <= desc_i.hdr;
      read_side_q.side.seq_last <= desc_i.seq_last;
    end
  end

  // Rows in flight to the realigner
  row_beat_t pushed;
  row_beat_t head;
  logic      head_valid;
  logic      head_ready;
  logic      push_ready;

  always_comb begin
    pushed.data = ram_rdata_i;
    pushed.info = read_side_q;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T     (row_beat_t),
      .Depth (Depth),
      .UseRam(1'b0)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(read_q),
      .push_ready_o(push_ready),
      .push_data_i (pushed),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_ready),
      .pop_data_o  (head),
      .count_o     (fifo_count),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // First DW to lane 0
  logic                      out_valid;
  logic  [Cfg.data_bits-1:0] out_data;
  logic                      out_sop;
  logic                      out_eop;
  lane_t                     out_last_lane;
  side_t                     out_side;

  tcl_realign #(
      .DataBits(Cfg.data_bits),
      .SideT   (side_t)
  ) u_realign (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (head_valid),
      .in_ready_o     (head_ready),
      .in_data_i      (head.data),
      .in_sop_i       (head.info.sop),
      .in_eop_i       (head.info.eop),
      .in_first_lane_i(head.info.first_lane),
      .in_last_lane_i (head.info.last_lane),
      .target_lane_i  ('0),
      .in_side_i      (head.info.side),
      .out_valid_o    (out_valid),
      .out_ready_i    (posted_ready_i),
      .out_data_o     (out_data),
      .out_sop_o      (out_sop),
      .out_eop_o      (out_eop),
      .out_last_lane_o(out_last_lane),
      .out_side_o     (out_side)
  );

  // Bytes outside the byte enables go out as zero, because a DW can be shared with the
  // neighbouring MWr when a hole splits it
  logic [3:0] out_first_be;
  logic [3:0] out_last_be;
  logic [Cfg.data_bits-1:0] keep;

  // First BE and Last BE sit in the low byte of header DW 1
  assign out_first_be = out_side.hdr[35:32];
  assign out_last_be  = out_side.hdr[39:36];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [3:0] lane_keep;
      lane_keep = 4'b1111;
      if (out_sop && lane == 0) lane_keep = out_first_be;
      else if (out_eop && lane_t'(lane) == out_last_lane) lane_keep = out_last_be;
      for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
        keep[32*lane+8*byte_index+:8] = {8{lane_keep[byte_index]}};
      end
    end
  end

  always_comb begin
    posted_o = '0;
    posted_o.tlp.hdr = out_side.hdr;
    posted_o.tlp.data = out_data & keep;
    posted_o.tlp.sop = out_sop;
    posted_o.tlp.eop = out_eop;
    posted_o.tlp.dw_count = out_eop ? DwCountBits'(out_last_lane) + 1'b1 : DwCountBits'(Lanes);
    posted_o.seq_last = out_side.seq_last;
  end

  assign posted_valid_o = out_valid;

`ifndef SYNTHESIS
  row_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> push_ready);

  desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && !desc_ready_o |=> desc_valid_i && $stable(
      desc_i
  ));

  posted_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      posted_valid_o && !posted_ready_i |=> posted_valid_o && $stable(
      posted_o
  ));

  rows_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && desc_i.has_tlp && !started_q |->
      9'(desc_i.end_ptr - desc_i.start_ptr) <= 9'(512 / (Cfg.data_bits / 8)));
`endif

endmodule
