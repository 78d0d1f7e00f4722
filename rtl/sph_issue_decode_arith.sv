// Arithmetic decode

module sph_issue_decode_arith
  import sph_pkg::*;
  import sph_issue_decode_pkg::*;
(
    input core_issue_t issue_i,
    input vtype_t      vtype_i,
    input logic        vill_i,

    output logic  arith_legal_o,
    output op_e   arith_op_o,
    output fu_e   arith_fu_o,
    output logic  arith_vv_o,
    output logic  arith_read_vs2_o,
    output logic  arith_accumulate_o,
    output xlen_t arith_scalar_o
);

  logic [31:0] insn;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic vm;
  areg_t field_vd;
  areg_t field_vs1;
  areg_t field_vs2;
  logic [1:0] lmul_log;
  logic sew64;

  assign insn = issue_i.insn;
  assign funct3 = insn[14:12];
  assign funct6 = insn[31:26];
  assign vm = insn[25];
  assign field_vd = insn[11:7];
  assign field_vs1 = insn[19:15];
  assign field_vs2 = insn[24:20];
  assign lmul_log = vtype_i.vlmul[1:0];
  assign sew64 = vtype_i.vsew[0];

  // Fields that the other decoders read
  logic unused_fields;

  assign unused_fields = ^{insn[6:0], issue_i.rs2, issue_i.tag, vtype_i.vma, vtype_i.vta};

  // Integer and FP arithmetic
  logic arith_hit;
  op_e  arith_op;
  fu_e  arith_fu;
  logic arith_fp;
  logic arith_vv;
  logic arith_read_vs2;
  logic arith_accumulate;
  logic arith_uimm;
  logic arith_legal;

  // Select the operation and its unit
  always_comb begin
    arith_hit = 1'b0;
    arith_op = OpNop;
    arith_fu = FuAlu;
    arith_fp = 1'b0;
    arith_vv = (funct3 == Opivv) || (funct3 == Opmvv) || (funct3 == Opfvv);
    arith_read_vs2 = 1'b1;
    arith_accumulate = 1'b0;
    arith_uimm = 1'b0;
    unique case (funct3)
      Opivv, Opivx, Opivi: begin
        arith_hit = 1'b1;
        unique case (funct6)
          F6Add: arith_op = OpAdd;
          F6Sub: begin
            arith_op  = OpSub;
            arith_hit = (funct3 != Opivi);
          end
          F6Rsub: begin
            arith_op  = OpRsub;
            arith_hit = (funct3 != Opivv);
          end
          F6Minu: begin
            arith_op  = OpMinu;
            arith_hit = (funct3 != Opivi);
          end
          F6Min: begin
            arith_op  = OpMin;
            arith_hit = (funct3 != Opivi);
          end
          F6Maxu: begin
            arith_op  = OpMaxu;
            arith_hit = (funct3 != Opivi);
          end
          F6Max: begin
            arith_op  = OpMax;
            arith_hit = (funct3 != Opivi);
          end
          F6And: arith_op = OpAnd;
          F6Or: arith_op = OpOr;
          F6Xor: arith_op = OpXor;
          F6Sll: begin
            arith_op   = OpSll;
            arith_uimm = 1'b1;
          end
          F6Srl: begin
            arith_op   = OpSrl;
            arith_uimm = 1'b1;
          end
          F6Sra: begin
            arith_op   = OpSra;
            arith_uimm = 1'b1;
          end
          // The masked encoding is vmerge, decoded apart
          F6Mv: begin
            arith_op = OpMv;
            arith_hit = vm && (field_vs2 == '0);
            arith_read_vs2 = 1'b0;
          end
          default: arith_hit = 1'b0;
        endcase
      end
      Opmvv, Opmvx: begin
        arith_hit = 1'b1;
        arith_fu  = FuMul;
        unique case (funct6)
          F6Mul: arith_op = OpMul;
          F6Mulh: arith_op = OpMulh;
          F6Mulhu: arith_op = OpMulhu;
          F6Mulhsu: arith_op = OpMulhsu;
          F6Macc: begin
            arith_op = OpMacc;
            arith_accumulate = 1'b1;
          end
          F6Nmsac: begin
            arith_op = OpNmsac;
            arith_accumulate = 1'b1;
          end
          F6Madd: begin
            arith_op = OpMadd;
            arith_accumulate = 1'b1;
          end
          F6Nmsub: begin
            arith_op = OpNmsub;
            arith_accumulate = 1'b1;
          end
          F6Munary0: begin
            arith_op = OpId;
            arith_fu = FuAlu;
            arith_hit = (funct3 == Opmvv) && (field_vs1 == Vs1Id) && (field_vs2 == '0);
            arith_vv = 1'b0;
            arith_read_vs2 = 1'b0;
          end
          default: arith_hit = 1'b0;
        endcase
      end
      Opfvv, Opfvf: begin
        arith_hit = 1'b1;
        arith_fu  = FuFma;
        arith_fp  = 1'b1;
        unique case (funct6)
          F6Fadd:  arith_op = OpFadd;
          F6Fsub:  arith_op = OpFsub;
          F6Frsub: begin
            arith_op  = OpFrsub;
            arith_hit = (funct3 == Opfvf);
          end
          F6Fmul:  arith_op = OpFmul;
          F6Fmacc: begin
            arith_op = OpFmacc;
            arith_accumulate = 1'b1;
          end
          F6Fnmacc: begin
            arith_op = OpFnmacc;
            arith_accumulate = 1'b1;
          end
          F6Fmsac: begin
            arith_op = OpFmsac;
            arith_accumulate = 1'b1;
          end
          F6Fnmsac: begin
            arith_op = OpFnmsac;
            arith_accumulate = 1'b1;
          end
          F6Fmadd: begin
            arith_op = OpFmadd;
            arith_accumulate = 1'b1;
          end
          F6Fnmadd: begin
            arith_op = OpFnmadd;
            arith_accumulate = 1'b1;
          end
          F6Fmsub: begin
            arith_op = OpFmsub;
            arith_accumulate = 1'b1;
          end
          F6Fnmsub: begin
            arith_op = OpFnmsub;
            arith_accumulate = 1'b1;
          end
          F6Fmin: begin
            arith_op = OpFmin;
            arith_fu = FuFmisc;
          end
          F6Fmax: begin
            arith_op = OpFmax;
            arith_fu = FuFmisc;
          end
          F6Fsgnj: begin
            arith_op = OpFsgnj;
            arith_fu = FuFmisc;
          end
          F6Fsgnjn: begin
            arith_op = OpFsgnjn;
            arith_fu = FuFmisc;
          end
          F6Fsgnjx: begin
            arith_op = OpFsgnjx;
            arith_fu = FuFmisc;
          end
          // The masked encoding is vfmerge, decoded apart
          F6Fmv: begin
            arith_op = OpMv;
            arith_fu = FuAlu;
            arith_hit = (funct3 == Opfvf) && vm && (field_vs2 == '0);
            arith_read_vs2 = 1'b0;
          end
          // Only the same-width converts, widening and narrowing stay out
          F6Funary0: begin
            arith_fu  = FuFmisc;
            arith_hit = (funct3 == Opfvv);
            arith_vv  = 1'b0;
            unique case (field_vs1)
              Vs1FcvtXuF: arith_op = OpFcvtXuF;
              Vs1FcvtXF: arith_op = OpFcvtXF;
              Vs1FcvtFXu: arith_op = OpFcvtFXu;
              Vs1FcvtFX: arith_op = OpFcvtFX;
              Vs1FcvtRtzXuF: arith_op = OpFcvtRtzXuF;
              Vs1FcvtRtzXF: arith_op = OpFcvtRtzXF;
              default: arith_hit = 1'b0;
            endcase
          end
          F6Funary1: begin
            arith_op  = OpFclass;
            arith_fu  = FuFmisc;
            arith_hit = (funct3 == Opfvv) && (field_vs1 == Vs1Fclass);
            arith_vv  = 1'b0;
          end
          default: arith_hit = 1'b0;
        endcase
      end
      default: ;
    endcase
  end

  // Check vill, group alignment, v0 overlap and the rounding mode
  assign arith_legal = arith_hit && !vill_i && aligned(
      field_vd, lmul_log
  ) && (!arith_read_vs2 || aligned(
      field_vs2, lmul_log
  )) && (!arith_vv || aligned(
      field_vs1, lmul_log
  )) && !(!vm && (field_vd == '0)) && !(arith_fp && frm_reserved(
      issue_i.frm
  ));

  // Scalar operand of the .vx, .vi and .vf forms
  logic  fscalar_boxed;
  xlen_t arith_scalar;

  assign fscalar_boxed = &issue_i.fscalar[63:32];

  always_comb begin
    unique case (funct3)
      Opivi: begin
        if (arith_uimm) begin
          arith_scalar = XlenW'(field_vs1);
        end else begin
          arith_scalar = XlenW'(signed'(field_vs1));
        end
      end
      Opfvf: begin
        if (!sew64 && !fscalar_boxed) begin
          arith_scalar = CanonicalNan32;
        end else begin
          arith_scalar = issue_i.fscalar;
        end
      end
      default: arith_scalar = issue_i.rs1;
    endcase
  end

  assign arith_op_o = arith_op;
  assign arith_fu_o = arith_fu;
  assign arith_vv_o = arith_vv;
  assign arith_read_vs2_o = arith_read_vs2;
  assign arith_accumulate_o = arith_accumulate;
  assign arith_legal_o = arith_legal;
  assign arith_scalar_o = arith_scalar;

endmodule
