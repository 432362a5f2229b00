// Cover points of the read engine's issue stage
module tcl_cover_ob_read (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       fire,
    input logic [7:0] hdr_fmt_kind,
    input logic       cfg_waits,
    input logic       tags_out,
    input logic       admission_held,
    input logic [9:0] tag
);

  mrd32_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && hdr_fmt_kind == 8'b000_00000);

  mrd64_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && hdr_fmt_kind == 8'b001_00000);

  config_read_waits_behind_another :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_waits);

  tag_pool_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tags_out);

  admission_holds_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) admission_held);

  ten_bit_tag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fire && tag > 10'd255);

endmodule

bind tcl_ob_read tcl_cover_ob_read u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fire          (fire),
    .hdr_fmt_kind  (hdr_q[31:24]),
    .cfg_waits     (issue_valid_q && issue_is_cfg && cfg_pending_q),
    .tags_out      (issue_valid_q && !free_valid_i),
    .admission_held(issue_valid_q && free_valid_i && !reserve_grant_i),
    .tag           (tag_wide)
);
