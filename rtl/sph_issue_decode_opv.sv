// Decode of compares, reductions, mask logic, permutes and moves

module sph_issue_decode_opv
  import sph_pkg::*;
  import sph_issue_decode_pkg::*;
(
    input core_issue_t issue_i,
    input vtype_t      vtype_i,
    input logic        vill_i,
    input vstart_t     vstart_i,
    input logic        arith_vv_i,

    output logic       scalar_legal_o,
    output op_e        scalar_op_o,
    output logic       cmp_legal_o,
    output op_e        cmp_op_o,
    output fu_e        cmp_fu_o,
    output logic       red_legal_o,
    output op_e        red_op_o,
    output logic       mlog_legal_o,
    output op_e        mlog_op_o,
    output logic       gather_legal_o,
    output logic [2:0] gather_last_o,
    output logic       compress_legal_o,
    output logic       merge_legal_o,
    output logic       mvsx_legal_o,
    output logic       mvnr_legal_o,
    output logic [1:0] mvnr_log_o
);

  logic [31:0] insn;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic vm;
  areg_t field_vd;
  areg_t field_vs1;
  areg_t field_vs2;
  logic [1:0] lmul_log;

  assign insn = issue_i.insn;
  assign funct3 = insn[14:12];
  assign funct6 = insn[31:26];
  assign vm = insn[25];
  assign field_vd = insn[11:7];
  assign field_vs1 = insn[19:15];
  assign field_vs2 = insn[24:20];
  assign lmul_log = vtype_i.vlmul[1:0];
  // Fields that the other decoders read
  logic unused_fields;

  assign unused_fields = ^{insn[6:0], issue_i.rs1, issue_i.rs2, issue_i.fscalar, issue_i.tag,
                          vtype_i.vma, vtype_i.vta, vtype_i.vsew[0]};
  logic arith_vv;

  assign arith_vv = arith_vv_i;

  // Scalar results: vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m
  logic scalar_hit;
  op_e  scalar_op;
  logic scalar_legal;

  always_comb begin
    scalar_hit = 1'b0;
    scalar_op  = OpMvXs;
    if ((funct3 == Opmvv) && (funct6 == F6Wxunary0)) begin
      unique case (field_vs1)
        '0: scalar_hit = vm;
        Vs1Cpop: begin
          scalar_hit = (vstart_i == '0);
          scalar_op  = OpCpop;
        end
        Vs1First: begin
          scalar_hit = (vstart_i == '0);
          scalar_op  = OpFirst;
        end
        default: ;
      endcase
    end else if ((funct3 == Opfvv) && (funct6 == F6Wxunary0) && (field_vs1 == '0)) begin
      scalar_hit = vm && !frm_reserved(issue_i.frm);
      scalar_op  = OpFmvFs;
    end
  end

  assign scalar_legal = scalar_hit && !vill_i;

  // Compares, packed into one mask register by the cross-lane unit
  logic cmp_hit;
  op_e  cmp_op;
  fu_e  cmp_fu;
  logic cmp_legal;

  always_comb begin
    cmp_hit = 1'b1;
    cmp_op  = OpMseq;
    cmp_fu  = FuAlu;
    unique case (funct3)
      Opivv, Opivx, Opivi: begin
        unique case (funct6)
          F6Mseq:  cmp_op = OpMseq;
          F6Msne:  cmp_op = OpMsne;
          F6Msltu: begin
            cmp_op  = OpMsltu;
            cmp_hit = (funct3 != Opivi);
          end
          F6Mslt: begin
            cmp_op  = OpMslt;
            cmp_hit = (funct3 != Opivi);
          end
          F6Msleu: cmp_op = OpMsleu;
          F6Msle:  cmp_op = OpMsle;
          F6Msgtu: begin
            cmp_op  = OpMsgtu;
            cmp_hit = (funct3 != Opivv);
          end
          F6Msgt: begin
            cmp_op  = OpMsgt;
            cmp_hit = (funct3 != Opivv);
          end
          default: cmp_hit = 1'b0;
        endcase
      end
      Opfvv, Opfvf: begin
        cmp_fu = FuFmisc;
        unique case (funct6)
          F6Mfeq:  cmp_op = OpMfeq;
          F6Mfle:  cmp_op = OpMfle;
          F6Mflt:  cmp_op = OpMflt;
          F6Mfne:  cmp_op = OpMfne;
          F6Mfgt: begin
            cmp_op  = OpMfgt;
            cmp_hit = (funct3 == Opfvf);
          end
          F6Mfge: begin
            cmp_op  = OpMfge;
            cmp_hit = (funct3 == Opfvf);
          end
          default: cmp_hit = 1'b0;
        endcase
      end
      default: cmp_hit = 1'b0;
    endcase
  end

  // The destination is one register and may overlap any source or v0
  assign cmp_legal = cmp_hit && !vill_i && aligned(
      field_vs2, lmul_log
  ) && (!arith_vv || aligned(
      field_vs1, lmul_log
  )) && !((cmp_fu == FuFmisc) && frm_reserved(
      issue_i.frm
  ));

  // Reductions, with vs1 and vd single registers
  logic red_hit;
  op_e  red_op;
  logic red_fp;
  logic red_legal;

  always_comb begin
    red_hit = 1'b0;
    red_op  = OpRedsum;
    red_fp  = 1'b0;
    if (funct3 == Opmvv) begin
      red_hit = 1'b1;
      unique case (funct6)
        F6Redsum:  red_op = OpRedsum;
        F6Redand:  red_op = OpRedand;
        F6Redor:   red_op = OpRedor;
        F6Redxor:  red_op = OpRedxor;
        F6Redminu: red_op = OpRedminu;
        F6Redmin:  red_op = OpRedmin;
        F6Redmaxu: red_op = OpRedmaxu;
        F6Redmax:  red_op = OpRedmax;
        default:   red_hit = 1'b0;
      endcase
    end else if (funct3 == Opfvv) begin
      red_hit = 1'b1;
      red_fp  = 1'b1;
      unique case (funct6)
        F6Fredusum: red_op = OpFredusum;
        F6Fredosum: red_op = OpFredosum;
        F6Fredmin: red_op = OpFredmin;
        F6Fredmax: red_op = OpFredmax;
        default: red_hit = 1'b0;
      endcase
    end
  end

  // Reductions start at element 0 only
  assign red_legal = red_hit && !vill_i && aligned(
      field_vs2, lmul_log
  ) && (vstart_i == '0) && !(red_fp && frm_reserved(
      issue_i.frm
  ));

  // Mask-register logic on one register, body in bits
  logic mlog_hit;
  op_e  mlog_op;
  logic mlog_legal;

  always_comb begin
    mlog_hit = (funct3 == Opmvv) && vm;
    mlog_op  = OpMaskAnd;
    unique case (funct6)
      F6Mandn: mlog_op = OpMaskAndn;
      F6Mand:  mlog_op = OpMaskAnd;
      F6Mor:   mlog_op = OpMaskOr;
      F6Mxor:  mlog_op = OpMaskXor;
      F6Morn:  mlog_op = OpMaskOrn;
      F6Mnand: mlog_op = OpMaskNand;
      F6Mnor:  mlog_op = OpMaskNor;
      F6Mxnor: mlog_op = OpMaskXnor;
      default: mlog_hit = 1'b0;
    endcase
  end

  assign mlog_legal = mlog_hit && !vill_i;

  // vrgather, with vd apart from both source groups
  logic gather_hit;
  logic gather_legal;
  logic [2:0] gather_last;

  assign gather_hit = (funct6 == F6Rgather) && (funct3 inside {Opivv, Opivx, Opivi});
  assign gather_legal = gather_hit && !vill_i && aligned(
      field_vd, lmul_log
  ) && aligned(
      field_vs2, lmul_log
  ) && (!arith_vv || aligned(
      field_vs1, lmul_log
  )) && (field_vd != field_vs2) && !(arith_vv && (field_vd == field_vs1)) &&
      !(!vm && (field_vd == '0));
  assign gather_last = 3'((4'd1 << lmul_log) - 4'd1);

  // vcompress, from element 0 with vd apart from vs2 and the mask
  logic compress_hit;
  logic compress_legal;
  logic compress_mask_inside;

  assign compress_hit = (funct6 == F6Compress) && (funct3 == Opmvv) && vm;
  assign compress_mask_inside = ({1'b0, field_vs1} >= {1'b0, field_vd}) &&
      ({1'b0, field_vs1} < ({1'b0, field_vd} + (6'd1 << lmul_log)));
  assign compress_legal = compress_hit && !vill_i && aligned(
      field_vd, lmul_log
  ) && aligned(
      field_vs2, lmul_log
  ) && (field_vd != field_vs2) && !compress_mask_inside && (vstart_i == '0);

  // vmerge and vfmerge, two micro-ops per register
  logic merge_hit;
  logic merge_fp;
  logic merge_legal;

  assign merge_fp = (funct3 == Opfvf);
  assign merge_hit = !vm && (((funct6 == F6Mv) && (funct3 inside {Opivv, Opivx, Opivi})) ||
                             ((funct6 == F6Fmv) && merge_fp));
  assign merge_legal = merge_hit && !vill_i && aligned(
      field_vd, lmul_log
  ) && aligned(
      field_vs2, lmul_log
  ) && (!arith_vv || aligned(
      field_vs1, lmul_log
  )) && (field_vd != '0) && !(merge_fp && frm_reserved(
      issue_i.frm
  ));

  // Scalar into element 0: vmv.s.x and vfmv.s.f
  logic mvsx_hit;
  logic mvsx_fp;
  logic mvsx_legal;

  assign mvsx_fp = (funct3 == Opfvf);
  assign mvsx_hit = ((funct3 == Opmvx) || (funct3 == Opfvf)) && (funct6 == F6Wxunary0) && vm &&
      (field_vs2 == '0);
  assign mvsx_legal = mvsx_hit && !vill_i && !(mvsx_fp && frm_reserved(issue_i.frm));

  // Whole-register moves, n registers with n from the immediate
  logic mvnr_hit;
  logic [1:0] mvnr_log;
  logic mvnr_legal;

  always_comb begin
    mvnr_hit = (funct3 == Opivi) && (funct6 == F6Mvnr) && vm;
    mvnr_log = '0;
    unique case (field_vs1)
      5'd0: mvnr_log = 2'd0;
      5'd1: mvnr_log = 2'd1;
      5'd3: mvnr_log = 2'd2;
      5'd7: mvnr_log = 2'd3;
      default: mvnr_hit = 1'b0;
    endcase
  end

  assign mvnr_legal = mvnr_hit && !vill_i && aligned(
      field_vd, mvnr_log
  ) && aligned(
      field_vs2, mvnr_log
  );

  assign scalar_legal_o = scalar_legal;
  assign scalar_op_o = scalar_op;
  assign cmp_legal_o = cmp_legal;
  assign cmp_op_o = cmp_op;
  assign cmp_fu_o = cmp_fu;
  assign red_legal_o = red_legal;
  assign red_op_o = red_op;
  assign mlog_legal_o = mlog_legal;
  assign mlog_op_o = mlog_op;
  assign gather_legal_o = gather_legal;
  assign gather_last_o = gather_last;
  assign compress_legal_o = compress_legal;
  assign merge_legal_o = merge_legal;
  assign mvsx_legal_o = mvsx_legal;
  assign mvnr_legal_o = mvnr_legal;
  assign mvnr_log_o = mvnr_log;

endmodule
