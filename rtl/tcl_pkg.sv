// Tincal-RC shared definitions

package tcl_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned ports;
    int unsigned data_bits;
    int unsigned tags;
    int unsigned buffer_kib;
    int unsigned axi_id_bits;
    int unsigned dma_slots;
    int unsigned max_payload_bytes;
    int unsigned max_read_request_bytes;
  } tcl_cfg_t;

  function automatic tcl_cfg_t tcl_cfg_make(input int unsigned ports, input int unsigned data_bits,
                                            input int unsigned tags, input int unsigned buffer_kib,
                                            input int unsigned axi_id_bits);
    tcl_cfg_t cfg;
    cfg.ports = ports;
    cfg.data_bits = data_bits;
    cfg.tags = tags;
    cfg.buffer_kib = buffer_kib;
    cfg.axi_id_bits = axi_id_bits;
    cfg.dma_slots = 32;
    cfg.max_payload_bytes = 512;
    cfg.max_read_request_bytes = 4096;
    return cfg;
  endfunction

  localparam tcl_cfg_t TclCfgDefault = tcl_cfg_make(4, 512, 256, 64, 8);

  function automatic bit tcl_is_pow2(input int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  // Legal build ranges; checked at elaboration by the top level
  function automatic bit tcl_cfg_legal(input tcl_cfg_t cfg);
    return cfg.ports >= 1 && cfg.ports <= 8
        && (cfg.data_bits == 256 || cfg.data_bits == 512)
        && cfg.tags >= 32 && cfg.tags <= 1024 && tcl_is_pow2(cfg.tags) && cfg.buffer_kib >= 8 &&
        cfg.buffer_kib <= 256 && tcl_is_pow2(cfg.buffer_kib) && cfg.axi_id_bits >= 4 &&
        cfg.axi_id_bits <= 12 && cfg.dma_slots >= 4 && cfg.dma_slots <= 64 && tcl_is_pow2(
        cfg.dma_slots) && cfg.max_payload_bytes == 512 && cfg.max_read_request_bytes == 4096;
  endfunction

  // Derived sizes
  localparam int unsigned CellBytes = 64;
  localparam int unsigned CellBanks = 4;
  localparam int unsigned MaxPortBits = 3;
  localparam int unsigned AddrBits = 64;
  localparam int unsigned HeaderBits = 128;
  localparam int unsigned ApbAddrBits = 16;
  localparam int unsigned ApbDataBits = 32;
  localparam int unsigned MaxTagBits = 10;
  localparam int unsigned ByteCountBits = 13;
  localparam int unsigned PieceCellBits = 7;
  localparam int unsigned DwCountBits = 5;
  localparam int unsigned TickBits = 16;
  localparam int unsigned PostedSeqBits = 16;

  function automatic int unsigned tcl_tag_bits(input tcl_cfg_t cfg);
    return $clog2(cfg.tags);
  endfunction

  function automatic int unsigned tcl_cells(input tcl_cfg_t cfg);
    return cfg.buffer_kib * 1024 / CellBytes;
  endfunction

  function automatic int unsigned tcl_cell_bits(input tcl_cfg_t cfg);
    return $clog2(cfg.buffer_kib * 1024 / CellBytes);
  endfunction

  function automatic int unsigned tcl_beat_bytes(input tcl_cfg_t cfg);
    return cfg.data_bits / 8;
  endfunction

  function automatic int unsigned tcl_beat_dws(input tcl_cfg_t cfg);
    return cfg.data_bits / 32;
  endfunction

  function automatic int unsigned tcl_rows_per_cell(input tcl_cfg_t cfg);
    return CellBytes * 8 / cfg.data_bits;
  endfunction

  function automatic int unsigned tcl_port_bits(input tcl_cfg_t cfg);
    return cfg.ports > 1 ? $clog2(cfg.ports) : 1;
  endfunction

  function automatic int unsigned tcl_dma_id_bits(input tcl_cfg_t cfg);
    return MaxPortBits + $clog2(cfg.dma_slots);
  endfunction

  // TLP format and type, as the first header byte
  typedef enum logic [7:0] {
    TLP_MRD32   = 8'h00,
    TLP_MRD64   = 8'h20,
    TLP_MRDLK32 = 8'h01,
    TLP_MRDLK64 = 8'h21,
    TLP_MWR32   = 8'h40,
    TLP_MWR64   = 8'h60,
    TLP_IORD    = 8'h02,
    TLP_IOWR    = 8'h42,
    TLP_CFGRD0  = 8'h04,
    TLP_CFGWR0  = 8'h44,
    TLP_CFGRD1  = 8'h05,
    TLP_CFGWR1  = 8'h45,
    TLP_CPL     = 8'h0A,
    TLP_CPLD    = 8'h4A,
    TLP_CPLLK   = 8'h0B,
    TLP_CPLDLK  = 8'h4B
  } tcl_fmt_type_e;

  // Message TLPs: format 001 or 011, type 10rrr
  localparam logic [2:0] TlpFmtMsg = 3'b001;
  localparam logic [2:0] TlpFmtMsgData = 3'b011;
  localparam logic [1:0] TlpTypeMsgPrefix = 2'b10;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } tcl_cpl_status_e;

  // Message codes the message unit decodes
  localparam logic [7:0] MsgAssertIntA = 8'h20;
  localparam logic [7:0] MsgAssertIntB = 8'h21;
  localparam logic [7:0] MsgAssertIntC = 8'h22;
  localparam logic [7:0] MsgAssertIntD = 8'h23;
  localparam logic [7:0] MsgDeassertIntA = 8'h24;
  localparam logic [7:0] MsgDeassertIntB = 8'h25;
  localparam logic [7:0] MsgDeassertIntC = 8'h26;
  localparam logic [7:0] MsgDeassertIntD = 8'h27;
  localparam logic [7:0] MsgErrCor = 8'h30;
  localparam logic [7:0] MsgErrNonfatal = 8'h31;
  localparam logic [7:0] MsgErrFatal = 8'h33;

  // Attribute bits as carried in the header (IDO, RO, NS)
  localparam int unsigned AttrIdo = 2;
  localparam int unsigned AttrRo = 1;
  localparam int unsigned AttrNs = 0;

  // Header sideband: DW i sits in hdr[32*i +: 32], with bit 31 of a DW being bit 7 of its first
  // byte, as PCIe draws it. A 3-DW header leaves DW 3 zero.
  typedef logic [HeaderBits-1:0] tcl_tlp_hdr_t;

  function automatic logic [31:0] tcl_hdr_dw(input tcl_tlp_hdr_t hdr, input int unsigned index);
    return hdr[32*index+:32];
  endfunction

  // Common header fields
  typedef struct packed {
    logic [2:0] fmt;
    logic [4:0] kind;
    logic       tag9;
    logic [2:0] tc;
    logic       tag8;
    logic       ido;
    logic       ln;
    logic       th;
    logic       td;
    logic       ep;
    logic       ro;
    logic       ns;
    logic [1:0] at;
    logic [9:0] length;
  } tcl_hdr_dw0_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } tcl_req_dw1_t;

  typedef struct packed {
    logic [15:0]     completer_id;
    tcl_cpl_status_e status;
    logic            bcm;
    logic [11:0]     byte_count;
  } tcl_cpl_dw1_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        reserved;
    logic [6:0]  lower_addr;
  } tcl_cpl_dw2_t;

  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] device;
    logic [2:0] function_number;
    logic [3:0] reserved;
    logic [3:0] ext_register;
    logic [5:0] register_number;
    logic [1:0] reserved_low;
  } tcl_cfg_dw2_t;

  // Decoded completion header, as the receive parser hands it on
  typedef struct packed {
    logic                     with_data;
    logic                     locked;
    logic [2:0]               tc;
    logic [2:0]               attr;
    logic                     ep;
    logic [9:0]               length;
    logic [15:0]              completer_id;
    tcl_cpl_status_e          status;
    logic                     bcm;
    logic [ByteCountBits-1:0] byte_count;
    logic [15:0]              requester_id;
    logic [MaxTagBits-1:0]    tag;
    logic [6:0]               lower_addr;
  } tcl_cpl_hdr_t;

  // Request kinds after host address decode
  typedef enum logic [1:0] {
    REQ_MEM   = 2'd0,
    REQ_CFG0  = 2'd1,
    REQ_CFG1  = 2'd2,
    REQ_LOCAL = 2'd3
  } tcl_req_kind_e;

  // Tag life cycle; each state is left only by its owner
  typedef enum logic [2:0] {
    TAG_FREE        = 3'd0,
    TAG_WAITING     = 3'd1,
    TAG_COMPLETE    = 3'd2,
    TAG_FAILED      = 3'd3,
    TAG_STREAMING   = 3'd4,
    TAG_QUARANTINED = 3'd5,
    TAG_RETRY       = 3'd6
  } tcl_tag_state_e;

  // How a failed tag is answered
  typedef enum logic [2:0] {
    FAIL_NONE    = 3'd0,
    FAIL_TIMEOUT = 3'd1,
    FAIL_CHECK   = 3'd2,
    FAIL_UR      = 3'd3,
    FAIL_CA      = 3'd4,
    FAIL_CRS     = 3'd5,
    FAIL_FLUSH   = 3'd6
  } tcl_fail_e;

  // Events injected into the read-modify-write stage ahead of received completions
  typedef enum logic [1:0] {
    EVENT_EXPIRE    = 2'd0,
    EVENT_FLUSH     = 2'd1,
    EVENT_CRS_RETRY = 2'd2
  } tcl_event_e;

  // AXI encodings
  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  // Flow-control classes
  typedef enum logic [1:0] {
    FC_POSTED     = 2'd0,
    FC_NONPOSTED  = 2'd1,
    FC_COMPLETION = 2'd2
  } tcl_fc_class_e;

  localparam int unsigned FcHdrBits = 8;
  localparam int unsigned FcDataBits = 12;

  // Partner's InitFC and UpdateFC, one class per cycle; an InitFC value of zero means infinite
  typedef struct packed {
    logic                  valid;
    logic                  init;
    tcl_fc_class_e         fc_class;
    logic [FcHdrBits-1:0]  hdr;
    logic [FcDataBits-1:0] data;
  } tcl_fc_update_t;

  // Our credits freed this cycle, per class, for the data link layer's UpdateFC
  typedef struct packed {
    logic                  posted_valid;
    logic [FcHdrBits-1:0]  posted_hdr;
    logic [FcDataBits-1:0] posted_data;
    logic                  nonposted_valid;
    logic [FcHdrBits-1:0]  nonposted_hdr;
    logic [FcDataBits-1:0] nonposted_data;
  } tcl_fc_release_t;

  // Our initial advertisement; completion credits are infinite (zero)
  typedef struct packed {
    logic [FcHdrBits-1:0]  posted_hdr;
    logic [FcDataBits-1:0] posted_data;
    logic [FcHdrBits-1:0]  nonposted_hdr;
    logic [FcDataBits-1:0] nonposted_data;
    logic [FcHdrBits-1:0]  completion_hdr;
    logic [FcDataBits-1:0] completion_data;
  } tcl_fc_advert_t;

  // APB4 register port
  typedef struct packed {
    logic [ApbAddrBits-1:0] paddr;
    logic [2:0]             pprot;
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [ApbDataBits-1:0] pwdata;
    logic [3:0]             pstrb;
  } tcl_apb_req_t;

  typedef struct packed {
    logic                   pready;
    logic [ApbDataBits-1:0] prdata;
    logic                   pslverr;
  } tcl_apb_resp_t;

  // Interrupt-message records
  typedef enum logic [3:0] {
    IRQ_MSI          = 4'd0,
    IRQ_INTX         = 4'd1,
    IRQ_ERR_COR      = 4'd2,
    IRQ_ERR_NONFATAL = 4'd3,
    IRQ_ERR_FATAL    = 4'd4,
    IRQ_EVENT        = 4'd5
  } tcl_irq_kind_e;

  typedef struct packed {
    tcl_irq_kind_e          kind;
    logic [MaxPortBits-1:0] port;
    logic [15:0]            requester_id;
    logic [AddrBits-1:0]    address;
    logic [31:0]            data;
  } tcl_irq_record_t;

  // Encoded sizes as PCIe Device Control holds them: 128 << code
  function automatic logic [12:0] tcl_size_bytes(input logic [2:0] code);
    return 13'd128 << code;
  endfunction

  localparam int unsigned OrderWeightBits = 4;

  // Per-port run-time settings from the register block
  typedef struct packed {
    logic [AddrBits-1:0]        window0_base;
    logic [AddrBits-1:0]        window0_limit;
    logic [AddrBits-1:0]        window1_base;
    logic [AddrBits-1:0]        window1_limit;
    logic                       window0_enable;
    logic                       window1_enable;
    logic [15:0]                requester_id;
    logic [7:0]                 secondary_bus;
    logic [7:0]                 subordinate_bus;
    logic [2:0]                 max_read_request;
    logic [2:0]                 max_payload;
    logic                       rcb_128;
    logic [MaxTagBits:0]        tag_limit;
    logic                       ten_bit_tags;
    logic [TickBits-1:0]        timeout_ticks;
    logic [23:0]                tick_prescaler;
    logic                       error_all_ones;
    logic                       crs_visible;
    logic [15:0]                crs_retry_delay;
    logic [7:0]                 crs_retry_limit;
    logic [OrderWeightBits-1:0] order_host_weight;
    logic [OrderWeightBits-1:0] order_peer_weight;
  } tcl_port_ctrl_t;

  // Per-port event pulses that the register block counts
  typedef struct packed {
    logic timeout;
    logic unexpected_cpl;
    logic malformed_cpl;
    logic byte_count_error;
    logic lower_addr_error;
    logic rcb_error;
    logic payload_error;
    logic poisoned_cpl;
    logic ur_cpl;
    logic ca_cpl;
    logic crs_cpl;
    logic rx_overflow;
    logic decode_error;
  } tcl_port_events_t;

  // Per-port gauges that the register block shows
  typedef struct packed {
    logic [12:0]         free_cells;
    logic [12:0]         reserved_cells;
    logic [MaxTagBits:0] outstanding_tags;
    logic                link_up;
    logic                contained;
  } tcl_port_status_t;

  // Per-port traffic pulses that the register block counts: a TLP in each direction at its eop
  // beat, with the class and payload bytes of its header, and the write engine's AW and B
  localparam int unsigned PayloadByteBits = 13;

  typedef struct packed {
    logic                       tx_tlp;
    tcl_fc_class_e              tx_class;
    logic [PayloadByteBits-1:0] tx_bytes;
    logic                       rx_tlp;
    tcl_fc_class_e              rx_class;
    logic [PayloadByteBits-1:0] rx_bytes;
    logic                       write_burst;
    logic                       write_response;
  } tcl_port_stats_t;

  // Flow-control class of a TLP from its Fmt and Type. Messages are posted, and every request
  // that is not a memory write or a message is non-posted.
  function automatic tcl_fc_class_e tcl_tlp_class(input logic with_data, input logic [4:0] kind);
    if (kind[4:3] == TlpTypeMsgPrefix) return FC_POSTED;
    if (kind[4:1] == 4'b0101) return FC_COMPLETION;
    if (kind == 5'b00000 && with_data) return FC_POSTED;
    return FC_NONPOSTED;
  endfunction

  // Payload bytes as Length gives them, 4096 for a Length of zero
  function automatic logic [PayloadByteBits-1:0] tcl_tlp_payload_bytes(input logic with_data,
                                                                       input logic [9:0] length);
    if (!with_data) return '0;
    return {length == '0, length, 2'b00};
  endfunction

  // Register sub-bus from the APB block to a unit's own registers; the unit answers in the
  // same cycle from flops
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [7:0]             offset;
    logic [ApbDataBits-1:0] wdata;
    logic [3:0]             strb;
  } tcl_reg_req_t;

  typedef struct packed {
    logic [ApbDataBits-1:0] rdata;
    logic                   error;
  } tcl_reg_resp_t;

  // A completion header rebuilt from its decoded fields, for the error log. LN, TH, TD, AT and
  // the reserved bits were not kept and read as zero.
  function automatic tcl_tlp_hdr_t tcl_cpl_hdr_encode(input tcl_cpl_hdr_t cpl);
    tcl_hdr_dw0_t dw0;
    tcl_cpl_dw1_t dw1;
    tcl_cpl_dw2_t dw2;
    dw0 = '0;
    dw0.fmt = cpl.with_data ? 3'b010 : 3'b000;
    dw0.kind = {4'b0101, cpl.locked};
    dw0.tag9 = cpl.tag[9];
    dw0.tc = cpl.tc;
    dw0.tag8 = cpl.tag[8];
    dw0.ido = cpl.attr[AttrIdo];
    dw0.ep = cpl.ep;
    dw0.ro = cpl.attr[AttrRo];
    dw0.ns = cpl.attr[AttrNs];
    dw0.length = cpl.length;
    dw1.completer_id = cpl.completer_id;
    dw1.status = cpl.status;
    dw1.bcm = cpl.bcm;
    dw1.byte_count = cpl.byte_count[11:0];
    dw2.requester_id = cpl.requester_id;
    dw2.tag = cpl.tag[7:0];
    dw2.reserved = 1'b0;
    dw2.lower_addr = cpl.lower_addr;
    return {32'h0, dw2, dw1, dw0};
  endfunction

  // Error kinds of the port error block, in register bit order
  typedef enum logic [4:0] {
    ERR_MALFORMED_TLP    = 5'd0,
    ERR_UNEXPECTED_CPL   = 5'd1,
    ERR_POISONED_CPL     = 5'd2,
    ERR_POISONED_REQ     = 5'd3,
    ERR_UR_CPL           = 5'd4,
    ERR_CA_CPL           = 5'd5,
    ERR_CRS_CPL          = 5'd6,
    ERR_TIMEOUT          = 5'd7,
    ERR_CPL_MISMATCH     = 5'd8,
    ERR_RX_OVERFLOW      = 5'd9,
    ERR_CREDIT_STALL     = 5'd10,
    ERR_DMA_AXI_ERROR    = 5'd11,
    ERR_LINK_DOWN        = 5'd12,
    ERR_UNSUPPORTED_REQ  = 5'd13,
    ERR_MSG_ERR_COR      = 5'd14,
    ERR_MSG_ERR_NONFATAL = 5'd15,
    ERR_MSG_ERR_FATAL    = 5'd16
  } tcl_err_kind_e;

  localparam int unsigned ErrKinds = 17;

  // One error report per source and cycle: a bit per kind and the header of the TLP at fault
  typedef struct packed {
    logic [ErrKinds-1:0] kinds;
    tcl_tlp_hdr_t        hdr;
  } tcl_err_report_t;

  // Error sources of a port; when several log in one cycle the lowest index wins
  localparam int unsigned ErrSources = 9;
  localparam int unsigned ErrSrcParser = 0;
  localparam int unsigned ErrSrcReasm = 1;
  localparam int unsigned ErrSrcCredits = 2;
  localparam int unsigned ErrSrcQueues = 3;
  localparam int unsigned ErrSrcInbound = 4;
  localparam int unsigned ErrSrcDmaWrite = 5;
  localparam int unsigned ErrSrcDmaRead = 6;
  localparam int unsigned ErrSrcLink = 7;
  localparam int unsigned ErrSrcPeer = 8;

  // Containment states as CONTAIN_STATUS shows them
  typedef enum logic [1:0] {
    CONTAIN_RUNNING   = 2'd0,
    CONTAIN_FLUSHING  = 2'd1,
    CONTAIN_CONTAINED = 2'd2
  } tcl_contain_state_e;

  // Interrupt record data fields: INTx pin and level, and the event codes
  localparam int unsigned IrqIntxLevel = 8;
  localparam int unsigned IrqEventContain = 16;
  localparam int unsigned IrqEventSeverityLow = 8;

  // Configuration-space DW carried with a non-posted header (CfgWr); other requests leave it unused
  typedef logic [31:0] tcl_np_data_t;

  // Inbound requests as the receive parser queues them
  typedef enum logic [2:0] {
    IB_MEM_WRITE   = 3'd0,
    IB_MEM_READ    = 3'd1,
    IB_MSG_INTX    = 3'd2,
    IB_MSG_ERR     = 3'd3,
    IB_UNSUPPORTED = 3'd4,
    IB_PEER_WRITE  = 3'd5,
    IB_PEER_REFUSE = 3'd6
  } tcl_ib_kind_e;

  // Posted queue entry, pushed once the whole TLP is buffered. Drop marks a Length found broken
  // at the last beat, and beats counts the payload beats queued with it.
  typedef struct packed {
    tcl_tlp_hdr_t hdr;
    tcl_ib_kind_e kind;
    logic         drop;
    logic [5:0]   beats;
  } tcl_ib_posted_t;

  // Non-posted queue entry with the inbound posted number current at its arrival
  typedef struct packed {
    tcl_tlp_hdr_t             hdr;
    tcl_ib_kind_e             kind;
    logic [PostedSeqBits-1:0] barrier;
  } tcl_ib_np_t;

  // Error pulses of the receive parser, with the header of the TLP at fault
  typedef struct packed {
    logic         malformed_tlp;
    logic         unsupported_req;
    logic         poisoned_req;
    logic         late_dropped;
    tcl_tlp_hdr_t hdr;
  } tcl_rx_errors_t;

  // Error pulses of the inbound engine, with the header of the request at fault
  typedef struct packed {
    logic         unsupported_req;
    logic         dma_axi_error;
    logic         msg_err_cor;
    logic         msg_err_nonfatal;
    logic         msg_err_fatal;
    tcl_tlp_hdr_t hdr;
  } tcl_ib_errors_t;

  // Global DMA and MSI windows, on a 4 KiB grid with inclusive limits
  typedef struct packed {
    logic                dma_enable;
    logic [AddrBits-1:0] dma_base;
    logic [AddrBits-1:0] dma_limit;
    logic                msi_enable;
    logic [AddrBits-1:0] msi_base;
    logic [AddrBits-1:0] msi_limit;
    logic                write_order;
    logic [3:0]          granule;
  } tcl_ib_ctrl_t;

  // Device read handed from the inbound engine to its completer. Offsets are within the 4 KiB
  // page of the request: start is the first byte and finish the byte after the last. An AXI
  // read also carries its burst address and length.
  typedef struct packed {
    logic [15:0]           requester_id;
    logic [MaxTagBits-1:0] tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic                  axi;
    logic                  zero;
    tcl_cpl_status_e       status;
    logic [12:0]           start;
    logic [12:0]           finish;
    logic [AddrBits-1:0]   addr;
    logic [7:0]            len;
  } tcl_ib_read_t;

  localparam int unsigned DmaWeightBits = 4;
  // Read slot field of the DMA channels, wide enough for the largest dma_slots
  localparam int unsigned MaxDmaSlotBits = 6;
  // Outbound ordering: posted numbers are counted per source (host writes, peer writes), and
  // every non-posted or completion entry keeps one count per source as its barrier
  localparam int unsigned OrderSources = 2;
  localparam int unsigned OrderHost = 0;
  localparam int unsigned OrderPeer = 1;
  localparam int unsigned OrderSeqBits = 32;
  localparam int unsigned SourceWeightBits = 4;
  localparam int unsigned CreditStallBits = 24;
  localparam int unsigned CplBufferBytes = 8192;
  localparam int unsigned CplDwBits = 11;
  // A 4 KiB read split at every 64-byte block is 64 completions
  localparam int unsigned CplTlpBits = 7;

  typedef logic [OrderSources-1:0][OrderSeqBits-1:0] tcl_posted_count_t;

  // Lines of the outbound completion buffer, one TLP beat each
  function automatic int unsigned tcl_cpl_lines(input tcl_cfg_t cfg);
    return CplBufferBytes * 8 / cfg.data_bits;
  endfunction

endpackage
