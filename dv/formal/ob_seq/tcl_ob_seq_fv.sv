// Formal wrapper of the outbound posted numbering and its barrier lookups

module tcl_ob_seq_fv (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [15:0] port_id_i,
    input logic        host_take_i,
    input logic [ 1:0] host_retire_i,
    input logic        peer_take_i,
    input logic [ 2:0] peer_take_pick_i,
    input logic [ 1:0] peer_retire_i,
    input logic        lookup_ido_i,
    input logic        lookup_free_i,
    input logic [ 2:0] lookup_pick_i
);

  import tcl_pkg::*;

  typedef logic [OrderSeqBits-1:0] seq_t;

  // Requester IDs from a set of eight, twice the table, the first being the port's own
  logic [15:0] peer_take_id;
  logic [15:0] lookup_id;

  assign peer_take_id = peer_take_pick_i == '0 ? port_id_i : {5'd0, peer_take_pick_i, 8'h01};
  assign lookup_id = lookup_pick_i == '0 ? port_id_i : {5'd0, lookup_pick_i, 8'h01};

  tcl_posted_count_t barrier;
  tcl_posted_count_t taken;
  tcl_posted_count_t retired;
  logic              all_retired;

  tcl_ob_seq #(
      .Lookups(1)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .port_id_i        (port_id_i),
      .host_take_i      (host_take_i),
      .host_retire_i    (host_retire_i),
      .peer_take_i      (peer_take_i),
      .peer_take_id_i   (peer_take_id),
      .peer_retire_i    (peer_retire_i),
      .lookup_ido_i     (lookup_ido_i),
      .lookup_free_i    (lookup_free_i),
      .lookup_id_i      (lookup_id),
      .lookup_barrier_o (barrier),
      .posted_seq_o     (taken),
      .posted_sent_seq_o(retired),
      .all_retired_o    (all_retired)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // The port ID is a register setting, held still here. A source retires only numbers it has
  // taken, and fewer than a quarter of the count range are ever outstanding.
  logic [15:0] port_id_q;

  always_ff @(posedge clk_i) port_id_q <= port_id_i;

  always_comb begin
    if (rst_ni) begin
      assume (!started_q || port_id_i == port_id_q);
      for (int unsigned source = 0; source < OrderSources; source++) begin
        seq_t outstanding;
        seq_t retire;
        outstanding = taken[source] - retired[source];
        retire = source == OrderHost ? seq_t'(host_retire_i) : seq_t'(peer_retire_i);
        assume (retire <= outstanding);
        assume (outstanding < seq_t'(1 << (OrderSeqBits - 2)));
      end
    end
  end

  // Last peer count taken by the tracked ID
  logic [2:0] track;
  logic       track_taken_q;
  seq_t       track_count_q;

  always_ff @(posedge clk_i) track <= track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_taken_q <= 1'b0;
      track_count_q <= '0;
    end else if (peer_take_i && peer_take_pick_i == track) begin
      track_taken_q <= 1'b1;
      track_count_q <= taken[OrderPeer] + 1'b1;
    end
  end

  // An IDO lookup for the tracked ID records a peer barrier no older than that ID's last posted
  // TLP, unless that TLP has already left
  seq_t peer_cover;
  seq_t peer_gone;

  assign peer_cover = barrier[OrderPeer] - track_count_q;
  assign peer_gone  = retired[OrderPeer] - track_count_q;

  ido_covers_own_peer_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lookup_ido_i && !lookup_free_i && lookup_pick_i == track && track_taken_q) ||
      !peer_cover[OrderSeqBits-1] || !peer_gone[OrderSeqBits-1]);

  ido_covers_host_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lookup_ido_i && !lookup_free_i && lookup_pick_i == '0) ||
      barrier[OrderHost] == taken[OrderHost]);

  plain_waits_for_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_ido_i || lookup_free_i || barrier == taken);

  // No barrier lies past the taken counts, so no entry waits for a number never taken
  for (genvar source = 0; source < OrderSources; source++) begin : gen_reach
    seq_t ahead;

    assign ahead = taken[source] - barrier[source];

    barrier_reachable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ahead[OrderSeqBits-1]);
  end

endmodule
