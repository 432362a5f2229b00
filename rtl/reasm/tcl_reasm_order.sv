// Per-ID order of the reassembly engine. Tags of one AXI ID form a chain in
// issue order, and only the head of a chain may enter the ready FIFO, once it
// is done. The next tag is promoted in the cycle after the head is picked, and
// a tag that commits in the very cycle it is promoted is caught by a direct
// compare, so it enters the FIFO exactly once. The tail of every ID sits in a
// RAM, so a new tag is linked in the cycle after it issues, and a pick of the
// tail in that cycle is compared directly. A configuration write joins no
// chain and enters the FIFO on its own once done.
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
    output logic               ready_valid_o,
    output logic [TagBits-1:0] ready_tag_o,
    input  logic               ready_pop_i
);

  localparam int unsigned CountBits = TagBits + 1;

  logic [     Tags-1:0][TagBits-1:0] next_q;
  logic [     Tags-1:0]              has_next_q;
  logic [     Tags-1:0]              in_chain_q;
  logic [     Tags-1:0][ IdBits-1:0] tag_id_q;
  logic [     Tags-1:0]              at_head_q;
  logic [     Tags-1:0]              done_q;
  logic [     Tags-1:0]              solo_q;
  logic                              chain_issue;
  logic                              link_valid_q;
  logic [  TagBits-1:0]              link_tag_q;
  logic [   IdBits-1:0]              link_id_q;
  logic [  TagBits-1:0]              link_tail;
  logic [     Tags-1:0][TagBits-1:0] fifo_q;
  logic [  TagBits-1:0]              write_ptr_q;
  logic [  TagBits-1:0]              read_ptr_q;
  logic [CountBits-1:0]              count_q;

  logic                              pick_q;
  logic [  TagBits-1:0]              pick_tag_q;
  logic                              pick;
  logic [  TagBits-1:0]              pick_tag;
  logic                              pick_is_tail;
  logic                              promote;
  logic [  TagBits-1:0]              promote_tag;
  logic                              promote_done;
  logic                              chain_live;
  logic                              push_commit;
  logic                              push_promote;
  logic [CountBits-1:0]              pushes;

  // Pick and promotion, one cycle after the pop to keep the sequencer's pop
  // decision off the chain lookups. The promoted tag's state then already
  // shows a commit made in the pop cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
      pick_tag_q <= '0;
    end else begin
      pick_q <= ready_pop_i && ready_valid_o;
      if (ready_pop_i) pick_tag_q <= ready_tag_o;
    end
  end

  assign pick = pick_q;
  assign pick_tag = pick_tag_q;
  assign pick_is_tail = solo_q[pick_tag] || !has_next_q[pick_tag];
  assign promote = pick && !pick_is_tail;
  assign promote_tag = next_q[pick_tag];
  assign promote_done = done_q[promote_tag];

  // A commit and a promotion of one tag in one cycle push once, on the commit side
  assign push_commit = commit_valid_i &&
      (at_head_q[commit_tag_i] || (promote && promote_tag == commit_tag_i));
  assign push_promote = promote && promote_done;

  // Tail of the issuing ID, read in the issue cycle and used in the link cycle. The old tail
  // still leads a live chain only while it is unpicked and owned by this ID, and a chain whose
  // tail is picked in the link cycle takes the new tag as its head.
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

  assign chain_live = link_valid_q && link_tail != link_tag_q && in_chain_q[link_tail] &&
      tag_id_q[link_tail] == link_id_q && !(pick && pick_tag == link_tail);

  // Chains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_head_q <= '0;
      done_q <= '0;
      solo_q <= '0;
      has_next_q <= '0;
      in_chain_q <= '0;
    end else begin
      if (pick) begin
        at_head_q[pick_tag]  <= 1'b0;
        in_chain_q[pick_tag] <= 1'b0;
      end
      if (promote) at_head_q[promote_tag] <= 1'b1;
      if (commit_valid_i) done_q[commit_tag_i] <= 1'b1;
      if (issue_valid_i) begin
        done_q[issue_tag_i] <= 1'b0;
        solo_q[issue_tag_i] <= issue_write_i;
        has_next_q[issue_tag_i] <= 1'b0;
        in_chain_q[issue_tag_i] <= !issue_write_i;
        if (issue_write_i) at_head_q[issue_tag_i] <= 1'b1;
      end
      if (link_valid_q) begin
        at_head_q[link_tag_q] <= !chain_live;
        if (chain_live) has_next_q[link_tail] <= 1'b1;
      end
    end
  end

  // Link fields are only read behind a live chain or a successor bit
  always_ff @(posedge clk_i) begin
    if (chain_issue) tag_id_q[issue_tag_i] <= issue_id_i;
    if (link_valid_q && chain_live) next_q[link_tail] <= link_tag_q;
  end

  // Ready FIFO, two pushes per cycle
  assign pushes = CountBits'(push_commit) + CountBits'(push_promote);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + TagBits'(pushes);
      if (ready_pop_i) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + pushes - CountBits'(ready_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_commit) fifo_q[write_ptr_q] <= commit_tag_i;
    if (push_promote) fifo_q[write_ptr_q+TagBits'(push_commit)] <= promote_tag;
  end

  assign ready_valid_o = count_q != '0;
  assign ready_tag_o   = fifo_q[read_ptr_q];

`ifndef SYNTHESIS
  logic [Tags-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (issue_valid_i) queued_q[issue_tag_i] <= 1'b0;
      if (push_commit) queued_q[commit_tag_i] <= 1'b1;
      if (push_promote) queued_q[promote_tag] <= 1'b1;
    end
  end

  enter_once_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_commit |-> !queued_q[commit_tag_i])
  else $error("tcl_reasm_order: tag %0d entered the ready FIFO twice", commit_tag_i);

  enter_once_promote :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_promote |-> !queued_q[promote_tag])
  else $error("tcl_reasm_order: tag %0d entered the ready FIFO twice", promote_tag);

  one_push_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_commit && push_promote |-> commit_tag_i != promote_tag);

  fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q + pushes <= CountBits'(Tags));

  fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_pop_i |-> ready_valid_o);

  picked_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> at_head_q[pick_tag]);

  commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_i |-> !done_q[commit_tag_i]);

  linked_before_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> !(link_valid_q && link_tag_q == commit_tag_i));

  issue_of_idle_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> !at_head_q[issue_tag_i]);
`endif

endmodule
