// Message and interrupt unit
//
// Each port hands over its message records (MSI, INTx and error messages, already past their
// inbound posted barrier) and its block events. MSI, error and event records go out as they are,
// with the port filled in. INTx messages only set a level per port and pin, and the unit sends a
// record whenever a pin's level, the OR across ports, differs from the level it sent last. The
// ports, their events and the INTx pins take turns round-robin at one output register. An INTx
// or event grant that meets a held output waits as a token and is built only when it moves to
// the output, so its level, state and severity are those of the moment it is offered.
module tcl_msg_unit
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type irq_record_t = tcl_irq_record_t,
    localparam int unsigned Ports = Cfg.ports
) (
    input logic clk_i,
    input logic rst_ni,

    // Message records from the inbound engines
    input  logic        [Ports-1:0] msg_valid_i,
    input  irq_record_t [Ports-1:0] msg_i,
    output logic        [Ports-1:0] msg_ready_o,

    // Block events from the error blocks
    input  logic        [Ports-1:0] event_valid_i,
    input  irq_record_t [Ports-1:0] event_i,
    output logic        [Ports-1:0] event_ready_o,

    // Port state
    input logic [Ports-1:0] link_up_i,
    input logic [Ports-1:0] contained_i,

    // Interrupt records
    output logic        irq_valid_o,
    output irq_record_t irq_record_o,
    input  logic        irq_ready_i
);

  localparam int unsigned Pins = 4;
  localparam int unsigned PinBits = 2;
  localparam int unsigned Requesters = 2 * Ports + 1;
  localparam int unsigned IndexBits = $clog2(Requesters);
  localparam int unsigned IntxRequester = 2 * Ports;

  typedef logic [Pins-1:0] pins_t;

  pins_t       [     Ports-1:0] level_q;
  pins_t                        pin_level;
  pins_t                        reported_q;
  pins_t                        pin_pending;
  logic        [   PinBits-1:0] intx_pin;
  logic        [     Ports-1:0] intx_message;
  logic        [Requesters-1:0] request;
  logic        [Requesters-1:0] grant;
  logic        [ IndexBits-1:0] index;
  logic                         pick;
  logic                         out_ready;
  logic                         take;
  irq_record_t                  record;

  // Output register and the entry waiting behind it
  logic                         out_valid_q;
  irq_record_t                  out_q;
  logic                         wait_valid_q;
  logic        [ IndexBits-1:0] wait_index_q;
  irq_record_t                  wait_record_q;
  logic                         advance;
  logic                         source_valid;
  logic        [ IndexBits-1:0] source_index;
  irq_record_t                  source_record;
  logic                         source_intx;
  logic                         offer_valid;
  irq_record_t                  offer;

  // INTx levels; a port's levels are held at zero while its link is down or it is contained
  for (genvar port = 0; port < Ports; port++) begin : gen_level
    logic [PinBits-1:0] pin;

    assign intx_message[port] = msg_valid_i[port] && msg_i[port].kind == IRQ_INTX;
    assign pin = msg_i[port].data[PinBits-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q[port] <= '0;
      end else if (!link_up_i[port] || contained_i[port]) begin
        level_q[port] <= '0;
      end else if (intx_message[port]) begin
        level_q[port][pin] <= msg_i[port].data[IrqIntxLevel];
      end
    end
  end

  always_comb begin
    pin_level = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      pin_level |= level_q[port];
    end
  end

  assign pin_pending = pin_level ^ reported_q;

  always_comb begin
    intx_pin = '0;
    for (int pin = Pins - 1; pin >= 0; pin--) begin
      if (pin_pending[pin]) intx_pin = PinBits'(pin);
    end
  end

  // Requests: message and event of each port, then the INTx pins
  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      request[2*port]   = msg_valid_i[port] && !intx_message[port];
      request[2*port+1] = event_valid_i[port];
    end
    request[IntxRequester] = pin_pending != '0;
  end

  tcl_rr_arb #(
      .Requesters(Requesters)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (request),
      .lock_i (1'b0),
      .ready_i(out_ready),
      .valid_o(pick),
      .grant_o(grant),
      .index_o(index)
  );

  // The arbiter sees a registered ready, as behind a skid buffer
  assign out_ready = !wait_valid_q;
  assign take = pick && out_ready;
  assign advance = !out_valid_q || irq_ready_i;

  // Message record of the winner
  always_comb begin
    record = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (32'(index) == 2 * port) record = msg_i[port];
    end
  end

  // The waiting entry goes first, else the winner of this cycle
  assign source_valid  = wait_valid_q || pick;
  assign source_index  = wait_valid_q ? wait_index_q : index;
  assign source_record = wait_valid_q ? wait_record_q : record;
  assign source_intx   = wait_valid_q ? 32'(wait_index_q) == IntxRequester : grant[IntxRequester];

  // Record on offer. An INTx token whose pins have all returned to the levels sent is dropped.
  always_comb begin
    offer = '0;
    offer_valid = source_valid;
    if (source_intx) begin
      offer.kind = IRQ_INTX;
      offer.data[PinBits-1:0] = intx_pin;
      offer.data[IrqIntxLevel] = pin_level[intx_pin];
      offer_valid = source_valid && pin_pending != '0;
    end else begin
      for (int unsigned port = 0; port < Ports; port++) begin
        if (32'(source_index) == 2 * port) offer = source_record;
        if (32'(source_index) == 2 * port + 1) offer = event_i[port];
      end
      offer.port = MaxPortBits'(source_index >> 1);
    end
  end

  // An event is handed over when its record moves to the output, so its fields are read then
  for (genvar port = 0; port < Ports; port++) begin : gen_ready
    assign msg_ready_o[port] = intx_message[port] || (grant[2*port] && out_ready);
    assign event_ready_o[port] = advance
        && (wait_valid_q ? 32'(wait_index_q) == 2 * port + 1 : grant[2*port+1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else if (advance && source_intx && offer_valid) begin
      reported_q[intx_pin] <= pin_level[intx_pin];
    end
  end

  // Output register and waiting entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      wait_valid_q <= 1'b0;
      wait_index_q <= '0;
    end else if (advance) begin
      out_valid_q  <= offer_valid;
      wait_valid_q <= 1'b0;
    end else if (take) begin
      wait_valid_q <= 1'b1;
      wait_index_q <= index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      out_q <= offer;
    end else if (take) begin
      wait_record_q <= record;
    end
  end

  assign irq_valid_o  = out_valid_q;
  assign irq_record_o = out_q;

`ifndef SYNTHESIS
  for (genvar port = 0; port < Ports; port++) begin : gen_checks
    // The inbound engine withdraws a waiting record when its port is contained
    msg_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        msg_valid_i[port] && !msg_ready_o[port] |=> contained_i[port]
        || msg_valid_i[port] && $stable(
        msg_i[port]
    ));

    // STATE of a containment record and the severity of an error record may change
    event_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_valid_i[port] && !event_ready_o[port] |=> event_valid_i[port] && $stable(
        {event_i[port].kind, event_i[port].port, event_i[port].requester_id,
         event_i[port].address, event_i[port].data[31:10], event_i[port].data[7:2]}
    ) && (event_i[port].data[IrqEventContain] || $stable(
        event_i[port].data[1:0]
    )));

    event_waits_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_valid_q && 32'(wait_index_q) == 2 * port + 1 |-> event_valid_i[port]);

    msg_kind_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        msg_valid_i[port] |-> msg_i[port].kind inside {IRQ_MSI, IRQ_INTX, IRQ_ERR_COR,
                                                       IRQ_ERR_NONFATAL, IRQ_ERR_FATAL});
  end

  intx_record_changes_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && source_intx && offer_valid |-> pin_level[intx_pin] != reported_q[intx_pin]);

  irq_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      irq_valid_o && !irq_ready_i |=> irq_valid_o && $stable(
      irq_record_o
  ));

  wait_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_valid_q |-> out_valid_q);
`endif

endmodule
