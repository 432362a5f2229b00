// Cover points of the host front end: the per-ID rule and a release with reads queued
module tcl_cover_frontend #(
    parameter int unsigned Ports = 4,
    parameter int unsigned CountBits = 6
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [Ports-1:0]                contained,
    input logic [  Ports:0][CountBits-1:0] count,
    input logic [  Ports:0]                out_valid,
    input logic                            held
);

  logic [Ports-1:0] contained_q;
  logic [Ports-1:0] queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) contained_q <= '0;
    else contained_q <= contained;
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_port
    assign queued[port] = count[port] != '0 || out_valid[port];
  end

  release_with_read_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(contained_q & ~contained & queued));

  per_id_rule_holds_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held);

endmodule

bind tcl_host_frontend tcl_cover_frontend #(
    .Ports    (Ports),
    .CountBits($clog2(ReadQueueEntries + 1))
) u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .contained(contained_i),
    .count    (u_ar_queue.count_q),
    .out_valid(u_ar_queue.out_valid_q),
    .held     (|u_ar_queue.held_q)
);
