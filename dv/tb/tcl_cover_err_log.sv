// Cover points of the port error block: every kind logged and masked, and every severity
module tcl_cover_err_log (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [  tcl_pkg::ErrKinds-1:0] any,
    input logic [  tcl_pkg::ErrKinds-1:0] mask,
    input logic [2*tcl_pkg::ErrKinds-1:0] severity
);

  // Covers are written out per kind, because Verilator merges the covers of a generate loop
  logic [tcl_pkg::ErrKinds-1:0] logged;
  logic [tcl_pkg::ErrKinds-1:0] masked;
  logic [                  3:0] level;

  assign logged = any & ~mask;
  assign masked = any & mask;

  always_comb begin
    level = '0;
    for (int unsigned kind = 0; kind < tcl_pkg::ErrKinds; kind++) begin
      if (logged[kind]) level[severity[2*kind+:2]] = 1'b1;
    end
  end

  malformed_tlp_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_MALFORMED_TLP]);

  malformed_tlp_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_MALFORMED_TLP]);

  unexpected_cpl_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_UNEXPECTED_CPL]);

  unexpected_cpl_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_UNEXPECTED_CPL]);

  poisoned_cpl_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_POISONED_CPL]);

  poisoned_cpl_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_POISONED_CPL]);

  poisoned_req_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_POISONED_REQ]);

  poisoned_req_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_POISONED_REQ]);

  ur_cpl_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_UR_CPL]);

  ur_cpl_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_UR_CPL]);

  ca_cpl_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_CA_CPL]);

  ca_cpl_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_CA_CPL]);

  crs_cpl_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_CRS_CPL]);

  crs_cpl_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_CRS_CPL]);

  timeout_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_TIMEOUT]);

  timeout_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_TIMEOUT]);

  cpl_mismatch_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_CPL_MISMATCH]);

  cpl_mismatch_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_CPL_MISMATCH]);

  rx_overflow_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_RX_OVERFLOW]);

  rx_overflow_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_RX_OVERFLOW]);

  credit_stall_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_CREDIT_STALL]);

  credit_stall_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_CREDIT_STALL]);

  dma_axi_error_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_DMA_AXI_ERROR]);

  dma_axi_error_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_DMA_AXI_ERROR]);

  link_down_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_LINK_DOWN]);

  link_down_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_LINK_DOWN]);

  unsupported_req_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_UNSUPPORTED_REQ]);

  unsupported_req_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_UNSUPPORTED_REQ]);

  msg_err_cor_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_MSG_ERR_COR]);

  msg_err_cor_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_MSG_ERR_COR]);

  msg_err_nonfatal_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_MSG_ERR_NONFATAL]);

  msg_err_nonfatal_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_MSG_ERR_NONFATAL]);

  msg_err_fatal_logged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[tcl_pkg::ERR_MSG_ERR_FATAL]);

  msg_err_fatal_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) masked[tcl_pkg::ERR_MSG_ERR_FATAL]);

  logged_correctable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) level[0]);

  logged_nonfatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) level[1]);

  logged_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) level[2]);

endmodule

bind tcl_err_log tcl_cover_err_log u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .any     (any),
    .mask    (mask_q),
    .severity(severity_q)
);
