// Rename ownership proof harness

module sph_issue_rename_formal
  import sph_pkg::*;
  import sph_issue_pkg::*;
#(
    parameter int Depth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t   [NumCtx-1:0] cfg_all_ctx_i,
    input logic       [NumCtx-1:0] crack_valid_i,
    input crack_uop_t [NumCtx-1:0] crack_i,
    input rob_idx_t   [NumCtx-1:0] ctu_issue_rob_tail_i,
    input logic       [NumCtx-1:0] rob_full_i,
    input logic       [NumCtx-1:0] commit_i,
    input commit_t    [NumCtx-1:0] commit_other_i,
    input logic       [NumCtx-1:0] flush_i,
    input epoch_t     [NumCtx-1:0] ctu_all_epoch_i,

    input logic [ NumLg-1:0][NumCtx-1:0] rs_issue_ready_i,
    input logic [ NumLg-1:0][NumCtx-1:0] rs_issue_shared_i,
    input logic [ NumLg-1:0][NumCtx-1:0] rs_issue_wait_i,
    input logic [NumCtx-1:0][       2:0] lsq_issue_sdb_credit_i,
    input logic [NumCtx-1:0]             lsq_issue_sdb_shared_i,
    input logic [NumCtx-1:0]             lsq_issue_sdb_wait_i,
    input logic [NumCtx-1:0]             xlu_issue_ready_i
);

  localparam int CountW = $clog2(Depth + 1);
  localparam int SharedCntW = $clog2(NumSharedRegs + 1);

  typedef logic [NumPregs-1:0] preg_vec_t;
  typedef preg_t [NumArchRegs-1:0] map_t;

  logic [NumCtx-1:0] crack_take;
  rob_alloc_t alloc;
  uop_t uop;
  logic rs_valid;
  logic lsq_valid;
  logic xlu_valid;
  preg_alloc_t lg_alloc;
  logic [NumCtx-1:0] cfg_stall;
  logic [NumCtx-1:0] rob_full;
  commit_t [NumCtx-1:0] commit;

  sph_issue_rename u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_all_ctx_i         (cfg_all_ctx_i),
      .crack_valid_i         (crack_valid_i),
      .crack_i               (crack_i),
      .crack_take_o          (crack_take),
      .ctu_issue_rob_tail_i  (ctu_issue_rob_tail_i),
      .ctu_issue_rob_full_i  (rob_full),
      .issue_ctu_alloc_o     (alloc),
      .ctu_all_commit_i      (commit),
      .flush_i               (flush_i),
      .ctu_all_epoch_i       (ctu_all_epoch_i),
      .issue_all_uop_o       (uop),
      .issue_rs_valid_o      (rs_valid),
      .rs_issue_ready_i      (rs_issue_ready_i),
      .rs_issue_shared_i     (rs_issue_shared_i),
      .rs_issue_wait_i       (rs_issue_wait_i),
      .issue_lg_alloc_o      (lg_alloc),
      .issue_lsq_valid_o     (lsq_valid),
      .lsq_issue_sdb_credit_i(lsq_issue_sdb_credit_i),
      .lsq_issue_sdb_shared_i(lsq_issue_sdb_shared_i),
      .lsq_issue_sdb_wait_i  (lsq_issue_sdb_wait_i),
      .issue_xlu_valid_o     (xlu_valid),
      .xlu_issue_ready_i     (xlu_issue_ready_i),
      .issue_cfg_stall_o     (cfg_stall)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Rename only the registers of the map
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      assume (int'(crack_i[c].vd) < NumArchRegs);
    end
  end

  // Hold the configuration after reset, with caps that fit the pool
  ctx_cfg_t [NumCtx-1:0] cfg_q;
  logic cfg_seen_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_all_ctx_i;
    cfg_seen_q <= rst_ni;
  end

  always_comb begin
    if (started_q) assume (cfg_all_ctx_i == cfg_q);
    for (int c = 0; c < NumCtx; c++) begin
      assume (int'(cfg_all_ctx_i[c].preg_shared_cap) <= NumSharedRegs);
    end
  end

  // Model the reorder buffer as a queue of renamed destinations per context
  // Entry 0 is the oldest. Micro-ops without a destination change no map, so they are left out
  // and committed as free commit_other_i entries. A commit carries the committed mapping of its
  // register as old_vd, which equals the old_vd given at allocation because the allocation
  // check ties that to the speculative map and every older micro-op has committed by then.
  logic [NumCtx-1:0][CountW-1:0] count_q;
  areg_t [NumCtx-1:0][Depth-1:0] entry_arch_q;
  preg_t [NumCtx-1:0][Depth-1:0] entry_vd_q;
  map_t [NumCtx-1:0] commit_map_q;

  logic [NumCtx-1:0] stage_here;
  logic [NumCtx-1:0] stage_vd;
  logic [NumCtx-1:0] enqueue;
  logic [NumCtx-1:0] dequeue;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      stage_here[c] = alloc.valid && (alloc.ctx == ctx_t'(c));
      stage_vd[c] = stage_here[c] && alloc.vd_valid;
      enqueue[c] = stage_vd[c] && !flush_i[c];
      dequeue[c] = commit_i[c] && (count_q[c] != '0);
      rob_full[c] = rob_full_i[c] || ((int'(count_q[c]) + int'(stage_here[c])) >= Depth);

      // Commit the oldest destination, or any micro-op without one
      commit[c] = commit_other_i[c];
      commit[c].vd_valid = 1'b0;
      if (dequeue[c]) begin
        commit[c].valid = 1'b1;
        commit[c].vd_valid = 1'b1;
        commit[c].arch_vd = entry_arch_q[c][0];
        commit[c].vd = entry_vd_q[c][0];
        commit[c].old_vd = commit_map_q[c][entry_arch_q[c][0]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [CountW-1:0] left;

      left = count_q[c] - CountW'(dequeue[c]);
      if (!rst_ni) begin
        count_q[c] <= '0;
        for (int v = 0; v < NumArchRegs; v++) begin
          commit_map_q[c][v] <= preg_t'(c * PrivRegsPerCtx + v);
        end
      end else begin
        if (dequeue[c]) begin
          commit_map_q[c][entry_arch_q[c][0]] <= entry_vd_q[c][0];
          for (int k = 0; k < Depth - 1; k++) begin
            entry_arch_q[c][k] <= entry_arch_q[c][k+1];
            entry_vd_q[c][k]   <= entry_vd_q[c][k+1];
          end
        end
        if (enqueue[c]) begin
          entry_arch_q[c][left] <= alloc.arch_vd;
          entry_vd_q[c][left]   <= alloc.vd;
        end
        count_q[c] <= flush_i[c] ? '0 : left + CountW'(enqueue[c]);
      end
    end
  end

  // Collect the owners of every register
  // An owner is an entry of a committed map, a destination in flight (queue or dispatch stage)
  // or a free list. dup marks a register reached twice.
  preg_vec_t free_regs;
  preg_vec_t [NumCtx-1:0] owned_regs;
  preg_vec_t [NumCtx-1:0] committed_regs;
  preg_vec_t [NumCtx-1:0] foreign_regs;
  preg_vec_t owned_any;
  preg_vec_t dup;
  logic range_ok;
  map_t [NumCtx-1:0] spec_map;
  logic [NumCtx-1:0] stage_old_ok;
  logic [NumCtx-1:0][SharedCntW-1:0] shared_held;
  logic [NumCtx-1:0][SharedCntW-1:0] shared_committed;

  always_comb begin
    preg_vec_t seen;
    preg_vec_t hit;

    seen = '0;
    dup = '0;
    range_ok = 1'b1;
    for (int p = 0; p < NumPregs; p++) begin
      if (p >= SharedBase) begin
        free_regs[p] = u_dut.shared_free_q[p-SharedBase];
      end else begin
        free_regs[p] = u_dut.priv_free_q[p/PrivRegsPerCtx][p%PrivRegsPerCtx];
      end
    end

    for (int c = 0; c < NumCtx; c++) begin
      committed_regs[c] = '0;
      for (int v = 0; v < NumArchRegs; v++) begin
        hit = preg_vec_t'(1) << commit_map_q[c][v];
        range_ok = range_ok && (int'(commit_map_q[c][v]) < NumPregs);
        dup = dup | (seen & hit);
        seen = seen | hit;
        committed_regs[c] = committed_regs[c] | hit;
      end
      owned_regs[c] = committed_regs[c];

      // Destinations in flight, folded into the speculative map in order
      spec_map[c]   = commit_map_q[c];
      for (int k = 0; k < Depth; k++) begin
        if (k < int'(count_q[c])) begin
          hit = preg_vec_t'(1) << entry_vd_q[c][k];
          range_ok = range_ok && (int'(entry_vd_q[c][k]) < NumPregs) &&
              (int'(entry_arch_q[c][k]) < NumArchRegs);
          dup = dup | (seen & hit);
          seen = seen | hit;
          owned_regs[c] = owned_regs[c] | hit;
          spec_map[c][entry_arch_q[c][k]] = entry_vd_q[c][k];
        end
      end
      stage_old_ok[c] = 1'b1;
      if (stage_vd[c]) begin
        hit = preg_vec_t'(1) << alloc.vd;
        range_ok = range_ok && (int'(alloc.vd) < NumPregs) && (int'(alloc.arch_vd) < NumArchRegs);
        dup = dup | (seen & hit);
        seen = seen | hit;
        owned_regs[c] = owned_regs[c] | hit;
        stage_old_ok[c] = (alloc.old_vd == spec_map[c][alloc.arch_vd]);
        spec_map[c][alloc.arch_vd] = alloc.vd;
      end

      // Registers outside the context's own private range and the shared range
      foreign_regs[c] = '0;
      for (int p = 0; p < SharedBase; p++) begin
        foreign_regs[c][p] = (p / PrivRegsPerCtx) != c;
      end

      shared_held[c] = '0;
      shared_committed[c] = '0;
      for (int s = 0; s < NumSharedRegs; s++) begin
        shared_held[c] = shared_held[c] + SharedCntW'(owned_regs[c][SharedBase+s]);
        shared_committed[c] = shared_committed[c] + SharedCntW'(committed_regs[c][SharedBase+s]);
      end
    end
    owned_any = seen;
  end

  // Check that every register has exactly one owner
  always_comb begin
    if (rst_ni) begin
      assert (range_ok);
      assert (dup == '0);
      assert ((owned_any & free_regs) == '0);
      assert ((owned_any | free_regs) == '1);
      for (int c = 0; c < NumCtx; c++) begin
        assert ((owned_regs[c] & foreign_regs[c]) == '0);
      end
    end
  end

  // Check that rename reads the current map and keeps the shared cap
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        assert (stage_old_ok[c]);
        if (cfg_seen_q) assert (int'(shared_held[c]) <= int'(cfg_q[c].preg_shared_cap));
      end
    end
  end

  // Tie the model to the maps and lists so that induction holds
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        assert (int'(count_q[c]) + int'(stage_here[c]) <= Depth);
        assert (u_dut.rat_q[c] == spec_map[c]);
        assert (u_dut.commit_rat_q[c] == commit_map_q[c]);
        assert (u_dut.commit_priv_q[c] == committed_regs[c][c*PrivRegsPerCtx+:PrivRegsPerCtx]);
        assert (u_dut.commit_shared_q[c] == committed_regs[c][SharedBase+:NumSharedRegs]);
        assert (u_dut.own_shared_q[c] == owned_regs[c][SharedBase+:NumSharedRegs]);
        assert (u_dut.shared_count_q[c] == shared_held[c]);
        assert (u_dut.commit_shared_count_q[c] == shared_committed[c]);
        if (cfg_seen_q) begin
          assert (u_dut.shared_cap_q[c] == cfg_q[c].preg_shared_cap[SharedCntW-1:0]);
        end else begin
          assert (u_dut.shared_cap_q[c] == '0);
          assert (shared_held[c] == '0);
        end
      end
    end
  end

  // Show that both contexts can share the pool and flush with registers in flight
  always_comb begin
    if (rst_ni) begin
      cover ((shared_held[0] != '0) && (shared_held[1] != '0) && (u_dut.shared_free_q == '0));
      cover ((int'(count_q[0]) == PrivRegsPerCtx - NumArchRegs + NumSharedRegs) && flush_i[0]);
    end
  end

endmodule
