// Formal wrapper of the tag tracker
`include "tcl_typedef.svh"

module tcl_tag_tracker_fv #(
    parameter int unsigned Tags = 8,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(1, 512, Tags, 1, 1),
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input tcl_pkg::tcl_port_ctrl_t               ctrl_i,
    input logic                                  issue_valid_i,
    input logic                                  issue_write_i,
    input logic                    [TagBits-1:0] entry_read_tag_i,
    input logic                                  rmw_valid_i,
    input logic                    [TagBits-1:0] rmw_tag_i,
    input tcl_pkg::tcl_tag_state_e               rmw_state_i,
    input logic                                  pick_valid_i,
    input logic                    [TagBits-1:0] pick_tag_i,
    input logic                                  retire_valid_i,
    input logic                    [TagBits-1:0] retire_tag_i,
    input logic                                  retire_quarantine_i,
    input logic                                  answer_valid_i,
    input logic                    [TagBits-1:0] answer_tag_i,
    input logic                                  answer_quarantine_i,
    input logic                                  expire_ready_i,
    input logic                                  crs_wait_valid_i,
    input logic                                  contained_i,
    input logic                                  link_lost_i,
    input logic                                  lend_i
);

  import tcl_pkg::*;

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
  `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)

  logic                          free_valid;
  tag_t                          free_tag;
  tag_issue_t                    issue;
  tag_issue_t                    entry_read;
  tcl_tag_state_e [    Tags-1:0] state;
  tag_write_t                    rmw_write;
  tag_write_t                    pick_write;
  tag_write_t                    retire_write;
  tag_write_t                    answer_write;
  logic                          expire_valid;
  tag_event_t                    expire;
  logic           [MaxTagBits:0] outstanding;
  logic                          tick;

  // The request engine takes the head of the free list, for a read or a configuration write
  always_comb begin
    issue = '0;
    issue.tag = free_tag;
    issue.write = issue_write_i;
  end

  assign rmw_write = '{valid: rmw_valid_i, tag: rmw_tag_i, state: rmw_state_i};
  assign pick_write = '{valid: pick_valid_i, tag: pick_tag_i, state: TAG_STREAMING};
  assign retire_write = '{
          valid: retire_valid_i,
          tag: retire_tag_i,
          state: retire_quarantine_i ? TAG_QUARANTINED : TAG_FREE
      };
  assign answer_write = '{
          valid: answer_valid_i,
          tag: answer_tag_i,
          state: answer_quarantine_i ? TAG_QUARANTINED : TAG_FREE
      };

  tcl_tag_tracker #(
      .Cfg        (Cfg),
      .tag_issue_t(tag_issue_t),
      .tag_event_t(tag_event_t),
      .tag_write_t(tag_write_t)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl_i),
      .contained_i     (contained_i),
      .link_lost_i     (link_lost_i),
      .lend_i          (lend_i),
      .free_valid_o    (free_valid),
      .free_tag_o      (free_tag),
      .issue_valid_i   (issue_valid_i),
      .issue_i         (issue),
      .entry_read_tag_i(entry_read_tag_i),
      .entry_read_o    (entry_read),
      .tag_state_o     (state),
      .rmw_write_i     (rmw_write),
      .pick_write_i    (pick_write),
      .retire_write_i  (retire_write),
      .answer_write_i  (answer_write),
      .expire_valid_o  (expire_valid),
      .expire_o        (expire),
      .expire_ready_i  (expire_ready_i),
      .crs_wait_valid_i(crs_wait_valid_i),
      .crs_wait_tag_i  (rmw_tag_i),
      .outstanding_o   (outstanding),
      .tick_o          (tick)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Tags are lent only while the port is contained
  always_comb if (lend_i) assume (contained_i);

  // Configuration writes, kept from their issue
  logic [Tags-1:0] write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else if (issue_valid_i) begin
      write_q[free_tag] <= issue_write_i;
    end
  end

  // Owners in the reassembly engine leave only their own states, as the tag states table gives.
  // A configuration write is answered beside the ready FIFO and never picked.
  always_comb begin
    if (rst_ni) begin
      assume (!issue_valid_i || free_valid);
      assume (!rmw_valid_i || state[rmw_tag_i] == TAG_WAITING &&
              rmw_state_i inside {TAG_COMPLETE, TAG_FAILED, TAG_RETRY} ||
              state[rmw_tag_i] == TAG_RETRY && rmw_state_i inside {TAG_WAITING, TAG_FAILED});
      assume (!crs_wait_valid_i || rmw_valid_i && rmw_state_i == TAG_RETRY);
      assume (!pick_valid_i || state[pick_tag_i] inside {TAG_COMPLETE, TAG_FAILED} &&
              !write_q[pick_tag_i]);
      assume (!answer_valid_i || state[answer_tag_i] inside {TAG_COMPLETE, TAG_FAILED} &&
              write_q[answer_tag_i]);
      assume (!retire_valid_i || state[retire_tag_i] == TAG_STREAMING);
    end
  end

  // Previous states, for the transition check
  logic                      past_valid_q;
  tcl_tag_state_e [Tags-1:0] past_state_q;
  logic           [Tags-1:0] past_write_q;
  logic           [Tags-1:0] past_lend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      past_state_q <= '0;
      past_write_q <= '0;
      past_lend_q  <= '0;
    end else begin
      past_valid_q <= 1'b1;
      past_state_q <= state;
      past_write_q <= write_q;
      past_lend_q  <= '0;
      if (issue_valid_i && state[free_tag] == TAG_QUARANTINED) past_lend_q[free_tag] <= 1'b1;
    end
  end

  logic [ Tags-1:0] step_legal;
  logic [ Tags-1:0] settled;
  logic [TagBits:0] busy_tags;

  always_comb begin
    busy_tags = '0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      tcl_tag_state_e from;
      tcl_tag_state_e to;
      from = past_state_q[tag];
      to   = state[tag];
      unique case (from)
        TAG_FREE: step_legal[tag] = to inside {TAG_FREE, TAG_WAITING};
        TAG_WAITING: step_legal[tag] = to inside {TAG_WAITING, TAG_COMPLETE, TAG_FAILED, TAG_RETRY};
        TAG_RETRY: step_legal[tag] = to inside {TAG_RETRY, TAG_WAITING, TAG_FAILED};
        TAG_COMPLETE, TAG_FAILED:
        step_legal[tag] = to == from || to == TAG_STREAMING ||
            past_write_q[tag] && to inside {TAG_FREE, TAG_QUARANTINED};
        TAG_STREAMING: step_legal[tag] = to inside {TAG_STREAMING, TAG_FREE, TAG_QUARANTINED};
        TAG_QUARANTINED:
        step_legal[tag] = to inside {TAG_QUARANTINED, TAG_FREE} ||
            past_lend_q[tag] && to == TAG_WAITING;
        default: step_legal[tag] = 1'b0;
      endcase
      settled[tag] = state[tag] == TAG_FREE || state[tag] == TAG_QUARANTINED;
      busy_tags = busy_tags + (TagBits + 1)'(state[tag] != TAG_FREE);
    end
  end

  // Properties
  issue_only_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_valid_i || state[free_tag] == TAG_FREE || lend_i && state[free_tag] == TAG_QUARANTINED);

  quarantined_offered_only_as_loan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !free_valid || state[free_tag] != TAG_QUARANTINED || lend_i);

  // The loan register holds a quarantined tag, which only an issue from the register moves
  loan_quarantined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dut.u_timer_wheel.loan_valid_q ||
      state[dut.u_timer_wheel.loan_tag_q] == TAG_QUARANTINED);

  steps_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !past_valid_q || &step_legal);

  // A retire returns its tag to the free list one cycle after it writes the state, and the tag
  // counts as outstanding until then
  logic retire_past_q;
  tag_t retire_tag_past_q;
  logic returning;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_past_q     <= 1'b0;
      retire_tag_past_q <= '0;
    end else begin
      retire_past_q     <= retire_valid_i;
      retire_tag_past_q <= retire_tag_i;
    end
  end

  assign returning = retire_past_q && state[retire_tag_past_q] == TAG_FREE;

  outstanding_counts_busy_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding) == 32'(busy_tags) + 32'(returning));

  // At idle, when every tag still counted as outstanding is quarantined, no tag is in flight
  logic [TagBits:0] quarantined_tags;

  always_comb begin
    quarantined_tags = '0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      quarantined_tags = quarantined_tags + (TagBits + 1)'(state[tag] == TAG_QUARANTINED);
    end
  end

  idle_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(outstanding) != 32'(quarantined_tags) || &settled);

  // No free tag is lost: with a tag in a list that may be used and room under the limit, a tag
  // is offered within two cycles, the read latency of the free list's RAM. A retired tag joins
  // its list's count one cycle after its retire.
  logic       head_wanted;
  logic [1:0] head_wait_q;

  assign head_wanted = (dut.short_count != '0 || dut.long_enable_q && dut.long_count != '0) &&
      outstanding < dut.limit_q && !free_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else if (!head_wanted) begin
      head_wait_q <= '0;
    end else if (head_wait_q != 2'd3) begin
      head_wait_q <= head_wait_q + 2'd1;
    end
  end

  free_tag_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_wait_q < 2'd3);

  // Every free tag sits exactly once in the free list: in the return register, behind the fill
  // counter, in a FIFO slot, in the read in flight or in the output buffer. Busy tags sit nowhere
  // in it.
  localparam int unsigned SlotBits = TagBits;
  localparam int unsigned Rows = Tags / 2;

  logic [TagBits:0] fill_next;
  logic [SlotBits-1:0] read_slot;
  logic [SlotBits-1:0] write_slot;
  logic [TagBits:0] stored;
  logic pending;
  logic pending_bank;
  logic head_valid;
  logic tail_valid;
  tag_t head_tag;
  tag_t tail_tag;
  tag_t [1:0][Rows-1:0] slot_tag;
  tag_t [1:0] bank_read;

  assign fill_next = dut.u_short_list.fill_next_q;
  assign read_slot = dut.u_short_list.read_slot_q;
  assign write_slot = dut.u_short_list.write_slot_q;
  assign stored = dut.u_short_list.stored_q;
  assign pending = dut.u_short_list.u_buffer.pending_q;
  assign pending_bank = dut.u_short_list.pending_bank_q;
  assign head_valid = dut.u_short_list.u_buffer.head_valid_q;
  assign tail_valid = dut.u_short_list.u_buffer.tail_valid_q;
  assign head_tag = dut.u_short_list.u_buffer.head_q;
  assign tail_tag = dut.u_short_list.u_buffer.tail_q;

  for (genvar b = 0; b < 2; b++) begin : gen_peek
    assign bank_read[b] = dut.u_short_list.gen_bank[b].u_bank.gen_flops.rdata_q;
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      assign slot_tag[b][r] = dut.u_short_list.gen_bank[b].u_bank.gen_flops.mem_q[r];
    end
  end

  logic [Tags-1:0] listed_right;

  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      logic [4:0] places;
      places = 5'(fill_next <= (TagBits + 1)'(tag)) + 5'(returning && retire_tag_past_q == tag_t'(tag));
      for (int unsigned e = 0; e < Tags; e++) begin
        logic [SlotBits-1:0] slot;
        slot = read_slot + SlotBits'(e);
        if ((TagBits + 1)'(e) < stored && slot_tag[slot[0]][slot[SlotBits-1:1]] == tag_t'(tag)) begin
          places = places + 5'd1;
        end
      end
      places = places + 5'(pending && bank_read[pending_bank] == tag_t'(tag))
          + 5'(head_valid && head_tag == tag_t'(tag)) + 5'(tail_valid && tail_tag == tag_t'(tag));
      listed_right[tag] = places == 5'(state[tag] == TAG_FREE);
    end
  end

  free_tags_listed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &listed_right);

  free_list_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_slot == read_slot + SlotBits'(stored) && 32'(fill_next) <= Tags &&
      32'(stored) + 32'(pending) + 32'(head_valid) + 32'(tail_valid) <= Tags &&
      (!tail_valid || head_valid));

endmodule
