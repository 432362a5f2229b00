// Testbench top for tcl_ob_read, structs opened into fields
`include "tcl_typedef.svh"

module tb_ob_read
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    localparam int unsigned TagBits = tcl_tag_bits(Cfg),
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [         2:0] max_read_request_i,
    input logic [MaxTagBits:0] tag_limit_i,
    input logic                ten_bit_tags_i,
    input logic [        15:0] requester_id_i,

    input  logic                rd_req_valid_i,
    input  logic [  IdBits-1:0] rd_id_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    input  logic [         7:0] rd_len_i,
    input  logic [         2:0] rd_size_i,
    input  logic [         1:0] rd_burst_i,
    input  logic                rd_flush_i,
    input  logic [         1:0] rd_kind_i,
    output logic                rd_req_ready_o,

    input  logic                cfg_wr_valid_i,
    input  logic [  IdBits-1:0] cfg_wr_id_i,
    input  logic [AddrBits-1:0] cfg_wr_addr_i,
    input  logic [         1:0] cfg_wr_kind_i,
    input  logic [         3:0] cfg_wr_first_be_i,
    input  logic [        31:0] cfg_wr_data_i,
    output logic                cfg_wr_ready_o,

    input logic free_valid_i,
    input logic [TagBits-1:0] free_tag_i,

    output logic                     reserve_valid_o,
    output logic [PieceCellBits-1:0] reserve_cells_o,
    input  logic                     reserve_grant_i,
    output logic                     reserve_take_o,

    output logic         np_valid_o,
    output tcl_tlp_hdr_t np_hdr_o,
    output tcl_np_data_t np_data_o,
    input  logic         np_ready_i,

    output logic                     issue_valid_o,
    output logic [      TagBits-1:0] issue_tag_o,
    output logic [       IdBits-1:0] issue_id_o,
    output logic [              1:0] issue_kind_o,
    output logic                     issue_flush_o,
    output logic                     issue_write_o,
    output logic                     issue_vendor_id_o,
    output logic [              8:0] issue_beats_o,
    output logic [              5:0] issue_first_offset_o,
    output logic [              2:0] issue_size_o,
    output logic                     issue_last_o,
    output logic [ByteCountBits-1:0] issue_byte_count_o,
    output logic [              6:0] issue_lower_addr_o,
    output logic [              2:0] issue_tc_o,
    output logic [              2:0] issue_attr_o,
    output logic [PieceCellBits-1:0] issue_cells_o,

    input logic cfg_retire_i,
    input logic crs_reissue_i
);

  typedef logic [IdBits-1:0] id_t;
  typedef logic [TagBits-1:0] tag_t;
  `TCL_TYPEDEF_RD_REQ(rd_req_t, id_t)
  `TCL_TYPEDEF_CFG_WR(cfg_wr_t, id_t)
  `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)

  tcl_port_ctrl_t ctrl;
  rd_req_t        rd_req;
  cfg_wr_t        cfg_wr;
  tag_issue_t     issue;

  always_comb begin
    ctrl = '0;
    ctrl.max_read_request = max_read_request_i;
    ctrl.tag_limit = tag_limit_i;
    ctrl.ten_bit_tags = ten_bit_tags_i;
    ctrl.requester_id = requester_id_i;
    rd_req.id = rd_id_i;
    rd_req.addr = rd_addr_i;
    rd_req.len = rd_len_i;
    rd_req.size = rd_size_i;
    rd_req.burst = rd_burst_i;
    rd_req.flush = rd_flush_i;
    rd_req.kind = tcl_req_kind_e'(rd_kind_i);
    cfg_wr.id = cfg_wr_id_i;
    cfg_wr.addr = cfg_wr_addr_i;
    cfg_wr.kind = tcl_req_kind_e'(cfg_wr_kind_i);
    cfg_wr.first_be = cfg_wr_first_be_i;
    cfg_wr.data = cfg_wr_data_i;
  end

  tcl_ob_read #(
      .Cfg        (Cfg),
      .rd_req_t   (rd_req_t),
      .cfg_wr_t   (cfg_wr_t),
      .tag_issue_t(tag_issue_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready_o),
      .cfg_wr_valid_i (cfg_wr_valid_i),
      .cfg_wr_i       (cfg_wr),
      .cfg_wr_ready_o (cfg_wr_ready_o),
      .free_valid_i   (free_valid_i),
      .free_tag_i     (free_tag_i),
      .reserve_valid_o(reserve_valid_o),
      .reserve_cells_o(reserve_cells_o),
      .reserve_grant_i(reserve_grant_i),
      .reserve_take_o (reserve_take_o),
      .np_valid_o     (np_valid_o),
      .np_hdr_o       (np_hdr_o),
      .np_data_o      (np_data_o),
      .np_ready_i     (np_ready_i),
      .issue_valid_o  (issue_valid_o),
      .issue_o        (issue),
      .cfg_retire_i   (cfg_retire_i),
      .crs_reissue_i  (crs_reissue_i)
  );

  assign issue_tag_o = issue.tag;
  assign issue_id_o = issue.id;
  assign issue_kind_o = issue.kind;
  assign issue_flush_o = issue.flush;
  assign issue_write_o = issue.write;
  assign issue_vendor_id_o = issue.vendor_id;
  assign issue_beats_o = issue.beats;
  assign issue_first_offset_o = issue.first_offset;
  assign issue_size_o = issue.size;
  assign issue_last_o = issue.last;
  assign issue_byte_count_o = issue.byte_count;
  assign issue_lower_addr_o = issue.lower_addr;
  assign issue_tc_o = issue.tc;
  assign issue_attr_o = issue.attr;
  assign issue_cells_o = issue.cells;

endmodule
