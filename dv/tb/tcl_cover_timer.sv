// Cover points of the timer wheel
module tcl_cover_timer (
    input logic clk_i,
    input logic rst_ni,
    input logic tick,
    input logic expire_valid,
    input logic expire_ready
);

  // Expiries between two ticks
  logic [10:0] expiries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expiries_q <= '0;
    end else if (tick) begin
      expiries_q <= '0;
    end else if (expire_valid && expire_ready) begin
      expiries_q <= expiries_q + 1'b1;
    end
  end

  expiries_128_in_one_tick :
  cover property (@(posedge clk_i) disable iff (!rst_ni) expiries_q >= 11'd128);

  expiry_waits_for_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) expire_valid && !expire_ready);

endmodule

bind tcl_timer_wheel tcl_cover_timer u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tick        (tick_o),
    .expire_valid(expire_valid_o),
    .expire_ready(expire_ready_i)
);
