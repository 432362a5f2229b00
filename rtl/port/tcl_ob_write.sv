// Outbound write engine
//
// A memory AW is taken only when the posted buffer has a row free for every beat, so its W
// beats never wait for the link. The packer merges beats into buffer rows, the segmenter cuts
// rows into MWr TLPs and the reader streams them out in AW order, while B returns OKAY, and the
// burst takes its posted number, as soon as the last beat is buffered. A configuration write
// is handed to the read engine as a record, and its B returns with cfg_wr_done.

module tcl_ob_write
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type wr_req_t = logic,
    parameter type wr_data_t = logic,
    parameter type wr_resp_t = logic,
    parameter type cfg_wr_t = logic,
    parameter type cfg_wr_done_t = logic,
    parameter type posted_beat_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // Only requester_id and max_payload are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tcl_port_ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           contained_i,

    input  logic    wr_req_valid_i,
    input  wr_req_t wr_req_i,
    output logic    wr_req_ready_o,

    input  logic     wr_data_valid_i,
    input  wr_data_t wr_data_i,
    output logic     wr_data_ready_o,

    output logic     wr_resp_valid_o,
    output wr_resp_t wr_resp_o,
    input  logic     wr_resp_ready_i,

    output logic    cfg_wr_valid_o,
    output cfg_wr_t cfg_wr_o,
    input  logic    cfg_wr_ready_i,

    input  logic         cfg_wr_done_valid_i,
    input  cfg_wr_done_t cfg_wr_done_i,
    output logic         cfg_wr_done_ready_o,

    output logic         posted_valid_o,
    output posted_beat_t posted_o,
    input  logic         posted_ready_i,
    output logic         posted_take_o,

    output logic idle_o
);

  localparam int unsigned Rows = 256;
  localparam int unsigned RowIndexBits = $clog2(Rows);
  localparam int unsigned PtrBits = RowIndexBits + 1;
  localparam int unsigned RowBytes = Cfg.data_bits / 8;
  localparam int unsigned RowShift = $clog2(RowBytes);
  localparam int unsigned Lanes = Cfg.data_bits / 32;
  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned RespDepth = 8;
  localparam int unsigned CfgDepth = 2;
  localparam int unsigned DescDepth = 4;

  typedef logic [Cfg.axi_id_bits-1:0] id_t;
  typedef logic [PtrBits-1:0] ptr_t;

  // Accepted AW, decoded for the packer
  typedef struct packed {
    id_t                  id;
    tcl_req_kind_e        kind;
    logic [AddrBits-13:0] page;
    logic [11:0]          start;
    logic [2:0]           size;
    logic [7:0]           len;
    logic [1:0]           burst;
    logic [11:0]          wrap_mask;
    logic [3:0]           mps_rows;
  } burst_t;

  // Buffered row
  typedef struct packed {
    logic [RowBytes-1:0]          strb;
    logic [AddrBits-RowShift-1:0] row;
    logic                         link_next;
    logic                         burst_last;
  } row_t;

  // One TLP, or only rows to release
  typedef struct packed {
    logic                has_tlp;
    ptr_t                start_ptr;
    ptr_t                end_ptr;
    logic [LaneBits-1:0] first_lane;
    logic [LaneBits-1:0] last_lane;
    tcl_tlp_hdr_t        hdr;
    logic                seq_last;
    ptr_t                release_rows;
  } desc_t;

  // Intake: rows for every beat, a B slot, or a configuration slot
  logic [                    8:0] free_rows_q;
  logic [$clog2(RespDepth+1)-1:0] resp_slots_q;
  logic [ $clog2(CfgDepth+1)-1:0] cfg_slots_q;
  logic                           burst_push_ready;
  logic                           is_memory;
  logic                           accept;
  logic                           accept_memory;
  logic                           accept_cfg;
  logic [                    8:0] need_rows;

  // The request reaches us late from the front end, so the ready looks only at flops. A request
  // refused in the last cycle is still offered unchanged, and its copy decides whether it fits
  // now. A new request is taken in its first cycle only when the largest burst would fit.
  logic                           waiting_q;
  logic                           waiting_memory_q;
  logic [                    7:0] waiting_len_q;
  logic                           fits_any;
  logic                           fits_waiting;

  assign is_memory = wr_req_i.kind == REQ_MEM;
  assign need_rows = 9'(wr_req_i.len) + 9'd1;
  assign fits_any = free_rows_q == 9'(Rows) && resp_slots_q != '0 && cfg_slots_q != '0;
  assign fits_waiting = waiting_memory_q ? free_rows_q > 9'(waiting_len_q) && resp_slots_q != '0 :
      cfg_slots_q != '0;
  assign wr_req_ready_o = burst_push_ready && (fits_any || (waiting_q && fits_waiting));
  assign accept = wr_req_valid_i && wr_req_ready_o;
  assign accept_memory = accept && is_memory;
  assign accept_cfg = accept && !is_memory;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_memory_q <= 1'b0;
      waiting_len_q <= '0;
    end else begin
      waiting_q <= wr_req_valid_i && !wr_req_ready_o;
      waiting_memory_q <= is_memory;
      waiting_len_q <= wr_req_i.len;
    end
  end

  // MPS as the row-index bits below an MPS boundary; codes above 512 bytes count as 512
  logic   [2:0] mps_code;
  logic   [3:0] mps_rows;
  logic   [6:0] size_bytes;
  burst_t       burst_in;

  assign mps_code   = ctrl_i.max_payload > 3'd2 ? 3'd2 : ctrl_i.max_payload;
  assign mps_rows   = 4'(((13'd128 << mps_code) >> RowShift) - 1'b1);
  assign size_bytes = 7'd1 << wr_req_i.size;

  always_comb begin
    burst_in.id = wr_req_i.id;
    burst_in.kind = wr_req_i.kind;
    burst_in.page = wr_req_i.addr[AddrBits-1:12];
    burst_in.start = wr_req_i.addr[11:0];
    burst_in.size = wr_req_i.size;
    burst_in.len = wr_req_i.len;
    burst_in.burst = wr_req_i.burst;
    burst_in.wrap_mask = (12'(wr_req_i.len) << wr_req_i.size) | 12'(size_bytes - 1'b1);
    burst_in.mps_rows = mps_rows;
  end

  logic   burst_valid;
  burst_t burst;
  logic   burst_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (burst_t),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(accept),
      .push_ready_o(burst_push_ready),
      .push_data_i (burst_in),
      .pop_valid_o (burst_valid),
      .pop_ready_i (burst_pop),
      .pop_data_o  (burst),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beats into rows
  logic                        row_valid;
  logic    [Cfg.data_bits-1:0] row_data;
  row_t                        row;
  logic                        end_valid;
  id_t                         end_id;
  logic                        surplus_valid;
  logic    [              8:0] surplus_rows;
  logic                        cfg_valid;
  cfg_wr_t                     cfg_record;

  tcl_ob_write_pack #(
      .Cfg      (Cfg),
      .burst_t  (burst_t),
      .wr_data_t(wr_data_t),
      .row_t    (row_t),
      .cfg_wr_t (cfg_wr_t)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid),
      .burst_i        (burst),
      .burst_pop_o    (burst_pop),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_i      (wr_data_i),
      .wr_data_ready_o(wr_data_ready_o),
      .row_valid_o    (row_valid),
      .row_data_o     (row_data),
      .row_o          (row),
      .b_valid_o      (end_valid),
      .b_id_o         (end_id),
      .posted_take_o  (posted_take_o),
      .surplus_valid_o(surplus_valid),
      .surplus_rows_o (surplus_rows),
      .cfg_valid_o    (cfg_valid),
      .cfg_o          (cfg_record)
  );

  // Posted buffer; a row is never read in the cycle it is written, because it is reserved
  logic [ RowIndexBits-1:0] write_index_q;
  logic                     ram_re;
  logic [ RowIndexBits-1:0] ram_raddr;
  logic [Cfg.data_bits-1:0] ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_index_q <= '0;
    else if (row_valid) write_index_q <= write_index_q + 1'b1;
  end

  tcl_ram_1r1w #(
      .Words          (Rows),
      .Bits           (Cfg.data_bits),
      .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (row_valid),
      .waddr_i(write_index_q),
      .wdata_i(row_data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Row strobes and addresses, in buffer order
  logic row_push_ready;
  logic seg_row_valid;
  row_t seg_row;
  logic seg_row_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (row_t),
      .Depth(Rows)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(row_valid),
      .push_ready_o(row_push_ready),
      .push_data_i (row),
      .pop_valid_o (seg_row_valid),
      .pop_ready_i (seg_row_ready),
      .pop_data_o  (seg_row),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TLP cuts
  logic  seg_desc_valid;
  desc_t seg_desc;
  logic  seg_desc_ready;
  logic  desc_valid;
  desc_t desc;
  logic  desc_ready;

  tcl_ob_write_seg #(
      .Cfg   (Cfg),
      .row_t (row_t),
      .desc_t(desc_t)
  ) u_seg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .requester_id_i(ctrl_i.requester_id),
      .row_valid_i   (seg_row_valid),
      .row_i         (seg_row),
      .row_ready_o   (seg_row_ready),
      .desc_valid_o  (seg_desc_valid),
      .desc_o        (seg_desc),
      .desc_ready_i  (seg_desc_ready)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (desc_t),
      .Depth(DescDepth)
  ) u_descs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(seg_desc_valid),
      .push_ready_o(seg_desc_ready),
      .push_data_i (seg_desc),
      .pop_valid_o (desc_valid),
      .pop_ready_i (desc_ready),
      .pop_data_o  (desc),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TLPs out
  logic       release_valid;
  logic [8:0] release_rows;

  tcl_ob_write_read #(
      .Cfg          (Cfg),
      .desc_t       (desc_t),
      .posted_beat_t(posted_beat_t)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .desc_ready_o   (desc_ready),
      .ram_re_o       (ram_re),
      .ram_raddr_o    (ram_raddr),
      .ram_rdata_i    (ram_rdata),
      .release_valid_o(release_valid),
      .release_rows_o (release_rows),
      .posted_valid_o (posted_valid_o),
      .posted_o       (posted_o),
      .posted_ready_i (posted_ready_i)
  );

  // Idle once every reserved row is back and the last TLP read has left
  logic [3:0] tlps_out_q;
  logic       tlp_read;
  logic       tlp_sent;

  assign tlp_read = desc_valid && desc_ready && desc.has_tlp;
  assign tlp_sent = posted_valid_o && posted_ready_i && posted_o.tlp.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tlps_out_q <= '0;
    else tlps_out_q <= tlps_out_q + 4'(tlp_read) - 4'(tlp_sent);
  end

  assign idle_o = free_rows_q == 9'(Rows) && tlps_out_q == '0;

  // Row count: reserved at AW, unused rows back at the burst end, read rows back from the reader
  logic [8:0] rows_back;

  assign rows_back = (surplus_valid ? surplus_rows : 9'd0) + (release_valid ? release_rows : 9'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_rows_q <= 9'(Rows);
    end else begin
      free_rows_q <= free_rows_q - (accept_memory ? need_rows : 9'd0) + rows_back;
    end
  end

  // Memory B in burst order
  logic resp_valid;
  id_t  resp_id;
  logic resp_pop;
  logic resp_push_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (id_t),
      .Depth(RespDepth)
  ) u_resps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(end_valid),
      .push_ready_o(resp_push_ready),
      .push_data_i (end_id),
      .pop_valid_o (resp_valid),
      .pop_ready_i (resp_pop),
      .pop_data_o  (resp_id),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Configuration records toward the read engine
  logic cfg_push_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (cfg_wr_t),
      .Depth(CfgDepth)
  ) u_cfgs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cfg_valid),
      .push_ready_o(cfg_push_ready),
      .push_data_i (cfg_record),
      .pop_valid_o (cfg_wr_valid_o),
      .pop_ready_i (cfg_wr_ready_i),
      .pop_data_o  (cfg_wr_o),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Configuration answers. They wait in a FIFO of their own, so that the ready toward the
  // reassembly engine comes from a flop and not from the B handshake of the front end.
  logic         done_valid;
  cfg_wr_done_t done;
  logic         take_cfg;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (cfg_wr_done_t),
      .Depth(CfgDepth)
  ) u_dones (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(cfg_wr_done_valid_i),
      .push_ready_o(cfg_wr_done_ready_o),
      .push_data_i (cfg_wr_done_i),
      .pop_valid_o (done_valid),
      .pop_ready_i (take_cfg),
      .pop_data_o  (done),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // B register: configuration answers first; a B not yet offered turns SLVERR under containment
  logic     b_valid_q;
  wr_resp_t b_q;
  logic     b_load;

  assign b_load   = !b_valid_q || wr_resp_ready_i;
  assign take_cfg = b_load && done_valid;
  assign resp_pop = b_load && !done_valid && resp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= done_valid || resp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_cfg) begin
      b_q.id   <= done.id;
      b_q.resp <= contained_i ? AxiRespSlverr : done.resp;
      b_q.ecam <= 1'b1;
    end else if (resp_pop) begin
      b_q.id   <= resp_id;
      b_q.resp <= contained_i ? AxiRespSlverr : AxiRespOkay;
      b_q.ecam <= 1'b0;
    end
  end

  assign wr_resp_valid_o = b_valid_q;
  assign wr_resp_o = b_q;

  // Slots free: memory B per accepted burst until its B leaves the FIFO, configuration until
  // its B is loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_slots_q <= RespDepth[$bits(resp_slots_q)-1:0];
      cfg_slots_q  <= CfgDepth[$bits(cfg_slots_q)-1:0];
    end else begin
      resp_slots_q <= resp_slots_q - $bits(
          resp_slots_q
      )'(accept_memory) + $bits(
          resp_slots_q
      )'(resp_pop);
      cfg_slots_q <= cfg_slots_q - $bits(cfg_slots_q)'(accept_cfg) + $bits(cfg_slots_q)'(take_cfg);
    end
  end

`ifndef SYNTHESIS
  req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_i && !wr_req_ready_o |=> wr_req_valid_i && $stable(
      wr_req_i
  ));

  resp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_resp_valid_o && !wr_resp_ready_i |=> wr_resp_valid_o && $stable(
      wr_resp_o
  ));

  aw_waits_for_rows :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_i && is_memory && burst_push_ready &&
      !(free_rows_q >= need_rows && resp_slots_q != '0));

  // The ready never promises more than the request in front of it needs
  accept_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> (is_memory ? free_rows_q >= need_rows && resp_slots_q != '0 : cfg_slots_q != '0));

  waiting_copy_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q |-> waiting_memory_q == is_memory && waiting_len_q == wr_req_i.len);

  tlps_out_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tlps_out_q <= 4'd8);

  rows_never_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_rows_q <= 9'(Rows));

  row_fifo_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid |-> row_push_ready);

  resp_fifo_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid |-> resp_push_ready);

  cfg_fifo_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid |-> cfg_push_ready);

  kind_is_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_i |-> wr_req_i.kind != REQ_LOCAL);

  cfg_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_done_valid_i && !cfg_wr_done_ready_o |=> cfg_wr_done_valid_i && $stable(
      cfg_wr_done_i
  ));

  // Every answer belongs to a configuration write that still holds its slot
  cfg_done_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_wr_done_valid_i |-> cfg_wr_done_ready_o);
`endif

endmodule
