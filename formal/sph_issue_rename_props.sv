// Rename ownership properties

// The checker keeps its own committed maps and destinations in flight, and uses the reset both
// to clear them and to disable its properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sph_issue_rename_props
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t   [NumCtx-1:0] cfg_all_ctx_i,
    input rob_alloc_t              issue_ctu_alloc_o,
    input commit_t    [NumCtx-1:0] ctu_all_commit_i,
    input logic       [NumCtx-1:0] flush_i,

    input preg_t [       NumCtx-1:0][   NumArchRegs-1:0] rat_q,
    input preg_t [       NumCtx-1:0][   NumArchRegs-1:0] commit_rat_q,
    input logic  [       NumCtx-1:0][PrivRegsPerCtx-1:0] priv_free_q,
    input logic  [NumSharedRegs-1:0]                     shared_free_q
);

  localparam int CountW = RobW + 1;
  localparam int SharedCntW = $clog2(NumSharedRegs + 1);

  typedef logic [NumPregs-1:0] preg_vec_t;
  typedef preg_t [NumArchRegs-1:0] map_t;

  logic [NumCtx-1:0][CountW-1:0] count_q;
  areg_t [NumCtx-1:0][RobEntries-1:0] entry_arch_q;
  preg_t [NumCtx-1:0][RobEntries-1:0] entry_vd_q;
  preg_t [NumCtx-1:0][RobEntries-1:0] entry_old_q;
  map_t [NumCtx-1:0] commit_map_q;
  logic [NumCtx-1:0][1:0][SharedCntW-1:0] cap_q;

  logic [NumCtx-1:0] stage_here;
  logic [NumCtx-1:0] enqueue;
  logic [NumCtx-1:0] dequeue;
  logic [NumCtx-1:0] commit_match;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      stage_here[c] = issue_ctu_alloc_o.valid && (issue_ctu_alloc_o.ctx == ctx_t'(c));
      enqueue[c] = stage_here[c] && issue_ctu_alloc_o.vd_valid && !flush_i[c];
      dequeue[c] = ctu_all_commit_i[c].valid && ctu_all_commit_i[c].vd_valid;
      commit_match[c] = (count_q[c] != '0) &&
          (ctu_all_commit_i[c].arch_vd == entry_arch_q[c][0]) &&
          (ctu_all_commit_i[c].vd == entry_vd_q[c][0]) &&
          (ctu_all_commit_i[c].old_vd == entry_old_q[c][0]);
    end
  end

  // Follow the destinations in flight and the committed maps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      cap_q   <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        for (int v = 0; v < NumArchRegs; v++) begin
          commit_map_q[c][v] <= preg_t'(c * PrivRegsPerCtx + v);
        end
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [CountW-1:0] left;

        cap_q[c] <= {cap_q[c][0], cfg_all_ctx_i[c].preg_shared_cap[SharedCntW-1:0]};
        if (dequeue[c]) begin
          commit_map_q[c][ctu_all_commit_i[c].arch_vd] <= ctu_all_commit_i[c].vd;
          for (int k = 0; k < RobEntries - 1; k++) begin
            entry_arch_q[c][k] <= entry_arch_q[c][k+1];
            entry_vd_q[c][k]   <= entry_vd_q[c][k+1];
            entry_old_q[c][k]  <= entry_old_q[c][k+1];
          end
        end
        left = count_q[c] - CountW'(dequeue[c] && (count_q[c] != '0));
        count_q[c] <= flush_i[c] ? '0 : left + CountW'(enqueue[c]);
        if (enqueue[c]) begin
          entry_arch_q[c][left] <= issue_ctu_alloc_o.arch_vd;
          entry_vd_q[c][left]   <= issue_ctu_alloc_o.vd;
          entry_old_q[c][left]  <= issue_ctu_alloc_o.old_vd;
        end
      end
    end
  end

  // Collect the owners of every register
  preg_vec_t free_regs;
  preg_vec_t [NumCtx-1:0] owned_regs;
  preg_vec_t [NumCtx-1:0] foreign_regs;
  preg_vec_t owned_any;
  preg_vec_t dup;
  map_t [NumCtx-1:0] spec_map;
  logic [NumCtx-1:0] stage_old_ok;
  logic [NumCtx-1:0][SharedCntW-1:0] shared_held;

  always_comb begin
    preg_vec_t seen;
    preg_vec_t hit;

    seen = '0;
    dup  = '0;
    for (int p = 0; p < NumPregs; p++) begin
      if (p >= SharedBase) begin
        free_regs[p] = shared_free_q[p-SharedBase];
      end else begin
        free_regs[p] = priv_free_q[p/PrivRegsPerCtx][p%PrivRegsPerCtx];
      end
    end

    for (int c = 0; c < NumCtx; c++) begin
      owned_regs[c]   = '0;
      stage_old_ok[c] = 1'b1;
      for (int v = 0; v < NumArchRegs; v++) begin
        hit = preg_vec_t'(1) << commit_map_q[c][v];
        dup = dup | (seen & hit);
        seen = seen | hit;
        owned_regs[c] = owned_regs[c] | hit;
      end

      spec_map[c] = commit_map_q[c];
      for (int k = 0; k < RobEntries; k++) begin
        if (k < int'(count_q[c])) begin
          hit = preg_vec_t'(1) << entry_vd_q[c][k];
          dup = dup | (seen & hit);
          seen = seen | hit;
          owned_regs[c] = owned_regs[c] | hit;
          spec_map[c][entry_arch_q[c][k]] = entry_vd_q[c][k];
        end
      end
      if (stage_here[c] && issue_ctu_alloc_o.vd_valid) begin
        hit = preg_vec_t'(1) << issue_ctu_alloc_o.vd;
        dup = dup | (seen & hit);
        seen = seen | hit;
        owned_regs[c] = owned_regs[c] | hit;
        stage_old_ok[c] = (issue_ctu_alloc_o.old_vd == spec_map[c][issue_ctu_alloc_o.arch_vd]);
        spec_map[c][issue_ctu_alloc_o.arch_vd] = issue_ctu_alloc_o.vd;
      end

      foreign_regs[c] = '0;
      for (int p = 0; p < SharedBase; p++) begin
        foreign_regs[c][p] = (p / PrivRegsPerCtx) != c;
      end

      shared_held[c] = '0;
      for (int s = 0; s < NumSharedRegs; s++) begin
        shared_held[c] = shared_held[c] + SharedCntW'(owned_regs[c][SharedBase+s]);
      end
    end
    owned_any = seen;
  end

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (dup == '0) && ((owned_any & free_regs) == '0) && ((owned_any | free_regs) == '1));

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    logic shared_alloc;

    assign shared_alloc = stage_here[c] && issue_ctu_alloc_o.vd_valid &&
        (issue_ctu_alloc_o.vd >= preg_t'(SharedBase));

    a_private_own :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (owned_regs[c] & foreign_regs[c]) == '0);
    a_old_vd_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_old_ok[c]);
    a_commit_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dequeue[c] |-> commit_match[c]);
    a_maps_follow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (rat_q[c] == spec_map[c]) && (commit_rat_q[c] == commit_map_q[c]));
    a_shared_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shared_alloc |-> (shared_held[c] <= cap_q[c][1]));
  end

endmodule

bind sph_issue_rename sph_issue_rename_props u_issue_rename_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_all_ctx_i    (cfg_all_ctx_i),
    .issue_ctu_alloc_o(issue_ctu_alloc_o),
    .ctu_all_commit_i (ctu_all_commit_i),
    .flush_i          (flush_i),
    .rat_q            (rat_q),
    .commit_rat_q     (commit_rat_q),
    .priv_free_q      (priv_free_q),
    .shared_free_q    (shared_free_q)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
