// Issue, decode and rename

module sph_issue
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core issue channels
    input  logic        [NumCtx-1:0] core_issue_valid_i,
    input  core_issue_t [NumCtx-1:0] core_issue_i,
    output logic        [NumCtx-1:0] issue_core_ready_o,
    output logic        [NumCtx-1:0] issue_core_vl_valid_o,
    output xlen_t       [NumCtx-1:0] issue_core_vl_o,
    input  logic        [NumCtx-1:0] core_issue_trap_ack_i,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,

    // Reorder buffer
    input  rob_idx_t   [NumCtx-1:0] ctu_issue_rob_tail_i,
    input  logic       [NumCtx-1:0] ctu_issue_rob_full_i,
    output rob_alloc_t              issue_ctu_alloc_o,
    input  commit_t    [NumCtx-1:0] ctu_all_commit_i,
    input  flush_t                  ctu_all_flush_i,
    input  epoch_t     [NumCtx-1:0] ctu_all_epoch_i,

    // Dispatch
    output uop_t                                issue_all_uop_o,
    output logic                                issue_rs_valid_o,
    input  logic        [NumLg-1:0][NumCtx-1:0] rs_issue_ready_i,
    output preg_alloc_t                         issue_lg_alloc_o,

    // Load-store queue
    output logic      [NumCtx-1:0]      issue_lsq_desc_valid_o,
    output mem_desc_t [NumCtx-1:0]      issue_lsq_desc_o,
    input  logic      [NumCtx-1:0]      lsq_issue_desc_ready_i,
    input  moq_idx_t  [NumCtx-1:0]      lsq_issue_moq_tail_i,
    output logic                        issue_lsq_valid_o,
    input  logic      [NumCtx-1:0][2:0] lsq_issue_sdb_credit_i,
    input  fof_done_t                   lsq_issue_fof_i,

    // Cross-lane unit
    output logic              issue_xlu_valid_o,
    input  logic [NumCtx-1:0] xlu_issue_ready_i,

    output logic [NumCtx-1:0] issue_cfg_stall_o
);

endmodule
