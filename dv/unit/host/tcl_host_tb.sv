`include "tcl_typedef.svh"

// Front end and register block with flat per-port vectors for the testbench
module tcl_host_tb
  import tcl_pkg::*;
#(
    parameter int unsigned Ports = 4,
    parameter int unsigned DataBits = 512,
    parameter int unsigned Tags = 256,
    parameter int unsigned IdBits = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(Ports, DataBits, Tags, 64, IdBits),
    localparam int unsigned StrbBits = DataBits / 8,
    localparam int unsigned ReqBits = IdBits + AddrBits + 16,
    localparam int unsigned BeatBits = IdBits + DataBits + 4,
    localparam int unsigned WrReqBits = IdBits + AddrBits + 15,
    localparam int unsigned WrDataBits = DataBits + DataBits / 8 + 1,
    localparam int unsigned WrRespBits = IdBits + 3,
    localparam int unsigned StatusBits = $bits(tcl_port_status_t),
    localparam int unsigned EventBits = $bits(tcl_port_events_t),
    localparam int unsigned StatsBits = $bits(tcl_port_stats_t),
    localparam int unsigned WeightBits = 2 * OrderWeightBits
) (
    input logic clk_i,
    input logic rst_ni,

    // Host slave
    input  logic [  IdBits-1:0] s_axi_awid,
    input  logic [AddrBits-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [DataBits-1:0] s_axi_wdata,
    input  logic [StrbBits-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [  IdBits-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [  IdBits-1:0] s_axi_arid,
    input  logic [AddrBits-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic [         0:0] s_axi_aruser,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [  IdBits-1:0] s_axi_rid,
    output logic [DataBits-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // Registers
    input  logic [ApbAddrBits-1:0] apb_paddr,
    input  logic [            2:0] apb_pprot,
    input  logic                   apb_psel,
    input  logic                   apb_penable,
    input  logic                   apb_pwrite,
    input  logic [ApbDataBits-1:0] apb_pwdata,
    input  logic [            3:0] apb_pstrb,
    output logic                   apb_pready,
    output logic [ApbDataBits-1:0] apb_prdata,
    output logic                   apb_pslverr,

    // Port models, packed as the structs are
    output logic [Ports-1:0]                 rd_req_valid_o,
    output logic [Ports-1:0][   ReqBits-1:0] rd_req_o,
    input  logic [Ports-1:0]                 rd_req_ready_i,
    input  logic [Ports-1:0]                 rd_valid_i,
    input  logic [Ports-1:0][  BeatBits-1:0] rd_beat_i,
    output logic [Ports-1:0]                 rd_ready_o,
    input  logic [Ports-1:0]                 rd_urgent_i,
    input  logic [Ports-1:0][StatusBits-1:0] status_i,
    input  logic [Ports-1:0][ EventBits-1:0] events_i,
    input  logic [Ports-1:0][ StatsBits-1:0] stats_i,
    output logic [Ports-1:0][WeightBits-1:0] order_weight_o,
    output logic [Ports-1:0]                 wr_req_valid_o,
    output logic [Ports-1:0][ WrReqBits-1:0] wr_req_o,
    input  logic [Ports-1:0]                 wr_req_ready_i,
    output logic [Ports-1:0]                 wr_data_valid_o,
    output logic [Ports-1:0][WrDataBits-1:0] wr_data_o,
    input  logic [Ports-1:0]                 wr_data_ready_i,
    input  logic [Ports-1:0]                 wr_resp_valid_i,
    input  logic [Ports-1:0][WrRespBits-1:0] wr_resp_i,
    output logic [Ports-1:0]                 wr_resp_ready_o,
    input  logic [Ports-1:0]                 contained_i
);

  typedef logic [IdBits-1:0] id_t;
  typedef logic [DataBits-1:0] data_t;
  `TCL_TYPEDEF_RD_REQ(rd_req_t, id_t)
  `TCL_TYPEDEF_RD_BEAT(rd_beat_t, id_t, data_t)
  typedef logic [DataBits/8-1:0] strb_t;
  `TCL_TYPEDEF_WR_REQ(wr_req_t, id_t)
  `TCL_TYPEDEF_WR_DATA(wr_data_t, data_t, strb_t)
  `TCL_TYPEDEF_WR_RESP(wr_resp_t, id_t)

  if ($bits(
          rd_req_t
      ) != ReqBits || $bits(
          rd_beat_t
      ) != BeatBits || $bits(
          wr_req_t
      ) != WrReqBits || $bits(
          wr_data_t
      ) != WrDataBits || $bits(
          wr_resp_t
      ) != WrRespBits) begin : gen_width_check
    $error("testbench port widths do not match the structs");
  end

  tcl_tb_assert_gate u_assert_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  tcl_port_ctrl_t [   Ports-1:0] ctrl;
  logic           [AddrBits-1:0] ecam_base;
  logic                          ecam_enable;
  logic                          decode_error;
  tcl_apb_req_t                  apb_req;
  tcl_apb_resp_t                 apb_resp;
  rd_req_t        [   Ports-1:0] rd_req;
  rd_beat_t       [   Ports-1:0] rd_beat;
  tcl_reg_req_t   [   Ports-1:0] port_reg_req;
  tcl_reg_resp_t  [   Ports-1:0] port_reg_resp;
  tcl_ib_ctrl_t                  ib_ctrl;
  logic           [   Ports-1:0][DmaWeightBits-1:0] dma_weight;
  wr_req_t        [   Ports-1:0] wr_req;
  wr_data_t       [   Ports-1:0] wr_data;
  wr_resp_t       [   Ports-1:0] wr_resp;

  // No port register block in this bench
  assign port_reg_resp = '{default: '{rdata: '0, error: 1'b1}};

  assign apb_req.paddr = apb_paddr;
  assign apb_req.pprot = apb_pprot;
  assign apb_req.psel = apb_psel;
  assign apb_req.penable = apb_penable;
  assign apb_req.pwrite = apb_pwrite;
  assign apb_req.pwdata = apb_pwdata;
  assign apb_req.pstrb = apb_pstrb;
  assign apb_pready = apb_resp.pready;
  assign apb_prdata = apb_resp.prdata;
  assign apb_pslverr = apb_resp.pslverr;

  for (genvar port = 0; port < Ports; port++) begin : gen_port
    assign rd_req_o[port]  = rd_req[port];
    assign rd_beat[port]   = rd_beat_i[port];
    assign wr_req_o[port]  = wr_req[port];
    assign wr_data_o[port] = wr_data[port];
    assign wr_resp[port]   = wr_resp_i[port];
  end

  tcl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req),
      .apb_resp_o     (apb_resp),
      .ctrl_o         (ctrl),
      .ecam_base_o    (ecam_base),
      .ecam_enable_o  (ecam_enable),
      .status_i       (status_i),
      .events_i       (events_i),
      .rx_events_i    ('0),
      .stats_i        (stats_i),
      .port_reg_req_o (port_reg_req),
      .port_reg_resp_i(port_reg_resp),
      .peer_reg_req_o (),
      .peer_reg_resp_i('{rdata: '0, error: 1'b1}),
      .ib_ctrl_o      (ib_ctrl),
      .dma_weight_o   (dma_weight),
      .decode_error_i (decode_error)
  );

  // Egress weights, peer above host
  for (genvar port = 0; port < Ports; port++) begin : gen_weight
    assign order_weight_o[port] = {ctrl[port].order_peer_weight, ctrl[port].order_host_weight};
  end

  tcl_host_frontend #(
      .Cfg      (Cfg),
      .rd_req_t (rd_req_t),
      .rd_beat_t(rd_beat_t),
      .wr_req_t (wr_req_t),
      .wr_data_t(wr_data_t),
      .wr_resp_t(wr_resp_t)
  ) u_host_frontend (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_aruser   (s_axi_aruser),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .ctrl_i         (ctrl),
      .ecam_base_i    (ecam_base),
      .ecam_enable_i  (ecam_enable),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_o       (rd_req),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_valid_i     (rd_valid_i),
      .rd_beat_i      (rd_beat),
      .rd_ready_o     (rd_ready_o),
      .rd_urgent_i    (rd_urgent_i),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_o       (wr_req),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_o      (wr_data),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_resp_valid_i(wr_resp_valid_i),
      .wr_resp_i      (wr_resp),
      .wr_resp_ready_o(wr_resp_ready_o),
      .contained_i    (contained_i),
      .decode_error_o (decode_error)
  );

endmodule
