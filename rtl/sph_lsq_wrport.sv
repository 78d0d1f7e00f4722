// Write trackers and staging of one AXI port

module sph_lsq_wrport
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,

    // Bursts offered by the drains, the head and the one behind it
    input  logic      [NumCtx-1:0] offer_valid_i,
    input  st_offer_t [NumCtx-1:0] offer_i,
    input  st_lines_t [NumCtx-1:0] lines_i,
    input  logic      [NumCtx-1:0] next_valid_i,
    input  st_offer_t [NumCtx-1:0] next_offer_i,
    output logic      [NumCtx-1:0] taken_o,

    // AXI4 write
    output logic    aw_valid_o,
    output axi_aw_t aw_o,
    input  logic    aw_ready_i,
    output logic    w_valid_o,
    output axi_w_t  w_o,
    input  logic    w_ready_i,
    input  logic    b_valid_i,
    input  axi_b_t  b_i,
    output logic    b_ready_o,

    // Responses
    output st_done_t   done_o,
    output store_err_t err_o
);

  localparam int T = NumWrTrk;
  localparam int ChunkLog = $clog2(InterleaveBytes);
  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int StageW = AxiDataW + AxiStrbW;
  localparam int StageBeats = 2 * BurstLines;
  localparam int StageIdxW = $clog2(StageBeats);
  localparam int StageCntW = $clog2(StageBeats + 1);

  typedef logic [StageIdxW-1:0] stage_idx_t;

  // Burst of an offer shares a word with a tracker or another burst
  function automatic logic overlap(input chunk_t chunk_a, input chunk_words_t words_a,
                                   input chunk_t chunk_b, input chunk_words_t words_b);
    return (chunk_a == chunk_b) && |(words_a & words_b);
  endfunction

  // Trackers
  wr_trk_t [T-1:0] free_q;
  logic [AwIdW-1:0] free_rd_q;
  logic [AwIdW-1:0] free_wr_q;
  logic [WrTrkCntW-1:0] free_count_q;
  logic [NumCtx-1:0][WrTrkCntW-1:0] held_q;
  logic [T-1:0] trk_valid_q;
  ctx_t [T-1:0] trk_ctx_q;
  moq_idx_t [T-1:0] trk_moq_q;
  addr_t [T-1:0] trk_addr_q;
  chunk_words_t [T-1:0] trk_words_q;

  // Holds, worked out one cycle ahead for the head and the next burst
  logic [NumCtx-1:0] hold_head_q;
  logic [NumCtx-1:0] hold_next_q;
  logic [NumCtx-1:0] hold_self_q;
  logic [NumCtx-1:0] seen_head_q;
  logic [NumCtx-1:0] seen_next_q;
  logic [NumCtx-1:0] granted_q;

  // Address channel register
  logic aw_valid_q;
  axi_aw_t aw_q;
  stage_idx_t aw_slot_q;
  logic [1:0] aw_beats_m1_q;

  // Staging ring
  logic [StageCntW-1:0] stage_free_q;
  stage_idx_t stage_tail_q;
  logic [StageBeats-1:0] beat_written_q;
  logic [StageBeats-1:0] beat_aw_q;
  logic [StageBeats-1:0] beat_last_q;
  logic copy_active_q;
  logic [1:0] copy_beat_q;
  logic [1:0] copy_beats_m1_q;
  stage_idx_t copy_slot_q;
  stage_idx_t w_head_q;
  logic w_data_q;
  logic [StageW-1:0] ram_rdata;

  // Find earlier writes of the same context that share a word with its offers
  logic [NumCtx-1:0] hold_head_now;
  logic [NumCtx-1:0] hold_next_now;
  always_comb begin
    hold_head_now = '0;
    hold_next_now = '0;
    for (int t = 0; t < T; t++) begin
      if (trk_valid_q[t] && overlap(
              trk_addr_q[t][AddrW-1:ChunkLog],
              trk_words_q[t],
              offer_i[trk_ctx_q[t]].addr[AddrW-1:ChunkLog],
              offer_i[trk_ctx_q[t]].words
          )) begin
        hold_head_now[trk_ctx_q[t]] = 1'b1;
      end
      if (trk_valid_q[t] && overlap(
              trk_addr_q[t][AddrW-1:ChunkLog],
              trk_words_q[t],
              next_offer_i[trk_ctx_q[t]].addr[AddrW-1:ChunkLog],
              next_offer_i[trk_ctx_q[t]].words
          )) begin
        hold_next_now[trk_ctx_q[t]] = 1'b1;
      end
    end
  end

  // Use the next burst's hold once the head has gone
  // The head granted last cycle has no tracker in the check yet, so the next burst is also
  // held when it shares a word with it.
  logic [NumCtx-1:0] hold;
  logic [NumCtx-1:0] seen;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      hold[c] = granted_q[c] ? (hold_next_q[c] || hold_self_q[c]) : hold_head_q[c];
      seen[c] = granted_q[c] ? seen_next_q[c] : seen_head_q[c];
    end
  end

  // Check each context's tracker share
  logic [NumCtx-1:0] fit;
  always_comb begin
    logic [WrTrkCntW+2:0] unused_total;
    logic [NumCtx-1:0][WrTrkCntW+2:0] unused;
    unused_total = '0;
    for (int c = 0; c < NumCtx; c++) begin
      unused[c] = '0;
      if (cfg_i[c].enable && ((WrTrkCntW + 3)'(cfg_i[c].wrtrk_min) > (WrTrkCntW + 3)'(held_q[c]))) begin
        unused[c] = (WrTrkCntW + 3)'(cfg_i[c].wrtrk_min) - (WrTrkCntW + 3)'(held_q[c]);
      end
      unused_total = unused_total + unused[c];
    end
    for (int c = 0; c < NumCtx; c++) begin
      logic [WrTrkCntW+2:0] limit;
      limit = (WrTrkCntW + 3)'(cfg_i[c].wrtrk_min) + (WrTrkCntW + 3)'(cfg_i[c].wrtrk_cap);
      fit[c] = ((WrTrkCntW + 3)'(free_count_q) >= unused_total - unused[c] + 1'b1)
          && ((WrTrkCntW + 3)'(held_q[c]) + 1'b1 <= limit);
    end
  end

  // Pick a context by weighted deficit, cost in beats
  logic copy_last;
  logic can_take;
  logic [NumCtx-1:0] arb_req;
  logic [NumCtx-1:0] arb_wait;
  logic [NumCtx-1:0][2:0] arb_cost;
  weight_t [NumCtx-1:0] arb_weight;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0] arb_grant;
  logic arb_valid;
  logic [CtxIdxW-1:0] arb_idx;

  assign copy_last = copy_active_q && (copy_beat_q == copy_beats_m1_q);
  assign can_take  = (!aw_valid_q || aw_ready_i) && (!copy_active_q || copy_last);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic ready;
      ready = offer_valid_i[c] && seen[c] && !hold[c] && can_take
          && (stage_free_q > StageCntW'(offer_i[c].beats_m1));
      arb_req[c] = ready && fit[c];
      arb_wait[c] = ready && !fit[c];
      arb_cost[c] = 3'(offer_i[c].beats_m1) + 3'd1;
      arb_weight[c] = cfg_i[c].weight;
      arb_burst[c] = cfg_i[c].burst_credit;
    end
  end

  logic [NumCtx-1:0][CreditW+1:0] arb_credit;

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (3),
      .CreditW(CreditW)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (arb_req),
      .wait_i       (arb_wait),
      .cost_i       (arb_cost),
      .weight_i     (arb_weight),
      .burst_i      (arb_burst),
      .grant_o      (arb_grant),
      .grant_valid_o(arb_valid),
      .grant_idx_o  (arb_idx),
      .credit_o     (arb_credit),
      .advance_i    (1'b1)
  );

  // Deficit credits stay inside the arbiter
  logic unused_credit;
  assign unused_credit = ^arb_credit;

  logic take;
  ctx_t take_ctx;
  wr_trk_t take_trk;
  st_offer_t take_offer;
  assign take = arb_valid;
  assign take_ctx = ctx_t'(arb_idx);
  assign take_trk = free_q[free_rd_q];
  assign take_offer = offer_i[take_ctx];

  // Address channel
  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_slot_q <= '0;
      aw_beats_m1_q <= '0;
    end else begin
      if (aw_valid_q && aw_ready_i) aw_valid_q <= 1'b0;
      if (take) begin
        aw_valid_q <= 1'b1;
        aw_q <= '0;
        aw_q.id <= take_trk;
        aw_q.addr <= take_offer.addr;
        aw_q.len <= 8'(take_offer.beats_m1);
        aw_q.size <= 3'd6;
        aw_q.burst <= AxiBurstIncr;
        aw_q.cache <= 4'b0011;
        aw_q.prot <= 3'b010;
        aw_slot_q <= stage_tail_q;
        aw_beats_m1_q <= take_offer.beats_m1;
      end
    end
  end

  // Data channel reads the staging ring one beat ahead
  // The RAM gives its data for one cycle only, so a beat that W holds back is read again. A
  // beat may be read once it has been copied and its burst's AW has gone out.
  logic w_fire;
  logic w_hold;
  logic w_read;
  stage_idx_t w_cand;
  logic rd_en;
  stage_idx_t rd_addr;

  assign w_valid_o = w_data_q;
  assign w_fire = w_valid_o && w_ready_i;
  assign w_hold = w_valid_o && !w_ready_i;
  assign w_cand = w_fire ? w_head_q + 1'b1 : w_head_q;
  assign w_read = (!w_data_q || w_fire) && beat_written_q[w_cand] && beat_aw_q[w_cand];
  assign rd_en = w_read || w_hold;
  assign rd_addr = w_hold ? w_head_q : w_cand;

  always_comb begin
    w_o.data = ram_rdata[AxiDataW-1:0];
    w_o.strb = ram_rdata[AxiDataW+:AxiStrbW];
    w_o.last = beat_last_q[w_head_q];
  end

  // Hold the granted burst, so that its drain can offer the next one at once
  st_lines_t copy_lines_q;
  st_line_t  copy_line;

  always_ff @(posedge clk_i) begin
    if (take) copy_lines_q <= lines_i[take_ctx];
  end

  assign copy_line = copy_lines_q[copy_beat_q];

  sph_ram_1r1w #(
      .Depth      (StageBeats),
      .Width      (StageW),
      .CompareLate(1'b1)
  ) u_stage_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(ram_rdata),
      .wr_en_i  (copy_active_q),
      .wr_addr_i(copy_slot_q + stage_idx_t'(copy_beat_q)),
      .wr_data_i({copy_line.strb, copy_line.data})
  );

  // Copy the granted burst into the ring, one beat a cycle
  assign taken_o = arb_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_free_q <= StageCntW'(StageBeats);
      stage_tail_q <= '0;
      beat_written_q <= '0;
      beat_aw_q <= '0;
      beat_last_q <= '0;
      copy_active_q <= 1'b0;
      copy_beat_q <= '0;
      copy_beats_m1_q <= '0;
      copy_slot_q <= '0;
      w_head_q <= '0;
      w_data_q <= 1'b0;
    end else begin
      logic [StageCntW-1:0] free;
      free = stage_free_q;
      if (copy_active_q) begin
        beat_written_q[copy_slot_q+stage_idx_t'(copy_beat_q)] <= 1'b1;
        copy_beat_q <= copy_beat_q + 1'b1;
        if (copy_last) copy_active_q <= 1'b0;
      end
      if (take) begin
        free = free - StageCntW'(take_offer.beats_m1) - 1'b1;
        stage_tail_q <= stage_tail_q + stage_idx_t'(take_offer.beats_m1) + 1'b1;
        beat_last_q[stage_tail_q+stage_idx_t'(take_offer.beats_m1)] <= 1'b1;
        copy_active_q <= 1'b1;
        copy_beat_q <= '0;
        copy_beats_m1_q <= take_offer.beats_m1;
        copy_slot_q <= stage_tail_q;
      end
      if (aw_valid_q && aw_ready_i) begin
        for (int k = 0; k < BurstLines; k++) begin
          if (k <= int'(aw_beats_m1_q)) beat_aw_q[aw_slot_q+stage_idx_t'(k)] <= 1'b1;
        end
      end
      if (w_read) w_data_q <= 1'b1;
      else if (w_fire) w_data_q <= 1'b0;
      if (w_fire) begin
        free = free + 1'b1;
        w_head_q <= w_head_q + 1'b1;
        beat_written_q[w_head_q] <= 1'b0;
        beat_aw_q[w_head_q] <= 1'b0;
        beat_last_q[w_head_q] <= 1'b0;
      end
      stage_free_q <= free;
    end
  end

  // Responses
  assign b_ready_o = rst_ni;
  always_comb begin
    done_o = '0;
    done_o.valid = b_valid_i && b_ready_o;
    done_o.ctx = trk_ctx_q[b_i.id];
    done_o.moq = trk_moq_q[b_i.id];
    err_o = '0;
    err_o.valid = done_o.valid && b_i.resp[1];
    err_o.ctx = trk_ctx_q[b_i.id];
    err_o.addr = trk_addr_q[b_i.id];
  end

  // Holds and tracker state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_head_q <= '0;
      hold_next_q <= '0;
      hold_self_q <= '0;
      seen_head_q <= '0;
      seen_next_q <= '0;
      granted_q   <= '0;
      for (int t = 0; t < T; t++) free_q[t] <= wr_trk_t'(t);
      free_rd_q <= '0;
      free_wr_q <= '0;
      free_count_q <= WrTrkCntW'(T);
      held_q <= '0;
      trk_valid_q <= '0;
      trk_ctx_q <= '0;
      trk_moq_q <= '0;
      trk_addr_q <= '0;
      trk_words_q <= '0;
    end else begin
      logic [WrTrkCntW-1:0] count;
      hold_head_q <= hold_head_now;
      hold_next_q <= hold_next_now;
      seen_head_q <= offer_valid_i & ~arb_grant;
      seen_next_q <= next_valid_i;
      granted_q   <= arb_grant;
      for (int c = 0; c < NumCtx; c++) begin
        hold_self_q[c] <= overlap(
            offer_i[c].addr[AddrW-1:ChunkLog],
            offer_i[c].words,
            next_offer_i[c].addr[AddrW-1:ChunkLog],
            next_offer_i[c].words
        );
      end
      count = free_count_q;
      if (take) begin
        free_rd_q <= free_rd_q + 1'b1;
        count = count - 1'b1;
        trk_valid_q[take_trk] <= 1'b1;
        trk_ctx_q[take_trk]   <= take_ctx;
        trk_moq_q[take_trk]   <= take_offer.moq;
        trk_addr_q[take_trk]  <= take_offer.addr;
        trk_words_q[take_trk] <= take_offer.words;
      end
      if (done_o.valid) begin
        free_q[free_wr_q] <= b_i.id;
        free_wr_q <= free_wr_q + 1'b1;
        count = count + 1'b1;
        trk_valid_q[b_i.id] <= 1'b0;
      end
      free_count_q <= count;
      for (int c = 0; c < NumCtx; c++) begin
        logic [WrTrkCntW-1:0] held;
        held = held_q[c];
        if (take && take_ctx == ctx_t'(c)) held = held + 1'b1;
        if (done_o.valid && done_o.ctx == ctx_t'(c)) held = held - 1'b1;
        held_q[c] <= held;
      end
    end
  end

endmodule
