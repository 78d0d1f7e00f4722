// Sphene-VPU reference model

package sph_ref_pkg;

  import sph_pkg::*;

  import "DPI-C" function longint unsigned sph_ref_fp_addsub(
    input longint unsigned a,
    input longint unsigned b,
    input int subtract,
    input int sew64,
    input int frm,
    output int flags
  );

  import "DPI-C" function longint unsigned sph_ref_fp_fma(
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned c,
    input int negate_product,
    input int negate_addend,
    input int with_addend,
    input int sew64,
    input int frm,
    output int flags
  );

  import "DPI-C" function longint unsigned sph_ref_fp_to_int(
    input longint unsigned a,
    input int sew64,
    input int is_signed,
    input int frm,
    output int flags
  );

  import "DPI-C" function longint unsigned sph_ref_fp_from_int(
    input longint unsigned a,
    input int sew64,
    input int is_signed,
    input int frm,
    output int flags
  );

  // Result of one instruction
  typedef struct {
    bit vl_valid;
    longint unsigned vl;
    bit trap;
    int unsigned cause;
    int unsigned vstart;
    longint unsigned scalar;
    bit fof_vl_valid;
    int unsigned fof_vl;
    bit [4:0] fflags;
    bit scalar_known;
    bit fflags_known;
  } sph_ref_result_t;

  // Major opcodes
  localparam bit [6:0] OpcodeOpV = 7'b1010111;
  localparam bit [6:0] OpcodeLoadFp = 7'b0000111;
  localparam bit [6:0] OpcodeStoreFp = 7'b0100111;
  localparam bit [6:0] OpcodeSystem = 7'b1110011;
  localparam bit [6:0] OpcodeMiscMem = 7'b0001111;

  // OP-V funct3
  localparam bit [2:0] Opivv = 3'b000;
  localparam bit [2:0] Opfvv = 3'b001;
  localparam bit [2:0] Opmvv = 3'b010;
  localparam bit [2:0] Opivi = 3'b011;
  localparam bit [2:0] Opivx = 3'b100;
  localparam bit [2:0] Opfvf = 3'b101;
  localparam bit [2:0] Opmvx = 3'b110;
  localparam bit [2:0] Opcfg = 3'b111;

  // OP-V funct6, OPIVV, OPIVX and OPIVI
  localparam bit [5:0] F6Add = 6'b000000;
  localparam bit [5:0] F6Sub = 6'b000010;
  localparam bit [5:0] F6Rsub = 6'b000011;
  localparam bit [5:0] F6Minu = 6'b000100;
  localparam bit [5:0] F6Min = 6'b000101;
  localparam bit [5:0] F6Maxu = 6'b000110;
  localparam bit [5:0] F6Max = 6'b000111;
  localparam bit [5:0] F6And = 6'b001001;
  localparam bit [5:0] F6Or = 6'b001010;
  localparam bit [5:0] F6Xor = 6'b001011;
  localparam bit [5:0] F6Mv = 6'b010111;
  localparam bit [5:0] F6Saddu = 6'b100000;
  localparam bit [5:0] F6Sll = 6'b100101;
  localparam bit [5:0] F6Srl = 6'b101000;
  localparam bit [5:0] F6Sra = 6'b101001;

  // OP-V funct6, OPMVV and OPMVX
  localparam bit [5:0] F6Wxunary0 = 6'b010000;
  localparam bit [5:0] F6Munary0 = 6'b010100;
  localparam bit [5:0] F6Mulhu = 6'b100100;
  localparam bit [5:0] F6Mul = 6'b100101;
  localparam bit [5:0] F6Mulhsu = 6'b100110;
  localparam bit [5:0] F6Mulh = 6'b100111;
  localparam bit [5:0] F6Madd = 6'b101001;
  localparam bit [5:0] F6Nmsub = 6'b101011;
  localparam bit [5:0] F6Macc = 6'b101101;
  localparam bit [5:0] F6Nmsac = 6'b101111;
  localparam bit [5:0] F6Waddu = 6'b110000;

  // OP-V funct6, OPFVV and OPFVF
  localparam bit [5:0] F6Fmin = 6'b000100;
  localparam bit [5:0] F6Fmax = 6'b000110;
  localparam bit [5:0] F6Fsgnj = 6'b001000;
  localparam bit [5:0] F6Fsgnjn = 6'b001001;
  localparam bit [5:0] F6Fsgnjx = 6'b001010;
  localparam bit [5:0] F6Funary0 = 6'b010010;
  localparam bit [5:0] F6Funary1 = 6'b010011;
  localparam bit [5:0] F6Fmul = 6'b100100;
  localparam bit [5:0] F6Frsub = 6'b100111;
  localparam bit [5:0] F6Fmadd = 6'b101000;
  localparam bit [5:0] F6Fnmadd = 6'b101001;
  localparam bit [5:0] F6Fmsub = 6'b101010;
  localparam bit [5:0] F6Fnmsub = 6'b101011;
  localparam bit [5:0] F6Fmacc = 6'b101100;
  localparam bit [5:0] F6Fnmacc = 6'b101101;
  localparam bit [5:0] F6Fmsac = 6'b101110;
  localparam bit [5:0] F6Fnmsac = 6'b101111;

  // vs1 field of the unary groups
  localparam bit [4:0] UnaryId = 5'b10001;
  localparam bit [4:0] UnaryFclass = 5'b10000;
  localparam bit [4:0] UnaryCvtXuF = 5'b00000;
  localparam bit [4:0] UnaryCvtXF = 5'b00001;
  localparam bit [4:0] UnaryCvtFXu = 5'b00010;
  localparam bit [4:0] UnaryCvtFX = 5'b00011;
  localparam bit [4:0] UnaryCvtRtzXuF = 5'b00110;
  localparam bit [4:0] UnaryCvtRtzXF = 5'b00111;

  // Cross-lane and mask funct6, OPIVV, OPIVX and OPIVI
  localparam bit [5:0] F6Rgather = 6'b001100;
  localparam bit [5:0] F6Mseq = 6'b011000;
  localparam bit [5:0] F6Msne = 6'b011001;
  localparam bit [5:0] F6Msltu = 6'b011010;
  localparam bit [5:0] F6Mslt = 6'b011011;
  localparam bit [5:0] F6Msleu = 6'b011100;
  localparam bit [5:0] F6Msle = 6'b011101;
  localparam bit [5:0] F6Msgtu = 6'b011110;
  localparam bit [5:0] F6Msgt = 6'b011111;
  localparam bit [5:0] F6Mvnr = 6'b100111;

  // Cross-lane and mask funct6, OPMVV and OPMVX
  localparam bit [5:0] F6Redsum = 6'b000000;
  localparam bit [5:0] F6Redand = 6'b000001;
  localparam bit [5:0] F6Redor = 6'b000010;
  localparam bit [5:0] F6Redxor = 6'b000011;
  localparam bit [5:0] F6Redminu = 6'b000100;
  localparam bit [5:0] F6Redmin = 6'b000101;
  localparam bit [5:0] F6Redmaxu = 6'b000110;
  localparam bit [5:0] F6Redmax = 6'b000111;
  localparam bit [5:0] F6Compress = 6'b010111;
  localparam bit [5:0] F6Mandn = 6'b011000;
  localparam bit [5:0] F6Mand = 6'b011001;
  localparam bit [5:0] F6Mor = 6'b011010;
  localparam bit [5:0] F6Mxor = 6'b011011;
  localparam bit [5:0] F6Morn = 6'b011100;
  localparam bit [5:0] F6Mnand = 6'b011101;
  localparam bit [5:0] F6Mnor = 6'b011110;
  localparam bit [5:0] F6Mxnor = 6'b011111;
  localparam bit [5:0] F6Vdivu = 6'b100000;
  localparam bit [5:0] F6Vdiv = 6'b100001;
  localparam bit [5:0] F6Vwmul = 6'b111011;
  localparam bit [5:0] F6Nsrl = 6'b101100;

  // Cross-lane and mask funct6, OPFVV and OPFVF
  localparam bit [5:0] F6Fredusum = 6'b000001;
  localparam bit [5:0] F6Fredosum = 6'b000011;
  localparam bit [5:0] F6Fredmin = 6'b000101;
  localparam bit [5:0] F6Fredmax = 6'b000111;
  localparam bit [5:0] F6Mfeq = 6'b011000;
  localparam bit [5:0] F6Mfle = 6'b011001;
  localparam bit [5:0] F6Mflt = 6'b011011;
  localparam bit [5:0] F6Mfne = 6'b011100;
  localparam bit [5:0] F6Mfgt = 6'b011101;
  localparam bit [5:0] F6Mfge = 6'b011111;
  localparam bit [5:0] F6Fdiv = 6'b100000;
  localparam bit [5:0] F6Fwadd = 6'b110000;

  // vs1 field of VWXUNARY0 and VFUNARY1
  localparam bit [4:0] UnaryCpop = 5'b10000;
  localparam bit [4:0] UnaryFirst = 5'b10001;
  localparam bit [4:0] UnaryFsqrt = 5'b00000;

  // Vector CSR addresses
  localparam bit [11:0] CsrVstart = 12'h008;
  localparam bit [11:0] CsrVxsat = 12'h009;
  localparam bit [11:0] CsrVxrm = 12'h00A;
  localparam bit [11:0] CsrVcsr = 12'h00F;
  localparam bit [11:0] CsrVl = 12'hC20;
  localparam bit [11:0] CsrVtype = 12'hC21;
  localparam bit [11:0] CsrVlenb = 12'hC22;

  localparam int VlenBytes = Vlen / 8;
  localparam int NumVregs = 32;

  // Element operations
  typedef enum {
    AluAdd,
    AluSub,
    AluRsub,
    AluAnd,
    AluOr,
    AluXor,
    AluFadd,
    AluFsub,
    AluFrsub,
    AluSll,
    AluSrl,
    AluSra,
    AluMinu,
    AluMin,
    AluMaxu,
    AluMax,
    AluMv,
    AluId,
    AluMul,
    AluMulh,
    AluMulhu,
    AluMulhsu,
    AluMacc,
    AluNmsac,
    AluMadd,
    AluNmsub,
    AluFmul,
    AluFmacc,
    AluFnmacc,
    AluFmsac,
    AluFnmsac,
    AluFmadd,
    AluFnmadd,
    AluFmsub,
    AluFnmsub,
    AluFmin,
    AluFmax,
    AluFsgnj,
    AluFsgnjn,
    AluFsgnjx,
    AluFclass,
    AluFcvtXuF,
    AluFcvtXF,
    AluFcvtRtzXuF,
    AluFcvtRtzXF,
    AluFcvtFXu,
    AluFcvtFX
  } sph_ref_alu_e;

  // One value of the unordered reduction tree, or empty
  typedef struct {
    bit full;
    longint unsigned value;
  } sph_ref_tree_t;

  // Memory access forms
  typedef enum {
    AccessUnit,
    AccessStrided,
    AccessIndexed,
    AccessWhole,
    AccessMask,
    AccessFirstFault
  } sph_ref_access_e;

  class sph_ref_model;

    // Masked, strided-store, fault-only-first, indexed, whole-register and
    // mask loads and stores decode as illegal while this bit is clear,
    // because the design does not build them yet.
    bit mem_extended_legal;

    // Shifts, min and max, moves, vid, integer multiply and multiply-add,
    // FP multiply, FMA, min and max, sign injection, classify and convert
    // decode as illegal while this bit is clear, because the design does
    // not run them yet.
    bit arith_extended_legal;

    // Compares, merges, mask logic, scalar and whole-register moves,
    // reductions, vrgather, vcompress, vcpop and vfirst decode as illegal
    // while this bit is clear, because the design does not run them yet.
    bit xlu_extended_legal;

    // Leaves the flags of FP reductions unchecked while clear
    bit fred_flags_checked;

    int num_ctx;

    protected bit ctx_vill[];
    protected bit [7:0] ctx_vtype[];
    protected longint unsigned ctx_vl[];
    protected int unsigned ctx_vstart[];
    protected longint unsigned win_base[];

    // Committed element-operations of the instructions that the model counts (merges)
    protected longint unsigned ctx_elem_ops[];
    protected longint unsigned win_bound[];

    protected byte unsigned vrf_data[];
    protected bit vrf_known[];

    protected byte unsigned mem_data[longint unsigned];
    protected bit mem_valid[longint unsigned];

    // Lines whose read beats answer SLVERR or DECERR
    protected bit [1:0] read_error_lines[longint unsigned];

    // Least and most writes of each byte that the stores so far allow
    protected int unsigned store_least[longint unsigned];
    protected int unsigned store_most[longint unsigned];

    function new();
      num_ctx = NumCtx;
      mem_extended_legal = 1'b0;
      arith_extended_legal = 1'b0;
      xlu_extended_legal = 1'b0;
      fred_flags_checked = 1'b1;
      ctx_vill = new[num_ctx];
      ctx_vtype = new[num_ctx];
      ctx_vl = new[num_ctx];
      ctx_vstart = new[num_ctx];
      ctx_elem_ops = new[num_ctx];
      win_base = new[num_ctx];
      win_bound = new[num_ctx];
      vrf_data = new[num_ctx * NumVregs * VlenBytes];
      vrf_known = new[num_ctx * NumVregs * VlenBytes];
      foreach (win_base[c]) begin
        win_base[c]  = 0;
        win_bound[c] = 0;
      end
      reset();
    endfunction

    // Windows and memory are kept, like the memory and the configuration
    // the testbench writes again after a reset.
    function void reset();
      for (int c = 0; c < num_ctx; c++) begin
        ctx_vill[c] = 1'b1;
        ctx_vtype[c] = 8'h00;
        ctx_vl[c] = 0;
        ctx_vstart[c] = 0;
        ctx_elem_ops[c] = 0;
      end
      foreach (vrf_data[i]) begin
        vrf_data[i]  = 8'h00;
        vrf_known[i] = 1'b0;
      end
    endfunction

    function void set_window(int ctx, longint unsigned base, longint unsigned bound);
      win_base[ctx]  = base;
      win_bound[ctx] = bound;
    endfunction

    // Memory
    function void mem_write(longint unsigned addr, byte unsigned data);
      mem_data[addr]  = data;
      mem_valid[addr] = 1'b1;
    endfunction

    function byte unsigned mem_read(longint unsigned addr);
      if (mem_data.exists(addr)) return mem_data[addr];
      return 8'h00;
    endfunction

    function bit mem_known(longint unsigned addr);
      if (mem_valid.exists(addr)) return mem_valid[addr];
      return 1'b0;
    endfunction

    function bit mem_touched(longint unsigned addr);
      return mem_data.exists(addr);
    endfunction

    function void mem_touched_addrs(ref longint unsigned addrs[$]);
      addrs.delete();
      foreach (mem_data[addr]) addrs.push_back(addr);
    endfunction

    function void mem_clear();
      mem_data.delete();
      mem_valid.delete();
      store_least.delete();
      store_most.delete();
    endfunction

    // A store writes each of its bytes at least once, and at most once per
    // element that names the byte, because only duplicates may be written again.
    function void store_write_bounds(longint unsigned addr, output int unsigned least,
                                     output int unsigned most);
      least = store_least.exists(addr) ? store_least[addr] : 0;
      most  = store_most.exists(addr) ? store_most[addr] : 0;
    endfunction

    function void store_touched_addrs(ref longint unsigned addrs[$]);
      addrs.delete();
      foreach (store_least[addr]) addrs.push_back(addr);
    endfunction

    protected function void count_store(ref int unsigned names[longint unsigned]);
      foreach (names[addr]) begin
        if (!store_least.exists(addr)) begin
          store_least[addr] = 0;
          store_most[addr]  = 0;
        end
        store_least[addr] += 1;
        store_most[addr] += names[addr];
      end
    endfunction

    // Read errors, one 64-byte line each, as the memory model injects them
    function void add_read_error(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
      for (longint unsigned line = lo & ~64'(LineBytes - 1); line < hi; line += LineBytes)
      read_error_lines[line] = resp;
    endfunction

    function void remove_read_error(longint unsigned lo, longint unsigned hi);
      for (longint unsigned line = lo & ~64'(LineBytes - 1); line < hi; line += LineBytes)
      read_error_lines.delete(line);
    endfunction

    function void clear_read_errors();
      read_error_lines.delete();
    endfunction

    function bit read_error(longint unsigned addr, int size);
      longint unsigned first = addr & ~64'(LineBytes - 1);
      longint unsigned last = (addr + size - 1) & ~64'(LineBytes - 1);
      return read_error_lines.exists(first) || read_error_lines.exists(last);
    endfunction

    // Architectural state
    function longint unsigned get_elem_ops(int ctx);
      return ctx_elem_ops[ctx];
    endfunction

    function longint unsigned get_vl(int ctx);
      return ctx_vl[ctx];
    endfunction

    function int unsigned get_vstart(int ctx);
      return ctx_vstart[ctx];
    endfunction

    function bit get_vill(int ctx);
      return ctx_vill[ctx];
    endfunction

    function bit [7:0] get_vtype(int ctx);
      return ctx_vtype[ctx];
    endfunction

    function int get_sew(int ctx);
      return 8 << ctx_vtype[ctx][5:3];
    endfunction

    function int get_lmul(int ctx);
      return 1 << ctx_vtype[ctx][2:0];
    endfunction

    function longint unsigned get_vlmax(int ctx);
      if (ctx_vill[ctx]) return 0;
      return longint'(Vlen / get_sew(ctx)) * get_lmul(ctx);
    endfunction

    function byte unsigned vreg_byte(int ctx, int vreg, int index);
      return vrf_data[vrf_index(ctx, vreg, index)];
    endfunction

    function bit vreg_known(int ctx, int vreg, int index);
      return vrf_known[vrf_index(ctx, vreg, index)];
    endfunction

    function void vreg_write_byte(int ctx, int vreg, int index, byte unsigned data);
      vrf_data[vrf_index(ctx, vreg, index)]  = data;
      vrf_known[vrf_index(ctx, vreg, index)] = 1'b1;
    endfunction

    // Element access within a register group
    protected function int vrf_index(int ctx, int vreg, int index);
      return (ctx * NumVregs + vreg) * VlenBytes + index;
    endfunction

    protected function longint unsigned elem_read(int ctx, int vreg, longint unsigned elem,
                                                  int size, output bit known);
      longint unsigned value = 0;
      int first = vrf_index(ctx, vreg, int'(elem) * size);
      known = 1'b1;
      for (int k = 0; k < size; k++) begin
        value[8*k+:8] = vrf_data[first+k];
        known &= vrf_known[first+k];
      end
      return value;
    endfunction

    protected function void elem_write(int ctx, int vreg, longint unsigned elem, int size,
                                       longint unsigned value, bit known);
      int first = vrf_index(ctx, vreg, int'(elem) * size);
      for (int k = 0; k < size; k++) begin
        vrf_data[first+k]  = value[8*k+:8];
        vrf_known[first+k] = known;
      end
    endfunction

    protected function bit mask_bit(int ctx, longint unsigned elem, output bit known);
      int index = vrf_index(ctx, 0, int'(elem / 8));
      known = vrf_known[index];
      return vrf_data[index][3'(elem%8)];
    endfunction

    // Result helpers
    protected function sph_ref_result_t result_none();
      sph_ref_result_t result;
      result.vl_valid = 1'b0;
      result.vl = 0;
      result.trap = 1'b0;
      result.cause = 0;
      result.vstart = 0;
      result.scalar = 0;
      result.fof_vl_valid = 1'b0;
      result.fof_vl = 0;
      result.fflags = 5'b0;
      result.scalar_known = 1'b1;
      result.fflags_known = 1'b1;
      return result;
    endfunction

    protected function sph_ref_result_t result_illegal();
      sph_ref_result_t result = result_none();
      result.trap  = 1'b1;
      result.cause = CauseIllegal;
      return result;
    endfunction

    // One accepted instruction, in program order
    function sph_ref_result_t execute(int ctx, core_issue_t req);
      bit [31:0] insn = req.insn;
      case (insn[6:0])
        OpcodeOpV: begin
          if (insn[14:12] == Opcfg) return execute_vset(ctx, req);
          return execute_arith(ctx, req);
        end
        OpcodeLoadFp: return execute_mem(ctx, req, 1'b0);
        OpcodeStoreFp: return execute_mem(ctx, req, 1'b1);
        OpcodeSystem: return execute_csr(ctx, req);
        OpcodeMiscMem: return execute_fence(ctx, req);
        default: return result_illegal();
      endcase
    endfunction

    // vsetvli, vsetivli and vsetvl
    protected function sph_ref_result_t execute_vset(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [4:0] rd = insn[11:7];
      bit [4:0] rs1 = insn[19:15];
      longint unsigned vtype_new;
      longint unsigned avl;
      bit keep_vl = 1'b0;
      longint unsigned vlmax;

      // Pick the form
      if (!insn[31]) begin
        vtype_new = longint'(insn[30:20]);
      end else if (insn[31:30] == 2'b11) begin
        vtype_new = longint'(insn[29:20]);
      end else if (insn[31:25] == 7'b1000000) begin
        vtype_new = req.rs2;
      end else begin
        return result_illegal();
      end

      // Apply the AVL rules
      if (insn[31:30] == 2'b11) begin
        avl = longint'(rs1);
      end else if (rs1 != 0) begin
        avl = req.rs1;
      end else if (rd != 0) begin
        avl = '1;
      end else begin
        avl = ctx_vl[ctx];
        keep_vl = 1'b1;
      end

      // Set vill for a vtype the block does not support
      if (vtype_new[63:8] != 0 || !(vtype_new[5:3] inside {3'd2, 3'd3}) || vtype_new[2]) begin
        ctx_vill[ctx] = 1'b1;
        ctx_vtype[ctx] = 8'h00;
        ctx_vl[ctx] = 0;
      end else begin
        ctx_vill[ctx] = 1'b0;
        ctx_vtype[ctx] = vtype_new[7:0];
        vlmax = get_vlmax(ctx);
        ctx_vl[ctx] = (keep_vl || avl < vlmax) ? avl : vlmax;
      end

      ctx_vstart[ctx] = 0;
      result.vl_valid = 1'b1;
      result.vl = ctx_vl[ctx];
      return result;
    endfunction

    // A scalar FENCE orders memory only, so it leaves every vector CSR alone
    protected function sph_ref_result_t execute_fence(int ctx, core_issue_t req);
      if (req.insn[14:12] != 3'b000) return result_illegal();
      return result_none();
    endfunction

    // Vector CSR accesses
    protected function sph_ref_result_t execute_csr(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [2:0] funct3 = insn[14:12];
      bit [11:0] csr = insn[31:20];
      bit [4:0] rs1 = insn[19:15];
      longint unsigned source;
      longint unsigned written;
      bit write;

      if (funct3 == 3'b000 || funct3 == 3'b100) return result_illegal();

      // Read the old value
      case (csr)
        CsrVstart: result.scalar = ctx_vstart[ctx];
        CsrVl: result.scalar = ctx_vl[ctx];
        CsrVtype:
        result.scalar = ctx_vill[ctx] ? 64'h8000_0000_0000_0000 : longint'(ctx_vtype[ctx]);
        CsrVlenb: result.scalar = VlenBytes;
        default: return result_illegal();
      endcase

      // Decide whether the access writes
      source = funct3[2] ? longint'(rs1) : req.rs1;
      write  = (funct3[1:0] == 2'b01) || (rs1 != 0);
      if (!write) return result;
      if (csr != CsrVstart) return result_illegal();

      // Write vstart. It keeps log2(VLEN) bits, because a vs8r.v counts it in bytes.
      case (funct3[1:0])
        2'b01:   written = source;
        2'b10:   written = ctx_vstart[ctx] | source;
        default: written = ctx_vstart[ctx] & ~source;
      endcase
      ctx_vstart[ctx] = int'(written & longint'(Vlen - 1));
      return result;
    endfunction

    // Element-wise arithmetic and vmv.x.s
    protected function sph_ref_result_t execute_arith(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [5:0] funct6 = insn[31:26];
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      bit [2:0] funct3 = insn[14:12];
      int vd = int'(insn[11:7]);
      sph_ref_alu_e alu;
      bit is_fp = funct3 inside {Opfvv, Opfvf};
      bit vector_source;
      bit reads_vs2;
      bit reads_vd;
      longint unsigned scalar;
      int sew;
      int size;
      int lmul;
      longint unsigned mask_sew;

      // vmv.x.s
      if (funct3 == Opmvv && funct6 == F6Wxunary0 && vs1 == 0 && vm) begin
        if (ctx_vill[ctx]) return result_illegal();
        return execute_mv_x_s(ctx, vs2);
      end

      // Cross-lane work, compares, merges and mask logic
      if (xlu_extended_legal && xlu_class(insn)) return execute_xlu(ctx, req);

      // Decode the operation
      case (funct3)
        Opivv, Opivx, Opivi: begin
          case (funct6)
            F6Add: alu = AluAdd;
            F6Sub: alu = AluSub;
            F6Rsub: alu = AluRsub;
            F6And: alu = AluAnd;
            F6Or: alu = AluOr;
            F6Xor: alu = AluXor;
            default: if (!decode_extended(insn, alu)) return result_illegal();
          endcase
          if (funct3 == Opivv && funct6 == F6Rsub) return result_illegal();
          if (funct3 == Opivi && funct6 == F6Sub) return result_illegal();
        end
        Opfvv, Opfvf: begin
          case (funct6)
            F6Add:   alu = AluFadd;
            F6Sub:   alu = AluFsub;
            F6Frsub: alu = AluFrsub;
            default: if (!decode_extended(insn, alu)) return result_illegal();
          endcase
          if (funct3 == Opfvv && funct6 == F6Frsub) return result_illegal();
        end
        Opmvv, Opmvx: if (!decode_extended(insn, alu)) return result_illegal();
        default: return result_illegal();
      endcase

      // Name the registers read
      vector_source = funct3 inside {Opivv, Opfvv, Opmvv} &&
          !(alu inside {AluId, AluFclass, AluFcvtXuF, AluFcvtXF, AluFcvtRtzXuF, AluFcvtRtzXF,
                        AluFcvtFXu, AluFcvtFX});
      reads_vs2 = !(alu inside {AluMv, AluId});
      reads_vd = alu inside {AluMacc, AluNmsac, AluMadd, AluNmsub, AluFmacc, AluFnmacc, AluFmsac,
                             AluFnmsac, AluFmadd, AluFnmadd, AluFmsub, AluFnmsub};

      // Check vtype, rounding mode, mask overlap and register groups
      if (ctx_vill[ctx]) return result_illegal();
      if (is_fp && req.frm > 3'd4) return result_illegal();
      if (!vm && vd == 0) return result_illegal();
      lmul = get_lmul(ctx);
      if (vd % lmul != 0 || vs2 % lmul != 0) return result_illegal();
      if (vector_source && vs1 % lmul != 0) return result_illegal();

      // Form the scalar operand
      sew = get_sew(ctx);
      size = sew / 8;
      mask_sew = (sew == 64) ? '1 : 64'hFFFF_FFFF;
      case (funct3)
        Opivi: begin
          // Shift amounts are unsigned immediates, everything else is signed
          if (alu inside {AluSll, AluSrl, AluSra}) scalar = longint'(insn[19:15]);
          else scalar = longint'(signed'(insn[19:15])) & mask_sew;
        end
        Opivx, Opmvx: scalar = req.rs1 & mask_sew;
        Opfvf: begin
          // Take an FP32 scalar that is not NaN-boxed as the canonical NaN
          if (sew == 32 && req.fscalar[63:32] != 32'hFFFF_FFFF) scalar = 64'h7FC0_0000;
          else scalar = req.fscalar & mask_sew;
        end
        default: scalar = 0;
      endcase

      // Compute the body elements
      for (longint unsigned i = ctx_vstart[ctx]; i < ctx_vl[ctx]; i++) begin
        bit active;
        bit active_known;
        bit a_known;
        bit b_known;
        bit c_known;
        longint unsigned a;
        longint unsigned b;
        longint unsigned c;
        longint unsigned value;
        int flags;

        flags = 0;
        active = 1'b1;
        active_known = 1'b1;
        if (!vm) active = mask_bit(ctx, i, active_known);
        if (!active && active_known) continue;

        a = 0;
        a_known = 1'b1;
        if (reads_vs2) a = elem_read(ctx, vs2, i, size, a_known);
        if (vector_source) begin
          b = elem_read(ctx, vs1, i, size, b_known);
        end else begin
          b = scalar;
          b_known = 1'b1;
        end
        c = 0;
        c_known = 1'b1;
        if (reads_vd) c = elem_read(ctx, vd, i, size, c_known);

        value = element_op(alu, a, b, c, i, sew, int'(req.frm), flags);
        value &= mask_sew;

        // Leave an element unknown when its mask bit or an operand is
        if (a_known && b_known && c_known) result.fflags |= flags[4:0];
        else result.fflags_known = 1'b0;
        if (!active_known) result.fflags_known = 1'b0;
        elem_write(ctx, vd, i, size, value, a_known && b_known && c_known && active_known);
      end

      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // Instructions behind arith_extended_legal, in every form RVV defines
    protected function bit decode_extended(bit [31:0] insn, output sph_ref_alu_e alu);
      bit [5:0] funct6 = insn[31:26];
      bit vm = insn[25];
      bit [4:0] vs2 = insn[24:20];
      bit [4:0] vs1 = insn[19:15];
      bit [2:0] funct3 = insn[14:12];

      alu = AluAdd;
      if (!arith_extended_legal) return 1'b0;
      case (funct3)
        Opivv, Opivx, Opivi: begin
          case (funct6)
            F6Sll:   alu = AluSll;
            F6Srl:   alu = AluSrl;
            F6Sra:   alu = AluSra;
            F6Minu:  alu = AluMinu;
            F6Min:   alu = AluMin;
            F6Maxu:  alu = AluMaxu;
            F6Max:   alu = AluMax;
            F6Mv: begin
              // vmerge is the masked encoding, and vs2 must be v0
              if (!vm || vs2 != 0) return 1'b0;
              alu = AluMv;
            end
            default: return 1'b0;
          endcase
          if (funct3 == Opivi && funct6 inside {F6Minu, F6Min, F6Maxu, F6Max}) return 1'b0;
        end
        Opmvv, Opmvx: begin
          case (funct6)
            F6Mul: alu = AluMul;
            F6Mulh: alu = AluMulh;
            F6Mulhu: alu = AluMulhu;
            F6Mulhsu: alu = AluMulhsu;
            F6Macc: alu = AluMacc;
            F6Nmsac: alu = AluNmsac;
            F6Madd: alu = AluMadd;
            F6Nmsub: alu = AluNmsub;
            F6Munary0: begin
              if (funct3 != Opmvv || vs1 != UnaryId || vs2 != 0) return 1'b0;
              alu = AluId;
            end
            default: return 1'b0;
          endcase
        end
        Opfvv, Opfvf: begin
          case (funct6)
            F6Fmul:   alu = AluFmul;
            F6Fmacc:  alu = AluFmacc;
            F6Fnmacc: alu = AluFnmacc;
            F6Fmsac:  alu = AluFmsac;
            F6Fnmsac: alu = AluFnmsac;
            F6Fmadd:  alu = AluFmadd;
            F6Fnmadd: alu = AluFnmadd;
            F6Fmsub:  alu = AluFmsub;
            F6Fnmsub: alu = AluFnmsub;
            F6Fmin:   alu = AluFmin;
            F6Fmax:   alu = AluFmax;
            F6Fsgnj:  alu = AluFsgnj;
            F6Fsgnjn: alu = AluFsgnjn;
            F6Fsgnjx: alu = AluFsgnjx;
            F6Mv: begin
              if (funct3 != Opfvf || !vm || vs2 != 0) return 1'b0;
              alu = AluMv;
            end
            F6Funary0: begin
              if (funct3 != Opfvv) return 1'b0;
              case (vs1)
                UnaryCvtXuF: alu = AluFcvtXuF;
                UnaryCvtXF: alu = AluFcvtXF;
                UnaryCvtRtzXuF: alu = AluFcvtRtzXuF;
                UnaryCvtRtzXF: alu = AluFcvtRtzXF;
                UnaryCvtFXu: alu = AluFcvtFXu;
                UnaryCvtFX: alu = AluFcvtFX;
                default: return 1'b0;
              endcase
            end
            F6Funary1: begin
              if (funct3 != Opfvv || vs1 != UnaryFclass) return 1'b0;
              alu = AluFclass;
            end
            default:  return 1'b0;
          endcase
        end
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    // Element helpers
    protected static function longint signed to_signed(longint unsigned value, int sew);
      if (sew == 32) return longint'(signed'(value[31:0]));
      return signed'(value);
    endfunction

    protected static function longint unsigned mul_high(longint unsigned a, longint unsigned b,
                                                        int sew, bit a_signed, bit b_signed);
      bit [127:0] wide_a = a_signed ? 128'(signed'(to_signed(a, sew))) : 128'(a);
      bit [127:0] wide_b = b_signed ? 128'(signed'(to_signed(b, sew))) : 128'(b);
      bit [127:0] product = wide_a * wide_b;
      if (sew == 32) return longint'(product[63:32]);
      return product[127:64];
    endfunction

    protected static function bit fp_is_nan(longint unsigned value, int sew);
      if (sew == 32) return value[30:23] == 8'hFF && value[22:0] != 0;
      return value[62:52] == 11'h7FF && value[51:0] != 0;
    endfunction

    protected static function bit fp_is_snan(longint unsigned value, int sew);
      if (sew == 32) return fp_is_nan(value, sew) && !value[22];
      return fp_is_nan(value, sew) && !value[51];
    endfunction

    // Total order key in which -0 sorts below +0
    protected static function longint unsigned fp_order_key(longint unsigned value, int sew);
      int top = sew - 1;
      if (value[top]) return ~value & ((sew == 64) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'hFFFF_FFFF);
      return value | (64'd1 << top);
    endfunction

    // minimumNumber and maximumNumber
    protected static function longint unsigned fp_min_max(longint unsigned a, longint unsigned b,
                                                          int sew, bit max, output int flags);
      bit a_nan = fp_is_nan(a, sew);
      bit b_nan = fp_is_nan(b, sew);
      bit a_below;
      flags = (fp_is_snan(a, sew) || fp_is_snan(b, sew)) ? 'h10 : 0;
      if (a_nan && b_nan) return (sew == 64) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
      if (a_nan) return b;
      if (b_nan) return a;
      a_below = fp_order_key(a, sew) < fp_order_key(b, sew);
      return (a_below != max) ? a : b;
    endfunction

    protected static function longint unsigned fp_class(longint unsigned value, int sew);
      int top = sew - 1;
      bit sign = value[top];
      bit exp_zero;
      bit exp_ones;
      bit frac_zero;
      bit quiet;
      if (sew == 32) begin
        exp_zero = value[30:23] == 0;
        exp_ones = value[30:23] == 8'hFF;
        frac_zero = value[22:0] == 0;
        quiet = value[22];
      end else begin
        exp_zero = value[62:52] == 0;
        exp_ones = value[62:52] == 11'h7FF;
        frac_zero = value[51:0] == 0;
        quiet = value[51];
      end
      if (exp_ones && !frac_zero) return quiet ? 64'd1 << 9 : 64'd1 << 8;
      if (exp_ones) return sign ? 64'd1 << 0 : 64'd1 << 7;
      if (exp_zero && frac_zero) return sign ? 64'd1 << 3 : 64'd1 << 4;
      if (exp_zero) return sign ? 64'd1 << 2 : 64'd1 << 5;
      return sign ? 64'd1 << 1 : 64'd1 << 6;
    endfunction

    // One element. a is vs2, b is vs1 or the scalar, c is the old vd.
    protected function longint unsigned element_op(
        sph_ref_alu_e alu, longint unsigned a, longint unsigned b, longint unsigned c,
        longint unsigned index, int sew, int frm, output int flags);
      bit sew64 = sew == 64;
      int top = sew - 1;
      int shift = int'(b) & (sew - 1);
      longint signed a_signed = to_signed(a, sew);
      longint signed b_signed = to_signed(b, sew);
      longint unsigned sign_bit = 64'd1 << top;

      flags = 0;
      case (alu)
        AluAdd: return a + b;
        AluSub: return a - b;
        AluRsub: return b - a;
        AluAnd: return a & b;
        AluOr: return a | b;
        AluXor: return a ^ b;
        AluFadd: return sph_ref_fp_addsub(a, b, 0, sew64, frm, flags);
        AluFsub: return sph_ref_fp_addsub(a, b, 1, sew64, frm, flags);
        AluFrsub: return sph_ref_fp_addsub(b, a, 1, sew64, frm, flags);

        // Shifts, min and max
        AluSll:  return a << shift;
        AluSrl:  return a >> shift;
        AluSra:  return a_signed >>> shift;
        AluMinu: return a < b ? a : b;
        AluMin:  return a_signed < b_signed ? a : b;
        AluMaxu: return a > b ? a : b;
        AluMax:  return a_signed > b_signed ? a : b;
        AluMv:   return b;
        AluId:   return index;

        // Integer multiply and multiply-add
        AluMul: return a * b;
        AluMulh: return mul_high(a, b, sew, 1'b1, 1'b1);
        AluMulhu: return mul_high(a, b, sew, 1'b0, 1'b0);
        AluMulhsu: return mul_high(a, b, sew, 1'b1, 1'b0);
        AluMacc: return b * a + c;
        AluNmsac: return c - b * a;
        AluMadd: return b * c + a;
        AluNmsub: return a - b * c;

        // FP multiply and FMA, with vs1 or the scalar as the first factor
        AluFmul:   return sph_ref_fp_fma(b, a, 0, 0, 0, 0, sew64, frm, flags);
        AluFmacc:  return sph_ref_fp_fma(b, a, c, 0, 0, 1, sew64, frm, flags);
        AluFnmacc: return sph_ref_fp_fma(b, a, c, 1, 1, 1, sew64, frm, flags);
        AluFmsac:  return sph_ref_fp_fma(b, a, c, 0, 1, 1, sew64, frm, flags);
        AluFnmsac: return sph_ref_fp_fma(b, a, c, 1, 0, 1, sew64, frm, flags);
        AluFmadd:  return sph_ref_fp_fma(b, c, a, 0, 0, 1, sew64, frm, flags);
        AluFnmadd: return sph_ref_fp_fma(b, c, a, 1, 1, 1, sew64, frm, flags);
        AluFmsub:  return sph_ref_fp_fma(b, c, a, 0, 1, 1, sew64, frm, flags);
        AluFnmsub: return sph_ref_fp_fma(b, c, a, 1, 0, 1, sew64, frm, flags);

        // FP min, max, sign injection and classify
        AluFmin:   return fp_min_max(a, b, sew, 1'b0, flags);
        AluFmax:   return fp_min_max(a, b, sew, 1'b1, flags);
        AluFsgnj:  return (a & ~sign_bit) | (b & sign_bit);
        AluFsgnjn: return (a & ~sign_bit) | (~b & sign_bit);
        AluFsgnjx: return a ^ (b & sign_bit);
        AluFclass: return fp_class(a, sew);

        // Conversions of the same width
        AluFcvtXuF: return sph_ref_fp_to_int(a, sew64, 0, frm, flags);
        AluFcvtXF: return sph_ref_fp_to_int(a, sew64, 1, frm, flags);
        AluFcvtRtzXuF: return sph_ref_fp_to_int(a, sew64, 0, 1, flags);
        AluFcvtRtzXF: return sph_ref_fp_to_int(a, sew64, 1, 1, flags);
        AluFcvtFXu: return sph_ref_fp_from_int(a, sew64, 0, frm, flags);
        default: return sph_ref_fp_from_int(a, sew64, 1, frm, flags);
      endcase
    endfunction

    protected function sph_ref_result_t execute_mv_x_s(int ctx, int vs2);
      sph_ref_result_t result = result_none();
      int size = get_sew(ctx) / 8;
      bit known;
      longint unsigned value;

      value = elem_read(ctx, vs2, 0, size, known);
      if (size == 4) value = longint'(signed'(value[31:0]));
      result.scalar = value;
      result.scalar_known = known;
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // Compares, merges, mask logic, scalar and whole-register moves,
    // reductions, gathers and compress
    protected function bit xlu_class(bit [31:0] insn);
      bit [5:0] funct6 = insn[31:26];
      bit vm = insn[25];
      bit [4:0] vs1 = insn[19:15];
      case (insn[14:12])
        Opivv, Opivx, Opivi:
        return funct6 == F6Rgather || funct6 inside {[F6Mseq : F6Msgt]} ||
            (funct6 == F6Mv && !vm) || (insn[14:12] == Opivi && funct6 == F6Mvnr);
        Opmvv:
        return funct6 inside {[F6Redsum : F6Redmax], F6Compress, [F6Mandn : F6Mxnor]} ||
            (funct6 == F6Wxunary0 && vs1 inside {UnaryCpop, UnaryFirst});
        Opmvx: return funct6 == F6Wxunary0;
        Opfvv:
        return funct6 inside {F6Fredusum, F6Fredosum, F6Fredmin, F6Fredmax, F6Wxunary0, F6Mfeq,
                              F6Mfle, F6Mflt, F6Mfne};
        Opfvf:
        return funct6 inside {F6Wxunary0, F6Mfeq, F6Mfle, F6Mflt, F6Mfne, F6Mfgt, F6Mfge} ||
            (funct6 == F6Mv && !vm);
        default: return 1'b0;
      endcase
    endfunction

    protected function sph_ref_result_t execute_xlu(int ctx, core_issue_t req);
      bit [31:0] insn = req.insn;
      bit [5:0] funct6 = insn[31:26];
      bit [2:0] funct3 = insn[14:12];
      int sew;
      longint unsigned mask_sew;
      longint unsigned scalar;

      if (ctx_vill[ctx]) return result_illegal();
      if (funct3 inside {Opfvv, Opfvf} && req.frm > 3'd4) return result_illegal();

      // Form the scalar operand
      sew = get_sew(ctx);
      mask_sew = (sew == 64) ? '1 : 64'hFFFF_FFFF;
      case (funct3)
        Opivi: scalar = longint'(signed'(insn[19:15])) & mask_sew;
        Opivx, Opmvx: scalar = req.rs1 & mask_sew;
        Opfvf: begin
          if (sew == 32 && req.fscalar[63:32] != 32'hFFFF_FFFF) scalar = 64'h7FC0_0000;
          else scalar = req.fscalar & mask_sew;
        end
        default: scalar = 0;
      endcase

      case (funct3)
        Opivv, Opivx, Opivi: begin
          if (funct6 == F6Rgather) return execute_gather(ctx, req);
          if (funct6 == F6Mv) return execute_merge(ctx, req, scalar);
          if (funct6 == F6Mvnr) return execute_move_whole(ctx, req);
          return execute_compare(ctx, req, scalar);
        end
        Opmvv: begin
          if (funct6 inside {[F6Redsum : F6Redmax]}) return execute_reduce(ctx, req);
          if (funct6 == F6Compress) return execute_compress(ctx, req);
          if (funct6 == F6Wxunary0) return execute_mask_scalar(ctx, req);
          return execute_mask_logic(ctx, req);
        end
        Opmvx: return execute_move_scalar(ctx, req, scalar);
        Opfvv: begin
          if (funct6 == F6Wxunary0) return execute_fmv_f_s(ctx, req);
          if (funct6 inside {F6Fredusum, F6Fredosum, F6Fredmin, F6Fredmax})
            return execute_reduce(ctx, req);
          return execute_compare(ctx, req, scalar);
        end
        default: begin
          if (funct6 == F6Wxunary0) return execute_move_scalar(ctx, req, scalar);
          if (funct6 == F6Mv) return execute_merge(ctx, req, scalar);
          return execute_compare(ctx, req, scalar);
        end
      endcase
    endfunction

    // Whole mask registers, one bit per element
    protected function bit [Vlen-1:0] mask_reg_value(int ctx, int vreg);
      bit [Vlen-1:0] value;
      for (int b = 0; b < VlenBytes; b++) value[8*b+:8] = vrf_data[vrf_index(ctx, vreg, b)];
      return value;
    endfunction

    protected function bit [Vlen-1:0] mask_reg_known(int ctx, int vreg);
      bit [Vlen-1:0] known;
      for (int b = 0; b < VlenBytes; b++) known[8*b+:8] = {8{vrf_known[vrf_index(ctx, vreg, b)]}};
      return known;
    endfunction

    protected function void mask_reg_write(int ctx, int vreg, bit [Vlen-1:0] value,
                                           bit [Vlen-1:0] known);
      for (int b = 0; b < VlenBytes; b++) begin
        vrf_data[vrf_index(ctx, vreg, b)]  = value[8*b+:8];
        vrf_known[vrf_index(ctx, vreg, b)] = &known[8*b+:8];
      end
    endfunction

    protected static function bit int_compare(bit [5:0] funct6, longint unsigned a,
                                              longint unsigned b, int sew);
      longint signed a_signed = to_signed(a, sew);
      longint signed b_signed = to_signed(b, sew);
      case (funct6)
        F6Mseq:  return a == b;
        F6Msne:  return a != b;
        F6Msltu: return a < b;
        F6Mslt:  return a_signed < b_signed;
        F6Msleu: return a <= b;
        F6Msle:  return a_signed <= b_signed;
        F6Msgtu: return a > b;
        default: return a_signed > b_signed;
      endcase
    endfunction

    // Equality is quiet and the orderings signal on any NaN
    protected static function bit fp_compare(bit [5:0] funct6, longint unsigned a,
                                             longint unsigned b, int sew, output int flags);
      bit any_nan = fp_is_nan(a, sew) || fp_is_nan(b, sew);
      bit any_snan = fp_is_snan(a, sew) || fp_is_snan(b, sew);
      bit quiet = funct6 inside {F6Mfeq, F6Mfne};
      longint unsigned magnitude = (sew == 64) ? 64'h7FFF_FFFF_FFFF_FFFF : 64'h7FFF_FFFF;
      bit equal;
      bit less;

      flags = (quiet ? any_snan : any_nan) ? 'h10 : 0;
      if (any_nan) return funct6 == F6Mfne;
      equal = a == b || ((a & magnitude) == 0 && (b & magnitude) == 0);
      less  = !equal && fp_order_key(a, sew) < fp_order_key(b, sew);
      case (funct6)
        F6Mfeq:  return equal;
        F6Mfne:  return !equal;
        F6Mflt:  return less;
        F6Mfle:  return less || equal;
        F6Mfgt:  return !less && !equal;
        default: return !less;
      endcase
    endfunction

    // Integer and FP compares into a mask register
    protected function sph_ref_result_t execute_compare(int ctx, core_issue_t req,
                                                        longint unsigned scalar);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [5:0] funct6 = insn[31:26];
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      bit [2:0] funct3 = insn[14:12];
      int vd = int'(insn[11:7]);
      bit is_fp = funct3 inside {Opfvv, Opfvf};
      bit vector_source = funct3 inside {Opivv, Opfvv};
      int sew = get_sew(ctx);
      int size = sew / 8;
      int lmul = get_lmul(ctx);
      bit [Vlen-1:0] value;
      bit [Vlen-1:0] known;

      // Refuse the forms RVV leaves out
      if (funct3 == Opivv && funct6 inside {F6Msgtu, F6Msgt}) return result_illegal();
      if (funct3 == Opivi && funct6 inside {F6Msltu, F6Mslt}) return result_illegal();
      if (vs2 % lmul != 0) return result_illegal();
      if (vector_source && vs1 % lmul != 0) return result_illegal();

      // Read every source before the destination changes
      value = mask_reg_value(ctx, vd);
      known = mask_reg_known(ctx, vd);
      for (longint unsigned i = ctx_vstart[ctx]; i < ctx_vl[ctx]; i++) begin
        bit active = 1'b1;
        bit active_known = 1'b1;
        bit a_known;
        bit b_known = 1'b1;
        longint unsigned a;
        longint unsigned b = scalar;
        int flags = 0;

        if (!vm) active = mask_bit(ctx, i, active_known);
        if (!active && active_known) continue;
        a = elem_read(ctx, vs2, i, size, a_known);
        if (vector_source) b = elem_read(ctx, vs1, i, size, b_known);
        if (is_fp) value[i] = fp_compare(funct6, a, b, sew, flags);
        else value[i] = int_compare(funct6, a, b, sew);
        known[i] = a_known && b_known && active_known;
        if (known[i]) result.fflags |= flags[4:0];
        else result.fflags_known = 1'b0;
      end
      mask_reg_write(ctx, vd, value, known);
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // vmerge and vfmerge take every body element from one of two sources
    protected function sph_ref_result_t execute_merge(int ctx, core_issue_t req,
                                                      longint unsigned scalar);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      bit vector_source = insn[14:12] == Opivv;
      int vd = int'(insn[11:7]);
      int size = get_sew(ctx) / 8;
      int lmul = get_lmul(ctx);

      if (vd == 0) return result_illegal();
      if (vd % lmul != 0 || vs2 % lmul != 0) return result_illegal();
      if (vector_source && vs1 % lmul != 0) return result_illegal();

      for (longint unsigned i = ctx_vstart[ctx]; i < ctx_vl[ctx]; i++) begin
        bit select_known;
        bit select = mask_bit(ctx, i, select_known);
        bit a_known;
        bit b_known = 1'b1;
        longint unsigned a = elem_read(ctx, vs2, i, size, a_known);
        longint unsigned b = scalar;
        if (vector_source) b = elem_read(ctx, vs1, i, size, b_known);
        elem_write(ctx, vd, i, size, select ? b : a, select_known && (select ? b_known : a_known));
      end

      // A merge counts its body once
      if (ctx_vl[ctx] > ctx_vstart[ctx]) ctx_elem_ops[ctx] += ctx_vl[ctx] - ctx_vstart[ctx];
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // vmv<n>r.v copies n registers whatever vl is
    protected function sph_ref_result_t execute_move_whole(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      int count = int'(insn[19:15]) + 1;
      int vd = int'(insn[11:7]);
      int size = get_sew(ctx) / 8;
      longint unsigned evl = longint'(count * Vlen / get_sew(ctx));

      if (!vm || !(count inside {1, 2, 4, 8})) return result_illegal();
      if (vd % count != 0 || vs2 % count != 0) return result_illegal();
      for (longint unsigned i = ctx_vstart[ctx]; i < evl; i++) begin
        bit known;
        longint unsigned value = elem_read(ctx, vs2, i, size, known);
        elem_write(ctx, vd, i, size, value, known);
      end
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // vmv.s.x and vfmv.s.f write element 0 unless it is prestart or tail
    protected function sph_ref_result_t execute_move_scalar(int ctx, core_issue_t req,
                                                            longint unsigned scalar);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      int vd = int'(insn[11:7]);

      if (!insn[25] || insn[24:20] != 0) return result_illegal();
      if (ctx_vstart[ctx] == 0 && ctx_vl[ctx] > 0)
        elem_write(ctx, vd, 0, get_sew(ctx) / 8, scalar, 1'b1);
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // vfmv.f.s ignores vl and vstart and NaN-boxes an FP32 element
    protected function sph_ref_result_t execute_fmv_f_s(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      int size = get_sew(ctx) / 8;
      bit known;
      longint unsigned value;

      if (!insn[25] || insn[19:15] != 0) return result_illegal();
      value = elem_read(ctx, int'(insn[24:20]), 0, size, known);
      if (size == 4) value = {32'hFFFF_FFFF, value[31:0]};
      result.scalar = value;
      result.scalar_known = known;
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // vcpop.m and vfirst.m over the body of a mask register
    protected function sph_ref_result_t execute_mask_scalar(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit vm = insn[25];
      bit first = insn[19:15] == UnaryFirst;
      bit [Vlen-1:0] value;
      bit [Vlen-1:0] known;
      longint unsigned count = 0;
      longint signed found = -1;

      // RVV reserves a nonzero vstart here
      if (ctx_vstart[ctx] != 0) return result_illegal();
      value = mask_reg_value(ctx, int'(insn[24:20]));
      known = mask_reg_known(ctx, int'(insn[24:20]));
      for (longint unsigned i = 0; i < ctx_vl[ctx]; i++) begin
        bit active = 1'b1;
        bit active_known = 1'b1;
        if (first && found >= 0) break;
        if (!vm) active = mask_bit(ctx, i, active_known);
        if (!known[i] || !active_known) begin
          result.scalar_known = 1'b0;
          if (first) break;
        end
        if (active && value[i]) begin
          count++;
          if (found < 0) found = longint'(i);
        end
      end
      result.scalar = first ? longint'(found) : count;
      return result;
    endfunction

    // Mask-register logic, bit-wise over the body
    protected function sph_ref_result_t execute_mask_logic(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [5:0] funct6 = insn[31:26];
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      int vd = int'(insn[11:7]);
      bit [Vlen-1:0] a = mask_reg_value(ctx, vs2);
      bit [Vlen-1:0] a_known = mask_reg_known(ctx, vs2);
      bit [Vlen-1:0] b = mask_reg_value(ctx, vs1);
      bit [Vlen-1:0] b_known = mask_reg_known(ctx, vs1);
      bit [Vlen-1:0] value = mask_reg_value(ctx, vd);
      bit [Vlen-1:0] known = mask_reg_known(ctx, vd);

      if (!insn[25]) return result_illegal();
      for (longint unsigned i = ctx_vstart[ctx]; i < ctx_vl[ctx]; i++) begin
        case (funct6)
          F6Mandn: value[i] = a[i] & ~b[i];
          F6Mand:  value[i] = a[i] & b[i];
          F6Mor:   value[i] = a[i] | b[i];
          F6Mxor:  value[i] = a[i] ^ b[i];
          F6Morn:  value[i] = a[i] | ~b[i];
          F6Mnand: value[i] = ~(a[i] & b[i]);
          F6Mnor:  value[i] = ~(a[i] | b[i]);
          default: value[i] = ~(a[i] ^ b[i]);
        endcase
        known[i] = a_known[i] && b_known[i];
      end
      mask_reg_write(ctx, vd, value, known);
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // Integer and FP reductions into element 0 of vd
    protected function sph_ref_result_t execute_reduce(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [5:0] funct6 = insn[31:26];
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      bit is_fp = insn[14:12] == Opfvv;
      int vd = int'(insn[11:7]);
      int sew = get_sew(ctx);
      int size = sew / 8;
      longint unsigned mask_sew = (sew == 64) ? '1 : 64'hFFFF_FFFF;
      longint unsigned operands[$];
      longint unsigned acc;
      bit known;

      // RVV reserves a nonzero vstart for reductions
      if (ctx_vstart[ctx] != 0) return result_illegal();
      if (vs2 % get_lmul(ctx) != 0) return result_illegal();
      if (ctx_vl[ctx] == 0) return result;

      // Gather the scalar and the active elements in element order
      acc = elem_read(ctx, vs1, 0, size, known);
      operands.push_back(acc);
      for (longint unsigned i = 0; i < ctx_vl[ctx]; i++) begin
        bit active = 1'b1;
        bit active_known = 1'b1;
        bit element_known;
        if (!vm) active = mask_bit(ctx, i, active_known);
        known &= active_known;
        if (!active) continue;
        operands.push_back(elem_read(ctx, vs2, i, size, element_known));
        known &= element_known;
      end

      // Take vfredusum, vfredmin and vfredmax through the cross-lane unit's tree
      if (is_fp && funct6 != F6Fredosum) begin
        bit [4:0] fflags = 5'b0;
        acc = unordered_reduce(ctx, req, acc, fflags);
        result.fflags = fflags;
        result.fflags_known = known && fred_flags_checked;
        elem_write(ctx, vd, 0, size, acc, known);
        ctx_vstart[ctx] = 0;
        return result;
      end

      // Fold the rest in element order, rounding every FP step
      for (int k = 1; k < operands.size(); k++) begin
        longint unsigned x = operands[k];
        int flags = 0;
        if (is_fp) begin
          acc = sph_ref_fp_addsub(acc, x, 0, sew == 64, int'(req.frm), flags);
          result.fflags |= flags[4:0];
        end else begin
          case (funct6)
            F6Redsum:  acc = acc + x;
            F6Redand:  acc = acc & x;
            F6Redor:   acc = acc | x;
            F6Redxor:  acc = acc ^ x;
            F6Redminu: acc = x < acc ? x : acc;
            F6Redmin:  acc = to_signed(x, sew) < to_signed(acc, sew) ? x : acc;
            F6Redmaxu: acc = x > acc ? x : acc;
            default:   acc = to_signed(x, sew) > to_signed(acc, sew) ? x : acc;
          endcase
        end
        acc &= mask_sew;
      end

      // A lone NaN scalar of vfredosum may or may not be made canonical
      if (is_fp && operands.size() == 1 && fp_is_nan(acc, sew)) known = 1'b0;
      result.fflags_known = known && !(is_fp && !fred_flags_checked);
      elem_write(ctx, vd, 0, size, acc, known);
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // Join two tree values. An empty side passes the other through with its bits unchanged.
    protected function sph_ref_tree_t tree_join(bit [5:0] funct6, int sew, int frm,
                                                sph_ref_tree_t x, sph_ref_tree_t y,
                                                inout bit [4:0] fflags);
      sph_ref_tree_t joined;
      int flags = 0;
      if (!x.full) return y;
      if (!y.full) return x;
      joined.full = 1'b1;
      case (funct6)
        F6Fredmin: joined.value = fp_min_max(x.value, y.value, sew, 1'b0, flags);
        F6Fredmax: joined.value = fp_min_max(x.value, y.value, sew, 1'b1, flags);
        default:   joined.value = sph_ref_fp_addsub(x.value, y.value, 0, sew == 64, frm, flags);
      endcase
      if (sew == 32) joined.value &= 64'hFFFF_FFFF;
      fflags |= flags[4:0];
      return joined;
    endfunction

    // Even and odd positions of a SEW 32 row form trees of their own
    protected static function int side_of(int position, int sew);
      return (sew == 32) ? position % 2 : 0;
    endfunction

    // Complete binary tree, joining neighbours level by level
    protected function sph_ref_tree_t tree_levels(bit [5:0] funct6, int sew, int frm,
                                                  sph_ref_tree_t leaves[$], inout bit [4:0] fflags);
      while (leaves.size() > 1) begin
        sph_ref_tree_t level[$];
        for (int k = 0; k < leaves.size(); k += 2)
        level.push_back(tree_join(funct6, sew, frm, leaves[k], leaves[k+1], fflags));
        leaves = level;
      end
      return leaves[0];
    endfunction

    // Rows through the tree into eight partial values, then the final chain
    protected function longint unsigned unordered_reduce(
        int ctx, core_issue_t req, longint unsigned scalar, inout bit [4:0] fflags);
      bit [5:0] funct6 = req.insn[31:26];
      bit vm = req.insn[25];
      int vs2 = int'(req.insn[24:20]);
      int sew = get_sew(ctx);
      int size = sew / 8;
      int frm = int'(req.frm);
      int row_elems = (sew == 64) ? NumLanes : 2 * NumLanes;
      int rows = RowsPerReg * get_lmul(ctx);
      sph_ref_tree_t partial[8];
      sph_ref_tree_t total;

      partial[0] = '{full: 1'b1, value: scalar};
      for (int k = 1; k < 8; k++) partial[k] = '{full: 1'b0, value: 0};

      for (int q = 0; q < rows; q++) begin
        sph_ref_tree_t leaves[2][$];
        sph_ref_tree_t row_value;
        sph_ref_tree_t even;
        sph_ref_tree_t odd;

        // Collect the leaves, even and odd positions apart at SEW 32
        for (int p = 0; p < row_elems; p++) begin
          longint unsigned i = longint'(q * row_elems + p);
          sph_ref_tree_t leaf = '{full: 1'b0, value: 0};
          bit unused_known;
          if (i < ctx_vl[ctx]) begin
            leaf.full = vm ? 1'b1 : mask_bit(ctx, i, unused_known);
            if (leaf.full) leaf.value = elem_read(ctx, vs2, i, size, unused_known);
          end
          leaves[side_of(p, sew)].push_back(leaf);
        end

        // Reduce the row and fold it into its partial value
        if (sew == 64) begin
          row_value = tree_levels(funct6, sew, frm, leaves[0], fflags);
        end else begin
          even = tree_levels(funct6, sew, frm, leaves[0], fflags);
          odd = tree_levels(funct6, sew, frm, leaves[1], fflags);
          row_value = tree_join(funct6, sew, frm, even, odd, fflags);
        end
        partial[q%8] = tree_join(funct6, sew, frm, partial[q%8], row_value, fflags);
      end

      // Chain the partial values
      total = partial[0];
      for (int k = 1; k < 8; k++) total = tree_join(funct6, sew, frm, total, partial[k], fflags);
      return total.value;
    endfunction

    // vrgather: indices at or past VLMAX give 0
    protected function sph_ref_result_t execute_gather(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit vm = insn[25];
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      bit [2:0] funct3 = insn[14:12];
      int vd = int'(insn[11:7]);
      int size = get_sew(ctx) / 8;
      int lmul = get_lmul(ctx);
      longint unsigned vlmax = get_vlmax(ctx);
      longint unsigned values[$];
      bit values_known[$];

      if (!vm && vd == 0) return result_illegal();
      if (vd % lmul != 0 || vs2 % lmul != 0) return result_illegal();
      if (funct3 == Opivv && vs1 % lmul != 0) return result_illegal();

      // RVV reserves a destination over a source
      if (vd == vs2 || (funct3 == Opivv && vd == vs1)) return result_illegal();

      // Read every source first, then write the body
      for (longint unsigned i = 0; i < ctx_vl[ctx]; i++) begin
        bit index_known = 1'b1;
        bit known = 1'b1;
        longint unsigned index;
        longint unsigned value = 0;
        case (funct3)
          Opivv:   index = elem_read(ctx, vs1, i, size, index_known);
          Opivx:   index = req.rs1;
          default: index = longint'(insn[19:15]);
        endcase
        if (index < vlmax) value = elem_read(ctx, vs2, index, size, known);
        values.push_back(value);
        values_known.push_back(known && index_known);
      end
      for (longint unsigned i = ctx_vstart[ctx]; i < ctx_vl[ctx]; i++) begin
        bit active = 1'b1;
        bit active_known = 1'b1;
        if (!vm) active = mask_bit(ctx, i, active_known);
        if (!active && active_known) continue;
        elem_write(ctx, vd, i, size, values[i], values_known[i] && active_known);
      end
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // vcompress packs the elements selected by vs1 to the bottom of vd
    protected function sph_ref_result_t execute_compress(int ctx, core_issue_t req);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      int vs2 = int'(insn[24:20]);
      int vs1 = int'(insn[19:15]);
      int vd = int'(insn[11:7]);
      int size = get_sew(ctx) / 8;
      int lmul = get_lmul(ctx);
      bit [Vlen-1:0] select = mask_reg_value(ctx, vs1);
      bit [Vlen-1:0] select_known = mask_reg_known(ctx, vs1);
      longint unsigned values[$];
      bit values_known[$];
      bit order_known = 1'b1;

      // RVV reserves the masked form and a nonzero vstart
      if (!insn[25] || ctx_vstart[ctx] != 0) return result_illegal();
      if (vd % lmul != 0 || vs2 % lmul != 0) return result_illegal();

      // An unknown selector bit leaves every later position unknown
      for (longint unsigned i = 0; i < ctx_vl[ctx]; i++) begin
        bit known;
        longint unsigned value;
        order_known &= select_known[i];
        if (!select[i] && select_known[i]) continue;
        value = elem_read(ctx, vs2, i, size, known);
        values.push_back(value);
        values_known.push_back(known && order_known);
      end
      foreach (values[k]) elem_write(ctx, vd, k, size, values[k], values_known[k]);
      if (!order_known) begin
        for (longint unsigned k = values.size(); k < ctx_vl[ctx]; k++) begin
          bit known;
          longint unsigned value = elem_read(ctx, vd, k, size, known);
          elem_write(ctx, vd, k, size, value, 1'b0);
        end
      end
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

    // Element address check against the window and alignment
    protected function int address_fault(int ctx, longint unsigned addr, int size, bit store);
      if (addr % size != 0) return store ? CauseStoreMisaligned : CauseLoadMisaligned;
      if (addr < win_base[ctx] || win_bound[ctx] < size || addr > win_bound[ctx] - size)
        return store ? CauseStoreAccess : CauseLoadAccess;
      return 0;
    endfunction

    // Vector loads and stores
    protected function sph_ref_result_t execute_mem(int ctx, core_issue_t req, bit store);
      sph_ref_result_t result = result_none();
      bit [31:0] insn = req.insn;
      bit [2:0] nf = insn[31:29];
      bit mew = insn[28];
      bit [1:0] mop = insn[27:26];
      bit vm = insn[25];
      bit [4:0] umop = insn[24:20];
      bit [2:0] width = insn[14:12];
      int vd = int'(insn[11:7]);
      int vs2 = int'(insn[24:20]);
      sph_ref_access_e access;
      int eew;
      int size;
      int data_size;
      int emul_log2;
      int index_emul_log2;
      int group;
      longint unsigned evl;
      int unsigned names[longint unsigned];

      // Decode the width and the access form
      case (width)
        3'b000:  eew = 8;
        3'b101:  eew = 16;
        3'b110:  eew = 32;
        3'b111:  eew = 64;
        default: return result_illegal();
      endcase
      if (mew) return result_illegal();

      case (mop)
        2'b00: begin
          case (umop)
            5'b00000: access = AccessUnit;
            5'b01000: access = AccessWhole;
            5'b01011: access = AccessMask;
            5'b10000: begin
              if (store) return result_illegal();
              access = AccessFirstFault;
            end
            default:  return result_illegal();
          endcase
        end
        2'b10:   access = AccessStrided;
        default: access = AccessIndexed;
      endcase

      // Refuse the forms that are not built yet
      if (!mem_extended_legal) begin
        if (!vm || access inside {AccessIndexed, AccessWhole, AccessMask, AccessFirstFault})
          return result_illegal();
        if (store && access == AccessStrided) return result_illegal();
      end

      // Check legality and size the access. vs<n>r.v is encoded with EEW 8 only.
      if (access == AccessWhole) begin
        if (!vm || !(nf inside {3'd0, 3'd1, 3'd3, 3'd7})) return result_illegal();
        if (store ? eew != 8 : eew < 32) return result_illegal();
        group = int'(nf) + 1;
        if (vd % group != 0) return result_illegal();
        size = eew / 8;
        data_size = size;
        evl = longint'(group * Vlen / eew);
      end else if (access == AccessMask) begin
        if (!vm || nf != 0 || eew != 8 || ctx_vill[ctx]) return result_illegal();
        size = 1;
        data_size = 1;
        evl = (ctx_vl[ctx] + 7) / 8;
      end else begin
        if (nf != 0 || eew < 32 || ctx_vill[ctx]) return result_illegal();
        if (!vm && !store && vd == 0) return result_illegal();
        emul_log2 = int'(ctx_vtype[ctx][2:0]) + $clog2(eew) - $clog2(get_sew(ctx));
        if (access == AccessIndexed) begin
          // Data follows SEW and LMUL, and the index group may be half a register
          index_emul_log2 = emul_log2;
          if (index_emul_log2 < -1 || index_emul_log2 > 3) return result_illegal();
          if (index_emul_log2 > 0 && vs2 % (1 << index_emul_log2) != 0) return result_illegal();
          group = get_lmul(ctx);
          if (vd % group != 0) return result_illegal();
          if (!store && eew != get_sew(
                  ctx
              ) && vd < vs2 + (1 << (index_emul_log2 < 0 ? 0 : index_emul_log2)) &&
                  vs2 < vd + group)
            return result_illegal();
          size = eew / 8;
          data_size = get_sew(ctx) / 8;
        end else begin
          if (emul_log2 < 0 || emul_log2 > 3) return result_illegal();
          if (vd % (1 << emul_log2) != 0) return result_illegal();
          size = eew / 8;
          data_size = size;
        end
        evl = ctx_vl[ctx];
      end

      // Walk the elements in ascending order
      for (longint unsigned i = ctx_vstart[ctx]; i < evl; i++) begin
        longint unsigned addr;
        int cause;

        if (!vm) begin
          bit known;
          if (!mask_bit(ctx, i, known) && known) continue;
        end

        case (access)
          AccessStrided: addr = req.rs1 + i * req.rs2;
          AccessIndexed: begin
            bit known;
            addr = req.rs1 + elem_read(ctx, vs2, i, size, known);
            if (!known) $warning("sph_ref_model: unknown index at element %0d", i);
          end
          default: addr = req.rs1 + i * data_size;
        endcase

        // Check a store here, once, against the window in force when it is issued. The drain
        // writes every element that passed, even if the window shrinks before it.
        cause = address_fault(ctx, addr, data_size, store);

        // Take a bus error only where the window and alignment allow the read
        if (cause == 0 && !store && read_error(addr, data_size)) cause = CauseLoadAccess;
        if (cause != 0) begin
          if (access == AccessFirstFault && i > 0) begin
            ctx_vl[ctx] = i;
            result.fof_vl_valid = 1'b1;
            result.fof_vl = int'(i);
            break;
          end
          result.trap = 1'b1;
          result.cause = cause;
          result.vstart = int'(i);
          ctx_vstart[ctx] = int'(i);
          break;
        end

        // Move the element
        for (int k = 0; k < data_size; k++) begin
          int index = vrf_index(ctx, vd, int'(i) * data_size + k);
          if (store) begin
            mem_data[addr+k]  = vrf_data[index];
            mem_valid[addr+k] = vrf_known[index];
            if (names.exists(addr + k)) names[addr+k]++;
            else names[addr+k] = 1;
          end else begin
            vrf_data[index]  = mem_read(addr + k);
            vrf_known[index] = mem_known(addr + k);
          end
        end
      end

      // Elements below a fault are written, so they count as well
      if (store) count_store(names);
      if (result.trap) return result;
      ctx_vstart[ctx] = 0;
      return result;
    endfunction

  endclass

  // Instruction encoders and the random program generator
  class sph_ref_progs;

    // vtype fields
    static function bit [2:0] vsew_code(int sew);
      case (sew)
        8: return 3'd0;
        16: return 3'd1;
        32: return 3'd2;
        64: return 3'd3;
        default: return 3'd7;
      endcase
    endfunction

    static function bit [2:0] vlmul_code(int lmul);
      case (lmul)
        1: return 3'd0;
        2: return 3'd1;
        4: return 3'd2;
        8: return 3'd3;
        -8: return 3'd5;
        -4: return 3'd6;
        -2: return 3'd7;
        default: return 3'd4;
      endcase
    endfunction

    // A negative lmul is fractional
    static function bit [10:0] vtype_bits(int sew, int lmul, bit ta = 1'b0, bit ma = 1'b0);
      return {3'b000, ma, ta, vsew_code(sew), vlmul_code(lmul)};
    endfunction

    // Configuration
    static function bit [31:0] vsetvli_raw(int rd, int rs1, bit [10:0] zimm);
      return {1'b0, zimm, 5'(rs1), Opcfg, 5'(rd), OpcodeOpV};
    endfunction

    static function bit [31:0] vsetvli(int rd, int rs1, int sew, int lmul);
      return vsetvli_raw(rd, rs1, vtype_bits(sew, lmul));
    endfunction

    static function bit [31:0] vsetivli_raw(int rd, int uimm, bit [9:0] zimm);
      return {2'b11, zimm, 5'(uimm), Opcfg, 5'(rd), OpcodeOpV};
    endfunction

    static function bit [31:0] vsetivli(int rd, int uimm, int sew, int lmul);
      bit [10:0] zimm = vtype_bits(sew, lmul);
      return vsetivli_raw(rd, uimm, zimm[9:0]);
    endfunction

    static function bit [31:0] vsetvl(int rd, int rs1, int rs2);
      return {7'b1000000, 5'(rs2), 5'(rs1), Opcfg, 5'(rd), OpcodeOpV};
    endfunction

    static function bit is_vset(bit [31:0] insn);
      return insn[6:0] == OpcodeOpV && insn[14:12] == Opcfg;
    endfunction

    // Loads and stores
    static function bit [2:0] width_code(int eew);
      case (eew)
        8: return 3'b000;
        16: return 3'b101;
        32: return 3'b110;
        64: return 3'b111;
        default: return 3'b001;
      endcase
    endfunction

    static function bit [31:0] mem_insn(bit store, int nf, bit [1:0] mop, bit vm, int field2,
                                        int rs1, int eew, int vd);
      return {
        3'(nf),
        1'b0,
        mop,
        vm,
        5'(field2),
        5'(rs1),
        width_code(eew),
        5'(vd),
        store ? OpcodeStoreFp : OpcodeLoadFp
      };
    endfunction

    static function bit [31:0] vle(int eew, int vd, int rs1, bit vm = 1'b1);
      return mem_insn(1'b0, 0, 2'b00, vm, 0, rs1, eew, vd);
    endfunction

    static function bit [31:0] vse(int eew, int vs3, int rs1, bit vm = 1'b1);
      return mem_insn(1'b1, 0, 2'b00, vm, 0, rs1, eew, vs3);
    endfunction

    static function bit [31:0] vlse(int eew, int vd, int rs1, int rs2, bit vm = 1'b1);
      return mem_insn(1'b0, 0, 2'b10, vm, rs2, rs1, eew, vd);
    endfunction

    static function bit [31:0] vsse(int eew, int vs3, int rs1, int rs2, bit vm = 1'b1);
      return mem_insn(1'b1, 0, 2'b10, vm, rs2, rs1, eew, vs3);
    endfunction

    static function bit [31:0] vleff(int eew, int vd, int rs1, bit vm = 1'b1);
      return mem_insn(1'b0, 0, 2'b00, vm, 5'b10000, rs1, eew, vd);
    endfunction

    static function bit [31:0] vluxei(int eew, int vd, int rs1, int vs2, bit vm = 1'b1);
      return mem_insn(1'b0, 0, 2'b01, vm, vs2, rs1, eew, vd);
    endfunction

    static function bit [31:0] vloxei(int eew, int vd, int rs1, int vs2, bit vm = 1'b1);
      return mem_insn(1'b0, 0, 2'b11, vm, vs2, rs1, eew, vd);
    endfunction

    static function bit [31:0] vsuxei(int eew, int vs3, int rs1, int vs2, bit vm = 1'b1);
      return mem_insn(1'b1, 0, 2'b01, vm, vs2, rs1, eew, vs3);
    endfunction

    static function bit [31:0] vsoxei(int eew, int vs3, int rs1, int vs2, bit vm = 1'b1);
      return mem_insn(1'b1, 0, 2'b11, vm, vs2, rs1, eew, vs3);
    endfunction

    static function bit [31:0] vlre(int nregs, int eew, int vd, int rs1);
      return mem_insn(1'b0, nregs - 1, 2'b00, 1'b1, 5'b01000, rs1, eew, vd);
    endfunction

    static function bit [31:0] vsr(int nregs, int vs3, int rs1);
      return mem_insn(1'b1, nregs - 1, 2'b00, 1'b1, 5'b01000, rs1, 8, vs3);
    endfunction

    static function bit [31:0] vlm(int vd, int rs1);
      return mem_insn(1'b0, 0, 2'b00, 1'b1, 5'b01011, rs1, 8, vd);
    endfunction

    static function bit [31:0] vsm(int vs3, int rs1);
      return mem_insn(1'b1, 0, 2'b00, 1'b1, 5'b01011, rs1, 8, vs3);
    endfunction

    static function bit [31:0] vlseg2e(int eew, int vd, int rs1);
      return mem_insn(1'b0, 1, 2'b00, 1'b1, 0, rs1, eew, vd);
    endfunction

    // Arithmetic
    static function bit [31:0] opv(bit [5:0] funct6, bit [2:0] funct3, int vd, int vs2, int field1,
                                   bit vm = 1'b1);
      return {funct6, vm, 5'(vs2), 5'(field1), funct3, 5'(vd), OpcodeOpV};
    endfunction

    static function bit [31:0] vadd_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Add, Opivv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vadd_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Add, Opivx, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vadd_vi(int vd, int vs2, int imm, bit vm = 1'b1);
      return opv(F6Add, Opivi, vd, vs2, imm, vm);
    endfunction

    static function bit [31:0] vsub_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Sub, Opivv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vsub_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Sub, Opivx, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vrsub_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Rsub, Opivx, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vrsub_vi(int vd, int vs2, int imm, bit vm = 1'b1);
      return opv(F6Rsub, Opivi, vd, vs2, imm, vm);
    endfunction

    static function bit [31:0] vand_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6And, Opivv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vand_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6And, Opivx, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vand_vi(int vd, int vs2, int imm, bit vm = 1'b1);
      return opv(F6And, Opivi, vd, vs2, imm, vm);
    endfunction

    static function bit [31:0] vor_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Or, Opivv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vor_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Or, Opivx, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vor_vi(int vd, int vs2, int imm, bit vm = 1'b1);
      return opv(F6Or, Opivi, vd, vs2, imm, vm);
    endfunction

    static function bit [31:0] vxor_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Xor, Opivv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vxor_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Xor, Opivx, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vxor_vi(int vd, int vs2, int imm, bit vm = 1'b1);
      return opv(F6Xor, Opivi, vd, vs2, imm, vm);
    endfunction

    static function bit [31:0] vfadd_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Add, Opfvv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vfadd_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Add, Opfvf, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vfsub_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Sub, Opfvv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vfsub_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Sub, Opfvf, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vfrsub_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Frsub, Opfvf, vd, vs2, rs1, vm);
    endfunction

    static function bit [31:0] vmv_x_s(int rd, int vs2);
      return opv(F6Wxunary0, Opmvv, rd, vs2, 0, 1'b1);
    endfunction

    static function bit [31:0] vmand_mm(int vd, int vs2, int vs1);
      return opv(F6Mand, Opmvv, vd, vs2, vs1);
    endfunction

    // Shifts, min and max
    static function bit [31:0] vsll_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Sll, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vsll_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Sll, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vsll_vi(int vd, int vs2, int uimm, bit vm = 1'b1);
      return opv(F6Sll, Opivi, vd, vs2, uimm, vm);
    endfunction
    static function bit [31:0] vsrl_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Srl, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vsrl_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Srl, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vsrl_vi(int vd, int vs2, int uimm, bit vm = 1'b1);
      return opv(F6Srl, Opivi, vd, vs2, uimm, vm);
    endfunction
    static function bit [31:0] vsra_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Sra, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vsra_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Sra, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vsra_vi(int vd, int vs2, int uimm, bit vm = 1'b1);
      return opv(F6Sra, Opivi, vd, vs2, uimm, vm);
    endfunction
    static function bit [31:0] vminu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Minu, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vminu_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Minu, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmin_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Min, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmin_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Min, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmaxu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Maxu, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmaxu_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Maxu, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmax_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Max, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmax_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Max, Opivx, vd, vs2, rs1, vm);
    endfunction

    // Moves and vid.v
    static function bit [31:0] vmv_v_v(int vd, int vs1);
      return opv(F6Mv, Opivv, vd, 0, vs1);
    endfunction
    static function bit [31:0] vmv_v_x(int vd, int rs1);
      return opv(F6Mv, Opivx, vd, 0, rs1);
    endfunction
    static function bit [31:0] vmv_v_i(int vd, int imm);
      return opv(F6Mv, Opivi, vd, 0, imm);
    endfunction
    static function bit [31:0] vfmv_v_f(int vd, int rs1);
      return opv(F6Mv, Opfvf, vd, 0, rs1);
    endfunction
    static function bit [31:0] vid_v(int vd, bit vm = 1'b1);
      return opv(F6Munary0, Opmvv, vd, 0, UnaryId, vm);
    endfunction

    // Integer multiply
    static function bit [31:0] vmul_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Mul, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmul_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Mul, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmulh_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Mulh, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmulh_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Mulh, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmulhu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Mulhu, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmulhu_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Mulhu, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmulhsu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Mulhsu, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmulhsu_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Mulhsu, Opmvx, vd, vs2, rs1, vm);
    endfunction

    // Multiply-add, in assembler operand order
    static function bit [31:0] vmacc_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Macc, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmacc_vx(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Macc, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vnmsac_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Nmsac, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vnmsac_vx(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Nmsac, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmadd_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Madd, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmadd_vx(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Madd, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vnmsub_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Nmsub, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vnmsub_vx(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Nmsub, Opmvx, vd, vs2, rs1, vm);
    endfunction

    // FP multiply
    static function bit [31:0] vfmul_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fmul, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmul_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Fmul, Opfvf, vd, vs2, rs1, vm);
    endfunction

    // FMA, in assembler operand order
    static function bit [31:0] vfmacc_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmacc, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmacc_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmacc, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfnmacc_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmacc, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfnmacc_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmacc, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfmsac_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmsac, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmsac_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmsac, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfnmsac_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmsac, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfnmsac_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmsac, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfmadd_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmadd, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmadd_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmadd, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfnmadd_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmadd, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfnmadd_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmadd, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfmsub_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmsub, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmsub_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fmsub, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfnmsub_vv(int vd, int vs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmsub, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfnmsub_vf(int vd, int rs1, int vs2, bit vm = 1'b1);
      return opv(F6Fnmsub, Opfvf, vd, vs2, rs1, vm);
    endfunction

    // FP min, max and sign injection
    static function bit [31:0] vfmin_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fmin, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmin_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Fmin, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfmax_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fmax, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfmax_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Fmax, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfsgnj_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fsgnj, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfsgnj_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Fsgnj, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfsgnjn_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fsgnjn, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfsgnjn_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Fsgnjn, Opfvf, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfsgnjx_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fsgnjx, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfsgnjx_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Fsgnjx, Opfvf, vd, vs2, rs1, vm);
    endfunction

    // FP classify and convert
    static function bit [31:0] vfclass_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary1, Opfvv, vd, vs2, UnaryFclass, vm);
    endfunction
    static function bit [31:0] vfcvt_xu_f_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary0, Opfvv, vd, vs2, UnaryCvtXuF, vm);
    endfunction
    static function bit [31:0] vfcvt_x_f_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary0, Opfvv, vd, vs2, UnaryCvtXF, vm);
    endfunction
    static function bit [31:0] vfcvt_rtz_xu_f_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary0, Opfvv, vd, vs2, UnaryCvtRtzXuF, vm);
    endfunction
    static function bit [31:0] vfcvt_rtz_x_f_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary0, Opfvv, vd, vs2, UnaryCvtRtzXF, vm);
    endfunction
    static function bit [31:0] vfcvt_f_xu_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary0, Opfvv, vd, vs2, UnaryCvtFXu, vm);
    endfunction
    static function bit [31:0] vfcvt_f_x_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary0, Opfvv, vd, vs2, UnaryCvtFX, vm);
    endfunction

    // Compares into a mask register
    static function bit [31:0] vmcmp(bit [5:0] funct6, bit [2:0] funct3, int vd, int vs2,
                                     int field1, bit vm = 1'b1);
      return opv(funct6, funct3, vd, vs2, field1, vm);
    endfunction
    static function bit [31:0] vmseq_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Mseq, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmslt_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Mslt, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vmsgtu_vi(int vd, int vs2, int imm, bit vm = 1'b1);
      return opv(F6Msgtu, Opivi, vd, vs2, imm, vm);
    endfunction
    static function bit [31:0] vmflt_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Mflt, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vmfge_vf(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Mfge, Opfvf, vd, vs2, rs1, vm);
    endfunction

    // Merges
    static function bit [31:0] vmerge_vvm(int vd, int vs2, int vs1);
      return opv(F6Mv, Opivv, vd, vs2, vs1, 1'b0);
    endfunction
    static function bit [31:0] vmerge_vxm(int vd, int vs2, int rs1);
      return opv(F6Mv, Opivx, vd, vs2, rs1, 1'b0);
    endfunction
    static function bit [31:0] vmerge_vim(int vd, int vs2, int imm);
      return opv(F6Mv, Opivi, vd, vs2, imm, 1'b0);
    endfunction
    static function bit [31:0] vfmerge_vfm(int vd, int vs2, int rs1);
      return opv(F6Mv, Opfvf, vd, vs2, rs1, 1'b0);
    endfunction

    // Mask-register logic, funct6 F6Mandn to F6Mxnor
    static function bit [31:0] vmlogic_mm(bit [5:0] funct6, int vd, int vs2, int vs1);
      return opv(funct6, Opmvv, vd, vs2, vs1, 1'b1);
    endfunction

    // Scalar and whole-register moves
    static function bit [31:0] vmv_s_x(int vd, int rs1);
      return opv(F6Wxunary0, Opmvx, vd, 0, rs1, 1'b1);
    endfunction
    static function bit [31:0] vfmv_s_f(int vd, int rs1);
      return opv(F6Wxunary0, Opfvf, vd, 0, rs1, 1'b1);
    endfunction
    static function bit [31:0] vfmv_f_s(int rd, int vs2);
      return opv(F6Wxunary0, Opfvv, rd, vs2, 0, 1'b1);
    endfunction
    static function bit [31:0] vmv_nr_r(int count, int vd, int vs2);
      return opv(F6Mvnr, Opivi, vd, vs2, count - 1, 1'b1);
    endfunction

    // Reductions, funct6 F6Redsum to F6Redmax or F6Fredusum to F6Fredmax
    static function bit [31:0] vred_vs(bit [5:0] funct6, int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(funct6, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfred_vs(bit [5:0] funct6, int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(funct6, Opfvv, vd, vs2, vs1, vm);
    endfunction

    // Gather, compress, population count and find-first
    static function bit [31:0] vrgather_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Rgather, Opivv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vrgather_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Rgather, Opivx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vrgather_vi(int vd, int vs2, int uimm, bit vm = 1'b1);
      return opv(F6Rgather, Opivi, vd, vs2, uimm, vm);
    endfunction
    static function bit [31:0] vcompress_vm(int vd, int vs2, int vs1);
      return opv(F6Compress, Opmvv, vd, vs2, vs1, 1'b1);
    endfunction
    static function bit [31:0] vcpop_m(int rd, int vs2, bit vm = 1'b1);
      return opv(F6Wxunary0, Opmvv, rd, vs2, UnaryCpop, vm);
    endfunction
    static function bit [31:0] vfirst_m(int rd, int vs2, bit vm = 1'b1);
      return opv(F6Wxunary0, Opmvv, rd, vs2, UnaryFirst, vm);
    endfunction

    // Outside the subset: divide, square root, widening and narrowing
    static function bit [31:0] vdivu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Vdivu, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vdiv_vx(int vd, int vs2, int rs1, bit vm = 1'b1);
      return opv(F6Vdiv, Opmvx, vd, vs2, rs1, vm);
    endfunction
    static function bit [31:0] vfdiv_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fdiv, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfsqrt_v(int vd, int vs2, bit vm = 1'b1);
      return opv(F6Funary1, Opfvv, vd, vs2, UnaryFsqrt, vm);
    endfunction
    static function bit [31:0] vwmul_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Vwmul, Opmvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vfwadd_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Fwadd, Opfvv, vd, vs2, vs1, vm);
    endfunction
    static function bit [31:0] vnsrl_wv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Nsrl, Opivv, vd, vs2, vs1, vm);
    endfunction

    // Not in the supported subset
    static function bit [31:0] vwaddu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Waddu, Opmvv, vd, vs2, vs1, vm);
    endfunction

    static function bit [31:0] vsaddu_vv(int vd, int vs2, int vs1, bit vm = 1'b1);
      return opv(F6Saddu, Opivv, vd, vs2, vs1, vm);
    endfunction

    // CSR accesses
    static function bit [31:0] csr_op(bit [2:0] funct3, int rd, bit [11:0] csr, int rs1);
      return {csr, 5'(rs1), funct3, 5'(rd), OpcodeSystem};
    endfunction

    static function bit [31:0] csrr(int rd, bit [11:0] csr);
      return csr_op(3'b010, rd, csr, 0);
    endfunction

    static function bit [31:0] csrw(bit [11:0] csr, int rs1);
      return csr_op(3'b001, 0, csr, rs1);
    endfunction

    static function bit [31:0] csrrw(int rd, bit [11:0] csr, int rs1);
      return csr_op(3'b001, rd, csr, rs1);
    endfunction

    static function bit [31:0] csrwi(bit [11:0] csr, int uimm);
      return csr_op(3'b101, 0, csr, uimm);
    endfunction

    // fence rw, rw
    static function bit [31:0] fence();
      return {4'b0000, 4'b0011, 4'b0011, 5'd0, 3'b000, 5'd0, OpcodeMiscMem};
    endfunction

    // Issue payload
    static function core_issue_t issue(bit [31:0] insn, longint unsigned rs1 = 0,
                                       longint unsigned rs2 = 0, longint unsigned fscalar = 0,
                                       int frm = 0, int tag = 0);
      core_issue_t req;
      req.insn = insn;
      req.rs1 = rs1;
      req.rs2 = rs2;
      req.fscalar = fscalar;
      req.frm = 3'(frm);
      req.tag = CoreTagW'(tag);
      return req;
    endfunction

    // Random FP values of every class
    static function bit [63:0] random_fp64();
      bit sign = 1'($urandom);
      bit [51:0] fraction = {20'($urandom), $urandom};
      case ($urandom_range(
          0, 15
      ))
        0: return {sign, 63'h0};
        1: return {sign, 11'h7FF, 52'h0};
        2: return {sign, 11'h7FF, 1'b1, fraction[50:0]};
        3: return {sign, 11'h7FF, 1'b0, fraction[50:1], 1'b1};
        4, 5: return {sign, 11'h000, fraction[51:1], 1'b1};
        6: return {sign, 11'h7FE, fraction};
        7: return {sign, 11'($urandom_range(1, 54)), fraction};
        default: return {sign, 11'($urandom_range(1013, 1033)), fraction};
      endcase
    endfunction

    static function bit [31:0] random_fp32();
      bit sign = 1'($urandom);
      bit [22:0] fraction = 23'($urandom);
      case ($urandom_range(
          0, 15
      ))
        0: return {sign, 31'h0};
        1: return {sign, 8'hFF, 23'h0};
        2: return {sign, 8'hFF, 1'b1, fraction[21:0]};
        3: return {sign, 8'hFF, 1'b0, fraction[21:1], 1'b1};
        4, 5: return {sign, 8'h00, fraction[22:1], 1'b1};
        6: return {sign, 8'hFE, fraction};
        7: return {sign, 8'($urandom_range(1, 25)), fraction};
        default: return {sign, 8'($urandom_range(117, 137)), fraction};
      endcase
    endfunction

    static function bit [63:0] random_word();
      case ($urandom_range(
          0, 3
      ))
        0: return random_fp64();
        1: return {$urandom, $urandom};
        default: return {random_fp32(), random_fp32()};
      endcase
    endfunction

    // Mix in the instructions behind the model's arith_extended_legal
    bit arith_extended_legal;

    // Mix in the instructions behind the model's xlu_extended_legal, and
    // vcompress among them while compress_legal is set
    bit xlu_extended_legal;
    bit compress_legal = 1'b1;

    // Generator state
    protected sph_ref_model shadow;
    protected int prog_ctx;
    protected int tag;
    protected longint unsigned data_start;
    protected longint unsigned data_end;
    protected core_issue_t queue[$];

    // Instruction mix in percent; the rest are integer operations
    int weight_vset = 8;
    int weight_load = 12;
    int weight_strided = 8;
    int weight_store = 10;
    int weight_fp = 22;
    int weight_mv = 4;
    int weight_csr = 4;
    int weight_xlu = 35;
    int vstart_percent = 10;
    int mask_percent = 40;

    // Run each instruction on the shadow model, which must accept it
    protected function void emit(core_issue_t req);
      sph_ref_result_t result;
      req.tag = CoreTagW'(tag);
      tag++;
      result = shadow.execute(prog_ctx, req);
      if (result.trap)
        $error(
            "sph_ref_progs: generated instruction %08h traps with cause %0d", req.insn, result.cause
        );
      queue.push_back(req);
    endfunction

    protected function int random_reg();
      return $urandom_range(1, 31);
    endfunction

    protected function int random_group(int group, bit avoid_v0);
      int count = NumVregs / group;
      return group * $urandom_range(avoid_v0 ? 1 : 0, count - 1);
    endfunction

    // Pick an EEW whose EMUL is 1 to 8
    protected function int random_eew();
      int sew = shadow.get_sew(prog_ctx);
      int lmul = shadow.get_lmul(prog_ctx);
      int eew = $urandom_range(0, 1) ? 64 : 32;
      int emul = lmul * eew / sew;
      if (eew < sew && lmul == 1) return sew;
      if (emul > 8) return sew;
      return eew;
    endfunction

    protected function longint unsigned random_aligned(longint unsigned low, longint unsigned high,
                                                       int size);
      longint unsigned slots = (high - low) / size;
      longint unsigned pick = {$urandom, $urandom} % (slots + 1);
      return low + pick * size;
    endfunction

    // Optionally set vstart ahead of a vector instruction
    protected function void maybe_vstart();
      longint unsigned vl = shadow.get_vl(prog_ctx);
      if (vl == 0 || $urandom_range(0, 99) >= vstart_percent) return;
      if ($urandom_range(0, 3) == 0 && vl <= 31)
        emit(issue(csrwi(CsrVstart, $urandom_range(0, int'(vl)))));
      else emit(issue(csrw(CsrVstart, random_reg()), $urandom_range(0, int'(vl))));
    endfunction

    protected function void gen_vset();
      int sew = $urandom_range(0, 1) ? 64 : 32;
      int lmul = 1 << $urandom_range(0, 3);
      bit [10:0] zimm = vtype_bits(sew, lmul, 1'($urandom), 1'($urandom));
      longint unsigned vlmax = longint'(Vlen / sew) * lmul;
      longint unsigned avl;
      case ($urandom_range(
          0, 5
      ))
        0: emit(issue(vsetvli_raw(random_reg(), 0, zimm)));
        1: emit(issue(vsetivli_raw(random_reg(), $urandom_range(0, 31), zimm[9:0])));
        2:
        emit(issue(
             vsetvl(
                 random_reg(), random_reg(), random_reg()
             ),
             vlmax + $urandom_range(
                 0, 9
             ),
             longint'(zimm)
             ));
        3: begin
          // Keep vl only where the SEW to LMUL ratio stays
          int old_ratio = shadow.get_sew(prog_ctx) / shadow.get_lmul(prog_ctx);
          if (!shadow.get_vill(prog_ctx) && sew / lmul == old_ratio)
            emit(issue(vsetvli_raw(0, 0, zimm)));
          else emit(issue(vsetvli_raw(random_reg(), 0, zimm)));
        end
        default: begin
          avl = $urandom_range(0, 3) == 0 ? {$urandom, $urandom} : $urandom_range(0, int'(vlmax));
          emit(issue(vsetvli_raw(random_reg(), random_reg(), zimm), avl));
        end
      endcase
    endfunction

    protected function void gen_load(bit strided);
      int eew = random_eew();
      int size = eew / 8;
      int emul = shadow.get_lmul(prog_ctx) * eew / shadow.get_sew(prog_ctx);
      int vd = random_group(emul, 1'b0);
      longint unsigned vl = shadow.get_vl(prog_ctx);
      longint unsigned span;
      longint signed step;
      longint signed stride;
      longint unsigned start;

      maybe_vstart();
      if (!strided) begin
        span  = (vl == 0 ? 1 : vl) * size;
        start = random_aligned(data_start, data_end - span, size);
        emit(issue(vle(eew, vd, random_reg()), start));
        return;
      end

      // Halve the stride in elements until the access fits the data area
      step = longint'($urandom_range(0, 8)) - 4;
      if ($urandom_range(0, 7) == 0) step = 64;
      while (vl > 1 && (step < 0 ? -step : step) * size * (vl - 1) + size > data_end - data_start)
      step /= 2;
      stride = step * size;
      span   = (stride < 0 ? -stride : stride) * (vl == 0 ? 0 : vl - 1) + size;
      start  = random_aligned(data_start, data_end - span, size);
      if (stride < 0) start += span - size;
      emit(issue(vlse(eew, vd, random_reg(), random_reg()), start, stride));
    endfunction

    protected function void gen_store();
      int eew = random_eew();
      int size = eew / 8;
      int emul = shadow.get_lmul(prog_ctx) * eew / shadow.get_sew(prog_ctx);
      int vs3 = random_group(emul, 1'b0);
      longint unsigned vl = shadow.get_vl(prog_ctx);
      longint unsigned span = (vl == 0 ? 1 : vl) * size;

      maybe_vstart();
      emit(issue(vse(eew, vs3, random_reg()), random_aligned(data_start, data_end - span, size)));
    endfunction

    protected function void gen_int();
      int lmul;
      bit vm;
      int vd;
      int vs2;
      int vs1;
      int imm;
      int rs1;
      longint unsigned scalar;
      bit [31:0] insn;
      if (arith_extended_legal && $urandom_range(0, 99) < 60) begin
        gen_int_extended();
        return;
      end
      lmul = shadow.get_lmul(prog_ctx);
      vm = $urandom_range(0, 99) >= mask_percent;
      vd = random_group(lmul, !vm);
      vs2 = random_group(lmul, 1'b0);
      vs1 = random_group(lmul, 1'b0);
      imm = $urandom_range(0, 31);
      rs1 = random_reg();
      scalar = {$urandom, $urandom};

      case ($urandom_range(
          0, 15
      ))
        0: insn = vadd_vv(vd, vs2, vs1, vm);
        1: insn = vadd_vx(vd, vs2, rs1, vm);
        2: insn = vadd_vi(vd, vs2, imm, vm);
        3: insn = vsub_vv(vd, vs2, vs1, vm);
        4: insn = vsub_vx(vd, vs2, rs1, vm);
        5: insn = vrsub_vx(vd, vs2, rs1, vm);
        6: insn = vrsub_vi(vd, vs2, imm, vm);
        7: insn = vand_vv(vd, vs2, vs1, vm);
        8: insn = vand_vx(vd, vs2, rs1, vm);
        9: insn = vand_vi(vd, vs2, imm, vm);
        10: insn = vor_vv(vd, vs2, vs1, vm);
        11: insn = vor_vx(vd, vs2, rs1, vm);
        12: insn = vor_vi(vd, vs2, imm, vm);
        13: insn = vxor_vv(vd, vs2, vs1, vm);
        14: insn = vxor_vx(vd, vs2, rs1, vm);
        default: insn = vxor_vi(vd, vs2, imm, vm);
      endcase
      maybe_vstart();
      emit(issue(insn, scalar, 0, 0, $urandom_range(0, 7)));
    endfunction

    protected function void gen_fp();
      int lmul;
      bit vm;
      int vd;
      int vs2;
      int vs1;
      int rs1;
      longint unsigned fscalar;
      bit [31:0] insn;
      if (arith_extended_legal && $urandom_range(0, 99) < 70) begin
        gen_fp_extended();
        return;
      end
      lmul = shadow.get_lmul(prog_ctx);
      vm   = $urandom_range(0, 99) >= mask_percent;
      vd   = random_group(lmul, !vm);
      vs2  = random_group(lmul, 1'b0);
      vs1  = random_group(lmul, 1'b0);
      rs1  = random_reg();

      if (shadow.get_sew(prog_ctx) == 64) fscalar = random_fp64();
      else fscalar = {32'hFFFF_FFFF, random_fp32()};
      case ($urandom_range(
          0, 4
      ))
        0: insn = vfadd_vv(vd, vs2, vs1, vm);
        1: insn = vfadd_vf(vd, vs2, rs1, vm);
        2: insn = vfsub_vv(vd, vs2, vs1, vm);
        3: insn = vfsub_vf(vd, vs2, rs1, vm);
        default: insn = vfrsub_vf(vd, vs2, rs1, vm);
      endcase
      maybe_vstart();
      emit(issue(insn, {$urandom, $urandom}, 0, fscalar, $urandom_range(0, 4)));
    endfunction

    protected function void gen_int_extended();
      int lmul = shadow.get_lmul(prog_ctx);
      bit vm = $urandom_range(0, 99) >= mask_percent;
      int vd = random_group(lmul, !vm);
      int vs2 = random_group(lmul, 1'b0);
      int vs1 = random_group(lmul, 1'b0);
      int imm = $urandom_range(0, 31);
      int rs1 = random_reg();
      longint unsigned scalar;
      bit [31:0] insn;

      // Favour small values, shift amounts and extremes
      case ($urandom_range(
          0, 3
      ))
        0: scalar = $urandom_range(0, 70);
        1: scalar = {$urandom_range(0, 1) ? 32'hFFFF_FFFF : 32'h0, $urandom};
        2: scalar = $urandom_range(0, 1) ? 64'h8000_0000_0000_0000 : 64'h7FFF_FFFF_8000_0000;
        default: scalar = {$urandom, $urandom};
      endcase

      case ($urandom_range(
          0, 33
      ))
        0:  insn = vsll_vv(vd, vs2, vs1, vm);
        1:  insn = vsll_vx(vd, vs2, rs1, vm);
        2:  insn = vsll_vi(vd, vs2, imm, vm);
        3:  insn = vsrl_vv(vd, vs2, vs1, vm);
        4:  insn = vsrl_vx(vd, vs2, rs1, vm);
        5:  insn = vsrl_vi(vd, vs2, imm, vm);
        6:  insn = vsra_vv(vd, vs2, vs1, vm);
        7:  insn = vsra_vx(vd, vs2, rs1, vm);
        8:  insn = vsra_vi(vd, vs2, imm, vm);
        9:  insn = vminu_vv(vd, vs2, vs1, vm);
        10: insn = vminu_vx(vd, vs2, rs1, vm);
        11: insn = vmin_vv(vd, vs2, vs1, vm);
        12: insn = vmin_vx(vd, vs2, rs1, vm);
        13: insn = vmaxu_vv(vd, vs2, vs1, vm);
        14: insn = vmaxu_vx(vd, vs2, rs1, vm);
        15: insn = vmax_vv(vd, vs2, vs1, vm);
        16: insn = vmax_vx(vd, vs2, rs1, vm);
        17: insn = vmv_v_v(vd, vs1);
        18: insn = vmv_v_x(vd, rs1);
        19: insn = vmv_v_i(vd, imm);
        20: insn = vid_v(vd, vm);
        21: insn = vmul_vv(vd, vs2, vs1, vm);
        22: insn = vmul_vx(vd, vs2, rs1, vm);
        23: insn = vmulh_vv(vd, vs2, vs1, vm);
        24: insn = vmulh_vx(vd, vs2, rs1, vm);
        25: insn = vmulhu_vv(vd, vs2, vs1, vm);
        26: insn = vmulhu_vx(vd, vs2, rs1, vm);
        27: insn = vmulhsu_vv(vd, vs2, vs1, vm);
        28: insn = vmulhsu_vx(vd, vs2, rs1, vm);
        29: insn = vmacc_vv(vd, vs1, vs2, vm);
        30: insn = vnmsac_vx(vd, rs1, vs2, vm);
        31: insn = vmadd_vv(vd, vs1, vs2, vm);
        32: insn = vnmsub_vx(vd, rs1, vs2, vm);
        default: begin
          case ($urandom_range(
              0, 3
          ))
            0: insn = vmacc_vx(vd, rs1, vs2, vm);
            1: insn = vnmsac_vv(vd, vs1, vs2, vm);
            2: insn = vmadd_vx(vd, rs1, vs2, vm);
            default: insn = vnmsub_vv(vd, vs1, vs2, vm);
          endcase
        end
      endcase
      maybe_vstart();
      emit(issue(insn, scalar, 0, 0, $urandom_range(0, 7)));
    endfunction

    protected function void gen_fp_extended();
      int lmul = shadow.get_lmul(prog_ctx);
      bit vm = $urandom_range(0, 99) >= mask_percent;
      int vd = random_group(lmul, !vm);
      int vs2 = random_group(lmul, 1'b0);
      int vs1 = random_group(lmul, 1'b0);
      int rs1 = random_reg();
      longint unsigned fscalar;
      bit [31:0] insn;

      if (shadow.get_sew(prog_ctx) == 64) fscalar = random_fp64();
      else fscalar = {32'hFFFF_FFFF, random_fp32()};
      case ($urandom_range(
          0, 35
      ))
        0: insn = vfmul_vv(vd, vs2, vs1, vm);
        1: insn = vfmul_vf(vd, vs2, rs1, vm);
        2: insn = vfmacc_vv(vd, vs1, vs2, vm);
        3: insn = vfmacc_vf(vd, rs1, vs2, vm);
        4: insn = vfnmacc_vv(vd, vs1, vs2, vm);
        5: insn = vfnmacc_vf(vd, rs1, vs2, vm);
        6: insn = vfmsac_vv(vd, vs1, vs2, vm);
        7: insn = vfmsac_vf(vd, rs1, vs2, vm);
        8: insn = vfnmsac_vv(vd, vs1, vs2, vm);
        9: insn = vfnmsac_vf(vd, rs1, vs2, vm);
        10: insn = vfmadd_vv(vd, vs1, vs2, vm);
        11: insn = vfmadd_vf(vd, rs1, vs2, vm);
        12: insn = vfnmadd_vv(vd, vs1, vs2, vm);
        13: insn = vfnmadd_vf(vd, rs1, vs2, vm);
        14: insn = vfmsub_vv(vd, vs1, vs2, vm);
        15: insn = vfmsub_vf(vd, rs1, vs2, vm);
        16: insn = vfnmsub_vv(vd, vs1, vs2, vm);
        17: insn = vfnmsub_vf(vd, rs1, vs2, vm);
        18: insn = vfmin_vv(vd, vs2, vs1, vm);
        19: insn = vfmin_vf(vd, vs2, rs1, vm);
        20: insn = vfmax_vv(vd, vs2, vs1, vm);
        21: insn = vfmax_vf(vd, vs2, rs1, vm);
        22: insn = vfsgnj_vv(vd, vs2, vs1, vm);
        23: insn = vfsgnj_vf(vd, vs2, rs1, vm);
        24: insn = vfsgnjn_vv(vd, vs2, vs1, vm);
        25: insn = vfsgnjn_vf(vd, vs2, rs1, vm);
        26: insn = vfsgnjx_vv(vd, vs2, vs1, vm);
        27: insn = vfsgnjx_vf(vd, vs2, rs1, vm);
        28: insn = vfclass_v(vd, vs2, vm);
        29: insn = vfcvt_xu_f_v(vd, vs2, vm);
        30: insn = vfcvt_x_f_v(vd, vs2, vm);
        31: insn = vfcvt_rtz_xu_f_v(vd, vs2, vm);
        32: insn = vfcvt_rtz_x_f_v(vd, vs2, vm);
        33: insn = vfcvt_f_xu_v(vd, vs2, vm);
        34: insn = vfcvt_f_x_v(vd, vs2, vm);
        default: insn = vfmv_v_f(random_group(lmul, 1'b0), rs1);
      endcase
      maybe_vstart();
      emit(issue(insn, {$urandom, $urandom}, 0, fscalar, $urandom_range(0, 4)));
    endfunction

    // Register groups [a, a + a_count) and [b, b + b_count) share a register
    protected static function bit overlap(int a, int a_count, int b, int b_count);
      return a < b + b_count && b < a + a_count;
    endfunction

    // A group clear of two others, or -1
    protected function int free_group(int group, bit avoid_v0, int first, int first_count,
                                      int second, int second_count);
      for (int tries = 0; tries < 64; tries++) begin
        int pick = random_group(group, avoid_v0);
        if (!overlap(
                pick, group, first, first_count
            ) && !overlap(
                pick, group, second, second_count
            ))
          return pick;
      end
      return -1;
    endfunction

    // A mask destination outside the sources, or the lowest register of vs2,
    // which are the overlaps RVV allows
    protected function int mask_dest(int vs2, int vs1, int lmul);
      int vd = free_group(1, 1'b0, vs2, lmul, vs1, lmul);
      if (vd < 0 || $urandom_range(0, 4) == 0) vd = vs2;
      return vd;
    endfunction

    protected function longint unsigned small_or_wide();
      if ($urandom_range(0, 1)) return longint'($urandom_range(0, 40)) - 20;
      return {$urandom, $urandom};
    endfunction

    protected function void gen_xlu();
      int sew = shadow.get_sew(prog_ctx);
      int lmul = shadow.get_lmul(prog_ctx);
      longint unsigned vlmax = shadow.get_vlmax(prog_ctx);
      bit vm = $urandom_range(0, 99) >= mask_percent;
      int vs2 = random_group(lmul, 1'b0);
      int vs1 = random_group(lmul, 1'b0);
      int any1 = $urandom_range(0, 31);
      int any2 = $urandom_range(0, 31);
      int any3 = $urandom_range(0, 31);
      int rs1 = random_reg();
      int frm = $urandom_range(0, 4);
      int imm = $urandom_range(0, 31);
      int vd;
      longint unsigned scalar = small_or_wide();
      longint unsigned fscalar = (sew == 64) ? random_fp64() : {32'hFFFF_FFFF, random_fp32()};
      int choice;

      do choice = $urandom_range(0, 11); while (!compress_legal && choice == 11);
      case (choice)
        0: begin
          bit [5:0] vi_forms[6] = '{F6Mseq, F6Msne, F6Msleu, F6Msle, F6Msgtu, F6Msgt};
          vd = mask_dest(vs2, vs1, lmul);
          maybe_vstart();
          case ($urandom_range(
              0, 2
          ))
            0: emit(issue(opv(6'($urandom_range(F6Mseq, F6Msle)), Opivv, vd, vs2, vs1, vm)));
            1:
            emit(issue(opv(6'($urandom_range(F6Mseq, F6Msgt)), Opivx, vd, vs2, rs1, vm), scalar));
            default: emit(issue(opv(vi_forms[$urandom_range(0, 5)], Opivi, vd, vs2, imm, vm)));
          endcase
        end
        1: begin
          bit [5:0] vv_forms[4] = '{F6Mfeq, F6Mfle, F6Mflt, F6Mfne};
          bit [5:0] vf_forms[6] = '{F6Mfeq, F6Mfle, F6Mflt, F6Mfne, F6Mfgt, F6Mfge};
          vd = mask_dest(vs2, vs1, lmul);
          maybe_vstart();
          if ($urandom_range(0, 1))
            emit(issue(opv(vv_forms[$urandom_range(0, 3)], Opfvv, vd, vs2, vs1, vm), 0, 0, 0, frm));
          else
            emit(issue(
                 opv(vf_forms[$urandom_range(0, 5)], Opfvf, vd, vs2, rs1, vm), 0, 0, fscalar, frm));
        end
        2: begin
          vd = random_group(lmul, 1'b1);
          maybe_vstart();
          case ($urandom_range(
              0, 3
          ))
            0: emit(issue(vmerge_vvm(vd, vs2, vs1)));
            1: emit(issue(vmerge_vxm(vd, vs2, rs1), scalar));
            2: emit(issue(vmerge_vim(vd, vs2, imm)));
            default: emit(issue(vfmerge_vfm(vd, vs2, rs1), 0, 0, fscalar, frm));
          endcase
        end
        3: begin
          maybe_vstart();
          emit(issue(vmlogic_mm(6'($urandom_range(F6Mandn, F6Mxnor)), any1, any2, any3)));
        end
        4: begin
          if ($urandom_range(0, 1)) emit(issue(vmv_s_x(any1, rs1), scalar));
          else emit(issue(vfmv_s_f(any1, rs1), 0, 0, fscalar, frm));
        end
        5: begin
          case ($urandom_range(
              0, 2
          ))
            0: emit(issue(vfmv_f_s(rs1, any1), 0, 0, 0, frm));
            1: emit(issue(vcpop_m(rs1, any1, vm)));
            default: emit(issue(vfirst_m(rs1, any1, vm)));
          endcase
        end
        6: begin
          int count = 1 << $urandom_range(0, 3);
          maybe_vstart();
          emit(issue(vmv_nr_r(count, random_group(count, 1'b0), random_group(count, 1'b0))));
        end
        7: emit(issue(vred_vs(6'($urandom_range(F6Redsum, F6Redmax)), any1, vs2, any2, vm)));
        8: begin
          bit [5:0] forms[4] = '{F6Fredusum, F6Fredosum, F6Fredmin, F6Fredmax};
          emit(issue(vfred_vs(forms[$urandom_range(0, 3)], any1, vs2, any2, vm), 0, 0, 0, frm));
        end
        9, 10: begin
          vd = free_group(lmul, !vm, vs2, lmul, vs1, lmul);
          if (vd < 0) return;

          // Keep about half of the indices below VLMAX
          case ($urandom_range(
              0, 2
          ))
            0: begin
              emit(issue(vand_vx(vs1, vs1, rs1), 2 * vlmax - 1));
              maybe_vstart();
              emit(issue(vrgather_vv(vd, vs2, vs1, vm)));
            end
            1: begin
              maybe_vstart();
              emit(issue(
                   vrgather_vx(
                       vd, vs2, rs1, vm
                   ),
                   $urandom_range(
                       0, 3
                   ) == 0 ? {$urandom, $urandom} : longint'($urandom_range(
                       0, int'(vlmax) + 4))
                   ));
            end
            default: begin
              maybe_vstart();
              emit(issue(vrgather_vi(vd, vs2, imm, vm)));
            end
          endcase
        end
        default: begin
          vd = free_group(lmul, 1'b0, vs2, lmul, any1, 1);
          if (vd < 0) return;
          emit(issue(vcompress_vm(vd, vs2, any1)));
        end
      endcase
    endfunction

    protected function void gen_csr_read();
      bit [11:0] csr;
      case ($urandom_range(
          0, 3
      ))
        0: csr = CsrVstart;
        1: csr = CsrVl;
        2: csr = CsrVtype;
        default: csr = CsrVlenb;
      endcase
      emit(issue(csrr(random_reg(), csr)));
    endfunction

    // A legal program of one context on its window. The window must hold
    // 40 vector registers of bytes: the last 32 take the final register dump
    // and the rest is preloaded data that loads and stores use.
    function void random_program(int ctx, longint unsigned base, longint unsigned bound, int n,
                                 ref core_issue_t prog[$], ref longint unsigned preload_addr[$],
                                 ref byte unsigned preload_data[$]);
      longint unsigned group_bytes = 8 * VlenBytes;
      longint unsigned dump_start;

      prog.delete();
      preload_addr.delete();
      preload_data.delete();
      queue.delete();
      prog_ctx = ctx;
      tag = 0;

      // Place the data and dump areas
      data_start = (base + 63) & ~64'd63;
      dump_start = (bound - NumVregs * VlenBytes) & ~64'd63;
      data_end = dump_start;
      if (data_end > data_start + 4 * group_bytes) data_end = data_start + 4 * group_bytes;
      if (bound < base + 40 * VlenBytes + 128 || data_end < data_start + group_bytes) begin
        $error("sph_ref_progs: window [%h, %h) is too small for a program", base, bound);
        return;
      end

      shadow = new();
      shadow.arith_extended_legal = arith_extended_legal;
      shadow.xlu_extended_legal = xlu_extended_legal;
      shadow.set_window(ctx, base, bound);

      // Preload the data area
      for (longint unsigned addr = data_start; addr < data_end; addr += 8) begin
        bit [63:0] word = random_word();
        for (int k = 0; k < 8; k++) begin
          preload_addr.push_back(addr + k);
          preload_data.push_back(word[8*k+:8]);
          shadow.mem_write(addr + k, word[8*k+:8]);
        end
      end

      // Load every register
      emit(issue(vsetvli(random_reg(), 0, 64, 8)));
      for (int g = 0; g < 4; g++) begin
        longint unsigned offset = (g * group_bytes) % (data_end - data_start - group_bytes + 1);
        emit(issue(vle(64, g * 8, random_reg()), data_start + (offset & ~64'd63)));
      end

      // Mix
      for (int i = 0; i < n; i++) begin
        int pick = $urandom_range(0, 99);
        if (shadow.get_vill(prog_ctx)) begin
          gen_vset();
          continue;
        end
        if (xlu_extended_legal && $urandom_range(0, 99) < weight_xlu) begin
          gen_xlu();
          continue;
        end
        if (pick < weight_vset) begin
          gen_vset();
          continue;
        end
        pick -= weight_vset;
        if (pick < weight_load) begin
          gen_load(1'b0);
          continue;
        end
        pick -= weight_load;
        if (pick < weight_strided) begin
          gen_load(1'b1);
          continue;
        end
        pick -= weight_strided;
        if (pick < weight_store) begin
          gen_store();
          continue;
        end
        pick -= weight_store;
        if (pick < weight_fp) begin
          gen_fp();
          continue;
        end
        pick -= weight_fp;
        if (pick < weight_mv) begin
          emit(issue(vmv_x_s(random_reg(), $urandom_range(0, 31))));
          continue;
        end
        pick -= weight_mv;
        if (pick < weight_csr) begin
          gen_csr_read();
          continue;
        end
        gen_int();
      end

      // Dump every register at VLMAX
      emit(issue(vsetvli(random_reg(), 0, 64, 8)));
      for (int g = 0; g < 4; g++)
      emit(issue(vse(64, g * 8, random_reg()), dump_start + g * group_bytes));

      prog = queue;
    endfunction

  endclass

endpackage
