// Unit testbench top for the message and interrupt unit
module tb_msg #(
    parameter int unsigned Ports = 4,
    localparam tcl_pkg::tcl_cfg_t Cfg = tcl_pkg::tcl_cfg_make(Ports, 256, 32, 8, 4)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Message records
    input  logic [Ports-1:0]       msg_valid_i,
    input  logic [Ports-1:0][ 3:0] msg_kind_i,
    input  logic [Ports-1:0][15:0] msg_requester_i,
    input  logic [Ports-1:0][63:0] msg_address_i,
    input  logic [Ports-1:0][31:0] msg_data_i,
    output logic [Ports-1:0]       msg_ready_o,
    // Events
    input  logic [Ports-1:0]       event_valid_i,
    input  logic [Ports-1:0][31:0] event_data_i,
    output logic [Ports-1:0]       event_ready_o,
    // Port state
    input  logic [Ports-1:0]       link_up_i,
    input  logic [Ports-1:0]       contained_i,
    // Records
    output logic                   irq_valid_o,
    input  logic                   irq_ready_i,
    output logic [      3:0]       irq_kind_o,
    output logic [      2:0]       irq_port_o,
    output logic [     15:0]       irq_requester_o,
    output logic [     63:0]       irq_address_o,
    output logic [     31:0]       irq_data_o
);

  tcl_pkg::tcl_irq_record_t [Ports-1:0] msg;
  tcl_pkg::tcl_irq_record_t [Ports-1:0] event_record;
  tcl_pkg::tcl_irq_record_t             irq;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      msg[port].kind = tcl_pkg::tcl_irq_kind_e'(msg_kind_i[port]);
      msg[port].port = '0;
      msg[port].requester_id = msg_requester_i[port];
      msg[port].address = msg_address_i[port];
      msg[port].data = msg_data_i[port];
      event_record[port] = '0;
      event_record[port].kind = tcl_pkg::IRQ_EVENT;
      event_record[port].data = event_data_i[port];
    end
  end

  tcl_msg_unit #(
      .Cfg(Cfg)
  ) u_msg_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .msg_valid_i  (msg_valid_i),
      .msg_i        (msg),
      .msg_ready_o  (msg_ready_o),
      .event_valid_i(event_valid_i),
      .event_i      (event_record),
      .event_ready_o(event_ready_o),
      .link_up_i    (link_up_i),
      .contained_i  (contained_i),
      .irq_valid_o  (irq_valid_o),
      .irq_record_o (irq),
      .irq_ready_i  (irq_ready_i)
  );

  assign irq_kind_o = irq.kind;
  assign irq_port_o = irq.port;
  assign irq_requester_o = irq.requester_id;
  assign irq_address_o = irq.address;
  assign irq_data_o = irq.data;

  tcl_tb_assert_gate u_assert_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
