// Instruction encodings for decode

package sph_issue_decode_pkg;
  import sph_pkg::*;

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

  // Check that a register number is aligned to a group of 2^size_log registers
  function automatic logic aligned(areg_t reg_num, logic [1:0] size_log);
    logic [4:0] low_mask;
    low_mask = 5'((5'd1 << size_log) - 5'd1);
    return (reg_num & low_mask) == '0;
  endfunction

  // Flag the reserved rounding modes
  function automatic logic frm_reserved(logic [2:0] frm);
    return frm > 3'd4;
  endfunction

endpackage
