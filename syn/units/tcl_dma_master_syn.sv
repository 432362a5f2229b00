`include "tcl_typedef.svh"

// Layout top of tcl_dma_master
module tcl_dma_master_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type dma_ax_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::dma_ax_t,
    localparam type dma_w_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::dma_w_t,
    localparam type dma_r_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::dma_r_t,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned StrbBits = Cfg.data_bits / 8,
    localparam int unsigned IdBits = tcl_dma_id_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports-1:0][DmaWeightBits-1:0] weight_i,

    input  logic    [Ports-1:0] aw_valid_i,
    input  dma_ax_t [Ports-1:0] aw_i,
    output logic    [Ports-1:0] aw_ready_o,
    input  logic    [Ports-1:0] w_valid_i,
    input  dma_w_t  [Ports-1:0] w_i,
    output logic    [Ports-1:0] w_ready_o,
    output logic    [Ports-1:0] b_valid_o,
    output logic    [      1:0] b_resp_o,
    input  logic    [Ports-1:0] ar_valid_i,
    input  dma_ax_t [Ports-1:0] ar_i,
    output logic    [Ports-1:0] ar_ready_o,
    output logic    [Ports-1:0] r_valid_o,
    output dma_r_t              r_o,
    input  logic    [Ports-1:0] r_ready_i,
    output logic    [Ports-1:0] busy_o,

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

  tcl_dma_master #(
      .Cfg(Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t(dma_w_t),
      .dma_r_t(dma_r_t)
  ) u_unit (
      .*
  );

endmodule

