// Cover points of the transmit arbiter: credit stalls and link backpressure
module tcl_cover_tx_arb (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       pick,
    input logic [1:0] pick_class,
    input logic [2:0] head_valid,
    input logic [2:0] tx_ok,
    input logic       tx_valid,
    input logic       tx_ready
);

  posted_while_np_credits_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pick && pick_class == 2'(tcl_pkg::FC_POSTED) &&
      head_valid[tcl_pkg::FC_NONPOSTED] && !tx_ok[tcl_pkg::FC_NONPOSTED]);

  posted_credits_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[tcl_pkg::FC_POSTED] && !tx_ok[tcl_pkg::FC_POSTED]);

  completion_credits_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[tcl_pkg::FC_COMPLETION] && !tx_ok[tcl_pkg::FC_COMPLETION]);

  transmit_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_valid && !tx_ready);

endmodule

bind tcl_tx_arb tcl_cover_tx_arb u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .pick      (pick),
    .pick_class(pick_class),
    .head_valid(head_valid),
    .tx_ok     (tx_ok_i),
    .tx_valid  (tx_valid_o),
    .tx_ready  (tx_ready_i)
);
