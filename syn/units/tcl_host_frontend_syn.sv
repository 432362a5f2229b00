`include "tcl_typedef.svh"

// Layout top of tcl_host_frontend
module tcl_host_frontend_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type rd_req_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::rd_req_t,
    localparam type rd_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::rd_beat_t,
    localparam type wr_req_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::wr_req_t,
    localparam type wr_data_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::wr_data_t,
    localparam type wr_resp_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::wr_resp_t,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned StrbBits = Cfg.data_bits / 8,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic clk_i,
    input logic rst_ni,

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

    input tcl_port_ctrl_t [   Ports-1:0] ctrl_i,
    input logic           [AddrBits-1:0] ecam_base_i,
    input logic                          ecam_enable_i,

    output logic    [Ports-1:0] rd_req_valid_o,
    output rd_req_t [Ports-1:0] rd_req_o,
    input  logic    [Ports-1:0] rd_req_ready_i,

    input  logic     [Ports-1:0] rd_valid_i,
    input  rd_beat_t [Ports-1:0] rd_beat_i,
    output logic     [Ports-1:0] rd_ready_o,
    input  logic     [Ports-1:0] rd_urgent_i,

    output logic     [Ports-1:0] wr_req_valid_o,
    output wr_req_t  [Ports-1:0] wr_req_o,
    input  logic     [Ports-1:0] wr_req_ready_i,
    output logic     [Ports-1:0] wr_data_valid_o,
    output wr_data_t [Ports-1:0] wr_data_o,
    input  logic     [Ports-1:0] wr_data_ready_i,
    input  logic     [Ports-1:0] wr_resp_valid_i,
    input  wr_resp_t [Ports-1:0] wr_resp_i,
    output logic     [Ports-1:0] wr_resp_ready_o,

    input logic [Ports-1:0] contained_i,

    output logic decode_error_o
);

  tcl_host_frontend #(
      .Cfg(Cfg),
      .rd_req_t(rd_req_t),
      .rd_beat_t(rd_beat_t),
      .wr_req_t(wr_req_t),
      .wr_data_t(wr_data_t),
      .wr_resp_t(wr_resp_t)
  ) u_unit (
      .*
  );

endmodule

