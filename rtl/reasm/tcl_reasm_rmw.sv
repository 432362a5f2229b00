`include "tcl_reasm_typedef.svh"

// Read-modify-write stage of the reassembly engine. The parser's output
// register is our input register, so a completion beat's tag entry is read
// from the tracker and from our own list table in the cycle the beat is
// taken. The checks and the byte-count arithmetic run over two more stages,
// and the last stage writes the row into a fresh cell, appends it to the
// tag's list and moves the tag out of WAITING. Expiries and flushes share the
// input slot with completions, so every change to a tag goes through this one
// pipeline in order. A last row that spills over into a second cell
// is written beside the beat's own row, in the same slot. A configuration
// request that meets CRS waits here in TAG_RETRY for its re-issue, and every
// commit leaves with the inbound posted barrier it still has to wait for.
module tcl_reasm_rmw #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    parameter type cpl_beat_t = logic,
    parameter type tag_issue_t = logic,
    parameter type tag_event_t = logic,
    parameter type tag_write_t = logic,
    parameter type done_t = logic,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned Lanes = DataBits / 32,
    localparam int unsigned LaneBits = $clog2(Lanes),
    localparam int unsigned RowsPerCell = tcl_pkg::tcl_rows_per_cell(Cfg),
    localparam int unsigned SeqBits = tcl_pkg::PostedSeqBits,
    localparam int unsigned BeatCountBits = 11 - LaneBits
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the RCB and CRS fields are used here.
    input  tcl_pkg::tcl_port_ctrl_t                  ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    // Completions
    input  logic                                     cpl_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The DW count follows from Length, which the parser has checked.
    input  cpl_beat_t                                cpl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                     cpl_malformed_i,
    input  logic                      [ SeqBits-1:0] cpl_posted_seq_i,
    output logic                                     cpl_ready_o,
    input  logic                                     issue_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag and kind of an issue are needed here.
    input  tag_issue_t                               issue_i,
    // verilator lint_on UNUSEDSIGNAL
    // Tracker
    output logic                      [ TagBits-1:0] entry_read_tag_o,
    input  tag_issue_t                               entry_read_i,
    input  tcl_pkg::tcl_tag_state_e   [    Tags-1:0] tag_state_i,
    output tag_write_t                               rmw_write_o,
    input  logic                                     expire_valid_i,
    input  tag_event_t                               expire_i,
    output logic                                     expire_ready_o,
    input  logic                                     flush_valid_i,
    input  tag_event_t                               flush_i,
    output logic                                     flush_ready_o,
    output logic                      [         1:0] event_asks_o,
    input  logic                      [ SeqBits-1:0] inbound_visible_seq_i,
    // CRS retry
    output logic                                     crs_wait_valid_o,
    output logic                      [ TagBits-1:0] crs_wait_tag_o,
    output logic                                     crs_reissue_o,
    // Row writes
    output logic                                     row_want_cell_o,
    output logic                                     row_take_cell_o,
    input  logic                      [CellBits-1:0] alloc_cell_i,
    output logic                                     row_valid_o,
    output logic                                     row_hold_o,
    output logic                      [CellBits-1:0] row_cell_o,
    output logic                                     row_select_o,
    output logic                      [DataBits-1:0] row_data_o,
    output logic                                     row_poison_o,
    output logic                                     link_write_o,
    output logic                                     link_odd_o,
    output logic                      [CellBits-1:0] link_waddr_o,
    output logic                      [CellBits-1:0] link_wdata_o,
    // Spilled rows
    output logic                                     pair_want_o,
    output logic                                     pair_take_o,
    input  logic                      [CellBits-1:0] pair_cell_i,
    input  logic                                     pair_ready_i,
    output logic                      [DataBits-1:0] spill_data_o,
    output logic                                     spill_row_o,
    output logic                                     spill_link_write_o,
    output logic                                     spill_link_odd_o,
    output logic                      [CellBits-1:0] spill_link_waddr_o,
    output logic                      [CellBits-1:0] spill_link_wdata_o,
    // Finished tags
    output logic                                     commit_valid_o,
    output logic                      [ TagBits-1:0] commit_tag_o,
    output logic                                     commit_hold_o,
    output logic                      [ SeqBits-1:0] commit_stamp_o,
    output logic                                     done_write_o,
    output logic                      [ TagBits-1:0] done_tag_o,
    output done_t                                    done_o,
    output tcl_pkg::tcl_port_events_t                events_o
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [tcl_pkg::ByteCountBits-1:0] count_t;
  typedef logic [tcl_pkg::ByteCountBits:0] limit_t;

  `TCL_TYPEDEF_REASM_LIST(list_t, CellBits)

  typedef struct packed {
    count_t             remaining;
    logic [6:0]         lower_addr;
    logic               stamp_valid;
    logic [SeqBits-1:0] stamp;
    list_t              list;
  } dyn_t;

  // Input slot

  localparam int unsigned EventDepth = 2;
  localparam int unsigned EventPatience = 8;
  localparam int unsigned EventWaitBits = $clog2(EventPatience + 1);

  logic                                             run_q;
  logic                                             expire_held;
  logic                                             flush_held;
  logic                                             expire_push;
  logic                                             flush_push;
  logic                                             expire_pop;
  logic                                             flush_pop;
  logic                                             expire_room;
  logic                                             flush_room;
  tag_event_t                                       expire_head;
  tag_event_t                                       flush_head;
  logic                  [                     1:0] event_asks_q;
  logic                                             last_event_q;
  logic                                             flush_turn_q;
  logic                                             use_expire;
  logic                                             in_packet_q;
  tag_t                                             in_tag_q;
  logic                                             in_range_q;
  logic                  [            LaneBits-1:0] in_shift_q;
  logic                                             in_extra_q;
  logic                                             extra_hold;
  logic                  [       BeatCountBits-1:0] in_beats_left_q;
  logic                                             event_pending;
  logic                                             event_eligible;
  logic                                             event_forced;
  logic                  [       EventWaitBits-1:0] event_wait_q;
  logic                                             event_slot;
  logic                                             take_event;
  logic                                             take_cpl;
  logic                                             take;
  tag_event_t                                       event_now;
  logic                                             cpl_range;

  tcl_pkg::tcl_cpl_hdr_t                            in_hdr;
  tag_t                                             in_tag;
  logic                                             in_range;
  logic                  [                    10:0] in_length;
  logic                  [            LaneBits-1:0] in_sop_shift;
  logic                  [            LaneBits-1:0] in_last_lane;
  logic                                             in_sop_extra;
  logic                                             in_extra;
  logic                  [            LaneBits-1:0] in_shift;
  logic                                             in_row;
  logic                  [       BeatCountBits-1:0] in_last_beat;
  logic                  [       BeatCountBits-1:0] in_sop_beats_left;
  logic                                             in_surplus;
  count_t                                           in_span;
  count_t                                           in_avail;
  logic                  [tcl_pkg::ByteCountBits:0] in_limit;
  logic                  [                     6:0] in_end;
  tag_t                                             read_tag;
  logic                                             dyn_read;

  // S1 registers read by the input slot
  logic                                             s1_valid_q;
  logic                                             s1_extra_q;

  // Events wait two deep per source, so a source can hand over its next event while the
  // last one still waits for its gap
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T          (tag_event_t),
      .Depth      (EventDepth),
      .FallThrough(1'b0),
      .UseRam     (1'b0)
  ) u_expire_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(expire_valid_i && run_q),
      .push_ready_o(expire_room),
      .push_data_i (expire_i),
      .pop_valid_o (expire_held),
      .pop_ready_i (expire_pop),
      .pop_data_o  (expire_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );

  tcl_fifo #(
      .T          (tag_event_t),
      .Depth      (EventDepth),
      .FallThrough(1'b0),
      .UseRam     (1'b0)
  ) u_flush_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(flush_valid_i && run_q),
      .push_ready_o(flush_room),
      .push_data_i (flush_i),
      .pop_valid_o (flush_held),
      .pop_ready_i (flush_pop),
      .pop_data_o  (flush_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A spilled row is written beside its beat while the allocator promises a second cell.
  // Otherwise the input waits one cycle, so the check stage has an empty slot for that row.
  // The parser has already left that cycle empty, because it saw our doubt two cycles earlier.
  assign extra_hold = s1_valid_q && s1_extra_q && !pair_ready_i;
  assign event_pending = expire_held || flush_held;

  // An event takes only a cycle without a completion beat, because any beat may be the final
  // one of a piece due on R. Every event we accept asks the parser for one such gap at a TLP
  // boundary. The forced slot after EventPatience yields only bounds the wait against a source
  // that ignores the asks.
  assign event_eligible = event_pending && !in_packet_q && !last_event_q;
  assign event_forced = event_wait_q == EventWaitBits'(EventPatience);
  assign event_slot = event_eligible && (event_forced || !cpl_valid_i);
  assign take_event = run_q && event_slot && !extra_hold;
  assign cpl_ready_o = run_q && !extra_hold && !(event_eligible && event_forced);
  assign take_cpl = cpl_valid_i && cpl_ready_o;
  assign take = take_event || take_cpl;
  assign expire_ready_o = run_q && expire_room;
  assign flush_ready_o = run_q && flush_room;
  assign expire_push = expire_valid_i && expire_ready_o;
  assign flush_push = flush_valid_i && flush_ready_o;
  // Expiries and flushes take turns when both wait
  assign use_expire = expire_held && (!flush_held || !flush_turn_q);
  assign expire_pop = take_event && use_expire;
  assign flush_pop = take_event && !use_expire;
  assign event_now = use_expire ? expire_head : flush_head;
  assign event_asks_o = event_asks_q;
  // Tag bits above the build's count must be zero
  if (TagBits < tcl_pkg::MaxTagBits) begin : gen_tag_range
    assign cpl_range = cpl_i.hdr.tag[tcl_pkg::MaxTagBits-1:TagBits] == '0;
  end else begin : gen_full_tags
    assign cpl_range = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      event_asks_q <= '0;
      last_event_q <= 1'b0;
      event_wait_q <= '0;
      flush_turn_q <= 1'b0;
      in_packet_q <= 1'b0;
      in_tag_q <= '0;
      in_range_q <= 1'b0;
      in_shift_q <= '0;
      in_extra_q <= 1'b0;
      in_beats_left_q <= '0;
    end else begin
      run_q <= 1'b1;
      event_asks_q <= 2'(expire_push) + 2'(flush_push);
      last_event_q <= take_event;
      if (take_event) flush_turn_q <= use_expire;

      if (take_event) begin
        event_wait_q <= '0;
      end else if (run_q && event_eligible && cpl_valid_i && !event_forced) begin
        event_wait_q <= event_wait_q + 1'b1;
      end

      if (take_cpl) begin
        in_packet_q <= !cpl_i.eop;
        if (cpl_i.sop) begin
          in_tag_q <= tag_t'(cpl_i.hdr.tag);
          in_range_q <= cpl_range;
          in_shift_q <= in_sop_shift;
          in_extra_q <= in_sop_extra;
          in_beats_left_q <= in_sop_beats_left;
        end else if (!in_surplus) begin
          in_beats_left_q <= in_beats_left_q - 1'b1;
        end
      end
    end
  end

  // Header arithmetic that needs no tag entry. The parser's output register
  // is our input register, so this runs in the cycle the tag entry is read.
  assign in_hdr = cpl_i.hdr;
  assign in_tag = cpl_i.sop ? tag_t'(in_hdr.tag) : in_tag_q;
  assign in_range = cpl_i.sop ? cpl_range : in_range_q;
  assign in_length = in_hdr.length == '0 ? 11'd1024 : {1'b0, in_hdr.length};
  assign in_sop_shift = in_hdr.lower_addr[2+:LaneBits];
  assign in_last_lane = LaneBits'(in_length - 11'd1);
  assign in_sop_extra = in_hdr.with_data &&
      ({1'b0, in_sop_shift} + {1'b0, in_last_lane}) >= (LaneBits + 1)'(Lanes);
  assign in_extra = cpl_i.eop && (cpl_i.sop ? in_sop_extra : in_extra_q);
  assign in_shift = cpl_i.sop ? in_sop_shift : in_shift_q;
  assign in_row = RowsPerCell > 1 ? in_hdr.lower_addr[5] : 1'b0;
  assign in_span = {in_length, 2'b00};
  assign in_avail = in_span - count_t'(in_hdr.lower_addr[1:0]);
  assign in_limit = {1'b0, in_hdr.byte_count} + limit_t'(in_hdr.lower_addr[1:0]) + limit_t'(4);
  assign in_end = {in_hdr.lower_addr[6:2], 2'b00} + in_span[6:0];

  // Beats past the Length write no row. Such a completion is malformed and
  // the parser flags it at eop, but its surplus beats come first and would
  // take cells beyond the tag's reservation.
  assign in_last_beat = BeatCountBits'((in_length - 11'd1) >> LaneBits);
  assign in_sop_beats_left = in_hdr.with_data ? in_last_beat : '0;
  assign in_surplus = !cpl_i.sop && in_beats_left_q == '0;

  // Tag entry read, data in S1
  assign read_tag = event_slot ? event_now.tag : in_tag;
  assign dyn_read = take_event || (take_cpl && cpl_i.sop);
  assign entry_read_tag_o = read_tag;

  // S2 and packet state, declared ahead of the forwarding logic
  logic                                                s2_valid_q;
  logic                                                s2_event_q;
  tcl_pkg::tcl_event_e                                 s2_event_kind_q;
  tag_t                                                s2_tag_q;
  logic                                                s2_range_q;
  logic                                                s2_sop_q;
  logic                                                s2_eop_q;
  logic                                                s2_extra_q;
  logic                                                s2_late_q;
  tcl_pkg::tcl_cpl_status_e                            s2_status_q;
  logic                                                s2_with_data_q;
  logic                                                s2_ep_q;
  logic                                                s2_ro_q;
  logic                                                s2_stamp_valid_q;
  logic                     [             SeqBits-1:0] s2_stamp_q;
  logic                     [             SeqBits-1:0] s2_posted_seq_q;
  logic                                                s2_tc_ok_q;
  logic                                                s2_cfg_q;
  logic                                                s2_final_q;
  logic                                                s2_over_q;
  logic                                                s2_rcb_ok_q;
  logic                                                s2_bc_ok_x_q;
  logic                                                s2_la_ok_x_q;
  logic                                                s2_bc_ok_y_q;
  logic                                                s2_la_ok_y_q;
  logic                                                s2_xhyp_q;
  count_t                                              s2_new_remaining_q;
  logic                     [                     6:0] s2_new_lower_q;
  list_t                                               s2_list_q;
  tag_issue_t                                          s2_entry_q;
  logic                                                s2_row_q;
  logic                                                s1_reissued_q;
  logic                                                s2_reissued_q;
  logic                                                s2_flagged_q;
  logic                                                s2_surplus_q;


  // Packet state
  logic                                                ctx_valid_q;
  tag_t                                                ctx_tag_q;
  dyn_t                                                ctx_q;
  logic                                                last_sop_accept_q;
  logic                                                packet_accept_q;
  logic                                                packet_final_q;
  logic                                                packet_ep_q;
  logic                                                packet_row_q;
  tag_t                                                packet_tag_q;
  tag_issue_t                                          packet_entry_q;
  logic                                                extra_pending_q;

  logic                                                cpl_slot;
  logic                                                sop_slot;
  logic                                                waiting;
  logic                                                use_x;
  logic                                                bc_ok;
  logic                                                la_ok;
  tag_t                                                slot_tag;
  logic                                                ctx_hit;
  list_t                                               list_now;
  list_t                                               list_after;
  // verilator lint_off UNUSEDSIGNAL
  // Checks use the issue record in S1, the finished-tag record copies the rest.
  tag_issue_t                                          entry_now;
  // verilator lint_on UNUSEDSIGNAL

  logic                                                unexpected;
  logic                                                checked;
  logic                                                status_sc;
  logic                                                fail_ur;
  logic                                                fail_ca;
  logic                                                fail_crs;
  logic                                                crs;
  logic                                                crs_show;
  logic                                                crs_retry;
  logic                                                retry_resume;
  logic                                                retrying;
  logic                                                data_ok;
  logic                     [                     7:0] retries_q;
  logic                                                stamp_base_valid;
  logic                     [             SeqBits-1:0] stamp_base;
  logic                                                stamp_after_valid;
  logic                     [             SeqBits-1:0] stamp_after;
  logic                                                stamp_renew;
  logic                     [             SeqBits-1:0] posted_gap;
  logic                     [             SeqBits-1:0] base_gap;
  logic                                                barrier_closed;
  logic                                                needs_barrier;
  logic                                                malformed;
  logic                                                bc_error;
  logic                                                la_error;
  logic                                                payload_error;
  logic                                                rcb_error;
  logic                                                accept;
  logic                                                fail_sop;
  logic                                                fail_eop;
  logic                                                fail_flagged;
  logic                                                packet_go;
  tcl_pkg::tcl_fail_e                                  fail_kind;
  logic                                                fail_quarantine;
  logic                                                event_fail;
  logic                                                final_commit;
  logic                                                commit;

  logic                                                row_hint;
  logic                                                row_pos;
  logic                                                row_last;
  logic                                                need_cell;
  logic                                                need_cell_hint;
  logic                                                row_go;
  logic                                                take_cell;
  logic                                                ctx_write;
  dyn_t                                                ctx_d;
  logic                                                done_now;
  logic                                                done_extra;
  logic                                                extra_next;
  logic                                                spill_now;
  logic                                                spill_cell;
  logic                                                take_pair;


  // S1: tag read

  logic                                                s1_event_q;
  tcl_pkg::tcl_event_e                                 s1_event_kind_q;
  tag_t                                                s1_tag_q;
  logic                                                s1_range_q;
  logic                                                s1_sop_q;
  logic                                                s1_eop_q;
  logic                                                s1_flagged_q;
  logic                                                s1_surplus_q;
  // verilator lint_off UNUSEDSIGNAL
  // The completer ID is never compared.
  tcl_pkg::tcl_cpl_hdr_t                               s1_hdr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                     [            DataBits-1:0] s1_data_q;
  logic                     [            LaneBits-1:0] s1_shift_q;
  logic                                                s1_row_q;
  count_t                                              s1_span_q;
  count_t                                              s1_avail_q;
  logic                     [tcl_pkg::ByteCountBits:0] s1_limit_q;
  logic                     [                     6:0] s1_end_q;
  logic                                                s1_packet_cfg_q;
  logic                     [             SeqBits-1:0] s1_posted_seq_q;

  dyn_t                                                dyn_rdata;
  logic                     [                Tags-1:0] fresh_q;
  logic                                                s1_ctx_hit;
  dyn_t                                                s1_base;
  logic                                                s1_xhyp;
  logic                                                s1_stamp_forward;
  logic                                                s1_final;
  logic                                                s1_over;
  logic                                                s1_rcb_ok;
  logic                                                s1_cfg;
  logic                                                s1_broadcast;
  count_t                                              s1_new_remaining;
  logic                     [                     6:0] s1_new_lower;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_event_q <= 1'b0;
      s1_event_kind_q <= tcl_pkg::EVENT_EXPIRE;
      s1_tag_q <= '0;
      s1_range_q <= 1'b0;
      s1_sop_q <= 1'b0;
      s1_eop_q <= 1'b0;
      s1_extra_q <= 1'b0;
      s1_flagged_q <= 1'b0;
      s1_surplus_q <= 1'b0;
      s1_hdr_q <= '0;
      s1_shift_q <= '0;
      s1_row_q <= 1'b0;
      s1_span_q <= '0;
      s1_avail_q <= '0;
      s1_limit_q <= '0;
      s1_end_q <= '0;
      s1_packet_cfg_q <= 1'b0;
      s1_posted_seq_q <= '0;
      s1_reissued_q <= 1'b0;
    end else begin
      s1_valid_q <= take;
      s1_reissued_q <= issue_valid_i && issue_i.tag == read_tag;
      if (take) begin
        s1_event_q <= take_event;
        s1_event_kind_q <= event_now.kind;
        s1_tag_q <= read_tag;
        s1_range_q <= take_event || in_range;
        s1_sop_q <= take_cpl && cpl_i.sop;
        s1_eop_q <= take_cpl && cpl_i.eop;
        s1_extra_q <= take_cpl && in_extra;
        s1_flagged_q <= take_cpl && cpl_i.eop && cpl_malformed_i;
        s1_surplus_q <= take_cpl && in_surplus;
      end
      if (take_cpl) begin
        s1_hdr_q   <= in_hdr;
        s1_shift_q <= in_shift;
        s1_row_q   <= in_row;
        s1_span_q  <= in_span;
        s1_avail_q <= in_avail;
        s1_limit_q <= in_limit;
        s1_end_q   <= in_end;
      end
      if (take_cpl && cpl_i.sop) s1_posted_seq_q <= cpl_posted_seq_i;
      if (s1_valid_q && s1_sop_q) s1_packet_cfg_q <= s1_cfg;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_cpl) s1_data_q <= cpl_i.data;
  end

  // Base entry: the last write of this tag, a fresh entry from the issue record, or the table
  assign s1_ctx_hit = ctx_valid_q && ctx_tag_q == s1_tag_q;

  always_comb begin
    if (s1_ctx_hit) begin
      s1_base = ctx_q;
    end else if (fresh_q[s1_tag_q]) begin
      s1_base = '0;
      s1_base.remaining = entry_read_i.byte_count;
      s1_base.lower_addr = entry_read_i.lower_addr;
    end else begin
      s1_base = dyn_rdata;
    end
  end

  // The stamp of the slot ahead is forwarded here, so the barrier check in S2
  // starts from a register and not from the context compare.
  assign s1_stamp_forward = ctx_write && slot_tag == s1_tag_q;

  // The completion just ahead may update this tag in the cycle we read it, so
  // both outcomes are compared here and S2 picks one.
  assign s1_xhyp = s2_valid_q && !s2_event_q && s2_sop_q && s2_tag_q == s1_tag_q;

  assign s1_final = s1_avail_q >= s1_hdr_q.byte_count;
  assign s1_over = {1'b0, s1_span_q} >= s1_limit_q;
  assign s1_new_remaining = s1_hdr_q.byte_count - s1_avail_q;
  assign s1_new_lower = s1_hdr_q.lower_addr + s1_avail_q[6:0];
  assign s1_rcb_ok = ctrl_i.rcb_128 ? s1_end_q == '0 : s1_end_q[5:0] == '0;
  assign s1_cfg = entry_read_i.kind == tcl_pkg::REQ_CFG0 || entry_read_i.kind == tcl_pkg::REQ_CFG1;
  assign s1_broadcast = s1_sop_q ? s1_cfg : s1_packet_cfg_q;

  // S2: check and commit

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_event_q <= 1'b0;
      s2_event_kind_q <= tcl_pkg::EVENT_EXPIRE;
      s2_tag_q <= '0;
      s2_range_q <= 1'b0;
      s2_sop_q <= 1'b0;
      s2_eop_q <= 1'b0;
      s2_extra_q <= 1'b0;
      s2_late_q <= 1'b0;
      s2_flagged_q <= 1'b0;
      s2_surplus_q <= 1'b0;
      s2_status_q <= tcl_pkg::CPL_SC;
      s2_with_data_q <= 1'b0;
      s2_ep_q <= 1'b0;
      s2_ro_q <= 1'b0;
      s2_stamp_valid_q <= 1'b0;
      s2_stamp_q <= '0;
      s2_posted_seq_q <= '0;
      s2_tc_ok_q <= 1'b0;
      s2_cfg_q <= 1'b0;
      s2_final_q <= 1'b0;
      s2_over_q <= 1'b0;
      s2_rcb_ok_q <= 1'b0;
      s2_bc_ok_x_q <= 1'b0;
      s2_la_ok_x_q <= 1'b0;
      s2_bc_ok_y_q <= 1'b0;
      s2_la_ok_y_q <= 1'b0;
      s2_xhyp_q <= 1'b0;
      s2_new_remaining_q <= '0;
      s2_new_lower_q <= '0;
      s2_list_q <= '0;
      s2_entry_q <= '0;
      s2_row_q <= 1'b0;
      s2_reissued_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_reissued_q <= s1_reissued_q || (issue_valid_i && issue_i.tag == s1_tag_q);
      if (s1_valid_q) begin
        s2_event_q <= s1_event_q;
        s2_event_kind_q <= s1_event_kind_q;
        s2_tag_q <= s1_tag_q;
        s2_range_q <= s1_range_q;
        s2_sop_q <= s1_sop_q;
        s2_eop_q <= s1_eop_q;
        s2_extra_q <= s1_extra_q;
        s2_late_q <= s1_extra_q && !pair_ready_i;
        s2_flagged_q <= s1_flagged_q;
        s2_surplus_q <= s1_surplus_q;
        s2_status_q <= s1_hdr_q.status;
        s2_with_data_q <= s1_hdr_q.with_data;
        s2_ep_q <= s1_hdr_q.ep;
        // IDO alone passes nothing, because no per-requester posted number reaches us
        s2_ro_q <= s1_hdr_q.attr[tcl_pkg::AttrRo];
        s2_stamp_valid_q <= s1_stamp_forward ? ctx_d.stamp_valid : s1_base.stamp_valid;
        s2_stamp_q <= s1_stamp_forward ? ctx_d.stamp : s1_base.stamp;
        s2_posted_seq_q <= s1_posted_seq_q;
        s2_tc_ok_q <= s1_hdr_q.tc == entry_read_i.tc;
        s2_cfg_q <= s1_cfg;
        s2_final_q <= s1_final || entry_read_i.write;
        s2_over_q <= s1_final && s1_over;
        s2_rcb_ok_q <= s1_rcb_ok;
        s2_bc_ok_x_q <= s1_hdr_q.byte_count == s2_new_remaining_q;
        s2_la_ok_x_q <= s1_hdr_q.lower_addr == s2_new_lower_q;
        s2_bc_ok_y_q <= s1_hdr_q.byte_count == s1_base.remaining;
        s2_la_ok_y_q <= s1_hdr_q.lower_addr == s1_base.lower_addr;
        s2_xhyp_q <= s1_xhyp;
        s2_new_remaining_q <= s1_new_remaining;
        s2_new_lower_q <= s1_new_lower;
        s2_list_q <= s1_base.list;
        // A configuration DW goes to the row of the request's address
        s2_row_q <= (RowsPerCell > 1 && s1_cfg) ? entry_read_i.first_offset[5] : s1_row_q;
        if (s1_sop_q || s1_event_q) s2_entry_q <= entry_read_i;
      end
    end
  end

  assign cpl_slot = s2_valid_q && !s2_event_q;
  assign sop_slot = cpl_slot && s2_sop_q;
  // A tag issued after our entry read is a new piece, and the slot was meant for the old one
  assign waiting = tag_state_i[s2_tag_q] == tcl_pkg::TAG_WAITING && !s2_reissued_q;
  assign retrying = tag_state_i[s2_tag_q] == tcl_pkg::TAG_RETRY && !s2_reissued_q;
  assign use_x = s2_xhyp_q && last_sop_accept_q;
  assign bc_ok = use_x ? s2_bc_ok_x_q : s2_bc_ok_y_q;
  assign la_ok = use_x ? s2_la_ok_x_q : s2_la_ok_y_q;
  assign slot_tag = extra_pending_q ? packet_tag_q : s2_tag_q;
  assign ctx_hit = ctx_valid_q && ctx_tag_q == slot_tag;
  assign list_now = ctx_hit ? ctx_q.list : s2_list_q;
  assign entry_now = (extra_pending_q || (cpl_slot && !s2_sop_q)) ? packet_entry_q : s2_entry_q;

  // Checks, the first failing one decides
  assign unexpected = sop_slot && (!s2_range_q || !waiting || !s2_tc_ok_q);
  assign checked = sop_slot && !unexpected;
  assign status_sc = s2_status_q == tcl_pkg::CPL_SC;
  assign fail_ur = checked && s2_status_q == tcl_pkg::CPL_UR;
  assign fail_ca = checked && s2_status_q == tcl_pkg::CPL_CA;
  assign crs = checked && s2_status_q == tcl_pkg::CPL_CRS && s2_cfg_q;
  assign malformed = checked && !status_sc && !fail_ur && !fail_ca && !crs;
  assign bc_error = checked && status_sc && !bc_ok;
  assign la_error = checked && status_sc && bc_ok && !la_ok;
  // A configuration write's completion carries no data
  assign data_ok = s2_entry_q.write ? !s2_with_data_q : s2_with_data_q && !s2_over_q;
  assign payload_error = checked && status_sc && bc_ok && la_ok && !data_ok;
  assign rcb_error = checked && status_sc && bc_ok && la_ok && s2_with_data_q && !s2_over_q &&
      !s2_final_q && !s2_rcb_ok_q;
  assign accept = checked && status_sc && bc_ok && la_ok && data_ok &&
      (s2_final_q || s2_rcb_ok_q) && !s2_flagged_q;

  // CRS: shown to software on a Vendor ID read, else re-issued up to the limit
  assign crs_show = crs && ctrl_i.crs_visible && !s2_entry_q.write && s2_entry_q.vendor_id;
  assign crs_retry = crs && !crs_show && retries_q < ctrl_i.crs_retry_limit;
  assign fail_crs = crs && !crs_show && !crs_retry;
  assign fail_sop = checked && !accept && !crs_show && !crs_retry;

  // A completion the parser flags at eop fails its tag like a payload error.
  // The parser has counted it already, so no event is raised here.
  assign packet_go = packet_accept_q && !s2_surplus_q;
  assign fail_eop = cpl_slot && !s2_sop_q && s2_flagged_q && packet_accept_q;
  assign fail_flagged = fail_eop || (checked && status_sc && s2_flagged_q);
  assign fail_quarantine = malformed || bc_error || la_error || payload_error || rcb_error ||
      fail_flagged;

  assign retry_resume = s2_valid_q && s2_event_q && retrying &&
      s2_event_kind_q == tcl_pkg::EVENT_CRS_RETRY;
  assign event_fail = s2_valid_q && s2_event_q && (waiting || retrying) &&
      (s2_event_kind_q == tcl_pkg::EVENT_EXPIRE || s2_event_kind_q == tcl_pkg::EVENT_FLUSH);

  always_comb begin
    fail_kind = tcl_pkg::FAIL_CHECK;
    if (event_fail && s2_event_kind_q == tcl_pkg::EVENT_EXPIRE) fail_kind = tcl_pkg::FAIL_TIMEOUT;
    else if (event_fail) fail_kind = tcl_pkg::FAIL_FLUSH;
    else if (fail_ur) fail_kind = tcl_pkg::FAIL_UR;
    else if (fail_ca) fail_kind = tcl_pkg::FAIL_CA;
    else if (fail_crs) fail_kind = tcl_pkg::FAIL_CRS;
  end

  assign final_commit = cpl_slot && s2_eop_q &&
      (s2_sop_q ? accept && s2_final_q : packet_accept_q && packet_final_q && !s2_flagged_q);
  assign commit = fail_sop || fail_eop || event_fail || final_commit || crs_show;

  // Retries used by the configuration request outstanding, one per port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retries_q <= '0;
    end else if (issue_valid_i &&
                 (issue_i.kind == tcl_pkg::REQ_CFG0 || issue_i.kind == tcl_pkg::REQ_CFG1)) begin
      retries_q <= '0;
    end else if (crs_retry) begin
      retries_q <= retries_q + 1'b1;
    end
  end

  assign crs_wait_valid_o = crs_retry;
  assign crs_wait_tag_o = s2_tag_q;
  assign crs_reissue_o = retry_resume;

  // Inbound posted barrier. Every completion without RO moves the tag's stamp to the
  // posted number it carries from its arrival at the parser, and a commit that still
  // needs data or OKAY holds until that number is visible. Both gaps are formed from
  // registers and inputs before the late commit decision selects one.
  assign stamp_base_valid = s2_stamp_valid_q;
  assign stamp_base = s2_stamp_q;
  assign stamp_renew = sop_slot && !s2_ro_q;
  assign stamp_after_valid = stamp_renew || stamp_base_valid;
  assign stamp_after = stamp_renew ? s2_posted_seq_q : stamp_base;
  assign posted_gap = inbound_visible_seq_i - s2_posted_seq_q;
  assign base_gap = inbound_visible_seq_i - stamp_base;
  assign barrier_closed = stamp_renew ? posted_gap[SeqBits-1] :
      stamp_base_valid && base_gap[SeqBits-1];
  assign needs_barrier = final_commit || crs_show || (s2_cfg_q && (fail_ur || fail_crs));

  assign commit_hold_o = needs_barrier && barrier_closed;
  assign commit_stamp_o = stamp_after;

  // Row writes. A two-row cell is written whole into a new cell once its second
  // row or the packet's last row is here, and its first row is held until then.
  // A second row written alone would be tied to the bank of the first and could
  // make the first read of a piece yield.
  assign row_hint = (cpl_slot && (s2_sop_q ? s2_with_data_q : packet_go)) || extra_pending_q;
  assign row_pos = (cpl_slot && s2_sop_q) ? s2_row_q : packet_row_q;
  assign row_last = extra_pending_q || (cpl_slot && s2_eop_q && (!s2_extra_q || spill_now));
  assign need_cell = RowsPerCell == 1 || row_pos || row_last;
  assign need_cell_hint = RowsPerCell == 1 || row_pos || extra_pending_q || (cpl_slot && s2_eop_q);
  assign row_go = (cpl_slot && (s2_sop_q ? accept && s2_with_data_q : packet_go)) || extra_pending_q;
  assign take_cell = row_go && need_cell;

  // Spilled row in the beat's own slot: the second row of a two-row cell that the beat
  // starts, or else a cell of its own
  assign spill_now = cpl_slot && s2_eop_q && s2_extra_q && !s2_late_q && !s2_flagged_q;
  assign spill_cell = spill_now && (RowsPerCell == 1 || row_pos);
  assign take_pair = take_cell && spill_cell;

  always_comb begin
    list_after = list_now;
    if (take_cell) begin
      if (list_now.count == '0) list_after.head = alloc_cell_i;
      if (list_now.count == tcl_pkg::PieceCellBits'(1)) list_after.second = alloc_cell_i;
      list_after.prev_tail = list_now.tail;
      list_after.tail = alloc_cell_i;
      list_after.count = list_now.count + 1'b1;
    end
    if (take_pair) begin
      if (list_now.count == '0) list_after.second = pair_cell_i;
      list_after.prev_tail = alloc_cell_i;
      list_after.tail = pair_cell_i;
      list_after.count = list_now.count + tcl_pkg::PieceCellBits'(2);
    end
  end

  assign row_want_cell_o = row_hint && need_cell_hint;
  assign row_take_cell_o = take_cell;
  assign row_valid_o = take_cell;
  assign row_hold_o = row_go && !need_cell;
  assign row_cell_o = alloc_cell_i;
  assign row_select_o = row_pos;
  assign row_poison_o = sop_slot ? s2_ep_q : packet_ep_q;
  assign pair_want_o = row_want_cell_o && spill_cell;
  assign pair_take_o = take_pair;
  assign spill_row_o = take_cell && spill_now && !spill_cell;

  tcl_cpl_align #(
      .DataBits(DataBits)
  ) u_align (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (s1_valid_q && !s1_event_q),
      .in_data_i     (s1_data_q),
      .in_shift_i    (s1_shift_q),
      .in_broadcast_i(s1_broadcast),
      .row_take_i    (cpl_slot),
      .row_o         (row_data_o),
      .spill_o       (spill_data_o)
  );

  // The link table points two cells ahead, in the half of the cell's place in its list
  assign link_write_o = take_cell && list_now.count >= tcl_pkg::PieceCellBits'(2);
  assign link_odd_o = list_now.count[0];
  assign link_waddr_o = list_now.prev_tail;
  assign link_wdata_o = alloc_cell_i;
  assign spill_link_write_o = take_pair && list_now.count != '0;
  assign spill_link_odd_o = !list_now.count[0];
  assign spill_link_waddr_o = list_now.tail;
  assign spill_link_wdata_o = pair_cell_i;

  // Entry write-back and the forwarding copy
  assign ctx_write = row_go;

  always_comb begin
    ctx_d = ctx_q;
    ctx_d.list = list_after;
    if (sop_slot) begin
      ctx_d.remaining   = s2_new_remaining_q;
      ctx_d.lower_addr  = s2_new_lower_q;
      ctx_d.stamp_valid = stamp_after_valid;
      ctx_d.stamp       = stamp_after;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      ctx_tag_q <= '0;
      ctx_q <= '0;
      last_sop_accept_q <= 1'b0;
      fresh_q <= '0;
    end else begin
      last_sop_accept_q <= sop_slot && accept;
      if (ctx_write) begin
        ctx_valid_q <= 1'b1;
        ctx_tag_q <= slot_tag;
        ctx_q <= ctx_d;
        fresh_q[slot_tag] <= 1'b0;
      end else if (issue_valid_i && issue_i.tag == ctx_tag_q) begin
        ctx_valid_q <= 1'b0;
      end
      if (issue_valid_i) fresh_q[issue_i.tag] <= 1'b1;
    end
  end

  tcl_ram_1r1w #(
      .Words(Tags),
      .Bits ($bits(dyn_t))
  ) u_dyn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ctx_write),
      .waddr_i(slot_tag),
      .wdata_i(ctx_d),
      .re_i   (dyn_read),
      .raddr_i(read_tag),
      .rdata_o(dyn_rdata)
  );

  // Packet registers
  assign extra_next = cpl_slot && s2_eop_q && s2_extra_q && s2_late_q &&
      (s2_sop_q ? accept : packet_go && !s2_flagged_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_accept_q <= 1'b0;
      packet_final_q <= 1'b0;
      packet_ep_q <= 1'b0;
      packet_row_q <= 1'b0;
      packet_tag_q <= '0;
      packet_entry_q <= '0;
      extra_pending_q <= 1'b0;
    end else begin
      extra_pending_q <= extra_next;
      if (sop_slot) begin
        packet_accept_q <= accept;
        packet_final_q <= s2_final_q;
        packet_ep_q <= s2_ep_q;
        packet_tag_q <= s2_tag_q;
        packet_entry_q <= s2_entry_q;
      end
      if (row_go) packet_row_q <= RowsPerCell > 1 ? !row_pos : 1'b0;
    end
  end

  // Tag state and the finished-tag record
  always_comb begin
    rmw_write_o.valid = commit || crs_retry || retry_resume;
    rmw_write_o.tag   = s2_tag_q;
    if (final_commit || crs_show) rmw_write_o.state = tcl_pkg::TAG_COMPLETE;
    else if (crs_retry) rmw_write_o.state = tcl_pkg::TAG_RETRY;
    else if (retry_resume) rmw_write_o.state = tcl_pkg::TAG_WAITING;
    else rmw_write_o.state = tcl_pkg::TAG_FAILED;
  end
  assign commit_valid_o = commit;
  assign commit_tag_o = s2_tag_q;

  assign done_now = fail_sop || fail_eop || event_fail || crs_show ||
      (final_commit && !(s2_extra_q && s2_late_q));
  assign done_extra = extra_pending_q && packet_final_q;
  assign done_write_o = done_now || done_extra;
  assign done_tag_o = slot_tag;

  always_comb begin
    done_o = '0;
    done_o.id = entry_now.id;
    done_o.kind = entry_now.kind;
    done_o.flush = entry_now.flush;
    done_o.write = entry_now.write;
    done_o.crs_visible = crs_show;
    done_o.beats = entry_now.beats;
    done_o.first_offset = entry_now.first_offset;
    done_o.size = entry_now.size;
    done_o.last = entry_now.last;
    done_o.cells = entry_now.cells;
    done_o.head = list_after.head;
    done_o.second = list_after.second;
    done_o.count = list_after.count;
    done_o.fail = (fail_sop || fail_eop || event_fail) ? fail_kind : tcl_pkg::FAIL_NONE;
    // A flushed request may still be answered over a link kept up, so it is quarantined like an
    // expired one, and the tracker frees the tag at once where the request is void.
    done_o.quarantine = fail_quarantine || event_fail;
  end

  // Event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.timeout <= event_fail && s2_event_kind_q == tcl_pkg::EVENT_EXPIRE;
      events_o.unexpected_cpl <= unexpected;
      events_o.malformed_cpl <= malformed;
      events_o.byte_count_error <= bc_error;
      events_o.lower_addr_error <= la_error;
      events_o.rcb_error <= rcb_error;
      events_o.payload_error <= payload_error;
      events_o.poisoned_cpl <= accept && s2_ep_q;
      events_o.ur_cpl <= fail_ur;
      events_o.ca_cpl <= fail_ca;
      events_o.crs_cpl <= crs;
    end
  end

`ifndef SYNTHESIS
  cpl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && !cpl_ready_o |=> cpl_valid_i && $stable(
      cpl_i
  ))
  else $error("tcl_reasm_rmw: completion beat changed while stalled");

  expire_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_valid_i && !expire_ready_o |=> expire_valid_i && $stable(
      expire_i
  ));

  flush_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i && !flush_ready_o |=> flush_valid_i && $stable(
      flush_i
  ));

  malformed_at_eop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_i && cpl_malformed_i |-> cpl_i.eop);

  surplus_writes_no_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_slot && !s2_sop_q && s2_surplus_q |-> !row_go && !extra_next);

  extra_slot_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) extra_pending_q |-> !s2_valid_q);

  commit_from_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> waiting || (event_fail && retrying));

  event_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_wait_q <= EventWaitBits'(EventPatience));

  event_only_in_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_event |-> !cpl_valid_i || event_forced);

  // The parser keeps the cycle after a doubtful spill free of completion beats
  spill_gap_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) extra_hold |-> !cpl_valid_i)
  else $error("tcl_reasm_rmw: completion beat offered behind a spill without a second cell");

  event_slot_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_event && cpl_valid_i);

  one_outcome_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {commit, crs_retry, retry_resume}
  ));

  crs_shown :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crs_show);

  crs_reissued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retry_resume);

  crs_past_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fail_crs);

  write_tag_has_no_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sop_slot && accept && s2_entry_q.write |-> !take_cell && s2_eop_q);

  row_only_when_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_cell |-> row_want_cell_o);

  held_row_is_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_hold_o |-> !row_pos);

  cells_within_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_cell |-> list_now.count < entry_now.cells) and
      (take_pair |-> list_now.count + 1'b1 < entry_now.cells))
  else $error("tcl_reasm_rmw: tag %0d takes more cells than it reserved", slot_tag);

  // Only a final completion can spill, because a non-final one ends on an RCB boundary
  spill_only_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_pair || spill_row_o || extra_next |-> (s2_sop_q ? s2_final_q : packet_final_q));

  list_in_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_go && !(cpl_slot && s2_sop_q) |-> ctx_hit);
`endif

endmodule
