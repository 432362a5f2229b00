// Cover points of the device read completer
module tcl_cover_completer (
    input logic clk_i,
    input logic rst_ni,
    input logic chunk_end,
    input logic zero_answer
);

  dma_mps_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chunk_end);

  dma_zero_length_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zero_answer);

endmodule

bind tcl_ib_completer tcl_cover_completer u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .chunk_end  (beat_valid_q && beat_chunk_end && !beat_final),
    .zero_answer(answer_push && record.zero)
);
