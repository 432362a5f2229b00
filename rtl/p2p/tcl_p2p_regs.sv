// Peer-to-peer register block: pair enables and egress weights
module tcl_p2p_regs
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type reg_req_t = tcl_reg_req_t,
    parameter type reg_resp_t = tcl_reg_resp_t,
    localparam int unsigned Ports = Cfg.ports
) (
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t  reg_req_i,
    output reg_resp_t reg_resp_o,

    output logic [Ports-1:0][Ports-1:0]                       enable_o,
    output logic [Ports-1:0][Ports-1:0][SourceWeightBits-1:0] weight_o
);

  localparam logic [7:0] OffsetEnable = 8'h00;
  localparam logic [7:0] OffsetWeight = 8'h20;
  localparam int unsigned WordsBits = MaxPortBits;
  localparam logic [SourceWeightBits-1:0] WeightReset = SourceWeightBits'(1);

  logic      [ApbDataBits-1:0] strobe_mask;
  logic      [ApbDataBits-1:0] wdata;
  logic      [  WordsBits-1:0] index;
  logic                        enable_hit;
  logic                        weight_hit;
  logic                        write;
  reg_resp_t                   answer;

  always_comb begin
    for (int unsigned lane = 0; lane < ApbDataBits / 8; lane++) begin
      strobe_mask[8*lane+:8] = {8{reg_req_i.strb[lane]}};
    end
  end

  // Decode: one enable word per source and one weight word per egress
  assign index = reg_req_i.offset[2+:WordsBits];
  assign enable_hit = reg_req_i.offset[7:5] == OffsetEnable[7:5] && reg_req_i.offset[1:0] == '0 &&
      32'(index) < Ports;
  assign weight_hit = reg_req_i.offset[7:5] == OffsetWeight[7:5] && reg_req_i.offset[1:0] == '0 &&
      32'(index) < Ports;
  assign write = reg_req_i.valid && reg_req_i.write;
  assign wdata = reg_req_i.wdata & strobe_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_o <= '0;
      for (int unsigned egress = 0; egress < Ports; egress++) begin
        for (int unsigned source = 0; source < Ports; source++) begin
          weight_o[egress][source] <= WeightReset;
        end
      end
    end else if (write) begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (enable_hit && 32'(index) == port) begin
          for (int unsigned target = 0; target < Ports; target++) begin
            if (strobe_mask[target]) begin
              enable_o[port][target] <= wdata[target] && target != port;
            end
          end
        end
        if (weight_hit && 32'(index) == port) begin
          for (int unsigned source = 0; source < Ports; source++) begin
            if (strobe_mask[SourceWeightBits*source]) begin
              weight_o[port][source] <= wdata[SourceWeightBits*source+:SourceWeightBits];
            end
          end
        end
      end
    end
  end

  // Read word
  // The answer is registered in every cycle, valid or not, so it comes out in the cycle after
  // the request from a flop. The register block takes it in the access phase, which follows
  // the setup phase that carried the offset.
  always_comb begin
    answer = '0;
    answer.error = !enable_hit && !weight_hit;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (enable_hit && 32'(index) == port) begin
        answer.rdata = ApbDataBits'(enable_o[port]);
      end
      if (weight_hit && 32'(index) == port) begin
        answer.rdata = ApbDataBits'(weight_o[port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_resp_o <= '0;
    end else begin
      reg_resp_o <= answer;
    end
  end

`ifndef SYNTHESIS
  function automatic logic [Ports-1:0][Ports-1:0] diagonal();
    logic [Ports-1:0][Ports-1:0] value;
    value = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      value[port][port] = 1'b1;
    end
    return value;
  endfunction

  never_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enable_o & diagonal()) == '0);
`endif

endmodule
