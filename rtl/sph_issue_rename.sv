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
    output preg_alloc_t                          issue_lg_alloc_o,
    output logic                                 issue_lsq_valid_o,
    input  logic        [NumCtx-1:0][       2:0] lsq_issue_sdb_credit_i,
    output logic                                 issue_xlu_valid_o,
    input  logic        [NumCtx-1:0]             xlu_issue_ready_i,

    output logic [NumCtx-1:0] issue_cfg_stall_o
);

  localparam int PrivIdxW = $clog2(PrivRegsPerCtx);
  localparam int SharedIdxW = $clog2(NumSharedRegs);
  localparam int SharedCntW = $clog2(NumSharedRegs + 1);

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
  logic [NumCtx-1:0] shared_ok;
  logic [NumCtx-1:0] rs_ok;
  logic [NumCtx-1:0] resource_ok;
  logic [NumCtx-1:0] preg_ok;
  logic [NumCtx-1:0] arb_req;
  logic [NumCtx-1:0] arb_wait;
  preg_t [NumCtx-1:0] new_vd;
  preg_t [NumCtx-1:0] read_vs1;
  preg_t [NumCtx-1:0] read_vs2;
  preg_t [NumCtx-1:0] read_vd;
  preg_t [NumCtx-1:0] read_v0;

  assign shared_any = |shared_free_q;
  assign shared_pick_idx = first_shared(shared_free_q);
  assign shared_pick = preg_t'(SharedBase) + preg_t'(shared_pick_idx);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      priv_any[c] = |priv_free_q[c];
      priv_pick[c] = preg_t'(c * PrivRegsPerCtx) + preg_t'(first_priv(priv_free_q[c]));
      shared_ok[c] = shared_any &&
          (shared_count_q[c] < cfg_all_ctx_i[c].preg_shared_cap[SharedCntW-1:0]);
      rs_ok[c] = 1'b1;
      for (int g = 0; g < NumLg; g++) begin
        rs_ok[c] = rs_ok[c] && rs_issue_ready_i[g][c];
      end
      resource_ok[c] = !ctu_issue_rob_full_i[c] && (!crack_i[c].to_rs || rs_ok[c]) &&
          (!crack_i[c].to_xlu || xlu_issue_ready_i[c]) &&
          (!crack_i[c].store || (lsq_issue_sdb_credit_i[c] != '0));
      preg_ok[c] = !crack_i[c].vd_valid || priv_any[c] || shared_ok[c];
      arb_req[c] = crack_valid_i[c] && !flush_i[c] && resource_ok[c] && preg_ok[c];
      arb_wait[c] = crack_valid_i[c] && !flush_i[c] && resource_ok[c] && !preg_ok[c];
      new_vd[c] = priv_any[c] ? priv_pick[c] : shared_pick;
      read_vs1[c] = rat_q[c][crack_i[c].vs1];
      read_vs2[c] = rat_q[c][crack_i[c].vs2];
      read_vd[c] = rat_q[c][crack_i[c].vd];
      read_v0[c] = rat_q[c][0];
    end
  end

  // Pick one context by weighted deficit
  logic [NumCtx-1:0][2:0] arb_cost;
  weight_t [NumCtx-1:0] arb_weight;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0] arb_grant;
  logic dispatch;
  ctx_t sel_ctx;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      arb_cost[c]   = 3'd1;
      arb_weight[c] = (cfg_all_ctx_i[c].weight == '0) ? weight_t'(1) : cfg_all_ctx_i[c].weight;
      arb_burst[c]  = cfg_all_ctx_i[c].burst_credit;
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
      .grant_o      (arb_grant),
      .grant_valid_o(dispatch),
      .grant_idx_o  (sel_ctx),
      .advance_i    (dispatch)
  );

  assign crack_take_o = dispatch ? arb_grant : '0;

  // Drive the dispatched micro-op
  crack_uop_t sel;
  preg_t sel_vd;
  preg_t sel_old;

  assign sel = crack_i[sel_ctx];

  // Source numbers were already read per context
  logic sel_unused;

  assign sel_unused = ^{sel.vs1, sel.vs2};
  assign sel_vd = new_vd[sel_ctx];
  assign sel_old = read_vd[sel_ctx];

  always_comb begin
    issue_all_uop_o = '0;
    issue_all_uop_o.ctx = sel_ctx;
    issue_all_uop_o.epoch = ctu_all_epoch_i[sel_ctx];
    issue_all_uop_o.rob = ctu_issue_rob_tail_i[sel_ctx];
    issue_all_uop_o.op = sel.op;
    issue_all_uop_o.fu = sel.fu;
    issue_all_uop_o.sew64 = sel.sew64;
    issue_all_uop_o.frm = sel.frm;
    issue_all_uop_o.masked = sel.masked;
    issue_all_uop_o.uop_idx = sel.uop_idx;
    issue_all_uop_o.uop_last = sel.last;
    issue_all_uop_o.vd_valid = sel.vd_valid;
    issue_all_uop_o.vd = sel_vd;
    issue_all_uop_o.old_valid = sel.old_valid;
    issue_all_uop_o.old_vd = sel_old;
    issue_all_uop_o.vs1_valid = sel.vs1_valid;
    issue_all_uop_o.vs1 = read_vs1[sel_ctx];
    issue_all_uop_o.vs2_valid = sel.vs2_valid;
    issue_all_uop_o.vs2 = read_vs2[sel_ctx];
    issue_all_uop_o.vs3_valid = sel.vs3_valid;
    issue_all_uop_o.vs3 = sel_old;
    issue_all_uop_o.v0 = read_v0[sel_ctx];
    issue_all_uop_o.scalar = sel.scalar;
    issue_all_uop_o.body_start = sel.body_start;
    issue_all_uop_o.body_end = sel.body_end;
    issue_all_uop_o.moq = sel.moq;
    issue_all_uop_o.idx_valid = sel.idx_valid;
    issue_all_uop_o.idx0 = read_vs2[sel_ctx];
    issue_all_uop_o.idx1 = read_vs1[sel_ctx];
    issue_all_uop_o.idx_first_row = sel.idx_first_row;
    issue_all_uop_o.idx_rows = sel.idx_rows;
  end

  assign issue_rs_valid_o = dispatch && sel.to_rs;
  assign issue_lsq_valid_o = dispatch && sel.to_lsq;
  assign issue_xlu_valid_o = dispatch && sel.to_xlu;
  assign issue_lg_alloc_o.valid = dispatch && sel.vd_valid;
  assign issue_lg_alloc_o.preg = sel_vd;

  // Write the ROB entry
  always_comb begin
    issue_ctu_alloc_o = '0;
    issue_ctu_alloc_o.valid = dispatch;
    issue_ctu_alloc_o.ctx = sel_ctx;
    issue_ctu_alloc_o.first = sel.first;
    issue_ctu_alloc_o.last = sel.last;
    issue_ctu_alloc_o.tag = sel.tag;
    issue_ctu_alloc_o.wait_lg = sel.wait_lg;
    issue_ctu_alloc_o.wait_lsq = sel.wait_lsq;
    issue_ctu_alloc_o.wait_xlu = sel.wait_xlu;
    issue_ctu_alloc_o.vd_valid = sel.vd_valid;
    issue_ctu_alloc_o.arch_vd = sel.vd;
    issue_ctu_alloc_o.vd = sel_vd;
    issue_ctu_alloc_o.old_vd = sel_old;
    issue_ctu_alloc_o.store = sel.store;
    issue_ctu_alloc_o.mem = sel.mem;
    issue_ctu_alloc_o.trap = sel.trap;
    issue_ctu_alloc_o.cause = sel.trap ? CauseIllegal : '0;
    issue_ctu_alloc_o.vset = sel.vset;
    issue_ctu_alloc_o.vtype = sel.vtype;
    issue_ctu_alloc_o.vill = sel.vill;
    issue_ctu_alloc_o.vl = sel.vl;
    issue_ctu_alloc_o.has_scalar = sel.has_scalar;
    issue_ctu_alloc_o.scalar = sel.has_scalar ? sel.scalar : '0;
    issue_ctu_alloc_o.elem_ops = ElemOpsW'(sel.body_end - sel.body_start);
  end

  // Commit, allocate and restore
  logic [NumCtx-1:0] commit_here;
  logic [NumCtx-1:0] alloc_here;
  priv_vec_t [NumCtx-1:0] commit_vd_priv;
  priv_vec_t [NumCtx-1:0] commit_old_priv;
  shared_vec_t [NumCtx-1:0] commit_vd_shared;
  shared_vec_t [NumCtx-1:0] commit_old_shared;
  priv_vec_t [NumCtx-1:0] alloc_priv;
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
      alloc_here[c] = dispatch && arb_grant[c] && crack_i[c].vd_valid;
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
        rat_d[c][crack_i[c].vd] = new_vd[c];
      end
      priv_free_d[c] = (priv_free_q[c] & ~alloc_priv[c]) | commit_old_priv[c];
      own_shared_d[c] = (own_shared_q[c] | alloc_shared[c]) & ~commit_old_shared[c];
      shared_count_d[c] = shared_count_q[c] + SharedCntW'(|alloc_shared[c]) -
          SharedCntW'(|commit_old_shared[c]);
      shared_set = shared_set | commit_old_shared[c];
      shared_clear = shared_clear | alloc_shared[c];

      // Rebuild from the committed state, this cycle's commit included
      if (flush_i[c]) begin
        rat_d[c] = commit_rat_d[c];
        priv_free_d[c] = ~commit_priv_d[c];
        own_shared_d[c] = commit_shared_d[c];
        shared_count_d[c] = commit_shared_count_d[c];
        shared_set = shared_set | (own_shared_q[c] & ~commit_shared_d[c]);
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
