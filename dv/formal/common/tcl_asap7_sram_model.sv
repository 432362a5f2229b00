// Formal stand-in for the behavioural core of the ASAP7 fakeram7 single-port models
//
// The simulation model makes rd_out unknown after a write cycle and after a cycle without the
// macro enabled, and this one gives a free value there instead.
module tcl_asap7_sram_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 32,
    parameter int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [    Bits-1:0] wd_in,
    output logic [    Bits-1:0] rd_out
);

  logic [Bits-1:0] mem       [Words];
  logic [Bits-1:0] read_q;
  logic            unknown_q;

  (* anyseq *)logic [Bits-1:0] any;

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
  end

  always_ff @(posedge clk) begin
    read_q <= mem[addr_in];
    unknown_q <= !ce_in || we_in;
  end

  assign rd_out = unknown_q ? any : read_q;

endmodule
