// Cover points of the read cutter: MRRS values, 4 KB ends, burst shapes and request kinds
module tcl_cover_read_cut #(
    parameter int unsigned PosBits = 13,
    parameter int unsigned DataBytes = 64
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               emit,
    input logic               cut,
    input logic [PosBits:0]   boundary,
    input logic [PosBits-1:0] piece_stop,
    input logic [11:0]        mrrs_mask,
    input logic               flush,
    input logic               load,
    input logic               is_memory,
    input logic [1:0]         burst,
    input logic [7:0]         len,
    input logic [2:0]         size,
    input logic [11:0]        start,
    input logic [11:0]        wrap_base,
    input tcl_pkg::tcl_req_kind_e kind,
    input logic               piece_wait
);

  // Cuts
  mrrs_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && cut && boundary[11:0] != '0);

  piece_ends_at_page :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && piece_stop[11:0] == '0);

  mrrs_128 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && cut && mrrs_mask == 12'h07f);

  mrrs_256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && cut && mrrs_mask == 12'h0ff);

  mrrs_512 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && cut && mrrs_mask == 12'h1ff);

  mrrs_1024 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && cut && mrrs_mask == 12'h3ff);

  mrrs_2048 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && cut && mrrs_mask == 12'h7ff);

  mrrs_4096 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && mrrs_mask == 12'hfff &&
      piece_stop[11:0] == '0);

  // Burst shapes
  zero_length_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit && flush);

  wrap_two_pieces :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load && is_memory && burst == 2'b10 && wrap_base != start);

  wrap_one_piece :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load && is_memory && burst == 2'b10 && wrap_base == start);

  fixed_several_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load && is_memory && burst == 2'b00 && len != '0);

  narrow_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load && is_memory && len != '0 && (1 << size) < DataBytes);

  unaligned_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load && is_memory && (start & 12'((1 << size) - 1)) != '0);

  config_type0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && kind == tcl_pkg::REQ_CFG0);

  config_type1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && kind == tcl_pkg::REQ_CFG1);

  piece_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) piece_wait);

endmodule

bind tcl_ob_read_cut tcl_cover_read_cut #(
    .PosBits  (PosBits),
    .DataBytes(Cfg.data_bits / 8)
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .emit      (emit),
    .cut       (cut),
    .boundary  (boundary),
    .piece_stop(piece_stop),
    .mrrs_mask (mrrs_mask_q),
    .flush     (flush_q),
    .load      (load),
    .is_memory (is_memory),
    .burst     (decode_q.burst),
    .len       (decode_q.len),
    .size      (decode_q.size),
    .start     (decode_q.start),
    .wrap_base (wrap_base),
    .kind      (decode_q.kind),
    .piece_wait(piece_valid_o && !piece_ready_i)
);
