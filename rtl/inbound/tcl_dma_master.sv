// Shared AXI4 DMA master
//
// The ports take turns at AW and at AR by weighted round-robin, one burst per grant. W follows
// AW order through a small FIFO of granted ports, so a port's W beats go out only after its
// AW. Every channel passes a register slice at the block's ports. A read's ID is its port and
// slot, and a write's its port. R and B are routed back by the port number in the top three
// ID bits, R with its slot from the low bits, and each port counts what it has on AXI.

module tcl_dma_master
  import tcl_pkg::*;
#(
    parameter tcl_cfg_t Cfg = TclCfgDefault,
    parameter type dma_ax_t = logic,
    parameter type dma_w_t = logic,
    parameter type dma_r_t = logic,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned DataBits = Cfg.data_bits,
    localparam int unsigned StrbBits = Cfg.data_bits / 8,
    localparam int unsigned IdBits = tcl_dma_id_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Ports-1:0][DmaWeightBits-1:0] weight_i,

    // Per-port requests and responses
    input  logic    [Ports-1:0] aw_valid_i,
    input  dma_ax_t [Ports-1:0] aw_i,
    output logic    [Ports-1:0] aw_ready_o,
    input  logic    [Ports-1:0] w_valid_i,
    input  dma_w_t  [Ports-1:0] w_i,
    output logic    [Ports-1:0] w_ready_o,
    output logic    [Ports-1:0] b_valid_o,
    output logic    [      1:0] b_resp_o,
    input  logic    [Ports-1:0] ar_valid_i,
    input  dma_ax_t [Ports-1:0] ar_i,
    output logic    [Ports-1:0] ar_ready_o,
    output logic    [Ports-1:0] r_valid_o,
    output dma_r_t              r_o,
    input  logic    [Ports-1:0] r_ready_i,
    output logic    [Ports-1:0] busy_o,

    // AXI4 master
    output logic [  IdBits-1:0] m_axi_awid,
    output logic [AddrBits-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [DataBits-1:0] m_axi_wdata,
    output logic [StrbBits-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  IdBits-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  IdBits-1:0] m_axi_arid,
    output logic [AddrBits-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  IdBits-1:0] m_axi_rid,
    input  logic [DataBits-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  localparam int unsigned PortBits = tcl_port_bits(Cfg);
  localparam int unsigned SlotBits = IdBits - MaxPortBits;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned BusyBits = 10;
  localparam logic [2:0] BeatSize = 3'($clog2(DataBits / 8));

  typedef logic [PortBits-1:0] port_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    dma_ax_t           ax;
  } ax_out_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    logic [1:0]        resp;
  } b_in_t;

  typedef struct packed {
    logic [IdBits-1:0] id;
    dma_r_t            r;
  } r_in_t;

  function automatic logic [IdBits-1:0] port_id(input port_t port, input logic [SlotBits-1:0] slot);
    return {MaxPortBits'(port), slot};
  endfunction

  // AW arbitration; a grant also books the port's place in W order
  logic    [Ports-1:0] aw_grant;
  port_t               aw_index;
  logic                aw_arb_valid;
  logic                aw_slice_ready;
  logic                order_ready;
  logic                aw_take;
  ax_out_t             aw_out;

  tcl_wrr_arb #(
      .Requesters(Ports),
      .WeightBits(DmaWeightBits)
  ) u_aw_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (aw_valid_i),
      .weight_i(weight_i),
      .lock_i  (1'b0),
      .ready_i (aw_slice_ready && order_ready),
      .valid_o (aw_arb_valid),
      .grant_o (aw_grant),
      .index_o (aw_index)
  );

  assign aw_take = aw_arb_valid && aw_slice_ready && order_ready;
  assign aw_ready_o = aw_take ? aw_grant : '0;

  always_comb begin
    aw_out.id = port_id(aw_index, '0);
    aw_out.ax = aw_i[aw_index];
  end

  ax_out_t aw_slice;

  tcl_skid #(
      .T(ax_out_t)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_take),
      .in_ready_o (aw_slice_ready),
      .in_data_i  (aw_out),
      .out_valid_o(m_axi_awvalid),
      .out_ready_i(m_axi_awready),
      .out_data_o (aw_slice)
  );

  assign m_axi_awid = aw_slice.id;
  assign m_axi_awaddr = aw_slice.ax.addr;
  assign m_axi_awlen = aw_slice.ax.len;
  assign m_axi_awsize = BeatSize;
  assign m_axi_awburst = AxiBurstIncr;

  // W in AW order
  logic   order_valid;
  port_t  order_port;
  logic   w_slice_ready;
  logic   w_take;
  dma_w_t w_slice;

  /* verilator lint_off PINCONNECTEMPTY */
  tcl_fifo #(
      .T    (port_t),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_take),
      .push_ready_o(order_ready),
      .push_data_i (aw_index),
      .pop_valid_o (order_valid),
      .pop_ready_i (w_take && w_i[order_port].last),
      .pop_data_o  (order_port),
      .count_o     (),
      .full_o      (),
      .empty_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign w_take = order_valid && w_valid_i[order_port] && w_slice_ready;

  always_comb begin
    w_ready_o = '0;
    w_ready_o[order_port] = order_valid && w_slice_ready;
  end

  tcl_skid #(
      .T(dma_w_t)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_take),
      .in_ready_o (w_slice_ready),
      .in_data_i  (w_i[order_port]),
      .out_valid_o(m_axi_wvalid),
      .out_ready_i(m_axi_wready),
      .out_data_o (w_slice)
  );

  assign m_axi_wdata = w_slice.data;
  assign m_axi_wstrb = w_slice.strb;
  assign m_axi_wlast = w_slice.last;

  // AR arbitration
  logic    [Ports-1:0] ar_grant;
  port_t               ar_index;
  logic                ar_arb_valid;
  logic                ar_slice_ready;
  logic                ar_take;
  ax_out_t             ar_out;
  ax_out_t             ar_slice;

  tcl_wrr_arb #(
      .Requesters(Ports),
      .WeightBits(DmaWeightBits)
  ) u_ar_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (ar_valid_i),
      .weight_i(weight_i),
      .lock_i  (1'b0),
      .ready_i (ar_slice_ready),
      .valid_o (ar_arb_valid),
      .grant_o (ar_grant),
      .index_o (ar_index)
  );

  assign ar_take = ar_arb_valid && ar_slice_ready;
  assign ar_ready_o = ar_take ? ar_grant : '0;

  always_comb begin
    ar_out.id = port_id(ar_index, ar_i[ar_index].slot[SlotBits-1:0]);
    ar_out.ax = ar_i[ar_index];
  end

  tcl_skid #(
      .T(ax_out_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_take),
      .in_ready_o (ar_slice_ready),
      .in_data_i  (ar_out),
      .out_valid_o(m_axi_arvalid),
      .out_ready_i(m_axi_arready),
      .out_data_o (ar_slice)
  );

  assign m_axi_arid = ar_slice.id;
  assign m_axi_araddr = ar_slice.ax.addr;
  assign m_axi_arlen = ar_slice.ax.len;
  assign m_axi_arsize = BeatSize;
  assign m_axi_arburst = AxiBurstIncr;

  // The response slices take nothing in reset or in the cycle after, because their ready
  // outputs leave the block
  logic running_q;
  logic b_slice_ready;
  logic r_slice_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign m_axi_bready = running_q && b_slice_ready;
  assign m_axi_rready = running_q && r_slice_ready;

  // B, always taken
  b_in_t b_in;
  b_in_t b_slice;
  logic  b_valid;
  port_t b_port;

  always_comb begin
    b_in.id   = m_axi_bid;
    b_in.resp = m_axi_bresp;
  end

  tcl_skid #(
      .T(b_in_t)
  ) u_b_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_bvalid && running_q),
      .in_ready_o (b_slice_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid),
      .out_ready_i(1'b1),
      .out_data_o (b_slice)
  );

  assign b_port   = port_t'(b_slice.id[IdBits-1-:MaxPortBits]);
  assign b_resp_o = b_slice.resp;

  always_comb begin
    b_valid_o = '0;
    b_valid_o[b_port] = b_valid;
  end

  // R, routed to its port
  r_in_t r_in;
  r_in_t r_slice;
  logic  r_valid;
  logic  r_ready;
  port_t r_port;

  always_comb begin
    r_in.id = m_axi_rid;
    r_in.r.data = m_axi_rdata;
    r_in.r.resp = m_axi_rresp;
    r_in.r.last = m_axi_rlast;
    r_in.r.slot = MaxDmaSlotBits'(m_axi_rid[SlotBits-1:0]);
  end

  tcl_skid #(
      .T(r_in_t)
  ) u_r_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid && running_q),
      .in_ready_o (r_slice_ready),
      .in_data_i  (r_in),
      .out_valid_o(r_valid),
      .out_ready_i(r_ready),
      .out_data_o (r_slice)
  );

  assign r_port = port_t'(r_slice.id[IdBits-1-:MaxPortBits]);
  assign r_ready = r_ready_i[r_port];
  assign r_o = r_slice.r;

  always_comb begin
    r_valid_o = '0;
    r_valid_o[r_port] = r_valid;
  end

  // Transactions of each port on AXI, from grant to last response
  for (genvar port = 0; port < Ports; port++) begin : gen_busy
    logic [BusyBits-1:0] count_q;
    logic                start_read;
    logic                start_write;
    logic                end_read;
    logic                end_write;

    assign start_read = ar_take && ar_index == port_t'(port);
    assign start_write = aw_take && aw_index == port_t'(port);
    assign end_read = r_valid && r_ready && r_slice.r.last && r_port == port_t'(port);
    assign end_write = b_valid && b_port == port_t'(port);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + BusyBits'(start_read) + BusyBits'(start_write) -
            BusyBits'(end_read) - BusyBits'(end_write);
      end
    end

    assign busy_o[port] = count_q != '0;

`ifndef SYNTHESIS
    busy_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (end_read || end_write) |-> count_q != '0);
`endif
  end

  logic unused_id_bits;
  assign unused_id_bits = ^{b_slice.id[SlotBits-1:0], r_slice.id[SlotBits-1:0], aw_i[aw_index].slot};

`ifndef SYNTHESIS
  response_port_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_valid |-> 32'(r_port) < Ports) and (b_valid |-> 32'(b_port) < Ports));

  w_only_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |w_valid_i && !order_valid |-> !w_take);
`endif

endmodule
