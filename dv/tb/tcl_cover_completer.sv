// Cover points of the device read completer
module tcl_cover_completer (
    input logic clk_i,
    input logic rst_ni,
    input logic plan_push,
    input logic plan_final,
    input logic direct_zero
);

  dma_mps_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) plan_push && !plan_final);

  dma_zero_length_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) direct_zero);

endmodule

bind tcl_ib_completer tcl_cover_completer u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .plan_push  (plan_push),
    .plan_final (plan_final),
    .direct_zero(start_direct && ready_chunk.zero)
);
