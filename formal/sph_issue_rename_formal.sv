// Rename ownership proof harness

module sph_issue_rename_formal
  import sph_pkg::*;
  import sph_issue_pkg::*;
#(
    parameter int Depth = RobEntries,
    parameter logic [NumCtx-1:0] Active = '1,
    parameter int ArchUsed = NumArchRegs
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
  localparam int IdxW = $clog2(Depth);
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

  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Keep the inactive contexts idle and rename only the first ArchUsed registers
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      assume (int'(crack_i[c].vd) < ArchUsed);
      if (!Active[c]) begin
        assume (!crack_valid_i[c]);
        assume (!commit_i[c]);
        assume (!commit_other_i[c].valid);
        assume (!flush_i[c]);
      end
    end
  end

  // Hold the configuration after reset
  // The caps are then fixed, so that a shared allocation can be checked against them.
  ctx_cfg_t [NumCtx-1:0] cfg_q;
  logic cfg_seen_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_all_ctx_i;
    cfg_seen_q <= rst_ni;
  end

  always_comb begin
    if (started_q) assume (cfg_all_ctx_i == cfg_q);
  end

  // Model the reorder buffer as a ring of renamed destinations per context
  // Micro-ops without a destination change no map, so the ring leaves them out and commits them
  // as free commit_other_i entries. A commit carries the committed mapping of its register as
  // old_vd. That is the old_vd given at allocation, because the allocation check below ties it
  // to the speculative map and every older micro-op has committed by then.
  logic [NumCtx-1:0][IdxW-1:0] head_q;
  logic [NumCtx-1:0][IdxW-1:0] tail_q;
  logic [NumCtx-1:0][CountW-1:0] count_q;
  logic [NumCtx-1:0][Depth-1:0] live_q;
  areg_t [NumCtx-1:0][Depth-1:0] entry_arch_q;
  preg_t [NumCtx-1:0][Depth-1:0] entry_vd_q;
  map_t [NumCtx-1:0] commit_map_q;
  map_t [NumCtx-1:0] spec_map_q;

  logic [NumCtx-1:0] stage_here;
  logic [NumCtx-1:0] stage_vd;
  logic [NumCtx-1:0] enqueue;
  logic [NumCtx-1:0] dequeue;
  areg_t [NumCtx-1:0] head_arch;
  preg_t [NumCtx-1:0] head_vd;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      stage_here[c] = alloc.valid && (alloc.ctx == ctx_t'(c));
      stage_vd[c] = stage_here[c] && alloc.vd_valid;
      enqueue[c] = stage_vd[c] && !flush_i[c];
      dequeue[c] = commit_i[c] && (count_q[c] != '0);
      head_arch[c] = entry_arch_q[c][head_q[c]];
      head_vd[c] = entry_vd_q[c][head_q[c]];
      rob_full[c] = rob_full_i[c] || ((int'(count_q[c]) + int'(stage_here[c])) >= Depth);

      // Commit the oldest destination, or any micro-op without one
      commit[c] = commit_other_i[c];
      commit[c].vd_valid = 1'b0;
      if (dequeue[c]) begin
        commit[c].valid = 1'b1;
        commit[c].vd_valid = 1'b1;
        commit[c].arch_vd = head_arch[c];
        commit[c].vd = head_vd[c];
        commit[c].old_vd = commit_map_q[c][head_arch[c]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      map_t committed;

      committed = commit_map_q[c];
      if (dequeue[c]) committed[head_arch[c]] = head_vd[c];

      if (!rst_ni) begin
        head_q[c]  <= '0;
        tail_q[c]  <= '0;
        count_q[c] <= '0;
        live_q[c]  <= '0;
        for (int v = 0; v < NumArchRegs; v++) begin
          commit_map_q[c][v] <= preg_t'(c * PrivRegsPerCtx + v);
          spec_map_q[c][v]   <= preg_t'(c * PrivRegsPerCtx + v);
        end
      end else begin
        commit_map_q[c] <= committed;
        if (flush_i[c]) begin
          head_q[c]     <= tail_q[c];
          count_q[c]    <= '0;
          live_q[c]     <= '0;
          spec_map_q[c] <= committed;
        end else begin
          if (dequeue[c]) begin
            head_q[c] <= (head_q[c] == IdxW'(Depth - 1)) ? '0 : head_q[c] + IdxW'(1);
            live_q[c][head_q[c]] <= 1'b0;
          end
          if (enqueue[c]) begin
            tail_q[c] <= (tail_q[c] == IdxW'(Depth - 1)) ? '0 : tail_q[c] + IdxW'(1);
            live_q[c][tail_q[c]] <= 1'b1;
            entry_arch_q[c][tail_q[c]] <= alloc.arch_vd;
            entry_vd_q[c][tail_q[c]] <= alloc.vd;
            spec_map_q[c][alloc.arch_vd] <= alloc.vd;
          end
          count_q[c] <= count_q[c] - CountW'(dequeue[c]) + CountW'(enqueue[c]);
        end
      end
    end
  end

  // Collect the owners of every register
  // A register is owned by a committed map entry, by a destination in flight (the ring and
  // the dispatch stage) or by a free list. dup marks a register reached twice.
  preg_vec_t free_regs;
  preg_vec_t [NumCtx-1:0] owned_regs;
  preg_vec_t [NumCtx-1:0] committed_regs;
  preg_vec_t [NumCtx-1:0] foreign_regs;
  preg_vec_t owned_any;
  preg_vec_t dup;
  logic range_ok;
  map_t [NumCtx-1:0] spec_map;
  logic [NumCtx-1:0] stage_old_ok;
  logic [NumCtx-1:0] ring_ok;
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
      ring_ok[c] = 1'b1;

      // Committed map, whose entries past ArchUsed keep their reset value
      for (int v = 0; v < NumArchRegs; v++) begin
        if (v < ArchUsed) begin
          hit = preg_vec_t'(1) << commit_map_q[c][v];
          range_ok = range_ok && (commit_map_q[c][v] < preg_t'(NumPregs));
        end else begin
          hit = preg_vec_t'(1) << (c * PrivRegsPerCtx + v);
          range_ok = range_ok && (commit_map_q[c][v] == preg_t'(c * PrivRegsPerCtx + v)) &&
              (spec_map_q[c][v] == preg_t'(c * PrivRegsPerCtx + v));
        end
        dup = dup | (seen & hit);
        seen = seen | hit;
        committed_regs[c] = committed_regs[c] | hit;
      end
      owned_regs[c] = committed_regs[c];

      // Destinations in flight
      for (int k = 0; k < Depth; k++) begin
        logic [IdxW:0] offset;

        offset = (k >= int'(head_q[c])) ? (IdxW + 1)'(k - int'(head_q[c])) :
            (IdxW + 1)'(k + Depth - int'(head_q[c]));
        ring_ok[c] = ring_ok[c] && (live_q[c][k] == (CountW'(offset) < count_q[c]));
        if (live_q[c][k]) begin
          hit = preg_vec_t'(1) << entry_vd_q[c][k];
          range_ok = range_ok && (entry_vd_q[c][k] < preg_t'(NumPregs)) &&
              (int'(entry_arch_q[c][k]) < ArchUsed);
          dup = dup | (seen & hit);
          seen = seen | hit;
          owned_regs[c] = owned_regs[c] | hit;
        end
      end
      spec_map[c] = spec_map_q[c];
      stage_old_ok[c] = 1'b1;
      if (stage_vd[c]) begin
        hit = preg_vec_t'(1) << alloc.vd;
        range_ok = range_ok && (alloc.vd < preg_t'(NumPregs)) && (int'(alloc.arch_vd) < ArchUsed);
        dup = dup | (seen & hit);
        seen = seen | hit;
        owned_regs[c] = owned_regs[c] | hit;
        stage_old_ok[c] = (alloc.old_vd == spec_map_q[c][alloc.arch_vd]);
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

  // Check that rename reads the current map and respects the shared cap
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        assert (stage_old_ok[c]);
        if (cfg_seen_q) assert (shared_held[c] <= SharedCntW'(cfg_q[c].preg_shared_cap));
      end
    end
  end

  // Tie the model to the maps and lists so that induction holds
  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        assert (u_dut.rat_q[c] == spec_map[c]);
        assert (u_dut.commit_rat_q[c] == commit_map_q[c]);
        assert ((int'(count_q[c]) + int'(stage_here[c])) <= Depth);
        assert (tail_q[c] < IdxW'(Depth));
        assert (head_q[c] < IdxW'(Depth));
        assert (ring_ok[c]);
        assert (int'(tail_q[c]) == (((int'(head_q[c]) + int'(count_q[c])) >= Depth) ?
                int'(head_q[c]) + int'(count_q[c]) - Depth : int'(head_q[c]) + int'(count_q[c])));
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

endmodule
