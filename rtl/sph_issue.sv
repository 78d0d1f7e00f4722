// Issue, decode and rename

module sph_issue
  import sph_pkg::*;
  import sph_issue_pkg::*;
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
    input  logic        [NumLg-1:0][NumCtx-1:0] rs_issue_shared_i,
    input  logic        [NumLg-1:0][NumCtx-1:0] rs_issue_wait_i,
    output preg_alloc_t                         issue_lg_alloc_o,

    // Load-store queue
    output logic      [NumCtx-1:0]      issue_lsq_desc_valid_o,
    output mem_desc_t [NumCtx-1:0]      issue_lsq_desc_o,
    input  logic      [NumCtx-1:0]      lsq_issue_desc_ready_i,
    input  moq_idx_t  [NumCtx-1:0]      lsq_issue_moq_tail_i,
    output logic                        issue_lsq_valid_o,
    input  logic      [NumCtx-1:0][2:0] lsq_issue_sdb_credit_i,
    input  logic      [NumCtx-1:0]      lsq_issue_sdb_shared_i,
    input  logic      [NumCtx-1:0]      lsq_issue_sdb_wait_i,
    input  fof_done_t                   lsq_issue_fof_i,

    // Cross-lane unit
    output logic              issue_xlu_valid_o,
    input  logic [NumCtx-1:0] xlu_issue_ready_i,

    output logic [NumCtx-1:0] issue_cfg_stall_o
);

  // Decode, queue and crack per context
  logic [NumCtx-1:0] crack_valid;
  crack_uop_t [NumCtx-1:0] crack;
  logic [NumCtx-1:0] crack_take;

  logic [NumCtx-1:0] flush_here;
  logic [NumCtx-1:0] fof_here;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      flush_here[c] = ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c));
      fof_here[c]   = lsq_issue_fof_i.valid && (lsq_issue_fof_i.ctx == ctx_t'(c));
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    sph_issue_ctx #(
        .Ctx(c)
    ) u_ctx (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .core_issue_valid_i   (core_issue_valid_i[c]),
        .core_issue_i         (core_issue_i[c]),
        .issue_core_ready_o   (issue_core_ready_o[c]),
        .issue_core_vl_valid_o(issue_core_vl_valid_o[c]),
        .issue_core_vl_o      (issue_core_vl_o[c]),
        .core_issue_trap_ack_i(core_issue_trap_ack_i[c]),
        .enable_i             (cfg_all_ctx_i[c].enable),
        .epoch_i              (ctu_all_epoch_i[c]),
        .flush_i              (flush_here[c]),
        .flush_vtype_i        (ctu_all_flush_i.vtype),
        .flush_vill_i         (ctu_all_flush_i.vill),
        .flush_vl_i           (ctu_all_flush_i.vl),
        .flush_vstart_i       (ctu_all_flush_i.vstart),
        .desc_valid_o         (issue_lsq_desc_valid_o[c]),
        .desc_o               (issue_lsq_desc_o[c]),
        .desc_ready_i         (lsq_issue_desc_ready_i[c]),
        .moq_tail_i           (lsq_issue_moq_tail_i[c]),
        .fof_valid_i          (fof_here[c]),
        .fof_trap_i           (lsq_issue_fof_i.trap),
        .fof_vl_i             (lsq_issue_fof_i.vl),
        .crack_valid_o        (crack_valid[c]),
        .crack_o              (crack[c]),
        .crack_take_i         (crack_take[c])
    );
  end

  // Rename and dispatch
  sph_issue_rename u_rename (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_all_ctx_i         (cfg_all_ctx_i),
      .crack_valid_i         (crack_valid),
      .crack_i               (crack),
      .crack_take_o          (crack_take),
      .ctu_issue_rob_tail_i  (ctu_issue_rob_tail_i),
      .ctu_issue_rob_full_i  (ctu_issue_rob_full_i),
      .issue_ctu_alloc_o     (issue_ctu_alloc_o),
      .ctu_all_commit_i      (ctu_all_commit_i),
      .flush_i               (flush_here),
      .ctu_all_epoch_i       (ctu_all_epoch_i),
      .issue_all_uop_o       (issue_all_uop_o),
      .issue_rs_valid_o      (issue_rs_valid_o),
      .rs_issue_ready_i      (rs_issue_ready_i),
      .rs_issue_shared_i     (rs_issue_shared_i),
      .rs_issue_wait_i       (rs_issue_wait_i),
      .issue_lg_alloc_o      (issue_lg_alloc_o),
      .issue_lsq_valid_o     (issue_lsq_valid_o),
      .lsq_issue_sdb_credit_i(lsq_issue_sdb_credit_i),
      .lsq_issue_sdb_shared_i(lsq_issue_sdb_shared_i),
      .lsq_issue_sdb_wait_i  (lsq_issue_sdb_wait_i),
      .issue_xlu_valid_o     (issue_xlu_valid_o),
      .xlu_issue_ready_i     (xlu_issue_ready_i),
      .issue_cfg_stall_o     (issue_cfg_stall_o)
  );

endmodule
