// Issue unit internal types

package sph_issue_pkg;
  import sph_pkg::*;

  // Instruction classes after decode
  typedef enum logic [3:0] {
    KindSingle,
    KindArith,
    KindLoad,
    KindStore,
    KindFence,
    KindScalar,
    KindCompare,
    KindReduce,
    KindMaskLogic,
    KindMerge,
    KindGather
  } kind_e;

  // log2 of the elements in one register at EEW 32
  localparam int ElemShift = $clog2(MaxElemsPerReg);

  // Decoded instruction, one instruction queue entry
  // KindSingle covers vset, CSR accesses, illegal instructions and instructions whose
  // micro-ops are all dropped. It takes one ROB entry and is never sent to a receiver.
  typedef struct packed {
    kind_e kind;
    op_e op;
    fu_e fu;
    logic masked;
    logic sew64;
    logic [2:0] frm;
    areg_t vd;
    logic vs1_valid;
    areg_t vs1;
    logic vs2_valid;
    areg_t vs2;
    logic accumulate;
    logic idx_valid;
    logic idx64;
    logic [2:0] uop_first;
    logic [2:0] uop_last;
    vl_t vl;
    vstart_t vstart;
    logic vstart_write;
    vstart_t vstart_next;
    xlen_t scalar;
    moq_idx_t moq;
    logic [CoreTagW-1:0] tag;
    logic trap;
    logic vset;
    logic fof;
    vtype_t vtype;
    logic vill;
    logic has_scalar;
  } iq_entry_t;

  // Cracked micro-op waiting for rename, architectural register numbers
  typedef struct packed {
    logic to_rs;
    logic to_lsq;
    logic to_xlu;
    logic wait_lg;
    logic wait_lsq;
    logic wait_xlu;
    op_e op;
    fu_e fu;
    logic sew64;
    logic [2:0] frm;
    logic masked;
    logic [2:0] uop_idx;
    logic first;
    logic last;
    logic vd_valid;
    areg_t vd;
    logic old_valid;
    logic vs1_valid;
    areg_t vs1;
    logic vs2_valid;
    areg_t vs2;
    logic vs3_valid;
    logic idx_valid;
    row_t idx_first_row;
    logic [3:0] idx_rows;
    logic store;
    logic mem;
    xlen_t scalar;
    reg_elem_t body_start;
    reg_elem_t body_end;
    moq_idx_t moq;
    logic [CoreTagW-1:0] tag;
    logic trap;
    logic vset;
    logic fof;
    vtype_t vtype;
    logic vill;
    vl_t vl;
    logic vstart_write;
    vstart_t vstart_next;
    logic has_scalar;
  } crack_uop_t;

endpackage
