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

    // Slots waiting for their check
    input logic      [NumSdbSlots-1:0]                             want_i,
    input ctx_t      [NumSdbSlots-1:0]                             ctx_i,
    input moq_idx_t  [NumSdbSlots-1:0]                             moq_i,
    input uop_idx_t  [NumSdbSlots-1:0]                             uop_i,
    input sdb_idx_t  [NumSdbSlots-1:0][              IdxSlots-1:0] idx_slot_i,
    input logic      [NumSdbSlots-1:0][$clog2(IdxRowsMax + 1)-1:0] idx_rows_i,
    input logic      [NumSdbSlots-1:0]                             masked_i,
    input uop_mask_t [NumSdbSlots-1:0]                             mask_i,

    // Index row reads, served ahead of the drains
    output logic                     rd_req_o,
    output sdb_idx_t                 rd_slot_o,
    output row_t                     rd_row_o,
    input  lg_row_data_t [NumLg-1:0] rd_data_i,

    // Results
    output logic                  done_o,
    output sdb_idx_t              done_slot_o,
    output logic     [NumCtx-1:0] fault_o,
    output moq_idx_t              fault_moq_o,
    output vl_t                   fault_elem_o,
    output logic                  fault_mis_o
);

  localparam int S = NumSdbSlots;
  localparam int RegLog = $clog2(RegBytes);
  localparam int ChkW = NumLanes;
  localparam int ChkLog = $clog2(ChkW);
  localparam int PartW = 4;
  localparam int MaskIdxW = $clog2(MaxElemsPerReg);
  localparam int SpanRowW = $clog2(IdxRowsMax);

  typedef logic [PartW-1:0] part_t;

  // Job of one micro-op
  logic job_q;
  sdb_idx_t slot_q;
  ctx_t ctx_q;
  moq_idx_t moq_q;
  uop_idx_t uop_q;
  sdb_idx_t [IdxSlots-1:0] idx_slot_q;
  part_t parts_q;
  part_t next_q;
  logic masked_q;
  uop_mask_t mask_q;
  addr_t base_q;
  vl_t vl_q;
  vl_t vstart_q;
  logic idx64_q;
  logic sew64_q;
  addr_t last_q;
  addr_t win_base_q;
  logic empty_q;
  logic cut_q;

  // Read and check stages
  logic a_valid_q;
  part_t a_part_q;
  logic a_last_q;
  logic b_valid_q;
  part_t b_part_q;
  logic b_last_q;
  logic [ChkW-1:0][XlenW-1:0] b_addr_q;

  logic kill;
  assign kill = flush_i.valid && (flush_i.ctx == ctx_q);

  // Pick the next slot, round robin from the last one
  logic [SdbW-1:0] last_pick_q;
  logic pick_valid;
  sdb_idx_t pick;
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int k = 1; k <= S; k++) begin
      sdb_idx_t s;
      s = last_pick_q + SdbW'(k);
      if (!pick_valid && want_i[s] && !(flush_i.valid && flush_i.ctx == ctx_i[s])) begin
        pick_valid = 1'b1;
        pick = s;
      end
    end
  end

  logic start;
  assign start = !job_q && pick_valid;

  // Window of the picked store
  mem_desc_t pick_desc;
  logic [AddrW:0] pick_last;
  assign pick_desc = desc_i[ctx_i[pick]][moq_i[pick]];
  assign pick_last = {1'b0, cfg_i[ctx_i[pick]].win_bound}
      - (pick_desc.sew64 ? (AddrW + 1)'(8) : (AddrW + 1)'(4));

  // Read one part of an index row a cycle
  // An index row holds ChkW indices of EEW 64 or twice as many of EEW 32, so EEW 32 rows are
  // read once per half.
  logic issue;
  logic [SpanRowW-1:0] issue_row;
  assign issue = job_q && (next_q != parts_q) && !kill;
  assign issue_row = idx64_q ? SpanRowW'(next_q) : SpanRowW'(next_q >> 1);

  assign rd_req_o = issue;
  assign rd_slot_o = idx_slot_q[issue_row>=SpanRowW'(RowsPerReg)];
  assign rd_row_o = row_t'(issue_row);

  // Add the base to every index of the part
  logic [ChkW-1:0][XlenW-1:0] b_addr_d;
  always_comb begin
    logic [RowW-1:0] row;
    for (int g = 0; g < NumLg; g++) row[g*LgRowW+:LgRowW] = rd_data_i[g];
    for (int q = 0; q < ChkW; q++) begin
      xlen_t index;
      if (idx64_q) index = row[64*q+:64];
      else index = XlenW'(row[32*(ChkW*int'(a_part_q[0])+q)+:32]);
      b_addr_d[q] = XlenW'(base_q) + index;
    end
  end

  // Check the window and alignment in element order
  // The base is latched with the bound, so a window moved during the job never pairs a new
  // base with an old bound.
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
      local_elem = ((MaskIdxW + 1)'(b_part_q) << ChkLog) + (MaskIdxW + 1)'(q);
      elem = (vl_t'(uop_q) << (RegLog - (sew64_q ? 3 : 2))) + vl_t'(local_elem);
      body = (elem >= vstart_q) && (elem < vl_q) && (!masked_q || mask_q[local_elem[MaskIdxW-1:0]]);
      mis = sew64_q ? (b_addr_q[q][2:0] != '0) : (b_addr_q[q][1:0] != '0);
      out = (b_addr_q[q][XlenW-1:AddrW] != '0) || empty_q
          || (b_addr_q[q][AddrW-1:0] < win_base_q)
          || (b_addr_q[q][AddrW-1:0] > last_q);
      if (body && (mis || out)) begin
        b_fault = 1'b1;
        b_fault_elem = elem;
        b_fault_mis = mis;
      end
    end
  end

  // Report the first fault and the end of the job
  always_comb begin
    fault_o = '0;
    fault_o[ctx_q] = b_valid_q && b_fault && !cut_q && !kill;
  end
  assign fault_moq_o  = moq_q;
  assign fault_elem_o = b_fault_elem;
  assign fault_mis_o  = b_fault_mis;
  assign done_o       = b_valid_q && b_last_q && !kill;
  assign done_slot_o  = slot_q;

  // Job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= 1'b0;
      slot_q <= '0;
      ctx_q <= '0;
      moq_q <= '0;
      uop_q <= '0;
      idx_slot_q <= '0;
      parts_q <= '0;
      next_q <= '0;
      masked_q <= 1'b0;
      mask_q <= '0;
      base_q <= '0;
      vl_q <= '0;
      vstart_q <= '0;
      idx64_q <= 1'b0;
      sew64_q <= 1'b0;
      last_q <= '0;
      win_base_q <= '0;
      empty_q <= 1'b0;
      cut_q <= 1'b0;
      last_pick_q <= SdbW'(S - 1);
    end else if (start) begin
      job_q <= 1'b1;
      slot_q <= pick;
      ctx_q <= ctx_i[pick];
      moq_q <= moq_i[pick];
      uop_q <= uop_i[pick];
      idx_slot_q <= idx_slot_i[pick];
      parts_q <= pick_desc.idx64 ? part_t'(idx_rows_i[pick]) : part_t'(idx_rows_i[pick]) << 1;
      next_q <= '0;
      masked_q <= masked_i[pick];
      mask_q <= mask_i[pick];
      base_q <= pick_desc.base;
      vl_q <= pick_desc.vl;
      vstart_q <= pick_desc.vstart;
      idx64_q <= pick_desc.idx64;
      sew64_q <= pick_desc.sew64;
      last_q <= pick_last[AddrW-1:0];
      win_base_q <= cfg_i[ctx_i[pick]].win_base;
      empty_q <= pick_last[AddrW];
      cut_q <= 1'b0;
      last_pick_q <= pick;
    end else if (kill || done_o) begin
      job_q <= 1'b0;
    end else begin
      if (issue) next_q <= next_q + 1'b1;
      if (|fault_o) cut_q <= 1'b1;
    end
  end

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_part_q  <= '0;
      a_last_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_part_q  <= '0;
      b_last_q  <= 1'b0;
      b_addr_q  <= '0;
    end else begin
      a_valid_q <= issue;
      b_valid_q <= a_valid_q && !kill;
      if (issue) begin
        a_part_q <= next_q;
        a_last_q <= (next_q + 1'b1 == parts_q);
      end
      if (a_valid_q) begin
        b_part_q <= a_part_q;
        b_last_q <= a_last_q;
        b_addr_q <= b_addr_d;
      end
    end
  end

  // Fields that the check does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, flush_i, pick_desc, idx_rows_i};

endmodule
