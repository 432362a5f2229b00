// Testbench top for tcl_ob_write, structs opened into fields
`include "tcl_typedef.svh"

module tb_ob_write
  import tcl_pkg::*;
#(
    parameter int unsigned DATA_BITS = 512,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(1, DATA_BITS, 256, 64, 8),
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned StrbBits = DATA_BITS / 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ 2:0] max_payload_i,
    input logic [15:0] requester_id_i,
    input logic        contained_i,

    input  logic                wr_req_valid_i,
    input  logic [  IdBits-1:0] wr_req_id_i,
    input  logic [AddrBits-1:0] wr_req_addr_i,
    input  logic [         7:0] wr_req_len_i,
    input  logic [         2:0] wr_req_size_i,
    input  logic [         1:0] wr_req_burst_i,
    input  logic [         1:0] wr_req_kind_i,
    output logic                wr_req_ready_o,

    input  logic                 wr_data_valid_i,
    input  logic [DATA_BITS-1:0] wr_data_data_i,
    input  logic [ StrbBits-1:0] wr_data_strb_i,
    input  logic                 wr_data_last_i,
    output logic                 wr_data_ready_o,

    output logic              wr_resp_valid_o,
    output logic [IdBits-1:0] wr_resp_id_o,
    output logic [       1:0] wr_resp_resp_o,
    output logic              wr_resp_ecam_o,
    input  logic              wr_resp_ready_i,

    output logic                cfg_wr_valid_o,
    output logic [  IdBits-1:0] cfg_wr_id_o,
    output logic [AddrBits-1:0] cfg_wr_addr_o,
    output logic [         1:0] cfg_wr_kind_o,
    output logic [         3:0] cfg_wr_first_be_o,
    output logic [        31:0] cfg_wr_data_o,
    input  logic                cfg_wr_ready_i,

    input  logic              cfg_wr_done_valid_i,
    input  logic [IdBits-1:0] cfg_wr_done_id_i,
    input  logic [       1:0] cfg_wr_done_resp_i,
    output logic              cfg_wr_done_ready_o,

    output logic                   posted_valid_o,
    output logic [ HeaderBits-1:0] posted_hdr_o,
    output logic [  DATA_BITS-1:0] posted_data_o,
    output logic                   posted_sop_o,
    output logic                   posted_eop_o,
    output logic [DwCountBits-1:0] posted_dw_count_o,
    output logic                   posted_seq_last_o,
    input  logic                   posted_ready_i,
    output logic                   posted_take_o,
    output logic                   idle_o
);

  typedef logic [IdBits-1:0] id_t;
  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [StrbBits-1:0] strb_t;
  `TCL_TYPEDEF_WR_REQ(wr_req_t, id_t)
  `TCL_TYPEDEF_WR_DATA(wr_data_t, data_t, strb_t)
  `TCL_TYPEDEF_WR_RESP(wr_resp_t, id_t)
  `TCL_TYPEDEF_CFG_WR(cfg_wr_t, id_t)
  `TCL_TYPEDEF_CFG_WR_DONE(cfg_wr_done_t, id_t)
  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)
  `TCL_TYPEDEF_POSTED_BEAT(posted_beat_t, tlp_beat_t)

  tcl_port_ctrl_t ctrl;
  wr_req_t        wr_req;
  wr_data_t       wr_data;
  wr_resp_t       wr_resp;
  cfg_wr_t        cfg_wr;
  cfg_wr_done_t   cfg_wr_done;
  posted_beat_t   posted;

  always_comb begin
    ctrl = '0;
    ctrl.max_payload = max_payload_i;
    ctrl.requester_id = requester_id_i;
    wr_req.id = wr_req_id_i;
    wr_req.addr = wr_req_addr_i;
    wr_req.len = wr_req_len_i;
    wr_req.size = wr_req_size_i;
    wr_req.burst = wr_req_burst_i;
    wr_req.kind = tcl_req_kind_e'(wr_req_kind_i);
    wr_data.data = wr_data_data_i;
    wr_data.strb = wr_data_strb_i;
    wr_data.last = wr_data_last_i;
    cfg_wr_done.id = cfg_wr_done_id_i;
    cfg_wr_done.resp = cfg_wr_done_resp_i;
  end

  tcl_ob_write #(
      .Cfg          (Cfg),
      .wr_req_t     (wr_req_t),
      .wr_data_t    (wr_data_t),
      .wr_resp_t    (wr_resp_t),
      .cfg_wr_t     (cfg_wr_t),
      .cfg_wr_done_t(cfg_wr_done_t),
      .posted_beat_t(posted_beat_t)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctrl_i             (ctrl),
      .contained_i        (contained_i),
      .wr_req_valid_i     (wr_req_valid_i),
      .wr_req_i           (wr_req),
      .wr_req_ready_o     (wr_req_ready_o),
      .wr_data_valid_i    (wr_data_valid_i),
      .wr_data_i          (wr_data),
      .wr_data_ready_o    (wr_data_ready_o),
      .wr_resp_valid_o    (wr_resp_valid_o),
      .wr_resp_o          (wr_resp),
      .wr_resp_ready_i    (wr_resp_ready_i),
      .cfg_wr_valid_o     (cfg_wr_valid_o),
      .cfg_wr_o           (cfg_wr),
      .cfg_wr_ready_i     (cfg_wr_ready_i),
      .cfg_wr_done_valid_i(cfg_wr_done_valid_i),
      .cfg_wr_done_i      (cfg_wr_done),
      .cfg_wr_done_ready_o(cfg_wr_done_ready_o),
      .posted_valid_o     (posted_valid_o),
      .posted_o           (posted),
      .posted_ready_i     (posted_ready_i),
      .posted_take_o      (posted_take_o),
      .idle_o             (idle_o)
  );

  assign wr_resp_id_o = wr_resp.id;
  assign wr_resp_resp_o = wr_resp.resp;
  assign wr_resp_ecam_o = wr_resp.ecam;
  assign cfg_wr_id_o = cfg_wr.id;
  assign cfg_wr_addr_o = cfg_wr.addr;
  assign cfg_wr_kind_o = cfg_wr.kind;
  assign cfg_wr_first_be_o = cfg_wr.first_be;
  assign cfg_wr_data_o = cfg_wr.data;
  assign posted_hdr_o = posted.tlp.hdr;
  assign posted_data_o = posted.tlp.data;
  assign posted_sop_o = posted.tlp.sop;
  assign posted_eop_o = posted.tlp.eop;
  assign posted_dw_count_o = posted.tlp.dw_count;
  assign posted_seq_last_o = posted.seq_last;

  tcl_tb_assert_gate u_assert_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
