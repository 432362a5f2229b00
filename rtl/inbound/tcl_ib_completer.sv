// Completer for device reads of one root port
//
// Reads arrive in issue order, and because every read of a port carries one AXI ID their R
// beats return in that order too. A planner cuts each read into completions that end at every
// MPS-aligned address, which is also an RCB and a bus-beat boundary. R beats are counted into
// their completions and buffered, and a completion leaves once all its beats are in, so an AXI
// error found in any of them turns it, and the rest of the read, into one CA or UR completion.
// The payload is moved down from its address lanes to lane 0 on the way out.

module tcl_ib_completer
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type tlp_beat_t = logic,
    parameter type dma_r_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the requester ID (our completer ID) and the MPS code are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tcl_port_ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           contained_i,

    input  logic         read_valid_i,
    input  tcl_ib_read_t read_i,
    output logic         read_ready_o,

    input  logic   r_valid_i,
    input  dma_r_t r_i,
    output logic   r_ready_o,

    output logic      cpl_valid_o,
    output tlp_beat_t cpl_o,
    input  logic      cpl_ready_i,

    // Reserved completion space that will not be used, after an AXI error or containment
    output logic        unused_valid_o,
    output logic [10:0] unused_dws_o,
    output logic [ 5:0] unused_tlps_o,

    output logic axi_error_o
);

  localparam int unsigned BeatDws = tcl_beat_dws(Cfg);
  localparam int unsigned LaneBits = $clog2(BeatDws);
  localparam int unsigned BeatShift = LaneBits + 2;
  localparam int unsigned ChunkBeats = Cfg.max_payload_bytes / tcl_beat_bytes(Cfg);
  localparam int unsigned BeatDepth = 4 * ChunkBeats;
  localparam int unsigned ChunkDepth = 4;

  typedef logic [Cfg.data_bits-1:0] data_t;

  typedef struct packed {
    logic [15:0]           requester_id;
    logic [MaxTagBits-1:0] tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic                  axi;
    logic                  zero;
    tcl_cpl_status_e       status;
    logic [12:0]           byte_count;
    logic [6:0]            lower_addr;
    logic [10:0]           dws;
    logic [LaneBits-1:0]   first_lane;
    logic [LaneBits-1:0]   last_lane;
    logic [5:0]            beats;
    logic                  last;
    logic [1:0]            resp;
  } chunk_t;

  // Reads waiting for completion, one per DMA slot
  logic         record_valid;
  tcl_ib_read_t record;
  logic         record_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (tcl_ib_read_t),
      .Depth(Cfg.dma_slots)
  ) u_read_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(read_valid_i),
      .push_ready_o(read_ready_o),
      .push_data_i (read_i),
      .pop_valid_o (record_valid),
      .pop_ready_i (record_pop),
      .pop_data_o  (record),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Planner, one completion per cycle
  logic                plan_valid_q;
  // The start offset is taken straight from the record
  /* verilator lint_off UNUSEDSIGNAL */
  tcl_ib_read_t        plan_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [12:0] plan_cur_q;
  chunk_t              plan_chunk;
  logic                plan_push;
  logic                plan_ready;
  logic         [12:0] plan_last_q;
  logic         [12:0] plan_block_last_q;
  logic                plan_final;
  logic         [12:0] plan_end_byte;
  logic         [12:0] plan_mps;

  // The last byte of the request and of the current MPS block are kept in flops, so a
  // completion's end is one compare and its sizes one subtract
  assign plan_mps = 13'd128 << ctrl_i.max_payload;
  assign plan_final = !plan_q.axi || plan_block_last_q >= plan_last_q;
  assign plan_end_byte = plan_final ? plan_last_q : plan_block_last_q;

  always_comb begin
    plan_chunk.requester_id = plan_q.requester_id;
    plan_chunk.tag = plan_q.tag;
    plan_chunk.tc = plan_q.tc;
    plan_chunk.attr = plan_q.attr;
    plan_chunk.axi = plan_q.axi;
    plan_chunk.zero = plan_q.zero;
    plan_chunk.status = plan_q.status;
    plan_chunk.byte_count = plan_q.finish - plan_cur_q;
    plan_chunk.lower_addr = plan_cur_q[6:0];
    plan_chunk.dws = 11'((plan_end_byte >> 2) - (plan_cur_q >> 2) + 13'd1);
    plan_chunk.first_lane = plan_cur_q[2+:LaneBits];
    plan_chunk.last_lane = plan_end_byte[2+:LaneBits];
    plan_chunk.beats = plan_q.axi ?
        6'((plan_end_byte >> BeatShift) - (plan_cur_q >> BeatShift) + 13'd1) : 6'd0;
    plan_chunk.last = plan_final;
    plan_chunk.resp = AxiRespOkay;
  end

  assign plan_push  = plan_valid_q && plan_ready;
  assign record_pop = record_valid && (!plan_valid_q || (plan_push && plan_chunk.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else if (record_pop) begin
      plan_valid_q <= 1'b1;
    end else if (plan_push && plan_chunk.last) begin
      plan_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_pop) begin
      plan_q <= record;
      plan_cur_q <= record.start;
      plan_last_q <= record.finish - 13'd1;
      plan_block_last_q <= record.start | (plan_mps - 13'd1);
    end else if (plan_push) begin
      plan_cur_q <= plan_block_last_q + 13'd1;
      plan_block_last_q <= plan_block_last_q + plan_mps;
    end
  end

  // Completions waiting for their R beats
  logic   wait_valid;
  chunk_t wait_chunk;
  logic   wait_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (chunk_t),
      .Depth(ChunkDepth)
  ) u_plan_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(plan_push),
      .push_ready_o(plan_ready),
      .push_data_i (plan_chunk),
      .pop_valid_o (wait_valid),
      .pop_ready_i (wait_pop),
      .pop_data_o  (wait_chunk),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // R beats counted into completions. Once a completion has seen an error the later beats of
  // the read are dropped and its later completions are never sent.
  logic         failed_q;
  logic   [5:0] got_q;
  logic   [1:0] resp_q;
  logic         beat_ready;
  logic         done_ready;
  logic         r_take;
  logic         chunk_end;
  logic   [1:0] chunk_resp;
  logic         done_push;
  chunk_t       done_chunk;

  assign chunk_end = wait_chunk.beats == '0 || got_q + 6'd1 == wait_chunk.beats;
  assign r_ready_o = wait_valid && wait_chunk.beats != '0 && (failed_q || beat_ready) &&
      (!chunk_end || done_ready);
  assign r_take = r_valid_i && r_ready_o;
  assign chunk_resp = resp_q != AxiRespOkay || !r_take ? resp_q : r_i.resp;
  assign wait_pop = wait_valid && (wait_chunk.beats == '0 ? done_ready : r_take && chunk_end);
  assign done_push = wait_pop && !failed_q;

  always_comb begin
    done_chunk = wait_chunk;
    done_chunk.resp = chunk_resp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= 1'b0;
      got_q <= '0;
      resp_q <= AxiRespOkay;
    end else if (wait_pop) begin
      failed_q <= !wait_chunk.last && (failed_q || chunk_resp != AxiRespOkay);
      got_q <= '0;
      resp_q <= AxiRespOkay;
    end else if (r_take) begin
      got_q  <= got_q + 6'd1;
      resp_q <= chunk_resp;
    end
  end

  logic  beat_valid;
  data_t beat_data;
  logic  beat_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (data_t),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(r_take && !failed_q),
      .push_ready_o(beat_ready),
      .push_data_i (r_i.data),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat_data),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic   ready_valid;
  chunk_t ready_chunk;
  logic   ready_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (chunk_t),
      .Depth(ChunkDepth)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(done_push),
      .push_ready_o(done_ready),
      .push_data_i (done_chunk),
      .pop_valid_o (ready_valid),
      .pop_ready_i (ready_pop),
      .pop_data_o  (ready_chunk),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) axi_error_o <= 1'b0;
    else axi_error_o <= done_push && chunk_resp != AxiRespOkay;
  end

  // Completion header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tcl_tlp_hdr_t cpl_header(input chunk_t chunk, input logic with_data,
                                              input tcl_cpl_status_e status,
                                              input logic [15:0] completer_id);
    tcl_tlp_hdr_t hdr;
    hdr = '0;
    hdr[31:29] = with_data ? 3'b010 : 3'b000;
    hdr[28:24] = 5'b01010;
    hdr[23] = chunk.tag[9];
    hdr[22:20] = chunk.tc;
    hdr[19] = chunk.tag[8];
    hdr[18] = chunk.attr[AttrIdo];
    hdr[13] = chunk.attr[AttrRo];
    hdr[12] = chunk.attr[AttrNs];
    hdr[9:0] = with_data ? chunk.dws[9:0] : 10'd0;
    hdr[63:48] = completer_id;
    hdr[47:45] = status;
    hdr[43:32] = chunk.byte_count[11:0];
    hdr[95:80] = chunk.requester_id;
    hdr[79:72] = chunk.tag[7:0];
    hdr[70:64] = chunk.lower_addr;
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Emitter: a completion with data streams through the realigner, and a completion without
  // data (UR, CA, or a zero-length read's one DW) is sent directly once the realigner is empty
  typedef enum logic [1:0] {
    EMIT_IDLE    = 2'd0,
    EMIT_STREAM  = 2'd1,
    EMIT_DISCARD = 2'd2
  } emit_e;

  emit_e emit_q;
  logic [5:0] fed_q;
  chunk_t emit_chunk_q;
  logic direct_valid_q;
  tlp_beat_t direct_q;
  logic [2:0] inflight_q;
  logic realign_in_ready;
  logic realign_valid;
  logic realign_in;
  logic realign_sop;
  logic realign_eop;
  logic realign_out_eop;
  logic realign_out_sop;
  logic [LaneBits-1:0] realign_last_lane;
  data_t realign_data;
  tcl_tlp_hdr_t realign_hdr;
  logic realign_out;
  logic start;
  logic start_stream;
  logic start_discard;
  logic start_direct;
  logic direct_after;
  logic feed_last;
  tcl_cpl_status_e error_status;

  assign error_status = ready_chunk.resp == AxiRespDecerr ? CPL_UR : CPL_CA;
  // The next completion starts in the cycle the last beat of the current one is fed
  assign start = (emit_q == EMIT_IDLE || feed_last) && ready_valid && !direct_valid_q;
  assign start_stream = start && ready_chunk.axi && ready_chunk.resp == AxiRespOkay && !contained_i;
  assign start_discard = start && ready_chunk.axi && !start_stream;
  assign start_direct = start && emit_q == EMIT_IDLE && !ready_chunk.axi && inflight_q == '0;
  assign direct_after = !contained_i && ready_chunk.resp != AxiRespOkay;

  assign ready_pop = start_stream || start_discard || start_direct;

  assign realign_in = emit_q == EMIT_STREAM && beat_valid && realign_in_ready;
  assign realign_sop = fed_q == '0;
  assign realign_eop = fed_q + 6'd1 == emit_chunk_q.beats;
  assign feed_last = (realign_in || (emit_q == EMIT_DISCARD && beat_valid)) &&
      fed_q + 6'd1 == emit_chunk_q.beats;
  assign beat_pop = realign_in || (emit_q == EMIT_DISCARD && beat_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q <= EMIT_IDLE;
      fed_q  <= '0;
    end else if (start_stream) begin
      emit_q <= EMIT_STREAM;
      fed_q  <= '0;
    end else if (start_discard) begin
      emit_q <= EMIT_DISCARD;
      fed_q  <= '0;
    end else if (beat_pop) begin
      fed_q <= fed_q + 6'd1;
      if (feed_last) emit_q <= EMIT_IDLE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_stream || start_discard) emit_chunk_q <= ready_chunk;
  end

  // A discarded completion that failed on AXI leaves as one header without data
  logic direct_load;
  tlp_beat_t direct_beat;

  always_comb begin
    direct_beat = '0;
    direct_beat.sop = 1'b1;
    direct_beat.eop = 1'b1;
    if (start_direct) begin
      direct_beat.hdr =
          cpl_header(ready_chunk, ready_chunk.zero, ready_chunk.status, ctrl_i.requester_id);
      direct_beat.dw_count = ready_chunk.zero ? DwCountBits'(1) : '0;
    end else begin
      direct_beat.hdr = cpl_header(ready_chunk, 1'b0, error_status, ctrl_i.requester_id);
    end
  end

  assign direct_load = (start_direct && !contained_i) || (start_discard && direct_after);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_valid_q <= 1'b0;
    end else if (direct_load) begin
      direct_valid_q <= 1'b1;
    end else if (direct_valid_q && inflight_q == '0 && cpl_ready_i) begin
      direct_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct_load) direct_q <= direct_beat;
  end

  tcl_realign #(
      .DataBits(Cfg.data_bits),
      .SideT   (tcl_tlp_hdr_t)
  ) u_realign (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (emit_q == EMIT_STREAM && beat_valid),
      .in_ready_o     (realign_in_ready),
      .in_data_i      (beat_data),
      .in_sop_i       (realign_sop),
      .in_eop_i       (realign_eop),
      .in_first_lane_i(emit_chunk_q.first_lane),
      .in_last_lane_i (emit_chunk_q.last_lane),
      .target_lane_i  ('0),
      .in_side_i      (cpl_header(emit_chunk_q, 1'b1, CPL_SC, ctrl_i.requester_id)),
      .out_valid_o    (realign_valid),
      .out_ready_i    (cpl_ready_i),
      .out_data_o     (realign_data),
      .out_sop_o      (realign_out_sop),
      .out_eop_o      (realign_out_eop),
      .out_last_lane_o(realign_last_lane),
      .out_side_o     (realign_hdr)
  );

  // Packets inside the realigner, so a direct completion never overtakes one
  assign realign_out = realign_valid && cpl_ready_i && realign_out_eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + ((realign_in && realign_sop) ? 3'd1 : 3'd0) -
          (realign_out ? 3'd1 : 3'd0);
    end
  end

  always_comb begin
    if (realign_valid) begin
      cpl_valid_o = 1'b1;
      cpl_o.hdr = realign_hdr;
      cpl_o.data = realign_data;
      cpl_o.sop = realign_out_sop;
      cpl_o.eop = realign_out_eop;
      cpl_o.dw_count = realign_out_eop ? DwCountBits'(realign_last_lane) + DwCountBits'(1) :
          DwCountBits'(BeatDws);
    end else begin
      cpl_valid_o = direct_valid_q && inflight_q == '0;
      cpl_o = direct_q;
    end
  end

  // Reservations returned: completions skipped after an error, and completions discarded or
  // cut down to a header at the emitter
  logic skip;
  logic [10:0] skip_dws;
  logic [10:0] drop_dws;
  logic [5:0] drop_tlps;

  assign skip = wait_pop && failed_q;
  assign skip_dws = skip ? wait_chunk.dws : '0;

  always_comb begin
    drop_dws  = '0;
    drop_tlps = '0;
    if (start_discard) begin
      drop_dws  = ready_chunk.dws;
      drop_tlps = direct_after ? 6'd0 : 6'd1;
    end else if (start_direct && contained_i) begin
      drop_dws  = ready_chunk.zero ? 11'd1 : 11'd0;
      drop_tlps = 6'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unused_valid_o <= 1'b0;
    end else begin
      unused_valid_o <= skip || drop_tlps != '0 || drop_dws != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    unused_dws_o  <= skip_dws + drop_dws;
    unused_tlps_o <= 6'(skip) + drop_tlps;
  end

`ifndef SYNTHESIS
  r_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take |-> r_i.last == (chunk_end && wait_chunk.last));

  chunk_fits_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_push |-> 32'(plan_chunk.beats) <= ChunkBeats);

  cpl_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));

  realign_valid_only_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) realign_valid |-> inflight_q != '0);
`endif

endmodule
