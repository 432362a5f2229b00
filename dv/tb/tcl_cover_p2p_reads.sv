// Cover points of the router's peer read table
module tcl_cover_p2p_reads (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_valid,
    input logic grant
);

  peer_reservation_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reserve_valid && !grant);

endmodule

bind tcl_p2p_reads tcl_cover_p2p_reads u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reserve_valid(reserve_valid_o),
    .grant        (grant_i)
);
