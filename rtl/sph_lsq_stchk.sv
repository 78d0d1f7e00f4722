// Indexed store window check

module sph_lsq_stchk
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t  [NumCtx-1:0]                 cfg_i,
    input flush_t                                 flush_i,
    input mem_desc_t [NumCtx-1:0][MoqEntries-1:0] desc_i,

    // Oldest micro-op of each context waiting for its check
    input  logic     [NumCtx-1:0] head_valid_i,
    input  sdb_idx_t [NumCtx-1:0] head_slot_i,
    output logic     [NumCtx-1:0] head_pop_o,

    // Slot fields
    input moq_idx_t  [NumSdbSlots-1:0]                             moq_i,
    input uop_idx_t  [NumSdbSlots-1:0]                             uop_i,
    input sdb_idx_t  [NumSdbSlots-1:0][              IdxSlots-1:0] idx_slot_i,
    input logic      [NumSdbSlots-1:0][$clog2(IdxRowsMax + 1)-1:0] idx_rows_i,
    input logic      [NumSdbSlots-1:0]                             masked_i,
    input uop_mask_t [NumSdbSlots-1:0]                             mask_i,

    // Index row reads from the check's own RAM copy
    output logic      rd_req_o,
    output sdb_idx_t  rd_slot_o,
    output row_t      rd_row_o,
    input  sdb_span_t rd_data_i,

    // Results
    output logic                  done_o,
    output sdb_idx_t              done_slot_o,
    output logic     [NumCtx-1:0] fault_o,
    output moq_idx_t              fault_moq_o,
    output vl_t                   fault_elem_o,
    output logic                  fault_mis_o
);

  localparam int RegLog = $clog2(RegBytes);
  localparam int ChkW = NumLanes;
  localparam int ChkLog = $clog2(ChkW);
  localparam int PartW = 4;
  localparam int MaskIdxW = $clog2(MaxElemsPerReg);
  localparam int SpanRowW = $clog2(IdxRowsMax);
  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef logic [PartW-1:0] part_t;

  // Part of one micro-op on its way through the check
  typedef struct packed {
    ctx_t ctx;
    sdb_idx_t slot;
    moq_idx_t moq;
    uop_idx_t uop;
    part_t part;
    logic first;
    logic last;
    logic masked;
    uop_mask_t mask;
    addr_t base;
    vl_t vl;
    vl_t vstart;
    logic idx64;
    logic sew64;
    addr_t bound_last;
    addr_t win_base;
    logic empty;
  } part_info_t;

  logic [NumCtx-1:0] killed;
  always_comb begin
    killed = '0;
    killed[flush_i.ctx] = flush_i.valid;
  end

  // Parts issued so far of each context's head
  part_t [NumCtx-1:0] next_q;

  // Work out the next part of every context
  mem_desc_t [NumCtx-1:0] head_desc;
  part_info_t [NumCtx-1:0] cand;
  logic [NumCtx-1:0] cand_valid;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      sdb_idx_t s;
      logic [AddrW:0] last;
      part_t parts;
      s = head_slot_i[c];
      head_desc[c] = desc_i[c][moq_i[s]];
      last = {1'b0, cfg_i[c].win_bound} - (head_desc[c].sew64 ? (AddrW + 1)'(8) : (AddrW + 1)'(4));
      parts = head_desc[c].idx64 ? part_t'(idx_rows_i[s]) : part_t'(idx_rows_i[s]) << 1;
      cand[c].ctx = ctx_t'(c);
      cand[c].slot = s;
      cand[c].moq = moq_i[s];
      cand[c].uop = uop_i[s];
      cand[c].part = next_q[c];
      cand[c].first = (next_q[c] == '0);
      cand[c].last = (next_q[c] + 1'b1 == parts);
      cand[c].masked = masked_i[s];
      cand[c].mask = mask_i[s];
      cand[c].base = head_desc[c].base;
      cand[c].vl = head_desc[c].vl;
      cand[c].vstart = head_desc[c].vstart;
      cand[c].idx64 = head_desc[c].idx64;
      cand[c].sew64 = head_desc[c].sew64;
      cand[c].bound_last = last[AddrW-1:0];
      cand[c].win_base = cfg_i[c].win_base;
      cand[c].empty = last[AddrW];
      cand_valid[c] = head_valid_i[c] && !killed[c];
    end
  end

  // Pick a context by weighted deficit, one part a cycle
  logic [NumCtx-1:0][WeightW-1:0] arb_weight;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0][CreditW+1:0] arb_credit;
  logic [NumCtx-1:0] arb_grant;
  logic arb_valid;
  logic [CtxIdxW-1:0] arb_idx;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      arb_weight[c] = (cfg_i[c].weight == '0) ? WeightW'(1) : cfg_i[c].weight;
      arb_burst[c]  = cfg_i[c].burst_credit;
    end
  end

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (1),
      .CreditW(CreditW)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (cand_valid),
      .wait_i       ('0),
      .cost_i       ('1),
      .weight_i     (arb_weight),
      .burst_i      (arb_burst),
      .credit_o     (arb_credit),
      .grant_o      (arb_grant),
      .grant_valid_o(arb_valid),
      .grant_idx_o  (arb_idx),
      .advance_i    (arb_valid)
  );

  part_info_t pick;
  assign pick = cand[arb_idx];

  // Read one part of an index row
  // An index row holds ChkW indices of EEW 64 or twice as many of EEW 32, so EEW 32 rows are
  // read once per half.
  logic [SpanRowW-1:0] issue_row;
  assign issue_row = pick.idx64 ? SpanRowW'(pick.part) : SpanRowW'(pick.part >> 1);

  assign rd_req_o  = arb_valid;
  assign rd_slot_o = idx_slot_i[pick.slot][issue_row>=SpanRowW'(RowsPerReg)];
  assign rd_row_o  = row_t'(issue_row);

  always_comb begin
    head_pop_o = '0;
    head_pop_o[arb_idx] = arb_valid && pick.last;
  end

  // Stages
  logic a_valid_q;
  part_info_t a_q;
  logic [GroupRowLog > 0 ? GroupRowLog-1 : 0:0] a_bank_q;
  logic b_valid_q;
  part_info_t b_q;
  logic [ChkW-1:0][XlenW-1:0] b_addr_q;

  // Add the base to every index of the part
  logic [ChkW-1:0][XlenW-1:0] b_addr_d;
  always_comb begin
    logic [RowW-1:0] row;
    row = rd_data_i[0];
    for (int b = 0; b < GroupRows; b++) begin
      if (GroupRows == 1 || int'(a_bank_q) == b) row = rd_data_i[b];
    end
    for (int q = 0; q < ChkW; q++) begin
      xlen_t index;
      if (a_q.idx64) index = row[64*q+:64];
      else index = XlenW'(row[32*(ChkW*int'(a_q.part[0])+q)+:32]);
      b_addr_d[q] = XlenW'(a_q.base) + index;
    end
  end

  // Check the window and alignment in element order
  logic b_fault;
  vl_t  b_fault_elem;
  logic b_fault_mis;
  always_comb begin
    b_fault = 1'b0;
    b_fault_elem = '0;
    b_fault_mis = 1'b0;
    for (int q = ChkW - 1; q >= 0; q--) begin
      logic [MaskIdxW:0] local_elem;
      vl_t elem;
      logic body;
      logic mis;
      logic out;
      local_elem = ((MaskIdxW + 1)'(b_q.part) << ChkLog) + (MaskIdxW + 1)'(q);
      elem = (vl_t'(b_q.uop) << (RegLog - (b_q.sew64 ? 3 : 2))) + vl_t'(local_elem);
      body = (elem >= b_q.vstart) && (elem < b_q.vl)
          && (!b_q.masked || b_q.mask[local_elem[MaskIdxW-1:0]]);
      mis = b_q.sew64 ? (b_addr_q[q][2:0] != '0) : (b_addr_q[q][1:0] != '0);
      out = (b_addr_q[q][XlenW-1:AddrW] != '0) || b_q.empty
          || (b_addr_q[q][AddrW-1:0] < b_q.win_base)
          || (b_addr_q[q][AddrW-1:0] > b_q.bound_last);
      if (body && (mis || out)) begin
        b_fault = 1'b1;
        b_fault_elem = elem;
        b_fault_mis = mis;
      end
    end
  end

  // Report only the first fault of a micro-op
  // Parts of one micro-op reach this stage in order, so a context's cut flag follows its
  // micro-op from the first part on.
  logic [NumCtx-1:0] cut_q;
  logic b_live;
  logic b_cut;
  assign b_live = b_valid_q && !killed[b_q.ctx];
  assign b_cut  = !b_q.first && cut_q[b_q.ctx];

  always_comb begin
    fault_o = '0;
    fault_o[b_q.ctx] = b_live && b_fault && !b_cut;
  end
  assign fault_moq_o  = b_q.moq;
  assign fault_elem_o = b_fault_elem;
  assign fault_mis_o  = b_fault_mis;
  assign done_o       = b_live && b_q.last;
  assign done_slot_o  = b_q.slot;

  // Part counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      cut_q  <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (killed[c]) begin
          next_q[c] <= '0;
        end else if (arb_valid && (arb_idx == CtxIdxW'(c))) begin
          next_q[c] <= pick.last ? '0 : next_q[c] + 1'b1;
        end
      end
      if (b_live) cut_q[b_q.ctx] <= (b_fault || b_cut);
    end
  end

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_q <= '0;
      a_bank_q <= '0;
      b_valid_q <= 1'b0;
      b_q <= '0;
      b_addr_q <= '0;
    end else begin
      a_valid_q <= arb_valid;
      b_valid_q <= a_valid_q && !killed[a_q.ctx];
      if (arb_valid) begin
        a_q <= pick;
        a_bank_q <= ($bits(a_bank_q))'(issue_row);
      end
      if (a_valid_q) begin
        b_q <= a_q;
        b_addr_q <= b_addr_d;
      end
    end
  end

  // Fields that the check does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, flush_i, arb_credit, arb_grant, idx_rows_i, desc_i, b_q, head_desc};

endmodule
