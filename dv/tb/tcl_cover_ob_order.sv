// Cover points of the outbound ordering queues: RO and IDO entries that pass posted writes
// still outstanding, at each queue that looks up a barrier
module tcl_cover_ob_order #(
    parameter int unsigned Bits = 16
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [     2:0] push,
    input logic [     2:0] ro,
    input logic [     2:0] ido,
    input logic [2:0][Bits-1:0] barrier,
    input logic [Bits-1:0] taken
);

  // Lookups 0, 1 and 2 are the peer NP queue and the host and peer completion queues
  ido_passes_peer_np :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push[0] && ido[0] && barrier[0] != taken);

  ro_passes_host_cpl :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push[1] && ro[1] && barrier[1] != taken);

  ido_passes_host_cpl :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push[1] && !ro[1] && ido[1] && barrier[1] != taken);

  ro_passes_peer_cpl :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push[2] && ro[2] && barrier[2] != taken);

  ido_passes_peer_cpl :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      push[2] && !ro[2] && ido[2] && barrier[2] != taken);

endmodule

bind tcl_ob_order tcl_cover_ob_order #(
    .Bits($bits(tcl_pkg::tcl_posted_count_t))
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push   ({cpl_push_valid[tcl_pkg::OrderPeer] && cpl_push_ready[tcl_pkg::OrderPeer] &&
              cpl_push[tcl_pkg::OrderPeer].sop,
              cpl_push_valid[tcl_pkg::OrderHost] && cpl_push_ready[tcl_pkg::OrderHost] &&
              cpl_push[tcl_pkg::OrderHost].sop,
              peer_np_valid_i && peer_np_ready_o}),
    .ro     (lookup_free),
    .ido    (lookup_ido),
    .barrier(lookup_barrier),
    .taken  (posted_seq)
);
