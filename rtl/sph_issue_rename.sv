// Rename and dispatch

module sph_issue_rename
  import sph_pkg::*;
  import sph_issue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,

    // Cracked micro-ops
    input  logic       [NumCtx-1:0] crack_valid_i,
    input  crack_uop_t [NumCtx-1:0] crack_i,
    output logic       [NumCtx-1:0] crack_take_o,

    // Reorder buffer
    input  rob_idx_t   [NumCtx-1:0] ctu_issue_rob_tail_i,
    input  logic       [NumCtx-1:0] ctu_issue_rob_full_i,
    output rob_alloc_t              issue_ctu_alloc_o,
    input  commit_t    [NumCtx-1:0] ctu_all_commit_i,
    input  logic       [NumCtx-1:0] flush_i,
    input  epoch_t     [NumCtx-1:0] ctu_all_epoch_i,

    // Dispatch
    output uop_t                                 issue_all_uop_o,
    output logic                                 issue_rs_valid_o,
    input  logic        [ NumLg-1:0][NumCtx-1:0] rs_issue_ready_i,
    input  logic        [ NumLg-1:0][NumCtx-1:0] rs_issue_shared_i,
    input  logic        [ NumLg-1:0][NumCtx-1:0] rs_issue_wait_i,
    output preg_alloc_t                          issue_lg_alloc_o,
    output logic                                 issue_lsq_valid_o,
    input  logic        [NumCtx-1:0][       2:0] lsq_issue_sdb_credit_i,
    input  logic        [NumCtx-1:0]             lsq_issue_sdb_shared_i,
    input  logic        [NumCtx-1:0]             lsq_issue_sdb_wait_i,
    output logic                                 issue_xlu_valid_o,
    input  logic        [NumCtx-1:0]             xlu_issue_ready_i,

    output logic [NumCtx-1:0] issue_cfg_stall_o
);

  localparam int PrivIdxW = $clog2(PrivRegsPerCtx);
  localparam int SharedIdxW = $clog2(NumSharedRegs);
  localparam int SharedCntW = $clog2(NumSharedRegs + 1);
  localparam int CopySlotW = 3;
  localparam int SdbCfgW = 11;

  typedef logic [PrivRegsPerCtx-1:0] priv_vec_t;
  typedef logic [NumSharedRegs-1:0] shared_vec_t;
  typedef preg_t [NumArchRegs-1:0] rat_t;

  // Private registers of context ctx as a bit vector
  function automatic priv_vec_t priv_onehot(preg_t preg, int ctx);
    priv_vec_t vec;
    for (int i = 0; i < PrivRegsPerCtx; i++) begin
      vec[i] = (preg == preg_t'(ctx * PrivRegsPerCtx + i));
    end
    return vec;
  endfunction

  function automatic shared_vec_t shared_onehot(preg_t preg);
    shared_vec_t vec;
    for (int i = 0; i < NumSharedRegs; i++) begin
      vec[i] = (preg == preg_t'(SharedBase + i));
    end
    return vec;
  endfunction

  function automatic logic [PrivIdxW-1:0] first_priv(priv_vec_t vec);
    logic [PrivIdxW-1:0] idx;
    idx = '0;
    for (int i = PrivRegsPerCtx - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = PrivIdxW'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [SharedIdxW-1:0] first_shared(shared_vec_t vec);
    logic [SharedIdxW-1:0] idx;
    idx = '0;
    for (int i = NumSharedRegs - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = SharedIdxW'(i);
      end
    end
    return idx;
  endfunction

  // Step a count by one either way
  // Both neighbours come from the count alone, so the late grant only selects among them.
  function automatic logic [SharedCntW-1:0] step_count(logic [SharedCntW-1:0] count, logic up,
                                                       logic down);
    logic [SharedCntW-1:0] count_up;
    logic [SharedCntW-1:0] count_down;
    count_up   = count + SharedCntW'(1);
    count_down = count - SharedCntW'(1);
    if (up && !down) return count_up;
    if (down && !up) return count_down;
    return count;
  endfunction

  // Speculative and committed maps
  rat_t [NumCtx-1:0] rat_q;
  rat_t [NumCtx-1:0] rat_d;
  logic [NumCtx-1:0] rat_en;
  rat_t [NumCtx-1:0] commit_rat_q;
  rat_t [NumCtx-1:0] commit_rat_d;
  logic [NumCtx-1:0] commit_rat_en;

  // Free lists and committed ownership
  priv_vec_t [NumCtx-1:0] priv_free_q;
  priv_vec_t [NumCtx-1:0] priv_free_d;
  priv_vec_t [NumCtx-1:0] commit_priv_q;
  priv_vec_t [NumCtx-1:0] commit_priv_d;
  shared_vec_t shared_free_q;
  shared_vec_t shared_free_d;
  shared_vec_t [NumCtx-1:0] own_shared_q;
  shared_vec_t [NumCtx-1:0] own_shared_d;
  shared_vec_t [NumCtx-1:0] commit_shared_q;
  shared_vec_t [NumCtx-1:0] commit_shared_d;
  logic [NumCtx-1:0][SharedCntW-1:0] shared_count_q;
  logic [NumCtx-1:0][SharedCntW-1:0] shared_count_d;
  logic [NumCtx-1:0][SharedCntW-1:0] commit_shared_count_q;
  logic [NumCtx-1:0][SharedCntW-1:0] commit_shared_count_d;
  logic [NumCtx-1:0] list_en;
  logic shared_free_en;

  // Evaluate each context's head micro-op
  logic [NumCtx-1:0] priv_any;
  preg_t [NumCtx-1:0] priv_pick;
  logic shared_any;
  logic [SharedIdxW-1:0] shared_pick_idx;
  preg_t shared_pick;
  logic [NumCtx-1:0] candidate;
  logic [NumCtx-1:0] below_shared_cap;
  logic [NumCtx-1:0] shared_ok;
  logic [NumCtx-1:0] preg_ok;
  logic [NumCtx-1:0] preg_shared;
  logic [NumCtx-1:0] preg_wait;
  logic [NumCtx-1:0] rs_ok;
  logic [NumCtx-1:0] rs_shared;
  logic [NumCtx-1:0] rs_wait;
  logic [NumCtx-1:0] sdb_ok;
  logic [NumCtx-1:0][2:0] sdb_need;
  logic [NumCtx-1:0] sdb_shared;
  logic [NumCtx-1:0] sdb_wait;
  logic [NumCtx-1:0] own_ok;
  preg_t [NumCtx-1:0] new_vd;
  preg_t [NumCtx-1:0] read_vs1;
  preg_t [NumCtx-1:0] read_vs2;
  preg_t [NumCtx-1:0] read_vd;
  preg_t [NumCtx-1:0] read_v0;

  // Register the arbitration settings
  // They change only by APB writes, and a copy one cycle late keeps the configuration
  // registers off the arbitration path.
  weight_t [NumCtx-1:0] weight_q;
  logic [NumCtx-1:0][CreditW-1:0] burst_q;
  logic [NumCtx-1:0][SharedCntW-1:0] shared_cap_q;
  logic [NumCtx-1:0] enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
      burst_q <= '0;
      shared_cap_q <= '0;
      enable_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        enable_q[c] <= cfg_all_ctx_i[c].enable;
        weight_q[c] <= (cfg_all_ctx_i[c].weight == '0) ? weight_t'(1) : cfg_all_ctx_i[c].weight;
        burst_q[c] <= cfg_all_ctx_i[c].burst_credit;
        shared_cap_q[c] <= cfg_all_ctx_i[c].preg_shared_cap[SharedCntW-1:0];
      end
    end
  end

  // Register the store data credits
  // The LSQ works its credits out from the dispatch stage, so they are taken from flops here to
  // keep that path out of the arbitration. A credit one cycle old already counts the store that
  // was in the stage then, and the store in the stage now is taken off every context's credit,
  // because its slots can come out of the shared part. Any change to the store data settings
  // zeroes the credits for the one cycle in which they still follow the old settings. The
  // context of the staged store counts as past its minimum, which can hold it back one cycle
  // behind a claim but never lets it take a claimed shared slot.
  logic stage_lsq_q;
  uop_t stage_uop_q;
  logic [NumCtx-1:0][2:0] sdb_credit_q;
  logic [NumCtx-1:0] sdb_shared_q;
  logic [NumCtx-1:0] sdb_wait_q;
  logic [NumCtx-1:0][SdbCfgW-1:0] sdb_cfg_q;
  logic [NumCtx-1:0][SdbCfgW-1:0] sdb_cfg;
  logic sdb_cfg_moved;
  logic stage_store;
  logic [2:0] stage_slots;
  logic [NumCtx-1:0][2:0] sdb_credit;
  logic [NumCtx-1:0] sdb_staged;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      sdb_cfg[c] = {cfg_all_ctx_i[c].enable, cfg_all_ctx_i[c].sdb_min, cfg_all_ctx_i[c].sdb_cap};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sdb_credit_q <= '0;
      sdb_shared_q <= '0;
      sdb_wait_q <= '0;
      sdb_cfg_q <= '0;
    end else begin
      sdb_credit_q <= lsq_issue_sdb_credit_i;
      sdb_shared_q <= lsq_issue_sdb_shared_i;
      sdb_wait_q <= lsq_issue_sdb_wait_i;
      sdb_cfg_q <= sdb_cfg;
    end
  end

  // Take the staged store off the credits
  assign sdb_cfg_moved = (sdb_cfg != sdb_cfg_q);
  assign stage_store   = stage_lsq_q && (stage_uop_q.op == OpStore);

  always_comb begin
    stage_slots = '0;
    if (stage_store) begin
      stage_slots = 3'd1;
      if (stage_uop_q.idx_valid) begin
        stage_slots = (stage_uop_q.idx_rows > 4'(RowsPerReg)) ? 3'd3 : 3'd2;
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      sdb_credit[c] = (sdb_credit_q[c] > stage_slots) ? sdb_credit_q[c] - stage_slots : '0;
      if (sdb_cfg_moved) sdb_credit[c] = '0;
      sdb_staged[c] = stage_store && (stage_uop_q.ctx == ctx_t'(c));
    end
  end

  assign shared_any = |shared_free_q;
  assign shared_pick_idx = first_shared(shared_free_q);
  assign shared_pick = preg_t'(SharedBase) + preg_t'(shared_pick_idx);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      candidate[c] = crack_valid_i[c];

      // Destination register, private first
      priv_any[c] = |priv_free_q[c];
      priv_pick[c] = preg_t'(c * PrivRegsPerCtx) + preg_t'(first_priv(priv_free_q[c]));
      below_shared_cap[c] = shared_count_q[c] < shared_cap_q[c];
      shared_ok[c] = shared_any && below_shared_cap[c];
      preg_ok[c] = !crack_i[c].vd_valid || priv_any[c] || shared_ok[c];
      preg_shared[c] = crack_i[c].vd_valid && !priv_any[c];
      preg_wait[c] = preg_shared[c] && !shared_any && below_shared_cap[c];

      // An entry in every RS bank, from the minimum or the shared part
      rs_ok[c] = 1'b1;
      rs_shared[c] = 1'b0;
      rs_wait[c] = 1'b0;
      for (int g = 0; g < NumLg; g++) begin
        rs_ok[c] = rs_ok[c] && rs_issue_ready_i[g][c];
        rs_shared[c] = rs_shared[c] || rs_issue_shared_i[g][c];
        rs_wait[c] = rs_wait[c] || rs_issue_wait_i[g][c];
      end
      if (!crack_i[c].to_rs) begin
        rs_ok[c] = 1'b1;
        rs_shared[c] = 1'b0;
        rs_wait[c] = 1'b0;
      end
      for (int g = 0; g < NumLg; g++) begin
        if (!rs_issue_ready_i[g][c] && !rs_issue_wait_i[g][c]) rs_wait[c] = 1'b0;
      end

      // Store data slots, one more for each register of indices
      // The need is decoded from the micro-op flops ahead of the late credit, and each credit
      // threshold is a single gate.
      sdb_need[c] = 3'd1;
      if (crack_i[c].idx_valid) sdb_need[c] = (crack_i[c].idx_rows > 4'(RowsPerReg)) ? 3'd3 : 3'd2;
      sdb_ok[c] = !crack_i[c].store || ((sdb_need[c] == 3'd1) && (sdb_credit[c] != '0))
          || ((sdb_need[c] == 3'd2) && (sdb_credit[c][2:1] != '0))
          || ((sdb_need[c] == 3'd3) && ((sdb_credit[c] == 3'd3) || sdb_credit[c][2]));
      sdb_shared[c] = crack_i[c].store && (sdb_shared_q[c] || sdb_staged[c]);
      sdb_wait[c] = crack_i[c].store && sdb_wait_q[c];

      // Resources that no other context can hold
      own_ok[c] = !ctu_issue_rob_full_i[c] && (!crack_i[c].to_xlu || xlu_issue_ready_i[c]);

      new_vd[c] = priv_any[c] ? priv_pick[c] : shared_pick;
      read_vs1[c] = rat_q[c][crack_i[c].vs1];
      read_vs2[c] = rat_q[c][crack_i[c].vs2];
      read_vd[c] = rat_q[c][crack_i[c].vd];
      read_v0[c] = rat_q[c][0];
    end
  end

  // Claim shared pools for contexts that wait only on them
  // A claim stays until the context dispatches, so that the register or entry freed later
  // is not taken first by a context with less credit. Claims take effect from their flops,
  // one cycle after the wait starts, which keeps them off the arbitration path.
  logic [NumCtx-1:0] preg_claim_q;
  logic [NumCtx-1:0] rs_claim_q;
  logic [NumCtx-1:0] sdb_claim_q;
  logic [NumCtx-1:0] shared_only;
  logic [NumCtx-1:0] preg_claim;
  logic [NumCtx-1:0] rs_claim;
  logic [NumCtx-1:0] sdb_claim;
  logic [NumCtx-1:0] outranked_preg;
  logic [NumCtx-1:0] outranked_rs;
  logic [NumCtx-1:0] outranked_sdb;
  logic [NumCtx-1:0] outranked;
  logic [NumCtx-1:0] arb_req;
  logic [NumCtx-1:0] arb_wait;
  logic [NumCtx-1:0][CreditW+1:0] arb_credit;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      shared_only[c] = candidate[c] && own_ok[c] && (preg_ok[c] || preg_wait[c]) &&
          (rs_ok[c] || rs_wait[c]) && (sdb_ok[c] || sdb_wait[c]);
      preg_claim[c] = shared_only[c] && preg_shared[c] && (preg_wait[c] || preg_claim_q[c]);
      rs_claim[c] = shared_only[c] && rs_shared[c] && (rs_wait[c] || rs_claim_q[c]);
      sdb_claim[c] = shared_only[c] && sdb_shared[c] && (sdb_wait[c] || sdb_claim_q[c]);
    end
  end

  // Find the claims that outrank each context from flops alone
  // The late RS and slot inputs then meet them in the last gates before the arbiter.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      outranked_preg[c] = 1'b0;
      outranked_rs[c]   = 1'b0;
      outranked_sdb[c]  = 1'b0;
      for (int w = 0; w < NumCtx; w++) begin
        if ((w != c) && (arb_credit[w] > arb_credit[c])) begin
          outranked_preg[c] = outranked_preg[c] || preg_claim_q[w];
          outranked_rs[c]   = outranked_rs[c] || rs_claim_q[w];
          outranked_sdb[c]  = outranked_sdb[c] || sdb_claim_q[w];
        end
      end
      outranked[c] = (outranked_preg[c] && preg_shared[c]) ||
          (outranked_rs[c] && rs_shared[c]) || (outranked_sdb[c] && sdb_shared[c]);
      arb_req[c] = candidate[c] && own_ok[c] && preg_ok[c] && rs_ok[c] && sdb_ok[c] &&
          !outranked[c];
    end
  end

  // Mark requesters as waiting too
  // The arbiter reads the wait only beside the request, and leaving the request out of it
  // keeps the wait off the late resource inputs.
  assign arb_wait = shared_only;

  // Pick one context by weighted deficit
  logic [NumCtx-1:0][2:0] arb_cost;
  weight_t [NumCtx-1:0] arb_weight;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0] arb_grant;
  logic arb_valid;
  logic copy_force;
  logic dispatch;
  ctx_t sel_ctx;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      arb_cost[c]   = 3'd1;
      arb_weight[c] = weight_q[c];
      arb_burst[c]  = burst_q[c];
    end
  end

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
      .credit_o     (arb_credit),
      .grant_o      (arb_grant),
      .grant_valid_o(arb_valid),
      .grant_idx_o  (sel_ctx),
      .advance_i    (dispatch)
  );

  assign dispatch = arb_valid && !copy_force;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preg_claim_q <= '0;
      rs_claim_q   <= '0;
      sdb_claim_q  <= '0;
    end else begin
      preg_claim_q <= preg_claim & ~crack_take_o & ~flush_i;
      rs_claim_q   <= rs_claim & ~crack_take_o & ~flush_i;
      sdb_claim_q  <= sdb_claim & ~crack_take_o & ~flush_i;
    end
  end

  assign crack_take_o = dispatch ? arb_grant : '0;

  // Drop a grant whose context is flushed in the same cycle
  logic dispatch_live;

  assign dispatch_live = dispatch && !flush_i[sel_ctx];

  // Find the lowest architectural register held in a committed shared register
  // Equal speculative and committed mappings mean that no writer of the register is in flight.
  logic  [NumCtx-1:0] copy_found;
  areg_t [NumCtx-1:0] copy_found_arch;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      copy_found[c] = 1'b0;
      copy_found_arch[c] = '0;
      for (int v = NumArchRegs - 1; v >= 0; v--) begin
        if ((rat_q[c][v] == commit_rat_q[c][v]) && (rat_q[c][v] >= preg_t'(SharedBase))) begin
          copy_found[c] = 1'b1;
          copy_found_arch[c] = areg_t'(v);
        end
      end
    end
  end

  // Hold the choice for one cycle and drop it when the map changes under it
  logic  [NumCtx-1:0] copy_valid_q;
  areg_t [NumCtx-1:0] copy_arch_q;
  preg_t [NumCtx-1:0] copy_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
    end else begin
      copy_valid_q <= copy_found & ~rat_en;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (copy_found[c]) begin
        copy_arch_q[c] <= copy_found_arch[c];
        copy_src_q[c]  <= rat_q[c][copy_found_arch[c]];
      end
    end
  end

  // Count the rename cycles between copy slots
  logic [CopySlotW-1:0] slot_count_q;
  logic copy_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q <= '0;
    end else begin
      slot_count_q <= slot_count_q + CopySlotW'(1);
    end
  end

  assign copy_slot = (slot_count_q == '0);

  // Send a copy in an empty cycle or in a copy slot
  // A copy uses only the context's own resources: a private register, a ROB entry and an entry
  // inside its minimum in every RS bank. A disabled context sends none, because its minimums
  // are not reserved and an entry that it took could be one that an enabled context relies on.
  logic [NumCtx-1:0] rs_own_ok;
  logic [NumCtx-1:0] copy_req;
  logic [NumCtx-1:0] copy_grant;
  logic copy_live;
  ctx_t copy_ctx;
  ctx_t copy_last_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rs_own_ok[c] = 1'b1;
      for (int g = 0; g < NumLg; g++) begin
        rs_own_ok[c] = rs_own_ok[c] && rs_issue_ready_i[g][c] && !rs_issue_shared_i[g][c];
      end
      copy_req[c] = copy_valid_q[c] && enable_q[c] && !crack_valid_i[c] && priv_any[c] &&
          !ctu_issue_rob_full_i[c] && rs_own_ok[c] && !flush_i[c];
    end
  end

  // Take contexts in turn after the last one that copied
  always_comb begin
    copy_ctx = copy_last_q;
    for (int k = NumCtx; k >= 1; k--) begin
      logic [CtxW:0] idx;
      idx = {1'b0, copy_last_q} + (CtxW + 1)'(k);
      if (idx >= (CtxW + 1)'(NumCtx)) idx = idx - (CtxW + 1)'(NumCtx);
      if (copy_req[idx[CtxW-1:0]]) copy_ctx = idx[CtxW-1:0];
    end
  end

  assign copy_force = copy_slot && (|copy_req);
  assign copy_live  = (|copy_req) && (copy_slot || !arb_valid);
  assign copy_grant = copy_live ? (NumCtx'(1) << copy_ctx) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_last_q <= ctx_t'(NumCtx - 1);
    end else if (copy_live) begin
      copy_last_q <= copy_ctx;
    end
  end

  // Build the dispatched micro-op
  crack_uop_t sel;
  preg_t sel_vd;
  preg_t sel_old;
  uop_t uop_d;
  rob_alloc_t alloc_d;

  assign sel = crack_i[sel_ctx];

  // Source numbers were already read per context
  logic sel_unused;

  assign sel_unused = ^{sel.vs1, sel.vs2};
  assign sel_vd = new_vd[sel_ctx];
  assign sel_old = read_vd[sel_ctx];

  // Move the whole register at SEW 64
  uop_t copy_uop;
  rob_alloc_t copy_alloc;

  always_comb begin
    copy_uop = '0;
    copy_uop.ctx = copy_ctx;
    copy_uop.epoch = ctu_all_epoch_i[copy_ctx];
    copy_uop.rob = ctu_issue_rob_tail_i[copy_ctx];
    copy_uop.op = OpMv;
    copy_uop.fu = FuAlu;
    copy_uop.sew64 = 1'b1;
    copy_uop.vd_valid = 1'b1;
    copy_uop.vd = new_vd[copy_ctx];
    copy_uop.old_vd = copy_src_q[copy_ctx];
    copy_uop.vs1_valid = 1'b1;
    copy_uop.vs1 = copy_src_q[copy_ctx];
    copy_uop.v0 = read_v0[copy_ctx];
    copy_uop.body_end = reg_elem_t'(MaxElemsPerReg / 2);
  end

  // Send no response and leave vstart alone
  always_comb begin
    copy_alloc = '0;
    copy_alloc.valid = 1'b1;
    copy_alloc.ctx = copy_ctx;
    copy_alloc.epoch = ctu_all_epoch_i[copy_ctx];
    copy_alloc.first = 1'b1;
    copy_alloc.wait_lg = 1'b1;
    copy_alloc.vd_valid = 1'b1;
    copy_alloc.arch_vd = copy_arch_q[copy_ctx];
    copy_alloc.vd = new_vd[copy_ctx];
    copy_alloc.old_vd = copy_src_q[copy_ctx];
  end

  always_comb begin
    uop_d = '0;
    uop_d.ctx = sel_ctx;
    uop_d.epoch = ctu_all_epoch_i[sel_ctx];
    uop_d.rob = ctu_issue_rob_tail_i[sel_ctx];
    uop_d.op = sel.op;
    uop_d.fu = sel.fu;
    uop_d.sew64 = sel.sew64;
    uop_d.frm = sel.frm;
    uop_d.masked = sel.masked;
    uop_d.uop_idx = sel.uop_idx;
    uop_d.uop_last = sel.last;
    uop_d.vd_valid = sel.vd_valid;
    uop_d.vd = sel_vd;
    uop_d.old_valid = sel.old_valid;
    uop_d.old_vd = sel_old;
    uop_d.vs1_valid = sel.vs1_valid;
    uop_d.vs1 = read_vs1[sel_ctx];
    uop_d.vs2_valid = sel.vs2_valid;
    uop_d.vs2 = read_vs2[sel_ctx];
    uop_d.vs3_valid = sel.vs3_valid;
    uop_d.vs3 = sel_old;
    uop_d.v0 = read_v0[sel_ctx];
    uop_d.scalar = sel.scalar;
    uop_d.body_start = sel.body_start;
    uop_d.body_end = sel.body_end;
    uop_d.moq = sel.moq;
    uop_d.idx_valid = sel.idx_valid;
    uop_d.idx0 = read_vs2[sel_ctx];
    uop_d.idx1 = read_vs1[sel_ctx];
    uop_d.idx_first_row = sel.idx_first_row;
    uop_d.idx_rows = sel.idx_rows;
  end

  // Form the ROB entry
  always_comb begin
    alloc_d = '0;
    alloc_d.valid = 1'b1;
    alloc_d.ctx = sel_ctx;
    alloc_d.epoch = ctu_all_epoch_i[sel_ctx];
    alloc_d.first = sel.first;
    alloc_d.last = sel.last;
    alloc_d.tag = sel.tag;
    alloc_d.wait_lg = sel.wait_lg;
    alloc_d.wait_lsq = sel.wait_lsq;
    alloc_d.wait_xlu = sel.wait_xlu;
    alloc_d.vd_valid = sel.vd_valid;
    alloc_d.arch_vd = sel.vd;
    alloc_d.vd = sel_vd;
    alloc_d.old_vd = sel_old;
    alloc_d.store = sel.store;
    alloc_d.mem = sel.mem;
    alloc_d.trap = sel.trap;
    alloc_d.cause = sel.trap ? CauseIllegal : '0;
    alloc_d.vset = sel.vset;
    alloc_d.fof = sel.fof;
    alloc_d.vtype = sel.vtype;
    alloc_d.vill = sel.vill;
    alloc_d.vl = sel.vl;
    alloc_d.vstart_write = sel.vstart_write;
    alloc_d.vstart_next = sel.vstart_next;
    alloc_d.has_scalar = sel.has_scalar;
    alloc_d.scalar = sel.has_scalar ? sel.scalar : '0;
  end

  // Register the dispatch
  // The receivers build their entries from these flops in the next cycle. Their ready and
  // credit outputs count the micro-op held here, and each drops it when its context is
  // flushed in that cycle.
  logic stage_valid_q;
  logic stage_rs_q;
  logic stage_xlu_q;
  logic stage_lg_q;
  logic stage_copy_q;
  rob_alloc_t stage_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_rs_q <= 1'b0;
      stage_lsq_q <= 1'b0;
      stage_xlu_q <= 1'b0;
      stage_lg_q <= 1'b0;
      stage_copy_q <= 1'b0;
    end else begin
      stage_valid_q <= dispatch_live || copy_live;
      stage_rs_q <= (dispatch_live && sel.to_rs) || copy_live;
      stage_lsq_q <= dispatch_live && sel.to_lsq;
      stage_xlu_q <= dispatch_live && sel.to_xlu;
      stage_lg_q <= (dispatch_live && sel.vd_valid) || copy_live;
      stage_copy_q <= copy_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch || copy_live) begin
      stage_uop_q   <= copy_live ? copy_uop : uop_d;
      stage_alloc_q <= copy_live ? copy_alloc : alloc_d;
    end
  end

  // Count a merge once, on its first micro-op
  logic stage_merge;

  assign stage_merge = stage_uop_q.op inside {OpMerge, OpMergeInv};

  always_comb begin
    issue_all_uop_o = stage_uop_q;
    issue_ctu_alloc_o = stage_alloc_q;
    issue_ctu_alloc_o.valid = stage_valid_q;
    issue_ctu_alloc_o.elem_ops = (stage_copy_q || stage_merge) ? '0 :
        ElemOpsW'(stage_uop_q.body_end - stage_uop_q.body_start);
  end

  assign issue_rs_valid_o = stage_rs_q;
  assign issue_lsq_valid_o = stage_lsq_q;
  assign issue_xlu_valid_o = stage_xlu_q;
  assign issue_lg_alloc_o.valid = stage_lg_q;
  assign issue_lg_alloc_o.preg = stage_uop_q.vd;

  // Commit, allocate and restore
  logic [NumCtx-1:0] commit_here;
  logic [NumCtx-1:0] alloc_here;
  priv_vec_t [NumCtx-1:0] commit_vd_priv;
  priv_vec_t [NumCtx-1:0] commit_old_priv;
  shared_vec_t [NumCtx-1:0] commit_vd_shared;
  shared_vec_t [NumCtx-1:0] commit_old_shared;
  priv_vec_t [NumCtx-1:0] alloc_priv;
  areg_t [NumCtx-1:0] alloc_arch;
  shared_vec_t [NumCtx-1:0] alloc_shared;
  shared_vec_t shared_set;
  shared_vec_t shared_clear;

  always_comb begin
    rat_d = rat_q;
    commit_rat_d = commit_rat_q;
    shared_set = '0;
    shared_clear = '0;
    for (int c = 0; c < NumCtx; c++) begin
      commit_here[c] = ctu_all_commit_i[c].valid && ctu_all_commit_i[c].vd_valid;
      alloc_here[c] = (dispatch && arb_grant[c] && crack_i[c].vd_valid) || copy_grant[c];
      alloc_arch[c] = copy_grant[c] ? copy_arch_q[c] : crack_i[c].vd;
      commit_vd_priv[c] = '0;
      commit_old_priv[c] = '0;
      commit_vd_shared[c] = '0;
      commit_old_shared[c] = '0;
      alloc_priv[c] = '0;
      alloc_shared[c] = '0;

      // Fold in the commit
      if (commit_here[c]) begin
        commit_vd_priv[c] = priv_onehot(ctu_all_commit_i[c].vd, c);
        commit_old_priv[c] = priv_onehot(ctu_all_commit_i[c].old_vd, c);
        commit_vd_shared[c] = shared_onehot(ctu_all_commit_i[c].vd);
        commit_old_shared[c] = shared_onehot(ctu_all_commit_i[c].old_vd);
        commit_rat_d[c][ctu_all_commit_i[c].arch_vd] = ctu_all_commit_i[c].vd;
      end
      commit_priv_d[c] = (commit_priv_q[c] | commit_vd_priv[c]) & ~commit_old_priv[c];
      commit_shared_d[c] = (commit_shared_q[c] | commit_vd_shared[c]) & ~commit_old_shared[c];
      commit_shared_count_d[c] = commit_shared_count_q[c] + SharedCntW'(|commit_vd_shared[c]) -
          SharedCntW'(|commit_old_shared[c]);

      // Take a destination, private first
      if (alloc_here[c]) begin
        if (priv_any[c]) begin
          alloc_priv[c][first_priv(priv_free_q[c])] = 1'b1;
        end else begin
          alloc_shared[c][shared_pick_idx] = 1'b1;
        end
        rat_d[c][alloc_arch[c]] = new_vd[c];
      end
      priv_free_d[c] = (priv_free_q[c] & ~alloc_priv[c]) | commit_old_priv[c];
      own_shared_d[c] = (own_shared_q[c] | alloc_shared[c]) & ~commit_old_shared[c];
      shared_count_d[c] = step_count(shared_count_q[c], |alloc_shared[c], |commit_old_shared[c]);
      shared_set = shared_set | commit_old_shared[c];

      // Rebuild from the committed state, this cycle's commit included
      // A grant in the cycle of its context's flush is dropped here and at the stage, so the
      // flush reaches only the last multiplexers and stays off the arbitration path.
      if (flush_i[c]) begin
        rat_d[c] = commit_rat_d[c];
        priv_free_d[c] = ~commit_priv_d[c];
        own_shared_d[c] = commit_shared_d[c];
        shared_count_d[c] = commit_shared_count_d[c];
        shared_set = shared_set | (own_shared_q[c] & ~commit_shared_d[c]);
      end else begin
        shared_clear = shared_clear | alloc_shared[c];
      end

      rat_en[c] = alloc_here[c] || flush_i[c];
      commit_rat_en[c] = commit_here[c];
      list_en[c] = alloc_here[c] || commit_here[c] || flush_i[c];
    end
    shared_free_d  = (shared_free_q & ~shared_clear) | shared_set;
    shared_free_en = |list_en;
  end

  // Reset maps architectural register v of context c to 40c+v
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx_state
    rat_t rat_reset;
    priv_vec_t priv_free_reset;

    for (genvar v = 0; v < NumArchRegs; v++) begin : gen_reset_map
      assign rat_reset[v] = preg_t'(c * PrivRegsPerCtx + v);
    end

    assign priv_free_reset = {{(PrivRegsPerCtx - NumArchRegs) {1'b1}}, {NumArchRegs{1'b0}}};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rat_q[c] <= rat_reset;
      end else if (rat_en[c]) begin
        rat_q[c] <= rat_d[c];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commit_rat_q[c] <= rat_reset;
      end else if (commit_rat_en[c]) begin
        commit_rat_q[c] <= commit_rat_d[c];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        priv_free_q[c] <= priv_free_reset;
        commit_priv_q[c] <= ~priv_free_reset;
        own_shared_q[c] <= '0;
        commit_shared_q[c] <= '0;
        shared_count_q[c] <= '0;
        commit_shared_count_q[c] <= '0;
      end else if (list_en[c]) begin
        priv_free_q[c] <= priv_free_d[c];
        commit_priv_q[c] <= commit_priv_d[c];
        own_shared_q[c] <= own_shared_d[c];
        commit_shared_q[c] <= commit_shared_d[c];
        shared_count_q[c] <= shared_count_d[c];
        commit_shared_count_q[c] <= commit_shared_count_d[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_free_q <= '1;
    end else if (shared_free_en) begin
      shared_free_q <= shared_free_d;
    end
  end

  // Count dispatch stalls, registered for the counters
  logic [NumCtx-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      stall_q <= crack_valid_i & ~crack_take_o;
    end
  end

  assign issue_cfg_stall_o = stall_q;

endmodule
