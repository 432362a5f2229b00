`include "tcl_typedef.svh"

// Layout top of the message unit
module tcl_msg_unit_syn
  import tcl_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned DATA_BITS = 512,
    parameter int unsigned TAGS = 256,
    parameter int unsigned BUFFER_KIB = 64,
    parameter int unsigned AXI_ID_BITS = 8,
    localparam tcl_cfg_t Cfg = tcl_cfg_make(PORTS, DATA_BITS, TAGS, BUFFER_KIB, AXI_ID_BITS),
    localparam int unsigned Ports = Cfg.ports
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            [Ports-1:0] msg_valid_i,
    input  tcl_irq_record_t [Ports-1:0] msg_i,
    output logic            [Ports-1:0] msg_ready_o,
    input  logic            [Ports-1:0] event_valid_i,
    input  tcl_irq_record_t [Ports-1:0] event_i,
    output logic            [Ports-1:0] event_ready_o,
    input  logic            [Ports-1:0] link_up_i,
    input  logic            [Ports-1:0] contained_i,
    output logic                        irq_valid_o,
    output tcl_irq_record_t             irq_record_o,
    input  logic                        irq_ready_i
);

  tcl_msg_unit #(.Cfg(Cfg)) u_unit (.*);

endmodule
