// Read burst cutter
//
// Positions are byte offsets from the 4 KB page of the burst's start address, so every sum here
// is 16 bits wide. A burst is turned into one or two segments (INCR one, WRAP two when it does
// not start at the wrap base) or into one repeated range (FIXED, flush and configuration reads).
// The cutter walks a segment and ends a piece at every multiple of the cut size, one piece per
// cycle. The cut size is MRRS or the piece limit, the buffer divided by the usable tags, so that
// a large MRRS does not leave reads waiting for whole 4 KB reservations.

module tcl_ob_read_cut
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type rd_req_t = logic,
    parameter type piece_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [         2:0] max_read_request_i,
    input logic [MaxTagBits:0] tag_limit_i,
    input logic                ten_bit_tags_i,

    input  logic    rd_req_valid_i,
    input  rd_req_t rd_req_i,
    output logic    rd_req_ready_o,

    output logic   piece_valid_o,
    output piece_t piece_o,
    input  logic   piece_ready_i
);

  localparam int unsigned PosBits = 16;
  localparam int unsigned PageBits = AddrBits - 12;
  localparam int unsigned LimitBits = MaxTagBits + 1;
  localparam int unsigned ShortTags = Cfg.tags < 256 ? Cfg.tags : 256;
  localparam int unsigned BufferShift = $clog2(Cfg.buffer_kib) + 10;

  typedef logic [PosBits-1:0] pos_t;
  typedef logic [Cfg.axi_id_bits-1:0] id_t;

  // Accepted request
  logic           request_valid_q;
  rd_req_t        request_q;
  logic    [11:0] request_mask_q;
  logic           request_ready;

  // Decoded burst
  typedef struct packed {
    logic [PageBits-1:0] page;
    logic [11:0]         start;
    logic [11:0]         aligned;
    logic [14:0]         total;
    logic [11:0]         wrap_mask;
    logic [6:0]          size_bytes;
    logic [7:0]          len;
    logic [1:0]          burst;
    logic [2:0]          size;
    tcl_req_kind_e       kind;
    logic                flush;
    id_t                 id;
    logic [11:0]         mrrs_mask;
  } decode_t;

  logic                         decode_valid_q;
  decode_t                      decode_q;
  logic                         decode_ready;

  // Cutter state
  logic                         cut_valid_q;
  pos_t                         position_q;
  pos_t                         stop_q;
  logic                         second_valid_q;
  pos_t                         second_start_q;
  pos_t                         second_stop_q;
  logic                         single_q;
  logic          [         7:0] repeat_q;
  logic          [PageBits-1:0] page_q;
  logic          [         2:0] size_q;
  tcl_req_kind_e                kind_q;
  logic                         flush_q;
  id_t                          id_q;
  logic          [        11:0] mrrs_mask_q;

  // MRRS as a mask of the offset inside one request
  logic          [        11:0] mrrs_mask;

  always_comb begin
    unique case (max_read_request_i)
      3'd0: mrrs_mask = 12'h07f;
      3'd1: mrrs_mask = 12'h0ff;
      3'd2: mrrs_mask = 12'h1ff;
      3'd3: mrrs_mask = 12'h3ff;
      3'd4: mrrs_mask = 12'h7ff;
      default: mrrs_mask = 12'hfff;
    endcase
  end

  // Piece limit from the usable tags, rounded down to a power of two
  logic [LimitBits-1:0] usable;
  logic [          3:0] usable_log;
  logic [          4:0] limit_shift;
  logic [         11:0] limit_mask_d;
  logic [         11:0] limit_mask_q;

  always_comb begin
    usable = ten_bit_tags_i ? LimitBits'(Cfg.tags) : LimitBits'(ShortTags);
    if (tag_limit_i != '0 && tag_limit_i < usable) usable = tag_limit_i;

    usable_log = '0;
    for (int unsigned bit_index = 1; bit_index < LimitBits; bit_index++) begin
      if (usable[bit_index]) usable_log = 4'(bit_index);
    end

    limit_shift = 5'(BufferShift) - 5'(usable_log);
    if (32'(usable_log) + 9 >= BufferShift) limit_mask_d = 12'h1ff;
    else if (limit_shift >= 5'd12) limit_mask_d = 12'hfff;
    else limit_mask_d = 12'((13'd1 << limit_shift) - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_mask_q <= 12'h1ff;
    end else begin
      limit_mask_q <= limit_mask_d;
    end
  end

  // Stage 1: request register, cut size sampled with the request
  assign rd_req_ready_o = !request_valid_q || request_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else if (rd_req_ready_o) begin
      request_valid_q <= rd_req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_ready_o && rd_req_valid_i) begin
      request_q      <= rd_req_i;
      request_mask_q <= mrrs_mask & limit_mask_q;
    end
  end

  // Stage 2: burst geometry
  decode_t decode_d;

  always_comb begin
    decode_d.size_bytes = 7'd1 << request_q.size;
    decode_d.page = request_q.addr[AddrBits-1:12];
    decode_d.start = request_q.addr[11:0];
    decode_d.aligned = request_q.addr[11:0] & ~12'(decode_d.size_bytes - 1'b1);
    decode_d.total = 15'(9'(request_q.len) + 9'd1) << request_q.size;
    decode_d.wrap_mask = (12'(request_q.len) << request_q.size) | 12'(decode_d.size_bytes - 1'b1);
    decode_d.len = request_q.len;
    decode_d.burst = request_q.burst;
    decode_d.size = request_q.size;
    decode_d.kind = request_q.kind;
    decode_d.flush = request_q.flush;
    decode_d.id = request_q.id;
    decode_d.mrrs_mask = request_mask_q;
  end

  assign request_ready = !decode_valid_q || decode_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
    end else if (request_ready) begin
      decode_valid_q <= request_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_ready && request_valid_q) decode_q <= decode_d;
  end

  // Stage 3: segments
  logic        is_memory;
  logic        is_single;
  logic [11:0] wrap_base;
  pos_t        first_stop;
  pos_t        incr_stop;
  pos_t        wrap_top;
  pos_t        beat_stop;

  assign is_memory = decode_q.kind == REQ_MEM && !decode_q.flush;
  assign is_single = !is_memory || decode_q.burst == AxiBurstFixed;
  assign wrap_base = decode_q.start & ~decode_q.wrap_mask;
  assign incr_stop = PosBits'(decode_q.aligned) + PosBits'(decode_q.total);
  assign wrap_top  = PosBits'(wrap_base) + PosBits'(decode_q.total);
  assign beat_stop = PosBits'(decode_q.aligned) + PosBits'(decode_q.size_bytes);

  always_comb begin
    if (is_single) first_stop = beat_stop;
    else if (decode_q.burst == AxiBurstWrap) first_stop = wrap_top;
    else first_stop = incr_stop;
  end

  // Cutter: end the piece at the next MRRS boundary or the segment end
  logic [PosBits:0] boundary;
  logic             cut;
  pos_t             piece_stop;
  logic             segment_done;
  logic             burst_done;
  logic             emit;
  logic             load;

  assign boundary = (PosBits + 1)'(position_q | PosBits'(mrrs_mask_q)) + 1'b1;
  assign cut = !single_q && boundary < (PosBits + 1)'(stop_q);
  assign piece_stop = cut ? boundary[PosBits-1:0] : stop_q;
  assign segment_done = !cut;
  assign burst_done = segment_done && !second_valid_q && repeat_q == '0;
  assign emit = cut_valid_q && piece_ready_i;
  assign load = decode_valid_q && (!cut_valid_q || (emit && burst_done));
  assign decode_ready = !cut_valid_q || (emit && burst_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_valid_q <= 1'b0;
    end else if (load) begin
      cut_valid_q <= 1'b1;
    end else if (emit && burst_done) begin
      cut_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      position_q <= PosBits'(decode_q.start);
      stop_q <= first_stop;
      second_valid_q <= !is_single && decode_q.burst == AxiBurstWrap && wrap_base != decode_q.start;
      second_start_q <= PosBits'(wrap_base);
      second_stop_q <= PosBits'(decode_q.start);
      single_q <= is_single;
      repeat_q <= is_memory && decode_q.burst == AxiBurstFixed ? decode_q.len : 8'd0;
      page_q <= decode_q.page;
      size_q <= decode_q.size;
      kind_q <= decode_q.kind;
      flush_q <= decode_q.flush;
      id_q <= decode_q.id;
      mrrs_mask_q <= decode_q.mrrs_mask;
    end else if (emit) begin
      if (cut) begin
        position_q <= boundary[PosBits-1:0];
      end else if (second_valid_q) begin
        position_q <= second_start_q;
        stop_q <= second_stop_q;
        second_valid_q <= 1'b0;
      end else begin
        repeat_q <= repeat_q - 1'b1;
      end
    end
  end

  always_comb begin
    piece_o = '0;
    piece_o.page = page_q;
    piece_o.start = position_q;
    piece_o.stop = piece_stop;
    piece_o.single = single_q;
    piece_o.last = burst_done;
    piece_o.size = size_q;
    piece_o.kind = kind_q;
    piece_o.flush = flush_q;
    piece_o.id = id_q;
  end

  assign piece_valid_o = cut_valid_q;

`ifndef SYNTHESIS
  localparam int unsigned MaxSize = $clog2(Cfg.data_bits / 8);

  piece_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      piece_valid_o && !piece_ready_i |=> piece_valid_o && $stable(
      piece_o
  ));

  size_fits_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_q |-> request_q.size <= 3'(MaxSize));

  wrap_length_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_q && request_q.kind == REQ_MEM && !request_q.flush &&
      request_q.burst == AxiBurstWrap |->
      request_q.len inside {8'd1, 8'd3, 8'd7, 8'd15} &&
      (request_q.addr[6:0] & 7'((1 << request_q.size) - 1)) == '0);

  burst_type_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_q |-> request_q.burst != 2'b11 || request_q.kind != REQ_MEM || request_q.flush);

  config_one_dw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_q && request_q.kind inside {REQ_CFG0, REQ_CFG1} |->
      request_q.len == '0 && request_q.size <= 3'd2);

  piece_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_valid_q |-> piece_stop > position_q &&
      piece_stop - position_q <= PosBits'(mrrs_mask_q) + 1'b1);

  cut_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      limit_mask_q inside {12'h1ff, 12'h3ff, 12'h7ff, 12'hfff} &&
      (!request_valid_q || request_mask_q inside {12'h07f, 12'h0ff, 12'h1ff, 12'h3ff, 12'h7ff,
                                                  12'hfff}));

  request_kind_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_valid_q |-> request_q.kind != REQ_LOCAL);
`endif

endmodule
