// Formal wrapper of the outbound posted numbering and its barrier lookups

module tcl_ob_seq_fv #(
    parameter int unsigned CountBits = 4,
    localparam type count_t = logic [tcl_pkg::OrderSources-1:0][CountBits-1:0]
) (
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

  typedef logic [CountBits-1:0] seq_t;

  // Requester IDs from a set of eight, twice the table, the first being the port's own
  logic [15:0] peer_take_id;
  logic [15:0] lookup_id;

  assign peer_take_id = peer_take_pick_i == '0 ? port_id_i : {5'd0, peer_take_pick_i, 8'h01};
  assign lookup_id = lookup_pick_i == '0 ? port_id_i : {5'd0, lookup_pick_i, 8'h01};

  count_t barrier;
  count_t taken;
  count_t retired;
  logic   all_retired;

  tcl_ob_seq #(
      .Lookups  (1),
      .CountBits(CountBits)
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

  // Retired counts of the last two cycles
  count_t retired_d1_q;
  count_t retired_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_d1_q <= '0;
      retired_d2_q <= '0;
    end else begin
      retired_d1_q <= retired;
      retired_d2_q <= retired_d1_q;
    end
  end

  // The port ID is a register setting, held still here. A source retires only numbers it has
  // taken, and fewer than half the count range are ever outstanding. We count from the retired
  // count of two cycles before, because the table marks a count retired up to two cycles after
  // it retires (the entry flag, then the evicted copy).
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
        assume (seq_t'(taken[source] - retired_d2_q[source]) < seq_t'(1 << (CountBits - 1)));
      end
    end
  end

  // Last peer count taken by the tracked ID, pending until the retired count reaches it. The
  // flag keeps a count that left long ago from looking outstanding again after a wrap.
  logic [ 2:0] track;
  logic [15:0] track_id;
  logic        track_pending_q;
  seq_t        track_count_q;
  seq_t        peer_cover;
  seq_t        peer_gone;
  logic        track_live;

  assign peer_cover = barrier[OrderPeer] - track_count_q;
  assign peer_gone  = retired[OrderPeer] - track_count_q;
  assign track_id   = track == '0 ? port_id_i : {5'd0, track, 8'h01};
  assign track_live = track_pending_q && peer_gone[CountBits-1];

  always_ff @(posedge clk_i) track <= track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_pending_q <= 1'b0;
      track_count_q   <= '0;
    end else if (peer_take_i && peer_take_id == track_id) begin
      track_pending_q <= 1'b1;
      track_count_q   <= taken[OrderPeer] + 1'b1;
    end else if (!track_live) begin
      track_pending_q <= 1'b0;
    end
  end

  // An IDO lookup for the tracked ID records a peer barrier no older than that ID's last posted
  // TLP, unless that TLP has already left
  ido_covers_own_peer_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lookup_ido_i && !lookup_free_i && lookup_id == track_id && track_live) ||
      !peer_cover[CountBits-1]);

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
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ahead[CountBits-1]);
  end

  // Induction invariants. A live count lies between the retired count the table last saw and
  // the taken count, the table holds an ID at most once, and the tracked ID's pending count is
  // in its entry or covered by the evicted count.
  localparam int unsigned Entries = 4;

  function automatic logic in_window(seq_t count, seq_t low, seq_t high);
    return seq_t'(count - low - 1'b1) < seq_t'(high - low);
  endfunction

  logic [Entries-1:0]       entry_valid;
  logic [Entries-1:0][15:0] entry_id;
  seq_t [Entries-1:0]       entry_count;
  logic [Entries-1:0]       entry_done;
  seq_t                     peer_taken;
  seq_t                     peer_retired_d1;
  seq_t                     peer_retired_d2;

  assign entry_valid = dut.entry_valid_q;
  assign entry_id = dut.entry_id_q;
  assign entry_count = dut.entry_count_q;
  assign entry_done = dut.entry_done_q;
  assign peer_taken = taken[OrderPeer];
  assign peer_retired_d1 = retired_d1_q[OrderPeer];
  assign peer_retired_d2 = retired_d2_q[OrderPeer];

  logic [Entries-1:0] track_hit;
  logic               track_kept;
  seq_t               evicted_cover;

  always_comb begin
    track_kept = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      track_hit[entry] = entry_valid[entry] && entry_id[entry] == track_id;
      if (track_hit[entry] && entry_count[entry] == track_count_q && !entry_done[entry]) begin
        track_kept = 1'b1;
      end
    end
  end

  assign evicted_cover = dut.evicted_count_q - track_count_q;

  for (genvar source = 0; source < OrderSources; source++) begin : gen_history
    retired_history_ordered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seq_t'(taken[source] - retired[source]) <= seq_t'(taken[source] - retired_d1_q[source]) &&
        seq_t'(taken[source] - retired_d1_q[source]) <=
        seq_t'(taken[source] - retired_d2_q[source]));
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    live_entry_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !entry_valid[entry] || entry_done[entry] ||
        in_window(
        entry_count[entry], peer_retired_d1, peer_taken
    ));

    for (genvar other = entry + 1; other < Entries; other++) begin : gen_other
      entry_ids_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(entry_valid[entry] && entry_valid[other] && entry_id[entry] == entry_id[other]));
    end
  end

  live_evicted_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dut.evicted_done_q || in_window(
      dut.evicted_count_q, peer_retired_d2, peer_taken
  ));

  pending_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_pending_q || in_window(
      track_count_q, peer_retired_d1, peer_taken
  ));

  tracked_count_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !track_live || track_kept || (track_hit == '0 && !dut.evicted_done_q &&
      !evicted_cover[CountBits-1]));

endmodule
