// Ghost copy of one entry on its way through an in-order queue
module tcl_fv_tracked_entry #(
    parameter int unsigned CountBits = 4,
    parameter type entry_t = logic
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  entry_t                 entry_i,
    input  logic                   pop_i,
    output logic   [CountBits-1:0] track_o,
    output logic   [CountBits-1:0] push_count_o,
    output logic   [CountBits-1:0] pop_count_o,
    output logic                   tracked_o,
    output entry_t                 entry_o,
    output logic                   tracked_pop_o
);

  // The tracked entry is the one pushed when the push count equals an arbitrary constant. The
  // constant is a register that keeps its unknown start value, because read_slang leaves an
  // anyconst attribute on a wire without effect.
  logic   [CountBits-1:0] track_q;
  logic   [CountBits-1:0] push_count_q;
  logic   [CountBits-1:0] pop_count_q;
  logic                   tracked_q;
  entry_t                 entry_q;

  always_ff @(posedge clk_i) track_q <= track_q;

  assign tracked_pop_o = pop_i && tracked_q && pop_count_q == track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_count_q <= '0;
      pop_count_q <= '0;
      tracked_q <= 1'b0;
      entry_q <= '0;
    end else begin
      if (push_i) push_count_q <= push_count_q + CountBits'(1);
      if (pop_i) pop_count_q <= pop_count_q + CountBits'(1);
      if (push_i && push_count_q == track_q) begin
        tracked_q <= 1'b1;
        entry_q   <= entry_i;
      end else if (tracked_pop_o) begin
        tracked_q <= 1'b0;
      end
    end
  end

  assign track_o = track_q;
  assign push_count_o = push_count_q;
  assign pop_count_o = pop_count_q;
  assign tracked_o = tracked_q;
  assign entry_o = entry_q;

endmodule
