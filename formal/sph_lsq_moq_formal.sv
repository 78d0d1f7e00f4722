// Memory-order queue ordering proof harness

module sph_lsq_moq_formal
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
#(
    parameter int MaxBursts = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t cfg_i,
    input logic flush_i,
    input commit_t commit_i,
    input logic desc_valid_i,
    input mem_desc_t desc_i,
    input logic disp_valid_i,
    input uop_t disp_uop_i,
    input moq_ptr_t ag_ptr_i,
    input logic ag_busy_i,
    input uop_idx_t ag_uop_i,
    input logic ag_fault_i,
    input vl_t ag_fault_elem_i,
    input logic ag_fault_mis_i,
    input logic ag_cnt_valid_i,
    input uop_idx_t ag_cnt_uop_i,
    input row_cnt_t ag_cnt_rows_i,
    input row_cnt_t srt_rows_i,
    input logic srt_pop_i,
    input row_t srt_pop_row_i,
    input moq_idx_t srt_cnt_moq_i,
    input uop_idx_t srt_cnt_uop_i,
    input logic idx_sent_i,
    input moq_idx_t idx_sent_moq_i,
    input uop_idx_t idx_sent_uop_i,
    input row_t idx_sent_row_i,
    input logic idx_fault_i,
    input moq_idx_t idx_fault_moq_i,
    input vl_t idx_fault_elem_i,
    input logic idx_fault_mis_i,
    input logic st_fault_i,
    input moq_idx_t st_fault_moq_i,
    input vl_t st_fault_elem_i,
    input logic st_fault_mis_i,
    input moq_idx_t [NumPorts-1:0] look_moq_i,
    input uop_idx_t [NumPorts-1:0] look_uop_i,
    input rd_line_done_t [NumPorts-1:0] line_done_i,
    input logic sdb_look_ready_i,
    input moq_idx_t drain_look_moq_i,
    input logic drain_uop_done_i,
    input moq_idx_t drain_uop_moq_i,
    input logic burst_inc_i,
    input moq_idx_t burst_inc_moq_i,
    input logic [NumPorts-1:0] burst_dec_i,
    input moq_idx_t [NumPorts-1:0] burst_dec_moq_i,
    input logic wk_mask_ready_i,
    input logic [MaxElemsPerReg-1:0] wk_mask_i,
    input logic rpt_grant_i
);

  localparam int N = MoqEntries;
  localparam int OutW = $clog2(MaxBursts + 1);

  logic desc_ready;
  moq_idx_t moq_tail;
  moq_ptr_t head;
  moq_ptr_t tail;
  moq_ptr_t commit;
  moq_ptr_t flush_tail;
  vl_t [MoqEntries-1:0] ent_wf;
  mem_desc_t [MoqEntries-1:0] ent_desc;
  logic [MoqEntries-1:0] ent_ready;
  logic [MoqEntries-1:0] ent_blocked;
  logic [MoqEntries-1:0][UopsPerInsn-1:0] ent_disp;
  rob_idx_t [MoqEntries-1:0][UopsPerInsn-1:0] ent_rob;
  logic [MoqEntries-1:0][MoqEntries-1:0] ent_block;
  logic [MoqEntries-1:0] ent_unfinished;
  logic [MoqEntries-1:0] ent_known;
  addr_t [MoqEntries-1:0] ent_lo;
  addr_t [MoqEntries-1:0] ent_hi;
  rd_info_t [NumPorts-1:0] look_info;
  moq_idx_t sdb_look_moq;
  uop_idx_t sdb_look_uop;
  st_desc_t drain_info;
  rob_idx_t wk_rob;
  logic rpt_valid;
  logic rpt_post;
  logic rpt_done;
  lsq_done_t rpt_done_data;
  row_post_t [NumLg-1:0] rpt_post_data;
  logic fof_valid;
  logic fof_trap;
  vl_t fof_vl;
  sph_lsq_moq u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .flush_i(flush_i),
      .commit_i(commit_i),
      .desc_valid_i(desc_valid_i),
      .desc_i(desc_i),
      .desc_ready_o(desc_ready),
      .moq_tail_o(moq_tail),
      .disp_valid_i(disp_valid_i),
      .disp_uop_i(disp_uop_i),
      .head_o(head),
      .tail_o(tail),
      .commit_o(commit),
      .flush_tail_o(flush_tail),
      .ent_wf_o(ent_wf),
      .ent_desc_o(ent_desc),
      .ent_ready_o(ent_ready),
      .ent_blocked_o(ent_blocked),
      .ent_disp_o(ent_disp),
      .ent_rob_o(ent_rob),
      .ent_block_o(ent_block),
      .ent_unfinished_o(ent_unfinished),
      .ent_known_o(ent_known),
      .ent_lo_o(ent_lo),
      .ent_hi_o(ent_hi),
      .ag_ptr_i(ag_ptr_i),
      .ag_busy_i(ag_busy_i),
      .ag_uop_i(ag_uop_i),
      .ag_fault_i(ag_fault_i),
      .ag_fault_elem_i(ag_fault_elem_i),
      .ag_fault_mis_i(ag_fault_mis_i),
      .ag_cnt_valid_i(ag_cnt_valid_i),
      .ag_cnt_uop_i(ag_cnt_uop_i),
      .ag_cnt_rows_i(ag_cnt_rows_i),
      .srt_rows_i(srt_rows_i),
      .srt_pop_i(srt_pop_i),
      .srt_pop_row_i(srt_pop_row_i),
      .srt_cnt_moq_i(srt_cnt_moq_i),
      .srt_cnt_uop_i(srt_cnt_uop_i),
      .idx_sent_i(idx_sent_i),
      .idx_sent_moq_i(idx_sent_moq_i),
      .idx_sent_uop_i(idx_sent_uop_i),
      .idx_sent_row_i(idx_sent_row_i),
      .idx_fault_i(idx_fault_i),
      .idx_fault_moq_i(idx_fault_moq_i),
      .idx_fault_elem_i(idx_fault_elem_i),
      .idx_fault_mis_i(idx_fault_mis_i),
      .st_fault_i(st_fault_i),
      .st_fault_moq_i(st_fault_moq_i),
      .st_fault_elem_i(st_fault_elem_i),
      .st_fault_mis_i(st_fault_mis_i),
      .look_moq_i(look_moq_i),
      .look_uop_i(look_uop_i),
      .look_info_o(look_info),
      .line_done_i(line_done_i),
      .sdb_look_moq_o(sdb_look_moq),
      .sdb_look_uop_o(sdb_look_uop),
      .sdb_look_ready_i(sdb_look_ready_i),
      .drain_look_moq_i(drain_look_moq_i),
      .drain_info_o(drain_info),
      .drain_uop_done_i(drain_uop_done_i),
      .drain_uop_moq_i(drain_uop_moq_i),
      .burst_inc_i(burst_inc_i),
      .burst_inc_moq_i(burst_inc_moq_i),
      .burst_dec_i(burst_dec_i),
      .burst_dec_moq_i(burst_dec_moq_i),
      .wk_rob_o(wk_rob),
      .wk_mask_ready_i(wk_mask_ready_i),
      .wk_mask_i(wk_mask_i),
      .rpt_valid_o(rpt_valid),
      .rpt_post_o(rpt_post),
      .rpt_done_o(rpt_done),
      .rpt_done_data_o(rpt_done_data),
      .rpt_post_data_o(rpt_post_data),
      .rpt_grant_i(rpt_grant_i),
      .fof_valid_o(fof_valid),
      .fof_trap_o(fof_trap),
      .fof_vl_o(fof_vl)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Place every entry relative to the head
  moq_idx_t head_idx;
  moq_idx_t commit_idx;
  moq_ptr_t occupancy;
  moq_idx_t [N-1:0] rel;
  logic [N-1:0] in_queue;
  logic [N-1:0] before_commit;
  logic [N-1:0] is_load;
  logic [N-1:0] is_store;
  logic [N-1:0] is_fence;
  logic [N-1:0] ranged;

  assign head_idx   = head[MoqW-1:0];
  assign commit_idx = commit[MoqW-1:0];
  assign occupancy  = tail - head;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      rel[i] = moq_idx_t'(i) - head_idx;
      in_queue[i] = moq_ptr_t'(rel[i]) < occupancy;
      before_commit[i] = moq_ptr_t'(rel[i]) < moq_ptr_t'(commit - head);
      is_fence[i] = ent_desc[i].mode == MemFence;
      is_store[i] = ent_desc[i].store && !is_fence[i];
      is_load[i] = !ent_desc[i].store && !is_fence[i];
      ranged[i] = ent_desc[i].mode inside {MemUnit, MemWhole, MemMask};
    end
  end

  // Count the bursts of every store that still wait for their B
  logic [N-1:0][OutW-1:0] open_q;
  logic [N-1:0][3:0] store_commits_q;
  logic alloc;
  logic commit_mem;

  assign alloc = desc_valid_i && desc_ready;
  assign commit_mem = commit_i.valid && commit_i.mem && (commit != tail);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
      store_commits_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        logic [OutW-1:0] count;

        count = open_q[i];
        if (burst_inc_i && (burst_inc_moq_i == moq_idx_t'(i))) count = count + 1'b1;
        for (int p = 0; p < NumPorts; p++) begin
          if (burst_dec_i[p] && (burst_dec_moq_i[p] == moq_idx_t'(i))) count = count - 1'b1;
        end
        open_q[i] <= count;
        if (commit_mem && commit_i.store && (commit_idx == moq_idx_t'(i))) begin
          store_commits_q[i] <= store_commits_q[i] + 1'b1;
        end
        if (alloc && (moq_tail == moq_idx_t'(i))) begin
          open_q[i] <= '0;
          store_commits_q[i] <= '0;
        end
      end
    end
  end

  // Keep the neighbours to their part of the protocol
  // A memory micro-op commits only after its walker has reported it, and the last one only after
  // both walkers have left its entry. The store drain opens bursts only for committed stores
  // that are unfinished, and every B closes one open burst.
  moq_ptr_t load_rel;
  moq_ptr_t store_rel;
  moq_ptr_t own_rel;
  moq_ptr_t commit_rel;

  assign load_rel   = u_dut.u_load_walk.wk_q - head;
  assign store_rel  = u_dut.u_store_walk.wk_q - head;
  assign commit_rel = commit - head;
  assign own_rel    = is_store[commit_idx] ? store_rel : load_rel;

  always_comb begin
    if (rst_ni) begin
      if (commit_mem) begin
        assume (ent_ready[commit_idx]);
        assume (int'(store_commits_q[commit_idx]) < UopsPerInsn);
        assume (commit_rel <= own_rel);
        if (commit_i.last) assume ((commit_rel < load_rel) && (commit_rel < store_rel));
      end
      if (burst_inc_i) begin
        assume (in_queue[burst_inc_moq_i] && ent_ready[burst_inc_moq_i]);
        assume (is_store[burst_inc_moq_i] && ent_unfinished[burst_inc_moq_i]);
        assume (before_commit[burst_inc_moq_i] || (store_commits_q[burst_inc_moq_i] != '0));
        assume (int'(open_q[burst_inc_moq_i]) < MaxBursts);
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (burst_dec_i[p]) assume (open_q[burst_dec_moq_i[p]] != '0);
        for (int q = 0; q < p; q++) begin
          if (burst_dec_i[p] && burst_dec_i[q]) assume (burst_dec_moq_i[p] != burst_dec_moq_i[q]);
        end
      end
    end
  end

  // Check that a ready load is held by every older conflicting store or fence
  // A store is unfinished while the queue says so or any of its bursts waits for its B. The
  // block row covers every older store that the range meets, finished or not.
  logic [N-1:0][N-1:0] meets;
  logic [N-1:0][N-1:0] conflict;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      for (int i = 0; i < N; i++) begin
        meets[j][i] = in_queue[j] && ent_ready[j] && is_load[j] && in_queue[i] && ent_ready[i] &&
            (rel[i] < rel[j]) && (is_fence[i] || (is_store[i] && (!ranged[i] || !ranged[j] ||
            ((ent_lo[j] < ent_hi[i]) && (ent_lo[i] < ent_hi[j])))));
        conflict[j][i] = meets[j][i] && (is_fence[i] || ent_unfinished[i] || (open_q[i] != '0));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int j = 0; j < N; j++) begin
        for (int i = 0; i < N; i++) begin
          if (meets[j][i]) assert (ent_block[j][i]);
          if (conflict[j][i]) assert (ent_unfinished[i] && ent_blocked[j]);
        end
      end
    end
  end

  // Check that a store leaves the queue only after every B
  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < N; i++) begin
        if (!in_queue[i]) assert (open_q[i] == '0);
      end
    end
  end

  // Check that a fence completes only after every older store is done
  moq_idx_t walk_idx;
  logic fence_done;

  assign walk_idx = u_dut.u_load_walk.wk_q[MoqW-1:0];
  assign fence_done = u_dut.load_grant && rpt_done && in_queue[walk_idx] && ent_ready[walk_idx] &&
      is_fence[walk_idx];

  always_comb begin
    if (rst_ni && fence_done) begin
      for (int i = 0; i < N; i++) begin
        if (in_queue[i] && (rel[i] < rel[walk_idx])) begin
          assert (open_q[i] == '0);
          assert (!(is_store[i] && ent_unfinished[i]));
        end
      end
    end
  end

  // Show that a load waits on a store's B and that a fence completes
  always_comb begin
    if (rst_ni) begin
      cover (|conflict && (open_q != '0));
      cover (fence_done && (occupancy > 2'd1));
    end
  end

  // Tie the model to the entries so that induction holds
  moq_idx_t store_idx;

  assign store_idx = u_dut.u_store_walk.wk_q[MoqW-1:0];
  moq_idx_t stage_b_idx;
  moq_idx_t stage_c_idx;

  assign stage_b_idx = u_dut.b_idx_q;
  assign stage_c_idx = u_dut.c_idx_q;

  always_comb begin
    if (rst_ni) begin
      assert (occupancy <= moq_ptr_t'(N));
      assert (moq_ptr_t'(commit - head) <= occupancy);
      assert (load_rel <= occupancy);
      assert (store_rel <= occupancy);
      assert (commit_rel <= load_rel);
      assert (commit_rel <= store_rel);
      if (u_dut.b_valid_q) begin
        assert (in_queue[stage_b_idx] && !u_dut.ready_q[stage_b_idx]);
        assert (moq_ptr_t'(rel[stage_b_idx]) == occupancy - 1'b1);
      end
      if (u_dut.c_valid_q) begin
        assert (in_queue[stage_c_idx] && !u_dut.ready_q[stage_c_idx]);
        if (u_dut.b_valid_q) begin
          assert (rel[stage_c_idx] + 1'b1 == rel[stage_b_idx]);
        end else begin
          assert (moq_ptr_t'(rel[stage_c_idx]) == occupancy - 1'b1);
        end
      end
      for (int i = 0; i < N; i++) begin
        assert (u_dut.valid_q[i] == in_queue[i]);
        assert (u_dut.bursts_q[i] == BurstCntW'(open_q[i]));
        if (in_queue[i] && !u_dut.ready_q[i]) begin
          assert ((u_dut.b_valid_q && (stage_b_idx == moq_idx_t'(i))) ||
                  (u_dut.c_valid_q && (stage_c_idx == moq_idx_t'(i))));
        end
        if (open_q[i] != '0) assert (is_store[i] && ent_ready[i]);
        if (in_queue[i]) begin
          assert (u_dut.cuops_q[i] == store_commits_q[i]);
          assert (before_commit[i] == (u_dut.committed_q[i] || u_dut.keep_q[i]));
        end
        if (in_queue[i] && (moq_ptr_t'(rel[i]) > moq_ptr_t'(commit - head))) begin
          assert ((store_commits_q[i] == '0) && (open_q[i] == '0));
        end
        if (in_queue[i] && !before_commit[i] && (open_q[i] != '0))
          assert (store_commits_q[i] != '0);
      end
      if (u_dut.u_load_walk.wk_state_q != '0) begin
        assert ((load_rel < occupancy) && ent_ready[walk_idx] && is_load[walk_idx]);
      end
      if (u_dut.u_store_walk.wk_state_q != '0) begin
        assert ((store_rel < occupancy) && ent_ready[store_idx] && is_store[store_idx]);
      end
    end
  end

endmodule
