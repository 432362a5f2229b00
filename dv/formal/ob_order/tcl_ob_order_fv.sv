`include "tcl_typedef.svh"

// Formal wrapper of the outbound ordering queues for the lookup each entry makes

module tcl_ob_order_fv
  import tcl_pkg::*;
#(
    localparam tcl_cfg_t Cfg = tcl_cfg_make(1, 256, 32, 8, 4)
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic         [               15:0]                       port_id_i,
    input logic                                                     contained_i,
    input logic                                                     link_up_i,
    input logic         [   OrderSources-1:0][SourceWeightBits-1:0] weight_i,
    input logic         [CreditStallBits-1:0]                       credit_stall_cycles_i,
    input logic                                                     posted_valid_i,
    input logic                                                     posted_take_i,
    input logic                                                     np_valid_i,
    input tcl_tlp_hdr_t                                             np_hdr_i,
    input tcl_np_data_t                                             np_data_i,
    input logic         [                4:0]                       valid_i,
    input tcl_tlp_hdr_t [                4:0]                       hdr_i,
    input logic         [                4:0]                       sop_i,
    input logic         [                4:0]                       eop_i,
    input logic         [                4:0]                       seq_last_i,
    input logic         [   OrderSources-1:0]                       reserve_valid_i,
    input logic         [   OrderSources-1:0][       CplDwBits-1:0] reserve_dws_i,
    input logic         [   OrderSources-1:0][      CplTlpBits-1:0] reserve_tlps_i,
    input logic         [   OrderSources-1:0]                       unused_valid_i,
    input logic         [   OrderSources-1:0][       CplDwBits-1:0] unused_dws_i,
    input logic         [   OrderSources-1:0][      CplTlpBits-1:0] unused_tlps_i,
    input logic         [                2:0]                       tx_ok_i,
    input logic                                                     tx_ready_i
);

  typedef logic [Cfg.data_bits-1:0] data_t;
  `TCL_TYPEDEF_TLP_BEAT(tlp_beat_t, data_t)
  `TCL_TYPEDEF_POSTED_BEAT(posted_beat_t, tlp_beat_t)

  // Streams by index: host posted, peer posted, peer non-posted, inbound and peer completions.
  // Payloads carry no data, since no property reads it.
  localparam int unsigned HostPosted = 0;
  localparam int unsigned PeerPosted = 1;
  localparam int unsigned PeerNp = 2;
  localparam int unsigned IbCpl = 3;
  localparam int unsigned PeerCpl = 4;

  tlp_beat_t    [4:0] beat;
  posted_beat_t       host_posted;

  always_comb begin
    for (int unsigned stream = 0; stream < 5; stream++) begin
      beat[stream]     = '0;
      beat[stream].hdr = hdr_i[stream];
      beat[stream].sop = sop_i[stream];
      beat[stream].eop = eop_i[stream];
    end
    host_posted.tlp = beat[HostPosted];
    host_posted.seq_last = seq_last_i[HostPosted];
  end

  logic                                             credit_stall;
  logic                                             queues_empty;
  logic                                             posted_ready;
  logic                                             np_ready;
  logic          [OrderSources-1:0]                 cpl_ready;
  logic          [OrderSources-1:0]                 cpl_grant;
  logic                                             peer_posted_ready;
  logic                                             peer_np_ready;
  logic          [             2:0]                 need_valid;
  logic          [             2:0][ FcHdrBits-1:0] need_hdr;
  logic          [             2:0][FcDataBits-1:0] need_data;
  logic                                             consume_valid;
  tcl_fc_class_e                                    consume_class;
  logic          [  FcDataBits-1:0]                 consume_data;
  logic                                             tx_valid;
  tlp_beat_t                                        tx;

  tcl_ob_order #(
      .Cfg          (Cfg),
      .tlp_beat_t   (tlp_beat_t),
      .posted_beat_t(posted_beat_t)
  ) dut (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .port_id_i               (port_id_i),
      .contained_i             (contained_i),
      .link_up_i               (link_up_i),
      .weight_i                (weight_i),
      .credit_stall_cycles_i   (credit_stall_cycles_i),
      .credit_stall_o          (credit_stall),
      .queues_empty_o          (queues_empty),
      .posted_valid_i          (posted_valid_i),
      .posted_i                (host_posted),
      .posted_ready_o          (posted_ready),
      .posted_take_i           (posted_take_i),
      .np_valid_i              (np_valid_i),
      .np_hdr_i                (np_hdr_i),
      .np_data_i               (np_data_i),
      .np_ready_o              (np_ready),
      .ib_cpl_valid_i          (valid_i[IbCpl]),
      .ib_cpl_i                (beat[IbCpl]),
      .ib_cpl_ready_o          (cpl_ready[OrderHost]),
      .ib_cpl_reserve_valid_i  (reserve_valid_i[OrderHost]),
      .ib_cpl_reserve_dws_i    (reserve_dws_i[OrderHost]),
      .ib_cpl_reserve_tlps_i   (reserve_tlps_i[OrderHost]),
      .ib_cpl_grant_o          (cpl_grant[OrderHost]),
      .ib_cpl_unused_valid_i   (unused_valid_i[OrderHost]),
      .ib_cpl_unused_dws_i     (unused_dws_i[OrderHost]),
      .ib_cpl_unused_tlps_i    (unused_tlps_i[OrderHost]),
      .peer_posted_valid_i     (valid_i[PeerPosted]),
      .peer_posted_i           (beat[PeerPosted]),
      .peer_posted_ready_o     (peer_posted_ready),
      .peer_np_valid_i         (valid_i[PeerNp]),
      .peer_np_i               (beat[PeerNp]),
      .peer_np_ready_o         (peer_np_ready),
      .peer_cpl_valid_i        (valid_i[PeerCpl]),
      .peer_cpl_i              (beat[PeerCpl]),
      .peer_cpl_ready_o        (cpl_ready[OrderPeer]),
      .peer_cpl_reserve_valid_i(reserve_valid_i[OrderPeer]),
      .peer_cpl_reserve_dws_i  (reserve_dws_i[OrderPeer]),
      .peer_cpl_reserve_tlps_i (reserve_tlps_i[OrderPeer]),
      .peer_cpl_grant_o        (cpl_grant[OrderPeer]),
      .peer_cpl_unused_valid_i (unused_valid_i[OrderPeer]),
      .peer_cpl_unused_dws_i   (unused_dws_i[OrderPeer]),
      .peer_cpl_unused_tlps_i  (unused_tlps_i[OrderPeer]),
      .tx_need_valid_o         (need_valid),
      .tx_need_hdr_o           (need_hdr),
      .tx_need_data_o          (need_data),
      .tx_ok_i                 (tx_ok_i),
      .tx_consume_valid_o      (consume_valid),
      .tx_consume_class_o      (consume_class),
      .tx_consume_data_o       (consume_data),
      .tx_valid_o              (tx_valid),
      .tx_o                    (tx),
      .tx_ready_i              (tx_ready_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb if (!started_q) assume (!rst_ni);

  // Ordering table attributes, decoded through the header structs
  tcl_hdr_dw0_t [4:0] dw0;
  tcl_req_dw1_t       np_dw1;
  tcl_cpl_dw1_t [4:0] cpl_dw1;

  always_comb begin
    for (int unsigned stream = 0; stream < 5; stream++) begin
      dw0[stream] = hdr_i[stream][31:0];
      cpl_dw1[stream] = hdr_i[stream][63:32];
    end
    // The peer streams are looked up behind their input slices
    dw0[PeerNp] = dut.peer_np_in.hdr[31:0];
    dw0[PeerCpl] = dut.peer_cpl_in.hdr[31:0];
    cpl_dw1[PeerCpl] = dut.peer_cpl_in.hdr[63:32];
    np_dw1 = dut.peer_np_in.hdr[63:32];
  end

  // Barriers as recorded at push
  tcl_posted_count_t taken;
  tcl_posted_count_t retired;
  tcl_posted_count_t peer_np_barrier;

  assign taken = dut.posted_seq;
  assign retired = dut.posted_sent_seq;
  assign peer_np_barrier = dut.u_peer_np_queue.push_barrier_i;

  // A peer request passes posted TLPs only with IDO, and then looks up its Requester ID
  peer_np_lookup_from_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dut.lookup_ido[0] == dw0[PeerNp].ido && !dut.lookup_free[0] &&
      dut.lookup_id[0] == np_dw1.requester_id);

  peer_np_plain_waits_for_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dw0[PeerNp].ido || peer_np_barrier == taken);

  // A completion passes posted TLPs with RO, or with IDO by its Completer ID
  for (genvar source = 0; source < OrderSources; source++) begin : gen_cpl
    localparam int unsigned Stream = source == OrderHost ? IbCpl : PeerCpl;
    localparam int unsigned Lookup = source == OrderHost ? 1 : 2;

    tcl_posted_count_t barrier;

    assign barrier = dut.gen_cpl[source].u_queue.push_barrier_i;

    cpl_lookup_from_header :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dut.lookup_ido[Lookup] == dw0[Stream].ido && dut.lookup_free[Lookup] == dw0[Stream].ro &&
        dut.lookup_id[Lookup] == cpl_dw1[Stream].completer_id);

    cpl_relaxed_takes_retired :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !dw0[Stream].ro || barrier == retired);

    cpl_plain_waits_for_all :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dw0[Stream].ro || dw0[Stream].ido || barrier == taken);
  end

endmodule
