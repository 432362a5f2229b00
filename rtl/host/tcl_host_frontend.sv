`include "tcl_typedef.svh"

// Host AXI4 slave front end
//
// Reads and writes are decoded to a port, to a port's ECAM bus range or to the local responder,
// and requests to a contained port are answered here. Decoded reads wait in the read queue, one
// list per target, so a blocked port or an ID held by the per-ID target rule stalls only its own
// reads, while writes go in AW order with W routed behind them. R and B from the ports and the
// local answers are merged onto the host channels.
module tcl_host_frontend
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type rd_req_t = logic,
    parameter type rd_beat_t = logic,
    parameter type wr_req_t = logic,
    parameter type wr_data_t = logic,
    parameter type wr_resp_t = logic,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned StrbBits = Cfg.data_bits / 8,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic clk_i,
    input logic rst_ni,

    // Host slave: write address
    input  logic [  IdBits-1:0] s_axi_awid,
    input  logic [AddrBits-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,

    // Host slave: write data and response
    input  logic [DataBits-1:0] s_axi_wdata,
    input  logic [StrbBits-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [  IdBits-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    // Host slave: read address
    input  logic [  IdBits-1:0] s_axi_arid,
    input  logic [AddrBits-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic [         0:0] s_axi_aruser,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,

    // Host slave: read data
    output logic [  IdBits-1:0] s_axi_rid,
    output logic [DataBits-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // Run-time settings
    input tcl_port_ctrl_t [   Ports-1:0] ctrl_i,
    input logic           [AddrBits-1:0] ecam_base_i,
    input logic                          ecam_enable_i,

    // Reads to the ports
    output logic    [Ports-1:0] rd_req_valid_o,
    output rd_req_t [Ports-1:0] rd_req_o,
    input  logic    [Ports-1:0] rd_req_ready_i,

    // Read beats from the ports
    input  logic     [Ports-1:0] rd_valid_i,
    input  rd_beat_t [Ports-1:0] rd_beat_i,
    output logic     [Ports-1:0] rd_ready_o,
    input  logic     [Ports-1:0] rd_urgent_i,

    // Writes to the ports, W in AW order, and B from the ports
    output logic     [Ports-1:0] wr_req_valid_o,
    output wr_req_t  [Ports-1:0] wr_req_o,
    input  logic     [Ports-1:0] wr_req_ready_i,
    output logic     [Ports-1:0] wr_data_valid_o,
    output wr_data_t [Ports-1:0] wr_data_o,
    input  logic     [Ports-1:0] wr_data_ready_i,
    input  logic     [Ports-1:0] wr_resp_valid_i,
    input  wr_resp_t [Ports-1:0] wr_resp_i,
    output logic     [Ports-1:0] wr_resp_ready_o,

    // Ports that are flushing or contained
    input logic [Ports-1:0] contained_i,

    // A read or write answered locally for a decode error
    output logic decode_error_o
);

  localparam int unsigned TargetBits = $clog2(Ports + 1);
  localparam logic [TargetBits-1:0] LocalTarget = TargetBits'(Ports);
  localparam int unsigned Sources = Ports + 1;
  localparam int unsigned ReadQueueEntries = 32;

  typedef logic [IdBits-1:0] id_t;
  typedef logic [DataBits-1:0] data_t;
  typedef logic [StrbBits-1:0] strb_t;
  `TCL_TYPEDEF_AXI_AR(ar_t, id_t)
  `TCL_TYPEDEF_AXI_W(w_t, data_t, strb_t)
  `TCL_TYPEDEF_AXI_B(b_t, id_t)

  // Read waiting for its target
  typedef struct packed {
    id_t                   id;
    logic [AddrBits-1:0]   addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  flush;
    tcl_req_kind_e         kind;
    logic [1:0]            resp;
    logic                  ones;
    logic [TargetBits-1:0] target;
  } read_entry_t;

  ar_t                            host_ar;
  logic                           dec_valid;
  ar_t                            dec_ar;
  logic          [TargetBits-1:0] dec_target;
  tcl_req_kind_e                  dec_kind;
  logic          [           1:0] dec_resp;
  logic          [     Ports-1:0] dec_contained;
  logic                           dec_ready;
  logic                           read_room;
  read_entry_t                    queue_in;
  logic                           offer_local;
  logic          [           1:0] offer_local_resp;

  logic          [   Sources-1:0] out_valid;
  read_entry_t   [   Sources-1:0] out_entry;
  logic          [   Sources-1:0] out_ready;
  logic                           local_ready;
  logic                           read_error;

  ar_t                            host_aw;
  logic                           aw_valid;
  ar_t                            aw_dec;
  logic          [TargetBits-1:0] aw_target;
  tcl_req_kind_e                  aw_kind;
  logic          [           1:0] aw_resp;
  logic                           aw_ready;
  w_t                             host_w;
  logic                           w_valid;
  w_t                             w_beat;
  logic                           w_ready;
  logic                           w_skid_ready;
  logic                           w_active_q;
  b_t                             b_beat;
  logic                           write_error;
  logic          [           1:0] error_backlog_q;

  logic          [   Sources-1:0] src_valid;
  rd_beat_t      [   Sources-1:0] src_beat;
  logic          [   Sources-1:0] src_urgent;
  logic          [   Sources-1:0] src_ready;
  logic                           out_r_valid;
  rd_beat_t                       out_beat;
  logic                           rlast_done;

  // Only the merge needs tag_end
  logic                           unused_tag_end;
  assign unused_tag_end = out_beat.tag_end;

  // Read address decode
  always_comb begin
    host_ar.id    = s_axi_arid;
    host_ar.addr  = s_axi_araddr;
    host_ar.len   = s_axi_arlen;
    host_ar.size  = s_axi_arsize;
    host_ar.burst = s_axi_arburst;
    host_ar.flush = s_axi_aruser[0];
  end

  tcl_ar_decode #(
      .Cfg (Cfg),
      .ar_t(ar_t)
  ) u_ar_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_valid_i     (s_axi_arvalid),
      .ar_i           (host_ar),
      .ar_ready_o     (s_axi_arready),
      .room_i         (read_room),
      .contained_i    (contained_i),
      .ctrl_i         (ctrl_i),
      .ecam_base_i    (ecam_base_i),
      .ecam_enable_i  (ecam_enable_i),
      .dec_valid_o    (dec_valid),
      .dec_ar_o       (dec_ar),
      .dec_target_o   (dec_target),
      .dec_kind_o     (dec_kind),
      .dec_resp_o     (dec_resp),
      .dec_contained_o(dec_contained),
      .dec_ready_i    (dec_ready)
  );

  // Reads to a contained port are answered locally with error beats
  // Containment is taken as it was when the AR was accepted, and the response code in the cycle
  // the read enters the queue, which never stalls it.
  always_comb begin
    offer_local = 1'b0;
    offer_local_resp = AxiRespSlverr;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (dec_target == TargetBits'(port) && dec_contained[port]) begin
        offer_local = 1'b1;
        offer_local_resp = ctrl_i[port].error_all_ones ? AxiRespOkay : AxiRespSlverr;
      end
    end
  end

  always_comb begin
    queue_in.id     = dec_ar.id;
    queue_in.addr   = dec_ar.addr;
    queue_in.len    = dec_ar.len;
    queue_in.size   = dec_ar.size;
    queue_in.burst  = dec_ar.burst;
    queue_in.flush  = dec_ar.flush;
    queue_in.kind   = dec_kind;
    queue_in.resp   = dec_resp;
    queue_in.ones   = 1'b0;
    queue_in.target = dec_target;
    if (offer_local) begin
      queue_in.kind   = REQ_LOCAL;
      queue_in.resp   = offer_local_resp;
      queue_in.ones   = 1'b1;
      queue_in.target = LocalTarget;
    end
  end

  // Read queue
  tcl_ar_queue #(
      .Cfg    (Cfg),
      .entry_t(read_entry_t),
      .Entries(ReadQueueEntries)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_valid),
      .in_entry_i (queue_in),
      .in_ready_o (dec_ready),
      .reserve_i  (s_axi_arvalid && s_axi_arready),
      .room_o     (read_room),
      .out_valid_o(out_valid),
      .out_entry_o(out_entry),
      .out_ready_i(out_ready),
      .done_i     (rlast_done),
      .done_id_i  (s_axi_rid)
  );

  for (genvar port = 0; port < Ports; port++) begin : gen_port_req
    assign rd_req_valid_o[port] = out_valid[port];
    always_comb begin
      rd_req_o[port].id    = out_entry[port].id;
      rd_req_o[port].addr  = out_entry[port].addr;
      rd_req_o[port].len   = out_entry[port].len;
      rd_req_o[port].size  = out_entry[port].size;
      rd_req_o[port].burst = out_entry[port].burst;
      rd_req_o[port].flush = out_entry[port].flush;
      rd_req_o[port].kind  = out_entry[port].kind;
    end
  end

  assign out_ready  = {local_ready, rd_req_ready_i};
  assign read_error = out_valid[Ports] && local_ready && !out_entry[Ports].ones;

  // Port entries carry fields that only local answers use
  logic unused_entry;
  always_comb begin
    unused_entry = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      unused_entry ^= ^{out_entry[port].resp, out_entry[port].ones, out_entry[port].target};
    end
    unused_entry ^= ^{out_entry[Ports].addr, out_entry[Ports].size, out_entry[Ports].burst,
                      out_entry[Ports].flush, out_entry[Ports].kind, out_entry[Ports].target};
  end

  // Local answers
  tcl_local_responder #(
      .Cfg      (Cfg),
      .rd_beat_t(rd_beat_t)
  ) u_local_responder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(out_valid[Ports]),
      .req_id_i   (out_entry[Ports].id),
      .req_len_i  (out_entry[Ports].len),
      .req_resp_i (out_entry[Ports].resp),
      .req_ones_i (out_entry[Ports].ones),
      .req_ready_o(local_ready),
      .rd_valid_o (src_valid[Ports]),
      .rd_beat_o  (src_beat[Ports]),
      .rd_ready_i (src_ready[Ports])
  );

  // R merge
  assign src_valid[Ports-1:0] = rd_valid_i;
  assign src_beat[Ports-1:0] = rd_beat_i;
  assign src_urgent = {1'b0, rd_urgent_i};
  assign rd_ready_o = src_ready[Ports-1:0];

  tcl_r_merge #(
      .Cfg      (Cfg),
      .rd_beat_t(rd_beat_t),
      .Sources  (Sources)
  ) u_r_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_valid_i (src_valid),
      .src_beat_i  (src_beat),
      .src_urgent_i(src_urgent),
      .src_ready_o (src_ready),
      .out_valid_o (out_r_valid),
      .out_beat_o  (out_beat),
      .out_ready_i (s_axi_rready)
  );

  assign s_axi_rvalid = out_r_valid;
  assign s_axi_rid = out_beat.id;
  assign s_axi_rdata = out_beat.data;
  assign s_axi_rresp = out_beat.resp;
  assign s_axi_rlast = out_beat.last;
  assign rlast_done = out_r_valid && s_axi_rready && out_beat.last;

  // Write address decode
  always_comb begin
    host_aw.id    = s_axi_awid;
    host_aw.addr  = s_axi_awaddr;
    host_aw.len   = s_axi_awlen;
    host_aw.size  = s_axi_awsize;
    host_aw.burst = s_axi_awburst;
    host_aw.flush = 1'b0;
  end

  // A write meets containment at the head of AW instead, in tcl_host_write
  logic [Ports-1:0] aw_contained;
  logic             unused_aw_contained;
  assign unused_aw_contained = ^aw_contained;

  tcl_ar_decode #(
      .Cfg (Cfg),
      .ar_t(ar_t)
  ) u_aw_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_valid_i     (s_axi_awvalid),
      .ar_i           (host_aw),
      .ar_ready_o     (s_axi_awready),
      .room_i         (1'b1),
      .contained_i    ('0),
      .ctrl_i         (ctrl_i),
      .ecam_base_i    (ecam_base_i),
      .ecam_enable_i  (ecam_enable_i),
      .dec_valid_o    (aw_valid),
      .dec_ar_o       (aw_dec),
      .dec_target_o   (aw_target),
      .dec_kind_o     (aw_kind),
      .dec_resp_o     (aw_resp),
      .dec_contained_o(aw_contained),
      .dec_ready_i    (aw_ready)
  );

  // Write data slice, held off in reset and in the first cycle after it like AW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_active_q <= 1'b0;
    end else begin
      w_active_q <= 1'b1;
    end
  end

  always_comb begin
    host_w.data = s_axi_wdata;
    host_w.strb = s_axi_wstrb;
    host_w.last = s_axi_wlast;
  end

  tcl_skid #(
      .T(w_t)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_axi_wvalid && w_active_q),
      .in_ready_o (w_skid_ready),
      .in_data_i  (host_w),
      .out_valid_o(w_valid),
      .out_ready_i(w_ready),
      .out_data_o (w_beat)
  );

  assign s_axi_wready = w_active_q && w_skid_ready;

  // Write path
  tcl_host_write #(
      .Cfg      (Cfg),
      .aw_t     (ar_t),
      .w_t      (w_t),
      .b_t      (b_t),
      .wr_req_t (wr_req_t),
      .wr_data_t(wr_data_t),
      .wr_resp_t(wr_resp_t)
  ) u_host_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dec_valid_i        (aw_valid),
      .dec_aw_i           (aw_dec),
      .dec_target_i       (aw_target),
      .dec_kind_i         (aw_kind),
      .dec_resp_i         (aw_resp),
      .dec_ready_o        (aw_ready),
      .w_valid_i          (w_valid),
      .w_i                (w_beat),
      .w_ready_o          (w_ready),
      .b_valid_o          (s_axi_bvalid),
      .b_o                (b_beat),
      .b_ready_i          (s_axi_bready),
      .wr_req_valid_o     (wr_req_valid_o),
      .wr_req_o           (wr_req_o),
      .wr_req_ready_i     (wr_req_ready_i),
      .wr_data_valid_o    (wr_data_valid_o),
      .wr_data_o          (wr_data_o),
      .wr_data_ready_i    (wr_data_ready_i),
      .wr_resp_valid_i    (wr_resp_valid_i),
      .wr_resp_i          (wr_resp_i),
      .wr_resp_ready_o    (wr_resp_ready_o),
      .contained_i        (contained_i),
      .decode_error_o     (write_error),
      .decode_error_room_i(error_backlog_q != 2'd2)
  );

  assign s_axi_bid   = b_beat.id;
  assign s_axi_bresp = b_beat.resp;

  // Decode errors
  // A read and a write can both be answered for a decode error in one cycle, and the register
  // block counts one per cycle, so the second waits in a backlog. Local writes stop while the
  // backlog is full, which keeps it at two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_backlog_q <= '0;
    end else if (read_error && write_error) begin
      error_backlog_q <= error_backlog_q + 1'b1;
    end else if (!read_error && !write_error && error_backlog_q != '0) begin
      error_backlog_q <= error_backlog_q - 1'b1;
    end
  end

  assign decode_error_o = read_error || write_error || error_backlog_q != '0;

`ifndef SYNTHESIS
  // Host R handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ))
  else $error("host R changed while stalled");

  // Port request handshakes
  for (genvar port = 0; port < Ports; port++) begin : gen_req_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_o[port] && !rd_req_ready_i[port]
        |=> rd_req_valid_o[port] && $stable(
        rd_req_o[port]
    ))
    else $error("port read request changed while stalled");
  end

  // Reads reach only the port they were queued for
  for (genvar port = 0; port < Ports; port++) begin : gen_target_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_o[port] |-> out_entry[port].target == TargetBits'(port))
    else $error("read offered to a port it was not decoded to");
  end

  // Read order into the queue
  // A read reaches the queue a fixed three cycles after its AR, so a held read can pass it only
  // if the RLAST that released it came before the AR or in the cycle after.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_arvalid && s_axi_arready |-> ##3 dec_valid && dec_ready)
  else $error("accepted read did not reach the read queue in three cycles");

  // A read accepted while its port was contained never reaches the port
  for (genvar port = 0; port < Ports; port++) begin : gen_contained_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_valid && dec_target == TargetBits'(port) && dec_contained[port]
        |-> queue_in.target == LocalTarget)
    else $error("read accepted for a contained port queued for the port");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid[Ports] |-> out_entry[Ports].target == LocalTarget)
  else $error("local answer for a read decoded to a port");

  // Host B handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("host B changed while stalled");

  // Decode error backlog
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_backlog_q != 2'd3)
  else $error("decode error backlog overflowed");
`endif

endmodule
