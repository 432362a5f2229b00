`include "tcl_typedef.svh"

// Host AXI4 slave front end, read path
//
// Reads are decoded to a port, to a port's ECAM bus range or to the local responder, then held
// at the head until the per-ID target rule lets them go. The head blocks every read behind it,
// so one ID waiting to drain stalls AR. Returning tags from the ports and the local answers are
// merged onto R. Writes are not served in this release, so AW, W and B stay idle.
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

    // A read answered locally
    output logic decode_error_o
);

  localparam int unsigned TargetBits = $clog2(Ports + 1);
  localparam logic [TargetBits-1:0] LocalTarget = TargetBits'(Ports);
  localparam int unsigned Sources = Ports + 1;

  typedef logic [IdBits-1:0] id_t;
  `TCL_TYPEDEF_AXI_AR(ar_t, id_t)

  ar_t                            host_ar;
  logic                           dec_valid;
  ar_t                            dec_ar;
  logic          [TargetBits-1:0] dec_target;
  tcl_req_kind_e                  dec_kind;
  logic          [           1:0] dec_resp;
  logic                           dec_ready;
  logic                           dec_local;
  logic                           allow;
  logic                           take;
  rd_req_t                        port_req;

  logic                           local_valid;
  logic                           local_ready;

  logic          [   Sources-1:0] src_valid;
  rd_beat_t      [   Sources-1:0] src_beat;
  logic          [   Sources-1:0] src_urgent;
  logic          [   Sources-1:0] src_ready;
  logic                           out_valid;
  rd_beat_t                       out_beat;
  logic                           rlast_done;

  // Writes are not served yet
  assign s_axi_awready = 1'b0;
  assign s_axi_wready  = 1'b0;
  assign s_axi_bid     = '0;
  assign s_axi_bresp   = AxiRespOkay;
  assign s_axi_bvalid  = 1'b0;
  assign wr_req_valid_o = '0;
  assign wr_req_o = '0;
  assign wr_data_valid_o = '0;
  assign wr_data_o = '0;
  assign wr_resp_ready_o = '0;

  logic unused_write;
  assign unused_write = ^{s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
                          s_axi_awvalid, s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wvalid,
                          s_axi_bready, wr_req_ready_i, wr_data_ready_i, wr_resp_valid_i,
                          wr_resp_i, contained_i};

  // Only the merge needs tag_end
  logic unused_tag_end;
  assign unused_tag_end = out_beat.tag_end;

  // Address decode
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
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ar_valid_i   (s_axi_arvalid),
      .ar_i         (host_ar),
      .ar_ready_o   (s_axi_arready),
      .ctrl_i       (ctrl_i),
      .ecam_base_i  (ecam_base_i),
      .ecam_enable_i(ecam_enable_i),
      .dec_valid_o  (dec_valid),
      .dec_ar_o     (dec_ar),
      .dec_target_o (dec_target),
      .dec_kind_o   (dec_kind),
      .dec_resp_o   (dec_resp),
      .dec_ready_i  (dec_ready)
  );

  // Per-ID target rule
  tcl_id_target #(
      .Cfg(Cfg)
  ) u_id_target (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .check_id_i    (dec_ar.id),
      .check_target_i(dec_target),
      .allow_o       (allow),
      .take_i        (take),
      .take_id_i     (dec_ar.id),
      .take_target_i (dec_target),
      .done_i        (rlast_done),
      .done_id_i     (s_axi_rid)
  );

  // Dispatch
  assign dec_local = dec_target == LocalTarget;

  always_comb begin
    dec_ready = 1'b0;
    if (allow) begin
      if (dec_local) begin
        dec_ready = local_ready;
      end else begin
        for (int unsigned port = 0; port < Ports; port++) begin
          if (dec_target == TargetBits'(port)) begin
            dec_ready = rd_req_ready_i[port];
          end
        end
      end
    end
  end

  assign take = dec_valid && dec_ready;

  always_comb begin
    port_req.id    = dec_ar.id;
    port_req.addr  = dec_ar.addr;
    port_req.len   = dec_ar.len;
    port_req.size  = dec_ar.size;
    port_req.burst = dec_ar.burst;
    port_req.flush = dec_ar.flush;
    port_req.kind  = dec_kind;
  end

  for (genvar port = 0; port < Ports; port++) begin : gen_port_req
    assign rd_req_valid_o[port] = dec_valid && allow && dec_target == TargetBits'(port);
    assign rd_req_o[port] = port_req;
  end

  assign local_valid = dec_valid && allow && dec_local;
  assign decode_error_o = local_valid && local_ready;

  // Local answers
  tcl_local_responder #(
      .Cfg      (Cfg),
      .rd_beat_t(rd_beat_t)
  ) u_local_responder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(local_valid),
      .req_id_i   (dec_ar.id),
      .req_len_i  (dec_ar.len),
      .req_resp_i (dec_resp),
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
      .out_valid_o (out_valid),
      .out_beat_o  (out_beat),
      .out_ready_i (s_axi_rready)
  );

  assign s_axi_rvalid = out_valid;
  assign s_axi_rid = out_beat.id;
  assign s_axi_rdata = out_beat.data;
  assign s_axi_rresp = out_beat.resp;
  assign s_axi_rlast = out_beat.last;
  assign rlast_done = out_valid && s_axi_rready && out_beat.last;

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

  // Reads and kinds go where they were decoded
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({local_valid, rd_req_valid_o}))
  else $error("read offered to two targets");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> allow)
  else $error("read left against the per-ID rule");

  // Writes stay idle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !s_axi_awready && !s_axi_wready && !s_axi_bvalid)
  else $error("write channel active");
`endif

endmodule
