// Peer read table of one requester port
//
// Every peer read of a device below this port takes an entry here with its requester ID, tag,
// remaining bytes, expected Lower Address, the completion space it holds and its deadline. Its
// worst case (payload DWs and one completion per 64-byte block) is reserved at the port's
// outbound completion buffer before it is forwarded, and an ended entry returns what its
// completions did not use. Completion heads look their entry up here, and the router checks them
// a cycle later against the registered result. A hand visits one entry per cycle for timeouts,
// containment and quarantine release, and a failed entry answers the requester with a completion
// without data before it is quarantined.

module tcl_p2p_reads
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type tlp_beat_t = logic,
    parameter int unsigned Entries = 32,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned PortBits = Ports > 1 ? $clog2(Ports) : 1,
    localparam int unsigned EntryBits = Entries > 1 ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      tick_i,
    input logic [TickBits-1:0]       timeout_ticks_i,
    input logic                      self_contained_i,
    input logic [   Ports-1:0]       contained_i,
    input logic [   Ports-1:0][15:0] port_id_i,

    // Allocation by the port's non-posted head
    input  logic                     alloc_valid_i,
    input  logic                     alloc_fail_i,
    input  logic [             15:0] alloc_requester_id_i,
    input  logic [   MaxTagBits-1:0] alloc_tag_i,
    input  logic [ByteCountBits-1:0] alloc_bytes_i,
    input  logic [              6:0] alloc_lower_addr_i,
    input  logic [     PortBits-1:0] alloc_target_i,
    input  logic [              2:0] alloc_tc_i,
    input  logic [              2:0] alloc_attr_i,
    input  logic [    CplDwBits-1:0] alloc_dws_i,
    input  logic [   CplTlpBits-1:0] alloc_tlps_i,
    output logic                     alloc_ready_o,
    input  logic                     alloc_take_i,

    // Reservation at the port's outbound completion buffer, and space given back
    output logic                  reserve_valid_o,
    output logic [ CplDwBits-1:0] reserve_dws_o,
    output logic [CplTlpBits-1:0] reserve_tlps_o,
    input  logic                  grant_i,
    output logic                  unused_valid_o,
    output logic [ CplDwBits-1:0] unused_dws_o,
    output logic [CplTlpBits-1:0] unused_tlps_o,

    // Lookups by the completion heads of every port
    input  logic [  Ports-1:0]                    lookup_valid_i,
    input  logic [  Ports-1:0][             15:0] lookup_requester_id_i,
    input  logic [  Ports-1:0][   MaxTagBits-1:0] lookup_tag_i,
    output logic [  Ports-1:0]                    lookup_hit_o,
    output logic [  Ports-1:0][    EntryBits-1:0] lookup_index_o,
    output logic [  Ports-1:0][ByteCountBits-1:0] lookup_remaining_o,
    output logic [  Ports-1:0][              6:0] lookup_lower_addr_o,
    output logic [  Ports-1:0][    CplDwBits-1:0] lookup_dws_o,
    output logic [  Ports-1:0][   CplTlpBits-1:0] lookup_tlps_o,
    output logic [Entries-1:0]                    waiting_o,

    // A forwarded completion, at its first beat, with what the entry holds after it
    input logic                     update_valid_i,
    input logic [    EntryBits-1:0] update_index_i,
    input logic                     update_done_i,
    input logic [ByteCountBits-1:0] update_remaining_i,
    input logic [              6:0] update_lower_addr_i,
    input logic [    CplDwBits-1:0] update_dws_i,
    input logic [   CplTlpBits-1:0] update_tlps_i,

    // Completion without data for a failed entry
    output logic      answer_valid_o,
    output tlp_beat_t answer_o,
    input  logic      answer_ready_i,

    output logic timeout_o
);

  localparam int unsigned OwedDwBits = CplDwBits + 4;
  localparam int unsigned OwedTlpBits = CplTlpBits + 4;

  typedef enum logic [1:0] {
    EntryFree  = 2'd0,
    EntryWait  = 2'd1,
    EntryFail  = 2'd2,
    EntryQuiet = 2'd3
  } entry_state_e;

  typedef struct packed {
    logic [15:0]              requester_id;
    logic [MaxTagBits-1:0]    tag;
    logic [ByteCountBits-1:0] remaining;
    logic [6:0]               lower_addr;
    logic [CplDwBits-1:0]     dws;
    logic [CplTlpBits-1:0]    tlps;
    logic [TickBits-1:0]      deadline;
    logic [PortBits-1:0]      target;
    logic [2:0]               tc;
    logic [2:0]               attr;
    tcl_cpl_status_e          status;
    logic                     forwarded;
  } entry_t;

  entry_state_e [ Entries-1:0] state_q;
  entry_t       [ Entries-1:0] entry_q;
  logic         [TickBits-1:0] now_q;

  // Tick count of the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (tick_i) begin
      now_q <= now_q + 1'b1;
    end
  end

  // Free entry
  logic [  Entries-1:0] free;
  logic [EntryBits-1:0] free_index;
  logic                 none_free;

  always_comb begin
    for (int unsigned index = 0; index < Entries; index++) begin
      free[index] = state_q[index] == EntryFree;
    end
  end

  tcl_lzc #(
      .Bits    (Entries),
      .Trailing(1'b1)
  ) u_free (
      .in_i   (free),
      .count_o(free_index),
      .empty_o(none_free)
  );

  // Reservation for the head read
  // A granted reservation is held for the head until it takes an entry. When the head goes
  // away or needs more than was granted, the grant is given back and asked for again.
  logic                  ask_valid_q;
  logic [ CplDwBits-1:0] ask_dws_q;
  logic [CplTlpBits-1:0] ask_tlps_q;
  logic                  held_q;
  logic [ CplDwBits-1:0] held_dws_q;
  logic [CplTlpBits-1:0] held_tlps_q;
  logic                  enough;
  logic                  give_held;

  assign enough = held_q && held_dws_q >= alloc_dws_i && held_tlps_q >= alloc_tlps_i;
  assign alloc_ready_o = alloc_valid_i && !none_free && enough;
  assign give_held = held_q && !(alloc_valid_i && enough);
  assign reserve_valid_o = ask_valid_q;
  assign reserve_dws_o = ask_dws_q;
  assign reserve_tlps_o = ask_tlps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_valid_q <= 1'b0;
      ask_dws_q <= '0;
      ask_tlps_q <= '0;
      held_q <= 1'b0;
      held_dws_q <= '0;
      held_tlps_q <= '0;
    end else begin
      if (ask_valid_q) begin
        ask_valid_q <= !grant_i;
      end else if (alloc_valid_i && !none_free && !held_q) begin
        ask_valid_q <= 1'b1;
        ask_dws_q   <= alloc_dws_i;
        ask_tlps_q  <= alloc_tlps_i;
      end

      if (ask_valid_q && grant_i) begin
        held_q <= 1'b1;
        held_dws_q <= ask_dws_q;
        held_tlps_q <= ask_tlps_q;
      end else if (alloc_take_i || give_held) begin
        held_q <= 1'b0;
      end
    end
  end

  // Lookups
  // Only a waiting entry of the completing port matches. A quarantined entry of the same key
  // catches the completion, so a read that reused the tag cannot take a late completion of the
  // read that timed out.
  logic [Entries-1:0] quiet;

  always_comb begin
    for (int unsigned index = 0; index < Entries; index++) begin
      waiting_o[index] = state_q[index] == EntryWait;
      quiet[index] = state_q[index] == EntryQuiet;
    end
  end

  for (genvar source = 0; source < Ports; source++) begin : gen_lookup
    logic [  Entries-1:0] key_match;
    logic [  Entries-1:0] match;
    logic [EntryBits-1:0] match_index;
    logic                 no_match;

    always_comb begin
      for (int unsigned index = 0; index < Entries; index++) begin
        key_match[index] = lookup_valid_i[source] &&
            32'(entry_q[index].target) == source &&
            entry_q[index].requester_id == lookup_requester_id_i[source] &&
            entry_q[index].tag == lookup_tag_i[source];
      end
      match = key_match & waiting_o;
    end

    tcl_lzc #(
        .Bits    (Entries),
        .Trailing(1'b1)
    ) u_match (
        .in_i   (match),
        .count_o(match_index),
        .empty_o(no_match)
    );

    assign lookup_hit_o[source] = !no_match && !(|(key_match & quiet));
    assign lookup_index_o[source] = match_index;
    assign lookup_remaining_o[source] = entry_q[match_index].remaining;
    assign lookup_lower_addr_o[source] = entry_q[match_index].lower_addr;
    assign lookup_dws_o[source] = entry_q[match_index].dws;
    assign lookup_tlps_o[source] = entry_q[match_index].tlps;
  end

  // Answer for the lowest failed entry
  logic         [  Entries-1:0] failed;
  logic         [EntryBits-1:0] answer_index;
  logic                         no_answer;
  logic                         answer_take;
  // Only the fields of the answer header and the space held are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                       answer_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  tcl_hdr_dw0_t                 answer_dw0;
  tcl_cpl_dw1_t                 answer_dw1;
  tcl_cpl_dw2_t                 answer_dw2;

  always_comb begin
    for (int unsigned index = 0; index < Entries; index++) begin
      failed[index] = state_q[index] == EntryFail;
    end
  end

  tcl_lzc #(
      .Bits    (Entries),
      .Trailing(1'b1)
  ) u_answer (
      .in_i   (failed),
      .count_o(answer_index),
      .empty_o(no_answer)
  );

  assign answer_entry = entry_q[answer_index];
  assign answer_valid_o = !no_answer;
  assign answer_take = answer_valid_o && answer_ready_i;

  always_comb begin
    answer_dw0 = '0;
    answer_dw0.kind = 5'b01010;
    answer_dw0.tag9 = answer_entry.tag[9];
    answer_dw0.tag8 = answer_entry.tag[8];
    answer_dw0.tc = answer_entry.tc;
    answer_dw0.ido = answer_entry.attr[AttrIdo];
    answer_dw0.ro = answer_entry.attr[AttrRo];
    answer_dw0.ns = answer_entry.attr[AttrNs];
    answer_dw1.completer_id = port_id_i[answer_entry.target];
    answer_dw1.status = answer_entry.status;
    answer_dw1.bcm = 1'b0;
    answer_dw1.byte_count = answer_entry.remaining[11:0];
    answer_dw2.requester_id = answer_entry.requester_id;
    answer_dw2.tag = answer_entry.tag[7:0];
    answer_dw2.reserved = 1'b0;
    answer_dw2.lower_addr = answer_entry.lower_addr;
    answer_o = '0;
    answer_o.hdr = {32'h0, answer_dw2, answer_dw1, answer_dw0};
    answer_o.sop = 1'b1;
    answer_o.eop = 1'b1;
  end

  // Hand: timeouts, containment and quarantine release, one entry per cycle
  logic   [EntryBits-1:0] hand_q;
  // Only the target, deadline and the space held are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                 hand_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   hand_busy;
  logic                   hand_expired;
  logic                   hand_fail;
  logic                   hand_quiet;
  logic                   hand_free;
  logic                   hand_timeout;

  assign hand_entry = entry_q[hand_q];
  assign hand_busy = (update_valid_i && update_index_i == hand_q) ||
      (answer_take && answer_index == hand_q);
  assign hand_expired = !(now_q - hand_entry.deadline >= TickBits'(1 << (TickBits - 1)));

  always_comb begin
    hand_fail = 1'b0;
    hand_quiet = 1'b0;
    hand_free = 1'b0;
    hand_timeout = 1'b0;
    if (!hand_busy) begin
      unique case (state_q[hand_q])
        EntryWait: begin
          hand_quiet = self_contained_i;
          hand_fail = !self_contained_i && (contained_i[hand_entry.target] || hand_expired);
          hand_timeout = hand_fail && !contained_i[hand_entry.target];
        end
        EntryFail: hand_quiet = self_contained_i;
        EntryQuiet: hand_free = hand_expired;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_q <= '0;
      timeout_o <= 1'b0;
    end else begin
      hand_q <= hand_q == EntryBits'(Entries - 1) ? '0 : hand_q + 1'b1;
      timeout_o <= hand_timeout;
    end
  end

  // Space given back
  // An ended entry, an answer, the hand and a held grant can all give back in one cycle, so the
  // sum is owed and sent in pieces of at most one reservation's width. Every share is registered
  // first, to keep the egress arbiter, the answer pick, the hand's entry select and the
  // containment pin out of the adders.
  logic                   update_end_q;
  logic [  CplDwBits-1:0] update_left_dws_q;
  logic [ CplTlpBits-1:0] update_left_tlps_q;
  logic                   answer_give_q;
  logic [  CplDwBits-1:0] answer_left_dws_q;
  logic [ CplTlpBits-1:0] answer_left_tlps_q;
  logic                   hand_give_q;
  logic [  CplDwBits-1:0] hand_left_dws_q;
  logic [ CplTlpBits-1:0] hand_left_tlps_q;
  logic                   held_give_q;
  logic [  CplDwBits-1:0] held_left_dws_q;
  logic [ CplTlpBits-1:0] held_left_tlps_q;
  logic [ OwedDwBits-1:0] owed_dws_q;
  logic [OwedTlpBits-1:0] owed_tlps_q;
  logic [ OwedDwBits-1:0] give_dws;
  logic [OwedTlpBits-1:0] give_tlps;
  logic [ OwedDwBits-1:0] sent_dws;
  logic [OwedTlpBits-1:0] sent_tlps;
  logic                   update_end;

  assign update_end = update_valid_i && update_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_end_q <= 1'b0;
      update_left_dws_q <= '0;
      update_left_tlps_q <= '0;
      answer_give_q <= 1'b0;
      answer_left_dws_q <= '0;
      answer_left_tlps_q <= '0;
      hand_give_q <= 1'b0;
      hand_left_dws_q <= '0;
      hand_left_tlps_q <= '0;
      held_give_q <= 1'b0;
      held_left_dws_q <= '0;
      held_left_tlps_q <= '0;
    end else begin
      update_end_q <= update_end;
      update_left_dws_q <= update_dws_i;
      update_left_tlps_q <= update_tlps_i;
      answer_give_q <= answer_take;
      answer_left_dws_q <= answer_entry.dws;
      answer_left_tlps_q <= answer_entry.tlps - 1'b1;
      hand_give_q <= hand_quiet;
      hand_left_dws_q <= hand_entry.dws;
      hand_left_tlps_q <= hand_entry.tlps;
      held_give_q <= give_held;
      held_left_dws_q <= held_dws_q;
      held_left_tlps_q <= held_tlps_q;
    end
  end

  always_comb begin
    give_dws  = '0;
    give_tlps = '0;
    if (update_end_q) begin
      give_dws  = give_dws + OwedDwBits'(update_left_dws_q);
      give_tlps = give_tlps + OwedTlpBits'(update_left_tlps_q);
    end
    if (answer_give_q) begin
      give_dws  = give_dws + OwedDwBits'(answer_left_dws_q);
      give_tlps = give_tlps + OwedTlpBits'(answer_left_tlps_q);
    end
    if (hand_give_q) begin
      give_dws  = give_dws + OwedDwBits'(hand_left_dws_q);
      give_tlps = give_tlps + OwedTlpBits'(hand_left_tlps_q);
    end
    if (held_give_q) begin
      give_dws  = give_dws + OwedDwBits'(held_left_dws_q);
      give_tlps = give_tlps + OwedTlpBits'(held_left_tlps_q);
    end
  end

  assign sent_dws = owed_dws_q > OwedDwBits'({CplDwBits{1'b1}}) ?
      OwedDwBits'({CplDwBits{1'b1}}) : owed_dws_q;
  assign sent_tlps = owed_tlps_q > OwedTlpBits'({CplTlpBits{1'b1}}) ?
      OwedTlpBits'({CplTlpBits{1'b1}}) : owed_tlps_q;
  assign unused_valid_o = owed_dws_q != '0 || owed_tlps_q != '0;
  assign unused_dws_o = CplDwBits'(sent_dws);
  assign unused_tlps_o = CplTlpBits'(sent_tlps);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_dws_q  <= '0;
      owed_tlps_q <= '0;
    end else begin
      owed_dws_q  <= owed_dws_q - sent_dws + give_dws;
      owed_tlps_q <= owed_tlps_q - sent_tlps + give_tlps;
    end
  end

  // Entry states; the hand never acts on an entry that a completion or answer changes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Entries; index++) begin
        state_q[index] <= EntryFree;
      end
    end else begin
      if (alloc_take_i) state_q[free_index] <= alloc_fail_i ? EntryFail : EntryWait;
      if (update_valid_i) state_q[update_index_i] <= update_done_i ? EntryFree : EntryWait;
      if (answer_take) state_q[answer_index] <= answer_entry.forwarded ? EntryQuiet : EntryFree;
      if (hand_fail) state_q[hand_q] <= EntryFail;
      if (hand_quiet) state_q[hand_q] <= EntryQuiet;
      if (hand_free) state_q[hand_q] <= EntryFree;
    end
  end

  // Entry fields, read only while the state says they are valid
  always_ff @(posedge clk_i) begin
    if (alloc_take_i) begin
      entry_q[free_index].requester_id <= alloc_requester_id_i;
      entry_q[free_index].tag <= alloc_tag_i;
      entry_q[free_index].remaining <= alloc_bytes_i;
      entry_q[free_index].lower_addr <= alloc_lower_addr_i;
      entry_q[free_index].dws <= held_dws_q;
      entry_q[free_index].tlps <= held_tlps_q;
      entry_q[free_index].deadline <= now_q + timeout_ticks_i;
      entry_q[free_index].target <= alloc_target_i;
      entry_q[free_index].tc <= alloc_tc_i;
      entry_q[free_index].attr <= alloc_attr_i;
      entry_q[free_index].status <= CPL_UR;
      entry_q[free_index].forwarded <= !alloc_fail_i;
    end

    if (update_valid_i) begin
      entry_q[update_index_i].remaining <= update_remaining_i;
      entry_q[update_index_i].lower_addr <= update_lower_addr_i;
      entry_q[update_index_i].dws <= update_dws_i;
      entry_q[update_index_i].tlps <= update_tlps_i;
    end

    if (answer_take) begin
      entry_q[answer_index].deadline <= now_q + timeout_ticks_i;
    end

    if (hand_fail) begin
      entry_q[hand_q].status <= contained_i[hand_entry.target] ? CPL_UR : CPL_CA;
    end
    if (hand_quiet) begin
      entry_q[hand_q].dws <= '0;
      entry_q[hand_q].tlps <= '0;
      entry_q[hand_q].deadline <= now_q + timeout_ticks_i;
    end
  end

`ifndef SYNTHESIS
  alloc_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_take_i |-> alloc_ready_o);

  reserve_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_valid_o && !grant_i |=> reserve_valid_o && $stable(
      {reserve_dws_o, reserve_tlps_o}
  ));

  ask_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ask_valid_q && held_q));

  update_on_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_i |-> state_q[update_index_i] == EntryWait);

  update_within_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid_i |-> update_dws_i <= entry_q[update_index_i].dws &&
      entry_q[update_index_i].tlps != '0 && update_tlps_i == entry_q[update_index_i].tlps - 1'b1);

  answer_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_take |-> answer_entry.tlps != '0);

  owed_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !owed_dws_q[OwedDwBits-1] && !owed_tlps_q[OwedTlpBits-1]);

  for (genvar source = 0; source < Ports; source++) begin : gen_lookup_assert
    lookup_one_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gen_lookup[source].match));
  end
`endif

  // The hand must pass every entry within one wheel tick, which is at least twice the tags
  if (Entries > 2 * Cfg.tags) begin : gen_bad_entries
    $error("tcl_p2p_reads: more entries than the hand visits in one wheel tick");
  end

endmodule
