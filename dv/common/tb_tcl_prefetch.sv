// Testbench top of tcl_prefetch_buffer with a plain vector element
module tb_tcl_prefetch #(
    parameter int unsigned Width = 24,
    parameter int unsigned FrontBits = Width
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             available_i,
    output logic             fetch_o,
    input  logic [Width-1:0] rdata_i,
    output logic             valid_o,
    output logic [Width-1:0] data_o,
    input  logic             pop_i,
    output logic [      1:0] buffered_o
);

  tcl_prefetch_buffer #(
      .T        (logic [Width-1:0]),
      .FrontBits(FrontBits)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .available_i(available_i),
      .fetch_o    (fetch_o),
      .rdata_i    (rdata_i),
      .valid_o    (valid_o),
      .data_o     (data_o),
      .pop_i      (pop_i),
      .buffered_o (buffered_o)
  );

  tcl_tb_assert_gate u_assert_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
