`include "tcl_typedef.svh"

// Layout top of tcl_regs
module tcl_regs_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam int unsigned Ports = Cfg.ports
) (
    input logic clk_i,
    input logic rst_ni,

    input  tcl_apb_req_t  apb_req_i,
    output tcl_apb_resp_t apb_resp_o,

    output tcl_port_ctrl_t [   Ports-1:0] ctrl_o,
    output logic           [AddrBits-1:0] ecam_base_o,
    output logic                          ecam_enable_o,

    input tcl_port_status_t [Ports-1:0] status_i,
    input tcl_port_events_t [Ports-1:0] events_i,
    input tcl_port_events_t [Ports-1:0] rx_events_i,
    input tcl_port_stats_t  [Ports-1:0] stats_i,

    output tcl_reg_req_t  [Ports-1:0] port_reg_req_o,
    input  tcl_reg_resp_t [Ports-1:0] port_reg_resp_i,

    output tcl_reg_req_t  peer_reg_req_o,
    input  tcl_reg_resp_t peer_reg_resp_i,

    output tcl_ib_ctrl_t                                ib_ctrl_o,
    output logic         [Ports-1:0][DmaWeightBits-1:0] dma_weight_o,

    input logic decode_error_i
);

  tcl_regs #(.Cfg(Cfg)) u_unit (.*);

endmodule

