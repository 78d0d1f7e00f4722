// Commit and trap unit

module sph_ctu
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  rob_alloc_t              issue_ctu_alloc_i,
    output rob_idx_t   [NumCtx-1:0] ctu_issue_rob_tail_o,
    output logic       [NumCtx-1:0] ctu_issue_rob_full_o,

    // Completion reports
    input lg_done_t   [   NumLg-1:0] lg_ctu_done_i,
    input lsq_done_t                 lsq_ctu_done_i,
    input xlu_done_t                 xlu_ctu_done_i,
    input store_err_t [NumPorts-1:0] lsq_all_store_err_i,

    // Work of older epochs still held by the units
    input logic [NumLg-1:0][NumCtx-1:0] lg_ctu_stale_i,
    input logic [NumCtx-1:0] lsq_ctu_stale_i,
    input logic [NumCtx-1:0] xlu_ctu_stale_i,

    // Commit and flush
    output commit_t [NumCtx-1:0] ctu_all_commit_o,
    output flush_t               ctu_all_flush_o,
    output epoch_t  [NumCtx-1:0] ctu_all_epoch_o,

    // Core completion channels
    output logic       [NumCtx-1:0] ctu_core_cmpl_valid_o,
    output core_cmpl_t [NumCtx-1:0] ctu_core_cmpl_o,
    input  logic       [NumCtx-1:0] core_ctu_cmpl_ready_i,

    output logic [NumCtx-1:0][ElemOpsW-1:0] ctu_cfg_elem_ops_o
);

  logic   [NumCtx-1:0] rob_ctu_trap_req;
  logic   [NumCtx-1:0] unit_stale;
  flush_t [NumCtx-1:0] rob_ctu_flush;
  logic   [NumCtx-1:0] ctu_rob_flush_grant;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_rob
    sph_ctu_rob u_rob (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .ctx_i                (ctx_t'(c)),
        .issue_rob_alloc_i    (issue_ctu_alloc_i),
        .rob_issue_tail_o     (ctu_issue_rob_tail_o[c]),
        .rob_issue_full_o     (ctu_issue_rob_full_o[c]),
        .lg_rob_done_i        (lg_ctu_done_i),
        .lsq_rob_done_i       (lsq_ctu_done_i),
        .xlu_rob_done_i       (xlu_ctu_done_i),
        .lsq_rob_store_err_i  (lsq_all_store_err_i),
        .rob_ctu_trap_req_o   (rob_ctu_trap_req[c]),
        .rob_ctu_flush_o      (rob_ctu_flush[c]),
        .ctu_rob_flush_grant_i(ctu_rob_flush_grant[c]),
        .rob_all_epoch_o      (ctu_all_epoch_o[c]),
        .rob_all_commit_o     (ctu_all_commit_o[c]),
        .rob_cfg_elem_ops_o   (ctu_cfg_elem_ops_o[c]),
        .rob_core_cmpl_valid_o(ctu_core_cmpl_valid_o[c]),
        .rob_core_cmpl_o      (ctu_core_cmpl_o[c]),
        .core_rob_cmpl_ready_i(core_ctu_cmpl_ready_i[c])
    );
  end

  // Register the older epochs still in flight, per context
  // The units raise these from their own flush stage, so a context's flush shows here two
  // cycles after the CTU takes it. Its traps wait out those two cycles.
  logic [NumCtx-1:0] stale_any;
  logic [NumCtx-1:0] stale_q;
  logic [NumCtx-1:0] flushed;
  logic [NumCtx-1:0][1:0] settle_q;

  always_comb begin
    stale_any = lsq_ctu_stale_i | xlu_ctu_stale_i;
    for (int g = 0; g < NumLg; g++) stale_any |= lg_ctu_stale_i[g];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q  <= '0;
      settle_q <= '0;
    end else begin
      stale_q <= stale_any;
      for (int c = 0; c < NumCtx; c++) begin
        settle_q[c] <= {settle_q[c][0], flushed[c]};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      flushed[c]    = ctu_all_flush_o.valid && (ctu_all_flush_o.ctx == ctx_t'(c));
      unit_stale[c] = stale_q[c] || (settle_q[c] != '0);
    end
  end

  // Grant one flush per cycle
  // A trap waits while any unit still holds work of an older epoch of its context. At most
  // two epochs of a context are then in flight, so the 3-bit epoch never wraps onto a live
  // report. Fixed priority is enough because a context that has just trapped holds its issue
  // until the core acknowledges, so it cannot trap again in the next cycle.
  always_comb begin
    ctu_rob_flush_grant = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (rob_ctu_trap_req[c] && !unit_stale[c]) begin
        ctu_rob_flush_grant = '0;
        ctu_rob_flush_grant[c] = 1'b1;
      end
    end
  end

  // Select the granted flush
  always_comb begin
    ctu_all_flush_o = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctu_rob_flush_grant[c]) begin
        ctu_all_flush_o = rob_ctu_flush[c];
      end
    end
  end

endmodule
