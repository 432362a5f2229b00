// Cover points of the reassembly engine's order, cells and R output
module tcl_cover_cpl_reasm #(
    parameter int unsigned Tags = 256,
    parameter int unsigned TagBits = 8,
    parameter int unsigned IdBits = 8
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  issue_valid_i,
    input logic                    [TagBits-1:0] issue_tag,
    input logic                    [ IdBits-1:0] issue_id,
    input logic                                  issue_write,
    input tcl_pkg::tcl_tag_state_e [   Tags-1:0] tag_state_i,
    input logic                    [   Tags-1:0] at_head,
    input logic                                  rd_valid_o,
    input logic                                  rd_ready_i,
    input logic                    [ IdBits-1:0] rd_id,
    input logic                                  commit_valid,
    input logic                    [TagBits-1:0] commit_tag,
    input logic                                  promote,
    input logic                    [TagBits-1:0] promote_tag,
    input logic                                  read_yield,
    input logic                                  fifo_pop
);

  // AXI ID of every tag, kept from its issue
  logic [Tags-1:0][IdBits-1:0] tag_id_q;
  logic [Tags-1:0]             tag_write_q;
  logic                        blocked_other_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_id_q    <= '0;
      tag_write_q <= '0;
    end else if (issue_valid_i) begin
      tag_id_q[issue_tag]    <= issue_id;
      tag_write_q[issue_tag] <= issue_write;
    end
  end

  always_comb begin
    blocked_other_id = 1'b0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (at_head[tag] && !tag_write_q[tag] && tag_state_i[tag] == tcl_pkg::TAG_WAITING &&
          tag_id_q[tag] != rd_id) begin
        blocked_other_id = 1'b1;
      end
    end
  end

  r_passes_blocked_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && rd_ready_i && blocked_other_id);

  r_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o && !rd_ready_i);

  commit_meets_promotion :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid && promote && commit_tag == promote_tag);

  read_yields_to_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_yield);

  free_fifo_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop);

endmodule

bind tcl_cpl_reasm tcl_cover_cpl_reasm #(
    .Tags   (Tags),
    .TagBits(TagBits),
    .IdBits (Cfg.axi_id_bits)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .issue_valid_i(issue_valid_i),
    .issue_tag    (issue_i.tag),
    .issue_id     (issue_i.id),
    .issue_write  (issue_i.write),
    .tag_state_i  (tag_state_i),
    .at_head      (u_order.at_head_q),
    .rd_valid_o   (rd_valid_o),
    .rd_ready_i   (rd_ready_i),
    .rd_id        (rd_beat_o.id),
    .commit_valid (u_order.commit_valid_i),
    .commit_tag   (u_order.commit_tag_i),
    .promote      (u_order.promote),
    .promote_tag  (u_order.promote_tag),
    .read_yield   (u_alloc.read_yield_o),
    .fifo_pop     (|u_alloc.fifo_pop)
);
