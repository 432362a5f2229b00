// Struct typedefs whose widths follow the build configuration

`ifndef TCL_TYPEDEF_SVH
`define TCL_TYPEDEF_SVH

// AXI4 channels; the host AR user bit marks a flush read
`define TCL_TYPEDEF_AXI_AW(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [tcl_pkg::AddrBits-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
  } name;

`define TCL_TYPEDEF_AXI_W(name, data_t, strb_t) \
  typedef struct packed { \
    data_t data; \
    strb_t strb; \
    logic last; \
  } name;

`define TCL_TYPEDEF_AXI_B(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [1:0] resp; \
  } name;

`define TCL_TYPEDEF_AXI_AR(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [tcl_pkg::AddrBits-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
    logic flush; \
  } name;

`define TCL_TYPEDEF_AXI_R(name, id_t, data_t) \
  typedef struct packed { \
    id_t id; \
    data_t data; \
    logic [1:0] resp; \
    logic last; \
  } name;

`define TCL_TYPEDEF_AXI_REQ(name, aw_t, w_t, ar_t) \
  typedef struct packed { \
    aw_t aw; \
    logic aw_valid; \
    w_t w; \
    logic w_valid; \
    logic b_ready; \
    ar_t ar; \
    logic ar_valid; \
    logic r_ready; \
  } name;

`define TCL_TYPEDEF_AXI_RESP(name, b_t, r_t) \
  typedef struct packed { \
    logic aw_ready; \
    logic w_ready; \
    b_t b; \
    logic b_valid; \
    logic ar_ready; \
    r_t r; \
    logic r_valid; \
  } name;

// One beat of a TLP stream; hdr is valid on the sop beat
`define TCL_TYPEDEF_TLP_BEAT(name, data_t) \
  typedef struct packed { \
    tcl_pkg::tcl_tlp_hdr_t hdr; \
    data_t data; \
    logic sop; \
    logic eop; \
    logic [tcl_pkg::DwCountBits-1:0] dw_count; \
  } name;

// Host read as the front end hands it to a port
`define TCL_TYPEDEF_RD_REQ(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [tcl_pkg::AddrBits-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
    logic flush; \
    tcl_pkg::tcl_req_kind_e kind; \
  } name;

// R beat from a port; tag_end marks the last beat of one tag, where the merge may switch
`define TCL_TYPEDEF_RD_BEAT(name, id_t, data_t) \
  typedef struct packed { \
    id_t id; \
    data_t data; \
    logic [1:0] resp; \
    logic last; \
    logic tag_end; \
  } name;

// One read piece or configuration write as issued: what the tag keeps for checks and for the R
// sequencer; vendor_id marks a configuration read that covers the Vendor ID
`define TCL_TYPEDEF_TAG_ISSUE(name, tag_t, id_t) \
  typedef struct packed { \
    tag_t tag; \
    id_t id; \
    tcl_pkg::tcl_req_kind_e kind; \
    logic flush; \
    logic write; \
    logic vendor_id; \
    logic [8:0] beats; \
    logic [5:0] first_offset; \
    logic [2:0] size; \
    logic last; \
    logic [tcl_pkg::ByteCountBits-1:0] byte_count; \
    logic [6:0] lower_addr; \
    logic [2:0] tc; \
    logic [2:0] attr; \
    logic [tcl_pkg::PieceCellBits-1:0] cells; \
  } name;

// Completion beat from the receive parser; hdr is valid on the sop beat
`define TCL_TYPEDEF_CPL_BEAT(name, data_t) \
  typedef struct packed { \
    tcl_pkg::tcl_cpl_hdr_t hdr; \
    data_t data; \
    logic sop; \
    logic eop; \
    logic [tcl_pkg::DwCountBits-1:0] dw_count; \
  } name;

// Event for one tag, injected ahead of received completions
`define TCL_TYPEDEF_TAG_EVENT(name, tag_t) \
  typedef struct packed { \
    tcl_pkg::tcl_event_e kind; \
    tag_t tag; \
  } name;

// State write by one owner
`define TCL_TYPEDEF_TAG_WRITE(name, tag_t) \
  typedef struct packed { \
    logic valid; \
    tag_t tag; \
    tcl_pkg::tcl_tag_state_e state; \
  } name;

// Host write as the front end hands it to a port; kind is REQ_MEM, REQ_CFG0 or REQ_CFG1
`define TCL_TYPEDEF_WR_REQ(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [tcl_pkg::AddrBits-1:0] addr; \
    logic [7:0] len; \
    logic [2:0] size; \
    logic [1:0] burst; \
    tcl_pkg::tcl_req_kind_e kind; \
  } name;

// W beat routed to the port of its burst, in AW order
`define TCL_TYPEDEF_WR_DATA(name, data_t, strb_t) \
  typedef struct packed { \
    data_t data; \
    strb_t strb; \
    logic last; \
  } name;

// B from a port; ecam names the port's ECAM target under the per-ID rule
`define TCL_TYPEDEF_WR_RESP(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [1:0] resp; \
    logic ecam; \
  } name;

// Configuration write handed from the write engine to the read engine, which owns tags
`define TCL_TYPEDEF_CFG_WR(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [tcl_pkg::AddrBits-1:0] addr; \
    tcl_pkg::tcl_req_kind_e kind; \
    logic [3:0] first_be; \
    logic [31:0] data; \
  } name;

// Outcome of a configuration write, from the reassembly engine to the write engine
`define TCL_TYPEDEF_CFG_WR_DONE(name, id_t) \
  typedef struct packed { \
    id_t id; \
    logic [1:0] resp; \
  } name;

// Posted TLP beat toward the ordering queues; seq_last marks the last TLP of a posted number
`define TCL_TYPEDEF_POSTED_BEAT(name, tlp_beat_t) \
  typedef struct packed { \
    tlp_beat_t tlp; \
    logic seq_last; \
  } name;

// DMA address channel of one port; the master adds the port number, size and burst, and a
// read's slot becomes the low ID bits
`define TCL_TYPEDEF_DMA_AX(name) \
  typedef struct packed { \
    logic [tcl_pkg::AddrBits-1:0] addr; \
    logic [7:0] len; \
    logic [tcl_pkg::MaxDmaSlotBits-1:0] slot; \
  } name;

// DMA read data of one port, with the slot from the low ID bits
`define TCL_TYPEDEF_DMA_R(name, data_t) \
  typedef struct packed { \
    data_t data; \
    logic [1:0] resp; \
    logic last; \
    logic [tcl_pkg::MaxDmaSlotBits-1:0] slot; \
  } name;

`endif
