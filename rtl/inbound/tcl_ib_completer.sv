// Completer for device reads of one root port
//
// Every AXI read takes a read slot, whose number is its ARID, and room for all its beats in the
// read buffer before it goes to AR, so R is never held. R beats of different slots interleave;
// each beat takes a free line of the buffer and is listed in its slot's current completion,
// which is cut at every MPS-aligned address. A completion is queued once its last beat is in,
// reserves its space in the outbound completion queue, and is then read out of the buffer and
// moved down to lane 0. Completions of one read stay in address order, and completions of
// different reads leave in the order they became whole.

module tcl_ib_completer
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type tlp_beat_t = logic,
    parameter type dma_ax_t = logic,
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

    output logic    ar_valid_o,
    output dma_ax_t ar_o,
    input  logic    ar_ready_i,

    input  logic   r_valid_i,
    input  dma_r_t r_i,
    output logic   r_ready_o,

    // Space in the outbound completion queue, one completion at a time
    output logic        cpl_reserve_valid_o,
    output logic [10:0] cpl_reserve_dws_o,
    output logic [ 5:0] cpl_reserve_tlps_o,
    input  logic        cpl_grant_i,

    output logic      cpl_valid_o,
    output tlp_beat_t cpl_o,
    input  logic      cpl_ready_i,

    output logic busy_o,
    output logic axi_error_o
);

  localparam int unsigned BeatDws = tcl_beat_dws(Cfg);
  localparam int unsigned LaneBits = $clog2(BeatDws);
  localparam int unsigned BeatShift = LaneBits + 2;
  localparam int unsigned ChunkBeats = Cfg.max_payload_bytes / tcl_beat_bytes(Cfg);
  localparam int unsigned BeatCountBits = $clog2(ChunkBeats) + 1;
  localparam int unsigned Slots = Cfg.dma_slots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Lines = 256;
  localparam int unsigned LineBits = $clog2(Lines);
  localparam int unsigned LineCountBits = LineBits + 1;
  localparam int unsigned ReadBeatBits = 8;
  localparam int unsigned RecordDepth = 4;

  typedef logic [Cfg.data_bits-1:0] data_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [BeatCountBits-1:0] beat_count_t;
  typedef line_t [ChunkBeats-1:0] line_list_t;

  // A completion to send: a whole one with its lines, or an answer without data
  typedef struct packed {
    logic [15:0]           requester_id;
    logic [MaxTagBits-1:0] tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic                  data;
    logic                  zero;
    tcl_cpl_status_e       status;
    logic [12:0]           byte_count;
    logic [6:0]            lower_addr;
    logic [10:0]           dws;
    logic [LaneBits-1:0]   first_lane;
    logic [LaneBits-1:0]   last_lane;
    beat_count_t           beats;
    logic [1:0]            resp;
    line_list_t            lines;
  } cpl_entry_t;

  typedef struct packed {
    cpl_entry_t entry;
    logic       discard;
  } granted_t;

  // Completion header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tcl_tlp_hdr_t cpl_header(input cpl_entry_t entry, input logic with_data,
                                              input tcl_cpl_status_e status,
                                              input logic [15:0] completer_id);
    tcl_tlp_hdr_t hdr;
    hdr = '0;
    hdr[31:29] = with_data ? 3'b010 : 3'b000;
    hdr[28:24] = 5'b01010;
    hdr[23] = entry.tag[9];
    hdr[22:20] = entry.tc;
    hdr[19] = entry.tag[8];
    hdr[18] = entry.attr[AttrIdo];
    hdr[13] = entry.attr[AttrRo];
    hdr[12] = entry.attr[AttrNs];
    hdr[9:0] = with_data ? entry.dws[9:0] : 10'd0;
    hdr[63:48] = completer_id;
    hdr[47:45] = status;
    hdr[43:32] = entry.byte_count[11:0];
    hdr[95:80] = entry.requester_id;
    hdr[79:72] = entry.tag[7:0];
    hdr[70:64] = entry.lower_addr;
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [12:0] mps;
  beat_count_t mps_beats;

  assign mps = 13'd128 << ctrl_i.max_payload;
  assign mps_beats = beat_count_t'(mps >> BeatShift);

  // Requests in arrival order
  logic         record_valid;
  tcl_ib_read_t record;
  logic         record_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (tcl_ib_read_t),
      .Depth(RecordDepth)
  ) u_record_fifo (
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

  // Free slots: never-used ones from a fill counter, then those released at RLAST
  logic  [SlotBits:0] slot_fill_q;
  logic  [SlotBits:0] slots_held_q;
  logic               slot_free_valid;
  slot_t              slot_free_head;
  logic               slot_available;
  slot_t              slot_next;
  logic               slot_take;
  logic               slot_release;
  slot_t              slot_released;

  assign slot_available = slot_fill_q != (SlotBits + 1)'(Slots) || slot_free_valid;
  assign slot_next = slot_fill_q != (SlotBits + 1)'(Slots) ? slot_t'(slot_fill_q) : slot_free_head;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (slot_t),
      .Depth(Slots)
  ) u_slot_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(slot_release),
      .push_ready_o(),
      .push_data_i (slot_released),
      .pop_valid_o (slot_free_valid),
      .pop_ready_i (slot_take && slot_fill_q == (SlotBits + 1)'(Slots)),
      .pop_data_o  (slot_free_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_fill_q  <= '0;
      slots_held_q <= '0;
    end else begin
      if (slot_take && slot_fill_q != (SlotBits + 1)'(Slots)) slot_fill_q <= slot_fill_q + 1'b1;
      slots_held_q <= slots_held_q + (SlotBits + 1)'(slot_take) - (SlotBits + 1)'(slot_release);
    end
  end

  // Read buffer room, taken whole at issue and given back one line at a time
  logic [LineCountBits-1:0] lines_free_q;
  logic [  LineCountBits:0] read_beats;
  logic                     line_freed;
  logic                     line_skipped;

  assign read_beats = (LineCountBits + 1)'(record.len) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_free_q <= LineCountBits'(Lines);
    end else begin
      lines_free_q <= lines_free_q - (slot_take ? LineCountBits'(read_beats) : '0) +
          LineCountBits'(line_freed) + LineCountBits'(line_skipped);
    end
  end

  // Issue: an AXI read takes a slot and its lines and goes to AR; an answer without data goes
  // to the answer FIFO. A contained port drops what reaches the head.
  logic       ar_slice_ready;
  logic       answer_push_ready;
  logic       answer_push;
  dma_ax_t    ar_next;
  cpl_entry_t answer;

  assign slot_take = record_valid && !contained_i && record.axi && slot_available &&
      32'(lines_free_q) >= 32'(read_beats) && ar_slice_ready;
  assign answer_push = record_valid && !contained_i && !record.axi && answer_push_ready;
  assign record_pop = slot_take || answer_push || (record_valid && contained_i);

  always_comb begin
    ar_next = '0;
    ar_next.addr = record.addr;
    ar_next.len = record.len;
    ar_next.slot = MaxDmaSlotBits'(slot_next);
  end

  tcl_skid #(
      .T(dma_ax_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slot_take),
      .in_ready_o (ar_slice_ready),
      .in_data_i  (ar_next),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o)
  );

  always_comb begin
    answer = '0;
    answer.requester_id = record.requester_id;
    answer.tag = record.tag;
    answer.tc = record.tc;
    answer.attr = record.attr;
    answer.zero = record.zero;
    answer.status = record.status;
    answer.byte_count = record.finish - record.start;
    answer.lower_addr = record.start[6:0];
    answer.dws = record.zero ? 11'd1 : 11'd0;
  end

  logic       answer_valid;
  cpl_entry_t answer_head;
  logic       answer_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (cpl_entry_t),
      .Depth(2)
  ) u_answer_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(answer_push),
      .push_ready_o(answer_push_ready),
      .push_data_i (answer),
      .pop_valid_o (answer_valid),
      .pop_ready_i (answer_pop),
      .pop_data_o  (answer_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Slot state, loaded at issue and stepped by every R beat of the slot
  logic        [Slots-1:0][            15:0] slot_requester_q;
  logic        [Slots-1:0][  MaxTagBits-1:0] slot_tag_q;
  logic        [Slots-1:0][             2:0] slot_tc_q;
  logic        [Slots-1:0][             2:0] slot_attr_q;
  logic        [Slots-1:0][            12:0] slot_finish_q;
  logic        [Slots-1:0][            12:0] slot_last_q;
  logic        [Slots-1:0][            12:0] slot_cur_q;
  logic        [Slots-1:0][            12:0] slot_block_last_q;
  beat_count_t [Slots-1:0]                   slot_left_q;
  logic        [Slots-1:0][ReadBeatBits-1:0] slot_read_left_q;
  beat_count_t [Slots-1:0]                   slot_got_q;
  logic        [Slots-1:0][             1:0] slot_resp_q;
  logic        [Slots-1:0]                   slot_failed_q;
  line_list_t  [Slots-1:0]                   slot_lines_q;

  // First completion of a read: from its start to the end of its MPS block or of the read
  logic        [     12:0]                   issue_last;
  logic        [     12:0]                   issue_block_last;
  logic        [     12:0]                   issue_end;
  beat_count_t                               issue_left;

  assign issue_last = record.finish - 13'd1;
  assign issue_block_last = record.start | (mps - 13'd1);
  assign issue_end = issue_block_last < issue_last ? issue_block_last : issue_last;
  assign issue_left = beat_count_t'((issue_end >> BeatShift) - (record.start >> BeatShift) + 13'd1);

  // R beats, one a cycle from a register
  logic        beat_valid_q;
  slot_t       beat_slot_q;
  data_t       beat_data_q;
  logic  [1:0] beat_resp_q;
  logic        beat_last_q;

  assign r_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_valid_q <= 1'b0;
    else beat_valid_q <= r_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      beat_slot_q <= slot_t'(r_i.slot);
      beat_data_q <= r_i.data;
      beat_resp_q <= r_i.resp;
      beat_last_q <= r_i.last;
    end
  end

  // Line of the beat
  logic  [LineCountBits-1:0] line_fill_q;
  logic                      line_free_valid;
  line_t                     line_free_head;
  line_t                     beat_line;
  logic                      beat_store;
  line_t                     line_released;

  assign beat_store = beat_valid_q && !slot_failed_q[beat_slot_q];
  assign line_skipped = beat_valid_q && slot_failed_q[beat_slot_q];
  assign beat_line = line_fill_q != LineCountBits'(Lines) ? line_t'(line_fill_q) : line_free_head;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (line_t),
      .Depth(Lines)
  ) u_line_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(line_freed),
      .push_ready_o(),
      .push_data_i (line_released),
      .pop_valid_o (line_free_valid),
      .pop_ready_i (beat_store && line_fill_q == LineCountBits'(Lines)),
      .pop_data_o  (line_free_head),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) line_fill_q <= '0;
    else if (beat_store && line_fill_q != LineCountBits'(Lines)) line_fill_q <= line_fill_q + 1'b1;
  end

  // The beat against its slot
  logic                          beat_chunk_end;
  logic                          beat_final;
  logic       [             1:0] beat_resp_seen;
  logic       [ReadBeatBits-1:0] beat_rest;
  line_list_t                    beat_lines;

  assign beat_chunk_end = slot_left_q[beat_slot_q] == beat_count_t'(1);
  assign beat_final = ReadBeatBits'(slot_left_q[beat_slot_q]) == slot_read_left_q[beat_slot_q];
  assign beat_resp_seen = slot_resp_q[beat_slot_q] != AxiRespOkay ? slot_resp_q[beat_slot_q] :
      beat_resp_q;
  assign beat_rest = slot_read_left_q[beat_slot_q] - 1'b1;
  assign slot_release = beat_valid_q && beat_last_q;
  assign slot_released = beat_slot_q;

  always_comb begin
    beat_lines = slot_lines_q[beat_slot_q];
    beat_lines[slot_got_q[beat_slot_q][BeatCountBits-2:0]] = beat_line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_failed_q <= '0;
    end else begin
      if (slot_take) slot_failed_q[slot_next] <= 1'b0;
      if (beat_valid_q && beat_chunk_end && beat_resp_seen != AxiRespOkay && !beat_final) begin
        slot_failed_q[beat_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_take) begin
      slot_requester_q[slot_next] <= record.requester_id;
      slot_tag_q[slot_next] <= record.tag;
      slot_tc_q[slot_next] <= record.tc;
      slot_attr_q[slot_next] <= record.attr;
      slot_finish_q[slot_next] <= record.finish;
      slot_last_q[slot_next] <= issue_last;
      slot_cur_q[slot_next] <= record.start;
      slot_block_last_q[slot_next] <= issue_block_last;
      slot_left_q[slot_next] <= issue_left;
      slot_read_left_q[slot_next] <= ReadBeatBits'(read_beats);
      slot_got_q[slot_next] <= '0;
      slot_resp_q[slot_next] <= AxiRespOkay;
    end
    if (beat_valid_q) begin
      slot_read_left_q[beat_slot_q] <= slot_read_left_q[beat_slot_q] - 1'b1;
      if (beat_store) slot_lines_q[beat_slot_q] <= beat_lines;
      if (beat_chunk_end) begin
        slot_cur_q[beat_slot_q] <= slot_block_last_q[beat_slot_q] + 13'd1;
        slot_block_last_q[beat_slot_q] <= slot_block_last_q[beat_slot_q] + mps;
        slot_left_q[beat_slot_q] <= beat_rest < ReadBeatBits'(mps_beats) ?
            beat_count_t'(beat_rest) : mps_beats;
        slot_got_q[beat_slot_q] <= '0;
        slot_resp_q[beat_slot_q] <= AxiRespOkay;
      end else begin
        slot_left_q[beat_slot_q] <= slot_left_q[beat_slot_q] - 1'b1;
        slot_got_q[beat_slot_q]  <= slot_got_q[beat_slot_q] + 1'b1;
        slot_resp_q[beat_slot_q] <= beat_resp_seen;
      end
    end
  end

  // Read buffer
  logic  fetch;
  line_t fetch_line;
  data_t line_data;

  tcl_ram_1r1w #(
      .Words(Lines),
      .Bits (Cfg.data_bits)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (beat_store),
      .waddr_i(beat_line),
      .wdata_i(beat_data_q),
      .re_i   (fetch),
      .raddr_i(fetch_line),
      .rdata_o(line_data)
  );

  // A whole completion: its descriptor is worked out a stage after its last beat
  logic                         whole_valid_q;
  logic        [          15:0] whole_requester_q;
  logic        [MaxTagBits-1:0] whole_tag_q;
  logic        [           2:0] whole_tc_q;
  logic        [           2:0] whole_attr_q;
  logic        [          12:0] whole_finish_q;
  logic        [          12:0] whole_cur_q;
  logic        [          12:0] whole_end_q;
  beat_count_t                  whole_beats_q;
  logic        [           1:0] whole_resp_q;
  line_list_t                   whole_lines_q;
  cpl_entry_t                   whole;
  logic                         whole_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) whole_valid_q <= 1'b0;
    else whole_valid_q <= beat_store && beat_chunk_end;
  end

  always_ff @(posedge clk_i) begin
    if (beat_store && beat_chunk_end) begin
      whole_requester_q <= slot_requester_q[beat_slot_q];
      whole_tag_q <= slot_tag_q[beat_slot_q];
      whole_tc_q <= slot_tc_q[beat_slot_q];
      whole_attr_q <= slot_attr_q[beat_slot_q];
      whole_finish_q <= slot_finish_q[beat_slot_q];
      whole_cur_q <= slot_cur_q[beat_slot_q];
      whole_end_q <= beat_final ? slot_last_q[beat_slot_q] : slot_block_last_q[beat_slot_q];
      whole_beats_q <= slot_got_q[beat_slot_q] + 1'b1;
      whole_resp_q <= beat_resp_seen;
      whole_lines_q <= beat_lines;
    end
  end

  always_comb begin
    whole = '0;
    whole.requester_id = whole_requester_q;
    whole.tag = whole_tag_q;
    whole.tc = whole_tc_q;
    whole.attr = whole_attr_q;
    whole.data = 1'b1;
    whole.status = CPL_SC;
    whole.byte_count = whole_finish_q - whole_cur_q;
    whole.lower_addr = whole_cur_q[6:0];
    whole.dws = 11'((whole_end_q >> 2) - (whole_cur_q >> 2) + 13'd1);
    whole.first_lane = whole_cur_q[2+:LaneBits];
    whole.last_lane = whole_end_q[2+:LaneBits];
    whole.beats = whole_beats_q;
    whole.resp = whole_resp_q;
    whole.lines = whole_lines_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) axi_error_o <= 1'b0;
    else axi_error_o <= whole_valid_q && whole_resp_q != AxiRespOkay;
  end

  // Whole completions hold at least one line each, so the FIFO never fills
  logic       queued_valid;
  cpl_entry_t queued;
  logic       queued_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T     (cpl_entry_t),
      .Depth (Lines),
      .UseRam(1'b1)
  ) u_whole_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(whole_valid_q),
      .push_ready_o(whole_push_ready),
      .push_data_i (whole),
      .pop_valid_o (queued_valid),
      .pop_ready_i (queued_pop),
      .pop_data_o  (queued),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reservation, whole completions and answers taking turns
  logic       reserve_valid_q;
  cpl_entry_t reserve_q;
  logic       reserve_leave;
  logic       reserve_load;
  logic       answer_turn_q;
  logic       take_answer;
  logic       granted_push_ready;
  logic       granted_push;
  granted_t   granted_in;

  assign cpl_reserve_valid_o = reserve_valid_q && !contained_i && granted_push_ready;
  assign cpl_reserve_tlps_o = 6'd1;
  assign cpl_reserve_dws_o = reserve_q.data ? (reserve_q.resp == AxiRespOkay ? reserve_q.dws : '0) :
      reserve_q.dws;
  assign granted_push = reserve_valid_q && granted_push_ready && (contained_i || cpl_grant_i);
  assign reserve_leave = granted_push;
  assign reserve_load = (!reserve_valid_q || reserve_leave) && (queued_valid || answer_valid);
  assign take_answer = answer_valid && (answer_turn_q || !queued_valid);
  assign queued_pop = reserve_load && !take_answer;
  assign answer_pop = reserve_load && take_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_valid_q <= 1'b0;
      answer_turn_q   <= 1'b0;
    end else begin
      if (reserve_load) reserve_valid_q <= 1'b1;
      else if (reserve_leave) reserve_valid_q <= 1'b0;
      if (reserve_load) answer_turn_q <= !take_answer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_load) reserve_q <= take_answer ? answer_head : queued;
  end

  always_comb begin
    granted_in.entry   = reserve_q;
    granted_in.discard = contained_i;
  end

  logic     granted_valid;
  granted_t granted;
  logic     granted_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (granted_t),
      .Depth(2)
  ) u_granted_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(granted_push),
      .push_ready_o(granted_push_ready),
      .push_data_i (granted_in),
      .pop_valid_o (granted_valid),
      .pop_ready_i (granted_pop),
      .pop_data_o  (granted),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Fetch: the lines of a granted completion one a cycle, then a header without data where
  // the completion has none or failed on AXI. Each line is freed as it is read.
  typedef struct packed {
    tcl_tlp_hdr_t        hdr;
    logic                stream;
    logic                direct;
    logic                sop;
    logic                eop;
    logic [LaneBits-1:0] first_lane;
    logic [LaneBits-1:0] last_lane;
    logic                zero;
  } item_side_t;

  typedef struct packed {
    data_t      data;
    item_side_t side;
  } item_t;

  logic            [BeatCountBits:0] fed_q;
  logic            [BeatCountBits:0] granted_items;
  beat_count_t                       granted_lines;
  logic                              granted_header;
  logic                              granted_error;
  logic                              fetch_available;
  logic                              fetch_is_line;
  item_side_t                        fetch_side;
  item_side_t                        fetch_side_q;
  logic                              item_valid;
  item_t                             item;
  logic                              item_pop;
  logic            [            1:0] buffered;
  tcl_cpl_status_e                   error_status;

  assign granted_error = granted.entry.data && granted.entry.resp != AxiRespOkay;
  assign granted_lines = granted.entry.data ? granted.entry.beats : '0;
  assign granted_header = !granted.discard && (!granted.entry.data || granted_error);
  assign granted_items = (BeatCountBits + 1)'(granted_lines) + (BeatCountBits + 1)'(granted_header);
  assign fetch_available = granted_valid && granted_items != '0;
  assign fetch_is_line = fed_q < (BeatCountBits + 1)'(granted_lines);
  assign fetch_line = granted.entry.lines[fed_q[BeatCountBits-2:0]];
  assign granted_pop = granted_valid &&
      (granted_items == '0 || (fetch && fed_q + 1'b1 == granted_items));
  assign line_freed = fetch && fetch_is_line;
  assign line_released = fetch_line;
  assign error_status = granted.entry.resp == AxiRespDecerr ? CPL_UR : CPL_CA;

  always_comb begin
    fetch_side = '0;
    fetch_side.first_lane = granted.entry.first_lane;
    fetch_side.last_lane = granted.entry.last_lane;
    fetch_side.zero = granted.entry.zero;
    if (fetch_is_line) begin
      fetch_side.stream = !granted.discard && !granted_error;
      fetch_side.sop = fed_q == '0;
      fetch_side.eop = fed_q + 1'b1 == (BeatCountBits + 1)'(granted_lines);
      fetch_side.hdr = cpl_header(granted.entry, 1'b1, CPL_SC, ctrl_i.requester_id);
    end else begin
      fetch_side.direct = 1'b1;
      fetch_side.hdr = granted.entry.data ?
          cpl_header(granted.entry, 1'b0, error_status, ctrl_i.requester_id) :
          cpl_header(granted.entry, granted.entry.zero, granted.entry.status, ctrl_i.requester_id);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fed_q <= '0;
    else if (granted_pop) fed_q <= '0;
    else if (fetch) fed_q <= fed_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (fetch) fetch_side_q <= fetch_side;
  end

  tcl_read_buffer #(
      .T(item_t)
  ) u_item_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .available_i(fetch_available),
      .fetch_o    (fetch),
      .rdata_i    ({line_data, fetch_side_q}),
      .valid_o    (item_valid),
      .data_o     (item),
      .pop_i      (item_pop),
      .buffered_o (buffered)
  );

  // Emitter: streamed completions through the realigner, headers without data directly once
  // the realigner is empty, so a header never overtakes a completion inside it
  logic                        realign_in;
  logic                        realign_in_ready;
  logic                        realign_valid;
  logic                        realign_out_sop;
  logic                        realign_out_eop;
  logic         [LaneBits-1:0] realign_last_lane;
  data_t                       realign_data;
  tcl_tlp_hdr_t                realign_hdr;
  logic                        realign_out;
  logic         [         2:0] inflight_q;
  logic                        direct_valid;
  tlp_beat_t                   direct_beat;

  assign realign_in = item_valid && item.side.stream && realign_in_ready;
  assign direct_valid = item_valid && item.side.direct && inflight_q == '0 && !realign_valid;
  assign item_pop = realign_in || (item_valid && !item.side.stream && !item.side.direct) ||
      (direct_valid && cpl_ready_i);

  tcl_realign #(
      .DataBits(Cfg.data_bits),
      .SideT   (tcl_tlp_hdr_t)
  ) u_realign (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (item_valid && item.side.stream),
      .in_ready_o     (realign_in_ready),
      .in_data_i      (item.data),
      .in_sop_i       (item.side.sop),
      .in_eop_i       (item.side.eop),
      .in_first_lane_i(item.side.first_lane),
      .in_last_lane_i (item.side.last_lane),
      .target_lane_i  ('0),
      .in_side_i      (item.side.hdr),
      .out_valid_o    (realign_valid),
      .out_ready_i    (cpl_ready_i),
      .out_data_o     (realign_data),
      .out_sop_o      (realign_out_sop),
      .out_eop_o      (realign_out_eop),
      .out_last_lane_o(realign_last_lane),
      .out_side_o     (realign_hdr)
  );

  assign realign_out = realign_valid && cpl_ready_i && realign_out_eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + ((realign_in && item.side.sop) ? 3'd1 : 3'd0) -
          (realign_out ? 3'd1 : 3'd0);
    end
  end

  always_comb begin
    direct_beat = '0;
    direct_beat.hdr = item.side.hdr;
    direct_beat.sop = 1'b1;
    direct_beat.eop = 1'b1;
    direct_beat.dw_count = item.side.zero && item.side.hdr[30] ? DwCountBits'(1) : '0;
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
      cpl_valid_o = direct_valid;
      cpl_o = direct_beat;
    end
  end

  // Anything held, for the release of a contained port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b0;
    end else begin
      busy_o <= record_valid || slots_held_q != '0 || lines_free_q != LineCountBits'(Lines) ||
          beat_valid_q || answer_valid || reserve_valid_q || granted_valid || buffered != '0 ||
          inflight_q != '0 || whole_valid_q;
    end
  end

`ifndef SYNTHESIS
  beat_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> slot_read_left_q[beat_slot_q] != '0);

  r_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> beat_last_q == (beat_chunk_end && beat_final));

  line_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_store && line_fill_q == LineCountBits'(Lines) |-> line_free_valid);

  lines_within_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(lines_free_q) <= Lines);

  whole_fifo_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) whole_valid_q |-> whole_push_ready);

  read_fits_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.axi |-> 32'(read_beats) <= Lines);

  chunk_fits_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_store |-> 32'(slot_got_q[beat_slot_q]) < ChunkBeats);

  reserve_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_reserve_valid_o && !cpl_grant_i && !contained_i |=> contained_i || (cpl_reserve_valid_o && $stable(
      cpl_reserve_dws_o
  )));

  cpl_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(
      cpl_o
  ));

  realign_valid_only_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) realign_valid |-> inflight_q != '0);
`endif

endmodule
