// Outbound posted numbering
//
// Each posted source (host writes, peer writes) counts the numbers it has taken and the numbers
// it has retired. Both sources retire in their own order, so the pair of retired counts says
// exactly which posted TLPs have left, however the two interleave at the egress. A lookup gives
// the barrier a new non-posted or completion entry records: the taken counts, the retired counts
// when RO lets it pass, or with IDO only the posted TLPs of its own ID. A small table keeps the
// last count of the recent peer requester IDs. An ID that misses waits for the newest count ever
// evicted from the table, which covers every ID that has left it.

module tcl_ob_seq
  import tcl_pkg::*;
#(
    parameter int unsigned Lookups = 4,
    parameter int unsigned CountBits = OrderSeqBits,
    localparam type count_t = logic [OrderSources-1:0][CountBits-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [15:0] port_id_i,

    input logic       host_take_i,
    input logic [1:0] host_retire_i,

    input logic        peer_take_i,
    input logic [15:0] peer_take_id_i,
    input logic [ 1:0] peer_retire_i,

    input  logic   [Lookups-1:0]       lookup_ido_i,
    input  logic   [Lookups-1:0]       lookup_free_i,
    input  logic   [Lookups-1:0][15:0] lookup_id_i,
    output count_t [Lookups-1:0]       lookup_barrier_o,

    output count_t posted_seq_o,
    output count_t posted_sent_seq_o,
    output logic   all_retired_o
);

  localparam int unsigned Entries = 4;
  localparam int unsigned EntryBits = $clog2(Entries);

  typedef logic [CountBits-1:0] seq_t;

  // Taken and retired counts
  count_t taken_q;
  count_t retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      retired_q <= '0;
    end else begin
      taken_q[OrderHost]   <= taken_q[OrderHost] + seq_t'(host_take_i);
      taken_q[OrderPeer]   <= taken_q[OrderPeer] + seq_t'(peer_take_i);
      retired_q[OrderHost] <= retired_q[OrderHost] + seq_t'(host_retire_i);
      retired_q[OrderPeer] <= retired_q[OrderPeer] + seq_t'(peer_retire_i);
    end
  end

  assign posted_seq_o = taken_q;
  assign posted_sent_seq_o = retired_q;
  assign all_retired_o = taken_q == retired_q;

  // Recent peer IDs
  logic [  Entries-1:0]       entry_valid_q;
  logic [  Entries-1:0][15:0] entry_id_q;
  seq_t [  Entries-1:0]       entry_count_q;
  logic [  Entries-1:0]       entry_done_q;
  logic [EntryBits-1:0]       victim_q;
  seq_t                       evicted_count_q;
  logic                       evicted_done_q;
  seq_t                       evicted_age;
  logic                       evict;
  logic [  Entries-1:0]       take_hit;
  logic [EntryBits-1:0]       take_slot;
  logic                       take_miss;

  always_comb begin
    take_slot = victim_q;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      take_hit[entry] = entry_valid_q[entry] && entry_id_q[entry] == peer_take_id_i;
      if (take_hit[entry]) take_slot = EntryBits'(entry);
    end
  end

  assign take_miss = take_hit == '0;
  assign evicted_age = entry_count_q[victim_q] - evicted_count_q;

  // Keep the newer live count, because a retired victim's stale count can look newer after a wrap
  assign evict = peer_take_i && take_miss && entry_valid_q[victim_q] &&
      (evicted_done_q || (!entry_done_q[victim_q] && !evicted_age[CountBits-1]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_id_q      <= '0;
      entry_count_q   <= '0;
      entry_done_q    <= '0;
      victim_q        <= '0;
      evicted_count_q <= '0;
      evicted_done_q  <= 1'b1;
    end else begin
      begin
        seq_t distance;
        distance = retired_q[OrderPeer] - evicted_count_q;
        if (!distance[CountBits-1]) evicted_done_q <= 1'b1;
      end
      if (evict) begin
        evicted_count_q <= entry_count_q[victim_q];
        evicted_done_q  <= entry_done_q[victim_q];
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        seq_t distance;
        distance = retired_q[OrderPeer] - entry_count_q[entry];
        if (!distance[CountBits-1]) entry_done_q[entry] <= 1'b1;
      end
      if (peer_take_i) begin
        entry_valid_q[take_slot] <= 1'b1;
        entry_id_q[take_slot]    <= peer_take_id_i;
        entry_count_q[take_slot] <= taken_q[OrderPeer] + 1'b1;
        entry_done_q[take_slot]  <= 1'b0;
        if (take_miss) victim_q <= victim_q + 1'b1;
      end
    end
  end

  // Barrier lookups
  for (genvar lookup = 0; lookup < Lookups; lookup++) begin : gen_lookup
    logic hit;
    logic done;
    seq_t count;

    always_comb begin
      hit   = 1'b0;
      done  = 1'b0;
      count = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (entry_valid_q[entry] && entry_id_q[entry] == lookup_id_i[lookup]) begin
          hit   = 1'b1;
          done  = entry_done_q[entry];
          count = entry_count_q[entry];
        end
      end
    end

    always_comb begin
      if (lookup_free_i[lookup]) begin
        lookup_barrier_o[lookup] = retired_q;
      end else if (lookup_ido_i[lookup]) begin
        lookup_barrier_o[lookup][OrderHost] = lookup_id_i[lookup] == port_id_i ?
            taken_q[OrderHost] : retired_q[OrderHost];
        if (hit) begin
          lookup_barrier_o[lookup][OrderPeer] = done ? retired_q[OrderPeer] : count;
        end else begin
          lookup_barrier_o[lookup][OrderPeer] = evicted_done_q ? retired_q[OrderPeer] :
              evicted_count_q;
        end
      end else begin
        lookup_barrier_o[lookup] = taken_q;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar source = 0; source < OrderSources; source++) begin : gen_checks
    seq_t outstanding;

    assign outstanding = taken_q[source] - retired_q[source];

    retired_never_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !outstanding[CountBits-1]);
  end

  ids_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_hit));

  // Formal properties, as run in dv/formal/ob_seq. The last peer count of every requester ID
  // seen since reset is kept in an associative array.
  seq_t last_peer_count[logic [15:0]];

  // An associative array takes no nonblocking write, and the assertions sample it before the
  // edge, so the blocking write here reads as a register
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_peer_count.delete();
    end else if (peer_take_i) begin
      last_peer_count[peer_take_id_i] = taken_q[OrderPeer] + 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  for (genvar lookup = 0; lookup < Lookups; lookup++) begin : gen_lookup_checks
    logic ido_lookup;
    logic seen;
    seq_t cover_distance;
    seq_t gone_distance;

    assign ido_lookup = lookup_ido_i[lookup] && !lookup_free_i[lookup];

    always_comb begin
      seen = last_peer_count.exists(lookup_id_i[lookup]);
      cover_distance = '0;
      gone_distance = '0;
      if (seen) begin
        cover_distance = lookup_barrier_o[lookup][OrderPeer] - last_peer_count[lookup_id_i[lookup]];
        gone_distance = retired_q[OrderPeer] - last_peer_count[lookup_id_i[lookup]];
      end
    end

    ido_covers_own_peer_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ido_lookup && seen |-> !cover_distance[CountBits-1] || !gone_distance[CountBits-1]);

    ido_covers_host_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ido_lookup && lookup_id_i[lookup] == port_id_i |->
        lookup_barrier_o[lookup][OrderHost] == taken_q[OrderHost]);

    plain_waits_for_all :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lookup_ido_i[lookup] && !lookup_free_i[lookup] |-> lookup_barrier_o[lookup] == taken_q);

    for (genvar source = 0; source < OrderSources; source++) begin : gen_reach
      seq_t ahead;

      assign ahead = taken_q[source] - lookup_barrier_o[lookup][source];

      barrier_reachable :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !ahead[CountBits-1]);
    end
  end
`endif

endmodule
