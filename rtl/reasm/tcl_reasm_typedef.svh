// Records passed between the reassembly engine's submodules

`ifndef TCL_REASM_TYPEDEF_SVH
`define TCL_REASM_TYPEDEF_SVH

// What the R sequencer needs of a finished tag, written once when the tag is done
`define TCL_TYPEDEF_REASM_DONE(name, id_bits, cell_bits) \
  typedef struct packed { \
    logic [(id_bits)-1:0] id; \
    tcl_pkg::tcl_req_kind_e kind; \
    logic flush; \
    logic write; \
    logic crs_visible; \
    logic [8:0] beats; \
    logic [5:0] first_offset; \
    logic [2:0] size; \
    logic last; \
    logic [tcl_pkg::PieceCellBits-1:0] cells; \
    logic [(cell_bits)-1:0] head; \
    logic [(cell_bits)-1:0] second; \
    logic [tcl_pkg::PieceCellBits-1:0] count; \
    tcl_pkg::tcl_fail_e fail; \
    logic quarantine; \
  } name;

// Cell list of one tag
`define TCL_TYPEDEF_REASM_LIST(name, cell_bits) \
  typedef struct packed { \
    logic [(cell_bits)-1:0] head; \
    logic [(cell_bits)-1:0] second; \
    logic [(cell_bits)-1:0] tail; \
    logic [(cell_bits)-1:0] prev_tail; \
    logic [tcl_pkg::PieceCellBits-1:0] count; \
  } name;

`endif
