// Cover points of the write packer: MPS cuts at each MPS and bursts that end on a 4 KB page
module tcl_cover_write_pack #(
    parameter int unsigned RowBytes = 64
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       accept,
    input logic       is_cfg,
    input logic       is_fixed,
    input logic       last_beat,
    input logic       next_row,
    input logic       mps_cut,
    input logic [3:0] mps_rows,
    input logic       incr,
    input logic       page_end
);

  logic mps_split;

  assign mps_split = accept && !is_cfg && !is_fixed && !last_beat && next_row && mps_cut;

  mps_cut_128 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mps_split && mps_rows == 4'(128 / RowBytes - 1));

  mps_cut_256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mps_split && mps_rows == 4'(256 / RowBytes - 1));

  mps_cut_512 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      mps_split && mps_rows == 4'(512 / RowBytes - 1));

  burst_ends_at_page :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !is_cfg && incr && last_beat && page_end);

endmodule

bind tcl_ob_write_pack tcl_cover_write_pack #(
    .RowBytes(RowBytes)
) u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .accept   (accept),
    .is_cfg   (is_cfg),
    .is_fixed (is_fixed),
    .last_beat(last_beat),
    .next_row (row_next == row_after),
    .mps_cut  (mps_cut),
    .mps_rows (burst_i.mps_rows),
    .incr     (burst_i.burst == tcl_pkg::AxiBurstIncr),
    .page_end (step == '0)
);
