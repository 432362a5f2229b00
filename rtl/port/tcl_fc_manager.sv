// Flow-control credit manager
//
// Transmit side: per class we keep the partner's header and data credit limits and what we have
// consumed, and answer each class head's need one cycle later with the modular PCIe test. The
// answer for the cycle after a consume, or while no head waits, is whether one more TLP of the
// largest payload would still fit, so a class can send back to back. Receive side: we count the
// P and NP credits that unreleased TLPs hold, whichever link they came on, and advertise the
// rest to the next link, but never less than the PCIe minimum, fixed from the cycle the link
// comes up. The minimum comes out of the inbound queues' spare room, and the link is held down
// only once the held credits leave less than the minimum there. Every release while the link
// is up is reported, and a TLP beyond the fixed advertisement and those reports is an overflow.

module tcl_fc_manager
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic link_up_i,

    input  tcl_fc_update_t  fc_update_i,
    output tcl_fc_advert_t  fc_advert_o,
    output tcl_fc_release_t fc_release_o,

    input  logic [2:0]                 tx_need_valid_i,
    input  logic [2:0][ FcHdrBits-1:0] tx_need_hdr_i,
    input  logic [2:0][FcDataBits-1:0] tx_need_data_i,
    output logic [2:0]                 tx_ok_o,

    input logic                           tx_consume_valid_i,
    input tcl_fc_class_e                  tx_consume_class_i,
    input logic          [FcDataBits-1:0] tx_consume_data_i,

    input logic                           rx_take_valid_i,
    input tcl_fc_class_e                  rx_take_class_i,
    input logic          [FcDataBits-1:0] rx_take_data_i,

    input logic                           rx_release_valid_i,
    input tcl_fc_class_e                  rx_release_class_i,
    input logic          [FcDataBits-1:0] rx_release_data_i,

    output logic rx_overflow_o,
    output logic rx_owed_o,
    output logic link_hold_o
);

  // Receive buffers behind our advertisement
  localparam logic [FcHdrBits-1:0] RxPostedHdr = 8'd64;
  localparam logic [FcDataBits-1:0] RxPostedData = 12'd512;
  localparam logic [FcHdrBits-1:0] RxNonpostedHdr = 8'd32;
  localparam logic [FcDataBits-1:0] RxNonpostedData = 12'd32;

  localparam int unsigned Classes = 3;
  localparam logic [FcDataBits-1:0] LargestData = FcDataBits'(Cfg.max_payload_bytes / 16);

  // A CAS with 16-byte operands, the largest non-posted payload PCIe allows
  localparam logic [FcDataBits-1:0] NonpostedDataMinimum = 12'd2;

  // Room beyond the table that the inbound queues hold before rx_ready_o falls. Every header
  // queue has 4 entries spare. The posted data FIFO has 128 (256 at 256 bits) full beats and 68
  // more, and a TLP of d credits takes at most (d + 3) / 4 beats (or (d + 1) / 2), so 68 TLPs
  // with 68 credits beyond the table still fit. Non-posted payloads are never queued.
  localparam logic [FcHdrBits-1:0] HdrSpare = 8'd4;
  localparam logic [FcDataBits-1:0] PostedDataSpare = 12'd68;

  typedef logic [FcHdrBits-1:0] hdr_t;
  typedef logic [FcDataBits-1:0] data_t;

  // Modular test: the need fits when (limit - (consumed + need)) mod 2^n <= 2^(n-1)
  function automatic logic hdr_fits(input hdr_t limit, input hdr_t consumed, input hdr_t need);
    hdr_t left;
    left = limit - (consumed + need);
    return left <= hdr_t'(1 << (FcHdrBits - 1));
  endfunction

  function automatic logic data_fits(input data_t limit, input data_t consumed, input data_t need);
    data_t left;
    left = limit - (consumed + need);
    return left <= data_t'(1 << (FcDataBits - 1));
  endfunction

  logic link_up_q;
  logic link_down;

  assign link_down = link_up_q && !link_up_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_up_q <= 1'b0;
    else link_up_q <= link_up_i;
  end

  // Transmit limits and consumed counts
  hdr_t  [Classes-1:0] tx_hdr_limit_q;
  data_t [Classes-1:0] tx_data_limit_q;
  logic  [Classes-1:0] tx_hdr_infinite_q;
  logic  [Classes-1:0] tx_data_infinite_q;
  hdr_t  [Classes-1:0] tx_hdr_consumed_q;
  data_t [Classes-1:0] tx_data_consumed_q;
  logic  [Classes-1:0] tx_ok_q;

  for (genvar c = 0; c < Classes; c++) begin : gen_tx
    logic update;
    logic consume;

    assign update  = fc_update_i.valid && fc_update_i.fc_class == tcl_fc_class_e'(c);
    assign consume = tx_consume_valid_i && tx_consume_class_i == tcl_fc_class_e'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tx_hdr_limit_q[c] <= '0;
        tx_data_limit_q[c] <= '0;
        tx_hdr_infinite_q[c] <= 1'b0;
        tx_data_infinite_q[c] <= 1'b0;
      end else if (link_down) begin
        tx_hdr_limit_q[c] <= '0;
        tx_data_limit_q[c] <= '0;
        tx_hdr_infinite_q[c] <= 1'b0;
        tx_data_infinite_q[c] <= 1'b0;
      end else if (update && fc_update_i.init) begin
        tx_hdr_limit_q[c] <= fc_update_i.hdr;
        tx_data_limit_q[c] <= fc_update_i.data;
        tx_hdr_infinite_q[c] <= fc_update_i.hdr == '0;
        tx_data_infinite_q[c] <= fc_update_i.data == '0;
      end else if (update) begin
        if (!tx_hdr_infinite_q[c]) tx_hdr_limit_q[c] <= fc_update_i.hdr;
        if (!tx_data_infinite_q[c]) tx_data_limit_q[c] <= fc_update_i.data;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tx_hdr_consumed_q[c]  <= '0;
        tx_data_consumed_q[c] <= '0;
      end else if (link_down) begin
        tx_hdr_consumed_q[c]  <= '0;
        tx_data_consumed_q[c] <= '0;
      end else if (consume) begin
        tx_hdr_consumed_q[c]  <= tx_hdr_consumed_q[c] + 1'b1;
        tx_data_consumed_q[c] <= tx_data_consumed_q[c] + tx_consume_data_i;
      end
    end

    // Registered answer. After a consume the head changes, so the answer covers the consumed
    // need plus any next TLP, and with no head waiting it covers any TLP.
    logic fits;
    logic fits_next;
    logic fits_any;

    assign fits = (tx_hdr_infinite_q[c] || hdr_fits(
        tx_hdr_limit_q[c], tx_hdr_consumed_q[c], tx_need_hdr_i[c]
    )) && (tx_data_infinite_q[c] || data_fits(
        tx_data_limit_q[c], tx_data_consumed_q[c], tx_need_data_i[c]
    ));

    assign fits_next = (tx_hdr_infinite_q[c] || hdr_fits(
        tx_hdr_limit_q[c], tx_hdr_consumed_q[c], tx_need_hdr_i[c] + 1'b1
    )) && (tx_data_infinite_q[c] || data_fits(
        tx_data_limit_q[c], tx_data_consumed_q[c], tx_need_data_i[c] + LargestData
    ));

    assign fits_any = (tx_hdr_infinite_q[c] || hdr_fits(
        tx_hdr_limit_q[c], tx_hdr_consumed_q[c], hdr_t'(1)
    )) && (tx_data_infinite_q[c] || data_fits(
        tx_data_limit_q[c], tx_data_consumed_q[c], LargestData
    ));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) tx_ok_q[c] <= 1'b0;
      else if (!link_up_i || link_down) tx_ok_q[c] <= 1'b0;
      else if (consume) tx_ok_q[c] <= fits_next;
      else if (tx_need_valid_i[c]) tx_ok_q[c] <= fits;
      else tx_ok_q[c] <= fits_any;
    end
  end

  assign tx_ok_o = tx_ok_q;

  // Receive, P and NP only: the free credits (the table less what every unreleased TLP holds,
  // whichever link it came on), the debt of TLPs older than the last link down, the
  // advertisement fixed at link up, and the allocation and arrivals of this link
  hdr_t  [1:0] rx_hdr_free_q;
  data_t [1:0] rx_data_free_q;
  hdr_t  [1:0] rx_hdr_owed_q;
  data_t [1:0] rx_data_owed_q;
  hdr_t  [1:0] rx_hdr_fixed_q;
  data_t [1:0] rx_data_fixed_q;
  hdr_t  [1:0] rx_hdr_allocated_q;
  data_t [1:0] rx_data_allocated_q;
  hdr_t  [1:0] rx_hdr_received_q;
  data_t [1:0] rx_data_received_q;
  hdr_t  [1:0] advert_hdr;
  data_t [1:0] advert_data;
  logic  [1:0] advert_short;
  logic  [1:0] rx_over;
  logic  [1:0] report_valid;
  logic  [1:0] owed;
  logic        link_hold_q;

  for (genvar c = 0; c < 2; c++) begin : gen_rx
    logic  take;
    logic  take_new;
    logic  take_old;
    logic  release_now;
    hdr_t  hdr_reset;
    data_t data_reset;
    data_t data_minimum;
    hdr_t  hdr_held;
    data_t data_held;
    hdr_t  hdr_held_now;
    data_t data_held_now;
    data_t take_data;
    data_t release_data;
    hdr_t  hdr_free;
    data_t data_free;
    hdr_t  hdr_left;
    data_t data_left;
    hdr_t  hdr_owed_in;
    data_t data_owed_in;
    hdr_t  hdr_owed;
    data_t data_owed;
    hdr_t  hdr_received;
    data_t data_received;
    hdr_t  hdr_allocated;
    data_t data_allocated;

    assign take = rx_take_valid_i && rx_take_class_i == tcl_fc_class_e'(c);
    assign release_now = rx_release_valid_i && rx_release_class_i == tcl_fc_class_e'(c);
    assign take_data = take ? rx_take_data_i : '0;
    assign release_data = release_now ? rx_release_data_i : '0;
    assign hdr_reset = c == 0 ? RxPostedHdr : RxNonpostedHdr;
    assign data_reset = c == 0 ? RxPostedData : RxNonpostedData;
    assign data_minimum = c == 0 ? LargestData : NonpostedDataMinimum;
    assign hdr_received = rx_hdr_received_q[c] + 1'b1;
    assign data_received = rx_data_received_q[c] + rx_take_data_i;

    // A take trails its sop beat by a cycle, so a take while the registered link state is low
    // comes from a sop beat of the old link
    assign take_new = take && link_up_q;
    assign take_old = take && !take_new;

    // Free credits
    assign hdr_free = rx_hdr_free_q[c] - hdr_t'(take) + hdr_t'(release_now);
    assign data_free = rx_data_free_q[c] - take_data + release_data;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_hdr_free_q[c]  <= hdr_reset;
        rx_data_free_q[c] <= data_reset;
      end else begin
        rx_hdr_free_q[c]  <= hdr_free;
        rx_data_free_q[c] <= data_free;
      end
    end

    // Credits held by unreleased TLPs. A take of this cycle is not yet in the free count but
    // already belongs to the link that went down, so the advertisement, the hold and the debt
    // count it. The held count passes the table once the spare room is in use.
    assign hdr_held = hdr_reset - rx_hdr_free_q[c];
    assign data_held = data_reset - rx_data_free_q[c];
    assign hdr_held_now = hdr_held + hdr_t'(take);
    assign data_held_now = data_held + take_data;

    // What the next link may use, never below the minimum because zero would read as infinite
    assign hdr_left = hdr_reset - hdr_held_now;
    assign data_left = data_reset - data_held_now;
    assign advert_hdr[c] = hdr_held_now >= hdr_reset ? hdr_t'(1) : hdr_left;
    assign advert_data[c] = data_held_now > data_reset - data_minimum ? data_minimum : data_left;

    // Minimum no longer fits in the spare room
    assign advert_short[c] = hdr_held_now > hdr_reset + HdrSpare - 1'b1 ||
        (c == 0 && data_held_now > data_reset + PostedDataSpare - data_minimum);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_hdr_fixed_q[c]  <= hdr_reset;
        rx_data_fixed_q[c] <= data_reset;
      end else if (link_up_i && !link_up_q) begin
        rx_hdr_fixed_q[c]  <= advert_hdr[c];
        rx_data_fixed_q[c] <= advert_data[c];
      end
    end

    // Debt of the TLPs taken before the last link down. It only holds the release of a
    // contained port, so a release pays it first whichever link its TLP came on. An old take
    // joins it before a release of the same cycle pays it, since a TLP dropped at its sop is
    // taken and released together.
    assign hdr_owed_in  = rx_hdr_owed_q[c] + hdr_t'(take_old);
    assign data_owed_in = rx_data_owed_q[c] + (take_old ? rx_take_data_i : '0);

    always_comb begin
      hdr_owed  = hdr_owed_in;
      data_owed = data_owed_in;
      if (link_down) begin
        hdr_owed  = hdr_held_now - hdr_t'(release_now);
        data_owed = data_held_now - release_data;
      end else if (release_now) begin
        hdr_owed  = hdr_owed_in == '0 ? '0 : hdr_owed_in - 1'b1;
        data_owed = data_owed_in <= rx_release_data_i ? '0 : data_owed_in - rx_release_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_hdr_owed_q[c]  <= '0;
        rx_data_owed_q[c] <= '0;
      end else begin
        rx_hdr_owed_q[c]  <= hdr_owed;
        rx_data_owed_q[c] <= data_owed;
      end
    end

    assign owed[c] = rx_hdr_owed_q[c] != '0 || rx_data_owed_q[c] != '0;

    // Every release while the link is up goes to the data link layer
    assign report_valid[c] = release_now && link_up_i;

    // Allocation: the advertisement fixed at link up plus what we reported since
    assign hdr_allocated = (link_up_q ? rx_hdr_allocated_q[c] : advert_hdr[c]) +
        hdr_t'(report_valid[c]);
    assign data_allocated = (link_up_q ? rx_data_allocated_q[c] : advert_data[c]) +
        (report_valid[c] ? rx_release_data_i : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_hdr_allocated_q[c]  <= hdr_reset;
        rx_data_allocated_q[c] <= data_reset;
        rx_hdr_received_q[c]   <= '0;
        rx_data_received_q[c]  <= '0;
      end else begin
        rx_hdr_allocated_q[c]  <= hdr_allocated;
        rx_data_allocated_q[c] <= data_allocated;
        if (!link_up_q || link_down) begin
          rx_hdr_received_q[c]  <= '0;
          rx_data_received_q[c] <= '0;
        end else if (take_new) begin
          rx_hdr_received_q[c]  <= hdr_received;
          rx_data_received_q[c] <= data_received;
        end
      end
    end

    // Overflow when (allocated - received) mod 2^n >= 2^(n-1) after the TLP is counted
    assign rx_over[c] = take_new &&
        (hdr_t'(rx_hdr_allocated_q[c] - hdr_received) >= hdr_t'(1 << (FcHdrBits - 1)) ||
         data_t'(rx_data_allocated_q[c] - data_received) >= data_t'(1 << (FcDataBits - 1)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rx_overflow_o <= 1'b0;
    else rx_overflow_o <= |rx_over && !link_down;
  end

  assign rx_owed_o = |owed;

  // Hold the link down while the minimum would overrun a queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_hold_q <= 1'b0;
    else link_hold_q <= !link_up_i && |advert_short;
  end

  assign link_hold_o = link_hold_q;

  // Freed credits for the data link layer's UpdateFC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_release_o <= '0;
    end else begin
      fc_release_o <= '0;
      fc_release_o.posted_valid <= report_valid[0];
      fc_release_o.nonposted_valid <= report_valid[1];
      if (report_valid[0]) begin
        fc_release_o.posted_hdr  <= hdr_t'(1);
        fc_release_o.posted_data <= rx_release_data_i;
      end
      if (report_valid[1]) begin
        fc_release_o.nonposted_hdr  <= hdr_t'(1);
        fc_release_o.nonposted_data <= rx_release_data_i;
      end
    end
  end

  // Advertisement: live while the link is down, fixed from the cycle it comes up, and
  // completions infinite
  always_comb begin
    fc_advert_o = '0;
    if (link_up_i && link_up_q) begin
      fc_advert_o.posted_hdr = rx_hdr_fixed_q[0];
      fc_advert_o.posted_data = rx_data_fixed_q[0];
      fc_advert_o.nonposted_hdr = rx_hdr_fixed_q[1];
      fc_advert_o.nonposted_data = rx_data_fixed_q[1];
    end else begin
      fc_advert_o.posted_hdr = advert_hdr[0];
      fc_advert_o.posted_data = advert_data[0];
      fc_advert_o.nonposted_hdr = advert_hdr[1];
      fc_advert_o.nonposted_data = advert_data[1];
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < Classes; c++) begin : gen_tx_checks
    need_within_largest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_need_valid_i[c] |-> tx_need_data_i[c] <= LargestData && tx_need_hdr_i[c] == hdr_t'(1));

    consume_only_when_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_consume_valid_i && tx_consume_class_i == tcl_fc_class_e'(c) |-> tx_ok_q[c]);

    hdr_within_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_consume_valid_i && tx_consume_class_i == tcl_fc_class_e'(c) &&
        !tx_hdr_infinite_q[c] |=>
        hdr_t'(tx_hdr_limit_q[c] - tx_hdr_consumed_q[c]) <= hdr_t'(1 << (FcHdrBits - 1)));

    data_within_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tx_consume_valid_i && tx_consume_class_i == tcl_fc_class_e'(c) &&
        !tx_data_infinite_q[c] |=>
        data_t'(tx_data_limit_q[c] - tx_data_consumed_q[c]) <= data_t'(1 << (FcDataBits - 1)));
  end

  consume_class_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_consume_valid_i |-> tx_consume_class_i != tcl_fc_class_e'(3));

  take_class_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_take_valid_i |-> rx_take_class_i != tcl_fc_class_e'(3));

  // A receive overflow lets the partner hold more than the table and its spare room, so the
  // bound on held credits applies until the first one
  logic overflow_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) overflow_seen_q <= 1'b0;
    else if (|rx_over) overflow_seen_q <= 1'b1;
  end

  advert_fixed_while_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_up_i && $past(
      link_up_i
  ) |-> $stable(
      fc_advert_o
  ));

  for (genvar c = 0; c < 2; c++) begin : gen_rx_checks
    held_within_spare :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !overflow_seen_q |-> gen_rx[c].hdr_held <= gen_rx[c].hdr_reset + HdrSpare &&
        (c != 0 || gen_rx[c].data_held <= gen_rx[c].data_reset + PostedDataSpare));

    // A TLP may be dropped, and so released, in the cycle it is taken
    release_within_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gen_rx[c].release_now |-> gen_rx[c].hdr_held != '0 || gen_rx[c].take);

    release_data_within_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gen_rx[c].release_now |->
        13'(gen_rx[c].data_held) + 13'(gen_rx[c].take_data) >= 13'(rx_release_data_i));

    owed_within_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_hdr_owed_q[c] <= gen_rx[c].hdr_held && rx_data_owed_q[c] <= gen_rx[c].data_held);

    // With no link every held credit is owed, so the debt is exactly what the advertisement
    // leaves out
    owed_is_held_while_down :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !link_up_q |-> rx_hdr_owed_q[c] == gen_rx[c].hdr_held &&
        rx_data_owed_q[c] == gen_rx[c].data_held);

    // The data link layer keeps the link down while link_disable_o is high, so a new link
    // never starts with its minimum beyond the spare room
    advert_sound_at_link_up :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_up_i && !link_up_q |-> !advert_short[c]);
  end
`endif

endmodule
