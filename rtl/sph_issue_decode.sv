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

  // Major opcodes
  localparam logic [6:0] OpcodeV = 7'b1010111;
  localparam logic [6:0] OpcodeLoadFp = 7'b0000111;
  localparam logic [6:0] OpcodeStoreFp = 7'b0100111;
  localparam logic [6:0] OpcodeSystem = 7'b1110011;
  localparam logic [6:0] OpcodeMiscMem = 7'b0001111;

  // OP-V minor opcodes
  localparam logic [2:0] Opivv = 3'b000;
  localparam logic [2:0] Opfvv = 3'b001;
  localparam logic [2:0] Opmvv = 3'b010;
  localparam logic [2:0] Opivi = 3'b011;
  localparam logic [2:0] Opivx = 3'b100;
  localparam logic [2:0] Opfvf = 3'b101;
  localparam logic [2:0] Opmvx = 3'b110;
  localparam logic [2:0] Opcfg = 3'b111;

  // funct6 values, integer
  localparam logic [5:0] F6Add = 6'b000000;
  localparam logic [5:0] F6Sub = 6'b000010;
  localparam logic [5:0] F6Rsub = 6'b000011;
  localparam logic [5:0] F6Minu = 6'b000100;
  localparam logic [5:0] F6Min = 6'b000101;
  localparam logic [5:0] F6Maxu = 6'b000110;
  localparam logic [5:0] F6Max = 6'b000111;
  localparam logic [5:0] F6And = 6'b001001;
  localparam logic [5:0] F6Or = 6'b001010;
  localparam logic [5:0] F6Xor = 6'b001011;
  localparam logic [5:0] F6Mv = 6'b010111;
  localparam logic [5:0] F6Sll = 6'b100101;
  localparam logic [5:0] F6Srl = 6'b101000;
  localparam logic [5:0] F6Sra = 6'b101001;

  // funct6 values, integer multiply
  localparam logic [5:0] F6Wxunary0 = 6'b010000;
  localparam logic [5:0] F6Munary0 = 6'b010100;
  localparam logic [5:0] F6Mulhu = 6'b100100;
  localparam logic [5:0] F6Mul = 6'b100101;
  localparam logic [5:0] F6Mulhsu = 6'b100110;
  localparam logic [5:0] F6Mulh = 6'b100111;
  localparam logic [5:0] F6Madd = 6'b101001;
  localparam logic [5:0] F6Nmsub = 6'b101011;
  localparam logic [5:0] F6Macc = 6'b101101;
  localparam logic [5:0] F6Nmsac = 6'b101111;

  // funct6 values, FP
  localparam logic [5:0] F6Fadd = 6'b000000;
  localparam logic [5:0] F6Fsub = 6'b000010;
  localparam logic [5:0] F6Fmin = 6'b000100;
  localparam logic [5:0] F6Fmax = 6'b000110;
  localparam logic [5:0] F6Fsgnj = 6'b001000;
  localparam logic [5:0] F6Fsgnjn = 6'b001001;
  localparam logic [5:0] F6Fsgnjx = 6'b001010;
  localparam logic [5:0] F6Funary0 = 6'b010010;
  localparam logic [5:0] F6Funary1 = 6'b010011;
  localparam logic [5:0] F6Fmv = 6'b010111;
  localparam logic [5:0] F6Fmul = 6'b100100;
  localparam logic [5:0] F6Frsub = 6'b100111;
  localparam logic [5:0] F6Fmadd = 6'b101000;
  localparam logic [5:0] F6Fnmadd = 6'b101001;
  localparam logic [5:0] F6Fmsub = 6'b101010;
  localparam logic [5:0] F6Fnmsub = 6'b101011;
  localparam logic [5:0] F6Fmacc = 6'b101100;
  localparam logic [5:0] F6Fnmacc = 6'b101101;
  localparam logic [5:0] F6Fmsac = 6'b101110;
  localparam logic [5:0] F6Fnmsac = 6'b101111;

  // funct6 values, compares, mask logic and reductions
  localparam logic [5:0] F6Mseq = 6'b011000;
  localparam logic [5:0] F6Msne = 6'b011001;
  localparam logic [5:0] F6Msltu = 6'b011010;
  localparam logic [5:0] F6Mslt = 6'b011011;
  localparam logic [5:0] F6Msleu = 6'b011100;
  localparam logic [5:0] F6Msle = 6'b011101;
  localparam logic [5:0] F6Msgtu = 6'b011110;
  localparam logic [5:0] F6Msgt = 6'b011111;
  localparam logic [5:0] F6Mfeq = 6'b011000;
  localparam logic [5:0] F6Mfle = 6'b011001;
  localparam logic [5:0] F6Mflt = 6'b011011;
  localparam logic [5:0] F6Mfne = 6'b011100;
  localparam logic [5:0] F6Mfgt = 6'b011101;
  localparam logic [5:0] F6Mfge = 6'b011111;
  localparam logic [5:0] F6Mandn = 6'b011000;
  localparam logic [5:0] F6Mand = 6'b011001;
  localparam logic [5:0] F6Mor = 6'b011010;
  localparam logic [5:0] F6Mxor = 6'b011011;
  localparam logic [5:0] F6Morn = 6'b011100;
  localparam logic [5:0] F6Mnand = 6'b011101;
  localparam logic [5:0] F6Mnor = 6'b011110;
  localparam logic [5:0] F6Mxnor = 6'b011111;
  localparam logic [5:0] F6Redsum = 6'b000000;
  localparam logic [5:0] F6Redand = 6'b000001;
  localparam logic [5:0] F6Redor = 6'b000010;
  localparam logic [5:0] F6Redxor = 6'b000011;
  localparam logic [5:0] F6Redminu = 6'b000100;
  localparam logic [5:0] F6Redmin = 6'b000101;
  localparam logic [5:0] F6Redmaxu = 6'b000110;
  localparam logic [5:0] F6Redmax = 6'b000111;
  localparam logic [5:0] F6Fredusum = 6'b000001;
  localparam logic [5:0] F6Fredosum = 6'b000011;
  localparam logic [5:0] F6Fredmin = 6'b000101;
  localparam logic [5:0] F6Fredmax = 6'b000111;
  localparam logic [5:0] F6Mvnr = 6'b100111;
  localparam logic [5:0] F6Rgather = 6'b001100;
  localparam logic [5:0] F6Compress = 6'b010111;

  // vs1 field of the unary encodings
  localparam logic [4:0] Vs1Id = 5'b10001;
  localparam logic [4:0] Vs1FcvtXuF = 5'b00000;
  localparam logic [4:0] Vs1FcvtXF = 5'b00001;
  localparam logic [4:0] Vs1FcvtFXu = 5'b00010;
  localparam logic [4:0] Vs1FcvtFX = 5'b00011;
  localparam logic [4:0] Vs1FcvtRtzXuF = 5'b00110;
  localparam logic [4:0] Vs1FcvtRtzXF = 5'b00111;
  localparam logic [4:0] Vs1Fclass = 5'b10000;
  localparam logic [4:0] Vs1Cpop = 5'b10000;
  localparam logic [4:0] Vs1First = 5'b10001;

  // Vector CSR numbers
  localparam logic [11:0] CsrVstart = 12'h008;
  localparam logic [11:0] CsrVl = 12'hC20;
  localparam logic [11:0] CsrVtype = 12'hC21;
  localparam logic [11:0] CsrVlenb = 12'hC22;

  localparam logic [XlenW-1:0] CanonicalNan32 = 64'h0000_0000_7fc0_0000;

  logic [31:0] insn;
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic vm;
  areg_t field_vd;
  areg_t field_vs1;
  areg_t field_vs2;

  assign insn = issue_i.insn;
  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign funct6 = insn[31:26];
  assign vm = insn[25];
  assign field_vd = insn[11:7];
  assign field_vs1 = insn[19:15];
  assign field_vs2 = insn[24:20];

  // Current group sizes
  logic [1:0] lmul_log;
  logic sew64;

  assign lmul_log = vtype_i.vlmul[1:0];
  assign sew64 = vtype_i.vsew[0];

  function automatic logic aligned(areg_t reg_num, logic [1:0] size_log);
    logic [4:0] low_mask;
    low_mask = 5'((5'd1 << size_log) - 5'd1);
    return (reg_num & low_mask) == '0;
  endfunction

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
  )) && !(!vm && (field_vd == '0)) && !(arith_fp && (issue_i.frm > 3'd4));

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
      scalar_hit = vm && (issue_i.frm <= 3'd4);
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
  )) && !((cmp_fu == FuFmisc) && (issue_i.frm > 3'd4));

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
  ) && (vstart_i == '0) && !(red_fp && (issue_i.frm > 3'd4));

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
  )) && (field_vd != '0) && !(merge_fp && (issue_i.frm > 3'd4));

  // Scalar into element 0: vmv.s.x and vfmv.s.f
  logic mvsx_hit;
  logic mvsx_fp;
  logic mvsx_legal;

  assign mvsx_fp = (funct3 == Opfvf);
  assign mvsx_hit = ((funct3 == Opmvx) || (funct3 == Opfvf)) && (funct6 == F6Wxunary0) && vm &&
      (field_vs2 == '0);
  assign mvsx_legal = mvsx_hit && !vill_i && !(mvsx_fp && (issue_i.frm > 3'd4));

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

  // vsetvli, vsetivli and vsetvl
  logic cfg_hit;
  logic [7:0] cfg_zimm;
  logic cfg_reserved;
  logic [7:0] cfg_vtype_bits;
  vtype_t cfg_vtype;
  logic cfg_vill;
  vl_t cfg_vlmax;
  xlen_t cfg_avl;
  logic cfg_keep_vl;
  vl_t cfg_vl;

  always_comb begin
    cfg_hit = 1'b0;
    cfg_zimm = '0;
    cfg_reserved = 1'b0;
    cfg_avl = issue_i.rs1;
    cfg_keep_vl = 1'b0;
    if (!insn[31]) begin
      cfg_hit = 1'b1;
      cfg_zimm = insn[27:20];
      cfg_reserved = |insn[30:28];
      cfg_keep_vl = (field_vs1 == '0) && (field_vd == '0);
      if (field_vs1 == '0) begin
        cfg_avl = '1;
      end
    end else if (insn[30]) begin
      cfg_hit = 1'b1;
      cfg_zimm = insn[27:20];
      cfg_reserved = |insn[29:28];
      cfg_avl = XlenW'(field_vs1);
    end else if (insn[29:25] == '0) begin
      cfg_hit = 1'b1;
      cfg_zimm = issue_i.rs2[7:0];
      cfg_reserved = |issue_i.rs2[XlenW-1:8];
      cfg_keep_vl = (field_vs1 == '0) && (field_vd == '0);
      if (field_vs1 == '0) begin
        cfg_avl = '1;
      end
    end
    cfg_hit = cfg_hit && (funct3 == Opcfg);
  end

  assign cfg_vtype_bits = cfg_zimm;
  assign cfg_vill = cfg_reserved || (cfg_vtype_bits[5:4] != 2'b01) || cfg_vtype_bits[2];

  // Compute VLMAX and clamp AVL
  always_comb begin
    cfg_vtype = cfg_vill ? '0 : vtype_t'(cfg_vtype_bits);
    cfg_vlmax = vl_t'(MaxElemsPerReg) << cfg_vtype_bits[1:0];
    if (cfg_vtype_bits[3]) begin
      cfg_vlmax = cfg_vlmax >> 1;
    end
    if (cfg_vill) begin
      cfg_vl = '0;
    end else if (cfg_keep_vl) begin
      cfg_vl = (vl_i > cfg_vlmax) ? cfg_vlmax : vl_i;
    end else if ((|cfg_avl[XlenW-1:VlW]) || (cfg_avl[VlW-1:0] > cfg_vlmax)) begin
      cfg_vl = cfg_vlmax;
    end else begin
      cfg_vl = cfg_avl[VlW-1:0];
    end
  end

  // Unit-stride, strided and indexed loads and stores
  logic mem_load;
  logic mem_store;
  logic mem_eew_ok;
  logic mem_eew64;
  logic mem_strided;
  logic mem_indexed;
  logic mem_form_ok;
  logic [2:0] mem_emul_sum;
  logic [1:0] mem_emul_log;
  logic [2:0] idx_emul_sum;
  logic [1:0] idx_emul_log;
  logic idx_emul_ok;
  logic idx_aligned;
  logic idx_overlap;
  logic [5:0] idx_span;
  logic [5:0] data_span;
  logic mem_legal;

  assign mem_load = (opcode == OpcodeLoadFp);
  assign mem_store = (opcode == OpcodeStoreFp);
  assign mem_eew_ok = (funct3 == 3'b110) || (funct3 == 3'b111);
  assign mem_eew64 = funct3[0];
  assign mem_strided = (insn[27:26] == 2'b10);
  assign mem_indexed = insn[26];

  // Whole-register loads take n x VLEN / EEW elements whatever vl and vtype are
  logic mem_whole;
  logic [1:0] whole_log;
  logic whole_ok;
  vl_t whole_vl;
  assign mem_whole = mem_load && (insn[28:26] == 3'b000) && (field_vs2 == 5'b01000);
  assign whole_ok = (insn[31:29] == 3'd0) || (insn[31:29] == 3'd1) || (insn[31:29] == 3'd3)
      || (insn[31:29] == 3'd7);
  assign whole_log = (insn[31:29] == 3'd7) ? 2'd3 : ((insn[31:29] == 3'd3) ? 2'd2 : insn[30:29]);
  assign whole_vl = vl_t'((Vlen / 32) >> mem_eew64) << whole_log;

  // Mask loads and stores and whole-register stores, the only EEW 8 accesses
  logic mem_eew8;
  logic mask_hit;
  logic mask_legal;
  logic whole_store;
  logic whole_store_legal;
  vl_t  mask_bytes;
  assign mem_eew8 = (funct3 == 3'b000);
  assign mask_hit = (mem_load || mem_store) && (insn[31:26] == '0) && (field_vs2 == 5'b01011);
  assign mask_legal = mask_hit && mem_eew8 && vm && !vill_i;

  assign whole_store = mem_store && (insn[28:26] == 3'b000) && (field_vs2 == 5'b01000);
  assign whole_store_legal = whole_store && mem_eew8 && vm && whole_ok && aligned(
      field_vd, whole_log
  );

  assign mask_bytes = (vl_i + vl_t'(7)) >> 3;

  // Fault-only-first loads are unit-stride loads with lumop 10000
  logic mem_fof;
  assign mem_fof = mem_load && (insn[27:26] == 2'b00) && (field_vs2 == 5'b10000);

  // Take unit-stride, strided and indexed accesses
  // A masked load must not write v0. Clearing StoreFormsLegal leaves only unmasked unit-stride
  // stores legal.
  localparam bit StoreFormsLegal = 1'b1;
  logic mem_form_any;
  assign mem_form_any = ((insn[27:26] == 2'b00) && (field_vs2 == '0)) || mem_fof || mem_strided
      || mem_indexed;
  assign mem_form_ok = (insn[31:28] == '0) && mem_form_any && (mem_load ? (vm || (field_vd != '0))
      : ((vm && (insn[27:26] == 2'b00)) || StoreFormsLegal));

  // EMUL is LMUL x EEW / SEW and must lie in 1 to 8
  // Indexed data follows SEW and LMUL, and its index group may be half of one register.
  assign mem_emul_sum = 3'(lmul_log) + 3'(mem_eew64) - 3'(sew64);
  assign mem_emul_log = mem_indexed ? lmul_log : mem_emul_sum[1:0];
  assign idx_emul_sum = 3'(lmul_log) + 3'(mem_eew64);
  assign idx_emul_log = (idx_emul_sum > 3'(sew64)) ? 2'(idx_emul_sum - 3'(sew64)) : 2'd0;
  assign idx_emul_ok = !((lmul_log == 2'd3) && mem_eew64 && !sew64);
  assign idx_aligned = aligned(field_vs2, idx_emul_log);

  // Refuse an overlap of data and indices of different widths
  assign data_span = 6'(6'd1 << lmul_log);
  assign idx_span = 6'(6'd1 << idx_emul_log);
  assign idx_overlap = mem_load && (mem_eew64 != sew64) && ({1'b0, field_vd} < {1'b0, field_vs2} + idx_span)
      && ({1'b0, field_vs2} < {1'b0, field_vd} + data_span);

  assign mem_legal = (mem_load || mem_store) && mem_eew_ok && ((mem_form_ok && !vill_i &&
      (mem_indexed ? (idx_emul_ok && idx_aligned && !idx_overlap) : !mem_emul_sum[2]) &&
      aligned(
      field_vd, mem_emul_log
  )) || (mem_whole && vm && whole_ok && aligned(
      field_vd, whole_log
  ))) || mask_legal || whole_store_legal;

  // Vector CSR accesses
  logic csr_hit;
  logic [11:0] csr_num;
  logic csr_write;
  xlen_t csr_source;
  xlen_t csr_old;
  logic csr_legal;
  vstart_t csr_vstart;

  assign csr_hit = (opcode == OpcodeSystem) && (funct3[1:0] != 2'b00);
  assign csr_num = insn[31:20];
  assign csr_write = (funct3[1:0] == 2'b01) || (field_vs1 != '0);
  assign csr_source = funct3[2] ? XlenW'(field_vs1) : issue_i.rs1;

  always_comb begin
    csr_old   = '0;
    csr_legal = 1'b0;
    unique case (csr_num)
      CsrVstart: begin
        csr_old   = XlenW'(vstart_i);
        csr_legal = 1'b1;
      end
      CsrVl: begin
        csr_old   = XlenW'(vl_i);
        csr_legal = !csr_write;
      end
      CsrVtype: begin
        csr_old   = {vill_i, {(XlenW - 9) {1'b0}}, vtype_i};
        csr_legal = !csr_write;
      end
      CsrVlenb: begin
        csr_old   = XlenW'(Vlen / 8);
        csr_legal = !csr_write;
      end
      default: ;
    endcase
    csr_legal = csr_legal && csr_hit;
  end

  always_comb begin
    unique case (funct3[1:0])
      2'b10:   csr_vstart = vstart_t'(csr_old | csr_source);
      2'b11:   csr_vstart = vstart_t'(csr_old & ~csr_source);
      default: csr_vstart = vstart_t'(csr_source);
    endcase
  end

  // Fence
  logic fence_hit;

  assign fence_hit = (opcode == OpcodeMiscMem) && (funct3 == 3'b000);

  // Split the register group at vstart and vl
  logic elem64;
  vl_t eff_vl;
  logic body_empty;
  vl_t vl_last;
  logic [2:0] uop_first;
  logic [2:0] uop_last;

  vstart_t eff_vstart;

  assign elem64 = (mem_legal && !mem_indexed) ? mem_eew64 : sew64;
  assign eff_vl = (mem_legal && (mem_whole || whole_store)) ? whole_vl
      : (mask_legal ? mask_bytes : vl_i);

  // A whole-register store moves words, so its vstart is cut to a word here. The drain takes
  // the low bits from the descriptor's stride.
  assign eff_vstart = whole_store_legal ? (vstart_i >> 2) : vstart_i;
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
      if (mask_legal && mem_load) entry_o.scalar = XlenW'({16'(vstart_i), 16'(mask_bytes)});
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

  // Build the memory descriptor
  assign mem_opcode_o = mem_load || mem_store || (opcode == OpcodeMiscMem);
  assign desc_valid_o = (mem_legal && !body_empty) || fence_hit;

  always_comb begin
    desc_o = '0;
    if (fence_hit) begin
      desc_o.mode = MemFence;
    end else begin
      desc_o.store = mem_store;
      if (mem_indexed) begin
        desc_o.mode = insn[27] ? MemIdxOrd : MemIdxUnord;
      end else begin
        desc_o.mode = (mem_strided || !vm) ? MemStrided : MemUnit;
      end
      desc_o.eew64  = elem64;
      desc_o.idx64  = mem_indexed && mem_eew64;
      desc_o.sew64  = sew64;
      desc_o.base   = issue_i.rs1[AddrW-1:0];
      desc_o.stride = issue_i.rs2;
      desc_o.masked = !vm;

      // A masked unit-stride load walks its elements as a strided one, so the mask applies
      // before the window check
      if (!mem_strided && !mem_indexed) desc_o.stride = mem_eew64 ? XlenW'(8) : XlenW'(4);
      desc_o.vl = eff_vl;
      desc_o.vstart = vl_t'(eff_vstart);
      desc_o.nregs = 4'(4'd1 << ((mem_whole || whole_store) ? whole_log
          : (mask_legal ? 2'd0 : mem_emul_log)));
      desc_o.early = mem_load && !mem_indexed && vm;

      // Keep the byte vstart of a mask access or whole-register store in the stride
      if (mask_legal || whole_store_legal) begin
        desc_o.mode   = mask_legal ? MemMask : MemWhole;
        desc_o.stride = XlenW'(vstart_i);
      end
      desc_o.fof = mem_fof;
    end
  end

  // Update vtype, vl and vstart
  assign vset_o = cfg_sel;
  assign vset_vtype_o = cfg_vtype;
  assign vset_vill_o = cfg_vill;
  assign vset_vl_o = cfg_vl;
  assign vstart_we_o = arith_sel || scalar_sel || cmp_sel || red_sel || mlog_sel || merge_sel ||
      gather_sel || compress_sel ||
      mvsx_sel ||
      mvnr_sel || mem_legal || cfg_sel || (csr_legal && csr_write && (csr_num == CsrVstart));
  assign vstart_o = csr_legal ? csr_vstart : '0;

endmodule
