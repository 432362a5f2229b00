// Keeps concurrent assertions off until the reset has reached every flop.
// The random start values of the top-level inputs can make a clock edge at
// time zero, with reset released and the state random, before the
// testbench has driven anything.
module tcl_tb_assert_gate (
    input logic clk_i,
    input logic rst_ni
);

  logic armed;

  initial begin
    armed = 1'b0;
    $assertoff;
  end

  // Edges at time zero are left out. Verilator gives each module's copy of a
  // port its own random start value, so some processes see such an edge and
  // others do not. A reset that is low from time zero has no fall at all.
  always @(posedge clk_i) begin
    if (!rst_ni && $realtime > 0) armed <= 1'b1;
  end

  // Checks of the arming edge still sample the start state, so they stay off
  always @(posedge armed) $asserton;

  // Release with no clock edge in reset would leave the checks off for good
  always @(posedge rst_ni) begin
    if ($realtime > 0 && !armed) $error("reset released before a clock edge in reset");
  end

endmodule
