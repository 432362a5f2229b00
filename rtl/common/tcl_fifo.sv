// Synchronous FIFO with valid/ready on both sides. Entries are flops read through a mux, or for
// large FIFOs a tcl_ram_1r1w behind an output buffer that keeps pops at one per cycle despite
// the read latency. That buffer is the two-entry tcl_read_buffer, or with Prefetch the
// three-entry tcl_prefetch_buffer, whose reads start from flops alone. With FallThrough a push
// into an empty flop FIFO is offered at the output in the same cycle. A clear empties the FIFO
// and drops a push in that cycle.
module tcl_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    parameter bit FallThrough = 1'b0,
    parameter bit UseRam = $bits(T) * Depth > tcl_common_pkg::FlopRamMaxBits,
    parameter bit Prefetch = 1'b0,
    parameter int unsigned FrontBits = $bits(T),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 push_valid_i,
    output logic                 push_ready_o,
    input  T                     push_data_i,
    output logic                 pop_valid_o,
    input  logic                 pop_ready_i,
    output T                     pop_data_o,
    output logic [CountBits-1:0] count_o,
    output logic                 full_o,
    output logic                 empty_o
);

  localparam int unsigned PtrBits = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned DataBits = $bits(T);

  logic                 push;
  logic                 pop;
  logic [CountBits-1:0] count_q;
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic                 store;
  logic                 fetch;
  logic                 enter;
  logic                 leave;

  assign push_ready_o = count_q != CountBits'(Depth);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;
  assign full_o = !push_ready_o;
  assign empty_o = count_q == '0;

  // Occupancy, entries passed straight through never counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (enter && !leave) begin
      count_q <= count_q + 1'b1;
    end else if (!enter && leave) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (store) write_ptr_q <= write_ptr_q == PtrBits'(Depth - 1) ? '0 : write_ptr_q + 1'b1;
      if (fetch) read_ptr_q <= read_ptr_q == PtrBits'(Depth - 1) ? '0 : read_ptr_q + 1'b1;
    end
  end

  if (!UseRam) begin : gen_flops
    T mem_q[Depth];

    // The bypass exists only with FallThrough, so that without it no path
    // runs from push to pop.
    if (FallThrough) begin : gen_fall_through
      logic bypass;

      assign bypass = empty_o;
      assign store = push && !(bypass && pop_ready_i);
      assign fetch = pop && !bypass;
      assign pop_valid_o = !empty_o || push_valid_i;
      assign pop_data_o = bypass ? push_data_i : mem_q[read_ptr_q];
    end else begin : gen_registered
      assign store = push;
      assign fetch = pop;
      assign pop_valid_o = !empty_o;
      assign pop_data_o = mem_q[read_ptr_q];
    end

    assign enter = store;
    assign leave = fetch;

    always_ff @(posedge clk_i) begin
      if (store) mem_q[write_ptr_q] <= push_data_i;
    end

  end else begin : gen_ram
    logic [CountBits-1:0] stored_q;
    logic [ DataBits-1:0] ram_rdata;
    logic [          1:0] buffered;

    if (FallThrough) begin : gen_no_fall_through
      $error("tcl_fifo: FallThrough needs flop storage");
    end

    // Entries still in the RAM; the rest sit in the output buffer or are on their way
    assign store = push;
    assign enter = push;
    assign leave = pop;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stored_q <= '0;
      end else if (clear_i) begin
        stored_q <= '0;
      end else begin
        if (store && !fetch) stored_q <= stored_q + 1'b1;
        else if (!store && fetch) stored_q <= stored_q - 1'b1;
      end
    end

    // Write and read never meet on one entry, because an entry is read only
    // after the cycle in which it was written.
    tcl_ram_1r1w #(
        .Words          (Depth),
        .Bits           (DataBits),
        .ReadDuringWrite(tcl_common_pkg::RdwUndefined)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (store),
        .waddr_i(write_ptr_q),
        .wdata_i(push_data_i),
        .re_i   (fetch),
        .raddr_i(read_ptr_q),
        .rdata_o(ram_rdata)
    );

    if (Prefetch) begin : gen_prefetch
      tcl_prefetch_buffer #(
          .T        (T),
          .FrontBits(FrontBits)
      ) u_buffer (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (clear_i),
          .available_i(stored_q != '0),
          .fetch_o    (fetch),
          .rdata_i    (T'(ram_rdata)),
          .valid_o    (pop_valid_o),
          .data_o     (pop_data_o),
          .pop_i      (pop),
          .buffered_o (buffered)
      );
    end else begin : gen_read_buffer
      tcl_read_buffer #(
          .T(T)
      ) u_buffer (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (clear_i),
          .available_i(stored_q != '0),
          .fetch_o    (fetch),
          .rdata_i    (T'(ram_rdata)),
          .valid_o    (pop_valid_o),
          .data_o     (pop_data_o),
          .pop_i      (pop),
          .buffered_o (buffered)
      );
    end
  end

`ifndef SYNTHESIS
  if (2 ** CountBits - 1 > Depth) begin : gen_count_check
    count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth));
  end

  if (!FallThrough) begin : gen_registered_checks
    no_pop_when_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> !pop_valid_o);

    pop_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_valid_o && !pop_ready_i && !clear_i |=> pop_valid_o && $stable(
        pop_data_o
    ));
  end

  if (UseRam) begin : gen_ram_checks
    ram_accounting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CountBits'(gen_ram.stored_q) + CountBits'(gen_ram.buffered) == count_q);
  end
`endif

  if (Depth < 1) begin : gen_bad_depth
    $error("tcl_fifo: Depth must be at least one");
  end

endmodule
