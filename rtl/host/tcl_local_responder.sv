// Local error answers for host reads that reach no port
//
// Each accepted read is answered with len+1 beats carrying the decoded response, RLAST on the
// last beat. Decode errors carry zero data with DECERR or SLVERR, and reads to a contained port
// carry all-ones data with SLVERR or OKAY. The whole burst is one tag for the R merge. A new
// read is taken in the cycle the last beat leaves, so answers run back to back.
module tcl_local_responder
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type rd_beat_t = logic,
    localparam int unsigned IdBits = Cfg.axi_id_bits
) (
    input logic clk_i,
    input logic rst_ni,

    // Read to answer
    input  logic              req_valid_i,
    input  logic [IdBits-1:0] req_id_i,
    input  logic [       7:0] req_len_i,
    input  logic [       1:0] req_resp_i,
    input  logic              req_ones_i,
    output logic              req_ready_o,

    // R beats toward the merge
    output logic     rd_valid_o,
    output rd_beat_t rd_beat_o,
    input  logic     rd_ready_i
);

  logic              busy_q;
  logic [IdBits-1:0] id_q;
  logic [       1:0] resp_q;
  logic              ones_q;
  logic [       7:0] remain_q;
  logic              last;
  logic              send;
  logic              take;

  assign last = remain_q == '0;
  assign send = busy_q && rd_ready_i;
  assign req_ready_o = !busy_q || (send && last);
  assign take = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      id_q     <= '0;
      resp_q   <= '0;
      ones_q   <= 1'b0;
      remain_q <= '0;
    end else if (take) begin
      busy_q   <= 1'b1;
      id_q     <= req_id_i;
      resp_q   <= req_resp_i;
      ones_q   <= req_ones_i;
      remain_q <= req_len_i;
    end else if (send) begin
      busy_q   <= !last;
      remain_q <= remain_q - 1'b1;
    end
  end

  always_comb begin
    rd_beat_o = '0;
    rd_beat_o.id = id_q;
    rd_beat_o.data = ones_q ? '1 : '0;
    rd_beat_o.resp = resp_q;
    rd_beat_o.last = last;
    rd_beat_o.tag_end = last;
  end

  assign rd_valid_o = busy_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_id_i
  ) && $stable(
      req_len_i
  ) && $stable(
      req_resp_i
  ) && $stable(
      req_ones_i
  ))
  else $error("local request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_beat_o
  ))
  else $error("local R beat changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && !req_ones_i |-> req_resp_i == AxiRespDecerr || req_resp_i == AxiRespSlverr)
  else $error("local decode answer without an error response");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && req_ones_i |-> req_resp_i == AxiRespOkay || req_resp_i == AxiRespSlverr)
  else $error("local containment answer with a decode response");
`endif

endmodule
