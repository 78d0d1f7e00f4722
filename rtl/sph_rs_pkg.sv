// Reservation station types

package sph_rs_pkg;
  import sph_pkg::*;

  // Source slots of an entry
  localparam int NumSrc = 3;
  localparam int SrcVs1 = 0;
  localparam int SrcVs2 = 1;
  localparam int SrcVs3 = 2;

  // Entries held by one context
  localparam int RsCountW = $clog2(RsEntries + 1);

  // Entry kinds
  typedef enum logic [1:0] {
    KindArith,
    KindLoad,
    KindStore
  } rs_kind_e;

  // Static part of an entry, written at dispatch
  typedef struct packed {
    rs_kind_e kind;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    op_e op;
    fu_e fu;
    logic sew64;
    logic [2:0] frm;
    logic masked;
    logic [2:0] uop_idx;
    preg_t vd;
    logic [NumSrc-1:0] src_valid;
    preg_t [NumSrc-1:0] src;
    xlen_t scalar;
  } rs_info_t;

  // Whole entry as loaded at dispatch
  typedef struct packed {
    rs_info_t info;
    logic [NumSrc-1:0][RowsPerReg-1:0] src_ready;
    logic mask_seen;
    logic [RowsPerReg-1:0] post_seen;
    lg_halves_t [RowsPerReg-1:0] active;
  } rs_slot_t;

  // Mask bits of the lane group slice, one set per SEW
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    rob_idx_t rob;
    lg_halves_t [RowsPerReg-1:0] sew64_bits;
    lg_halves_t [RowsPerReg-1:0] sew32_bits;
  } rs_mask_t;

endpackage
