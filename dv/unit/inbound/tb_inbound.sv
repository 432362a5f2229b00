// Unit bench of the inbound path: two ports behind the shared DMA master
`include "tcl_typedef.svh"

module tb_inbound
  import tcl_pkg::*;
#(
    parameter int unsigned DATA_BITS = 512,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(2, DATA_BITS, 256, 64, 8),
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned StrbBits = DataBits / 8,
    localparam int unsigned IdBits = tcl_dma_id_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0][DmaWeightBits-1:0] weight_i,
    output logic [1:0] busy_o,

    output logic [  IdBits-1:0] m_axi_awid,
    output logic [AddrBits-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [DataBits-1:0] m_axi_wdata,
    output logic [StrbBits-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  IdBits-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  IdBits-1:0] m_axi_arid,
    output logic [AddrBits-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  IdBits-1:0] m_axi_rid,
    input  logic [DataBits-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  typedef logic [DataBits-1:0] data_t;
  typedef logic [StrbBits-1:0] strb_t;
  `TCL_TYPEDEF_DMA_AX(dma_ax_t)
  `TCL_TYPEDEF_AXI_W(dma_w_t, data_t, strb_t)
  `TCL_TYPEDEF_DMA_R(dma_r_t, data_t)

  tcl_tb_assert_gate u_assert_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  logic    [1:0] aw_valid;
  dma_ax_t [1:0] aw;
  logic    [1:0] aw_ready;
  logic    [1:0] w_valid;
  dma_w_t  [1:0] w;
  logic    [1:0] w_ready;
  logic    [1:0] b_valid;
  logic    [1:0] b_resp;
  logic    [1:0] ar_valid;
  dma_ax_t [1:0] ar;
  logic    [1:0] ar_ready;
  logic    [1:0] r_valid;
  dma_r_t        r;
  logic    [1:0] r_ready;

  /* verilator lint_off PINMISSING */
  tb_ib_port #(
      .Cfg     (Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t (dma_w_t),
      .dma_r_t (dma_r_t)
  ) u_port0 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .aw_valid_o(aw_valid[0]),
      .aw_o      (aw[0]),
      .aw_ready_i(aw_ready[0]),
      .w_valid_o (w_valid[0]),
      .w_o       (w[0]),
      .w_ready_i (w_ready[0]),
      .b_valid_i (b_valid[0]),
      .b_resp_i  (b_resp),
      .ar_valid_o(ar_valid[0]),
      .ar_o      (ar[0]),
      .ar_ready_i(ar_ready[0]),
      .r_valid_i (r_valid[0]),
      .r_i       (r),
      .r_ready_o (r_ready[0])
  );

  tb_ib_port #(
      .Cfg     (Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t (dma_w_t),
      .dma_r_t (dma_r_t)
  ) u_port1 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .aw_valid_o(aw_valid[1]),
      .aw_o      (aw[1]),
      .aw_ready_i(aw_ready[1]),
      .w_valid_o (w_valid[1]),
      .w_o       (w[1]),
      .w_ready_i (w_ready[1]),
      .b_valid_i (b_valid[1]),
      .b_resp_i  (b_resp),
      .ar_valid_o(ar_valid[1]),
      .ar_o      (ar[1]),
      .ar_ready_i(ar_ready[1]),
      .r_valid_i (r_valid[1]),
      .r_i       (r),
      .r_ready_o (r_ready[1])
  );
  /* verilator lint_on PINMISSING */

  tcl_dma_master #(
      .Cfg     (Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t (dma_w_t),
      .dma_r_t (dma_r_t)
  ) u_dma_master (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .weight_i     (weight_i),
      .aw_valid_i   (aw_valid),
      .aw_i         (aw),
      .aw_ready_o   (aw_ready),
      .w_valid_i    (w_valid),
      .w_i          (w),
      .w_ready_o    (w_ready),
      .b_valid_o    (b_valid),
      .b_resp_o     (b_resp),
      .ar_valid_i   (ar_valid),
      .ar_i         (ar),
      .ar_ready_o   (ar_ready),
      .r_valid_o    (r_valid),
      .r_o          (r),
      .r_ready_i    (r_ready),
      .busy_o       (busy_o),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
