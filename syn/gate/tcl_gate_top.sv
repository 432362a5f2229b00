// Gate-level bench top: tcl_tb_top around the synthesized tcl_rc_syn
//
// Icarus cannot take members of a struct parameter in constant expressions,
// so this top has plain integer sizes and the netlist's flat ports. The
// per-port signal macro comes from dv/tb/tcl_tb_top.sv, which must be
// compiled first.

// The port fan-out of tcl_tb_top. Icarus reads a member of an element of a
// packed struct array as X, so the credit structs of each port are copied
// into plain struct variables first.
`define TCL_GATE_PORT_CONNECT(n) \
  if (n < PORTS) begin : g_port``n \
    tcl_pkg::tcl_fc_update_t update; \
    tcl_pkg::tcl_fc_release_t freed; \
    tcl_pkg::tcl_fc_advert_t advert; \
    assign fc_update[n] = update; \
    assign freed = fc_release[n]; \
    assign advert = fc_advert[n]; \
    assign link_up[n] = p``n``_link_up; \
    assign p``n``_link_disable = link_disable[n]; \
    assign p``n``_tx_valid = tx_valid[n]; \
    assign tx_ready[n] = p``n``_tx_ready; \
    assign p``n``_tx_hdr = tx_hdr[n]; \
    assign p``n``_tx_data = tx_data[n]; \
    assign p``n``_tx_sop = tx_sop[n]; \
    assign p``n``_tx_eop = tx_eop[n]; \
    assign p``n``_tx_dw_count = tx_dw_count[n]; \
    assign rx_valid[n] = p``n``_rx_valid; \
    assign p``n``_rx_ready = rx_ready[n]; \
    assign rx_hdr[n] = p``n``_rx_hdr; \
    assign rx_data[n] = p``n``_rx_data; \
    assign rx_sop[n] = p``n``_rx_sop; \
    assign rx_eop[n] = p``n``_rx_eop; \
    assign rx_dw_count[n] = p``n``_rx_dw_count; \
    assign update.valid = p``n``_fc_update_valid; \
    assign update.init = p``n``_fc_update_init; \
    assign update.fc_class = tcl_pkg::tcl_fc_class_e'(p``n``_fc_update_class); \
    assign update.hdr = p``n``_fc_update_hdr; \
    assign update.data = p``n``_fc_update_data; \
    assign p``n``_fc_release_posted_valid = freed.posted_valid; \
    assign p``n``_fc_release_posted_hdr = freed.posted_hdr; \
    assign p``n``_fc_release_posted_data = freed.posted_data; \
    assign p``n``_fc_release_nonposted_valid = freed.nonposted_valid; \
    assign p``n``_fc_release_nonposted_hdr = freed.nonposted_hdr; \
    assign p``n``_fc_release_nonposted_data = freed.nonposted_data; \
    assign p``n``_fc_advert_posted_hdr = advert.posted_hdr; \
    assign p``n``_fc_advert_posted_data = advert.posted_data; \
    assign p``n``_fc_advert_nonposted_hdr = advert.nonposted_hdr; \
    assign p``n``_fc_advert_nonposted_data = advert.nonposted_data; \
    assign p``n``_fc_advert_completion_hdr = advert.completion_hdr; \
    assign p``n``_fc_advert_completion_data = advert.completion_data; \
  end else begin : g_tie``n \
    assign p``n``_link_disable = 1'b0; \
    assign p``n``_tx_valid = 1'b0; \
    assign p``n``_tx_hdr = '0; \
    assign p``n``_tx_data = '0; \
    assign p``n``_tx_sop = 1'b0; \
    assign p``n``_tx_eop = 1'b0; \
    assign p``n``_tx_dw_count = '0; \
    assign p``n``_rx_ready = 1'b0; \
    assign p``n``_fc_release_posted_valid = 1'b0; \
    assign p``n``_fc_release_posted_hdr = '0; \
    assign p``n``_fc_release_posted_data = '0; \
    assign p``n``_fc_release_nonposted_valid = 1'b0; \
    assign p``n``_fc_release_nonposted_hdr = '0; \
    assign p``n``_fc_release_nonposted_data = '0; \
    assign p``n``_fc_advert_posted_hdr = '0; \
    assign p``n``_fc_advert_posted_data = '0; \
    assign p``n``_fc_advert_nonposted_hdr = '0; \
    assign p``n``_fc_advert_nonposted_data = '0; \
    assign p``n``_fc_advert_completion_hdr = '0; \
    assign p``n``_fc_advert_completion_data = '0; \
  end


module tcl_gate_top #(
    parameter int PORTS = 1,
    parameter int DATA_BITS = 256,
    parameter int TAGS = 32,
    parameter int BUFFER_KIB = 8,
    parameter int AXI_ID_BITS = 4,
    localparam int StrbBits = DATA_BITS / 8,
    // Every build has 32 DMA slots
    localparam int DmaIdBits = tcl_pkg::MaxPortBits + 5
) (
    input logic clk,
    input logic rst_n,

    // Host slave
    input  logic [AXI_ID_BITS-1:0] s_axi_awid,
    input  logic [           63:0] s_axi_awaddr,
    input  logic [            7:0] s_axi_awlen,
    input  logic [            2:0] s_axi_awsize,
    input  logic [            1:0] s_axi_awburst,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [  DATA_BITS-1:0] s_axi_wdata,
    input  logic [   StrbBits-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [AXI_ID_BITS-1:0] s_axi_bid,
    output logic [            1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [AXI_ID_BITS-1:0] s_axi_arid,
    input  logic [           63:0] s_axi_araddr,
    input  logic [            7:0] s_axi_arlen,
    input  logic [            2:0] s_axi_arsize,
    input  logic [            1:0] s_axi_arburst,
    input  logic [            0:0] s_axi_aruser,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    output logic [AXI_ID_BITS-1:0] s_axi_rid,
    output logic [  DATA_BITS-1:0] s_axi_rdata,
    output logic [            1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,

    // DMA master
    output logic [DmaIdBits-1:0] m_axi_awid,
    output logic [         63:0] m_axi_awaddr,
    output logic [          7:0] m_axi_awlen,
    output logic [          2:0] m_axi_awsize,
    output logic [          1:0] m_axi_awburst,
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output logic [DATA_BITS-1:0] m_axi_wdata,
    output logic [ StrbBits-1:0] m_axi_wstrb,
    output logic                 m_axi_wlast,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    input  logic [DmaIdBits-1:0] m_axi_bid,
    input  logic [          1:0] m_axi_bresp,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    output logic [DmaIdBits-1:0] m_axi_arid,
    output logic [         63:0] m_axi_araddr,
    output logic [          7:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    input  logic [DmaIdBits-1:0] m_axi_rid,
    input  logic [DATA_BITS-1:0] m_axi_rdata,
    input  logic [          1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,

    // Registers
    input  logic [tcl_pkg::ApbAddrBits-1:0] apb_paddr,
    input  logic [                     2:0] apb_pprot,
    input  logic                            apb_psel,
    input  logic                            apb_penable,
    input  logic                            apb_pwrite,
    input  logic [tcl_pkg::ApbDataBits-1:0] apb_pwdata,
    input  logic [                     3:0] apb_pstrb,
    output logic                            apb_pready,
    output logic [tcl_pkg::ApbDataBits-1:0] apb_prdata,
    output logic                            apb_pslverr,

    // Interrupt records
    output logic                            irq_valid,
    input  logic                            irq_ready,
    output logic [                     3:0] irq_kind,
    output logic [tcl_pkg::MaxPortBits-1:0] irq_port,
    output logic [                    15:0] irq_requester_id,
    output logic [   tcl_pkg::AddrBits-1:0] irq_address,
    output logic [                    31:0] irq_data

);

  // Root port signals, driven and sampled by name from the testbench
  `TCL_TB_PORT_SIGNALS(0)
  `TCL_TB_PORT_SIGNALS(1)
  `TCL_TB_PORT_SIGNALS(2)
  `TCL_TB_PORT_SIGNALS(3)
  `TCL_TB_PORT_SIGNALS(4)
  `TCL_TB_PORT_SIGNALS(5)
  `TCL_TB_PORT_SIGNALS(6)
  `TCL_TB_PORT_SIGNALS(7)

  // Packed per-port buses of the design
  logic                     [PORTS-1:0]                           link_up;
  logic                     [PORTS-1:0]                           link_disable;
  logic                     [PORTS-1:0]                           tx_valid;
  logic                     [PORTS-1:0]                           tx_ready;
  tcl_pkg::tcl_tlp_hdr_t    [PORTS-1:0]                           tx_hdr;
  logic                     [PORTS-1:0][           DATA_BITS-1:0] tx_data;
  logic                     [PORTS-1:0]                           tx_sop;
  logic                     [PORTS-1:0]                           tx_eop;
  logic                     [PORTS-1:0][tcl_pkg::DwCountBits-1:0] tx_dw_count;
  logic                     [PORTS-1:0]                           rx_valid;
  logic                     [PORTS-1:0]                           rx_ready;
  tcl_pkg::tcl_tlp_hdr_t    [PORTS-1:0]                           rx_hdr;
  logic                     [PORTS-1:0][           DATA_BITS-1:0] rx_data;
  logic                     [PORTS-1:0]                           rx_sop;
  logic                     [PORTS-1:0]                           rx_eop;
  logic                     [PORTS-1:0][tcl_pkg::DwCountBits-1:0] rx_dw_count;
  tcl_pkg::tcl_fc_update_t  [PORTS-1:0]                           fc_update;
  tcl_pkg::tcl_fc_release_t [PORTS-1:0]                           fc_release;
  tcl_pkg::tcl_fc_advert_t  [PORTS-1:0]                           fc_advert;
  tcl_pkg::tcl_irq_record_t                                       irq_record;

  assign irq_kind = irq_record.kind;
  assign irq_port = irq_record.port;
  assign irq_requester_id = irq_record.requester_id;
  assign irq_address = irq_record.address;
  assign irq_data = irq_record.data;

  // Icarus drops a variable that nothing reads, and the testbench drives the
  // inputs of all eight port slots, so the inputs of every slot are read here.
  `define TCL_GATE_PORT_SINK(n) \
    assign input_sink[n] = ^{p``n``_link_up, p``n``_tx_ready, p``n``_rx_valid, p``n``_rx_hdr, \
        p``n``_rx_data, p``n``_rx_sop, p``n``_rx_eop, p``n``_rx_dw_count, p``n``_fc_update_valid, \
        p``n``_fc_update_init, p``n``_fc_update_class, p``n``_fc_update_hdr, p``n``_fc_update_data};

  logic [7:0] input_sink;

  `TCL_GATE_PORT_SINK(0)
  `TCL_GATE_PORT_SINK(1)
  `TCL_GATE_PORT_SINK(2)
  `TCL_GATE_PORT_SINK(3)
  `TCL_GATE_PORT_SINK(4)
  `TCL_GATE_PORT_SINK(5)
  `TCL_GATE_PORT_SINK(6)
  `TCL_GATE_PORT_SINK(7)

  // Per-port fan-out
  `TCL_GATE_PORT_CONNECT(0)
  `TCL_GATE_PORT_CONNECT(1)
  `TCL_GATE_PORT_CONNECT(2)
  `TCL_GATE_PORT_CONNECT(3)
  `TCL_GATE_PORT_CONNECT(4)
  `TCL_GATE_PORT_CONNECT(5)
  `TCL_GATE_PORT_CONNECT(6)
  `TCL_GATE_PORT_CONNECT(7)

  tcl_rc_syn u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_aruser  (s_axi_aruser),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .apb_paddr     (apb_paddr),
      .apb_pprot     (apb_pprot),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pready    (apb_pready),
      .apb_prdata    (apb_prdata),
      .apb_pslverr   (apb_pslverr),
      .irq_valid_o   (irq_valid),
      .irq_ready_i   (irq_ready),
      .irq_record_o  (irq_record),
      .link_up_i     (link_up),
      .link_disable_o(link_disable),
      .tx_valid_o    (tx_valid),
      .tx_ready_i    (tx_ready),
      .tx_hdr_o      (tx_hdr),
      .tx_data_o     (tx_data),
      .tx_sop_o      (tx_sop),
      .tx_eop_o      (tx_eop),
      .tx_dw_count_o (tx_dw_count),
      .rx_valid_i    (rx_valid),
      .rx_ready_o    (rx_ready),
      .rx_hdr_i      (rx_hdr),
      .rx_data_i     (rx_data),
      .rx_sop_i      (rx_sop),
      .rx_eop_i      (rx_eop),
      .rx_dw_count_i (rx_dw_count),
      .fc_update_i   (fc_update),
      .fc_release_o  (fc_release),
      .fc_advert_o   (fc_advert)
  );

endmodule
