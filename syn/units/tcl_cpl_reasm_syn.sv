`include "tcl_typedef.svh"

// Layout top of tcl_cpl_reasm
module tcl_cpl_reasm_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam type cpl_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::cpl_beat_t,
    localparam type tag_issue_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::tag_issue_t,
    localparam type tag_event_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::tag_event_t,
    localparam type tag_write_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::tag_write_t,
    localparam type rd_beat_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::rd_beat_t,
    localparam type cfg_wr_done_t = tcl_unit_pkg::tcl_unit_types#(Cfg)::cfg_wr_done_t,
    localparam int unsigned Tags = Cfg.tags,
    localparam int unsigned TagBits = tcl_pkg::tcl_tag_bits(Cfg),
    localparam int unsigned CellBits = tcl_pkg::tcl_cell_bits(Cfg),
    localparam int unsigned SeqBits = tcl_pkg::PostedSeqBits
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  tcl_pkg::tcl_port_ctrl_t                 ctrl_i,
    input  logic                                    cpl_valid_i,
    input  cpl_beat_t                               cpl_i,
    input  logic                                    cpl_malformed_i,
    output logic                                    cpl_ready_o,
    input  logic                                    issue_valid_i,
    input  tag_issue_t                              issue_i,
    output logic                      [TagBits-1:0] entry_read_tag_o,
    input  tag_issue_t                              entry_read_i,
    input  tcl_pkg::tcl_tag_state_e   [   Tags-1:0] tag_state_i,
    output tag_write_t                              rmw_write_o,
    output tag_write_t                              pick_write_o,
    output tag_write_t                              retire_write_o,
    output tag_write_t                              answer_write_o,
    input  logic                                    expire_valid_i,
    input  tag_event_t                              expire_i,
    output logic                                    expire_ready_o,
    input  logic                                    flush_valid_i,
    input  tag_event_t                              flush_i,
    output logic                                    flush_ready_o,
    output logic                      [        1:0] event_asks_o,
    output logic                                    pair_doubt_o,
    input  logic                                    contained_i,
    input  logic                      [SeqBits-1:0] cpl_posted_seq_i,
    input  logic                      [SeqBits-1:0] inbound_visible_seq_i,
    output logic                      [ CellBits:0] release_cells_o,
    output logic                                    rd_valid_o,
    output rd_beat_t                                rd_beat_o,
    input  logic                                    rd_ready_i,
    output logic                                    rd_urgent_o,
    output logic                                    cfg_retire_o,
    output logic                                    cfg_wr_done_valid_o,
    output cfg_wr_done_t                            cfg_wr_done_o,
    input  logic                                    cfg_wr_done_ready_i,
    output logic                                    crs_wait_valid_o,
    output logic                      [TagBits-1:0] crs_wait_tag_o,
    output logic                                    crs_reissue_o,
    output tcl_pkg::tcl_port_events_t               events_o,
    output logic                      [       12:0] free_cells_o
);

  tcl_cpl_reasm #(
      .Cfg(Cfg),
      .cpl_beat_t(cpl_beat_t),
      .tag_issue_t(tag_issue_t),
      .tag_event_t(tag_event_t),
      .tag_write_t(tag_write_t),
      .rd_beat_t(rd_beat_t),
      .cfg_wr_done_t(cfg_wr_done_t)
  ) u_unit (
      .*
  );

endmodule

