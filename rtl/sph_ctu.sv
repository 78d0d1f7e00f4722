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
    input lg_done_t   [NumLg-1:0] lg_ctu_done_i,
    input lsq_done_t              lsq_ctu_done_i,
    input xlu_done_t              xlu_ctu_done_i,
    input store_err_t             lsq_all_store_err_i,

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

endmodule
