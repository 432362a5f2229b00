// R sequencer of the reassembly engine. It pops finished tags from the ready
// FIFO, reads their record, and streams one R beat per cycle, reading the row
// that holds each beat address and walking the tag's cells in list order.
// Each cell is freed once its last beat is read, and the reservation of cells
// that never arrived is released at the end of the tag. Failed tags stream
// the same number of beats with an error and free whatever cells they hold.
// A configuration write never enters the ready FIFO. It is answered with one
// cfg_wr_done from a register of its own, beside the pick and the stream, and
// frees its tag on a tracker port of its own.
module tcl_r_sequencer #(
    parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault,
    parameter type rd_beat_t = logic,
    parameter type tag_write_t = logic,
    parameter type done_t = logic,
    parameter type cfg_wr_done_t = logic,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned BankBits = $clog2(tcl_pkg::CellBanks),
    localparam int unsigned RowsPerCell = tcl_pkg::tcl_rows_per_cell(Cfg),
    localparam int unsigned Lanes = DataBits / 32
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the error response mode is used here.
    input  tcl_pkg::tcl_port_ctrl_t                ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   contained_i,
    // Ready FIFO and tag records
    input  logic                                   ready_valid_i,
    input  logic                    [ TagBits-1:0] ready_tag_i,
    output logic                                   ready_pop_o,
    input  logic                                   done_write_i,
    input  logic                    [ TagBits-1:0] done_tag_i,
    input  done_t                                  done_i,
    output tag_write_t                             pick_write_o,
    output tag_write_t                             retire_write_o,
    output logic                                   cfg_retire_o,
    // Configuration write done, beside the ready FIFO
    input  logic                                   write_done_valid_i,
    input  logic                    [ TagBits-1:0] write_done_tag_i,
    output tag_write_t                             answer_write_o,
    // Cell buffer
    output logic                                   read_want_o,
    output logic                    [BankBits-1:0] read_bank_o,
    input  logic                                   read_yield_i,
    output logic                                   cell_read_o,
    output logic                    [CellBits-1:0] cell_o,
    output logic                                   row_o,
    input  logic                    [DataBits-1:0] cell_data_i,
    input  logic                                   cell_poison_i,
    output logic                                   link_read_o,
    output logic                                   link_read_odd_o,
    output logic                    [CellBits-1:0] link_raddr_o,
    input  logic                    [CellBits-1:0] link_rdata_i,
    output logic                                   free_valid_o,
    output logic                    [CellBits-1:0] free_cell_o,
    output logic                    [  CellBits:0] release_cells_o,
    // R beats
    output logic                                   rd_valid_o,
    output rd_beat_t                               rd_beat_o,
    input  logic                                   rd_ready_i,
    output logic                                   rd_urgent_o,
    // Configuration write outcomes
    output logic                                   cfg_wr_done_valid_o,
    output cfg_wr_done_t                           cfg_wr_done_o,
    input  logic                                   cfg_wr_done_ready_i
);

  typedef enum logic [2:0] {
    MODE_DATA,
    MODE_ZERO,
    MODE_ONES,
    MODE_ERROR,
    MODE_CRS
  } mode_e;

  // CRS shown to software: Vendor ID 0x0001, the rest of the DW all ones
  localparam logic [31:0] CrsVendorDw = 32'hFFFF_0001;

  localparam int unsigned OutDepth = 3;

  // Pick: pop, record read, staging

  done_t               record;
  logic                fetch_q;
  logic  [TagBits-1:0] fetch_tag_q;
  logic                fetch_contained_q;
  logic                staged_valid_q;
  done_t               staged_q;
  logic  [TagBits-1:0] staged_tag_q;
  logic                staged_contained_q;
  logic                load;
  done_t               load_record;
  logic  [TagBits-1:0] load_tag;
  logic                load_contained;
  logic                load_cfg;
  mode_e               load_mode;
  logic                stream_end;

  tcl_ram_1r1w #(
      .Words          (Tags),
      .Bits           ($bits(done_t)),
      .ReadDuringWrite(tcl_common_pkg::RdwNewData)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (done_write_i),
      .waddr_i(done_tag_i),
      .wdata_i(done_i),
      .re_i   (ready_pop_o),
      .raddr_i(ready_tag_i),
      .rdata_o(record)
  );

  logic stream_valid_q;

  // Only one record is fetched or staged at a time, and a new pop is made in
  // the cycle the previous one moves into the stream stage.
  assign load = (staged_valid_q || fetch_q) && (!stream_valid_q || stream_end);
  assign ready_pop_o = ready_valid_i && (!(staged_valid_q || fetch_q) || load);
  assign load_record = staged_valid_q ? staged_q : record;
  assign load_tag = staged_valid_q ? staged_tag_q : fetch_tag_q;
  assign load_contained = staged_valid_q ? staged_contained_q : fetch_contained_q;
  assign load_cfg = load_record.kind == tcl_pkg::REQ_CFG0 || load_record.kind == tcl_pkg::REQ_CFG1;

  assign pick_write_o.valid = ready_pop_o;
  assign pick_write_o.tag = ready_tag_i;
  assign pick_write_o.state = tcl_pkg::TAG_STREAMING;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= 1'b0;
      fetch_tag_q <= '0;
      fetch_contained_q <= 1'b0;
      staged_valid_q <= 1'b0;
      staged_q <= '0;
      staged_tag_q <= '0;
      staged_contained_q <= 1'b0;
    end else begin
      fetch_q <= ready_pop_o;
      if (ready_pop_o) begin
        fetch_tag_q <= ready_tag_i;
        fetch_contained_q <= contained_i;
      end
      if (fetch_q && !load) begin
        staged_valid_q <= 1'b1;
        staged_q <= record;
        staged_tag_q <= fetch_tag_q;
        staged_contained_q <= fetch_contained_q;
      end else if (load) begin
        staged_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (load_contained) begin
      load_mode = MODE_ERROR;
    end else if (load_cfg && (load_record.fail == tcl_pkg::FAIL_UR ||
                              load_record.fail == tcl_pkg::FAIL_CRS)) begin
      load_mode = MODE_ONES;
    end else if (load_record.fail != tcl_pkg::FAIL_NONE) begin
      load_mode = MODE_ERROR;
    end else if (load_record.crs_visible) begin
      load_mode = MODE_CRS;
    end else if (load_record.flush) begin
      load_mode = MODE_ZERO;
    end else begin
      load_mode = MODE_DATA;
    end
  end

  // Stream stage

  logic  [               TagBits-1:0] stream_tag_q;
  logic  [                IdBits-1:0] stream_id_q;
  logic  [                       8:0] beats_left_q;
  logic  [                       5:0] addr_q;
  logic  [                       2:0] size_q;
  logic                               last_q;
  logic                               cfg_q;
  mode_e                              mode_q;
  logic                               quarantine_q;
  logic  [              CellBits-1:0] cur_q;
  logic  [              CellBits-1:0] hold_q;
  logic                               use_hold_q;
  logic                               cur_odd_q;
  logic  [tcl_pkg::PieceCellBits-1:0] cells_left_q;
  logic  [                CellBits:0] release_q;

  logic                               credit_ok;
  logic                               go_want;
  logic                               go;
  logic                               reads;
  logic  [                       6:0] step;
  logic  [                       6:0] next_addr;
  logic                               last_beat;
  logic                               cell_done;
  logic                               free;
  logic  [              CellBits-1:0] next_cell;

  logic                               beat_valid_q;
  logic                               beat_read_q;
  mode_e                              beat_mode_q;
  logic  [                IdBits-1:0] beat_id_q;
  logic                               beat_last_q;
  logic                               beat_tag_end_q;

  logic  [    $clog2(OutDepth+1)-1:0] out_count_q;

  assign credit_ok = 32'(out_count_q) + 32'(beat_valid_q) < OutDepth;
  assign go_want = stream_valid_q && credit_ok;
  assign reads = mode_q == MODE_DATA;
  assign read_want_o = go_want && reads;
  assign read_bank_o = cur_q[CellBits-1-:BankBits];
  assign go = go_want && !read_yield_i;

  // Beat address walk
  assign step = 7'd1 << size_q;
  assign next_addr = ({1'b0, addr_q} & ~(step - 7'd1)) + step;
  assign last_beat = beats_left_q == 9'd1;
  assign cell_done = mode_q == MODE_ERROR || next_addr[6] || last_beat;
  assign free = go && cell_done && cells_left_q != '0;
  assign stream_end = go && last_beat;
  assign next_cell = use_hold_q ? hold_q : link_rdata_i;

  assign cell_read_o = go && reads;
  assign cell_o = cur_q;
  assign row_o = RowsPerCell > 1 ? addr_q[5] : 1'b0;
  assign link_read_o = free;
  assign link_read_odd_o = cur_odd_q;
  assign link_raddr_o = cur_q;
  assign free_valid_o = free;
  assign free_cell_o = cur_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_valid_q <= 1'b0;
      stream_tag_q <= '0;
      stream_id_q <= '0;
      beats_left_q <= '0;
      addr_q <= '0;
      size_q <= '0;
      last_q <= 1'b0;
      cfg_q <= 1'b0;
      mode_q <= MODE_ERROR;
      quarantine_q <= 1'b0;
      cur_q <= '0;
      hold_q <= '0;
      use_hold_q <= 1'b1;
      cur_odd_q <= 1'b0;
      cells_left_q <= '0;
      release_q <= '0;
    end else if (load) begin
      stream_valid_q <= 1'b1;
      stream_tag_q <= load_tag;
      stream_id_q <= load_record.id;
      beats_left_q <= load_record.beats;
      addr_q <= load_record.first_offset;
      size_q <= load_record.size;
      last_q <= load_record.last;
      cfg_q <= load_cfg;
      mode_q <= load_mode;
      quarantine_q <= load_record.quarantine;
      cur_q <= load_record.head;
      hold_q <= load_record.second;
      use_hold_q <= 1'b1;
      cur_odd_q <= 1'b0;
      cells_left_q <= load_record.count;
      release_q <= (CellBits + 1)'(load_record.cells) - (CellBits + 1)'(load_record.count);
    end else begin
      if (stream_end) stream_valid_q <= 1'b0;
      if (go) begin
        beats_left_q <= beats_left_q - 1'b1;
        addr_q <= next_addr[5:0];
      end
      if (free) begin
        cur_q <= next_cell;
        use_hold_q <= 1'b0;
        cur_odd_q <= !cur_odd_q;
        cells_left_q <= cells_left_q - 1'b1;
      end else if (!use_hold_q) begin
        hold_q <= link_rdata_i;
        use_hold_q <= 1'b1;
      end
    end
  end

  // Retire
  assign retire_write_o.valid = stream_end;
  assign retire_write_o.tag = stream_tag_q;
  assign retire_write_o.state = quarantine_q ? tcl_pkg::TAG_QUARANTINED : tcl_pkg::TAG_FREE;
  assign release_cells_o = (CellBits + 1)'(free) + (stream_end ? release_q : '0);

  // Configuration write answer. The done record of the one write in flight is kept here, since
  // the record RAM's read port belongs to the pick. The answer is offered in the cycle after the
  // write passes its barrier, and its response is fixed then, so B holds still while it waits.
  logic                             answer_valid_q;
  logic               [TagBits-1:0] answer_tag_q;
  logic               [ IdBits-1:0] answer_id_q;
  tcl_pkg::tcl_fail_e               answer_fail_q;
  logic                             answer_quarantine_q;
  logic                             answer_contained_q;
  logic                             answer_all_ones_q;
  logic                             answer_soft;
  logic                             answer_fire;
  logic               [        1:0] answer_resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_tag_q <= '0;
      answer_id_q <= '0;
      answer_fail_q <= tcl_pkg::FAIL_NONE;
      answer_quarantine_q <= 1'b0;
      answer_contained_q <= 1'b0;
      answer_all_ones_q <= 1'b0;
    end else begin
      if (done_write_i && done_i.write) begin
        answer_tag_q <= done_tag_i;
        answer_id_q <= done_i.id;
        answer_fail_q <= done_i.fail;
        answer_quarantine_q <= done_i.quarantine;
      end
      if (write_done_valid_i) begin
        answer_valid_q <= 1'b1;
        answer_contained_q <= contained_i;
        answer_all_ones_q <= ctrl_i.error_all_ones;
      end else if (answer_fire) begin
        answer_valid_q <= 1'b0;
      end
    end
  end

  // UR, CA and CRS past its retries give a write the response of error beats
  assign answer_soft = answer_fail_q == tcl_pkg::FAIL_UR || answer_fail_q == tcl_pkg::FAIL_CA ||
      answer_fail_q == tcl_pkg::FAIL_CRS;

  always_comb begin
    if (answer_contained_q) begin
      answer_resp = tcl_pkg::AxiRespSlverr;
    end else if (answer_fail_q == tcl_pkg::FAIL_NONE) begin
      answer_resp = tcl_pkg::AxiRespOkay;
    end else if (answer_soft && answer_all_ones_q) begin
      answer_resp = tcl_pkg::AxiRespOkay;
    end else begin
      answer_resp = tcl_pkg::AxiRespSlverr;
    end
  end

  assign answer_fire = answer_valid_q && cfg_wr_done_ready_i;
  assign cfg_wr_done_valid_o = answer_valid_q;

  always_comb begin
    cfg_wr_done_o = '0;
    cfg_wr_done_o.id = answer_id_q;
    cfg_wr_done_o.resp = answer_resp;
  end

  assign answer_write_o.valid = answer_fire;
  assign answer_write_o.tag = answer_tag_q;
  assign answer_write_o.state = answer_quarantine_q ? tcl_pkg::TAG_QUARANTINED : tcl_pkg::TAG_FREE;

  // One configuration request is outstanding, so a read's retire and a write's answer never meet
  assign cfg_retire_o = (stream_end && cfg_q) || answer_fire;

  // RAM output and R buffer

  rd_beat_t beat;
  rd_beat_t out_q[OutDepth];
  logic [1:0] out_write_q;
  logic [1:0] out_read_q;
  logic beat_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_read_q <= 1'b0;
      beat_mode_q <= MODE_ERROR;
      beat_id_q <= '0;
      beat_last_q <= 1'b0;
      beat_tag_end_q <= 1'b0;
    end else begin
      beat_valid_q <= go;
      if (go) begin
        beat_read_q <= reads;
        beat_mode_q <= mode_q;
        beat_id_q <= stream_id_q;
        beat_last_q <= last_q && last_beat;
        beat_tag_end_q <= last_beat;
      end
    end
  end

  assign beat_error = beat_mode_q == MODE_ERROR || (beat_read_q && cell_poison_i);

  always_comb begin
    beat = '0;
    beat.id = beat_id_q;
    beat.last = beat_last_q;
    beat.tag_end = beat_tag_end_q;
    if (beat_error) begin
      beat.data = '1;
      beat.resp = ctrl_i.error_all_ones ? tcl_pkg::AxiRespOkay : tcl_pkg::AxiRespSlverr;
    end else begin
      beat.resp = tcl_pkg::AxiRespOkay;
      case (beat_mode_q)
        MODE_DATA: beat.data = cell_data_i;
        MODE_ZERO: beat.data = '0;
        MODE_CRS:  beat.data = {Lanes{CrsVendorDw}};
        default:   beat.data = '1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_write_q <= '0;
      out_read_q  <= '0;
      out_count_q <= '0;
      rd_urgent_o <= 1'b0;
    end else begin
      rd_urgent_o <= contained_i;
      if (beat_valid_q) out_write_q <= out_write_q == 2'(OutDepth - 1) ? '0 : out_write_q + 1'b1;
      if (rd_valid_o && rd_ready_i) begin
        out_read_q <= out_read_q == 2'(OutDepth - 1) ? '0 : out_read_q + 1'b1;
      end
      out_count_q <= out_count_q + 2'(beat_valid_q) - 2'(rd_valid_o && rd_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) out_q[out_write_q] <= beat;
  end

  assign rd_valid_o = out_count_q != '0;
  assign rd_beat_o  = out_q[out_read_q];

`ifndef SYNTHESIS
  rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_beat_o
  ));

  out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> out_count_q < 2'(OutDepth) || (rd_valid_o && rd_ready_i));

  one_record_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(staged_valid_q && fetch_q));

  pop_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_pop_o |-> ready_valid_i);

  data_beats_have_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cell_read_o |-> cells_left_q != '0)
  else $error("tcl_r_sequencer: tag %0d has fewer cells than beats", stream_tag_q);

  all_cells_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_end |-> cells_left_q == tcl_pkg::PieceCellBits'(free))
  else $error("tcl_r_sequencer: tag %0d ends with cells left", stream_tag_q);

  reservation_covers_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> load_record.count <= load_record.cells);

  cfg_wr_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_done_valid_o && !cfg_wr_done_ready_i |=> cfg_wr_done_valid_o && $stable(
      cfg_wr_done_o
  ));

  write_answered :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_done_valid_o && cfg_wr_done_ready_i);

  write_answered_beside_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answer_fire && ready_pop_o && go);

  write_not_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !load_record.write);

  // The answer holds the record of the write that is done, captured in its done cycle or before
  logic answer_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_held_q <= 1'b0;
    end else if (done_write_i && done_i.write) begin
      answer_held_q <= 1'b1;
    end else if (answer_fire) begin
      answer_held_q <= 1'b0;
    end
  end

  write_record_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_write_i && done_i.write |-> !answer_held_q && !answer_valid_q);

  write_done_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_done_valid_i |-> !answer_valid_q && (done_write_i && done_i.write ?
      done_tag_i == write_done_tag_i : answer_held_q && answer_tag_q == write_done_tag_i));

  write_done_answered_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_done_valid_i |=> cfg_wr_done_valid_o);

  one_cfg_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stream_end && cfg_q && answer_fire));

  beats_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> load_record.beats != '0);

  // Formal properties, as proved in dv/formal/r_sequencer. A tag offered while the sequencer is
  // empty shows its first beat in the fourth cycle after its pop, unless R stalls or a cell read
  // yields on the way, whatever the write answer does.
  logic       seq_idle;
  logic       first_beat_armed_q;
  logic [2:0] first_beat_wait_q;

  assign seq_idle = !fetch_q && !staged_valid_q && !stream_valid_q && !beat_valid_q
      && out_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_beat_armed_q <= 1'b0;
      first_beat_wait_q  <= '0;
    end else if (!first_beat_armed_q) begin
      first_beat_armed_q <= seq_idle && ready_valid_i;
      first_beat_wait_q  <= '0;
    end else if (rd_valid_o || !rd_ready_i || read_yield_i) begin
      first_beat_armed_q <= 1'b0;
    end else begin
      first_beat_wait_q <= first_beat_wait_q + 3'd1;
    end
  end

  ready_tag_reaches_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_beat_armed_q && first_beat_wait_q == 3'd3 |-> rd_valid_o);
`endif

endmodule
