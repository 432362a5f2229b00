// Legal inputs of the reassembly engine, with a model of the tag tracker
module tcl_fv_reasm_inputs #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    parameter type cpl_beat_t = logic,
    parameter type tag_issue_t = logic,
    parameter type tag_event_t = logic,
    parameter type tag_write_t = logic,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned LaneBits = $clog2(Cfg.data_bits / 32)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  tcl_pkg::tcl_port_ctrl_t                              ctrl_i,
    // Receive parser
    input  logic                                                 cpl_valid_i,
    input  logic                    [                       1:0] cpl_beat_i,
    input  tcl_pkg::tcl_cpl_hdr_t                                cpl_hdr_i,
    input  logic                    [  tcl_pkg::DwCountBits-1:0] cpl_dw_count_i,
    input  logic                                                 cpl_malformed_i,
    input  logic                                                 cpl_ready_i,
    output cpl_beat_t                                            cpl_o,
    output logic                    [                      10:0] cpl_length_o,
    // Outbound read engine
    input  logic                                                 issue_valid_i,
    input  logic                    [               TagBits-1:0] issue_tag_i,
    input  logic                    [                IdBits-1:0] issue_id_i,
    input  logic                    [                       2:0] issue_shape_i,
    input  logic                    [                       8:0] issue_beats_i,
    input  logic                    [                       5:0] issue_first_offset_i,
    input  logic                    [                       2:0] issue_size_i,
    input  logic                                                 issue_last_i,
    input  logic                    [tcl_pkg::ByteCountBits-1:0] issue_byte_count_i,
    input  logic                    [                       6:0] issue_lower_addr_i,
    output tag_issue_t                                           issue_o,
    // Tag tracker
    input  logic                                                 unquarantine_i,
    input  logic                    [               TagBits-1:0] unquarantine_tag_i,
    input  logic                    [               TagBits-1:0] entry_read_tag_i,
    output tag_issue_t                                           entry_read_o,
    input  tag_write_t                                           rmw_write_i,
    input  tag_write_t                                           pick_write_i,
    input  tag_write_t                                           retire_write_i,
    input  tag_write_t                                           answer_write_i,
    output tcl_pkg::tcl_tag_state_e [                  Tags-1:0] tag_state_o,
    output tag_issue_t              [                  Tags-1:0] table_o,
    // Timer wheel and containment
    input  logic                                                 expire_valid_i,
    input  logic                                                 expire_retry_i,
    input  logic                    [               TagBits-1:0] expire_tag_i,
    input  logic                                                 expire_ready_i,
    output tag_event_t                                           expire_o,
    input  logic                                                 flush_valid_i,
    input  logic                    [               TagBits-1:0] flush_tag_i,
    input  logic                                                 flush_ready_i,
    output tag_event_t                                           flush_o
);

  import tcl_pkg::*;

  typedef logic [TagBits-1:0] tag_t;

  // Completion beats carry no data, since no property reads it
  always_comb begin
    cpl_o = '0;
    cpl_o.hdr = cpl_hdr_i;
    cpl_o.sop = cpl_beat_i[0];
    cpl_o.eop = cpl_beat_i[1];
    cpl_o.dw_count = cpl_dw_count_i;
  end

  // Issue records as the outbound read engine writes them: a memory read, a flush read, a
  // configuration read or a configuration write
  localparam logic [2:0] ShapeFlush = 3'd1;
  localparam logic [2:0] ShapeCfgRead = 3'd2;
  localparam logic [2:0] ShapeCfgWrite = 3'd3;

  tag_issue_t issue;
  logic [ByteCountBits:0] issue_span;

  assign issue_span = (ByteCountBits + 1)'(issue_lower_addr_i[5:0]) +
      (ByteCountBits + 1)'(issue_byte_count_i) - 1'b1;

  always_comb begin
    issue = '0;
    issue.tag = issue_tag_i;
    issue.id = issue_id_i;
    issue.kind = REQ_MEM;
    issue.beats = issue_beats_i;
    issue.first_offset = issue_first_offset_i;
    issue.size = issue_size_i;
    issue.last = issue_last_i;
    issue.byte_count = issue_byte_count_i;
    issue.lower_addr = issue_lower_addr_i;
    issue.cells = PieceCellBits'(issue_span >> 6) + 1'b1;
    unique case (issue_shape_i)
      ShapeFlush: begin
        issue.flush = 1'b1;
        issue.byte_count = ByteCountBits'(1);
        issue.lower_addr = {issue_lower_addr_i[6:2], 2'b00};
        issue.cells = PieceCellBits'(1);
      end
      ShapeCfgRead: begin
        issue.kind = REQ_CFG0;
        issue.byte_count = ByteCountBits'(4);
        issue.lower_addr = '0;
        issue.cells = PieceCellBits'(1);
      end
      ShapeCfgWrite: begin
        issue.kind = REQ_CFG1;
        issue.write = 1'b1;
        issue.beats = 9'd1;
        issue.size = 3'd2;
        issue.last = 1'b1;
        issue.byte_count = ByteCountBits'(4);
        issue.lower_addr = '0;
        issue.cells = '0;
      end
      default: ;
    endcase
  end

  assign issue_o = issue;

  tag_event_t expire;
  tag_event_t flush;

  assign expire.kind = expire_retry_i ? EVENT_CRS_RETRY : EVENT_EXPIRE;
  assign expire.tag = expire_tag_i;
  assign flush.kind = EVENT_FLUSH;
  assign flush.tag = flush_tag_i;
  assign expire_o = expire;
  assign flush_o = flush;

  // Tag tracker: tag states, the issue table and its registered read
  tcl_tag_state_e [Tags-1:0] state_q;
  tag_issue_t     [Tags-1:0] table_q;
  tag_t                      read_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {Tags{TAG_FREE}};
      table_q    <= '0;
      read_tag_q <= '0;
    end else begin
      read_tag_q <= entry_read_tag_i;
      if (issue_valid_i) begin
        state_q[issue.tag] <= TAG_WAITING;
        table_q[issue.tag] <= issue;
      end
      if (unquarantine_i) state_q[unquarantine_tag_i] <= TAG_FREE;
      if (rmw_write_i.valid) state_q[rmw_write_i.tag] <= rmw_write_i.state;
      if (pick_write_i.valid) state_q[pick_write_i.tag] <= pick_write_i.state;
      if (retire_write_i.valid) state_q[retire_write_i.tag] <= retire_write_i.state;
      if (answer_write_i.valid) state_q[answer_write_i.tag] <= answer_write_i.state;
    end
  end

  assign tag_state_o = state_q;
  assign table_o = table_q;
  assign entry_read_o = table_q[read_tag_q];

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Completion packets start with sop and end with eop on the beat their Length gives, unless
  // the parser flags them malformed there. The parser holds a beat, an expiry and a flush until
  // each is taken.
  logic           [         10:0] sop_length;
  logic           [10-LaneBits:0] sop_beats_left;
  logic           [10-LaneBits:0] beats_left_q;
  logic                           in_packet_q;
  logic                           cpl_held_q;
  logic           [          1:0] cpl_beat_q;
  tcl_cpl_hdr_t                   cpl_hdr_q;
  logic                           cpl_malformed_q;
  logic                           expire_held_q;
  tag_event_t                     expire_q;
  logic                           flush_held_q;
  tag_event_t                     flush_q;
  tcl_port_ctrl_t                 ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q     <= 1'b0;
      beats_left_q    <= '0;
      cpl_held_q      <= 1'b0;
      cpl_beat_q      <= '0;
      cpl_hdr_q       <= '0;
      cpl_malformed_q <= 1'b0;
      expire_held_q   <= 1'b0;
      expire_q        <= '0;
      flush_held_q    <= 1'b0;
      flush_q         <= '0;
    end else begin
      if (cpl_valid_i && cpl_ready_i) begin
        in_packet_q <= !cpl_beat_i[1];
        if (cpl_beat_i[0]) beats_left_q <= sop_beats_left;
        else if (beats_left_q != '0) beats_left_q <= beats_left_q - 1'b1;
      end
      cpl_held_q      <= cpl_valid_i && !cpl_ready_i;
      cpl_beat_q      <= cpl_beat_i;
      cpl_hdr_q       <= cpl_hdr_i;
      cpl_malformed_q <= cpl_malformed_i;
      expire_held_q   <= expire_valid_i && !expire_ready_i;
      expire_q        <= expire;
      flush_held_q    <= flush_valid_i && !flush_ready_i;
      flush_q         <= flush;
    end
  end

  // Port controls are register settings, held still here
  always_ff @(posedge clk_i) ctrl_q <= ctrl_i;

  assign sop_length = cpl_hdr_i.length == '0 ? 11'd1024 : {1'b0, cpl_hdr_i.length};
  assign sop_beats_left = cpl_hdr_i.with_data ? (11 - LaneBits)'((sop_length - 1'b1) >> LaneBits) :
      '0;
  assign cpl_length_o = sop_length;

  always_comb begin
    if (rst_ni) begin
      assume (!started_q || ctrl_i == ctrl_q);

      // Outbound read to tracker: a FREE tag
      assume (!issue_valid_i || state_q[issue_tag_i] == TAG_FREE);
      assume (!issue_valid_i || issue_shape_i <= ShapeCfgWrite);
      assume (!issue_valid_i || issue_beats_i != '0);
      assume (!issue_valid_i || issue_shape_i != 3'd0 ||
              issue_byte_count_i != '0 && issue_byte_count_i <= ByteCountBits'(4096));
      assume (!unquarantine_i || state_q[unquarantine_tag_i] == TAG_QUARANTINED);
      assume (!(unquarantine_i && issue_valid_i && unquarantine_tag_i == issue_tag_i));

      // Receive parser
      assume (!cpl_valid_i || cpl_beat_i[0] == !in_packet_q);
      assume (!cpl_valid_i || !cpl_malformed_i || cpl_beat_i[1]);
      assume (!(cpl_valid_i && cpl_beat_i[1]) || cpl_malformed_i ||
              (cpl_beat_i[0] ? sop_beats_left == '0 : beats_left_q == 1'b1));
      assume (!cpl_held_q || cpl_valid_i && cpl_beat_i == cpl_beat_q && cpl_hdr_i == cpl_hdr_q &&
              cpl_malformed_i == cpl_malformed_q);

      // Timer wheel and containment
      assume (!expire_held_q || expire_valid_i && expire == expire_q);
      assume (!flush_held_q || flush_valid_i && flush == flush_q);
    end
  end

endmodule
