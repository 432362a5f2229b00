// Cover points of the block reset under traffic
module tcl_cover_top (
    input logic clk_i,
    input logic rst_ni,
    input logic host_reads,
    input logic host_writes,
    input logic dma,
    input logic link
);

  // Traffic of the cycle before the reset was asserted
  logic [3:0] busy_q;
  logic       rst_q;

  always_ff @(posedge clk_i) begin
    busy_q <= {host_reads, host_writes, dma, link};
    rst_q  <= rst_ni;
  end

  reset_with_host_reads :
  cover property (@(posedge clk_i) rst_q && !rst_ni && busy_q[3]);

  reset_with_host_writes :
  cover property (@(posedge clk_i) rst_q && !rst_ni && busy_q[2]);

  reset_with_dma :
  cover property (@(posedge clk_i) rst_q && !rst_ni && busy_q[1]);

  reset_with_link_traffic :
  cover property (@(posedge clk_i) rst_q && !rst_ni && busy_q[0]);

endmodule

bind tcl_rc_top tcl_cover_top u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .host_reads (s_axi_arvalid || s_axi_rvalid),
    .host_writes(s_axi_awvalid || s_axi_wvalid || s_axi_bvalid),
    .dma        (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rvalid || m_axi_bvalid),
    .link       (|tx_valid_o || |rx_valid_i)
);
