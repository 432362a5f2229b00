// Formal wrapper of the per-ID order of the reassembly engine

module tcl_reasm_order_fv #(
    parameter int unsigned Tags = 8,
    parameter int unsigned IdBits = 1,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(1, 512, Tags, 1, IdBits),
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               issue_valid_i,
    input logic [TagBits-1:0] issue_tag_i,
    input logic [ IdBits-1:0] issue_id_i,
    input logic               issue_write_i,
    input logic               commit_valid_i,
    input logic [TagBits-1:0] commit_tag_i,
    input logic               release_valid_i,
    input logic [TagBits-1:0] release_tag_i,
    input logic               ready_pop_i
);

  typedef logic [TagBits-1:0] tag_t;

  logic ready_valid;
  tag_t ready_tag;
  logic write_done;
  tag_t write_done_tag;

  tcl_reasm_order #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (issue_valid_i),
      .issue_tag_i       (issue_tag_i),
      .issue_id_i        (issue_id_i),
      .issue_write_i     (issue_write_i),
      .commit_valid_i    (commit_valid_i),
      .commit_tag_i      (commit_tag_i),
      .release_valid_i   (release_valid_i),
      .release_tag_i     (release_tag_i),
      .ready_valid_o     (ready_valid),
      .ready_tag_o       (ready_tag),
      .ready_pop_i       (ready_pop_i),
      .write_done_valid_o(write_done),
      .write_done_tag_o  (write_done_tag)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Ghost life of every tag: issued and not yet picked (or, for a configuration write,
  // answered), and issued and not yet done
  logic            pop;
  logic            pick_q;
  tag_t            pick_tag_q;
  logic            answer_q;
  tag_t            answer_tag_q;
  logic [Tags-1:0] live_q;
  logic [Tags-1:0] open_q;
  logic [Tags-1:0] young_q;
  logic [Tags-1:0] write_q;
  logic            commit_write;
  logic            release_write;

  assign pop = ready_pop_i && ready_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
      pick_tag_q <= '0;
      answer_q <= 1'b0;
      answer_tag_q <= '0;
      live_q <= '0;
      open_q <= '0;
      young_q <= '0;
      write_q <= '0;
    end else begin
      pick_q <= pop;
      pick_tag_q <= ready_tag;
      answer_q <= commit_write || release_write;
      answer_tag_q <= commit_write ? commit_tag_i : release_tag_i;
      young_q <= '0;
      if (pick_q) live_q[pick_tag_q] <= 1'b0;
      if (answer_q) live_q[answer_tag_q] <= 1'b0;
      if (commit_valid_i) open_q[commit_tag_i] <= 1'b0;
      if (release_valid_i) open_q[release_tag_i] <= 1'b0;
      if (issue_valid_i) begin
        live_q[issue_tag_i]  <= 1'b1;
        open_q[issue_tag_i]  <= 1'b1;
        young_q[issue_tag_i] <= 1'b1;
        write_q[issue_tag_i] <= issue_write_i;
      end
    end
  end

  // Two tracked tags, arbitrary constants held in registers that keep their start values. The
  // second is marked as behind the first when it issues on the first's ID while the first has
  // been issued and not yet popped, and must then not be popped ahead of it.
  tag_t              first;
  tag_t              second;
  logic              first_waiting_q;
  logic [IdBits-1:0] first_id_q;
  logic              behind_q;

  always_ff @(posedge clk_i) begin
    first  <= first;
    second <= second;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_waiting_q <= 1'b0;
      first_id_q <= '0;
      behind_q <= 1'b0;
    end else begin
      if (issue_valid_i && issue_tag_i == first) begin
        first_waiting_q <= !issue_write_i;
        first_id_q <= issue_id_i;
      end else if (pop && ready_tag == first) begin
        first_waiting_q <= 1'b0;
      end
      if (issue_valid_i && issue_tag_i == second) begin
        behind_q <= first_waiting_q && !issue_write_i && issue_id_i == first_id_q &&
            !(pop && ready_tag == first);
      end else if (pop && (ready_tag == first || ready_tag == second)) begin
        behind_q <= 1'b0;
      end
    end
  end

  assign commit_write  = commit_valid_i && write_q[commit_tag_i];
  assign release_write = release_valid_i && write_q[release_tag_i];

  // A tag is issued only once it is free again, which is after its pick. A tag is done once,
  // either as a commit or as a release from the posted barrier, and not in its issue cycle or
  // the cycle after, because its completion needs a round trip on the link. The sequencer pops
  // only a valid head.
  always_comb begin
    if (rst_ni) begin
      assume (!issue_valid_i || !live_q[issue_tag_i] && !(pick_q && pick_tag_q == issue_tag_i));
      assume (!commit_valid_i || open_q[commit_tag_i] && !young_q[commit_tag_i] &&
              !(issue_valid_i && issue_tag_i == commit_tag_i));
      assume (!release_valid_i || open_q[release_tag_i] && !young_q[release_tag_i] &&
              !(issue_valid_i && issue_tag_i == release_tag_i));
      assume (!(commit_valid_i && release_valid_i && commit_tag_i == release_tag_i));
      // One configuration request is outstanding at a time
      assume (!issue_valid_i || !issue_write_i || (live_q & write_q) == '0);
      assume (!ready_pop_i || ready_valid);
    end
  end

  // Successor last linked behind every tag, which a promotion at the pop must take
  tag_t successor_q[Tags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < Tags; tag++) successor_q[tag] <= '0;
    end else if (dut.link_write) begin
      successor_q[dut.link_tail] <= dut.link_tag_q;
    end
  end

  // Pushes into the ready FIFO since each tag's issue
  logic [Tags-1:0] entered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else begin
      if (issue_valid_i) entered_q[issue_tag_i] <= 1'b0;
      if (dut.push_commit) entered_q[commit_tag_i] <= 1'b1;
      if (dut.push_promote) entered_q[dut.promote_tag] <= 1'b1;
      if (dut.push_release) entered_q[release_tag_i] <= 1'b1;
    end
  end

  // Properties. Each push is checked in its own cycle, so that the last step of the bounded
  // check counts. At depth 10 the second pop of a reused tag falls there.
  always_comb begin
    if (rst_ni) begin
      enter_once_commit : assert (!dut.push_commit || !entered_q[commit_tag_i]);
      enter_once_promote : assert (!dut.push_promote || !entered_q[dut.promote_tag]);
      enter_once_release : assert (!dut.push_release || !entered_q[release_tag_i]);
      one_push_per_tag :
      assert (!(dut.push_commit && dut.push_promote && commit_tag_i == dut.promote_tag) &&
              !(dut.push_commit && dut.push_release && commit_tag_i == release_tag_i) &&
              !(dut.push_promote && dut.push_release && dut.promote_tag == release_tag_i));
    end
  end

  promote_takes_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dut.promote || dut.promote_tag == successor_q[dut.pick_tag]);

  id_leaves_in_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pop && ready_tag == second && behind_q));

  // A configuration write never enters the ready FIFO and leaves on its own output in the cycle
  // it is done
  write_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dut.push_commit && write_q[commit_tag_i]) && !(dut.push_release && write_q[release_tag_i])
      && !(dut.push_promote && write_q[dut.promote_tag]));

  write_done_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done == (commit_write || release_write) &&
      (!write_done || write_done_tag == (commit_write ? commit_tag_i : release_tag_i)));

  only_done_tags_leave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop || live_q[ready_tag] && !open_q[ready_tag]);

  // Cases the bounded check must reach: a promoted tag popped in the next cycle, a commit that
  // meets the promotion of its tag, a release that meets it, three pushes in one cycle, a link
  // in the cycle its tail is popped, and that tail issued again and pushed in its next life
  logic pushed_promote_q;
  logic link_at_tail_pick;
  logic [Tags-1:0] met_link_q;

  assign link_at_tail_pick = dut.pick && dut.pick_is_tail && dut.link_valid_q &&
      dut.pick_tag == dut.link_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_promote_q <= 1'b0;
      met_link_q <= '0;
    end else begin
      pushed_promote_q <= dut.push_promote;
      if (link_at_tail_pick) met_link_q[dut.pick_tag] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      successor_popped_next : cover (pushed_promote_q && pop);
      commit_meets_promotion :
      cover (dut.promote && dut.commit_valid_i && dut.promote_tag == dut.commit_tag_i);
      release_meets_promotion :
      cover (dut.promote && dut.release_valid_i && dut.promote_tag == dut.release_tag_i);
      three_pushes : cover (dut.push_commit && dut.push_promote && dut.push_release);
      link_meets_tail_pick : cover (link_at_tail_pick);
      met_tail_enters_again : cover (dut.push_commit && met_link_q[commit_tag_i]);
    end
  end

endmodule
