// Testbench top of tcl_fifo with a plain vector element
module tb_tcl_fifo #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 4,
    parameter int unsigned FallThrough = 0,
    parameter int unsigned UseRam = 0,
    parameter int unsigned Prefetch = 0,
    parameter int unsigned FrontBits = Width,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 push_valid_i,
    output logic                 push_ready_o,
    input  logic [    Width-1:0] push_data_i,
    output logic                 pop_valid_o,
    input  logic                 pop_ready_i,
    output logic [    Width-1:0] pop_data_o,
    output logic [CountBits-1:0] count_o,
    output logic                 full_o,
    output logic                 empty_o
);

  tcl_fifo #(
      .T          (logic [Width-1:0]),
      .Depth      (Depth),
      .FallThrough(FallThrough != 0),
      .UseRam     (UseRam != 0),
      .Prefetch   (Prefetch != 0),
      .FrontBits  (FrontBits)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (count_o),
      .full_o      (full_o),
      .empty_o     (empty_o)
  );

  tcl_tb_assert_gate u_assert_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
