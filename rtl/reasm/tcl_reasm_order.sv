// Per-ID order of the reassembly engine. Tags of one AXI ID form a chain in
// issue order, and only the head of a chain may enter the ready FIFO, once it
// is done. The pop of a head picks it and promotes the next tag in the same
// cycle, so a done successor leaves in the cycle after. A tag that commits in
// the very cycle it is promoted is caught by a direct compare, so it enters
// the FIFO exactly once. The tail of every ID sits in a RAM, so a new tag is
// linked in the cycle after it issues, and a pick of the tail in that cycle is
// compared directly. An open flag per ID says whether that tail is still
// unpicked. The successor and the ID of every tag sit in RAMs as well, read in
// the cycle before the tag reaches the FIFO output. A configuration write
// joins no chain and enters the FIFO on its own once done. A tag released from
// the posted barrier commits on an input of its own, beside a commit that passes
// the barrier, so up to three tags enter the FIFO in one cycle.
module tcl_reasm_order #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned Ids = 2 ** IdBits
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               issue_valid_i,
    input  logic [TagBits-1:0] issue_tag_i,
    input  logic [ IdBits-1:0] issue_id_i,
    input  logic               issue_write_i,
    input  logic               commit_valid_i,
    input  logic [TagBits-1:0] commit_tag_i,
    input  logic               release_valid_i,
    input  logic [TagBits-1:0] release_tag_i,
    output logic               ready_valid_o,
    output logic [TagBits-1:0] ready_tag_o,
    input  logic               ready_pop_i,
    output logic               write_done_valid_o,
    output logic [TagBits-1:0] write_done_tag_o
);

  localparam int unsigned CountBits = TagBits + 1;
  localparam int unsigned Pushes = 3;

  logic [   Tags-1:0] has_next_q;
  logic [   Tags-1:0] at_head_q;
  logic [   Tags-1:0] done_q;
  logic [   Tags-1:0] solo_q;
  logic [    Ids-1:0] open_q;
  logic               chain_issue;
  logic               link_valid_q;
  logic [TagBits-1:0] link_tag_q;
  logic [ IdBits-1:0] link_id_q;
  logic [TagBits-1:0] link_tail;
  logic               link_write;
  logic [TagBits-1:0] next_tag;
  logic [TagBits-1:0] next_rdata;
  logic [ IdBits-1:0] pick_id;
  logic               tail_pick;
  logic               upcoming_valid;
  logic [TagBits-1:0] upcoming_tag;
  logic               link_write_q;
  logic [TagBits-1:0] link_waddr_q;
  logic [TagBits-1:0] link_wdata_q;

  logic               pick;
  logic [TagBits-1:0] pick_tag;
  logic               pick_is_tail;
  logic               successor;
  logic               promote;
  logic [TagBits-1:0] promote_tag;
  logic               promote_done;
  logic               chain_live;
  logic               push_commit;
  logic               push_promote;
  logic               push_release;
  logic               commit_at_head;
  logic               commit_promoted;
  logic               release_at_head;
  logic               release_promoted;
  logic [ Pushes-1:0] push_stay;
  logic [ Pushes-1:0] push_popped;

  // Pick and promotion at the pop. The successor of the output tag was read in the cycle
  // before, and the pushes are formed for both outcomes, so the sequencer's late pop decision
  // only selects.
  assign pick = ready_pop_i && ready_valid_o;
  assign pick_tag = ready_tag_o;
  assign pick_is_tail = !has_next_q[pick_tag];
  assign successor = ready_valid_o && !pick_is_tail;
  assign promote = pick && successor;
  assign promote_tag = next_tag;
  assign promote_done = done_q[promote_tag];

  // A commit or a release that meets the promotion of its tag pushes once, on its own side. In
  // the FIFO the commit goes first, then the promotion, then the release.
  assign commit_at_head = commit_valid_i && at_head_q[commit_tag_i];
  assign commit_promoted = commit_valid_i && successor && promote_tag == commit_tag_i;
  assign release_at_head = release_valid_i && at_head_q[release_tag_i];
  assign release_promoted = release_valid_i && successor && promote_tag == release_tag_i;
  assign push_stay = {release_at_head, 1'b0, commit_at_head};
  assign push_popped = {
    release_at_head || release_promoted,
    successor && promote_done,
    commit_at_head || commit_promoted
  };
  assign push_commit = ready_pop_i ? push_popped[0] : push_stay[0];
  assign push_promote = ready_pop_i && push_popped[1];
  assign push_release = ready_pop_i ? push_popped[2] : push_stay[2];

  // Tail of the issuing ID, read in the issue cycle and used in the link cycle. The old tail
  // still leads a live chain only while its ID is open, and a chain whose tail is picked in the
  // link cycle takes the new tag as its head.
  assign chain_issue = issue_valid_i && !issue_write_i;

  tcl_ram_1r1w #(
      .Words          (Ids),
      .Bits           (TagBits),
      .ReadDuringWrite(tcl_common_pkg::RdwOldData)
  ) u_tails (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (chain_issue),
      .waddr_i(issue_id_i),
      .wdata_i(issue_tag_i),
      .re_i   (chain_issue),
      .raddr_i(issue_id_i),
      .rdata_o(link_tail)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_tag_q <= '0;
      link_id_q <= '0;
    end else begin
      link_valid_q <= chain_issue;
      if (chain_issue) begin
        link_tag_q <= issue_tag_i;
        link_id_q  <= issue_id_i;
      end
    end
  end

  assign chain_live = link_valid_q && link_tail != link_tag_q && open_q[link_id_q] &&
      !(pick && pick_tag == link_tail);

  // An ID is open from the link of its newest tag to the pick of that tag. A link and a pick
  // that meet on one ID leave it open, since the linked tag is then the unpicked tail.
  assign tail_pick = pick && !has_next_q[pick_tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (tail_pick) open_q[pick_id] <= 1'b0;
      if (link_valid_q) open_q[link_id_q] <= 1'b1;
    end
  end

  // Chains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_head_q <= '0;
      done_q <= '0;
      solo_q <= '0;
      has_next_q <= '0;
    end else begin
      if (pick) at_head_q[pick_tag] <= 1'b0;
      if (promote) at_head_q[promote_tag] <= 1'b1;
      if (commit_valid_i) done_q[commit_tag_i] <= 1'b1;
      if (release_valid_i) done_q[release_tag_i] <= 1'b1;
      if (issue_valid_i) begin
        done_q[issue_tag_i] <= 1'b0;
        solo_q[issue_tag_i] <= issue_write_i;
        has_next_q[issue_tag_i] <= 1'b0;
      end
      if (link_valid_q) begin
        at_head_q[link_tag_q] <= !chain_live;
        if (chain_live) has_next_q[link_tail] <= 1'b1;
      end
    end
  end

  // ID of every chained tag, read for the tag that reaches the FIFO output. That tag is done,
  // so it is never the one being issued.
  tcl_ram_1r1w #(
      .Words          (Tags),
      .Bits           (IdBits),
      .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
  ) u_ids (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (chain_issue),
      .waddr_i(issue_tag_i),
      .wdata_i(issue_id_i),
      .re_i   (upcoming_valid),
      .raddr_i(upcoming_tag),
      .rdata_o(pick_id)
  );

  // Successor of every tag, read for the tag that reaches the FIFO output. A link to that tag
  // made in the read cycle is forwarded from a register next to the RAM instead of through the
  // wrapper's bypass, to keep its compare off the read address. A link made while the tag sits
  // at the output is caught by the next read, and a link to the picked tag in the pick cycle
  // goes to the new head instead.
  assign link_write = link_valid_q && chain_live;

  tcl_ram_1r1w #(
      .Words          (Tags),
      .Bits           (TagBits),
      .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
  ) u_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (link_write),
      .waddr_i(link_tail),
      .wdata_i(link_tag_q),
      .re_i   (upcoming_valid),
      .raddr_i(upcoming_tag),
      .rdata_o(next_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_write_q <= 1'b0;
      link_waddr_q <= '0;
      link_wdata_q <= '0;
    end else begin
      link_write_q <= link_write;
      if (link_write) begin
        link_waddr_q <= link_tail;
        link_wdata_q <= link_tag_q;
      end
    end
  end

  assign next_tag = link_write_q && link_waddr_q == ready_tag_o ? link_wdata_q : next_rdata;

  // Configuration writes. A write is never at a head, so it pushes nothing, and one
  // configuration request per port means at most one write is done at a time.
  logic write_commit;
  logic write_release;

  assign write_commit = commit_valid_i && solo_q[commit_tag_i];
  assign write_release = release_valid_i && solo_q[release_tag_i];
  assign write_done_valid_o = write_commit || write_release;
  assign write_done_tag_o = write_commit ? commit_tag_i : release_tag_i;

  // Ready FIFO, three pushes per cycle
  tcl_reasm_ready #(
      .Cfg(Cfg)
  ) u_ready (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    ({push_popped, push_stay}),
      .push_tag_i      ({release_tag_i, promote_tag, commit_tag_i}),
      .ready_valid_o   (ready_valid_o),
      .ready_tag_o     (ready_tag_o),
      .ready_pop_i     (ready_pop_i),
      .upcoming_valid_o(upcoming_valid),
      .upcoming_tag_o  (upcoming_tag)
  );

`ifndef SYNTHESIS
  logic [Tags-1:0] queued_q;
  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] pushes;

  assign pushes = CountBits'(push_commit) + CountBits'(push_promote) + CountBits'(push_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + pushes - CountBits'(ready_pop_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (issue_valid_i) queued_q[issue_tag_i] <= 1'b0;
      if (push_commit) queued_q[commit_tag_i] <= 1'b1;
      if (push_promote) queued_q[promote_tag] <= 1'b1;
      if (push_release) queued_q[release_tag_i] <= 1'b1;
    end
  end

  enter_once_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_commit |-> !queued_q[commit_tag_i])
  else $error("tcl_reasm_order: tag %0d entered the ready FIFO twice", commit_tag_i);

  enter_once_promote :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_promote |-> !queued_q[promote_tag])
  else $error("tcl_reasm_order: tag %0d entered the ready FIFO twice", promote_tag);

  enter_once_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_release |-> !queued_q[release_tag_i])
  else $error("tcl_reasm_order: tag %0d entered the ready FIFO twice", release_tag_i);

  one_push_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(push_commit && push_promote && commit_tag_i == promote_tag) &&
      !(push_commit && push_release && commit_tag_i == release_tag_i) &&
      !(push_promote && push_release && promote_tag == release_tag_i));

  fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q + pushes <= CountBits'(Tags));

  fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_pop_i |-> ready_valid_o);

  commit_release_and_promotion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_commit && push_promote && push_release);

  picked_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> at_head_q[pick_tag]);

  commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> !done_q[commit_tag_i]);

  release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> !done_q[release_tag_i] &&
      !(commit_valid_i && commit_tag_i == release_tag_i));

  linked_before_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> !(link_valid_q && link_tag_q == commit_tag_i));

  linked_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> !(link_valid_q && link_tag_q == release_tag_i));

  issue_of_idle_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> !at_head_q[issue_tag_i]);

  // The tag at the output had its successor and ID read in the cycle before, and a promotion
  // takes the successor last linked to the picked tag
  logic               lookup_q;
  logic [TagBits-1:0] lookup_tag_q;
  logic [TagBits-1:0] successor_q  [Tags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      lookup_tag_q <= '0;
      for (int unsigned tag = 0; tag < Tags; tag++) successor_q[tag] <= '0;
    end else begin
      lookup_q <= upcoming_valid;
      lookup_tag_q <= upcoming_tag;
      if (link_write) successor_q[link_tail] <= link_tag_q;
    end
  end

  output_looked_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o |-> lookup_q && lookup_tag_q == ready_tag_o);

  promote_takes_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      promote |-> promote_tag == successor_q[pick_tag]);

  // Formal property, as proved in dv/formal/reasm_order. Every chained tag keeps its issue number
  // within its ID, and each ID's tags must leave the ready FIFO in that order.
  logic [     Tags-1:0] chained_q;
  logic [   IdBits-1:0] chain_id_q    [Tags];
  logic [CountBits-1:0] issue_number_q[Tags];
  logic [CountBits-1:0] issued_q      [ Ids];
  logic [CountBits-1:0] popped_q      [ Ids];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chained_q <= '0;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        chain_id_q[tag] <= '0;
        issue_number_q[tag] <= '0;
      end
      for (int unsigned id = 0; id < Ids; id++) begin
        issued_q[id] <= '0;
        popped_q[id] <= '0;
      end
    end else begin
      if (ready_pop_i && ready_valid_o && chained_q[ready_tag_o]) begin
        popped_q[chain_id_q[ready_tag_o]] <= popped_q[chain_id_q[ready_tag_o]] + 1'b1;
      end
      if (issue_valid_i) begin
        chained_q[issue_tag_i] <= !issue_write_i;
        chain_id_q[issue_tag_i] <= issue_id_i;
        issue_number_q[issue_tag_i] <= issued_q[issue_id_i];
        if (!issue_write_i) issued_q[issue_id_i] <= issued_q[issue_id_i] + 1'b1;
      end
    end
  end

  only_done_tags_leave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_pop_i && ready_valid_o |-> done_q[ready_tag_o]);

  id_leaves_in_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_pop_i && ready_valid_o && chained_q[ready_tag_o] |->
      issue_number_q[ready_tag_o] == popped_q[chain_id_q[ready_tag_o]]);

  // A done tag enters the ready FIFO in the cycle it is done, whether it passed the barrier or
  // was released from it, or in the pop cycle of the last earlier read of its ID. With the row
  // write's bound in the engine, this is the property of dv/formal/reasm_latency.
  logic [Tags-1:0] done_waiting;
  logic [Tags-1:0] pushed_now;
  logic [Tags-1:0] behind_earlier;

  always_comb begin
    pushed_now = '0;
    if (push_commit) pushed_now[commit_tag_i] = 1'b1;
    if (push_promote) pushed_now[promote_tag] = 1'b1;
    if (push_release) pushed_now[release_tag_i] = 1'b1;
    done_waiting = done_q & ~queued_q;
    if (commit_valid_i) done_waiting[commit_tag_i] = !queued_q[commit_tag_i];
    if (release_valid_i) done_waiting[release_tag_i] = !queued_q[release_tag_i];
    done_waiting = done_waiting & ~solo_q;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      behind_earlier[tag] = chained_q[tag] && issue_number_q[tag] != popped_q[chain_id_q[tag]];
    end
  end

  // A configuration write never enters the ready FIFO and leaves once per life, in the cycle it
  // is done
  logic [Tags-1:0] write_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_left_q <= '0;
    end else begin
      if (issue_valid_i) write_left_q[issue_tag_i] <= 1'b0;
      if (write_done_valid_o) write_left_q[write_done_tag_o] <= 1'b1;
    end
  end

  write_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pushed_now & solo_q) == '0);

  write_not_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (at_head_q & solo_q) == '0);

  write_leaves_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_o |-> !write_left_q[write_done_tag_o] && !(write_commit && write_release));

  done_enters_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_waiting & ~pushed_now & ~behind_earlier) == '0)
  else
    $error(
        "tcl_reasm_order: done tags %h wait outside the ready FIFO",
        done_waiting & ~pushed_now & ~behind_earlier
    );
`endif

endmodule
