// Store data buffer

module sph_lsq_sdb
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,
    input flush_t                flush_i,
    input epoch_t   [NumCtx-1:0] epoch_i,
    input commit_t  [NumCtx-1:0] commit_i,

    // Dispatch and credits
    input  logic                   disp_valid_i,
    input  uop_t                   disp_uop_i,
    output logic [NumCtx-1:0][2:0] credit_o,
    output logic [NumCtx-1:0]      shared_o,
    output logic [NumCtx-1:0]      wait_o,

    // Transfer rows
    input xfer_data_t [NumLg-1:0] xfer_i,

    // Completion check of the walkers
    input  moq_idx_t [NumCtx-1:0] look_moq_i,
    input  uop_idx_t [NumCtx-1:0] look_uop_i,
    output logic     [NumCtx-1:0] look_ready_o,

    // Drain
    output logic                     drain_valid_o,
    output sdb_idx_t                 drain_slot_o,
    output ctx_t                     drain_ctx_o,
    output moq_idx_t                 drain_moq_o,
    output uop_idx_t                 drain_uop_o,
    input  logic                     drain_take_i,
    input  logic                     drain_free_i,
    input  sdb_idx_t                 drain_free_slot_i,
    input  logic         [NumLg-1:0] rd_en_i,
    input  sdb_idx_t                 rd_slot_i,
    input  row_t         [NumLg-1:0] rd_row_i,
    output lg_row_data_t [NumLg-1:0] rd_data_o
);

  localparam int S = NumSdbSlots;
  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int QPtrW = SdbW + 1;

  logic [S-1:0] valid_q;
  logic [S-1:0] committed_q;
  ctx_t [S-1:0] ctx_q;
  epoch_t [S-1:0] epoch_q;
  rob_idx_t [S-1:0] rob_q;
  moq_idx_t [S-1:0] moq_q;
  uop_idx_t [S-1:0] uop_q;
  logic [S-1:0][NumLg-1:0][RowsPerReg-1:0] rows_q;
  sdb_idx_t [NumCtx-1:0][S-1:0] cq_q;
  logic [NumCtx-1:0][QPtrW-1:0] cq_rd_q;
  logic [NumCtx-1:0][QPtrW-1:0] cq_wr_q;

  // Take the lowest free slot on dispatch, unless the store's context is flushed
  logic in_flight;
  logic take;
  sdb_idx_t take_slot;
  always_comb begin
    in_flight = disp_valid_i && (disp_uop_i.op == OpStore);
    take = in_flight && !(flush_i.valid && (flush_i.ctx == disp_uop_i.ctx));
    take_slot = '0;
    for (int s = S - 1; s >= 0; s--) begin
      if (!valid_q[s]) take_slot = sdb_idx_t'(s);
    end
  end

  // Work out credits from the shares, counting the store on the dispatch stage as held
  always_comb begin
    logic [NumCtx-1:0][SdbCntW:0] held;
    logic [NumCtx-1:0][SdbCntW:0] unused_min;
    logic [SdbCntW+2:0] unused_total;
    logic [SdbCntW:0] free_slots;
    free_slots = '0;
    for (int s = 0; s < S; s++) free_slots = free_slots + (SdbCntW + 1)'(!valid_q[s]);
    free_slots   = free_slots - (SdbCntW + 1)'(in_flight);
    unused_total = '0;
    for (int c = 0; c < NumCtx; c++) begin
      held[c] = '0;
      for (int s = 0; s < S; s++)
      held[c] = held[c] + (SdbCntW + 1)'(valid_q[s] && ctx_q[s] == ctx_t'(c));
      held[c] = held[c] + (SdbCntW + 1)'(in_flight && (disp_uop_i.ctx == ctx_t'(c)));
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

  // Match transfer rows and commits to slots
  logic [ NumLg-1:0][S-1:0] xfer_hit;
  logic [NumCtx-1:0][S-1:0] commit_hit;
  always_comb begin
    for (int g = 0; g < NumLg; g++) begin
      for (int s = 0; s < S; s++) begin
        xfer_hit[g][s] = xfer_i[g].valid && (xfer_i[g].kind == XferStore) && valid_q[s]
            && !committed_q[s] && (ctx_q[s] == xfer_i[g].ctx) && (rob_q[s] == xfer_i[g].rob)
            && (epoch_q[s] == xfer_i[g].epoch);
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      for (int s = 0; s < S; s++) begin
        commit_hit[c][s] = commit_i[c].valid && commit_i[c].store && valid_q[s] && !committed_q[s]
            && (ctx_q[s] == ctx_t'(c)) && (rob_q[s] == commit_i[c].rob)
            && (epoch_q[s] == epoch_i[c]);
      end
    end
  end

  // Answer the walkers
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      look_ready_o[c] = 1'b0;
      for (int s = 0; s < S; s++) begin
        if (valid_q[s] && (ctx_q[s] == ctx_t'(c)) && (epoch_q[s] == epoch_i[c])
            && (moq_q[s] == look_moq_i[c]) && (uop_q[s] == look_uop_i[c]) && (&rows_q[s])) begin
          look_ready_o[c] = 1'b1;
        end
      end
    end
  end

  // Offer committed slots to the drain in commit order
  logic [ NumCtx-1:0] cq_valid;
  logic [CtxIdxW-1:0] pick_q;
  logic [CtxIdxW-1:0] pick;
  always_comb begin
    pick = pick_q;
    for (int c = 0; c < NumCtx; c++) cq_valid[c] = (cq_rd_q[c] != cq_wr_q[c]);
    for (int k = NumCtx; k >= 1; k--) begin
      logic [CtxIdxW-1:0] c;
      c = pick_q + CtxIdxW'(k);
      if (cq_valid[c]) pick = c;
    end
    drain_valid_o = cq_valid[pick];
    drain_slot_o  = cq_q[pick][cq_rd_q[pick][SdbW-1:0]];
    drain_ctx_o   = ctx_t'(pick);
    drain_moq_o   = moq_q[drain_slot_o];
    drain_uop_o   = uop_q[drain_slot_o];
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      committed_q <= '0;
      ctx_q <= '0;
      epoch_q <= '0;
      rob_q <= '0;
      moq_q <= '0;
      uop_q <= '0;
      rows_q <= '0;
    end else begin
      for (int s = 0; s < S; s++) begin
        for (int g = 0; g < NumLg; g++) begin
          if (xfer_hit[g][s]) rows_q[s][g][xfer_i[g].row] <= 1'b1;
        end
        for (int c = 0; c < NumCtx; c++) begin
          if (commit_hit[c][s]) committed_q[s] <= 1'b1;
        end
        if (flush_i.valid && valid_q[s] && !committed_q[s] && (ctx_q[s] == flush_i.ctx)) begin
          valid_q[s] <= 1'b0;
        end
      end
      if (drain_free_i) valid_q[drain_free_slot_i] <= 1'b0;
      if (take) begin
        valid_q[take_slot] <= 1'b1;
        committed_q[take_slot] <= 1'b0;
        ctx_q[take_slot] <= disp_uop_i.ctx;
        epoch_q[take_slot] <= disp_uop_i.epoch;
        rob_q[take_slot] <= disp_uop_i.rob;
        moq_q[take_slot] <= disp_uop_i.moq;
        uop_q[take_slot] <= disp_uop_i.uop_idx;
        rows_q[take_slot] <= '0;
      end
    end
  end

  // Commit order queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_q <= '0;
      cq_rd_q <= '0;
      cq_wr_q <= '0;
      pick_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (|commit_hit[c]) begin
          for (int s = 0; s < S; s++) begin
            if (commit_hit[c][s]) cq_q[c][cq_wr_q[c][SdbW-1:0]] <= sdb_idx_t'(s);
          end
          cq_wr_q[c] <= cq_wr_q[c] + 1'b1;
        end
      end
      if (drain_take_i) begin
        cq_rd_q[pick] <= cq_rd_q[pick] + 1'b1;
        pick_q <= pick;
      end
    end
  end

  // Data arrays, one per lane group
  for (genvar g = 0; g < NumLg; g++) begin : gen_ram
    logic wr_en;
    sdb_idx_t wr_slot;
    always_comb begin
      wr_en   = |xfer_hit[g];
      wr_slot = '0;
      for (int s = 0; s < S; s++) begin
        if (xfer_hit[g][s]) wr_slot = sdb_idx_t'(s);
      end
    end

    sph_lsq_ram #(
        .Depth(S * RowsPerReg),
        .Width(LgRowW)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i({wr_slot, xfer_i[g].row}),
        .wr_data_i(xfer_i[g].data),
        .rd_en_i  (rd_en_i[g]),
        .rd_addr_i({rd_slot_i, rd_row_i[g]}),
        .rd_data_o(rd_data_o[g])
    );
  end

  // Fields that the buffer does not read
  logic unused_fields;
  assign unused_fields = ^{flush_i, disp_uop_i};

endmodule
