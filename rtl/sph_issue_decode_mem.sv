// Decode of vector loads, stores and fences

module sph_issue_decode_mem
  import sph_pkg::*;
  import sph_issue_decode_pkg::*;
(
    input core_issue_t issue_i,
    input vtype_t      vtype_i,
    input logic        vill_i,
    input vl_t         vl_i,
    input vstart_t     vstart_i,

    output logic      mem_legal_o,
    output logic      mem_store_o,
    output logic      mem_indexed_o,
    output logic      mem_eew64_o,
    output logic      mem_fof_o,
    output logic      mask_legal_o,
    output vl_t       mask_bytes_o,
    output logic      fence_hit_o,
    output logic      mem_opcode_o,
    output logic      elem64_o,
    output vl_t       eff_vl_o,
    output vstart_t   eff_vstart_o,
    output mem_desc_t desc_o
);

  logic [31:0] insn;
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic vm;
  areg_t field_vd;
  areg_t field_vs2;
  logic [1:0] lmul_log;
  logic sew64;

  assign insn = issue_i.insn;
  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign vm = insn[25];
  assign field_vd = insn[11:7];
  assign field_vs2 = insn[24:20];
  assign lmul_log = vtype_i.vlmul[1:0];
  assign sew64 = vtype_i.vsew[0];

  // Fields that the other decoders read
  logic unused_fields;

  assign unused_fields = ^{insn[19:15], issue_i.fscalar, issue_i.frm, issue_i.tag, vtype_i.vma, vtype_i.vta};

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

  // Fence
  logic fence_hit;

  assign fence_hit = (opcode == OpcodeMiscMem) && (funct3 == 3'b000);

  // Take the length and start of the access
  // A whole-register store moves words, so its vstart is cut to a word here. The drain takes
  // the low bits from the descriptor's stride.
  logic elem64;
  vl_t eff_vl;
  vstart_t eff_vstart;

  assign elem64 = (mem_legal && !mem_indexed) ? mem_eew64 : sew64;
  assign eff_vl = (mem_legal && (mem_whole || whole_store)) ? whole_vl
      : (mask_legal ? mask_bytes : vl_i);
  assign eff_vstart = whole_store_legal ? (vstart_i >> 2) : vstart_i;

  // Build the memory descriptor
  assign mem_opcode_o = mem_load || mem_store || (opcode == OpcodeMiscMem);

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

  assign mem_legal_o = mem_legal;
  assign mem_store_o = mem_store;
  assign mem_indexed_o = mem_indexed;
  assign mem_eew64_o = mem_eew64;
  assign mem_fof_o = mem_fof;
  assign mask_legal_o = mask_legal;
  assign mask_bytes_o = mask_bytes;
  assign fence_hit_o = fence_hit;
  assign elem64_o = elem64;
  assign eff_vl_o = eff_vl;
  assign eff_vstart_o = eff_vstart;

endmodule
