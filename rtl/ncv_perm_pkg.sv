// ============================================================================
// ncv_perm_pkg.sv
// Permutation unit internal types
// ============================================================================

package ncv_perm_pkg;
  import ncv_pkg::*;

  typedef enum logic [1:0] {
    FaddSum,
    FaddMin,
    FaddMax
  } fadd_op_e;

  // Byte policy of the destination beat being written
  typedef enum logic [2:0] {
    DestNone,
    DestSlide,
    DestToVector,
    DestMaskBits,
    DestIota,
    DestReduce
  } dest_mode_e;

  // Fields of the accepted instruction, held until it completes
  typedef struct packed {
    rob_id_t              rob_id;
    eew_e                 sew;
    logic                 masked;
    logic                 vta;
    logic                 vma;
    logic                 vd_read;
    vl_t                  vl;
    elem_idx_t            vstart;
    vl_t                  vlmax;
    vl_t                  offset;
    xlen_t                scalar;
    logic                 use_scalar;
    logic [2:0]           frm;
    preg_t [MaxGroup-1:0] vd_preg;
    preg_t [MaxGroup-1:0] vs2_preg;
    preg_t [MaxGroup-1:0] vd_old_preg;
  } perm_instr_t;

endpackage
