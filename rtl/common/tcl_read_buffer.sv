// Two-entry output buffer behind a RAM read of one cycle latency. It starts a read whenever
// the RAM holds a word and a slot is free or being freed, so pops run at one per cycle, and the
// head always comes from a register.
module tcl_read_buffer #(
    parameter type T = logic
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  logic       available_i,
    output logic       fetch_o,
    input  T           rdata_i,
    output logic       valid_o,
    output T           data_o,
    input  logic       pop_i,
    output logic [1:0] buffered_o
);

  logic [1:0] buffered;
  logic       pending_q;
  logic       head_valid_q;
  logic       tail_valid_q;
  T           head_q;
  T           tail_q;

  // Words held or on their way from the RAM
  assign buffered = 2'(head_valid_q) + 2'(tail_valid_q) + 2'(pending_q);
  assign buffered_o = buffered;
  assign fetch_o = available_i && (buffered < 2'd2 || (buffered == 2'd2 && pop_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else if (clear_i) begin
      pending_q    <= 1'b0;
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      pending_q <= fetch_o;
      if (pop_i) begin
        head_valid_q <= tail_valid_q || pending_q;
        tail_valid_q <= tail_valid_q && pending_q;
      end else if (pending_q) begin
        head_valid_q <= 1'b1;
        tail_valid_q <= head_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      head_q <= tail_valid_q ? tail_q : rdata_i;
      if (tail_valid_q && pending_q) tail_q <= rdata_i;
    end else if (pending_q) begin
      if (head_valid_q) tail_q <= rdata_i;
      else head_q <= rdata_i;
    end
  end

  assign valid_o = head_valid_q;
  assign data_o  = head_q;

`ifndef SYNTHESIS
  pop_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q);

  never_three :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffered <= 2'd2);

  head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !pop_i && !clear_i |=> valid_o && $stable(
      data_o
  ));
`endif

endmodule
