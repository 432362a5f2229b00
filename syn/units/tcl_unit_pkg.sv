`include "tcl_typedef.svh"

// Struct types of one build, for the unit layout tops
package tcl_unit_pkg;

  virtual class tcl_unit_types #(
      parameter tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::TclCfgDefault
  );
    typedef logic [Cfg.axi_id_bits-1:0] id_t;
    typedef logic [Cfg.data_bits-1:0] data_t;
    typedef logic [Cfg.data_bits/8-1:0] strb_t;
    typedef logic [tcl_pkg::tcl_tag_bits(Cfg)-1:0] tag_t;

    // Host side and DMA
    `TCL_TYPEDEF_RD_REQ(rd_req_t, id_t)
    `TCL_TYPEDEF_RD_BEAT(rd_beat_t, id_t, data_t)
    `TCL_TYPEDEF_WR_REQ(wr_req_t, id_t)
    `TCL_TYPEDEF_WR_DATA(wr_data_t, data_t, strb_t)
    `TCL_TYPEDEF_WR_RESP(wr_resp_t, id_t)
    `TCL_TYPEDEF_DMA_AX(dma_ax_t)
    `TCL_TYPEDEF_AXI_W(dma_w_t, data_t, strb_t)
    `TCL_TYPEDEF_DMA_R(dma_r_t, data_t)

    // Inside a port
    `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)
    `TCL_TYPEDEF_TAG_ISSUE(tag_issue_t, tag_t, id_t)
    `TCL_TYPEDEF_CPL_BEAT(cpl_beat_t, data_t)
    `TCL_TYPEDEF_TAG_EVENT(tag_event_t, tag_t)
    `TCL_TYPEDEF_TAG_WRITE(tag_write_t, tag_t)
    `TCL_TYPEDEF_CFG_WR(cfg_wr_t, id_t)
    `TCL_TYPEDEF_CFG_WR_DONE(cfg_wr_done_t, id_t)
    `TCL_TYPEDEF_POSTED_BEAT(posted_beat_t, tlp_beat_t)
  endclass

endpackage
