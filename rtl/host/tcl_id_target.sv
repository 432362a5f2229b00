// Per-ID target table of the host read and write paths
//
// Every AXI ID keeps a count of requests in flight and the target they went to. A request may
// go only when its ID has nothing in flight or everything in flight sits at the same target,
// which keeps AXI per-ID order because each target answers one ID in order. Requests count up
// when they are committed to a target and down at their RLAST or B on the host side.
module tcl_id_target
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter int unsigned Targets = Cfg.ports + 1,
    parameter int unsigned Checks = 1,
    parameter bit ExtraTake = 1'b0,
    localparam int unsigned IdBits = Cfg.axi_id_bits,
    localparam int unsigned TargetBits = $clog2(Targets)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups for requests waiting to go
    input  logic [Checks-1:0][    IdBits-1:0] check_id_i,
    input  logic [Checks-1:0][TargetBits-1:0] check_target_i,
    output logic [Checks-1:0]                 allow_o,

    // Request handed to its target
    input logic                  take_i,
    input logic [    IdBits-1:0] take_id_i,
    input logic [TargetBits-1:0] take_target_i,

    // Second request in the same cycle, of another ID
    input logic                  extra_take_i,
    input logic [    IdBits-1:0] extra_id_i,
    input logic [TargetBits-1:0] extra_target_i,

    // RLAST or B accepted by the host
    input logic              done_i,
    input logic [IdBits-1:0] done_id_i
);

  // IDs that share their low LookBits are tracked as one ID. That can hold a read back longer
  // than needed but never lets one through early, and it caps the table at 256 entries.
  localparam int unsigned MaxLookBits = 8;
  localparam int unsigned LookBits = IdBits > MaxLookBits ? MaxLookBits : IdBits;
  localparam int unsigned Entries = 2 ** LookBits;
  localparam int unsigned CountBits = tcl_tag_bits(Cfg) + 1;
  localparam logic [CountBits-1:0] CountMax = '1;

  typedef logic [LookBits-1:0] look_t;

  logic  [Entries-1:0][ CountBits-1:0] count_q;
  logic  [Entries-1:0][TargetBits-1:0] target_q;

  look_t                               take_entry;
  look_t                               extra_entry;
  look_t                               done_entry;
  logic                                extra_take;

  assign extra_take  = ExtraTake && extra_take_i;
  assign take_entry  = look_t'(take_id_i);
  assign extra_entry = look_t'(extra_id_i);
  assign done_entry  = look_t'(done_id_i);

  if (IdBits > LookBits) begin : gen_unused_id
    logic unused_id;
    assign unused_id = ^{
      check_id_i,
      take_id_i[IdBits-1:LookBits],
      extra_id_i[IdBits-1:LookBits],
      done_id_i[IdBits-1:LookBits]
    };
  end

  for (genvar check = 0; check < Checks; check++) begin : gen_check
    look_t check_entry;
    assign check_entry = look_t'(check_id_i[check]);
    assign allow_o[check] = count_q[check_entry] == '0
        || (target_q[check_entry] == check_target_i[check] && count_q[check_entry] != CountMax);
  end

  // Counts and targets
  // At most three entries change per cycle, so two incrementers and one decrementer serve the
  // whole table. A take and an RLAST of one ID in one cycle cancel.
  logic                 same_entry;
  logic                 extra_same_entry;
  logic [CountBits-1:0] take_count;
  logic [CountBits-1:0] extra_count;
  logic [CountBits-1:0] done_count;

  assign same_entry = take_i && done_i && take_entry == done_entry;
  assign extra_same_entry = extra_take && done_i && extra_entry == done_entry;
  assign take_count = count_q[take_entry] + 1'b1;
  assign extra_count = count_q[extra_entry] + 1'b1;
  assign done_count = count_q[done_entry] - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      target_q <= '0;
    end else begin
      if (take_i && !same_entry) begin
        count_q[take_entry] <= take_count;
      end
      if (extra_take && !extra_same_entry) begin
        count_q[extra_entry] <= extra_count;
      end
      if (done_i && !same_entry && !extra_same_entry) begin
        count_q[done_entry] <= done_count;
      end
      if (take_i) begin
        target_q[take_entry] <= take_target_i;
      end
      if (extra_take) begin
        target_q[extra_entry] <= extra_target_i;
      end
    end
  end

`ifndef SYNTHESIS
  // Per-ID target rule
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> count_q[take_entry] == '0
      || (target_q[take_entry] == take_target_i && count_q[take_entry] != CountMax))
  else $error("request sent to a second target of its ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      extra_take |-> count_q[extra_entry] == '0
      || (target_q[extra_entry] == extra_target_i && count_q[extra_entry] != CountMax))
  else $error("second request sent to a second target of its ID");

  // The two takes of one cycle update separate counts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && extra_take |-> take_entry != extra_entry)
  else $error("two requests of one ID taken in one cycle");

  // One RLAST or B per request in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> count_q[done_entry] != '0)
  else $error("response for an ID with nothing in flight");
`endif

endmodule
