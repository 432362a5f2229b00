`include "tcl_typedef.svh"

// Layout top of tcl_ib_engine
module tcl_ib_engine_syn
  import tcl_pkg::*;
  import tcl_ib_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type dma_ax_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::dma_ax_t,
    localparam type dma_w_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::dma_w_t,
    localparam type data_t = logic [Cfg.data_bits-1:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input tcl_port_ctrl_t                   ctrl_i,
    input tcl_ib_ctrl_t                     ib_ctrl_i,
    input logic           [MaxPortBits-1:0] port_i,
    input logic                             contained_i,

    input  logic           posted_data_valid_i,
    input  data_t          posted_data_i,
    input  logic           posted_valid_i,
    input  tcl_ib_posted_t posted_i,
    output logic           posted_room_o,
    input  logic           np_valid_i,
    input  tcl_ib_np_t     np_i,
    output logic           np_room_o,

    output logic                           release_valid_o,
    output tcl_fc_class_e                  release_class_o,
    output logic          [FcDataBits-1:0] release_data_o,
    input  logic                           release_ready_i,

    output logic          aw_valid_o,
    output dma_ax_t       aw_o,
    input  logic          aw_ready_i,
    output logic          w_valid_o,
    output dma_w_t        w_o,
    input  logic          w_ready_i,
    input  logic          b_valid_i,
    input  logic    [1:0] b_resp_i,

    output logic         ar_valid_o,
    output dma_ax_t      ar_o,
    input  logic         ar_ready_i,
    output logic         read_valid_o,
    output tcl_ib_read_t read_o,
    input  logic         read_ready_i,

    output logic        cpl_reserve_valid_o,
    output logic [10:0] cpl_reserve_dws_o,
    output logic [ 5:0] cpl_reserve_tlps_o,
    input  logic        cpl_grant_i,

    output logic            msg_valid_o,
    output tcl_irq_record_t msg_o,
    input  logic            msg_ready_i,

    output logic [PostedSeqBits-1:0] visible_seq_o,

    input logic peer_retire_i,

    output tcl_ib_errors_t errors_o
);

  tcl_ib_engine #(
      .Cfg(Cfg),
      .dma_ax_t(dma_ax_t),
      .dma_w_t(dma_w_t)
  ) u_unit (
      .*
  );

endmodule

