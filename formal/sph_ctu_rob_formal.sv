// Reorder buffer proof harness

module sph_ctu_rob_formal
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input rob_alloc_t                issue_rob_alloc_i,
    input lg_done_t   [   NumLg-1:0] lg_rob_done_i,
    input lsq_done_t                 lsq_rob_done_i,
    input xlu_done_t                 xlu_rob_done_i,
    input store_err_t [NumPorts-1:0] lsq_rob_store_err_i,
    input logic                      ctu_rob_flush_grant_i,
    input logic                      core_rob_cmpl_ready_i
);

  localparam int CountW = RobW + 1;
  localparam int SeqW = PregW;

  typedef logic [CoreTagW-1:0] tag_t;
  typedef logic [SeqW-1:0] seq_t;

  rob_idx_t rob_tail;
  logic rob_full;
  logic trap_req;
  flush_t flush;
  epoch_t epoch;
  commit_t commit;
  logic [ElemOpsW-1:0] elem_ops;
  logic cmpl_valid;
  core_cmpl_t cmpl;

  sph_ctu_rob u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctx_i                (ctx_t'(0)),
      .issue_rob_alloc_i    (issue_rob_alloc_i),
      .rob_issue_tail_o     (rob_tail),
      .rob_issue_full_o     (rob_full),
      .lg_rob_done_i        (lg_rob_done_i),
      .lsq_rob_done_i       (lsq_rob_done_i),
      .xlu_rob_done_i       (xlu_rob_done_i),
      .lsq_rob_store_err_i  (lsq_rob_store_err_i),
      .rob_ctu_trap_req_o   (trap_req),
      .rob_ctu_flush_o      (flush),
      .ctu_rob_flush_grant_i(ctu_rob_flush_grant_i),
      .rob_all_epoch_o      (epoch),
      .rob_all_commit_o     (commit),
      .rob_cfg_elem_ops_o   (elem_ops),
      .rob_core_cmpl_valid_o(cmpl_valid),
      .rob_core_cmpl_o      (cmpl),
      .core_rob_cmpl_ready_i(core_rob_cmpl_ready_i)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Model the occupancy and the program order
  rob_idx_t head_q;
  logic [CountW-1:0] count_q;
  seq_t alloc_seq_q;
  seq_t commit_seq_q;
  tag_t alloc_inst_q;
  logic alloc_mid_q;
  tag_t head_inst_q;
  logic [RobEntries-1:0] illegal_q;
  logic [RobEntries-1:0] fault_q;
  logic [RobEntries-1:0] lsq_wait_q;
  logic [RobEntries-1:0] held_q;
  logic fault_pend_q;

  logic flush_en;
  logic in_flight;
  logic alloc_hit;
  logic lsq_hit;
  logic fault_hit;
  rob_idx_t lsq_offset;
  logic fault_commit;
  logic alloc_held;
  logic inst_end;
  logic resp_push;
  logic resp_pop;
  tag_t next_inst;

  assign flush_en = flush.valid && ctu_rob_flush_grant_i;
  assign in_flight = issue_rob_alloc_i.valid && (issue_rob_alloc_i.ctx == ctx_t'(0));
  assign alloc_hit = in_flight && !flush_en;
  assign lsq_hit = lsq_rob_done_i.valid && (lsq_rob_done_i.ctx == ctx_t'(0)) &&
      (lsq_rob_done_i.epoch == epoch);
  assign fault_hit = lsq_hit && lsq_rob_done_i.fault;
  assign lsq_offset = lsq_rob_done_i.rob - head_q;
  assign fault_commit = commit.valid && fault_q[head_q];
  assign alloc_held = issue_rob_alloc_i.fof && !issue_rob_alloc_i.vset;
  assign inst_end = commit.valid && commit.last && !fault_commit && !held_q[head_q];
  assign resp_push = inst_end || flush_en;
  assign resp_pop = cmpl_valid && core_rob_cmpl_ready_i;
  assign next_inst = alloc_inst_q + tag_t'(alloc_mid_q);

  // Number micro-ops in vd and instructions in the tag, and respect full
  // An illegal instruction never reaches the LSQ, so it never waits for it. A fault-only-first
  // load keeps its tag for the vset entry that closes it.
  always_comb begin
    if (rst_ni && issue_rob_alloc_i.valid) begin
      assume (issue_rob_alloc_i.vd == alloc_seq_q);
      assume (issue_rob_alloc_i.tag == alloc_inst_q);
      assume (!(issue_rob_alloc_i.trap && issue_rob_alloc_i.wait_lsq));
      if (issue_rob_alloc_i.ctx == ctx_t'(0)) assume (count_q < CountW'(RobEntries));
      if (issue_rob_alloc_i.ctx == ctx_t'(0)) assume (issue_rob_alloc_i.epoch == epoch);
    end
  end

  // Report memory completion once, for a live entry that waits for it
  always_comb begin
    if (rst_ni && lsq_hit) begin
      assume (CountW'(lsq_offset) < count_q);
      assume (lsq_wait_q[lsq_rob_done_i.rob]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      alloc_seq_q  <= '0;
      commit_seq_q <= '0;
      alloc_inst_q <= '0;
      alloc_mid_q  <= 1'b0;
      head_inst_q  <= '0;
      fault_pend_q <= 1'b0;
    end else begin
      if (flush_en) begin
        head_q       <= head_q + rob_idx_t'(count_q);
        count_q      <= '0;
        commit_seq_q <= alloc_seq_q;
        alloc_inst_q <= next_inst;
        alloc_mid_q  <= 1'b0;
        head_inst_q  <= next_inst;
      end else begin
        head_q <= head_q + rob_idx_t'(commit.valid);
        count_q <= count_q + CountW'(alloc_hit) - CountW'(commit.valid);
        commit_seq_q <= commit_seq_q + seq_t'(commit.valid);
        if (alloc_hit) begin
          alloc_inst_q <= alloc_inst_q + tag_t'(issue_rob_alloc_i.last && !alloc_held);
          alloc_mid_q  <= !issue_rob_alloc_i.last || alloc_held;
        end
        if (inst_end) begin
          head_inst_q <= head_inst_q + tag_t'(1);
        end
      end
      alloc_seq_q  <= alloc_seq_q + seq_t'(alloc_hit);
      fault_pend_q <= fault_commit || (fault_pend_q && !flush_en);
    end
  end

  // Mark illegal and faulting entries
  always_ff @(posedge clk_i) begin
    if (fault_hit) fault_q[lsq_rob_done_i.rob] <= 1'b1;
    if (lsq_hit) lsq_wait_q[lsq_rob_done_i.rob] <= 1'b0;
    if (alloc_hit) begin
      illegal_q[head_q+rob_idx_t'(count_q)]  <= issue_rob_alloc_i.trap;
      fault_q[head_q+rob_idx_t'(count_q)]    <= 1'b0;
      lsq_wait_q[head_q+rob_idx_t'(count_q)] <= issue_rob_alloc_i.wait_lsq;
      held_q[head_q+rob_idx_t'(count_q)]     <= alloc_held;
    end
  end

  // Model the response queue
  tag_t [1:0] resp_tag_q;
  logic [1:0] resp_trap_q;
  logic [1:0] resp_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resp_count_q <= '0;
    end else begin
      resp_count_q <= resp_count_q + 2'(resp_push) - 2'(resp_pop);
      if (resp_pop) begin
        resp_tag_q[0]  <= resp_tag_q[1];
        resp_trap_q[0] <= resp_trap_q[1];
      end
      if (resp_push) begin
        if ((resp_count_q - 2'(resp_pop)) == 2'd0) begin
          resp_tag_q[0]  <= head_inst_q;
          resp_trap_q[0] <= flush_en;
        end else begin
          resp_tag_q[1]  <= head_inst_q;
          resp_trap_q[1] <= flush_en;
        end
      end
    end
  end

  // Check occupancy
  always_comb begin
    if (rst_ni) begin
      assert (count_q <= CountW'(RobEntries));
      assert (rob_full == ((count_q + CountW'(in_flight)) >= CountW'(RobEntries)));
      assert (rob_tail == head_q + rob_idx_t'(count_q) + rob_idx_t'(in_flight));
    end
  end

  // Check commits and flushes
  always_comb begin
    if (rst_ni) begin
      if (commit.valid) begin
        assert (count_q != '0);
        assert (commit.rob == head_q);
        assert (commit.vd == commit_seq_q);
        assert (!illegal_q[head_q]);
        assert (!flush_en);
      end
      if (flush.valid) begin
        assert (fault_pend_q || ((count_q != '0) && (illegal_q[head_q] || fault_q[head_q])));
      end
      if (fault_pend_q) assert (!commit.valid);
    end
  end

  // Check responses
  always_comb begin
    if (rst_ni) begin
      assert (resp_count_q <= 2'd2);
      assert (cmpl_valid == (resp_count_q != '0));
      if (cmpl_valid) begin
        assert (cmpl.tag == resp_tag_q[0]);
        assert (cmpl.trap == resp_trap_q[0]);
      end
    end
  end

  // Tie the model to the buffer state so that induction holds
  rob_idx_t last_entry;

  assign last_entry = head_q + rob_idx_t'(count_q) - rob_idx_t'(1);

  always_comb begin
    rob_idx_t offset;
    rob_idx_t prev;

    if (rst_ni) begin
      assert (u_dut.head_q == head_q);
      assert (u_dut.count_q == count_q);
      assert (u_dut.tail_q == head_q + rob_idx_t'(count_q));
      assert (u_dut.full_q == (count_q == CountW'(RobEntries)));
      assert (u_dut.almost_full_q == (count_q == CountW'(RobEntries - 1)));
      assert (u_dut.trap_pend_q == fault_pend_q);
      assert (alloc_seq_q == commit_seq_q + seq_t'(count_q));
      if (fault_pend_q) assert (u_dut.trap_tag_q == head_inst_q);
      assert (u_dut.resp_count_q == resp_count_q);
      for (int s = 0; s < 2; s++) begin
        if (s < int'(resp_count_q)) begin
          assert (u_dut.resp_q[s].tag == resp_tag_q[s]);
          assert (u_dut.resp_q[s].trap == resp_trap_q[s]);
        end
      end

      if (!fault_pend_q) begin
        if (count_q != '0) begin
          assert (u_dut.info_q[head_q].tag == head_inst_q);
          assert (alloc_inst_q ==
                  u_dut.info_q[last_entry].tag +
                  tag_t'(u_dut.info_q[last_entry].last && !held_q[last_entry]));
        end else begin
          assert (alloc_inst_q == head_inst_q);
        end
      end

      for (int e = 0; e < RobEntries; e++) begin
        offset = rob_idx_t'(e) - head_q;
        prev   = rob_idx_t'(e) - rob_idx_t'(1);
        if (CountW'(offset) < count_q) begin
          assert (u_dut.info_q[e].vd == commit_seq_q + seq_t'(offset));
          assert (u_dut.state_q[e].trap == (illegal_q[e] || fault_q[e]));
          assert (u_dut.state_q[e].mem_fault == fault_q[e]);
          assert (u_dut.state_q[e].lsq_pending == lsq_wait_q[e]);
          assert (held_q[e] == (u_dut.info_q[e].fof && !u_dut.info_q[e].vset));
          assert (!(illegal_q[e] && (lsq_wait_q[e] || fault_q[e])));
          if (!fault_pend_q && (offset != '0)) begin
            assert (u_dut.info_q[e].tag ==
                    u_dut.info_q[prev].tag + tag_t'(u_dut.info_q[prev].last && !held_q[prev]));
          end
        end
      end
    end
  end

endmodule
