// Error records and containment registers of one root port
//
// Every unit reports its errors as one report per cycle, a bit per kind and the header of the
// TLP at fault. We register the reports, then set the status bits, log the first unmasked header,
// raise the containment trigger and mark IRQ_EVENT records pending. The per-kind occurrence
// counts are registered once more before they reach the saturating counters, so the adder
// stage holds nothing but the add.
module tcl_err_log
  import tcl_pkg::*;
#(
    // The error block is the same in every build
    /* verilator lint_off UNUSEDPARAM */
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type reg_req_t = tcl_reg_req_t,
    parameter type reg_resp_t = tcl_reg_resp_t,
    parameter type irq_record_t = tcl_irq_record_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Register sub-bus
    input  reg_req_t  reg_req_i,
    output reg_resp_t reg_resp_o,

    // Error reports and dropped TLPs
    input tcl_err_report_t [ErrSources-1:0] report_i,
    input logic                             late_dropped_i,

    // Containment state machine
    input  tcl_contain_state_e        contain_state_i,
    input  logic                      contain_entered_i,
    input  logic                      release_pending_i,
    output logic                      trigger_o,
    output logic                      release_request_o,
    output logic               [23:0] credit_stall_cycles_o,

    // IRQ_EVENT records
    output logic        event_valid_o,
    output irq_record_t event_o,
    input  logic        event_ready_i
);

  typedef logic [ApbDataBits-1:0] word_t;
  typedef logic [ErrKinds-1:0] kinds_t;
  typedef logic [$clog2(ErrSources+1)-1:0] occurrences_t;

  localparam int unsigned KindBits = 5;
  localparam int unsigned SeverityBits = 2;
  localparam int unsigned EventSources = ErrKinds + 1;
  localparam int unsigned EventIndexBits = $clog2(EventSources);
  localparam logic [EventSources-1:0] ContainEvent = {1'b1, {ErrKinds{1'b0}}};

  // Register offsets
  localparam logic [7:0] OffsetStatus = 8'h00;
  localparam logic [7:0] OffsetMask = 8'h04;
  localparam logic [7:0] OffsetSeverity0 = 8'h08;
  localparam logic [7:0] OffsetSeverity1 = 8'h0C;
  localparam logic [7:0] OffsetFirst = 8'h10;
  localparam logic [7:0] OffsetHeader0 = 8'h14;
  localparam logic [7:0] OffsetHeader1 = 8'h18;
  localparam logic [7:0] OffsetHeader2 = 8'h1C;
  localparam logic [7:0] OffsetHeader3 = 8'h20;
  localparam logic [7:0] OffsetIrqEnable = 8'h24;
  localparam logic [7:0] OffsetContainCtrl = 8'h30;
  localparam logic [7:0] OffsetContainStatus = 8'h34;
  localparam logic [7:0] OffsetCreditStall = 8'h38;
  localparam logic [7:0] OffsetContainCount = 8'h3C;
  localparam logic [7:0] OffsetLateDropped = 8'h40;

  // Field positions
  localparam int unsigned FirstValidBit = 31;
  localparam int unsigned CtrlTrigger = 0;
  localparam int unsigned CtrlRelease = 1;
  localparam int unsigned CtrlFatalMsg = 2;
  localparam int unsigned CtrlNonfatalMsg = 3;
  localparam int unsigned CtrlStateIrq = 4;

  // Severity at reset: two bits per kind, 0 correctable, 1 non-fatal, 2 fatal. Malformed TLPs
  // are dropped and counted but do not stop the port unless software raises their severity.
  localparam logic [2*ErrKinds-1:0] SeverityReset = {2'd2, 32'h4669_5555};
  localparam logic [CreditStallBits-1:0] CreditStallReset = 24'h10_0000;

  // Registered reports
  tcl_err_report_t [     ErrSources-1:0] report_q;
  logic                                  late_q;

  // Registers
  kinds_t                                status_q;
  kinds_t                                mask_q;
  logic            [     2*ErrKinds-1:0] severity_q;
  kinds_t                                irq_enable_q;
  logic                                  first_valid_q;
  tcl_err_kind_e                         first_kind_q;
  tcl_tlp_hdr_t                          first_hdr_q;
  logic                                  fatal_msg_q;
  logic                                  nonfatal_msg_q;
  logic                                  state_irq_q;
  logic            [CreditStallBits-1:0] credit_stall_q;
  word_t                                 contain_count_q;
  word_t                                 late_dropped_q;
  word_t           [       ErrKinds-1:0] count_q;
  occurrences_t    [       ErrKinds-1:0] occurrences_q;

  // Access decode
  logic                                  write;
  word_t                                 strobe_mask;
  word_t                                 wdata;
  logic                                  counter_hit;
  reg_resp_t                             answer;
  logic            [       KindBits-1:0] counter_index;

  always_comb begin
    for (int unsigned lane = 0; lane < ApbDataBits / 8; lane++) begin
      strobe_mask[8*lane+:8] = {8{reg_req_i.strb[lane]}};
    end
  end

  assign write = reg_req_i.valid && reg_req_i.write;
  assign wdata = reg_req_i.wdata & strobe_mask;
  assign counter_index = reg_req_i.offset[2+:KindBits];
  assign counter_hit = reg_req_i.offset[7] && reg_req_i.offset[1:0] == '0
      && 32'(counter_index) < ErrKinds;

  function automatic word_t merge(input word_t old_value, input word_t mask);
    return (old_value & ~(strobe_mask & mask)) | (reg_req_i.wdata & strobe_mask & mask);
  endfunction

  // Input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
      late_q   <= 1'b0;
    end else begin
      report_q <= report_i;
      late_q   <= late_dropped_i;
    end
  end

  // Occurrences of this cycle
  kinds_t        any;
  kinds_t        unmasked;
  kinds_t        contain_kinds;
  logic          contain_now;
  logic          log_now;
  tcl_err_kind_e log_kind;
  tcl_tlp_hdr_t  log_hdr;

  always_comb begin
    any = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      any |= report_q[source].kinds;
    end
  end

  assign unmasked = any & ~mask_q;

  // Kinds that start containment; messages go by CONTAIN_CTRL, not by severity
  always_comb begin
    contain_kinds = '0;
    for (int unsigned kind = 0; kind < ErrKinds; kind++) begin
      contain_kinds[kind] = severity_q[SeverityBits*kind+1];
    end
    contain_kinds[ERR_MSG_ERR_COR] = 1'b0;
    contain_kinds[ERR_MSG_ERR_NONFATAL] = nonfatal_msg_q;
    contain_kinds[ERR_MSG_ERR_FATAL] = fatal_msg_q;
  end

  assign contain_now = |(unmasked & contain_kinds);

  // First unmasked occurrence: the lowest source, then its lowest kind
  always_comb begin
    log_kind = ERR_MALFORMED_TLP;
    log_hdr  = '0;
    for (int source = ErrSources - 1; source >= 0; source--) begin
      if (|(report_q[source].kinds & ~mask_q)) begin
        log_hdr = report_q[source].hdr;
        for (int kind = ErrKinds - 1; kind >= 0; kind--) begin
          if (report_q[source].kinds[kind] && !mask_q[kind]) log_kind = tcl_err_kind_e'(kind);
        end
      end
    end
  end

  // A clearing write and an occurrence in one cycle log the occurrence
  logic first_clear;
  assign first_clear = write && reg_req_i.offset == OffsetFirst && wdata[FirstValidBit];
  assign log_now = |unmasked && (!first_valid_q || first_clear);

  // Status, log and settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      mask_q <= '0;
      severity_q <= SeverityReset;
      irq_enable_q <= '0;
      first_valid_q <= 1'b0;
      first_kind_q <= ERR_MALFORMED_TLP;
      first_hdr_q <= '0;
      fatal_msg_q <= 1'b1;
      nonfatal_msg_q <= 1'b0;
      state_irq_q <= 1'b0;
      credit_stall_q <= CreditStallReset;
    end else begin
      status_q <= (status_q & ~((write && reg_req_i.offset == OffsetStatus) ?
          kinds_t'(wdata) : '0)) | unmasked;
      if (log_now) begin
        first_valid_q <= 1'b1;
        first_kind_q  <= log_kind;
        first_hdr_q   <= log_hdr;
      end else if (first_clear) begin
        first_valid_q <= 1'b0;
      end
      if (write) begin
        case (reg_req_i.offset)
          OffsetMask: mask_q <= kinds_t'(merge(word_t'(mask_q), word_t'({ErrKinds{1'b1}})));
          OffsetSeverity0: severity_q[31:0] <= merge(severity_q[31:0], '1);
          OffsetSeverity1: begin
            severity_q[2*ErrKinds-1:32] <= 2'(merge(word_t'(severity_q[2*ErrKinds-1:32]), 32'h3));
          end
          OffsetIrqEnable: begin
            irq_enable_q <= kinds_t'(merge(word_t'(irq_enable_q), word_t'({ErrKinds{1'b1}})));
          end
          OffsetContainCtrl: begin
            if (reg_req_i.strb[0]) begin
              fatal_msg_q <= reg_req_i.wdata[CtrlFatalMsg];
              nonfatal_msg_q <= reg_req_i.wdata[CtrlNonfatalMsg];
              state_irq_q <= reg_req_i.wdata[CtrlStateIrq];
            end
          end
          OffsetCreditStall: begin
            credit_stall_q <= CreditStallBits'(merge(word_t'(credit_stall_q), 32'h00FF_FFFF));
          end
          default: ;
        endcase
      end
    end
  end

  // Containment requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_o <= 1'b0;
      release_request_o <= 1'b0;
    end else begin
      trigger_o <= contain_now ||
          (write && reg_req_i.offset == OffsetContainCtrl && wdata[CtrlTrigger]);
      release_request_o <= write && reg_req_i.offset == OffsetContainCtrl && wdata[CtrlRelease];
    end
  end

  assign credit_stall_cycles_o = credit_stall_q;

  // Counters
  // Occurrences are summed in one stage and added in the next. A clearing write keeps the
  // occurrences that reach the adder in its cycle, as the RC rule asks.
  occurrences_t [ErrKinds-1:0] occurrences;

  always_comb begin
    for (int unsigned kind = 0; kind < ErrKinds; kind++) begin
      occurrences[kind] = '0;
      for (int unsigned source = 0; source < ErrSources; source++) begin
        occurrences[kind] += occurrences_t'(report_q[source].kinds[kind]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) occurrences_q <= '0;
    else occurrences_q <= occurrences;
  end

  function automatic word_t saturating_add(input word_t value, input word_t increment);
    logic [ApbDataBits:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[ApbDataBits] ? '1 : sum[ApbDataBits-1:0];
  endfunction

  for (genvar kind = 0; kind < ErrKinds; kind++) begin : gen_counter
    logic clear;
    assign clear = write && counter_hit && counter_index == KindBits'(kind);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[kind] <= '0;
      end else if (clear) begin
        count_q[kind] <= word_t'(occurrences_q[kind]);
      end else begin
        count_q[kind] <= saturating_add(count_q[kind], word_t'(occurrences_q[kind]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_count_q <= '0;
      late_dropped_q  <= '0;
    end else begin
      if (write && reg_req_i.offset == OffsetContainCount) begin
        contain_count_q <= word_t'(contain_entered_i);
      end else begin
        contain_count_q <= saturating_add(contain_count_q, word_t'(contain_entered_i));
      end
      if (write && reg_req_i.offset == OffsetLateDropped) begin
        late_dropped_q <= word_t'(late_q);
      end else begin
        late_dropped_q <= saturating_add(late_dropped_q, word_t'(late_q));
      end
    end
  end

  // IRQ_EVENT records
  // One record is pending per kind, so occurrences of a kind while its record waits share it.
  // The record on offer keeps its kind, but its severity and STATE are read from the registers
  // until the message unit takes it, so it carries them as they are when it leaves.
  logic               [  EventSources-1:0] pending_q;
  logic               [  EventSources-1:0] pending_set;
  logic               [  EventSources-1:0] offered_q;
  logic               [  EventSources-1:0] taken;
  logic               [  EventSources-1:0] event_grant;
  logic               [EventIndexBits-1:0] event_index;
  logic                                    event_pick;
  logic                                    event_load;
  logic                                    event_valid_q;
  logic               [EventIndexBits-1:0] event_index_q;
  tcl_contain_state_e                      state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= CONTAIN_RUNNING;
    else state_q <= contain_state_i;
  end

  assign pending_set = {state_irq_q && contain_state_i != state_q, unmasked & irq_enable_q};
  assign event_load = !event_valid_q || event_ready_i;

  assign taken = event_ready_i ? offered_q : '0;

  tcl_rr_arb #(
      .Requesters(EventSources)
  ) u_event_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pending_q & ~offered_q),
      .lock_i (1'b0),
      .ready_i(event_load),
      .valid_o(event_pick),
      .grant_o(event_grant),
      .index_o(event_index)
  );

  // A change of STATE in the cycle its record is taken is already in that record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      event_valid_q <= 1'b0;
      event_index_q <= '0;
      offered_q <= '0;
    end else begin
      pending_q <= (pending_q & ~taken) | (pending_set & ~(taken & ContainEvent));
      if (event_load) begin
        event_valid_q <= event_pick;
        event_index_q <= event_index;
        offered_q <= event_grant;
      end
    end
  end

  always_comb begin
    event_o = '0;
    event_o.kind = IRQ_EVENT;
    if (32'(event_index_q) == ErrKinds) begin
      event_o.data[IrqEventContain] = 1'b1;
      event_o.data[1:0] = contain_state_i;
    end else begin
      event_o.data[KindBits-1:0] = KindBits'(event_index_q);
      event_o.data[IrqEventSeverityLow+:SeverityBits] =
          severity_q[SeverityBits*event_index_q+:SeverityBits];
    end
  end

  assign event_valid_o = event_valid_q;

  // Read word
  // The answer is registered in every cycle, valid or not, so it leaves the unit from a flop in
  // the cycle after the request. The register block takes it in the APB access phase, which
  // follows the setup phase that carried the offset.
  always_comb begin
    answer.rdata = '0;
    answer.error = 1'b0;
    case (reg_req_i.offset)
      OffsetStatus: answer.rdata = word_t'(status_q);
      OffsetMask: answer.rdata = word_t'(mask_q);
      OffsetSeverity0: answer.rdata = severity_q[31:0];
      OffsetSeverity1: answer.rdata = word_t'(severity_q[2*ErrKinds-1:32]);
      OffsetFirst: answer.rdata = {first_valid_q, 26'h0, first_kind_q};
      OffsetHeader0: answer.rdata = tcl_hdr_dw(first_hdr_q, 0);
      OffsetHeader1: answer.rdata = tcl_hdr_dw(first_hdr_q, 1);
      OffsetHeader2: answer.rdata = tcl_hdr_dw(first_hdr_q, 2);
      OffsetHeader3: answer.rdata = tcl_hdr_dw(first_hdr_q, 3);
      OffsetIrqEnable: answer.rdata = word_t'(irq_enable_q);
      OffsetContainCtrl: begin
        answer.rdata[CtrlRelease] = release_pending_i
            || (release_request_o && contain_state_i != CONTAIN_RUNNING);
        answer.rdata[CtrlFatalMsg] = fatal_msg_q;
        answer.rdata[CtrlNonfatalMsg] = nonfatal_msg_q;
        answer.rdata[CtrlStateIrq] = state_irq_q;
      end
      OffsetContainStatus: answer.rdata = word_t'(contain_state_i);
      OffsetCreditStall: answer.rdata = word_t'(credit_stall_q);
      OffsetContainCount: answer.rdata = contain_count_q;
      OffsetLateDropped: answer.rdata = late_dropped_q;
      default: begin
        if (counter_hit) answer.rdata = count_q[counter_index];
        else answer.error = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_resp_o <= '0;
    end else begin
      reg_resp_o <= answer;
    end
  end

`ifndef SYNTHESIS
  event_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && !event_ready_i |=> event_valid_o && $stable(
      event_index_q
  ));

  event_offered_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o |-> pending_q[event_index_q] && offered_q == EventSources'(1) << event_index_q);

  first_kind_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_now |-> unmasked[log_kind]);

  status_only_unmasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (status_q & ~$past(
      status_q
  )) != '0 |-> ((status_q & ~$past(
      status_q
  )) & $past(
      mask_q
  )) == '0);
`endif

endmodule
