// Cover points of containment in one root port: each trigger with each kind of request
// outstanding
module tcl_cover_port #(
    parameter int unsigned Tags = 256
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                enter,
    input logic                                software,
    input logic                                link_down,
    input logic                                credit_stall,
    input logic                                fatal_message,
    input logic                                fatal_error,
    input tcl_pkg::tcl_tag_state_e [Tags-1:0] tag_state,
    input logic                                write_idle,
    input logic                                dma_busy,
    input logic                                cfg_write_waiting,
    input logic                                cfg_write_fire,
    input logic                                cfg_retire
);

  localparam int unsigned Causes = 5;
  localparam int unsigned CountBits = $clog2(Tags + 1);

  logic [Causes-1:0] cause_q;
  logic              cfg_write_out_q;
  logic [CountBits-1:0] busy_tags;
  logic              reads;
  logic              writes;
  logic              cfg_writes;
  logic              dma;

  // The error block registers its trigger, so the cause is taken one cycle earlier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
      cfg_write_out_q <= 1'b0;
    end else begin
      cause_q <= {software, link_down, credit_stall, fatal_message, fatal_error};
      if (cfg_write_fire) cfg_write_out_q <= 1'b1;
      else if (cfg_retire) cfg_write_out_q <= 1'b0;
    end
  end

  always_comb begin
    busy_tags = '0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      busy_tags += CountBits'(tag_state[tag] != tcl_pkg::TAG_FREE &&
                              tag_state[tag] != tcl_pkg::TAG_QUARANTINED);
    end
  end

  assign cfg_writes = cfg_write_out_q || cfg_write_waiting;
  assign reads = busy_tags > CountBits'(cfg_write_out_q);
  assign writes = !write_idle;
  assign dma = dma_busy;

  // Software trigger
  software_with_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[4] && reads);

  software_with_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[4] && writes);

  software_with_cfg_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[4] && cfg_writes);

  software_with_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[4] && dma);

  // Link down
  link_down_with_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[3] && reads);

  link_down_with_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[3] && writes);

  link_down_with_cfg_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[3] && cfg_writes);

  link_down_with_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[3] && dma);

  // Credit stall
  credit_stall_with_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[2] && reads);

  credit_stall_with_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[2] && writes);

  credit_stall_with_cfg_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[2] && cfg_writes);

  credit_stall_with_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[2] && dma);

  // ERR_FATAL message
  err_fatal_with_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[1] && reads);

  err_fatal_with_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[1] && writes);

  err_fatal_with_cfg_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[1] && cfg_writes);

  err_fatal_with_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[1] && dma);

  // Any other kind of fatal severity
  fatal_error_with_reads :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[0] && reads);

  fatal_error_with_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[0] && writes);

  fatal_error_with_cfg_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[0] && cfg_writes);

  fatal_error_with_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni) enter && cause_q[0] && dma);

endmodule

bind tcl_port tcl_cover_port #(
    .Tags(Cfg.tags)
) u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enter            (u_contain.enter),
    .software         (u_err_log.write && u_err_log.reg_req_i.offset == 8'h30 &&
                       u_err_log.wdata[0]),
    .link_down        (u_err_log.unmasked[tcl_pkg::ERR_LINK_DOWN] &&
                       u_err_log.contain_kinds[tcl_pkg::ERR_LINK_DOWN]),
    .credit_stall     (u_err_log.unmasked[tcl_pkg::ERR_CREDIT_STALL] &&
                       u_err_log.contain_kinds[tcl_pkg::ERR_CREDIT_STALL]),
    .fatal_message    (u_err_log.unmasked[tcl_pkg::ERR_MSG_ERR_FATAL] &&
                       u_err_log.contain_kinds[tcl_pkg::ERR_MSG_ERR_FATAL]),
    .fatal_error      (|(u_err_log.unmasked & u_err_log.contain_kinds &
                         ~((tcl_pkg::ErrKinds)'(1) << tcl_pkg::ERR_LINK_DOWN) &
                         ~((tcl_pkg::ErrKinds)'(1) << tcl_pkg::ERR_CREDIT_STALL) &
                         ~((tcl_pkg::ErrKinds)'(1) << tcl_pkg::ERR_MSG_ERR_FATAL))),
    .tag_state        (tag_state),
    .write_idle       (write_idle),
    .dma_busy         (dma_busy_i),
    .cfg_write_waiting(u_ob_read.write_valid_q),
    .cfg_write_fire   (u_ob_read.write_fire),
    .cfg_retire       (u_ob_read.cfg_retire_i)
);
