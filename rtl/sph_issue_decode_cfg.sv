// Decode of vset and vector CSR accesses

module sph_issue_decode_cfg
  import sph_pkg::*;
  import sph_issue_decode_pkg::*;
(
    input core_issue_t issue_i,
    input vtype_t      vtype_i,
    input logic        vill_i,
    input vl_t         vl_i,
    input vstart_t     vstart_i,

    output logic    cfg_hit_o,
    output vtype_t  cfg_vtype_o,
    output logic    cfg_vill_o,
    output vl_t     cfg_vl_o,
    output logic    csr_legal_o,
    output logic    csr_vstart_write_o,
    output xlen_t   csr_old_o,
    output vstart_t csr_vstart_o
);

  logic [31:0] insn;
  logic [6:0] opcode;
  logic [2:0] funct3;
  areg_t field_vd;
  areg_t field_vs1;

  assign insn = issue_i.insn;
  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign field_vd = insn[11:7];
  assign field_vs1 = insn[19:15];

  // Fields that the other decoders read
  logic unused_fields;

  assign unused_fields = ^{issue_i.fscalar, issue_i.frm, issue_i.tag};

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

  assign cfg_hit_o = cfg_hit;
  assign cfg_vtype_o = cfg_vtype;
  assign cfg_vill_o = cfg_vill;
  assign cfg_vl_o = cfg_vl;
  assign csr_legal_o = csr_legal;
  assign csr_vstart_write_o = csr_legal && csr_write && (csr_num == CsrVstart);
  assign csr_old_o = csr_old;
  assign csr_vstart_o = csr_vstart;

endmodule
