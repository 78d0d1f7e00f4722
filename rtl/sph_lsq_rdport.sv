// Read trackers and return path of one AXI port

module sph_lsq_rdport
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,
    input epoch_t   [NumCtx-1:0] epoch_i,
    input logic     [NumCtx-1:0] flush_i,

    // Requests per context
    input  logic    [NumCtx-1:0][MoqEntries-1:0][UopsPerInsn-1:0] disp_i,
    input  logic    [NumCtx-1:0] req_valid_i,
    input  rd_req_t [NumCtx-1:0] req_i,
    output logic    [NumCtx-1:0] req_ready_o,
    output logic    [NumCtx-1:0] stall_o,
    output logic    [NumCtx-1:0] busy_o,

    // AXI4 read
    output logic    ar_valid_o,
    output axi_ar_t ar_o,
    input  logic    ar_ready_i,
    input  logic    r_valid_i,
    input  axi_r_t  r_i,
    output logic    r_ready_o,

    // Load state of each context
    output moq_idx_t      [NumCtx-1:0] look_moq_o,
    output uop_idx_t      [NumCtx-1:0] look_uop_o,
    input  rd_info_t      [NumCtx-1:0] look_info_i,
    output rd_line_done_t [NumCtx-1:0] line_done_o,

    // Row slices
    output vrf_wr_t [NumLg-1:0] wr_o,
    input  logic    [NumLg-1:0] wr_ready_i
);

  localparam int T = NumRdTrk;
  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int LineSlots = 3;

  typedef struct packed {
    group_mask_t second_members;
    group_mask_t members;
    word_map_t   words;
  } line_map_t;

  // Request queues
  rd_req_t [NumCtx-1:0][ReqFifoDepth-1:0] rq_q;
  logic [NumCtx-1:0][$clog2(ReqFifoDepth+1)-1:0] rq_count_q;
  logic [NumCtx-1:0] rq_rd_q;
  logic [NumCtx-1:0] rq_wr_q;
  rd_req_t [NumCtx-1:0] rq_head;
  logic [NumCtx-1:0] rq_pop;

  // Trackers
  rd_trk_t [T-1:0] free_q;
  logic [ArIdW-1:0] free_rd_q;
  logic [ArIdW-1:0] free_wr_q;
  logic [RdTrkCntW-1:0] free_count_q;
  logic [NumCtx-1:0][RdTrkCntW-1:0] held_q;
  epoch_t [T-1:0] trk_epoch_q;
  moq_idx_t [T-1:0] trk_moq_q;
  uop_idx_t [T-1:0] trk_uop_q;
  row_t [T-1:0] trk_row_q;
  ofs_t [T-1:0] trk_ofs_q;
  logic [T-1:0] trk_mapped_q;
  vl_t [T-1:0] trk_elem_q;
  group_idx_t [T-1:0] trk_count_m1_q;
  ctx_t [T-1:0] trk_ctx_q;
  logic [T-1:0] trk_live_q;
  logic [T-1:0] trk_drop_q;
  logic [T-1:0] trk_ret_q;
  logic [T-1:0] trk_err_q;
  rd_trk_t [T-1:0][3:0] id_map_q;
  logic [T-1:0][1:0] trk_beat_q;

  // Address channel
  logic ar_valid_q;
  axi_ar_t ar_q;

  // Registered R beat
  logic r_valid_q;
  axi_r_t r_q;

  // Line pipeline
  logic fetch_valid_q;
  logic fetch_second_q;
  rd_line_meta_t fetch_meta_q;
  rd_line_meta_t [LineSlots-1:0] line_meta_q;
  logic [LineSlots-1:0][LineW-1:0] line_data_q;
  logic [LineSlots-1:0] line_valid_q;
  logic [1:0] line_rd_q;

  // Read the slots through a copy padded with empty slots to the pointer's range
  localparam int PadSlots = 1 << $bits(line_rd_q);
  rd_line_meta_t [PadSlots-1:0] line_meta_pad;
  logic [PadSlots-1:0][LineW-1:0] line_data_pad;
  logic [PadSlots-1:0] line_valid_pad;
  assign line_meta_pad  = (PadSlots * $bits(rd_line_meta_t))'(line_meta_q);
  assign line_data_pad  = (PadSlots * LineW)'(line_data_q);
  assign line_valid_pad = PadSlots'(line_valid_q);
  logic [1:0] line_wr_q;
  logic started_q;
  row_t row_q;
  logic [NumLg-1:0] acc_q;
  logic [LineW-1:0] ram_rdata;
  line_map_t map_rdata;
  line_map_t map_wdata;
  rd_trk_t r_trk;

  // Rotate a line up by whole bytes, so that the words of a mask load line up with the register
  function automatic logic [LineW-1:0] rotate_bytes(input logic [LineW-1:0] line,
                                                    input logic [1:0] rot);
    logic [LineW-1:0] rotated;
    for (int b = 0; b < LineBytes; b++) begin
      logic [$clog2(LineBytes)-1:0] source;
      source = $clog2(LineBytes)'(b - int'(rot));
      rotated[8*b+:8] = line[8*source+:8];
    end
    return rotated;
  endfunction

  // Queue requests per context
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      req_ready_o[c] = rst_ni && (int'(rq_count_q[c]) < ReqFifoDepth);
      rq_head[c] = rq_q[c][rq_rd_q[c]];
    end
  end

  // Check tracker shares
  logic [NumCtx-1:0] rq_valid;
  logic [NumCtx-1:0] rq_stale;
  logic [NumCtx-1:0] rq_fit;
  logic [NumCtx-1:0] rq_pool;
  logic [NumCtx-1:0] rq_own;
  logic [NumCtx-1:0] rq_inside;
  logic [NumCtx-1:0] rq_early;

  // Look up dispatch at the queue head, since a request queued early may be dispatched by now
  always_comb begin
    for (int c = 0; c < NumCtx; c++) rq_early[c] = !disp_i[c][rq_head[c].moq][rq_head[c].uop];
  end

  logic [NumCtx-1:0][2:0] rq_cost;
  logic [NumCtx-1:0][WeightW-1:0] arb_weight;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  always_comb begin
    logic [NumCtx-1:0][RdTrkCntW:0] unused_min;
    logic [RdTrkCntW+2:0] unused_total;
    unused_total = '0;
    for (int c = 0; c < NumCtx; c++) begin
      unused_min[c] = '0;
      if (cfg_i[c].enable && ({1'b0, RdTrkCntW'(cfg_i[c].rdtrk_min)} > {1'b0, held_q[c]})) begin
        unused_min[c] = {1'b0, RdTrkCntW'(cfg_i[c].rdtrk_min)} - {1'b0, held_q[c]};
      end
      unused_total = unused_total + (RdTrkCntW + 3)'(unused_min[c]);
    end
    for (int c = 0; c < NumCtx; c++) begin
      logic [RdTrkCntW+2:0] others;
      logic [RdTrkCntW+2:0] reserve;
      logic [RdTrkCntW+2:0] limit;
      rq_valid[c] = (rq_count_q[c] != '0);
      rq_stale[c] = rq_valid[c] && (rq_head[c].epoch != epoch_i[c]);
      rq_cost[c] = {1'b0, rq_head[c].beats_m1} + 3'd1;
      others = unused_total - (RdTrkCntW + 3)'(unused_min[c]);
      reserve = rq_early[c] ? (RdTrkCntW + 3)'(8) : '0;
      limit = (RdTrkCntW + 3)'(cfg_i[c].rdtrk_min) + (RdTrkCntW + 3)'(cfg_i[c].rdtrk_cap);
      rq_pool[c] = (RdTrkCntW + 3)'(free_count_q) >= others + reserve + (RdTrkCntW + 3)'(rq_cost[c]);
      rq_own[c] = (RdTrkCntW + 3)'(held_q[c]) + (RdTrkCntW + 3)'(rq_cost[c]) + reserve <= limit;
      rq_fit[c] = rq_pool[c] && rq_own[c];
      rq_inside[c] = (RdTrkCntW + 3)'(held_q[c]) + (RdTrkCntW + 3)'(rq_cost[c]) + reserve <=
          (RdTrkCntW + 3)'(cfg_i[c].rdtrk_min);
      arb_weight[c] = (cfg_i[c].weight == '0) ? WeightW'(1) : cfg_i[c].weight;
      arb_burst[c] = cfg_i[c].burst_credit;
    end
  end

  // Choose a context for the next AR
  logic [NumCtx-1:0] ar_req;
  logic [NumCtx-1:0] ar_wait;
  logic [NumCtx-1:0] ar_grant;
  logic ar_grant_valid;
  logic [CtxIdxW-1:0] ar_grant_idx;
  logic ar_load;
  logic ar_take;
  rd_req_t ar_req_sel;

  assign ar_load = !ar_valid_q || ar_ready_i;

  // Claim the shared trackers for a burst that waits only for room in the pool
  // Without the claim, single-beat gathers took every tracker freed, one at a time, and a
  // waiting burst of a context with more credit never found four free together.
  logic [NumCtx-1:0] claim;
  logic [NumCtx-1:0] claim_q;
  logic [NumCtx-1:0] outranked;
  logic [NumCtx-1:0][CreditW+1:0] ar_arb_credit;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      claim[c] = rq_valid[c] && !rq_stale[c] && !rq_pool[c] && rq_own[c] && !rq_inside[c];
      outranked[c] = 1'b0;
      for (int w = 0; w < NumCtx; w++) begin
        if ((w != c) && claim_q[w] && (ar_arb_credit[w] > ar_arb_credit[c]) && !rq_inside[c]) begin
          outranked[c] = 1'b1;
        end
      end
      ar_req[c]  = rq_valid[c] && !rq_stale[c] && rq_fit[c] && !outranked[c];
      ar_wait[c] = rq_valid[c] && !rq_stale[c] && !ar_req[c];
    end
  end

  logic [NumCtx-1:0][CreditW+1:0] xb_arb_credit;

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (3),
      .CreditW(CreditW)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .wait_i       (ar_wait),
      .cost_i       (rq_cost),
      .weight_i     (arb_weight),
      .burst_i      (arb_burst),
      .credit_o     (ar_arb_credit),
      .grant_o      (ar_grant),
      .grant_valid_o(ar_grant_valid),
      .grant_idx_o  (ar_grant_idx),
      .advance_i    (ar_load)
  );

  assign ar_take = ar_grant_valid && ar_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      claim_q <= claim & ~(ar_take ? ar_grant : '0) & ~flush_i;
    end
  end

  assign ar_req_sel = rq_head[ar_grant_idx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rq_pop[c]  = rq_stale[c] || (ar_take && ar_grant[c]);
      stall_o[c] = ar_wait[c] || (ar_req[c] && !(ar_take && ar_grant[c]));
    end
  end

  // Pick the trackers of the burst
  rd_trk_t [3:0] new_trk;
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      new_trk[i] = free_q[free_rd_q+ArIdW'(i)];
    end
  end

  // Choose a returned line for the crossbar
  rd_trk_t [NumCtx-1:0] cur_trk;
  logic [NumCtx-1:0] cur_valid;
  logic [NumCtx-1:0] cur_stale;
  logic [NumCtx-1:0] xb_req;
  logic [NumCtx-1:0] xb_grant;
  logic xb_grant_valid;
  logic [CtxIdxW-1:0] xb_grant_idx;
  logic [NumCtx-1:0][2:0] xb_cost;
  logic xb_take;
  logic xb_credit;
  logic line_pop;
  logic [1:0] line_count;
  rd_trk_t pick_trk;
  logic free_push;

  // Head of every delivery order, looked up one cycle ahead
  logic [NumCtx-1:0] cand_valid;
  rd_trk_t [NumCtx-1:0] cand_trk;
  rd_trk_t [NumCtx-1:0] cand_id;
  logic [NumCtx-1:0][1:0] cand_beat;
  moq_idx_t [NumCtx-1:0] cand_moq;
  uop_idx_t [NumCtx-1:0] cand_uop;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      cur_trk[c] = cand_trk[c];
      cur_valid[c] = cand_valid[c] && trk_ret_q[cand_trk[c]];
      cur_stale[c] = trk_drop_q[cand_trk[c]];
      look_moq_o[c] = cand_moq[c];
      look_uop_o[c] = cand_uop[c];
    end
  end

  // Request lines whose micro-op has been dispatched, and dropped lines at once
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      xb_req[c]  = cur_valid[c] && (cur_stale[c] || (look_info_i[c].disp && xb_credit));
      xb_cost[c] = 3'd1;
    end
  end

  // Count a slot free only once its line has left
  // The third slot keeps one line a cycle going without the late row step in this decision.
  assign line_count = 2'(line_valid_q[0]) + 2'(line_valid_q[1]) + 2'(line_valid_q[2]);
  assign xb_credit  = (3'(line_count) + 3'(fetch_valid_q)) < 3'(LineSlots);

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (3),
      .CreditW(CreditW)
  ) u_xb_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (xb_req),
      .wait_i       ('0),
      .cost_i       (xb_cost),
      .weight_i     (arb_weight),
      .burst_i      (arb_burst),
      .credit_o     (xb_arb_credit),
      .grant_o      (xb_grant),
      .grant_valid_o(xb_grant_valid),
      .grant_idx_o  (xb_grant_idx),
      .advance_i    (1'b1)
  );

  assign xb_take   = xb_grant_valid;
  assign pick_trk  = cur_trk[xb_grant_idx];
  assign free_push = xb_take;

  // Describe the picked line
  rd_line_meta_t pick_meta;
  rd_info_t pick_info;
  always_comb begin
    pick_info = look_info_i[xb_grant_idx];
    pick_meta.ctx = ctx_t'(xb_grant_idx);
    pick_meta.epoch = trk_epoch_q[pick_trk];
    pick_meta.moq = trk_moq_q[pick_trk];
    pick_meta.uop = trk_uop_q[pick_trk];
    pick_meta.row = trk_row_q[pick_trk];
    pick_meta.vd = pick_info.vd;
    pick_meta.eew64 = pick_info.eew64;
    pick_meta.ofs = trk_ofs_q[pick_trk];
    pick_meta.err = trk_err_q[pick_trk];
    pick_meta.dropped = trk_drop_q[pick_trk];
    pick_meta.mapped = trk_mapped_q[pick_trk];
    pick_meta.bytes = pick_info.bytes;
    pick_meta.rot = pick_info.bytes ? pick_info.rot : '0;
    pick_meta.members = '0;
    pick_meta.words = '0;
    if (trk_mapped_q[pick_trk]) begin
      pick_meta.elem_lo = trk_elem_q[pick_trk];
      pick_meta.elem_hi = trk_elem_q[pick_trk] + vl_t'(trk_count_m1_q[pick_trk]) + 1'b1;
    end else begin
      pick_meta.elem_lo = pick_info.elem_lo;
      pick_meta.elem_hi = pick_info.elem_hi;
    end
  end

  // Line buffers
  sph_ram_1r1w #(
      .Depth      (T),
      .Width      (LineW),
      .CompareLate(1'b1)
  ) u_line_ram (
      .clk_i    (clk_i),
      .rd_en_i  (xb_take && !cur_stale[xb_grant_idx]),
      .rd_addr_i(pick_trk),
      .rd_data_o(ram_rdata),
      .wr_en_i  (r_valid_q && !trk_drop_q[r_trk]),
      .wr_addr_i(r_trk),
      .wr_data_i(r_q.data)
  );

  // Elements and words served by a mapped line
  // Keep one entry per burst under its ID, so that both lines of a mapped pair find it
  assign map_wdata = '{
          second_members: ar_req_sel.second_members,
          members: ar_req_sel.members,
          words: ar_req_sel.words
      };

  sph_ram_1r1w #(
      .Depth      (T),
      .Width      ($bits(line_map_t)),
      .CompareLate(1'b1)
  ) u_map_ram (
      .clk_i    (clk_i),
      .rd_en_i  (xb_take && !cur_stale[xb_grant_idx]),
      .rd_addr_i(cand_id[xb_grant_idx]),
      .rd_data_o(map_rdata),
      .wr_en_i  (ar_take && ar_req_sel.mapped),
      .wr_addr_i(new_trk[ar_req_sel.beats_m1]),
      .wr_data_i(map_wdata)
  );

  // Map a returning beat to its tracker
  // The burst's ID is its last tracker, which is freed only after the last beat has returned
  // and been delivered, so neither the ID nor its beat map is reused while the burst is live.
  // Register each R beat as it arrives
  // The tracker lookup by ID and the line RAM's write enable then start at a register instead
  // of the port's input delay. R is never stalled, so the stage needs no ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) r_valid_q <= 1'b0;
    else r_valid_q <= r_valid_i && r_ready_o;
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) r_q <= r_i;
  end

  assign r_trk = id_map_q[r_q.id][trk_beat_q[r_q.id]];
  assign r_ready_o = rst_ni;

  // Step through the rows of the head line
  rd_line_meta_t head_meta;
  logic [LineW-1:0] head_data;
  row_t row_last;
  row_t row_cur;
  logic [NumLg-1:0] step_need;
  logic step_done;
  logic line_done;
  vl_t first_elem;

  assign head_meta = line_meta_pad[line_rd_q];

  // Drop the writes of a flushed line
  // Its rows still step through so that the line is freed, but nothing of an old epoch reaches
  // the VRF after the flush cycle. A line whose tracker was dropped is neither written nor
  // reported, whatever its epoch, because the epoch can wrap while the read is on AXI.
  logic head_live;
  assign head_live = !head_meta.dropped && (head_meta.epoch == epoch_i[head_meta.ctx])
      && !flush_i[head_meta.ctx];
  assign head_data = line_data_pad[line_rd_q];

  sph_lsq_rdrow u_row (
      .valid_i     (line_valid_pad[line_rd_q]),
      .live_i      (head_live),
      .meta_i      (head_meta),
      .data_i      (head_data),
      .started_i   (started_q),
      .row_i       (row_q),
      .acc_i       (acc_q),
      .row_last_o  (row_last),
      .row_cur_o   (row_cur),
      .first_elem_o(first_elem),
      .need_o      (step_need),
      .wr_o        (wr_o)
  );

  assign step_done = line_valid_pad[line_rd_q] && ((step_need & ~wr_ready_i) == '0);
  assign line_done = step_done && (row_cur == row_last || head_meta.err);
  assign line_pop  = line_done;

  // Report lines written or cut
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      line_done_o[c] = '0;
      line_done_o[c].valid = line_done && !head_meta.dropped && (head_meta.ctx == ctx_t'(c));
      line_done_o[c].epoch = head_meta.epoch;
      line_done_o[c].moq = head_meta.moq;
      line_done_o[c].uop = head_meta.uop;
      line_done_o[c].row = head_meta.row;
      line_done_o[c].err = head_meta.err;
      line_done_o[c].err_elem = first_elem;
    end
  end

  // AXI read address
  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= ar_take;
      if (ar_take) begin
        ar_q.id <= new_trk[ar_req_sel.beats_m1];
        ar_q.addr <= ar_req_sel.addr;
        ar_q.len <= 8'(ar_req_sel.beats_m1);
        ar_q.size <= 3'd6;
        ar_q.burst <= AxiBurstIncr;
        ar_q.cache <= 4'b0011;
        ar_q.prot <= 3'b010;
      end
    end
  end

  // Request queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_q <= '0;
      rq_count_q <= '0;
      rq_rd_q <= '0;
      rq_wr_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic push;
        push = req_valid_i[c] && req_ready_o[c];
        if (push) begin
          rq_q[c][rq_wr_q[c]] <= req_i[c];
          rq_wr_q[c] <= !rq_wr_q[c];
        end
        if (rq_pop[c]) rq_rd_q[c] <= !rq_rd_q[c];
        rq_count_q[c] <= rq_count_q[c] + 2'(push) - 2'(rq_pop[c]);
      end
    end
  end

  // Tracker free list and shares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < T; t++) free_q[t] <= rd_trk_t'(t);
      free_rd_q <= '0;
      free_wr_q <= '0;
      free_count_q <= RdTrkCntW'(T);
      held_q <= '0;
    end else begin
      logic [RdTrkCntW-1:0] count;
      count = free_count_q;
      if (ar_take) begin
        free_rd_q <= free_rd_q + ArIdW'(rq_cost[ar_grant_idx]);
        count = count - RdTrkCntW'(rq_cost[ar_grant_idx]);
      end
      if (free_push) begin
        free_q[free_wr_q] <= pick_trk;
        free_wr_q <= free_wr_q + 1'b1;
        count = count + 1'b1;
      end
      free_count_q <= count;
      for (int c = 0; c < NumCtx; c++) begin
        logic [RdTrkCntW-1:0] held;
        held = held_q[c];
        if (ar_take && ar_grant[c]) held = held + RdTrkCntW'(rq_cost[c]);
        if (free_push && xb_grant[c]) held = held - 1'b1;
        held_q[c] <= held;
      end
    end
  end

  // Tracker state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_epoch_q <= '0;
      trk_moq_q <= '0;
      trk_uop_q <= '0;
      trk_row_q <= '0;
      trk_ofs_q <= '0;
      trk_mapped_q <= '0;
      trk_elem_q <= '0;
      trk_count_m1_q <= '0;
      trk_ctx_q <= '0;
      trk_live_q <= '0;
      trk_drop_q <= '0;
      trk_ret_q <= '0;
      trk_err_q <= '0;
      id_map_q <= '0;
      trk_beat_q <= '0;
    end else begin
      if (ar_take) begin
        for (int i = 0; i < 4; i++) begin
          if (2'(i) <= ar_req_sel.beats_m1) begin
            trk_epoch_q[new_trk[i]] <= ar_req_sel.epoch;
            trk_moq_q[new_trk[i]] <= ar_req_sel.moq;
            trk_uop_q[new_trk[i]] <= ar_req_sel.uop;
            trk_row_q[new_trk[i]] <= ar_req_sel.rows[i];
            trk_ofs_q[new_trk[i]] <= ar_req_sel.ofs + ofs_t'(i * LineWords);
            trk_mapped_q[new_trk[i]] <= ar_req_sel.mapped;
            trk_elem_q[new_trk[i]] <= (i == 0) ? ar_req_sel.elem : ar_req_sel.second_elem;
            trk_count_m1_q[new_trk[i]] <= (i == 0) ? ar_req_sel.count_m1
                                                   : ar_req_sel.second_count_m1;
            trk_ctx_q[new_trk[i]] <= ctx_t'(ar_grant_idx);
            trk_live_q[new_trk[i]] <= 1'b1;
            trk_drop_q[new_trk[i]] <= flush_i[ar_grant_idx];
            trk_ret_q[new_trk[i]] <= 1'b0;
            trk_err_q[new_trk[i]] <= 1'b0;
          end
        end
        for (int i = 0; i < 4; i++) id_map_q[new_trk[ar_req_sel.beats_m1]][i] <= new_trk[i];
        trk_beat_q[new_trk[ar_req_sel.beats_m1]] <= '0;
      end
      if (free_push) trk_live_q[pick_trk] <= 1'b0;

      // Drop the reads of a flushed context, on AXI or returned
      for (int t = 0; t < T; t++) begin
        if (trk_live_q[t] && flush_i[trk_ctx_q[t]]) trk_drop_q[t] <= 1'b1;
      end

      if (r_valid_q) begin
        trk_ret_q[r_trk]   <= 1'b1;
        trk_err_q[r_trk]   <= r_q.resp[1];
        trk_beat_q[r_q.id] <= trk_beat_q[r_q.id] + 1'b1;
      end
    end
  end

  // Delivery order
  sph_lsq_rdorder u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (ar_take ? ar_grant : '0),
      .new_trk_i      (new_trk),
      .push_beats_m1_i(ar_req_sel.beats_m1),
      .push_moq_i     (ar_req_sel.moq),
      .push_uop_i     (ar_req_sel.uop),
      .id_map_i       (id_map_q),
      .trk_moq_i      (trk_moq_q),
      .trk_uop_i      (trk_uop_q),
      .take_i         (xb_take ? xb_grant : '0),
      .cand_valid_o   (cand_valid),
      .cand_trk_o     (cand_trk),
      .cand_id_o      (cand_id),
      .cand_beat_o    (cand_beat),
      .cand_moq_o     (cand_moq),
      .cand_uop_o     (cand_uop)
  );

  // Line pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_second_q <= 1'b0;
      fetch_meta_q <= '0;
      line_meta_q <= '0;
      line_data_q <= '0;
      line_valid_q <= '0;
      line_rd_q <= '0;
      line_wr_q <= '0;
      started_q <= 1'b0;
      row_q <= '0;
      acc_q <= '0;
    end else begin
      fetch_valid_q  <= xb_take && !cur_stale[xb_grant_idx];
      fetch_second_q <= (cand_beat[xb_grant_idx] != '0);
      if (xb_take) fetch_meta_q <= pick_meta;
      if (fetch_valid_q) begin
        line_meta_q[line_wr_q] <= fetch_meta_q;
        line_meta_q[line_wr_q].words <= map_rdata.words;
        line_meta_q[line_wr_q].members <= fetch_second_q ? map_rdata.second_members
                                                         : map_rdata.members;
        line_data_q[line_wr_q] <= rotate_bytes(ram_rdata, fetch_meta_q.rot);
        line_valid_q[line_wr_q] <= 1'b1;
        line_wr_q <= (line_wr_q == 2'(LineSlots - 1)) ? '0 : line_wr_q + 1'b1;
      end
      if (line_pop) begin
        line_valid_q[line_rd_q] <= 1'b0;
        line_rd_q <= (line_rd_q == 2'(LineSlots - 1)) ? '0 : line_rd_q + 1'b1;
        started_q <= 1'b0;
        acc_q <= '0;
      end else if (step_done) begin
        started_q <= 1'b1;
        row_q <= row_cur + 1'b1;
        acc_q <= '0;
      end else if (line_valid_pad[line_rd_q]) begin
        acc_q <= acc_q | (step_need & wr_ready_i);
      end
    end
  end

  // Flag contexts that hold trackers
  always_comb begin
    for (int c = 0; c < NumCtx; c++) busy_o[c] = (held_q[c] != '0);
  end

  // Fields that this port does not read
  logic unused_fields;
  assign unused_fields = ^{r_q.last, ar_req_sel.early, pick_info.disp, pick_info.epoch,
                           ar_arb_credit, xb_arb_credit};

endmodule
