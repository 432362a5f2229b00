// Formal stand-in for the behavioural core of the ASAP7 fakeregfile 1R1W models
//
// Yosys does not read the unknown-value checks of the simulation model, so this one gives a free
// value wherever that model gives X: after a cycle without a read, and on bits read and written
// in one cycle.
module tcl_asap7_regfile_model #(
    parameter int unsigned Words = 128,
    parameter int unsigned Bits = 64,
    parameter int unsigned AddrBits = $clog2(Words)
) (
    input  logic                rclk,
    input  logic                wclk,
    input  logic                ren_in,
    input  logic [AddrBits-1:0] raddr_in,
    output logic [    Bits-1:0] rdata_out,
    input  logic                wen_in,
    input  logic [AddrBits-1:0] waddr_in,
    input  logic [    Bits-1:0] wdata_in,
    input  logic [    Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[Words];
  logic [Bits-1:0] read_q;
  logic [Bits-1:0] unknown_q;

  (* anyseq *) logic [Bits-1:0] any;

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    read_q <= mem[raddr_in];
    if (!ren_in) unknown_q <= '1;
    else if (wen_in && waddr_in == raddr_in) unknown_q <= wmask_in;
    else unknown_q <= '0;
  end

  assign rdata_out = (read_q & ~unknown_q) | (any & unknown_q);

endmodule
