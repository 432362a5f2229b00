// Cover points of the write segmenter: strobe holes between rows
module tcl_cover_write_seg (
    input logic clk_i,
    input logic rst_ni,
    input logic mark_go,
    input logic link_next,
    input logic join_out
);

  hole_at_row_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mark_go && link_next && !join_out);

  run_across_rows :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mark_go && link_next && join_out);

endmodule

bind tcl_ob_write_seg tcl_cover_write_seg u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .mark_go  (mark_go),
    .link_next(current_q.link_next),
    .join_out (join_out)
);
