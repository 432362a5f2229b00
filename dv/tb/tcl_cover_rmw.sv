// Cover points of the reassembly engine's check stage
module tcl_cover_rmw #(
    parameter int unsigned Tags = 256,
    parameter int unsigned TagBits = 8,
    parameter int unsigned CountBits = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 cpl_valid_i,
    input logic                 take_event,
    input logic                 sop_slot,
    input logic                 checked,
    input logic                 unexpected,
    input logic                 accept,
    input logic                 final_completion,
    input logic                 rcb_ok,
    input logic                 rcb_128,
    input logic                 in_range,
    input logic                 waiting,
    input logic                 tc_ok,
    input logic                 quarantined,
    input logic                 fail_ur,
    input logic                 fail_ca,
    input logic                 bc_error,
    input logic                 la_error,
    input logic                 payload_error,
    input logic                 rcb_error,
    input logic                 poisoned,
    input logic [CountBits-1:0] cells_held,
    input logic                 event_fail,
    input logic                 timed_out,
    input logic [  TagBits-1:0] slot_tag,
    input logic                 issue_valid_i,
    input logic [  TagBits-1:0] issue_tag
);

  // Tags whose previous life ended in a timeout, from their reuse on
  logic [Tags-1:0] expired_q;
  logic [Tags-1:0] reused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_q <= '0;
      reused_q  <= '0;
    end else begin
      if (event_fail && timed_out) expired_q[slot_tag] <= 1'b1;
      if (issue_valid_i) begin
        reused_q[issue_tag]  <= expired_q[issue_tag];
        expired_q[issue_tag] <= 1'b0;
      end
    end
  end

  // Completion checks
  unexpected_tag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unexpected && !in_range);

  unexpected_state :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unexpected && in_range && !waiting);

  unexpected_tc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unexpected && in_range && waiting && !tc_ok);

  status_ur :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_ur);

  status_ca :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_ca);

  byte_count_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bc_error);

  lower_address_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) la_error);

  payload_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) payload_error);

  nonfinal_ends_mid_rcb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rcb_error);

  poisoned_completion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) checked && poisoned);

  poisoned_mid_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) checked && poisoned && cells_held != '0);

  // RCB boundaries
  rcb64_nonfinal_on_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && !final_completion && !rcb_128);

  rcb128_nonfinal_on_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni) accept && !final_completion && rcb_128);

  rcb64_final_off_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && final_completion && !rcb_ok && !rcb_128);

  rcb128_final_off_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept && final_completion && !rcb_ok && rcb_128);

  // Late completions
  completion_after_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sop_slot && quarantined);

  completion_after_reuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (bc_error || la_error) && reused_q[slot_tag]);

  // Slot arbitration: an event in a gap that the parser left inside a completion stream
  logic cpl_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_before_q <= 1'b0;
    else cpl_before_q <= cpl_valid_i;
  end

  event_between_completions :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_event && cpl_before_q);

endmodule

bind tcl_reasm_rmw tcl_cover_rmw #(
    .Tags     (Tags),
    .TagBits  (TagBits),
    .CountBits(tcl_pkg::PieceCellBits)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cpl_valid_i  (cpl_valid_i),
    .take_event   (take_event),
    .sop_slot     (sop_slot),
    .checked      (checked),
    .unexpected   (unexpected),
    .accept          (accept),
    .final_completion(s2_final_q),
    .rcb_ok          (s2_rcb_ok_q),
    .rcb_128         (ctrl_i.rcb_128),
    .in_range     (s2_range_q),
    .waiting      (waiting),
    .tc_ok        (s2_tc_ok_q),
    .quarantined  (tag_state_i[s2_tag_q] == tcl_pkg::TAG_QUARANTINED),
    .fail_ur      (fail_ur),
    .fail_ca      (fail_ca),
    .bc_error     (bc_error),
    .la_error     (la_error),
    .payload_error(payload_error),
    .rcb_error    (rcb_error),
    .poisoned     (s2_ep_q),
    .cells_held   (list_now.count),
    .event_fail   (event_fail),
    .timed_out    (fail_kind == tcl_pkg::FAIL_TIMEOUT),
    .slot_tag     (s2_tag_q),
    .issue_valid_i(issue_valid_i),
    .issue_tag    (issue_i.tag)
);
