// Write trackers and staging of one AXI port

module sph_lsq_wrport
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,

    // Bursts offered by the drains
    input  logic      [NumCtx-1:0] offer_valid_i,
    input  st_offer_t [NumCtx-1:0] offer_i,
    input  st_lines_t [NumCtx-1:0] lines_i,
    output logic      [NumCtx-1:0] grant_o,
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

  // Holds, worked out one cycle ahead
  logic [NumCtx-1:0] hold_q;
  logic [NumCtx-1:0] seen_q;

  // Address channel register
  logic aw_valid_q;
  axi_aw_t aw_q;
  logic aw_buf_q;

  // Staging buffers
  logic [1:0] buf_busy_q;
  logic [1:0] buf_full_q;
  logic [1:0] buf_aw_q;
  logic [1:0][1:0] buf_beats_m1_q;
  logic next_buf_q;
  logic copy_active_q;
  logic [1:0] copy_beat_q;
  logic [1:0] copy_beats_m1_q;
  logic copy_buf_q;
  logic w_ptr_q;
  logic [1:0] w_beat_q;
  logic w_data_q;
  logic [StageW-1:0] ram_rdata;

  // Find earlier writes of the same context that share a byte with its offer
  logic [NumCtx-1:0] hold_now;
  always_comb begin
    hold_now = '0;
    for (int t = 0; t < T; t++) begin
      chunk_t offer_chunk;
      chunk_words_t offer_words;
      offer_chunk = offer_i[trk_ctx_q[t]].addr[AddrW-1:ChunkLog];
      offer_words = offer_i[trk_ctx_q[t]].words;
      if (trk_valid_q[t] && (trk_addr_q[t][AddrW-1:ChunkLog] == offer_chunk)
          && |(trk_words_q[t] & offer_words)) begin
        hold_now[trk_ctx_q[t]] = 1'b1;
      end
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
  assign can_take = (!aw_valid_q || aw_ready_i) && !buf_busy_q[next_buf_q]
      && (!copy_active_q || copy_last);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic ready;
      ready = offer_valid_i[c] && seen_q[c] && !hold_q[c] && can_take;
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
  assign grant_o = arb_grant;

  // Address channel
  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_buf_q <= 1'b0;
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
        aw_buf_q <= next_buf_q;
      end
    end
  end

  // Data channel reads the staging array one beat ahead
  // The array gives its data for one cycle only, so a beat that W holds back is read again.
  // A beat may be read once the copy has written it, before the whole burst is in, and the
  // other buffer's first beat is read with the last beat of this one, so that W has no gap.
  logic w_next;
  logic w_switch;
  logic w_hold;
  logic w_last;
  logic w_fire;
  logic rd_en;
  logic [1:0] rd_beat;
  logic [2:0] rd_addr;
  logic [1:0][BurstLines-1:0] beat_in;

  // Mark the beats that the copy has written
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < BurstLines; k++) begin
        beat_in[i][k] = buf_full_q[i]
            || (copy_active_q && (copy_buf_q == 1'(i)) && (copy_beat_q > 2'(k)));
      end
    end
  end

  assign w_last = (w_beat_q == buf_beats_m1_q[w_ptr_q]);
  assign w_valid_o = w_data_q;
  assign w_fire = w_valid_o && w_ready_i;
  assign rd_beat = (w_data_q && !w_hold) ? w_beat_q + 1'b1 : w_beat_q;
  assign w_next = buf_aw_q[w_ptr_q] && beat_in[w_ptr_q][rd_beat]
      && (!w_data_q || (w_fire && !w_last));
  assign w_switch = w_fire && w_last && buf_aw_q[!w_ptr_q] && beat_in[!w_ptr_q][0];
  assign w_hold = w_valid_o && !w_ready_i;
  assign rd_en = w_next || w_switch || w_hold;
  assign rd_addr = w_switch ? {!w_ptr_q, 2'd0} : {w_ptr_q, rd_beat};

  always_comb begin
    w_o.data = ram_rdata[AxiDataW-1:0];
    w_o.strb = ram_rdata[AxiDataW+:AxiStrbW];
    w_o.last = w_last;
  end

  // Hold the granted burst, so that its drain can offer the next one at once
  st_lines_t copy_lines_q;
  st_line_t  copy_line;

  always_ff @(posedge clk_i) begin
    if (take) copy_lines_q <= lines_i[take_ctx];
  end

  assign copy_line = copy_lines_q[copy_beat_q];

  sph_ram_1r1w #(
      .Depth(2 * BurstLines),
      .Width(StageW)
  ) u_stage_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(ram_rdata),
      .wr_en_i  (copy_active_q),
      .wr_addr_i({copy_buf_q, copy_beat_q}),
      .wr_data_i({copy_line.strb, copy_line.data})
  );

  // Copy the granted burst into its staging buffer
  assign taken_o = arb_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_busy_q <= '0;
      buf_full_q <= '0;
      buf_aw_q <= '0;
      buf_beats_m1_q <= '0;
      next_buf_q <= 1'b0;
      copy_active_q <= 1'b0;
      copy_beat_q <= '0;
      copy_beats_m1_q <= '0;
      copy_buf_q <= 1'b0;
      w_ptr_q <= 1'b0;
      w_beat_q <= '0;
      w_data_q <= 1'b0;
    end else begin
      if (copy_active_q) begin
        copy_beat_q <= copy_beat_q + 1'b1;
        if (copy_last) begin
          buf_full_q[copy_buf_q] <= 1'b1;
          copy_active_q <= 1'b0;
        end
      end
      if (take) begin
        buf_busy_q[next_buf_q] <= 1'b1;
        buf_beats_m1_q[next_buf_q] <= take_offer.beats_m1;
        next_buf_q <= !next_buf_q;
        copy_active_q <= 1'b1;
        copy_beat_q <= '0;
        copy_beats_m1_q <= take_offer.beats_m1;
        copy_buf_q <= next_buf_q;
      end
      if (aw_valid_q && aw_ready_i) buf_aw_q[aw_buf_q] <= 1'b1;
      if (w_next || w_switch) w_data_q <= 1'b1;
      else if (w_fire) w_data_q <= 1'b0;
      if (w_fire) begin
        if (w_last) begin
          w_beat_q <= '0;
          buf_busy_q[w_ptr_q] <= 1'b0;
          buf_full_q[w_ptr_q] <= 1'b0;
          buf_aw_q[w_ptr_q] <= 1'b0;
          w_ptr_q <= !w_ptr_q;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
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
      hold_q <= '0;
      seen_q <= '0;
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
      hold_q <= hold_now;
      seen_q <= offer_valid_i & ~arb_grant;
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
