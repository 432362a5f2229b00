// Outbound non-posted queue of the host
//
// NP headers and the CfgWr data DW wait here in issue order. Each entry keeps the posted counts
// current at its push, and the head is offered to the transmit side only once every source has
// retired that many posted TLPs, so a read never passes an earlier write. The head leaves as a
// one-beat TLP, with the data DW in lane 0 when the header has data.

module tcl_np_queue
  import tcl_pkg::*;
#(
    // Taken for a uniform unit interface; nothing here depends on the build sizes
    /* verilator lint_off UNUSEDPARAM */
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    /* verilator lint_on UNUSEDPARAM */
    parameter type tlp_beat_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic contained_i,

    input  logic         np_valid_i,
    input  tcl_tlp_hdr_t np_hdr_i,
    input  tcl_np_data_t np_data_i,
    output logic         np_ready_o,

    input tcl_posted_count_t posted_seq_i,
    input tcl_posted_count_t posted_sent_seq_i,

    output logic      head_valid_o,
    output tlp_beat_t head_o,
    input  logic      head_ready_i,

    output logic empty_o
);

  localparam int unsigned Depth = 16;

  typedef struct packed {
    tcl_tlp_hdr_t hdr;
    tcl_np_data_t data;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic   head_sop;
  logic   pop;

  assign push_entry.hdr  = np_hdr_i;
  assign push_entry.data = np_data_i;

  // Occupancy is not needed beyond the empty flag
  /* verilator lint_off PINCONNECTEMPTY */
  tcl_order_queue #(
      .entry_t(entry_t),
      .Depth  (Depth)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .contained_i   (contained_i),
      .push_valid_i  (np_valid_i),
      .push_entry_i  (push_entry),
      .push_sop_i    (1'b1),
      .push_barrier_i(posted_seq_i),
      .push_ready_o  (np_ready_o),
      .retired_i     (posted_sent_seq_i),
      .head_valid_o  (head_valid_o),
      .head_entry_o  (head),
      .head_sop_o    (head_sop),
      .head_ready_i  (head_ready_i),
      .pop_o         (pop),
      .count_o       (),
      .empty_o       (empty_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // One-beat TLP; Fmt bit 1 (header bit 30) says the request carries its data DW
  always_comb begin
    head_o = '0;
    head_o.hdr = head.hdr;
    head_o.data[31:0] = head.data;
    head_o.sop = 1'b1;
    head_o.eop = 1'b1;
    head_o.dw_count = head.hdr[30] ? DwCountBits'(1) : '0;
  end

  logic unused_queue;
  assign unused_queue = ^{head_sop, pop};

`ifndef SYNTHESIS
  if ($bits(tlp_beat_t) < HeaderBits) begin : gen_bad_beat
    $error("tcl_np_queue: tlp_beat_t too narrow");
  end

  // The read engine pushes only into a free slot
  push_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_valid_i |-> np_ready_o);

  for (genvar source = 0; source < OrderSources; source++) begin : gen_sent_checks
    logic [OrderSeqBits-1:0] unsent;

    assign unsent = posted_seq_i[source] - posted_sent_seq_i[source];

    sent_never_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !unsent[OrderSeqBits-1]);
  end
`endif

endmodule
