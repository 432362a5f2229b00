// Formal wrapper of the R sequencer
`include "tcl_typedef.svh"
`include "tcl_reasm_typedef.svh"

module tcl_r_sequencer_fv #(
    parameter int unsigned Tags = 8,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(1, 256, Tags, 1, 1),
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned DoneBits = IdBits + 2 + 3 + 9 + 6 + 3 + 1 + 2 * tcl_pkg::PieceCellBits
        + 2 * CellBits + 3 + 1
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input tcl_pkg::tcl_port_ctrl_t                ctrl_i,
    input logic                                   contained_i,
    input logic                                   ready_valid_i,
    input logic                    [ TagBits-1:0] ready_tag_i,
    input logic                                   done_write_i,
    input logic                    [DoneBits-1:0] done_i,
    input logic                    [ TagBits-1:0] done_tag_i,
    input logic                                   write_done_valid_i,
    input logic                                   read_yield_i,
    input logic                    [DataBits-1:0] cell_data_i,
    input logic                                   cell_poison_i,
    input logic                    [CellBits-1:0] link_rdata_i,
    input logic                                   rd_ready_i,
    input logic                                   cfg_wr_done_ready_i
);

  typedef logic [IdBits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [DataBits-1:0] data_t;
  `TCL_TYPEDEF_RD_BEAT(rd_beat_t, id_t, data_t)
  `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)
  `TCL_TYPEDEF_REASM_DONE(done_t, IdBits, CellBits)
  `TCL_TYPEDEF_CFG_WR_DONE(cfg_wr_done_t, id_t)

  done_t                       done_record;
  logic                        ready_pop;
  tag_write_t                  pick_write;
  tag_write_t                  retire_write;
  tag_write_t                  answer_write;
  tag_t                        write_done_tag;
  logic                        cfg_retire;
  logic                        read_want;
  logic         [         1:0] read_bank;
  logic                        cell_read;
  logic         [CellBits-1:0] cell_read_addr;
  logic                        row;
  logic                        link_read;
  logic                        link_read_odd;
  logic         [CellBits-1:0] link_raddr;
  logic                        free_valid;
  logic         [CellBits-1:0] free_cell;
  logic         [  CellBits:0] release_cells;
  logic                        rd_valid;
  rd_beat_t                    rd_beat;
  logic                        rd_urgent;
  logic                        cfg_wr_done_valid;
  cfg_wr_done_t                cfg_wr_done;

  tcl_r_sequencer #(
      .Cfg          (Cfg),
      .rd_beat_t    (rd_beat_t),
      .tag_write_t  (tag_write_t),
      .done_t       (done_t),
      .cfg_wr_done_t(cfg_wr_done_t)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl_i),
      .contained_i        (contained_i),
      .ready_valid_i      (ready_valid_i),
      .ready_tag_i        (ready_tag_i),
      .ready_pop_o        (ready_pop),
      .done_write_i       (done_write_i),
      .done_tag_i         (done_tag_i),
      .done_i             (done_record),
      .pick_write_o       (pick_write),
      .retire_write_o     (retire_write),
      .cfg_retire_o       (cfg_retire),
      .write_done_valid_i (write_done_valid_i),
      .write_done_tag_i   (write_done_tag),
      .answer_write_o     (answer_write),
      .read_want_o        (read_want),
      .read_bank_o        (read_bank),
      .read_yield_i       (read_yield_i),
      .cell_read_o        (cell_read),
      .cell_o             (cell_read_addr),
      .row_o              (row),
      .cell_data_i        (cell_data_i),
      .cell_poison_i      (cell_poison_i),
      .link_read_o        (link_read),
      .link_read_odd_o    (link_read_odd),
      .link_raddr_o       (link_raddr),
      .link_rdata_i       (link_rdata_i),
      .free_valid_o       (free_valid),
      .free_cell_o        (free_cell),
      .release_cells_o    (release_cells),
      .rd_valid_o         (rd_valid),
      .rd_beat_o          (rd_beat),
      .rd_ready_i         (rd_ready_i),
      .rd_urgent_o        (rd_urgent),
      .cfg_wr_done_valid_o(cfg_wr_done_valid),
      .cfg_wr_done_o      (cfg_wr_done),
      .cfg_wr_done_ready_i(cfg_wr_done_ready_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Records as the read-modify-write stage writes them, and the ready FIFO offers only tags whose
  // record is written and holds its head until popped. A configuration write never enters the
  // ready FIFO. One write is in flight at a time, from its record to its answer, and it passes
  // its barrier once, in its record's cycle or later.
  logic [Tags-1:0] written_q;
  logic [Tags-1:0] write_tag_q;
  logic            offered_q;
  tag_t            offered_tag_q;
  logic            write_record;
  logic            write_open_q;
  logic            write_passed_q;
  tag_t            write_q;
  id_t             write_id_q;
  logic            answer;

  assign done_record = done_t'(done_i);
  assign write_record = done_write_i && done_record.write;
  assign write_done_tag = write_record ? done_tag_i : write_q;
  assign answer = cfg_wr_done_valid && cfg_wr_done_ready_i;

  if ($bits(done_t) != DoneBits) begin : gen_bad_width
    $error("tcl_r_sequencer_fv: DoneBits does not match done_t");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      write_tag_q <= '0;
      offered_q <= 1'b0;
      offered_tag_q <= '0;
      write_open_q <= 1'b0;
      write_passed_q <= 1'b0;
      write_q <= '0;
      write_id_q <= '0;
    end else begin
      if (ready_pop) written_q[ready_tag_i] <= 1'b0;
      if (answer) written_q[write_q] <= 1'b0;
      if (done_write_i) begin
        written_q[done_tag_i]   <= 1'b1;
        write_tag_q[done_tag_i] <= done_record.write;
      end
      offered_q <= ready_valid_i && !ready_pop;
      offered_tag_q <= ready_tag_i;
      if (write_record) begin
        write_open_q <= 1'b1;
        write_q <= done_tag_i;
        write_id_q <= done_record.id;
      end else if (answer) begin
        write_open_q <= 1'b0;
      end
      if (write_done_valid_i) write_passed_q <= 1'b1;
      else if (write_record) write_passed_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!done_write_i || done_record.beats != '0 && done_record.count <= done_record.cells &&
              (!done_record.write || done_record.beats == 9'd1 && done_record.count == '0));
      assume (!done_write_i || !written_q[done_tag_i] && !(ready_valid_i && ready_tag_i == done_tag_i));
      assume (!ready_valid_i || written_q[ready_tag_i] && !write_tag_q[ready_tag_i]);
      assume (!offered_q || ready_valid_i && ready_tag_i == offered_tag_q);
      assume (!write_record || !write_open_q);
      assume (!write_done_valid_i || write_record || write_open_q && !write_passed_q);
    end
  end

  // A tag at the head of the ready FIFO while the sequencer is empty is popped at once and shows
  // its first R beat in the fourth cycle after the pop while R is ready and no cell read yields,
  // whatever the configuration write answer does
  logic       idle;
  logic       armed_q;
  logic [2:0] wait_q;

  assign idle = !dut.fetch_q && !dut.staged_valid_q && !dut.stream_valid_q && !dut.beat_valid_q
      && dut.out_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      wait_q  <= '0;
    end else if (!armed_q) begin
      armed_q <= idle && ready_valid_i;
      wait_q  <= '0;
    end else if (rd_valid || !rd_ready_i || read_yield_i) begin
      armed_q <= 1'b0;
    end else begin
      wait_q <= wait_q + 3'd1;
    end
  end

  ready_tag_reaches_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !armed_q || wait_q < 3'd3 || rd_valid);

  // A write past its barrier is answered in the next cycle with its own ID, holds its answer
  // until it is taken, and frees its own tag with the handshake
  logic         write_done_q;
  logic         write_contained_q;
  logic         answer_waited_q;
  cfg_wr_done_t answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q <= 1'b0;
      write_contained_q <= 1'b0;
      answer_waited_q <= 1'b0;
      answer_q <= '0;
    end else begin
      write_done_q <= write_done_valid_i;
      write_contained_q <= contained_i;
      answer_waited_q <= cfg_wr_done_valid && !cfg_wr_done_ready_i;
      answer_q <= cfg_wr_done;
    end
  end

  write_answered_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_done_q || cfg_wr_done_valid && cfg_wr_done.id == write_id_q);

  write_contained_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write_done_q && write_contained_q) || cfg_wr_done.resp == tcl_pkg::AxiRespSlverr);

  write_answer_only_when_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cfg_wr_done_valid || write_open_q && write_passed_q);

  write_answer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !answer_waited_q || cfg_wr_done_valid && cfg_wr_done == answer_q);

  write_tag_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_write.valid == answer && (!answer || answer_write.tag == write_q && cfg_retire));

endmodule
