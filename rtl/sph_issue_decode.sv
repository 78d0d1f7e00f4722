// Instruction decode

module sph_issue_decode
  import sph_pkg::*;
  import sph_issue_pkg::*;
(
    // Offered instruction
    input core_issue_t issue_i,

    // Speculative vector state
    input vtype_t vtype_i,
    input logic   vill_i,
    input vl_t    vl_i,
    input vstart_t vstart_i,

    input moq_idx_t moq_i,

    // Queue entry and memory descriptor
    output iq_entry_t entry_o,
    output logic      mem_opcode_o,
    output logic      desc_valid_o,
    output mem_desc_t desc_o,

    // State updates
    output logic   vset_o,
    output vtype_t vset_vtype_o,
    output logic   vset_vill_o,
    output vl_t    vset_vl_o,
    output logic   vstart_we_o,
    output vstart_t vstart_o
);

  import sph_issue_decode_pkg::*;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic vm;
  areg_t field_vd;
  areg_t field_vs1;
  areg_t field_vs2;
  logic sew64;

  assign opcode = issue_i.insn[6:0];
  assign funct3 = issue_i.insn[14:12];
  assign vm = issue_i.insn[25];
  assign field_vd = issue_i.insn[11:7];
  assign field_vs1 = issue_i.insn[19:15];
  assign field_vs2 = issue_i.insn[24:20];
  assign sew64 = vtype_i.vsew[0];

  // Integer and FP arithmetic
  logic  arith_legal;
  op_e   arith_op;
  fu_e   arith_fu;
  logic  arith_vv;
  logic  arith_read_vs2;
  logic  arith_accumulate;
  xlen_t arith_scalar;

  sph_issue_decode_arith u_arith (
      .issue_i           (issue_i),
      .vtype_i           (vtype_i),
      .vill_i            (vill_i),
      .arith_legal_o     (arith_legal),
      .arith_op_o        (arith_op),
      .arith_fu_o        (arith_fu),
      .arith_vv_o        (arith_vv),
      .arith_read_vs2_o  (arith_read_vs2),
      .arith_accumulate_o(arith_accumulate),
      .arith_scalar_o    (arith_scalar)
  );

  // Other OP-V forms
  logic scalar_legal;
  op_e scalar_op;
  logic cmp_legal;
  op_e cmp_op;
  fu_e cmp_fu;
  logic red_legal;
  op_e red_op;
  logic mlog_legal;
  op_e mlog_op;
  logic gather_legal;
  logic [2:0] gather_last;
  logic compress_legal;
  logic merge_legal;
  logic mvsx_legal;
  logic mvnr_legal;
  logic [1:0] mvnr_log;

  sph_issue_decode_opv u_opv (
      .issue_i         (issue_i),
      .vtype_i         (vtype_i),
      .vill_i          (vill_i),
      .vstart_i        (vstart_i),
      .arith_vv_i      (arith_vv),
      .scalar_legal_o  (scalar_legal),
      .scalar_op_o     (scalar_op),
      .cmp_legal_o     (cmp_legal),
      .cmp_op_o        (cmp_op),
      .cmp_fu_o        (cmp_fu),
      .red_legal_o     (red_legal),
      .red_op_o        (red_op),
      .mlog_legal_o    (mlog_legal),
      .mlog_op_o       (mlog_op),
      .gather_legal_o  (gather_legal),
      .gather_last_o   (gather_last),
      .compress_legal_o(compress_legal),
      .merge_legal_o   (merge_legal),
      .mvsx_legal_o    (mvsx_legal),
      .mvnr_legal_o    (mvnr_legal),
      .mvnr_log_o      (mvnr_log)
  );

  // vset and vector CSRs
  logic cfg_hit;
  vtype_t cfg_vtype;
  logic cfg_vill;
  vl_t cfg_vl;
  logic csr_legal;
  logic csr_vstart_write;
  xlen_t csr_old;
  vstart_t csr_vstart;

  sph_issue_decode_cfg u_cfg (
      .issue_i           (issue_i),
      .vtype_i           (vtype_i),
      .vill_i            (vill_i),
      .vl_i              (vl_i),
      .vstart_i          (vstart_i),
      .cfg_hit_o         (cfg_hit),
      .cfg_vtype_o       (cfg_vtype),
      .cfg_vill_o        (cfg_vill),
      .cfg_vl_o          (cfg_vl),
      .csr_legal_o       (csr_legal),
      .csr_vstart_write_o(csr_vstart_write),
      .csr_old_o         (csr_old),
      .csr_vstart_o      (csr_vstart)
  );

  // Loads, stores and fences
  logic mem_legal;
  logic mem_store;
  logic mem_indexed;
  logic mem_eew64;
  logic mem_fof;
  logic mask_legal;
  vl_t mask_bytes;
  logic fence_hit;
  logic elem64;
  vl_t eff_vl;
  vstart_t eff_vstart;

  sph_issue_decode_mem u_mem (
      .issue_i      (issue_i),
      .vtype_i      (vtype_i),
      .vill_i       (vill_i),
      .vl_i         (vl_i),
      .vstart_i     (vstart_i),
      .mem_legal_o  (mem_legal),
      .mem_store_o  (mem_store),
      .mem_indexed_o(mem_indexed),
      .mem_eew64_o  (mem_eew64),
      .mem_fof_o    (mem_fof),
      .mask_legal_o (mask_legal),
      .mask_bytes_o (mask_bytes),
      .fence_hit_o  (fence_hit),
      .mem_opcode_o (mem_opcode_o),
      .elem64_o     (elem64),
      .eff_vl_o     (eff_vl),
      .eff_vstart_o (eff_vstart),
      .desc_o       (desc_o)
  );

  // Split the register group at vstart and vl
  logic body_empty;
  vl_t vl_last;
  logic [2:0] uop_first;
  logic [2:0] uop_last;

  assign body_empty = (eff_vstart >= vstart_t'(eff_vl));
  assign vl_last = eff_vl - vl_t'(1);
  assign uop_first = elem64 ? eff_vstart[ElemShift-1+:3] : eff_vstart[ElemShift+:3];
  assign uop_last = elem64 ? vl_last[ElemShift-1+:3] : vl_last[ElemShift+:3];

  // Bits past the group only matter when the body is empty
  logic vl_last_unused;

  assign vl_last_unused = ^vl_last;

  // Lengths of the forms that do not follow vl
  vl_t mvsx_vl;
  vl_t mvnr_vl;
  logic mvsx_empty;
  logic mvnr_empty;
  logic [2:0] mvnr_last;

  assign mvsx_vl = (vl_i != '0) ? vl_t'(1) : '0;
  assign mvnr_vl = (sew64 ? vl_t'(MaxElemsPerReg / 2) : vl_t'(MaxElemsPerReg)) << mvnr_log;
  assign mvsx_empty = (vstart_i >= vstart_t'(mvsx_vl));
  assign mvnr_empty = (vstart_i >= vstart_t'(mvnr_vl));
  assign mvnr_last = 3'((4'd1 << mvnr_log) - 4'd1);

  // Build the queue entry
  logic is_v;
  logic arith_sel;
  logic scalar_sel;
  logic cmp_sel;
  logic red_sel;
  logic mlog_sel;
  logic merge_sel;
  logic gather_sel;
  logic compress_sel;
  logic mvsx_sel;
  logic mvnr_sel;
  logic cfg_sel;

  assign is_v = (opcode == OpcodeV);
  assign arith_sel = is_v && arith_legal;
  assign scalar_sel = is_v && scalar_legal;
  assign cmp_sel = is_v && cmp_legal;
  assign red_sel = is_v && red_legal;
  assign mlog_sel = is_v && mlog_legal;
  assign merge_sel = is_v && merge_legal;
  assign gather_sel = is_v && gather_legal;
  assign compress_sel = is_v && compress_legal;
  assign mvsx_sel = is_v && mvsx_legal;
  assign mvnr_sel = is_v && mvnr_legal;
  assign cfg_sel = is_v && cfg_hit;

  always_comb begin
    entry_o = '0;
    entry_o.kind = KindSingle;
    entry_o.frm = issue_i.frm;
    entry_o.tag = issue_i.tag;
    entry_o.moq = moq_i;
    entry_o.vd = field_vd;
    entry_o.vs1 = field_vs1;
    entry_o.vs2 = field_vs2;
    entry_o.vl = eff_vl;
    entry_o.vstart = eff_vstart;
    entry_o.vstart_write = vstart_we_o;
    entry_o.vstart_next = vstart_o;
    entry_o.sew64 = elem64;
    entry_o.uop_first = uop_first;
    entry_o.uop_last = uop_last;
    if (arith_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindArith;
      entry_o.op = arith_op;
      entry_o.fu = arith_fu;
      entry_o.masked = !vm;
      entry_o.vs1_valid = arith_vv;
      entry_o.vs2_valid = arith_read_vs2;
      entry_o.accumulate = arith_accumulate;
      entry_o.scalar = arith_scalar;
    end else if (scalar_sel) begin
      entry_o.kind = KindScalar;
      entry_o.op = scalar_op;
      entry_o.fu = FuXlu;
      entry_o.masked = !vm;
      entry_o.vs2_valid = 1'b1;
      entry_o.scalar = XlenW'(vl_i);

      // An empty vcpop.m or vfirst.m answers at decode
      if ((vl_i == '0) && ((scalar_op == OpCpop) || (scalar_op == OpFirst))) begin
        entry_o.kind = KindSingle;
        entry_o.has_scalar = 1'b1;
        entry_o.scalar = (scalar_op == OpFirst) ? '1 : '0;
      end
    end else if (cmp_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindCompare;
      entry_o.op = cmp_op;
      entry_o.fu = cmp_fu;
      entry_o.masked = !vm;
      entry_o.vs1_valid = arith_vv;
      entry_o.vs2_valid = 1'b1;
      entry_o.scalar = arith_scalar;
    end else if (red_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindReduce;
      entry_o.op = red_op;
      entry_o.fu = FuXlu;
      entry_o.masked = !vm;
      entry_o.vs1_valid = 1'b1;
      entry_o.vs2_valid = 1'b1;
    end else if (mlog_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindMaskLogic;
      entry_o.op = mlog_op;
      entry_o.fu = FuAlu;
      entry_o.vs1_valid = 1'b1;
      entry_o.vs2_valid = 1'b1;
      entry_o.scalar = XlenW'({vl_t'(vstart_i), vl_i});
      entry_o.uop_first = '0;
      entry_o.uop_last = '0;
    end else if (gather_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindGather;
      entry_o.op = arith_vv ? OpRgather : OpRgatherX;
      entry_o.fu = FuXlu;
      entry_o.masked = !vm;
      entry_o.vs1_valid = arith_vv;
      entry_o.vs2_valid = 1'b1;
      entry_o.scalar = (funct3 == Opivi) ? XlenW'(field_vs1) : issue_i.rs1;
      entry_o.uop_first = '0;
      entry_o.uop_last = gather_last;
    end else if (compress_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindGather;
      entry_o.op = OpCompress;
      entry_o.fu = FuXlu;
      entry_o.vs1_valid = 1'b1;
      entry_o.vs2_valid = 1'b1;
      entry_o.scalar = XlenW'(vl_i);
      entry_o.uop_first = '0;
      entry_o.uop_last = gather_last;
    end else if (merge_sel) begin
      entry_o.kind = body_empty ? KindSingle : KindMerge;
      entry_o.op = OpMerge;
      entry_o.fu = FuAlu;
      entry_o.masked = 1'b1;
      entry_o.vs1_valid = arith_vv;
      entry_o.vs2_valid = 1'b1;
      entry_o.scalar = arith_scalar;
    end else if (mvsx_sel) begin
      entry_o.kind = mvsx_empty ? KindSingle : KindArith;
      entry_o.op = OpMv;
      entry_o.fu = FuAlu;
      entry_o.scalar = arith_scalar;
      entry_o.vl = mvsx_vl;
      entry_o.uop_first = '0;
      entry_o.uop_last = '0;
    end else if (mvnr_sel) begin
      entry_o.kind = mvnr_empty ? KindSingle : KindArith;
      entry_o.op = OpMv;
      entry_o.fu = FuAlu;
      entry_o.vs1_valid = 1'b1;
      entry_o.vs1 = field_vs2;
      entry_o.vl = mvnr_vl;
      entry_o.uop_last = mvnr_last;
    end else if (mem_legal) begin
      entry_o.kind = body_empty ? KindSingle : (mem_store ? KindStore : KindLoad);
      entry_o.op = mem_store ? OpStore : OpLoad;
      entry_o.fu = mem_store ? FuStore : FuLoad;
      entry_o.idx_valid = mem_indexed;
      entry_o.idx64 = mem_eew64;
      entry_o.masked = !vm;

      // Bound a mask load by bytes, first byte in [31:16] and end in [15:0]
      if (mask_legal && !mem_store) entry_o.scalar = XlenW'({16'(vstart_i), 16'(mask_bytes)});
      entry_o.fof = mem_fof && !body_empty;
    end else if (fence_hit) begin
      entry_o.kind = KindFence;
      entry_o.op   = OpFence;
      entry_o.fu   = FuNone;
    end else if (cfg_sel) begin
      entry_o.op = OpVset;
      entry_o.vset = 1'b1;
      entry_o.vtype = cfg_vtype;
      entry_o.vill = cfg_vill;
      entry_o.vl = cfg_vl;
    end else if (csr_legal) begin
      entry_o.op = OpCsr;
      entry_o.has_scalar = 1'b1;
      entry_o.scalar = csr_old;
    end else begin
      entry_o.op   = OpIllegal;
      entry_o.trap = 1'b1;
    end
    if (!(entry_o.kind inside {KindArith, KindLoad, KindStore, KindCompare, KindReduce,
                               KindMerge, KindGather})) begin
      entry_o.uop_first = '0;
      entry_o.uop_last  = '0;
    end
  end

  // Send a descriptor for every access with a body and every fence
  assign desc_valid_o = (mem_legal && !body_empty) || fence_hit;

  // Update vtype, vl and vstart
  assign vset_o = cfg_sel;
  assign vset_vtype_o = cfg_vtype;
  assign vset_vill_o = cfg_vill;
  assign vset_vl_o = cfg_vl;
  assign vstart_we_o = arith_sel || scalar_sel || cmp_sel || red_sel || mlog_sel || merge_sel ||
      gather_sel || compress_sel ||
      mvsx_sel ||
      mvnr_sel || mem_legal || cfg_sel || csr_vstart_write;
  assign vstart_o = csr_legal ? csr_vstart : '0;

endmodule
