// ============================================================================
// ncv_lsu_pkg.sv
// Types between the address unit and the memory engines
// ============================================================================

package ncv_lsu_pkg;

  import ncv_pkg::*;

  localparam int unsigned LdRowW = $clog2(NcvCfg.load_beats);

  // Address unit to memory engines, one element or burst per transfer
  typedef struct packed {
    rob_id_t              rob_id;
    logic                 is_store;
    logic                 first;
    logic                 last;
    logic [PaddrW-1:0]    paddr;
    logic [1:0]           beats_m1;
    logic [AxiStrbW-1:0]  strb;
    elem_idx_t            elem;
    logic                 fault;
    exc_cause_e           cause;
  } lsu_req_t;

  // Memory engines to address unit
  typedef struct packed {
    logic                 row_free;
    logic [LdRowW-1:0]    rows_free;
  } lsu_rsp_t;

endpackage
