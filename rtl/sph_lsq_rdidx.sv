// Indexed load address generation

module sph_lsq_rdidx
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,
    input epoch_t   [NumCtx-1:0] epoch_i,
    input logic     [NumCtx-1:0] flush_i,

    // Index rows from the lane groups
    input  logic                    disp_valid_i,
    input  uop_t                    disp_uop_i,
    input  xfer_data_t [ NumLg-1:0] xfer_i,
    output logic       [NumCtx-1:0] idx_free_o,

    // Indexed entries from address generation
    input  logic      [NumCtx-1:0]               start_i,
    input  moq_idx_t  [NumCtx-1:0]               start_moq_i,
    input  mem_desc_t [NumCtx-1:0]               start_desc_i,
    input  logic      [NumCtx-1:0][SortCntW-1:0] held_i,
    output uop_idx_t  [NumCtx-1:0]               uop_o,
    output logic      [NumCtx-1:0]               done_o,

    // Mask bits of each context's next group
    input  rob_idx_t [NumCtx-1:0][    MoqEntries-1:0][UopsPerInsn-1:0] ent_rob_i,
    output rob_idx_t [NumCtx-1:0]                                      mask_rob_o,
    input  logic     [NumCtx-1:0]                                      mask_ready_i,
    input  logic     [NumCtx-1:0][MaxElemsPerReg-1:0]                  mask_bits_i,

    // Groups to the sorter
    output logic    grp_valid_o,
    output isc_in_t grp_o,
    input  logic    grp_ready_i,

    // Sent groups and faults
    output logic     [NumCtx-1:0] sent_o,
    output moq_idx_t              sent_moq_o,
    output uop_idx_t              sent_uop_o,
    output row_t                  sent_row_o,
    output logic     [NumCtx-1:0] fault_o,
    output moq_idx_t              fault_moq_o,
    output vl_t                   fault_elem_o,
    output logic                  fault_mis_o
);

  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int StepW = 3;
  localparam int Steps = 1 << StepW;
  localparam int SlotW = $clog2(IdxJobSlots);
  localparam int RegLog = $clog2(RegBytes);
  localparam int RowBytes = RowW / 8;
  localparam int RowLog = $clog2(RowBytes);
  localparam int GroupLog = $clog2(SorterWidth);
  localparam int PipeCntW = 2;

  // Index RAM banks
  // Each row of a group of 64-bit indices has a bank of its own, so one read returns the group.
  localparam int Banks = (SorterWidth * 8 > RowBytes) ? SorterWidth * 8 / RowBytes : 1;
  localparam int BankLog = $clog2(Banks);
  localparam int ReadW = Banks * RowW;
  localparam int ReadLog = RowLog + BankLog;
  localparam int ReadStepW = StepW - BankLog;
  localparam int RamDepth = NumCtx * IdxJobSlots * Steps / Banks;
  localparam int RamAddrW = $clog2(RamDepth);

  typedef logic [StepW-1:0] step_t;
  typedef logic [ReadStepW-1:0] read_step_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [RamAddrW-1:0] ram_addr_t;

  // Group in flight through the pipeline
  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    moq_idx_t moq;
    uop_idx_t uop;
    logic eew64;
    logic idx64;
    logic [4:0] offset;
    vl_t elem0;
    logic [SorterWidth-1:0] mask;
  } grp_meta_t;

  // Per-context walk state
  logic [NumCtx-1:0] act_q;
  moq_idx_t [NumCtx-1:0] moq_q;
  mem_desc_t [NumCtx-1:0] desc_q;
  addr_t [NumCtx-1:0] last_q;
  addr_t [NumCtx-1:0] win_base_q;
  logic [NumCtx-1:0] empty_q;
  uop_idx_t [NumCtx-1:0] uop_q;
  logic [NumCtx-1:0] uop_end_q;
  logic [NumCtx-1:0][StepW:0] grp_q;
  slot_t [NumCtx-1:0] rd_slot_q;
  logic [NumCtx-1:0] cut_q;

  // Arrival of index rows
  slot_t [NumCtx-1:0][NumLg-1:0] wr_slot_q;
  step_t [NumCtx-1:0][NumLg-1:0] wr_step_q;
  logic [NumCtx-1:0][IdxJobSlots-1:0][Steps-1:0][NumLg-1:0] arrived_q;
  logic [NumCtx-1:0][IdxJobSlots-1:0][NumLg-1:0] rows_done_q;
  logic [NumCtx-1:0][IdxJobSlots-1:0] consumed_q;
  slot_t [NumCtx-1:0] rt_slot_q;

  // Pipeline
  logic a_valid_q;
  grp_meta_t a_q;
  ram_addr_t a_addr_q;
  logic a_last_q;
  slot_t a_slot_q;
  logic b_valid_q;
  grp_meta_t b_q;
  logic [SorterWidth-1:0][XlenW-1:0] b_addr_q;
  logic c_valid_q;
  grp_meta_t c_q;
  isc_elem_t [SorterWidth-1:0] c_elems_q;
  logic c_any_q;
  logic advance;

  // Group geometry of a context
  function automatic int elem_log(input logic eew64);
    return RegLog - (eew64 ? 3 : 2);
  endfunction

  function automatic int row_elem_log(input logic idx64);
    return RowLog - (idx64 ? 3 : 2);
  endfunction

  function automatic int read_elem_log(input logic idx64);
    return ReadLog - (idx64 ? 3 : 2);
  endfunction

  function automatic int group_rows(input logic idx64);
    return (row_elem_log(idx64) < GroupLog) ? 1 << (GroupLog - row_elem_log(idx64)) : 1;
  endfunction

  // Drop the whole pipeline of a flushed context
  logic a_kill;
  logic b_kill;
  logic c_kill;
  assign a_kill = a_valid_q && flush_i[a_q.ctx];
  assign b_kill = b_valid_q && flush_i[b_q.ctx];
  assign c_kill = c_valid_q && flush_i[c_q.ctx];

  // Offer the checked group
  assign grp_valid_o = c_valid_q && c_any_q && !c_kill;
  assign advance = !c_valid_q || !c_any_q || c_kill || grp_ready_i;

  always_comb begin
    group_tag_t tag;
    tag = '{uop: c_q.uop, moq: c_q.moq};
    grp_o = '0;
    grp_o.ctx = c_q.ctx;
    grp_o.epoch = c_q.epoch;
    grp_o.store = 1'b0;
    grp_o.tag = tag;
    grp_o.eew64 = c_q.eew64;
    grp_o.elems = c_elems_q;
  end

  always_comb begin
    sent_o = '0;
    sent_o[c_q.ctx] = grp_valid_o && grp_ready_i;
  end
  assign sent_moq_o = c_q.moq;
  assign sent_uop_o = c_q.uop;
  assign sent_row_o = group_row(c_q.elem0, c_q.eew64);

  // Count groups of each context still in the pipeline
  logic [NumCtx-1:0][PipeCntW-1:0] in_pipe;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      in_pipe[c] = PipeCntW'(a_valid_q && a_q.ctx == ctx_t'(c))
          + PipeCntW'(b_valid_q && b_q.ctx == ctx_t'(c))
          + PipeCntW'(c_valid_q && c_any_q && c_q.ctx == ctx_t'(c));
    end
  end

  // Work out the next group of every context
  logic [NumCtx-1:0] want;
  logic [NumCtx-1:0] dead;
  logic [NumCtx-1:0] grp_last;
  read_step_t [NumCtx-1:0] want_step;
  grp_meta_t [NumCtx-1:0] want_meta;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      int e_log;
      int k_log;
      logic [VlW+1:0] uop_lo;
      logic [VlW+1:0] uop_hi;
      logic [VlW+1:0] grp_elem;
      logic [StepW:0] groups;
      step_t first_step;
      logic present;
      logic room;
      logic mask_ok;
      e_log = elem_log(desc_q[c].eew64);
      k_log = read_elem_log(desc_q[c].idx64);
      uop_lo = (VlW + 2)'(uop_q[c]) << e_log;
      uop_hi = ((VlW + 2)'(uop_q[c]) + 1'b1) << e_log;
      dead[c] = ((VlW + 2)'(desc_q[c].vl) <= uop_lo) || ((VlW + 2)'(desc_q[c].vstart) >= uop_hi);
      groups = (StepW + 1)'(1 << (e_log - GroupLog));
      grp_last[c] = (grp_q[c] + 1'b1 == groups);
      grp_elem = (VlW + 2)'(grp_q[c]) << GroupLog;
      want_step[c] = read_step_t'(grp_elem >> k_log);

      // Wait for every row of the group
      first_step = step_t'(grp_elem >> row_elem_log(desc_q[c].idx64));
      present = 1'b1;
      for (int r = 0; r < Banks; r++) begin
        if (r < group_rows(desc_q[c].idx64)) begin
          present &= (arrived_q[c][rd_slot_q[c]][first_step+step_t'(r)] == '1);
        end
      end

      room = ((SortCntW + 1)'(held_i[c]) + (SortCntW + 1)'(in_pipe[c])) < (SortCntW + 1)'(SortBufDepth);
      mask_rob_o[c] = ent_rob_i[c][moq_q[c]][uop_q[c]];
      mask_ok = !desc_q[c].masked || mask_ready_i[c];
      want[c] = act_q[c] && !uop_end_q[c] && !dead[c] && present && room && mask_ok;
      want_meta[c].ctx = ctx_t'(c);
      want_meta[c].epoch = desc_q[c].epoch;
      want_meta[c].moq = moq_q[c];
      want_meta[c].uop = uop_q[c];
      want_meta[c].eew64 = desc_q[c].eew64;
      want_meta[c].idx64 = desc_q[c].idx64;
      want_meta[c].offset = 5'(grp_elem & ((VlW + 2)'(1 << k_log) - 1'b1));
      want_meta[c].elem0 = vl_t'(uop_lo + grp_elem);
      want_meta[c].mask = desc_q[c].masked ? SorterWidth'(mask_bits_i[c] >> grp_elem) : '1;
    end
  end

  // Pick a context for the read port by weighted deficit, one group a cycle
  logic [NumCtx-1:0] pick_req;
  logic [NumCtx-1:0][WeightW-1:0] pick_weight;
  logic [NumCtx-1:0][CreditW-1:0] pick_burst;
  logic [NumCtx-1:0][CreditW+1:0] pick_credit;
  logic [NumCtx-1:0] pick_grant;
  logic pick_valid;
  logic [CtxIdxW-1:0] pick;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      pick_req[c] = want[c] && !flush_i[c];
      pick_weight[c] = (cfg_i[c].weight == '0) ? WeightW'(1) : cfg_i[c].weight;
      pick_burst[c] = cfg_i[c].burst_credit;
    end
  end

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (1),
      .CreditW(CreditW)
  ) u_pick_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pick_req),
      .wait_i       ('0),
      .cost_i       ('1),
      .weight_i     (pick_weight),
      .burst_i      (pick_burst),
      .credit_o     (pick_credit),
      .grant_o      (pick_grant),
      .grant_valid_o(pick_valid),
      .grant_idx_o  (pick),
      .advance_i    (advance)
  );

  logic issue;
  ram_addr_t issue_addr;
  assign issue = advance && pick_valid;
  assign issue_addr = ram_addr_t'({pick, rd_slot_q[pick], want_step[pick]});

  // Mark the micro-ops whose index rows are for this reader
  // Index rows of stores travel the same path into their store data slots.
  logic [NumCtx-1:0][RobEntries-1:0] load_rob_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_rob_q <= '0;
    end else if (disp_valid_i) begin
      load_rob_q[disp_uop_i.ctx][disp_uop_i.rob] <= disp_uop_i.idx_valid
          && (disp_uop_i.op == OpLoad);
    end
  end

  // Index row buffers, one per lane group and bank
  logic [NumLg-1:0] row_live;
  logic [Banks-1:0][NumLg-1:0] ram_wr_en;
  ram_addr_t [NumLg-1:0] ram_wr_addr;
  lg_row_data_t [Banks-1:0][NumLg-1:0] ram_rd_data;
  logic ram_rd_en;
  ram_addr_t ram_rd_addr;

  // Read again while stalled, so that the row is on the output when the pipeline moves
  assign ram_rd_en   = advance ? issue : a_valid_q;
  assign ram_rd_addr = advance ? issue_addr : a_addr_q;

  for (genvar g = 0; g < NumLg; g++) begin : gen_lg
    ctx_t  ctx;
    step_t step;
    assign ctx = xfer_i[g].ctx;
    assign step = wr_step_q[ctx][g];
    assign row_live[g] = xfer_i[g].valid && (xfer_i[g].kind == XferIndex) && !flush_i[ctx]
        && (xfer_i[g].epoch == epoch_i[ctx]) && load_rob_q[ctx][xfer_i[g].rob];
    assign ram_wr_addr[g] = ram_addr_t'({ctx, wr_slot_q[ctx][g], read_step_t'(step >> BankLog)});

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      assign ram_wr_en[b][g] = row_live[g] && ((int'(step) & (Banks - 1)) == b);

      sph_ram_1r1w #(
          .Depth      (RamDepth),
          .Width      (LgRowW),
          .CompareLate(1'b1)
      ) u_idx_ram (
          .clk_i    (clk_i),
          .rd_en_i  (ram_rd_en),
          .rd_addr_i(ram_rd_addr),
          .rd_data_o(ram_rd_data[b][g]),
          .wr_en_i  (ram_wr_en[b][g]),
          .wr_addr_i(ram_wr_addr[g]),
          .wr_data_i(xfer_i[g].data)
      );
    end
  end

  // Add the base to every index
  logic [SorterWidth-1:0][XlenW-1:0] b_addr_d;
  // Read indices past the row as zero
  localparam int PosEnd = (1 << $bits(a_q.offset)) + SorterWidth;
  localparam int RowPadW = (ReadW > PosEnd * 64) ? ReadW : PosEnd * 64;
  always_comb begin
    logic [RowPadW-1:0] row;
    row = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int g = 0; g < NumLg; g++) row[(b*NumLg+g)*LgRowW+:LgRowW] = ram_rd_data[b][g];
    end
    for (int i = 0; i < SorterWidth; i++) begin
      xlen_t index;
      int pos;
      pos = int'(a_q.offset) + i;
      if (a_q.idx64) index = row[64*pos+:64];
      else index = XlenW'(row[32*pos+:32]);
      b_addr_d[i] = XlenW'(desc_q[a_q.ctx].base) + index;
    end
  end

  // Check the window and alignment in element order
  isc_elem_t [SorterWidth-1:0] c_elems_d;
  logic c_any_d;
  logic c_fault;
  vl_t c_fault_elem;
  logic c_fault_mis;
  always_comb begin
    logic cut;
    cut = cut_q[b_q.ctx];
    c_any_d = 1'b0;
    c_fault = 1'b0;
    c_fault_elem = '0;
    c_fault_mis = 1'b0;
    for (int i = 0; i < SorterWidth; i++) begin
      vl_t  elem;
      logic body;
      logic mis;
      logic out;
      elem = b_q.elem0 + vl_t'(i);
      body = (elem >= desc_q[b_q.ctx].vstart) && (elem < desc_q[b_q.ctx].vl) && b_q.mask[i];
      mis = b_q.eew64 ? (b_addr_q[i][2:0] != '0) : (b_addr_q[i][1:0] != '0);
      out = (b_addr_q[i][XlenW-1:AddrW] != '0) || empty_q[b_q.ctx]
          || (b_addr_q[i][AddrW-1:0] < win_base_q[b_q.ctx])
          || (b_addr_q[i][AddrW-1:0] > last_q[b_q.ctx]);
      if (body && !cut && (mis || out)) begin
        cut = 1'b1;
        c_fault = 1'b1;
        c_fault_elem = elem;
        c_fault_mis = mis;
      end
      c_elems_d[i].valid = body && !cut;
      c_elems_d[i].addr  = b_addr_q[i][AddrW-1:0];
      c_elems_d[i].elem  = elem_t'(elem);
      c_any_d |= c_elems_d[i].valid;
    end
  end

  always_comb begin
    fault_o = '0;
    fault_o[b_q.ctx] = advance && b_valid_q && !b_kill && c_fault;
  end
  assign fault_moq_o  = b_q.moq;
  assign fault_elem_o = c_fault_elem;
  assign fault_mis_o  = c_fault_mis;

  // Report the oldest micro-op each context still has in progress
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      if (c_valid_q && c_any_q && c_q.ctx == ctx_t'(c)) begin
        uop_o[c] = c_q.uop;
      end else if (b_valid_q && b_q.ctx == ctx_t'(c)) begin
        uop_o[c] = b_q.uop;
      end else if (a_valid_q && a_q.ctx == ctx_t'(c)) begin
        uop_o[c] = a_q.uop;
      end else begin
        uop_o[c] = uop_q[c];
      end
      done_o[c] = act_q[c] && uop_end_q[c] && (in_pipe[c] == '0) && !flush_i[c];
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      c_any_q   <= 1'b0;
    end else begin
      if (advance) begin
        a_valid_q <= issue;
        b_valid_q <= a_valid_q && !a_kill;
        c_valid_q <= b_valid_q && !b_kill;
        c_any_q   <= c_any_d;
      end else begin
        if (a_kill) a_valid_q <= 1'b0;
        if (b_kill) b_valid_q <= 1'b0;
        if (c_kill) c_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      a_addr_q <= '0;
      a_last_q <= 1'b0;
      a_slot_q <= '0;
      b_q <= '0;
      b_addr_q <= '0;
      c_q <= '0;
      c_elems_q <= '0;
    end else if (advance) begin
      if (issue) begin
        a_q <= want_meta[pick];
        a_addr_q <= issue_addr;
        a_last_q <= grp_last[pick];
        a_slot_q <= rd_slot_q[pick];
      end
      if (a_valid_q) begin
        b_q <= a_q;
        b_addr_q <= b_addr_d;
      end
      if (b_valid_q) begin
        c_q <= b_q;
        c_elems_q <= c_elems_d;
      end
    end
  end

  // Walk the micro-ops and groups of each context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= '0;
      moq_q <= '0;
      desc_q <= '0;
      last_q <= '0;
      win_base_q <= '0;
      empty_q <= '0;
      uop_q <= '0;
      uop_end_q <= '0;
      grp_q <= '0;
      rd_slot_q <= '0;
      cut_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [AddrW:0] last;
        last = {1'b0, cfg_i[c].win_bound} - (start_desc_i[c].eew64 ? (AddrW + 1)'(8) : (AddrW + 1)'(4));
        if (flush_i[c]) begin
          act_q[c] <= 1'b0;
          rd_slot_q[c] <= '0;
          cut_q[c] <= 1'b0;
        end else if (start_i[c]) begin
          act_q[c] <= 1'b1;
          moq_q[c] <= start_moq_i[c];
          desc_q[c] <= start_desc_i[c];
          last_q[c] <= last[AddrW-1:0];
          win_base_q[c] <= cfg_i[c].win_base;
          empty_q[c] <= last[AddrW];
          uop_q[c] <= '0;
          uop_end_q[c] <= 1'b0;
          grp_q[c] <= '0;
          cut_q[c] <= 1'b0;
        end else if (act_q[c]) begin
          if (done_o[c]) act_q[c] <= 1'b0;
          if (!uop_end_q[c] && (dead[c] || (issue && pick == CtxIdxW'(c) && grp_last[c]))) begin
            grp_q[c] <= '0;
            if (!dead[c]) rd_slot_q[c] <= rd_slot_q[c] + 1'b1;
            if ({1'b0, uop_q[c]} + 1'b1 >= desc_q[c].nregs) begin
              uop_end_q[c] <= 1'b1;
            end else begin
              uop_q[c] <= uop_q[c] + 1'b1;
            end
          end else if (issue && pick == CtxIdxW'(c)) begin
            grp_q[c] <= grp_q[c] + 1'b1;
          end
          if (fault_o[c]) cut_q[c] <= 1'b1;
        end
      end
    end
  end

  // Track index rows as they land and free each job once it has been read
  logic a_done_job;
  assign a_done_job = advance && a_valid_q && a_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q   <= '0;
      wr_step_q   <= '0;
      arrived_q   <= '0;
      rows_done_q <= '0;
      consumed_q  <= '0;
      rt_slot_q   <= '0;
      idx_free_o  <= '0;
    end else begin
      idx_free_o <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (flush_i[c]) begin
          wr_slot_q[c]   <= '0;
          wr_step_q[c]   <= '0;
          arrived_q[c]   <= '0;
          rows_done_q[c] <= '0;
          consumed_q[c]  <= '0;
          rt_slot_q[c]   <= '0;
        end else begin
          for (int g = 0; g < NumLg; g++) begin
            if (row_live[g] && xfer_i[g].ctx == ctx_t'(c)) begin
              arrived_q[c][wr_slot_q[c][g]][wr_step_q[c][g]][g] <= 1'b1;
              if (xfer_i[g].last) begin
                rows_done_q[c][wr_slot_q[c][g]][g] <= 1'b1;
                wr_slot_q[c][g] <= wr_slot_q[c][g] + 1'b1;
                wr_step_q[c][g] <= '0;
              end else begin
                wr_step_q[c][g] <= wr_step_q[c][g] + 1'b1;
              end
            end
          end
          if (a_done_job && a_q.ctx == ctx_t'(c) && !a_kill) consumed_q[c][a_slot_q] <= 1'b1;
          if (consumed_q[c][rt_slot_q[c]] && (rows_done_q[c][rt_slot_q[c]] == '1)) begin
            consumed_q[c][rt_slot_q[c]] <= 1'b0;
            rows_done_q[c][rt_slot_q[c]] <= '0;
            arrived_q[c][rt_slot_q[c]] <= '0;
            rt_slot_q[c] <= rt_slot_q[c] + 1'b1;
            idx_free_o[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Descriptor fields that the walk does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, start_desc_i, desc_q, c_q, disp_uop_i, pick_credit, pick_grant};

endmodule
