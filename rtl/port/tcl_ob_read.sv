// Outbound read request engine
//
// A host read is cut into pieces that each become one MRd, CfgRd0 or CfgRd1 and take one tag.
// tcl_ob_read_cut turns the burst into byte ranges relative to the 4 KB page of its start
// address, and the three stages here turn each range into the request header and the tag entry.
// A piece issues in the cycle it gets a free tag, its cell reservation and an NP queue slot, so
// pieces leave in order at up to one per cycle. Configuration writes from the write engine take
// a tag here too, and we keep the header of the one configuration request outstanding so that
// a CRS completion can have it sent again.

module tcl_ob_read
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type rd_req_t = logic,
    parameter type cfg_wr_t = logic,
    parameter type tag_issue_t = logic,
    localparam int unsigned TagBits = tcl_tag_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Only requester_id, max_read_request, tag_limit and ten_bit_tags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tcl_port_ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    rd_req_valid_i,
    input  rd_req_t rd_req_i,
    output logic    rd_req_ready_o,

    input  logic    cfg_wr_valid_i,
    input  cfg_wr_t cfg_wr_i,
    output logic    cfg_wr_ready_o,

    input logic               free_valid_i,
    input logic [TagBits-1:0] free_tag_i,

    output logic                     reserve_valid_o,
    output logic [PieceCellBits-1:0] reserve_cells_o,
    input  logic                     reserve_grant_i,
    output logic                     reserve_take_o,

    output logic         np_valid_o,
    output tcl_tlp_hdr_t np_hdr_o,
    output tcl_np_data_t np_data_o,
    input  logic         np_ready_i,

    output logic       issue_valid_o,
    output tag_issue_t issue_o,

    input logic cfg_retire_i,
    input logic crs_reissue_i
);

  localparam int unsigned PosBits = 16;
  localparam int unsigned PageBits = AddrBits - 12;
  localparam int unsigned CellPosBits = PosBits - 6;

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [PosBits-1:0] pos_t;

  // Byte range of one piece
  typedef struct packed {
    logic [PageBits-1:0] page;
    pos_t                start;
    pos_t                stop;
    logic                single;
    logic                last;
    logic [2:0]          size;
    tcl_req_kind_e       kind;
    logic                flush;
    id_t                 id;
  } piece_t;

  // Piece with its sums formed
  typedef struct packed {
    logic [PageBits-1:0] page;
    pos_t                start;
    pos_t                stop;
    pos_t                stop_minus_one;
    pos_t                stop_plus_three;
    pos_t                first_beat;
    pos_t                stop_beat;
    logic [12:0]         byte_count;
    logic                single;
    logic                last;
    logic [2:0]          size;
    tcl_req_kind_e       kind;
    logic                flush;
    id_t                 id;
  } sums_t;

  // Tag entry without its tag
  typedef struct packed {
    id_t                      id;
    tcl_req_kind_e            kind;
    logic                     flush;
    logic                     write;
    logic                     vendor_id;
    logic [8:0]               beats;
    logic [5:0]               first_offset;
    logic [2:0]               size;
    logic                     last;
    logic [ByteCountBits-1:0] byte_count;
    logic [6:0]               lower_addr;
    logic [2:0]               tc;
    logic [2:0]               attr;
    logic [PieceCellBits-1:0] cells;
  } entry_t;

  logic cut_valid;
  logic cut_ready;
  piece_t cut_piece;

  logic sums_valid_q;
  sums_t sums_q;
  logic sums_ready;
  logic piece_valid_q;
  piece_t piece_q;
  logic piece_ready;

  logic issue_valid_q;
  tcl_tlp_hdr_t hdr_q;
  entry_t entry_q;
  logic issue_ready;
  logic issue_is_cfg;
  logic cfg_pending_q;
  logic fire;
  logic write_fire;
  logic reissue_go;
  logic reissue_pending_q;
  logic write_valid_q;
  tcl_tlp_hdr_t write_hdr_q;
  entry_t write_entry_q;
  tcl_np_data_t write_data_q;
  tcl_tlp_hdr_t held_hdr_q;
  tcl_np_data_t held_data_q;

  // Burst cutting
  tcl_ob_read_cut #(
      .Cfg     (Cfg),
      .rd_req_t(rd_req_t),
      .piece_t (piece_t)
  ) u_cut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .max_read_request_i(ctrl_i.max_read_request),
      .tag_limit_i       (ctrl_i.tag_limit),
      .ten_bit_tags_i    (ctrl_i.ten_bit_tags),
      .rd_req_valid_i    (rd_req_valid_i),
      .rd_req_i          (rd_req_i),
      .rd_req_ready_o    (rd_req_ready_o),
      .piece_valid_o     (cut_valid),
      .piece_o           (cut_piece),
      .piece_ready_i     (cut_ready)
  );

  // Stage 1: piece register. A skid buffer here gives the cutter a registered ready, so the
  // issue handshake does not reach back through the cutter to rd_req_ready_o.
  tcl_skid #(
      .T(piece_t)
  ) u_piece (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cut_valid),
      .in_ready_o (cut_ready),
      .in_data_i  (cut_piece),
      .out_valid_o(piece_valid_q),
      .out_ready_i(piece_ready),
      .out_data_o (piece_q)
  );

  // Stage 2: sums and beat positions
  sums_t sums_d;

  always_comb begin
    sums_d.page = piece_q.page + PageBits'(piece_q.start[PosBits-1:12]);
    sums_d.start = piece_q.start;
    sums_d.stop = piece_q.stop;
    sums_d.stop_minus_one = piece_q.stop - 1'b1;
    sums_d.stop_plus_three = piece_q.stop + PosBits'(3);
    sums_d.first_beat = piece_q.start >> piece_q.size;
    sums_d.stop_beat = piece_q.stop >> piece_q.size;
    sums_d.byte_count = 13'(piece_q.stop - piece_q.start);
    sums_d.single = piece_q.single;
    sums_d.last = piece_q.last;
    sums_d.size = piece_q.size;
    sums_d.kind = piece_q.kind;
    sums_d.flush = piece_q.flush;
    sums_d.id = piece_q.id;
  end

  assign piece_ready = !sums_valid_q || sums_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
    end else if (piece_ready) begin
      sums_valid_q <= piece_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (piece_ready && piece_valid_q) sums_q <= sums_d;
  end

  // Stage 3: header and tag entry
  logic [AddrBits-1:2] address;
  logic [9:0] dw_length;
  logic [CellPosBits-1:0] cell_span;
  logic [3:0] first_be_raw;
  logic [3:0] last_be_raw;
  logic one_dw;
  logic [3:0] first_be;
  logic [3:0] last_be;
  logic is_cfg;
  logic wide_address;
  tcl_hdr_dw0_t dw0;
  tcl_req_dw1_t dw1;
  tcl_cfg_dw2_t cfg_dw2;
  tcl_tlp_hdr_t hdr_d;
  entry_t entry_d;

  assign address = {sums_q.page, sums_q.start[11:2]};
  // Length 1024 wraps to the field's 0
  assign dw_length = 10'(sums_q.stop_plus_three[PosBits-1:2] - sums_q.start[PosBits-1:2]);
  assign cell_span = sums_q.stop_minus_one[PosBits-1:6] - sums_q.start[PosBits-1:6];
  assign one_dw = sums_q.stop_minus_one[PosBits-1:2] == sums_q.start[PosBits-1:2];
  assign first_be_raw = 4'b1111 << sums_q.start[1:0];
  assign last_be_raw = 4'b1111 >> (2'd0 - sums_q.stop[1:0]);
  assign is_cfg = sums_q.kind == REQ_CFG0 || sums_q.kind == REQ_CFG1;
  assign wide_address = address[AddrBits-1:32] != '0 && !is_cfg;

  always_comb begin
    if (sums_q.flush) begin
      first_be = 4'b0000;
      last_be  = 4'b0000;
    end else if (one_dw) begin
      first_be = first_be_raw & last_be_raw;
      last_be  = 4'b0000;
    end else begin
      first_be = first_be_raw;
      last_be  = last_be_raw;
    end
  end

  always_comb begin
    dw0 = '0;
    dw0.fmt = wide_address ? 3'b001 : 3'b000;
    unique case (sums_q.kind)
      REQ_CFG0: dw0.kind = 5'b00100;
      REQ_CFG1: dw0.kind = 5'b00101;
      default:  dw0.kind = 5'b00000;
    endcase
    dw0.length = sums_q.flush || is_cfg ? 10'd1 : dw_length;

    dw1 = '0;
    dw1.requester_id = ctrl_i.requester_id;
    dw1.last_be = last_be;
    dw1.first_be = first_be;

    cfg_dw2.bus = address[27:20];
    cfg_dw2.device = address[19:15];
    cfg_dw2.function_number = address[14:12];
    cfg_dw2.reserved = '0;
    cfg_dw2.ext_register = address[11:8];
    cfg_dw2.register_number = address[7:2];
    cfg_dw2.reserved_low = '0;

    hdr_d = '0;
    hdr_d[31:0] = dw0;
    hdr_d[63:32] = dw1;
    if (is_cfg) begin
      hdr_d[95:64] = cfg_dw2;
    end else if (wide_address) begin
      hdr_d[95:64]  = address[63:32];
      hdr_d[127:96] = {address[31:2], 2'b00};
    end else begin
      hdr_d[95:64] = {address[31:2], 2'b00};
    end
  end

  always_comb begin
    entry_d.id = sums_q.id;
    entry_d.kind = sums_q.kind;
    entry_d.flush = sums_q.flush;
    entry_d.write = 1'b0;
    entry_d.vendor_id = is_cfg && address[11:2] == '0 && first_be[1:0] == 2'b11;
    entry_d.beats = sums_q.single ? 9'd1 : 9'(sums_q.stop_beat - sums_q.first_beat);
    entry_d.first_offset = sums_q.start[5:0];
    entry_d.size = sums_q.size;
    entry_d.last = sums_q.last;
    entry_d.tc = '0;
    entry_d.attr = '0;
    entry_d.cells = sums_q.flush ? PieceCellBits'(1) : PieceCellBits'(cell_span + 1'b1);
    if (sums_q.flush) begin
      entry_d.byte_count = ByteCountBits'(1);
      entry_d.lower_addr = {sums_q.start[6:2], 2'b00};
    end else if (is_cfg) begin
      entry_d.byte_count = ByteCountBits'(4);
      entry_d.lower_addr = '0;
    end else begin
      entry_d.byte_count = sums_q.byte_count;
      entry_d.lower_addr = sums_q.start[6:0];
    end
  end

  assign sums_ready = !issue_valid_q || issue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (sums_ready) begin
      issue_valid_q <= sums_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_ready && sums_valid_q) begin
      hdr_q   <= hdr_d;
      entry_q <= entry_d;
    end
  end

  // Configuration write stage: CfgWr header and tag entry from the record
  tcl_hdr_dw0_t write_dw0;
  tcl_req_dw1_t write_dw1;
  tcl_cfg_dw2_t write_dw2;
  tcl_tlp_hdr_t write_hdr_d;
  entry_t write_entry_d;

  always_comb begin
    write_dw0 = '0;
    write_dw0.fmt = 3'b010;
    write_dw0.kind = cfg_wr_i.kind == REQ_CFG1 ? 5'b00101 : 5'b00100;
    write_dw0.length = 10'd1;

    write_dw1 = '0;
    write_dw1.requester_id = ctrl_i.requester_id;
    write_dw1.first_be = cfg_wr_i.first_be;

    write_dw2.bus = cfg_wr_i.addr[27:20];
    write_dw2.device = cfg_wr_i.addr[19:15];
    write_dw2.function_number = cfg_wr_i.addr[14:12];
    write_dw2.reserved = '0;
    write_dw2.ext_register = cfg_wr_i.addr[11:8];
    write_dw2.register_number = cfg_wr_i.addr[7:2];
    write_dw2.reserved_low = '0;

    write_hdr_d = '0;
    write_hdr_d[31:0] = write_dw0;
    write_hdr_d[63:32] = write_dw1;
    write_hdr_d[95:64] = write_dw2;

    write_entry_d = '0;
    write_entry_d.id = cfg_wr_i.id;
    write_entry_d.kind = cfg_wr_i.kind;
    write_entry_d.write = 1'b1;
    write_entry_d.beats = 9'd1;
    write_entry_d.first_offset = {cfg_wr_i.addr[5:2], 2'b00};
    write_entry_d.size = 3'd2;
    write_entry_d.last = 1'b1;
    write_entry_d.byte_count = ByteCountBits'(4);
  end

  assign cfg_wr_ready_o = !write_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else if (cfg_wr_valid_i && cfg_wr_ready_o) begin
      write_valid_q <= 1'b1;
    end else if (write_fire) begin
      write_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_wr_valid_i && cfg_wr_ready_o) begin
      write_hdr_q   <= write_hdr_d;
      write_entry_q <= write_entry_d;
      write_data_q  <= cfg_wr_i.data;
    end
  end

  // Issue: tag, cells and NP slot in one cycle. A CRS re-issue goes first, then a
  // configuration write, then the head piece. A write reserves no cells.
  assign reissue_go = reissue_pending_q && np_ready_i;
  assign write_fire = write_valid_q && free_valid_i && np_ready_i && !cfg_pending_q &&
      !reissue_pending_q;
  assign issue_is_cfg = entry_q.kind == REQ_CFG0 || entry_q.kind == REQ_CFG1;
  assign fire = issue_valid_q && free_valid_i && reserve_grant_i && np_ready_i &&
      !(issue_is_cfg && cfg_pending_q) && !write_fire && !reissue_pending_q;
  assign issue_ready = fire;

  assign reserve_valid_o = issue_valid_q;
  assign reserve_cells_o = entry_q.cells;
  assign reserve_take_o = fire;
  assign issue_valid_o = fire || write_fire;
  assign np_valid_o = fire || write_fire || reissue_go;

  logic [MaxTagBits-1:0] tag_wide;
  tcl_tlp_hdr_t issue_hdr;

  assign tag_wide = MaxTagBits'(free_tag_i);

  always_comb begin
    issue_o = tag_issue_t'({free_tag_i, write_fire ? write_entry_q : entry_q});

    issue_hdr = write_fire ? write_hdr_q : hdr_q;
    issue_hdr[47:40] = tag_wide[7:0];
    issue_hdr[19] = tag_wide[8];
    issue_hdr[23] = tag_wide[9];

    if (reissue_pending_q) begin
      np_hdr_o  = held_hdr_q;
      np_data_o = held_data_q;
    end else begin
      np_hdr_o  = issue_hdr;
      np_data_o = write_fire ? write_data_q : '0;
    end
  end

  // One configuration request outstanding, kept for CRS re-issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pending_q <= 1'b0;
      reissue_pending_q <= 1'b0;
    end else begin
      if ((fire && issue_is_cfg) || write_fire) begin
        cfg_pending_q <= 1'b1;
      end else if (cfg_retire_i) begin
        cfg_pending_q <= 1'b0;
      end
      // A request answered while its re-issue waits for a queue slot is not sent again
      if (crs_reissue_i) begin
        reissue_pending_q <= 1'b1;
      end else if (reissue_go || cfg_retire_i) begin
        reissue_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((fire && issue_is_cfg) || write_fire) begin
      held_hdr_q  <= issue_hdr;
      held_data_q <= np_data_o;
    end
  end

`ifndef SYNTHESIS
  if ($bits(tag_issue_t) != TagBits + $bits(entry_t)) begin : gen_bad_issue_type
    $error("tcl_ob_read: tag_issue_t does not match the build");
  end

  rd_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_i && !rd_req_ready_o |=> rd_req_valid_i && $stable(
      rd_req_i
  ));

  reserve_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_valid_o && !fire |=> reserve_valid_o && $stable(
      reserve_cells_o
  ));

  issue_needs_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o |-> free_valid_i && np_ready_i && np_valid_o && (write_fire || reserve_grant_i));

  cfg_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fire && issue_is_cfg) || write_fire |-> !cfg_pending_q);

  retire_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_retire_i |-> cfg_pending_q);

  reissue_only_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crs_reissue_i |-> cfg_pending_q && !reissue_pending_q);

  cfg_wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_valid_i && !cfg_wr_ready_o |=> cfg_wr_valid_i && $stable(
      cfg_wr_i
  ));

  cfg_wr_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_valid_i |-> cfg_wr_i.kind == REQ_CFG0 || cfg_wr_i.kind == REQ_CFG1);

  piece_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_q |-> entry_q.beats >= 9'd1 && entry_q.beats <= 9'd256 &&
      entry_q.cells >= PieceCellBits'(1) && entry_q.cells <= PieceCellBits'(65) &&
      entry_q.byte_count >= ByteCountBits'(1) && entry_q.byte_count <= ByteCountBits'(4096));
`endif

endmodule
