`include "tcl_typedef.svh"

// Layout top of tcl_ob_write
module tcl_ob_write_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type wr_req_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::wr_req_t,
    localparam type wr_data_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::wr_data_t,
    localparam type wr_resp_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::wr_resp_t,
    localparam type cfg_wr_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::cfg_wr_t,
    localparam type cfg_wr_done_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::cfg_wr_done_t,
    localparam type posted_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::posted_beat_t
) (
    input logic clk_i,
    input logic rst_ni,

    input tcl_port_ctrl_t ctrl_i,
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

  tcl_ob_write #(
      .Cfg(Cfg),
      .wr_req_t(wr_req_t),
      .wr_data_t(wr_data_t),
      .wr_resp_t(wr_resp_t),
      .cfg_wr_t(cfg_wr_t),
      .cfg_wr_done_t(cfg_wr_done_t),
      .posted_beat_t(posted_beat_t)
  ) u_unit (
      .*
  );

endmodule

