// Commit and trap unit checker

// The checker watches whole structs and uses the reset both to clear its models and to
// disable its properties, so these two warnings say nothing about the design.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sph_ctu_check
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input rob_alloc_t              issue_ctu_alloc_i,
    input rob_idx_t   [NumCtx-1:0] ctu_issue_rob_tail_o,
    input logic       [NumCtx-1:0] ctu_issue_rob_full_o,
    input lg_done_t   [ NumLg-1:0] lg_ctu_done_i,
    input lsq_done_t               lsq_ctu_done_i,
    input xlu_done_t               xlu_ctu_done_i,
    input logic       [NumCtx-1:0] unit_stale_i,

    input commit_t [NumCtx-1:0] ctu_all_commit_o,
    input flush_t               ctu_all_flush_o,
    input epoch_t  [NumCtx-1:0] ctu_all_epoch_o,

    input logic       [NumCtx-1:0] ctu_core_cmpl_valid_o,
    input core_cmpl_t [NumCtx-1:0] ctu_core_cmpl_o,
    input logic       [NumCtx-1:0] core_ctu_cmpl_ready_i,

    input logic [NumCtx-1:0][ElemOpsW-1:0] ctu_cfg_elem_ops_o
);

  localparam int CountW = RobW + 1;
  localparam int LgCntW = $clog2(NumLg + 1);

  rob_idx_t [NumCtx-1:0] head_q;
  logic [NumCtx-1:0][CountW-1:0] count_q;
  logic [NumCtx-1:0][RobEntries-1:0] trap_q;
  logic [NumCtx-1:0][RobEntries-1:0] fault_q;
  logic [NumCtx-1:0][RobEntries-1:0] held_q;
  logic [NumCtx-1:0] fault_pend_q;
  logic [NumCtx-1:0] fault_commit;
  logic [NumCtx-1:0][1:0] pending_q;
  logic [NumCtx-1:0][RobEntries-1:0][LgCntW-1:0] lg_wait_q;
  logic [NumCtx-1:0][RobEntries-1:0] lsq_wait_q;
  logic [NumCtx-1:0] in_flight;
  logic [NumCtx-1:0][RobEntries-1:0] live;

  logic [NumCtx-1:0] alloc_hit;
  logic [NumCtx-1:0] flush_hit;
  logic [NumCtx-1:0] fault_hit;
  logic [NumCtx-1:0] resp_push;
  logic [NumCtx-1:0] resp_pop;

  // Entries between head and tail
  always_comb begin
    rob_idx_t offset;
    for (int c = 0; c < NumCtx; c++) begin
      for (int e = 0; e < RobEntries; e++) begin
        offset = rob_idx_t'(e) - head_q[c];
        live[c][e] = (CountW'(offset) < count_q[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      in_flight[c] = issue_ctu_alloc_i.valid && (issue_ctu_alloc_i.ctx == ctx_t'(c));
      flush_hit[c] = ctu_all_flush_o.valid && (ctu_all_flush_o.ctx == ctx_t'(c));
      alloc_hit[c] = issue_ctu_alloc_i.valid && (issue_ctu_alloc_i.ctx == ctx_t'(c)) &&
          !flush_hit[c] && (issue_ctu_alloc_i.epoch == ctu_all_epoch_o[c]);
      fault_hit[c] = lsq_ctu_done_i.valid && lsq_ctu_done_i.fault &&
          (lsq_ctu_done_i.ctx == ctx_t'(c)) && (lsq_ctu_done_i.epoch == ctu_all_epoch_o[c]);
      fault_commit[c] = ctu_all_commit_o[c].valid && fault_q[c][head_q[c]];
      resp_push[c] = (ctu_all_commit_o[c].valid && ctu_all_commit_o[c].last && !fault_commit[c] &&
          !held_q[c][head_q[c]]) || flush_hit[c];
      resp_pop[c] = ctu_core_cmpl_valid_o[c] && core_ctu_cmpl_ready_i[c];
    end
  end

  // Model occupancy, order and trapping entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      count_q   <= '0;
      trap_q    <= '0;
      fault_q   <= '0;
      held_q    <= '0;
      fault_pend_q <= '0;
      pending_q <= '0;
      lg_wait_q <= '0;
      lsq_wait_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (flush_hit[c]) begin
          head_q[c]  <= head_q[c] + rob_idx_t'(count_q[c]);
          count_q[c] <= '0;
        end else begin
          head_q[c]  <= head_q[c] + rob_idx_t'(ctu_all_commit_o[c].valid);
          count_q[c] <= count_q[c] + CountW'(alloc_hit[c]) - CountW'(ctu_all_commit_o[c].valid);
        end
        for (int g = 0; g < NumLg; g++) begin
          if (lg_ctu_done_i[g].valid && (lg_ctu_done_i[g].ctx == ctx_t'(c)) &&
              (lg_ctu_done_i[g].epoch == ctu_all_epoch_o[c])) begin
            lg_wait_q[c][lg_ctu_done_i[g].rob] <= lg_wait_q[c][lg_ctu_done_i[g].rob] - LgCntW'(1);
          end
        end
        if (lsq_ctu_done_i.valid && (lsq_ctu_done_i.ctx == ctx_t'(c)) &&
            (lsq_ctu_done_i.epoch == ctu_all_epoch_o[c])) begin
          lsq_wait_q[c][lsq_ctu_done_i.rob] <= 1'b0;
        end
        if (alloc_hit[c]) begin
          trap_q[c][head_q[c]+rob_idx_t'(count_q[c])] <= issue_ctu_alloc_i.trap;
          fault_q[c][head_q[c]+rob_idx_t'(count_q[c])] <= 1'b0;
          held_q[c][head_q[c]+rob_idx_t'(count_q[c])] <=
              issue_ctu_alloc_i.fof && !issue_ctu_alloc_i.vset;
          lg_wait_q[c][head_q[c]+rob_idx_t'(count_q[c])] <=
              issue_ctu_alloc_i.wait_lg ? LgCntW'(NumLg) : '0;
          lsq_wait_q[c][head_q[c]+rob_idx_t'(count_q[c])] <= issue_ctu_alloc_i.wait_lsq;
        end
        if (fault_hit[c]) begin
          fault_q[c][lsq_ctu_done_i.rob] <= 1'b1;
        end
        fault_pend_q[c] <= fault_commit[c] || (fault_pend_q[c] && !flush_hit[c]);
        pending_q[c] <= pending_q[c] + 2'(resp_push[c]) - 2'(resp_pop[c]);
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    // ROB never overflows, counting the micro-op on the dispatch stage
    a_alloc_not_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_hit[c] |-> (count_q[c] < CountW'(RobEntries)));
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[c] <= CountW'(RobEntries));
    a_full_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctu_issue_rob_full_o[c] ==
        ((count_q[c] + CountW'(in_flight[c])) >= CountW'(RobEntries)));
    a_tail_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctu_issue_rob_tail_o[c] == head_q[c] + rob_idx_t'(count_q[c]) + rob_idx_t'(in_flight[c]));

    // Reports of the current epoch come from live micro-ops that wait for them
    for (genvar g = 0; g < NumLg; g++) begin : gen_lg
      a_lg_report_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lg_ctu_done_i[g].valid && (lg_ctu_done_i[g].ctx == ctx_t'(c)) &&
          (lg_ctu_done_i[g].epoch == ctu_all_epoch_o[c]) |->
          live[c][lg_ctu_done_i[g].rob] && (lg_wait_q[c][lg_ctu_done_i[g].rob] != '0))
      else
        $error(
            "context %0d: lane group %0d report of the current epoch from a flushed micro-op", c, g
        );
    end
    a_lsq_report_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_ctu_done_i.valid && (lsq_ctu_done_i.ctx == ctx_t'(c)) &&
        (lsq_ctu_done_i.epoch == ctu_all_epoch_o[c]) |->
        live[c][lsq_ctu_done_i.rob] && lsq_wait_q[c][lsq_ctu_done_i.rob])
    else
      $error(
          "context %0d: LSQ report of the current epoch from a flushed micro-op (rob %0d live %0b wait %0b head %0d count %0d fault %0b)",
          c,
          lsq_ctu_done_i.rob,
          live[c][lsq_ctu_done_i.rob],
          lsq_wait_q[c][lsq_ctu_done_i.rob],
          head_q[c],
          count_q[c],
          lsq_ctu_done_i.fault
      );
    a_xlu_report_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        xlu_ctu_done_i.valid && (xlu_ctu_done_i.ctx == ctx_t'(c)) &&
        (xlu_ctu_done_i.epoch == ctu_all_epoch_o[c]) |-> live[c][xlu_ctu_done_i.rob])
    else $error("context %0d: XLU report of the current epoch from a flushed micro-op", c);

    // A trap waits until no unit holds an older epoch of its context
    a_flush_not_stale :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush_hit[c] |-> !unit_stale_i[c])
    else $error("context %0d flushed while a unit still holds an older epoch", c);

    // Commits in order, never an illegal entry
    a_commit_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctu_all_commit_o[c].valid |-> (ctu_all_commit_o[c].rob == head_q[c]) &&
        (count_q[c] != '0));
    a_commit_no_trap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctu_all_commit_o[c].valid |-> !trap_q[c][head_q[c]]);
    a_elem_ops_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctu_all_commit_o[c].valid |-> (ctu_cfg_elem_ops_o[c] == '0));

    // Flush only after a faulting commit or on an illegal head
    a_flush_has_trap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_hit[c] |-> fault_pend_q[c] || ((count_q[c] != '0) && trap_q[c][head_q[c]]));
    a_fault_commit_traps :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fault_pend_q[c] |-> !ctu_all_commit_o[c].valid);
    a_flush_no_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_hit[c] |-> !ctu_all_commit_o[c].valid);
    a_epoch_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_hit[c] |=> ctu_all_epoch_o[c] == $past(
        ctu_all_epoch_o[c]
    ) + epoch_t'(1));
    a_epoch_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_hit[c] |=> $stable(
        ctu_all_epoch_o[c]
    ));

    // One response per instruction, held until taken
    a_resp_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctu_core_cmpl_valid_o[c] == (pending_q[c] != '0));
    a_resp_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[c] <= 2'd2);
    a_resp_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctu_core_cmpl_valid_o[c] && !core_ctu_cmpl_ready_i[c] |=>
        ctu_core_cmpl_valid_o[c] && $stable(
        ctu_core_cmpl_o[c]
    ));
  end

  // One flush per cycle
  a_flush_ctx_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctu_all_flush_o.valid |-> (int'(ctu_all_flush_o.ctx) < NumCtx));

endmodule

bind sph_ctu sph_ctu_check u_ctu_check (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .issue_ctu_alloc_i    (issue_ctu_alloc_i),
    .ctu_issue_rob_tail_o (ctu_issue_rob_tail_o),
    .ctu_issue_rob_full_o (ctu_issue_rob_full_o),
    .lg_ctu_done_i        (lg_ctu_done_i),
    .lsq_ctu_done_i       (lsq_ctu_done_i),
    .xlu_ctu_done_i       (xlu_ctu_done_i),
    .unit_stale_i         (unit_stale),
    .ctu_all_commit_o     (ctu_all_commit_o),
    .ctu_all_flush_o      (ctu_all_flush_o),
    .ctu_all_epoch_o      (ctu_all_epoch_o),
    .ctu_core_cmpl_valid_o(ctu_core_cmpl_valid_o),
    .ctu_core_cmpl_o      (ctu_core_cmpl_o),
    .core_ctu_cmpl_ready_i(core_ctu_cmpl_ready_i),
    .ctu_cfg_elem_ops_o   (ctu_cfg_elem_ops_o)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
