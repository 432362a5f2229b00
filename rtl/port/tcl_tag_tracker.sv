// Tag and timeout tracker of one port
//
// Tags are handed out from two free lists, the second holding tags 256 and up for 10-bit tag
// mode, under the port's tag limit. Each issued piece is kept in an issue table for the
// reassembly engine, and the tag's state sits in flops that six owners write, each only out of
// its own states. A timer wheel expires waiting tags and frees quarantined ones. The answer of a
// configuration write shares the wheel's slot of the free lists and goes first, and the wheel
// visits its tag again. A tag whose request can no longer be answered by the link is void, and
// it skips quarantine at retire and leaves it at the hand's next visit. While the port lends
// tags, a piece that finds both lists empty borrows a quarantined tag, which goes back to
// quarantine with its own end once the piece is answered.
module tcl_tag_tracker #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    parameter type tag_issue_t = logic,
    parameter type tag_event_t = logic,
    parameter type tag_write_t = logic,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag limit, 10-bit enable, timer and CRS delay fields are used here.
    input  tcl_pkg::tcl_port_ctrl_t                         ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                            contained_i,
    input  logic                                            link_lost_i,
    input  logic                                            lend_i,
    output logic                                            free_valid_o,
    output logic                    [          TagBits-1:0] free_tag_o,
    input  logic                                            issue_valid_i,
    input  tag_issue_t                                      issue_i,
    input  logic                    [          TagBits-1:0] entry_read_tag_i,
    output tag_issue_t                                      entry_read_o,
    output tcl_pkg::tcl_tag_state_e [         Cfg.tags-1:0] tag_state_o,
    input  tag_write_t                                      rmw_write_i,
    input  tag_write_t                                      pick_write_i,
    input  tag_write_t                                      retire_write_i,
    input  tag_write_t                                      answer_write_i,
    output logic                                            expire_valid_o,
    output tag_event_t                                      expire_o,
    input  logic                                            expire_ready_i,
    input  logic                                            crs_wait_valid_i,
    input  logic                    [          TagBits-1:0] crs_wait_tag_i,
    output logic                    [tcl_pkg::MaxTagBits:0] outstanding_o,
    output logic                                            tick_o
);

  import tcl_pkg::*;

  localparam int unsigned Tags = Cfg.tags;
  localparam int unsigned ShortTags = Tags < 256 ? Tags : 256;
  localparam int unsigned LongTags = Tags - ShortTags;
  localparam int unsigned ShortCountBits = $clog2(ShortTags + 1);
  localparam int unsigned LongCountBits = LongTags > 0 ? $clog2(LongTags + 1) : 1;
  localparam int unsigned LimitBits = MaxTagBits + 1;
  localparam int unsigned StateBits = $bits(tcl_tag_state_e);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [LimitBits-1:0] limit_t;

  // Owner writes
  logic issue_write;
  tag_t issue_tag;
  logic retire_free;
  logic answer_free;
  logic hand_free;
  tag_t hand_tag;
  logic slot_free;
  tag_t slot_tag;
  logic hand_ready;

  assign issue_write = issue_valid_i;
  assign issue_tag   = issue_i.tag;

  // Loans
  logic list_valid;
  logic loan_valid;
  tag_t loan_tag;
  logic take_loan;
  logic lend;

  assign take_loan = !list_valid;
  assign lend = issue_write && take_loan;

  // Void requests. A piece issued while contained never reaches the link, because the
  // non-posted queue drops it, and once the link has been down while contained nothing sent
  // before can be answered. A lent tag keeps the flag of the request it was quarantined for.
  logic [Tags-1:0] void_q;
  logic [Tags-1:0] lent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      void_q <= '0;
      lent_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (issue_write && issue_tag == tag_t'(tag) && !lend) void_q[tag] <= contained_i;
        else if (link_lost_i) void_q[tag] <= 1'b1;
        if (issue_write && issue_tag == tag_t'(tag)) lent_q[tag] <= lend;
      end
    end
  end

  assign answer_free = answer_write_i.valid && answer_write_i.state == TAG_FREE &&
      !lent_q[answer_write_i.tag];

  // Second free list slot, the answer ahead of the hand
  assign slot_free = answer_free || hand_free;
  assign slot_tag = answer_free ? answer_write_i.tag : hand_tag;
  assign hand_ready = !answer_free;

  // Tag state, one write enable per owner
  tcl_tag_state_e [Tags-1:0] state_q;
  tcl_tag_state_e [Tags-1:0] state_d;
  logic           [Tags-1:0] issue_hit;
  logic           [Tags-1:0] rmw_hit;
  logic           [Tags-1:0] pick_hit;
  logic           [Tags-1:0] retire_hit;
  logic           [Tags-1:0] answer_hit;
  logic           [Tags-1:0] hand_hit;

  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      issue_hit[tag] = issue_write && issue_tag == tag_t'(tag);
      rmw_hit[tag] = rmw_write_i.valid && rmw_write_i.tag == tag_t'(tag);
      pick_hit[tag] = pick_write_i.valid && pick_write_i.tag == tag_t'(tag);
      retire_hit[tag] = retire_write_i.valid && retire_write_i.tag == tag_t'(tag);
      answer_hit[tag] = answer_write_i.valid && answer_write_i.tag == tag_t'(tag);
      hand_hit[tag] = hand_free && hand_tag == tag_t'(tag);
      state_d[tag] = tcl_tag_state_e'(({StateBits{issue_hit[tag]}} & StateBits'(TAG_WAITING))
          | ({StateBits{rmw_hit[tag]}} & StateBits'(rmw_write_i.state))
          | ({StateBits{pick_hit[tag]}} & StateBits'(pick_write_i.state))
          | ({StateBits{retire_hit[tag]}} & StateBits'(void_q[tag] ? TAG_FREE
              : lent_q[tag] ? TAG_QUARANTINED : retire_write_i.state))
          | ({StateBits{answer_hit[tag]}} & StateBits'(lent_q[tag] ? TAG_QUARANTINED
              : answer_write_i.state))
          | ({StateBits{hand_hit[tag]}} & StateBits'(TAG_FREE)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < Tags; tag++) state_q[tag] <= TAG_FREE;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (issue_hit[tag] || rmw_hit[tag] || pick_hit[tag] || retire_hit[tag] || answer_hit[tag] ||
            hand_hit[tag]) begin
          state_q[tag] <= state_d[tag];
        end
      end
    end
  end

  assign tag_state_o = state_q;

  // Retire return, one cycle behind the state write. The retire reaches us late in the cycle,
  // so the free list push starts from a register. The tag's state flop, just written by the
  // retire alone, says whether it was freed, which spares a lookup of the void and lent flags.
  logic retire_valid_q;
  tag_t retire_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_tag_q   <= '0;
    end else begin
      retire_valid_q <= retire_write_i.valid;
      if (retire_write_i.valid) retire_tag_q <= retire_write_i.tag;
    end
  end

  assign retire_free = retire_valid_q && state_q[retire_tag_q] == TAG_FREE;

  // Run-time limits
  limit_t limit_q;
  logic   long_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q       <= limit_t'(Tags);
      long_enable_q <= 1'b0;
    end else begin
      limit_q <= ctrl_i.tag_limit == '0 || ctrl_i.tag_limit > limit_t'(Tags) ? limit_t'(Tags)
          : ctrl_i.tag_limit;
      long_enable_q <= ctrl_i.ten_bit_tags;
    end
  end

  // Outstanding tags
  limit_t outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + limit_t'(issue_write && !lend) - limit_t'(retire_free)
          - limit_t'(slot_free);
    end
  end

  assign outstanding_o = outstanding_q;

  // Free lists, returns routed by tag range
  logic [               1:0] short_push;
  logic [               1:0] long_push;
  logic                      short_valid;
  tag_t                      short_tag;
  logic [ShortCountBits-1:0] short_count;
  logic                      long_valid;
  tag_t                      long_tag;
  logic [ LongCountBits-1:0] long_count;
  logic                      take_short;

  assign short_push = {slot_free && 32'(slot_tag) < 256, retire_free && 32'(retire_tag_q) < 256};
  assign long_push  = {slot_free, retire_free} & ~short_push;

  tcl_tag_free_list #(
      .TagBits(TagBits),
      .Base   (0),
      .Count  (ShortTags)
  ) u_short_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(short_push),
      .push_tag_i  ({slot_tag, retire_tag_q}),
      .head_valid_o(short_valid),
      .head_tag_o  (short_tag),
      .pop_i       (issue_write && take_short),
      .free_count_o(short_count)
  );

  if (LongTags > 0) begin : gen_long_list
    tcl_tag_free_list #(
        .TagBits(TagBits),
        .Base   (256),
        .Count  (LongTags)
    ) u_long_list (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(long_push),
        .push_tag_i  ({slot_tag, retire_tag_q}),
        .head_valid_o(long_valid),
        .head_tag_o  (long_tag),
        .pop_i       (issue_write && !take_short && !take_loan),
        .free_count_o(long_count)
    );
  end else begin : gen_no_long_list
    logic unused_long_push;
    assign unused_long_push = |long_push;
    assign long_valid = 1'b0;
    assign long_tag = '0;
    assign long_count = '0;
  end

  // Head offered to the request engine, a loan only when both lists are empty. The limit is
  // for the device, and a contained port sends no request.
  assign take_short = short_valid;
  assign list_valid = short_valid || (long_enable_q && long_valid);
  assign free_valid_o = (outstanding_q < limit_q || contained_i) && list_valid
      || lend_i && loan_valid;
  assign free_tag_o = take_loan ? loan_tag : take_short ? short_tag : long_tag;

  // Issue table. The reassembly engine reads a tag only after it was issued, so it never
  // needs the entry written in the same cycle.
  logic [$bits(tag_issue_t)-1:0] entry_read;

  tcl_ram_1r1w #(
      .Words          (Tags),
      .Bits           ($bits(tag_issue_t)),
      .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
  ) u_issue_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (issue_write),
      .waddr_i(issue_tag),
      .wdata_i(issue_i),
      .re_i   (1'b1),
      .raddr_i(entry_read_tag_i),
      .rdata_o(entry_read)
  );

  assign entry_read_o = tag_issue_t'(entry_read);

  // Timer wheel
  tcl_timer_wheel #(
      .Cfg        (Cfg),
      .tag_event_t(tag_event_t)
  ) u_timer_wheel (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timeout_ticks_i (ctrl_i.timeout_ticks),
      .tick_prescaler_i(ctrl_i.tick_prescaler),
      .crs_delay_i     (ctrl_i.crs_retry_delay),
      .crs_wait_valid_i(crs_wait_valid_i),
      .crs_wait_tag_i  (crs_wait_tag_i),
      .issue_valid_i   (issue_write),
      .issue_tag_i     (issue_tag),
      .issue_lent_i    (lend),
      .tag_state_i     (state_q),
      .tag_void_i      (void_q),
      .tag_lent_i      (lent_q),
      .free_valid_o    (hand_free),
      .free_tag_o      (hand_tag),
      .free_ready_i    (hand_ready),
      .lend_i          (lend_i),
      .loan_valid_o    (loan_valid),
      .loan_tag_o      (loan_tag),
      .expire_valid_o  (expire_valid_o),
      .expire_o        (expire_o),
      .expire_ready_i  (expire_ready_i),
      .tick_o          (tick_o)
  );

`ifndef SYNTHESIS
  // Pairs of owners that write one tag in the same cycle
  logic owner_clash;

  always_comb begin
    logic [5:0] valid;
    tag_t       tags  [6];
    valid = {
      issue_write,
      rmw_write_i.valid,
      pick_write_i.valid,
      retire_write_i.valid,
      answer_write_i.valid,
      hand_free
    };
    tags = '{
        issue_tag,
        rmw_write_i.tag,
        pick_write_i.tag,
        retire_write_i.tag,
        answer_write_i.tag,
        hand_tag
    };
    owner_clash = 1'b0;
    for (int first = 0; first < 6; first++) begin
      for (int second = first + 1; second < 6; second++) begin
        if (valid[5-first] && valid[5-second] && tags[first] == tags[second]) owner_clash = 1'b1;
      end
    end
  end

  // Configuration writes, the only tags that the answer owner moves
  logic [Tags-1:0] cfg_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_write_q <= '0;
    end else if (issue_write) begin
      cfg_write_q[issue_tag] <= issue_i.write;
    end
  end

  one_writer_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owner_clash);

  // Each owner moves tags only out of its own states
  issue_from_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_write && !lend |-> state_q[issue_tag] == TAG_FREE);

  lend_from_quarantine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lend |-> lend_i && contained_i && state_q[issue_tag] == TAG_QUARANTINED);

  lent_tag_back_to_quarantine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_write_i.valid && lent_q[retire_write_i.tag] && !void_q[retire_write_i.tag] |=>
      !retire_free);

  issue_takes_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_write |-> free_valid_o && issue_tag == free_tag_o);

  rmw_from_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_write_i.valid && state_q[rmw_write_i.tag] == TAG_WAITING |->
      rmw_write_i.state inside {TAG_COMPLETE, TAG_FAILED, TAG_RETRY});

  rmw_from_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_write_i.valid && state_q[rmw_write_i.tag] == TAG_RETRY |->
      rmw_write_i.state inside {TAG_WAITING, TAG_FAILED});

  rmw_owns_waiting_and_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_write_i.valid |-> state_q[rmw_write_i.tag] inside {TAG_WAITING, TAG_RETRY});

  pick_from_complete_or_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_write_i.valid |->
      (state_q[pick_write_i.tag] == TAG_COMPLETE || state_q[pick_write_i.tag] == TAG_FAILED) &&
      pick_write_i.state == TAG_STREAMING);

  retire_from_streaming :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_write_i.valid |-> state_q[retire_write_i.tag] == TAG_STREAMING &&
      (retire_write_i.state == TAG_FREE || retire_write_i.state == TAG_QUARANTINED));

  answer_from_complete_or_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_write_i.valid |-> cfg_write_q[answer_write_i.tag] &&
      (state_q[answer_write_i.tag] == TAG_COMPLETE || state_q[answer_write_i.tag] == TAG_FAILED) &&
      (answer_write_i.state == TAG_FREE || answer_write_i.state == TAG_QUARANTINED));

  answer_before_hand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(answer_free && hand_free));

  hand_from_quarantined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hand_free |-> state_q[hand_tag] == TAG_QUARANTINED);

  // Issue table reads and writes meet only on a free tag, whose entry nobody reads, or on a
  // lent one, whose receive path has drained
  entry_collision_on_free_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_write && entry_read_tag_i == issue_tag |-> state_q[issue_tag] == TAG_FREE || lend);

  // Free lists: the head is free, and every tag is either listed or outstanding
  head_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && !take_loan |-> state_q[free_tag_o] == TAG_FREE);

  tags_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding_q) + 32'(short_count) + 32'(long_count) == Tags);

  long_tags_need_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && 32'(free_tag_o) >= 256 |-> long_enable_q);

  under_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_write && !contained_i |-> outstanding_q < limit_q);

  void_retire_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_write_i.valid && void_q[retire_write_i.tag] |=> retire_free);

  // The retire's return is read from the state flop it wrote
  logic retire_frees_tag;

  assign retire_frees_tag = void_q[retire_write_i.tag] ||
      retire_write_i.state == TAG_FREE && !lent_q[retire_write_i.tag];

  retire_return_as_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_write_i.valid |=> retire_free == $past(
      retire_frees_tag
  ));

  state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q));

  // Formal properties, as proved in dv/formal/tag_tracker
  logic [LimitBits-1:0] busy_tags;
  logic [LimitBits-1:0] quarantined_tags;
  logic [     Tags-1:0] settled;

  always_comb begin
    busy_tags = '0;
    quarantined_tags = '0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      busy_tags = busy_tags + LimitBits'(state_q[tag] != TAG_FREE);
      quarantined_tags = quarantined_tags + LimitBits'(state_q[tag] == TAG_QUARANTINED);
      settled[tag] = state_q[tag] == TAG_FREE || state_q[tag] == TAG_QUARANTINED;
    end
  end

  // A retired tag counts as outstanding until its return reaches the free list
  outstanding_counts_busy_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q == busy_tags + LimitBits'(retire_free));

  quarantined_offered_only_as_loan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && state_q[free_tag_o] == TAG_QUARANTINED |-> lend_i && take_loan);

  idle_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q == quarantined_tags |-> &settled);

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_step_checks
    step_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_q[tag] != $past(
        state_q[tag]
    ) |-> $past(
        state_q[tag]
    ) == TAG_FREE && state_q[tag] == TAG_WAITING || $past(
        state_q[tag]
    ) == TAG_WAITING && state_q[tag] inside {TAG_COMPLETE, TAG_FAILED, TAG_RETRY} || $past(
        state_q[tag]
    ) == TAG_RETRY && state_q[tag] inside {TAG_WAITING, TAG_FAILED} || $past(
        state_q[tag]
    ) inside {TAG_COMPLETE, TAG_FAILED} && state_q[tag] == TAG_STREAMING || $past(
        state_q[tag]
    ) inside {TAG_COMPLETE, TAG_FAILED} && state_q[tag] inside {TAG_FREE, TAG_QUARANTINED} && $past(
        cfg_write_q[tag]
    ) || $past(
        state_q[tag]
    ) == TAG_STREAMING && state_q[tag] inside {TAG_FREE, TAG_QUARANTINED} || $past(
        state_q[tag]
    ) == TAG_QUARANTINED && state_q[tag] == TAG_FREE || $past(
        state_q[tag]
    ) == TAG_QUARANTINED && state_q[tag] == TAG_WAITING && $past(
        lend && issue_tag == tag_t'(tag)
    ));
  end

  // A returned tag joins its list's count one cycle after the push and reaches the head two
  // cycles later, after the bank read
  logic head_wanted;

  assign head_wanted = (short_count != '0 || long_enable_q && long_count != '0) &&
      outstanding_q < limit_q && !free_valid_o;

  free_tag_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(head_wanted && $past(head_wanted) && $past(head_wanted, 2)));

  initial begin
    assert (tcl_is_pow2(Tags) && Tags >= 32 && Tags <= 1024)
    else $error("tcl_tag_tracker: tags must be a power of two from 32 to 1024");
  end
`endif

endmodule
