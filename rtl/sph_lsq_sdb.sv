// Store data buffer

module sph_lsq_sdb
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t  [NumCtx-1:0]                 cfg_i,
    input flush_t                                 flush_i,
    input epoch_t    [NumCtx-1:0]                 epoch_i,
    input commit_t   [NumCtx-1:0]                 commit_i,
    input mem_desc_t [NumCtx-1:0][MoqEntries-1:0] desc_i,

    // Dispatch and credits
    input  logic                   disp_valid_i,
    input  uop_t                   disp_uop_i,
    output logic [NumCtx-1:0][2:0] credit_o,
    output logic [NumCtx-1:0]      shared_o,
    output logic [NumCtx-1:0]      wait_o,

    // Transfer rows and masks
    input xfer_data_t [NumLg-1:0] xfer_i,
    input mask_dist_t             mask_i,

    // Completion check of the walkers
    input  moq_idx_t [NumCtx-1:0] look_moq_i,
    input  uop_idx_t [NumCtx-1:0] look_uop_i,
    output logic     [NumCtx-1:0] look_ready_o,

    // Window faults of indexed stores
    output logic     [NumCtx-1:0] fault_o,
    output moq_idx_t              fault_moq_o,
    output vl_t                   fault_elem_o,
    output logic                  fault_mis_o,

    // Committed micro-ops, one queue per context
    output logic     [NumCtx-1:0] head_valid_o,
    output st_slot_t [NumCtx-1:0] head_o,
    input  logic     [NumCtx-1:0] take_i,
    input  logic     [NumCtx-1:0] free_i,
    input  sdb_idx_t [NumCtx-1:0] free_slot_i,

    // Span reads of the drains, data and indices together
    input  logic      [NumCtx-1:0] rd_req_i,
    input  sdb_idx_t  [NumCtx-1:0] rd_slot_i,
    input  row_t      [NumCtx-1:0] rd_row_i,
    input  sdb_idx_t  [NumCtx-1:0] rd_idx_slot_i,
    input  row_t      [NumCtx-1:0] rd_idx_row_i,
    output logic      [NumCtx-1:0] rd_gnt_o,
    output sdb_span_t              rd_data_o,
    output sdb_span_t              rd_idx_data_o
);

  localparam int S = NumSdbSlots;
  localparam int QPtrW = SdbW + 1;
  localparam int IdxCntW = $clog2(IdxRowsMax + 1);
  localparam int ChkDepth = (S + 1) / 2;
  localparam int ChkPtrW = $clog2(ChkDepth) + 1;

  // Slot state
  logic [S-1:0] valid_q;
  logic [S-1:0] committed_q;
  logic [S-1:0] is_index_q;
  ctx_t [S-1:0] ctx_q;
  epoch_t [S-1:0] epoch_q;
  rob_idx_t [S-1:0] rob_q;
  moq_idx_t [S-1:0] moq_q;
  uop_idx_t [S-1:0] uop_q;
  logic [S-1:0][NumLg-1:0][RowsPerReg-1:0] rows_q;
  logic [S-1:0] indexed_q;
  sdb_idx_t [S-1:0][IdxSlots-1:0] idx_slot_q;
  logic [S-1:0][IdxCntW-1:0] idx_need_q;
  logic [S-1:0][NumLg-1:0][IdxCntW-1:0] idx_cnt_q;
  logic [S-1:0] masked_q;
  logic [S-1:0] mask_got_q;
  uop_mask_t [S-1:0] mask_q;
  logic [S-1:0] checked_q;

  // Commit order queues
  sdb_idx_t [NumCtx-1:0][S-1:0] cq_q;
  logic [NumCtx-1:0][QPtrW-1:0] cq_rd_q;
  logic [NumCtx-1:0][QPtrW-1:0] cq_wr_q;

  // Pick the lowest free slots for a new store, unless its context is flushed
  logic in_flight;
  logic take;
  logic [1:0] take_idx;
  logic [2:0][S-1:0] take_vec;
  sdb_idx_t [2:0] take_slot;
  always_comb begin
    logic [S-1:0] left;
    in_flight = disp_valid_i && (disp_uop_i.op == OpStore);
    take = in_flight && !(flush_i.valid && (flush_i.ctx == disp_uop_i.ctx));
    take_idx = '0;
    if (disp_uop_i.idx_valid) take_idx = (disp_uop_i.idx_rows > 4'(RowsPerReg)) ? 2'd2 : 2'd1;
    left = ~valid_q;
    for (int k = 0; k < 3; k++) begin
      take_vec[k]  = '0;
      take_slot[k] = '0;
      for (int s = S - 1; s >= 0; s--) begin
        if (left[s]) begin
          take_slot[k] = sdb_idx_t'(s);
        end
      end
      if (left != '0) take_vec[k][take_slot[k]] = 1'b1;
      left = left & ~take_vec[k];
    end
  end

  // Work out credits from the shares
  // The store on the dispatch stage counts as held and not free with all its slots, because
  // rename decides on this cycle's credit before the store takes them.
  logic [SdbCntW:0] in_flight_slots;
  assign in_flight_slots = in_flight ? (SdbCntW + 1)'(take_idx) + 1'b1 : '0;

  always_comb begin
    logic [NumCtx-1:0][SdbCntW:0] held;
    logic [NumCtx-1:0][SdbCntW:0] unused_min;
    logic [SdbCntW+2:0] unused_total;
    logic [SdbCntW:0] free_slots;
    free_slots = '0;
    for (int s = 0; s < S; s++) free_slots = free_slots + (SdbCntW + 1)'(!valid_q[s]);
    free_slots   = free_slots - in_flight_slots;
    unused_total = '0;
    for (int c = 0; c < NumCtx; c++) begin
      held[c] = '0;
      for (int s = 0; s < S; s++)
      held[c] = held[c] + (SdbCntW + 1)'(valid_q[s] && ctx_q[s] == ctx_t'(c));
      if (disp_uop_i.ctx == ctx_t'(c)) held[c] = held[c] + in_flight_slots;
      unused_min[c] = '0;
      if (cfg_i[c].enable && ((SdbCntW + 1)'(cfg_i[c].sdb_min) > held[c])) begin
        unused_min[c] = (SdbCntW + 1)'(cfg_i[c].sdb_min) - held[c];
      end
      unused_total = unused_total + (SdbCntW + 3)'(unused_min[c]);
    end
    for (int c = 0; c < NumCtx; c++) begin
      logic signed [SdbCntW+3:0] avail;
      logic signed [SdbCntW+3:0] room;
      logic signed [SdbCntW+3:0] credit;
      avail = (SdbCntW + 4)'(free_slots) - (SdbCntW + 4)'(unused_total) + (SdbCntW + 4)'(unused_min[c]);
      room = (SdbCntW + 4)'(cfg_i[c].sdb_min) + (SdbCntW + 4)'(cfg_i[c].sdb_cap) - (SdbCntW + 4)'(held[c]);
      credit = (avail < room) ? avail : room;
      if (credit < 0) credit = '0;
      credit_o[c] = (credit > 7) ? 3'd7 : credit[2:0];

      // Tell rename whether the next slot is a shared one and whether only the shared part is short
      shared_o[c] = (held[c] >= (SdbCntW + 1)'(cfg_i[c].sdb_min));
      wait_o[c]   = shared_o[c] && (credit == 0) && (room > 0);
    end
  end

  // Match transfer rows, masks and commits to slots
  logic [NumLg-1:0][S-1:0] xfer_hit;
  logic [NumLg-1:0][S-1:0] index_hit;
  logic [S-1:0] mask_hit;
  logic [NumCtx-1:0][S-1:0] commit_hit;
  logic [NumCtx-1:0][S-1:0] commit_data;
  always_comb begin
    for (int s = 0; s < S; s++) begin
      logic owner;
      for (int g = 0; g < NumLg; g++) begin
        owner = xfer_i[g].valid && valid_q[s] && !committed_q[s] && !is_index_q[s]
            && (ctx_q[s] == xfer_i[g].ctx) && (rob_q[s] == xfer_i[g].rob)
            && (epoch_q[s] == xfer_i[g].epoch);
        xfer_hit[g][s] = owner && (xfer_i[g].kind == XferStore);
        index_hit[g][s] = owner && (xfer_i[g].kind == XferIndex) && indexed_q[s]
            && (idx_cnt_q[s][g] < idx_need_q[s]);
      end
      mask_hit[s] = mask_i.valid && valid_q[s] && !committed_q[s] && !is_index_q[s] && masked_q[s]
          && (ctx_q[s] == mask_i.ctx) && (rob_q[s] == mask_i.rob);
      for (int c = 0; c < NumCtx; c++) begin
        commit_hit[c][s] = commit_i[c].valid && commit_i[c].store && valid_q[s] && !committed_q[s]
            && (ctx_q[s] == ctx_t'(c)) && (rob_q[s] == commit_i[c].rob)
            && (epoch_q[s] == epoch_i[c]);
        commit_data[c][s] = commit_hit[c][s] && !is_index_q[s];
      end
    end
  end

  // Hand indexed stores to the window check once their index rows and mask are in
  logic [S-1:0] check_want;
  always_comb begin
    for (int s = 0; s < S; s++) begin
      logic idx_in;
      idx_in = 1'b1;
      for (int g = 0; g < NumLg; g++) begin
        if (idx_cnt_q[s][g] != idx_need_q[s]) idx_in = 1'b0;
      end
      check_want[s] = valid_q[s] && indexed_q[s] && !committed_q[s] && !checked_q[s] && idx_in
          && (!masked_q[s] || mask_got_q[s]) && (epoch_q[s] == epoch_i[ctx_q[s]]);
    end
  end

  // Queue indexed stores for the check in dispatch order, per context
  sdb_idx_t [NumCtx-1:0][ChkDepth-1:0] chk_q;
  logic [NumCtx-1:0][ChkPtrW-1:0] chk_rd_q;
  logic [NumCtx-1:0][ChkPtrW-1:0] chk_wr_q;
  logic [NumCtx-1:0] chk_head_valid;
  sdb_idx_t [NumCtx-1:0] chk_head_slot;
  logic [NumCtx-1:0] chk_pop;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      chk_head_slot[c]  = chk_q[c][chk_rd_q[c][ChkPtrW-2:0]];
      chk_head_valid[c] = (chk_rd_q[c] != chk_wr_q[c]) && check_want[chk_head_slot[c]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_q <= '0;
      chk_rd_q <= '0;
      chk_wr_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (flush_i.valid && (flush_i.ctx == ctx_t'(c))) begin
          chk_rd_q[c] <= '0;
          chk_wr_q[c] <= '0;
        end else begin
          if (chk_pop[c]) chk_rd_q[c] <= chk_rd_q[c] + 1'b1;
          if (take && disp_uop_i.idx_valid && (disp_uop_i.ctx == ctx_t'(c))) begin
            chk_q[c][chk_wr_q[c][ChkPtrW-2:0]] <= take_slot[0];
            chk_wr_q[c] <= chk_wr_q[c] + 1'b1;
          end
        end
      end
    end
  end

  logic chk_rd_req;
  sdb_idx_t chk_rd_slot;
  row_t chk_rd_row;
  sdb_span_t chk_rd_data;
  logic chk_done;
  sdb_idx_t chk_done_slot;

  sph_lsq_stchk u_stchk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .flush_i     (flush_i),
      .desc_i      (desc_i),
      .head_valid_i(chk_head_valid),
      .head_slot_i (chk_head_slot),
      .head_pop_o  (chk_pop),
      .moq_i       (moq_q),
      .uop_i       (uop_q),
      .idx_slot_i  (idx_slot_q),
      .idx_rows_i  (idx_need_q),
      .masked_i    (masked_q),
      .mask_i      (mask_q),
      .rd_req_o    (chk_rd_req),
      .rd_slot_o   (chk_rd_slot),
      .rd_row_o    (chk_rd_row),
      .rd_data_i   (chk_rd_data),
      .done_o      (chk_done),
      .done_slot_o (chk_done_slot),
      .fault_o     (fault_o),
      .fault_moq_o (fault_moq_o),
      .fault_elem_o(fault_elem_o),
      .fault_mis_o (fault_mis_o)
  );

  // Answer the walkers
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      look_ready_o[c] = 1'b0;
      for (int s = 0; s < S; s++) begin
        logic idx_done;
        idx_done = 1'b1;
        for (int g = 0; g < NumLg; g++) begin
          if (indexed_q[s] && (idx_cnt_q[s][g] != idx_need_q[s])) idx_done = 1'b0;
        end
        if (valid_q[s] && !is_index_q[s] && (ctx_q[s] == ctx_t'(c)) && (epoch_q[s] == epoch_i[c])
            && (moq_q[s] == look_moq_i[c]) && (uop_q[s] == look_uop_i[c]) && (&rows_q[s])
            && idx_done && (!masked_q[s] || mask_got_q[s]) && checked_q[s]) begin
          look_ready_o[c] = 1'b1;
        end
      end
    end
  end

  // Offer each context's oldest committed micro-op
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      sdb_idx_t s;
      s = cq_q[c][cq_rd_q[c][SdbW-1:0]];
      head_valid_o[c] = (cq_rd_q[c] != cq_wr_q[c]);
      head_o[c].slot = s;
      head_o[c].moq = moq_q[s];
      head_o[c].uop = uop_q[s];
      head_o[c].indexed = indexed_q[s];
      head_o[c].idx_slot = idx_slot_q[s];
      head_o[c].masked = masked_q[s];
      head_o[c].mask = mask_q[s];
    end
  end

  // Release the slots of drained micro-ops
  logic [S-1:0] free_vec;
  always_comb begin
    free_vec = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (free_i[c]) begin
        free_vec[free_slot_i[c]] = 1'b1;
        if (indexed_q[free_slot_i[c]]) begin
          free_vec[idx_slot_q[free_slot_i[c]][0]] = 1'b1;
          if (idx_need_q[free_slot_i[c]] > IdxCntW'(RowsPerReg)) begin
            free_vec[idx_slot_q[free_slot_i[c]][1]] = 1'b1;
          end
        end
      end
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      committed_q <= '0;
      is_index_q <= '0;
      ctx_q <= '0;
      epoch_q <= '0;
      rob_q <= '0;
      moq_q <= '0;
      uop_q <= '0;
      rows_q <= '0;
      indexed_q <= '0;
      idx_slot_q <= '0;
      idx_need_q <= '0;
      idx_cnt_q <= '0;
      masked_q <= '0;
      mask_got_q <= '0;
      mask_q <= '0;
      checked_q <= '0;
    end else begin
      for (int s = 0; s < S; s++) begin
        for (int g = 0; g < NumLg; g++) begin
          if (xfer_hit[g][s]) rows_q[s][g][xfer_i[g].row] <= 1'b1;
          if (index_hit[g][s]) idx_cnt_q[s][g] <= idx_cnt_q[s][g] + 1'b1;
        end
        if (mask_hit[s]) begin
          mask_got_q[s] <= 1'b1;
          mask_q[s] <= mask_i.bits;
        end
        for (int c = 0; c < NumCtx; c++) begin
          if (commit_hit[c][s]) committed_q[s] <= 1'b1;
        end
        if (flush_i.valid && valid_q[s] && !committed_q[s] && (ctx_q[s] == flush_i.ctx)) begin
          valid_q[s] <= 1'b0;
        end
        if (free_vec[s]) valid_q[s] <= 1'b0;
      end
      if (chk_done) checked_q[chk_done_slot] <= 1'b1;

      if (take) begin
        for (int k = 0; k < 3; k++) begin
          if (k <= int'(take_idx)) begin
            valid_q[take_slot[k]] <= 1'b1;
            committed_q[take_slot[k]] <= 1'b0;
            is_index_q[take_slot[k]] <= (k != 0);
            ctx_q[take_slot[k]] <= disp_uop_i.ctx;
            epoch_q[take_slot[k]] <= disp_uop_i.epoch;
            rob_q[take_slot[k]] <= disp_uop_i.rob;
            moq_q[take_slot[k]] <= disp_uop_i.moq;
            uop_q[take_slot[k]] <= disp_uop_i.uop_idx;
            rows_q[take_slot[k]] <= '0;
            indexed_q[take_slot[k]] <= (k == 0) && disp_uop_i.idx_valid;
            idx_cnt_q[take_slot[k]] <= '0;
            masked_q[take_slot[k]] <= (k == 0) && disp_uop_i.masked;
            mask_got_q[take_slot[k]] <= 1'b0;
            checked_q[take_slot[k]] <= !((k == 0) && disp_uop_i.idx_valid);
          end
        end
        idx_slot_q[take_slot[0]] <= {take_slot[2], take_slot[1]};
        idx_need_q[take_slot[0]] <= IdxCntW'(disp_uop_i.idx_rows);
      end
    end
  end

  // Commit order queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_q <= '0;
      cq_rd_q <= '0;
      cq_wr_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (|commit_data[c]) begin
          for (int s = 0; s < S; s++) begin
            if (commit_data[c][s]) cq_q[c][cq_wr_q[c][SdbW-1:0]] <= sdb_idx_t'(s);
          end
          cq_wr_q[c] <= cq_wr_q[c] + 1'b1;
        end
        if (take_i[c]) cq_rd_q[c] <= cq_rd_q[c] + 1'b1;
      end
    end
  end

  // Grant one span read a cycle, by weighted deficit over the drains
  logic rd_any;
  ctx_t rd_sel;
  logic [NumCtx-1:0][WeightW-1:0] rd_weight;
  logic [NumCtx-1:0][CreditW-1:0] rd_burst;
  logic [NumCtx-1:0][CreditW+1:0] rd_credit;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rd_weight[c] = (cfg_i[c].weight == '0) ? WeightW'(1) : cfg_i[c].weight;
      rd_burst[c]  = cfg_i[c].burst_credit;
    end
  end

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (1),
      .CreditW(CreditW)
  ) u_rd_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rd_req_i),
      .wait_i       ('0),
      .cost_i       ('1),
      .weight_i     (rd_weight),
      .burst_i      (rd_burst),
      .credit_o     (rd_credit),
      .grant_o      (rd_gnt_o),
      .grant_valid_o(rd_any),
      .grant_idx_o  (rd_sel),
      .advance_i    (rd_any)
  );

  // Place transfer rows, the same in every RAM copy
  logic [NumLg-1:0] wr_en;
  sdb_idx_t [NumLg-1:0] wr_slot;
  row_t [NumLg-1:0] wr_row;
  lg_row_data_t [NumLg-1:0] wr_data;
  always_comb begin
    for (int g = 0; g < NumLg; g++) begin
      wr_en[g]   = (|xfer_hit[g]) || (|index_hit[g]);
      wr_slot[g] = '0;
      wr_row[g]  = xfer_i[g].row;
      wr_data[g] = xfer_i[g].data;
      for (int s = 0; s < S; s++) begin
        if (xfer_hit[g][s]) wr_slot[g] = sdb_idx_t'(s);
        if (index_hit[g][s]) begin
          wr_slot[g] = idx_slot_q[s][idx_cnt_q[s][g]>=IdxCntW'(RowsPerReg)];
          wr_row[g]  = row_t'(idx_cnt_q[s][g]);
        end
      end
    end
  end

  // Stage the row writes
  // The slot match takes most of a cycle, so the RAM copies are written one cycle later. No read
  // meets a row before that, because every read waits for the slot state that the match sets,
  // and a read in the cycle of the staged write takes the data from the RAM bypass.
  logic [NumLg-1:0] wr_en_q;
  sdb_idx_t [NumLg-1:0] wr_slot_q;
  row_t [NumLg-1:0] wr_row_q;
  lg_row_data_t [NumLg-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= '0;
    end else begin
      wr_en_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < NumLg; g++) begin
      if (wr_en[g]) begin
        wr_slot_q[g] <= wr_slot[g];
        wr_row_q[g]  <= wr_row[g];
        wr_data_q[g] <= wr_data[g];
      end
    end
  end

  // Copies for the window check, the drains' data and the drains' indices
  // The copies read every cycle, because a read enable from the arbiters would drive every
  // macro's enable pin late in the cycle. Read data is used only in the cycle after a grant.
  sph_lsq_sdb_ram u_chk_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_q),
      .wr_slot_i(wr_slot_q),
      .wr_row_i (wr_row_q),
      .wr_data_i(wr_data_q),
      .rd_en_i  (1'b1),
      .rd_slot_i(chk_rd_slot),
      .rd_row_i (chk_rd_row),
      .rd_data_o(chk_rd_data)
  );

  sph_lsq_sdb_ram u_data_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_q),
      .wr_slot_i(wr_slot_q),
      .wr_row_i (wr_row_q),
      .wr_data_i(wr_data_q),
      .rd_en_i  (1'b1),
      .rd_slot_i(rd_slot_i[rd_sel]),
      .rd_row_i (rd_row_i[rd_sel]),
      .rd_data_o(rd_data_o)
  );

  sph_lsq_sdb_ram u_idx_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_q),
      .wr_slot_i(wr_slot_q),
      .wr_row_i (wr_row_q),
      .wr_data_i(wr_data_q),
      .rd_en_i  (1'b1),
      .rd_slot_i(rd_idx_slot_i[rd_sel]),
      .rd_row_i (rd_idx_row_i[rd_sel]),
      .rd_data_o(rd_idx_data_o)
  );

  // Fields that the buffer does not read
  logic unused_fields;
  assign unused_fields = ^{flush_i, disp_uop_i, rd_credit, chk_rd_req};

endmodule
