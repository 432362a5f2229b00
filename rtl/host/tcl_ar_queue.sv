// Decoded host reads waiting for their target
//
// A pool of entries in flops holds one linked list per target, so a target that takes no reads
// stalls only its own list, and a read whose ID is clear joins its list or goes straight to the
// target's output register. A read held by the per-ID target rule, with every later read of its
// ID, is chained per ID in a held set instead. One oldest-of-its-ID held read per cycle, in
// rotation, is checked against the rule and moved to its target's list when it passes. AR is
// accepted only while an entry is left for every read between the host slave and the pool, so a
// decoded read never waits and reaches its list a fixed number of cycles after its AR.
module tcl_ar_queue
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type entry_t = logic,
    parameter int unsigned Entries = 32,
    localparam int unsigned Targets = Cfg.ports + 1,
    localparam int unsigned TargetBits = $clog2(Targets),
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoded read, with its target in entry.target
    input  logic   in_valid_i,
    input  entry_t in_entry_i,
    output logic   in_ready_o,

    // AR accepted by the host slave, and room for one more
    input  logic reserve_i,
    output logic room_o,

    // One output register per target
    output logic   [Targets-1:0] out_valid_o,
    output entry_t [Targets-1:0] out_entry_o,
    input  logic   [Targets-1:0] out_ready_i,

    // RLAST accepted by the host
    input logic              done_i,
    input logic [IdBits-1:0] done_id_i
);

  localparam int unsigned IndexBits = $clog2(Entries);
  localparam int unsigned CountBits = $clog2(Entries + 1);
  localparam int unsigned MaxLookBits = 8;
  localparam int unsigned LookBits = IdBits > MaxLookBits ? MaxLookBits : IdBits;
  localparam int unsigned LookEntries = 2 ** LookBits;
  localparam int unsigned Checks = 2;
  localparam int unsigned CheckIn = 0;
  localparam int unsigned CheckHeld = 1;
  localparam int unsigned FreedBits = $clog2(Targets + 2);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [LookBits-1:0] look_t;
  typedef logic [FreedBits-1:0] freed_t;

  // Pool
  entry_t [    Entries-1:0] entry_q;
  index_t [    Entries-1:0] next_q;
  logic   [    Entries-1:0] free_q;

  // Target lists
  index_t [    Targets-1:0] head_q;
  index_t [    Targets-1:0] tail_q;
  count_t [    Targets-1:0] count_q;

  // Output registers
  logic   [    Targets-1:0] out_valid_q;
  entry_t [    Targets-1:0] out_entry_q;

  // Held reads, chained per ID
  logic   [    Entries-1:0] held_q;
  logic   [    Entries-1:0] held_first_q;
  index_t [    Entries-1:0] held_next_q;
  count_t [LookEntries-1:0] held_count_q;
  index_t [LookEntries-1:0] held_tail_q;

  // Entries taken or promised to reads in the decode stages
  count_t                   reserved_q;
  freed_t                   freed_q;
  logic                     room_q;
  count_t                   reserved_next;

  // Held read checked this cycle
  logic                     candidate_valid_q;
  index_t                   candidate_q;
  logic   [     IdBits-1:0] candidate_id_q;
  logic   [ TargetBits-1:0] candidate_target_q;

  index_t                   alloc_index;
  logic                     alloc_none;
  logic                     in_fire;
  logic                     in_direct;
  logic                     in_take;
  logic                     in_bypass;
  logic                     held_move;
  logic                     both_push;
  logic   [    Entries-1:0] pick_pool;
  logic   [    Entries-1:0] pick_after;
  index_t                   pick_first;
  logic                     pick_first_none;
  index_t                   pick_next;
  logic                     pick_next_none;
  index_t                   pick;
  logic   [     Checks-1:0] allow;
  logic   [    Targets-1:0] in_push;
  logic   [    Targets-1:0] held_push;
  index_t [    Targets-1:0] first_index;
  index_t [    Targets-1:0] last_index;
  logic   [    Targets-1:0] out_free;
  logic   [    Targets-1:0] pop;
  logic   [    Targets-1:0] list_push;
  logic   [    Targets-1:0] list_pop;
  logic   [    Entries-1:0] released;

  // Free entry
  tcl_lzc #(
      .Bits    (Entries),
      .Trailing(1'b1)
  ) u_alloc (
      .in_i   (free_q),
      .count_o(alloc_index),
      .empty_o(alloc_none)
  );

  // Per-ID target rule, checked for the incoming read and the held candidate
  tcl_id_target #(
      .Cfg      (Cfg),
      .Checks   (Checks),
      .ExtraTake(1'b1)
  ) u_id_target (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .check_id_i    ({candidate_id_q, in_entry_i.id}),
      .check_target_i({candidate_target_q, in_entry_i.target}),
      .allow_o       (allow),
      .take_i        (in_take),
      .take_id_i     (in_entry_i.id),
      .take_target_i (in_entry_i.target),
      .extra_take_i  (held_move),
      .extra_id_i    (candidate_id_q),
      .extra_target_i(candidate_target_q),
      .done_i        (done_i),
      .done_id_i     (done_id_i)
  );

  // An incoming read and a held one can both go in one cycle. Their IDs differ, because a read
  // whose ID has held reads is held itself.
  assign held_move = candidate_valid_q && allow[CheckHeld];
  assign in_ready_o = !alloc_none;
  assign in_fire = in_valid_i && in_ready_o;
  assign in_direct = allow[CheckIn] && held_count_q[look_t'(in_entry_i.id)] == '0;
  assign in_take = in_fire && in_direct;

  // Entry reservation
  // Freed entries are counted a cycle late, which keeps the count an upper bound and the adder
  // off the pop path.
  assign reserved_next = reserved_q + count_t'(reserve_i) - count_t'(freed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      freed_q    <= '0;
      room_q     <= 1'b1;
    end else begin
      reserved_q <= reserved_next;
      freed_q    <= freed_t'($countones(pop)) + freed_t'(in_bypass);
      room_q     <= reserved_next < count_t'(Entries);
    end
  end

  assign room_o = room_q;

  // Output registers load from their list, or from a direct read when the list is empty
  always_comb begin
    for (int unsigned target = 0; target < Targets; target++) begin
      out_free[target] = !out_valid_q[target] || out_ready_i[target];
      pop[target] = out_free[target] && count_q[target] != '0;
    end
  end

  assign in_bypass = in_take && count_q[in_entry_i.target] == '0 && out_free[in_entry_i.target];

  // Pushes into the target lists
  // The incoming read goes first when both join one list. One accepted two cycles before the
  // RLAST that released the held read arrives in the held read's first possible cycle.
  always_comb begin
    for (int unsigned target = 0; target < Targets; target++) begin
      in_push[target] = in_take && !in_bypass && in_entry_i.target == TargetBits'(target);
      held_push[target] = held_move && candidate_target_q == TargetBits'(target);
      first_index[target] = in_push[target] ? alloc_index : candidate_q;
      last_index[target] = held_push[target] ? candidate_q : alloc_index;
      list_push[target] = in_push[target] || held_push[target];
      list_pop[target] = pop[target];
    end
  end

  assign both_push = held_move && in_take && !in_bypass && in_entry_i.target == candidate_target_q;

  // Pool entries
  always_ff @(posedge clk_i) begin
    if (in_fire && !in_bypass) begin
      entry_q[alloc_index] <= in_entry_i;
    end
    for (int unsigned target = 0; target < Targets; target++) begin
      // An empty list's tail is stale and may name a live entry of another list
      if (list_push[target] && count_q[target] != '0) begin
        next_q[tail_q[target]] <= first_index[target];
      end
    end
    if (both_push) begin
      next_q[alloc_index] <= candidate_q;
    end
  end

  always_comb begin
    released = '0;
    for (int unsigned target = 0; target < Targets; target++) begin
      if (pop[target]) begin
        released[head_q[target]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int unsigned index = 0; index < Entries; index++) begin
        if (released[index]) begin
          free_q[index] <= 1'b1;
        end else if (in_fire && !in_bypass && alloc_index == index_t'(index)) begin
          free_q[index] <= 1'b0;
        end
      end
    end
  end

  // List heads, tails and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned target = 0; target < Targets; target++) begin
        if (list_pop[target] && count_q[target] != count_t'(1)) begin
          head_q[target] <= next_q[head_q[target]];
        end else if (list_push[target] && (count_q[target] == '0 || list_pop[target])) begin
          head_q[target] <= first_index[target];
        end
        if (list_push[target]) begin
          tail_q[target] <= last_index[target];
        end
        count_q[target] <= count_q[target] + count_t'(in_push[target])
            + count_t'(held_push[target]) - count_t'(list_pop[target]);
      end
    end
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      for (int unsigned target = 0; target < Targets; target++) begin
        if (out_free[target]) begin
          out_valid_q[target] <= pop[target]
              || (in_bypass && in_entry_i.target == TargetBits'(target));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned target = 0; target < Targets; target++) begin
      if (pop[target]) begin
        out_entry_q[target] <= entry_q[head_q[target]];
      end else if (in_bypass && in_entry_i.target == TargetBits'(target)) begin
        out_entry_q[target] <= in_entry_i;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_entry_o = out_entry_q;

  // Held reads
  // A read joins the chain of its ID, and is its first when the ID has no other held read.
  // Moving the first read out promotes the next one of its ID. A read that joins its ID's chain
  // as the chain's only read moves out becomes the first instead, and the count stays.
  look_t held_in_look;
  look_t held_out_look;
  logic  held_join;
  logic  held_same_look;

  assign held_in_look = look_t'(in_entry_i.id);
  assign held_out_look = look_t'(candidate_id_q);
  assign held_join = in_fire && !in_direct;
  assign held_same_look = held_join && held_move && held_in_look == held_out_look;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_first_q <= '0;
      held_count_q <= '0;
    end else begin
      if (held_join) begin
        held_q[alloc_index] <= 1'b1;
        held_first_q[alloc_index] <= held_count_q[held_in_look] == '0
            || (held_same_look && held_count_q[held_in_look] == count_t'(1));
      end
      if (held_join && !held_same_look) begin
        held_count_q[held_in_look] <= held_count_q[held_in_look] + 1'b1;
      end
      if (held_move && !held_same_look) begin
        held_count_q[held_out_look] <= held_count_q[held_out_look] - 1'b1;
      end
      if (held_move) begin
        held_q[candidate_q] <= 1'b0;
        held_first_q[candidate_q] <= 1'b0;
        if (held_count_q[held_out_look] != count_t'(1)) begin
          held_first_q[held_next_q[candidate_q]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_join) begin
      held_tail_q[held_in_look] <= alloc_index;
      if (held_count_q[held_in_look] != '0) begin
        held_next_q[held_tail_q[held_in_look]] <= alloc_index;
      end
    end
  end

  // Candidates in rotation, the one after the current first
  always_comb begin
    pick_pool = held_first_q;
    if (held_move) begin
      pick_pool[candidate_q] = 1'b0;
    end
    for (int unsigned index = 0; index < Entries; index++) begin
      pick_after[index] = pick_pool[index] && index_t'(index) > candidate_q;
    end
  end

  tcl_lzc #(
      .Bits    (Entries),
      .Trailing(1'b1)
  ) u_pick_first (
      .in_i   (pick_pool),
      .count_o(pick_first),
      .empty_o(pick_first_none)
  );

  tcl_lzc #(
      .Bits    (Entries),
      .Trailing(1'b1)
  ) u_pick_next (
      .in_i   (pick_after),
      .count_o(pick_next),
      .empty_o(pick_next_none)
  );

  assign pick = pick_next_none ? pick_first : pick_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
      candidate_q <= '0;
    end else begin
      candidate_valid_q <= !pick_first_none;
      candidate_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    candidate_id_q <= entry_q[pick].id;
    candidate_target_q <= entry_q[pick].target;
  end

  if (IdBits > LookBits) begin : gen_unused_id
    logic unused_id;
    assign unused_id = ^candidate_id_q[IdBits-1:LookBits];
  end

`ifndef SYNTHESIS
  // Every entry is free or on exactly one list
  int unsigned listed;
  always_comb begin
    listed = 0;
    for (int unsigned target = 0; target < Targets; target++) begin
      listed += 32'(count_q[target]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) listed + 32'($countones(
      held_q
  )) + 32'($countones(
      free_q
  )) == Entries)
  else $error("read queue lost or duplicated an entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate_valid_q |-> held_first_q[candidate_q] && held_q[candidate_q]
      && candidate_id_q == entry_q[candidate_q].id
      && candidate_target_q == entry_q[candidate_q].target)
  else $error("held candidate is not the first held read of its ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_first_q & ~held_q) == '0)
  else $error("first flag on a read that is not held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_entry_i
  ))
  else $error("queued read changed while stalled");

  // Reservation
  // A decoded read never waits, so no read released from the held set can pass it on the way
  // to its list.
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o)
  else $error("decoded read found no free entry");

  // Reads between the AR handshake and the pool
  int unsigned decoding_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoding_q <= 0;
    end else begin
      decoding_q <= decoding_q + 32'(reserve_i) - 32'(in_fire);
    end
  end

  // Every reservation is an entry in use, a read in the decode stages or a return not yet
  // counted, so a reservation that is never given back fails here at once.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(reserved_q) <= Entries && 32'(reserved_q) == Entries - 32'($countones(
      free_q
  )) + decoding_q + 32'(freed_q))
  else $error("read queue reservation count out of step with the pool");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> room_q)
  else $error("AR accepted with no entry left");

  for (genvar target = 0; target < Targets; target++) begin : gen_out_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o[target] && !out_ready_i[target] |=> out_valid_o[target] && $stable(
        out_entry_o[target]
    ))
    else $error("queued read changed while offered");

    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[target] |-> !free_q[head_q[target]])
    else $error("read queue popped a free entry");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire && !in_bypass |-> free_q[alloc_index])
  else $error("read queue allocated a busy entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_move |-> held_count_q[held_out_look] != '0)
  else $error("held count lost a read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) held_join |-> !held_q[alloc_index])
  else $error("held read placed on a held entry");

  // Held counts of the incoming and the candidate's ID against the held set
  int unsigned held_of_in;
  int unsigned held_of_out;
  always_comb begin
    held_of_in  = 0;
    held_of_out = 0;
    for (int unsigned index = 0; index < Entries; index++) begin
      if (held_q[index] && look_t'(entry_q[index].id) == held_in_look) begin
        held_of_in++;
      end
      if (held_q[index] && look_t'(entry_q[index].id) == held_out_look) begin
        held_of_out++;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_valid_i |-> 32'(held_count_q[held_in_look]) == held_of_in)
      and (candidate_valid_q |-> 32'(held_count_q[held_out_look]) == held_of_out))
  else $error("held count differs from the held reads of its ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> 32'(in_entry_i.target) < Targets)
  else $error("queued read with a target out of range");
`endif

endmodule
