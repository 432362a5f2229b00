// Payload realigner of the reassembly engine. Each beat is rotated up by its
// packet's DW offset in the cell row and registered, and the row written to a
// cell takes the lanes below the offset from the previous beat (the carry).
// A configuration DW is copied to every lane instead, so it shows on whatever
// lane the request's address selects. The lanes of a last beat that spill past
// its row are the rotated beat itself.
module tcl_cpl_align #(
    parameter int unsigned DataBits = 512,
    localparam int unsigned Lanes = DataBits / 32,
    localparam int unsigned LaneBits = $clog2(Lanes)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  logic [DataBits-1:0] in_data_i,
    input  logic [LaneBits-1:0] in_shift_i,
    input  logic                in_broadcast_i,
    input  logic                row_take_i,
    output logic [DataBits-1:0] row_o,
    output logic [DataBits-1:0] spill_o
);

  logic [Lanes-1:0][31:0] in_lanes;
  logic [Lanes-1:0][31:0] rotated;
  logic [Lanes-1:0][31:0] rotated_q;
  logic [Lanes-1:0][31:0] carry_q;
  logic [LaneBits-1:0] shift_q;
  logic [Lanes-1:0][31:0] row;

  assign in_lanes = in_data_i;

  // Rotate up by the shift, or broadcast lane 0
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (in_broadcast_i) begin
        rotated[lane] = in_lanes[0];
      end else begin
        rotated[lane] = in_lanes[LaneBits'(lane-32'(in_shift_i))];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
    end else if (in_valid_i) begin
      shift_q <= in_shift_i;
    end
  end

  // Data registers need no reset
  always_ff @(posedge clk_i) begin
    if (in_valid_i) rotated_q <= rotated;
    if (row_take_i) carry_q <= rotated_q;
  end

  // Merge with the carry
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      row[lane] = LaneBits'(lane) < shift_q ? carry_q[lane] : rotated_q[lane];
    end
  end

  assign row_o   = row;
  assign spill_o = rotated_q;

`ifndef SYNTHESIS
  shift_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(in_shift_i));
`endif

endmodule
