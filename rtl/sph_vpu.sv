// Sphene-VPU top level

module sph_vpu
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core issue channels
    input  logic        [NumCtx-1:0] core_vpu_issue_valid_i,
    input  core_issue_t [NumCtx-1:0] core_vpu_issue_i,
    output logic        [NumCtx-1:0] vpu_core_issue_ready_o,
    output logic        [NumCtx-1:0] vpu_core_vl_valid_o,
    output xlen_t       [NumCtx-1:0] vpu_core_vl_o,

    // Core completion channels
    output logic       [NumCtx-1:0] vpu_core_cmpl_valid_o,
    output core_cmpl_t [NumCtx-1:0] vpu_core_cmpl_o,
    input  logic       [NumCtx-1:0] core_vpu_cmpl_ready_i,
    input  logic       [NumCtx-1:0] core_vpu_trap_ack_i,
    output logic       [NumCtx-1:0] vpu_core_error_o,
    output logic                    vpu_irq_o,

    // Configuration
    input  apb_req_t apb_vpu_req_i,
    output apb_rsp_t vpu_apb_rsp_o,

    // Memory read
    output logic    [NumPorts-1:0] vpu_mem_ar_valid_o,
    output axi_ar_t [NumPorts-1:0] vpu_mem_ar_o,
    input  logic    [NumPorts-1:0] mem_vpu_ar_ready_i,
    input  logic    [NumPorts-1:0] mem_vpu_r_valid_i,
    input  axi_r_t  [NumPorts-1:0] mem_vpu_r_i,
    output logic    [NumPorts-1:0] vpu_mem_r_ready_o,

    // Memory write
    output logic    [NumPorts-1:0] vpu_mem_aw_valid_o,
    output axi_aw_t [NumPorts-1:0] vpu_mem_aw_o,
    input  logic    [NumPorts-1:0] mem_vpu_aw_ready_i,
    output logic    [NumPorts-1:0] vpu_mem_w_valid_o,
    output axi_w_t  [NumPorts-1:0] vpu_mem_w_o,
    input  logic    [NumPorts-1:0] mem_vpu_w_ready_i,
    input  logic    [NumPorts-1:0] mem_vpu_b_valid_i,
    input  axi_b_t  [NumPorts-1:0] mem_vpu_b_i,
    output logic    [NumPorts-1:0] vpu_mem_b_ready_o
);

  // Configuration
  ctx_cfg_t [NumCtx-1:0] cfg_all_ctx;

  // Commit and flush
  rob_idx_t [NumCtx-1:0] ctu_issue_rob_tail;
  logic [NumCtx-1:0] ctu_issue_rob_full;
  commit_t [NumCtx-1:0] ctu_all_commit;
  flush_t ctu_all_flush;
  epoch_t [NumCtx-1:0] ctu_all_epoch;
  logic [NumCtx-1:0][ElemOpsW-1:0] ctu_cfg_elem_ops;

  // Flush, epochs and commits at each receiving unit
  flush_t issue_flush;
  epoch_t [NumCtx-1:0] issue_epoch;
  commit_t [NumCtx-1:0] issue_commit;
  flush_t [NumLg-1:0] rs_flush;
  epoch_t [NumLg-1:0][NumCtx-1:0] rs_epoch;
  flush_t [NumLg-1:0] lg_flush;
  epoch_t [NumLg-1:0][NumCtx-1:0] lg_epoch;
  flush_t xlu_flush;
  epoch_t [NumCtx-1:0] xlu_epoch;
  flush_t isc_flush;
  epoch_t [NumCtx-1:0] isc_epoch;
  flush_t lsq_flush;
  epoch_t [NumCtx-1:0] lsq_epoch;
  commit_t [NumCtx-1:0] lsq_commit;

  // Rename and dispatch
  rob_alloc_t issue_ctu_alloc;
  uop_t issue_all_uop;
  logic issue_rs_valid;
  logic issue_lsq_valid;
  logic issue_xlu_valid;
  preg_alloc_t issue_lg_alloc;
  logic [NumCtx-1:0] issue_cfg_stall;
  logic [NumLg-1:0][NumCtx-1:0] rs_issue_ready;
  logic [NumLg-1:0][NumCtx-1:0] rs_issue_shared;
  logic [NumLg-1:0][NumCtx-1:0] rs_issue_wait;
  logic [NumCtx-1:0] xlu_issue_ready;

  // Memory descriptors
  logic [NumCtx-1:0] issue_lsq_desc_valid;
  mem_desc_t [NumCtx-1:0] issue_lsq_desc;
  logic [NumCtx-1:0] lsq_issue_desc_ready;
  moq_idx_t [NumCtx-1:0] lsq_issue_moq_tail;
  logic [NumCtx-1:0][2:0] lsq_issue_sdb_credit;
  logic [NumCtx-1:0] lsq_issue_sdb_shared;
  logic [NumCtx-1:0] lsq_issue_sdb_wait;
  fof_done_t lsq_issue_fof;

  // Lane groups
  lg_op_t [NumLg-1:0] rs_lg_op;
  logic [NumLg-1:0] lg_rs_op_ready;
  lg_xfer_t [NumLg-1:0] rs_lg_xfer;
  logic [NumLg-1:0] lg_rs_xfer_ready;
  lg_op_t [NumLg-1:0] rs_lg_load;
  logic [NumLg-1:0] lg_rs_load_ready;
  row_evt_t [NumLg-1:0][1:0] lg_rs_evt;
  logic [NumLg-1:0][NumPregs-1:0][RowsPerReg-1:0] lg_all_ready;
  lg_done_t [NumLg-1:0] lg_ctu_done;
  xfer_data_t [NumLg-1:0] lg_lsq_xfer;
  vrf_wr_t [NumLg-1:0] lsq_lg_wr;
  logic [NumLg-1:0] lg_lsq_wr_ready;
  row_post_t [NumLg-1:0] lsq_rs_post;
  logic [NumCtx-1:0] lsq_rs_idx_free;
  vrf_rd_t xlu_lg_rd;
  logic [NumLg-1:0] lg_xlu_rd_ready;
  logic [NumLg-1:0] lg_xlu_rdata_valid;
  lg_row_data_t [NumLg-1:0] lg_xlu_rdata;
  vrf_wr_t [NumLg-1:0] xlu_lg_wr;
  logic [NumLg-1:0] lg_xlu_wr_ready;
  cmp_bits_t [NumLg-1:0] lg_xlu_cmp;

  // Cross-lane and memory results
  mask_dist_t xlu_all_mask;
  xlu_done_t xlu_ctu_done;
  lsq_done_t lsq_ctu_done;
  store_err_t [NumPorts-1:0] lsq_all_store_err;
  logic [NumCtx-1:0] lsq_cfg_mem_stall;
  logic [NumCtx-1:0] lsq_cfg_mem_busy;

  // Older epochs in flight
  logic [NumLg-1:0][NumCtx-1:0] lg_ctu_stale;
  logic [NumCtx-1:0] lsq_ctu_stale;
  logic [NumCtx-1:0] xlu_ctu_stale;

  // Sorter
  logic lsq_isc_valid;
  isc_in_t lsq_isc;
  logic isc_lsq_ready;
  logic isc_lsq_valid;
  isc_out_t isc_lsq;
  logic lsq_isc_ready;

  sph_flush_stage u_issue_flush_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctu_flush_i (ctu_all_flush),
      .ctu_epoch_i (ctu_all_epoch),
      .unit_flush_o(issue_flush),
      .unit_epoch_o(issue_epoch)
  );

  sph_commit_stage u_issue_commit_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctu_commit_i (ctu_all_commit),
      .unit_commit_o(issue_commit)
  );

  sph_issue u_issue (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_issue_valid_i    (core_vpu_issue_valid_i),
      .core_issue_i          (core_vpu_issue_i),
      .issue_core_ready_o    (vpu_core_issue_ready_o),
      .issue_core_vl_valid_o (vpu_core_vl_valid_o),
      .issue_core_vl_o       (vpu_core_vl_o),
      .core_issue_trap_ack_i (core_vpu_trap_ack_i),
      .cfg_all_ctx_i         (cfg_all_ctx),
      .ctu_issue_rob_tail_i  (ctu_issue_rob_tail),
      .ctu_issue_rob_full_i  (ctu_issue_rob_full),
      .issue_ctu_alloc_o     (issue_ctu_alloc),
      .ctu_all_commit_i      (issue_commit),
      .ctu_all_flush_i       (issue_flush),
      .ctu_all_epoch_i       (issue_epoch),
      .issue_all_uop_o       (issue_all_uop),
      .issue_rs_valid_o      (issue_rs_valid),
      .rs_issue_ready_i      (rs_issue_ready),
      .rs_issue_shared_i     (rs_issue_shared),
      .rs_issue_wait_i       (rs_issue_wait),
      .issue_lg_alloc_o      (issue_lg_alloc),
      .issue_lsq_desc_valid_o(issue_lsq_desc_valid),
      .issue_lsq_desc_o      (issue_lsq_desc),
      .lsq_issue_desc_ready_i(lsq_issue_desc_ready),
      .lsq_issue_moq_tail_i  (lsq_issue_moq_tail),
      .issue_lsq_valid_o     (issue_lsq_valid),
      .lsq_issue_sdb_credit_i(lsq_issue_sdb_credit),
      .lsq_issue_sdb_shared_i(lsq_issue_sdb_shared),
      .lsq_issue_sdb_wait_i  (lsq_issue_sdb_wait),
      .lsq_issue_fof_i       (lsq_issue_fof),
      .issue_xlu_valid_o     (issue_xlu_valid),
      .xlu_issue_ready_i     (xlu_issue_ready),
      .issue_cfg_stall_o     (issue_cfg_stall)
  );

  for (genvar g = 0; g < NumLg; g++) begin : gen_lg
    sph_flush_stage u_rs_flush_stage (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ctu_flush_i (ctu_all_flush),
        .ctu_epoch_i (ctu_all_epoch),
        .unit_flush_o(rs_flush[g]),
        .unit_epoch_o(rs_epoch[g])
    );

    sph_rs_bank u_rs_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .lg_id_i           (lg_id_t'(g)),
        .cfg_all_ctx_i     (cfg_all_ctx),
        .ctu_all_flush_i   (rs_flush[g]),
        .ctu_all_epoch_i   (rs_epoch[g]),
        .issue_rs_valid_i  (issue_rs_valid),
        .issue_all_uop_i   (issue_all_uop),
        .rs_issue_ready_o  (rs_issue_ready[g]),
        .rs_issue_shared_o (rs_issue_shared[g]),
        .rs_issue_wait_o   (rs_issue_wait[g]),
        .lg_rs_ready_i     (lg_all_ready[g]),
        .lg_rs_evt_i       (lg_rs_evt[g]),
        .lsq_rs_post_i     (lsq_rs_post[g]),
        .lsq_rs_idx_free_i (lsq_rs_idx_free),
        .xlu_all_mask_i    (xlu_all_mask),
        .rs_lg_op_o        (rs_lg_op[g]),
        .lg_rs_op_ready_i  (lg_rs_op_ready[g]),
        .rs_lg_xfer_o      (rs_lg_xfer[g]),
        .lg_rs_xfer_ready_i(lg_rs_xfer_ready[g]),
        .rs_lg_load_o      (rs_lg_load[g]),
        .lg_rs_load_ready_i(lg_rs_load_ready[g])
    );

    sph_flush_stage u_lg_flush_stage (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ctu_flush_i (ctu_all_flush),
        .ctu_epoch_i (ctu_all_epoch),
        .unit_flush_o(lg_flush[g]),
        .unit_epoch_o(lg_epoch[g])
    );

    sph_lane_group u_lane_group (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .lg_id_i             (lg_id_t'(g)),
        .ctu_all_flush_i     (lg_flush[g]),
        .ctu_all_epoch_i     (lg_epoch[g]),
        .issue_lg_alloc_i    (issue_lg_alloc),
        .rs_lg_op_i          (rs_lg_op[g]),
        .lg_rs_op_ready_o    (lg_rs_op_ready[g]),
        .rs_lg_xfer_i        (rs_lg_xfer[g]),
        .lg_rs_xfer_ready_o  (lg_rs_xfer_ready[g]),
        .rs_lg_load_i        (rs_lg_load[g]),
        .lg_rs_load_ready_o  (lg_rs_load_ready[g]),
        .lg_rs_evt_o         (lg_rs_evt[g]),
        .lg_all_ready_o      (lg_all_ready[g]),
        .lg_ctu_done_o       (lg_ctu_done[g]),
        .lg_lsq_xfer_o       (lg_lsq_xfer[g]),
        .lsq_lg_wr_i         (lsq_lg_wr[g]),
        .lg_lsq_wr_ready_o   (lg_lsq_wr_ready[g]),
        .xlu_lg_rd_i         (xlu_lg_rd),
        .lg_xlu_rd_ready_o   (lg_xlu_rd_ready[g]),
        .lg_xlu_rdata_valid_o(lg_xlu_rdata_valid[g]),
        .lg_xlu_rdata_o      (lg_xlu_rdata[g]),
        .xlu_lg_wr_i         (xlu_lg_wr[g]),
        .lg_xlu_wr_ready_o   (lg_xlu_wr_ready[g]),
        .lg_xlu_cmp_o        (lg_xlu_cmp[g]),
        .lg_ctu_stale_o      (lg_ctu_stale[g])
    );
  end

  sph_flush_stage u_xlu_flush_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctu_flush_i (ctu_all_flush),
      .ctu_epoch_i (ctu_all_epoch),
      .unit_flush_o(xlu_flush),
      .unit_epoch_o(xlu_epoch)
  );

  sph_xlu u_xlu (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_all_ctx_i       (cfg_all_ctx),
      .ctu_all_flush_i     (xlu_flush),
      .ctu_all_epoch_i     (xlu_epoch),
      .issue_xlu_valid_i   (issue_xlu_valid),
      .issue_all_uop_i     (issue_all_uop),
      .xlu_issue_ready_o   (xlu_issue_ready),
      .lg_xlu_ready_i      (lg_all_ready),
      .xlu_lg_rd_o         (xlu_lg_rd),
      .lg_xlu_rd_ready_i   (lg_xlu_rd_ready),
      .lg_xlu_rdata_valid_i(lg_xlu_rdata_valid),
      .lg_xlu_rdata_i      (lg_xlu_rdata),
      .xlu_lg_wr_o         (xlu_lg_wr),
      .lg_xlu_wr_ready_i   (lg_xlu_wr_ready),
      .lg_xlu_cmp_i        (lg_xlu_cmp),
      .xlu_all_mask_o      (xlu_all_mask),
      .xlu_ctu_done_o      (xlu_ctu_done),
      .xlu_ctu_stale_o     (xlu_ctu_stale)
  );

  sph_flush_stage u_isc_flush_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctu_flush_i (ctu_all_flush),
      .ctu_epoch_i (ctu_all_epoch),
      .unit_flush_o(isc_flush),
      .unit_epoch_o(isc_epoch)
  );

  sph_isc u_isc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(isc_flush),
      .ctu_all_epoch_i(isc_epoch),
      .lsq_isc_valid_i(lsq_isc_valid),
      .lsq_isc_i      (lsq_isc),
      .isc_lsq_ready_o(isc_lsq_ready),
      .isc_lsq_valid_o(isc_lsq_valid),
      .isc_lsq_o      (isc_lsq),
      .lsq_isc_ready_i(lsq_isc_ready)
  );

  sph_flush_stage u_lsq_flush_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctu_flush_i (ctu_all_flush),
      .ctu_epoch_i (ctu_all_epoch),
      .unit_flush_o(lsq_flush),
      .unit_epoch_o(lsq_epoch)
  );

  sph_commit_stage u_lsq_commit_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctu_commit_i (ctu_all_commit),
      .unit_commit_o(lsq_commit)
  );

  sph_lsq u_lsq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_all_ctx_i         (cfg_all_ctx),
      .ctu_all_flush_i       (lsq_flush),
      .ctu_all_epoch_i       (lsq_epoch),
      .ctu_all_commit_i      (lsq_commit),
      .issue_lsq_desc_valid_i(issue_lsq_desc_valid),
      .issue_lsq_desc_i      (issue_lsq_desc),
      .lsq_issue_desc_ready_o(lsq_issue_desc_ready),
      .lsq_issue_moq_tail_o  (lsq_issue_moq_tail),
      .issue_lsq_valid_i     (issue_lsq_valid),
      .issue_all_uop_i       (issue_all_uop),
      .lsq_issue_sdb_credit_o(lsq_issue_sdb_credit),
      .lsq_issue_sdb_shared_o(lsq_issue_sdb_shared),
      .lsq_issue_sdb_wait_o  (lsq_issue_sdb_wait),
      .lsq_issue_fof_o       (lsq_issue_fof),
      .lsq_ctu_done_o        (lsq_ctu_done),
      .lsq_all_store_err_o   (lsq_all_store_err),
      .lg_lsq_xfer_i         (lg_lsq_xfer),
      .lsq_lg_wr_o           (lsq_lg_wr),
      .lg_lsq_wr_ready_i     (lg_lsq_wr_ready),
      .lsq_rs_post_o         (lsq_rs_post),
      .lsq_rs_idx_free_o     (lsq_rs_idx_free),
      .xlu_all_mask_i        (xlu_all_mask),
      .lsq_isc_valid_o       (lsq_isc_valid),
      .lsq_isc_o             (lsq_isc),
      .isc_lsq_ready_i       (isc_lsq_ready),
      .isc_lsq_valid_i       (isc_lsq_valid),
      .isc_lsq_i             (isc_lsq),
      .lsq_isc_ready_o       (lsq_isc_ready),
      .lsq_mem_ar_valid_o    (vpu_mem_ar_valid_o),
      .lsq_mem_ar_o          (vpu_mem_ar_o),
      .mem_lsq_ar_ready_i    (mem_vpu_ar_ready_i),
      .mem_lsq_r_valid_i     (mem_vpu_r_valid_i),
      .mem_lsq_r_i           (mem_vpu_r_i),
      .lsq_mem_r_ready_o     (vpu_mem_r_ready_o),
      .lsq_mem_aw_valid_o    (vpu_mem_aw_valid_o),
      .lsq_mem_aw_o          (vpu_mem_aw_o),
      .mem_lsq_aw_ready_i    (mem_vpu_aw_ready_i),
      .lsq_mem_w_valid_o     (vpu_mem_w_valid_o),
      .lsq_mem_w_o           (vpu_mem_w_o),
      .mem_lsq_w_ready_i     (mem_vpu_w_ready_i),
      .mem_lsq_b_valid_i     (mem_vpu_b_valid_i),
      .mem_lsq_b_i           (mem_vpu_b_i),
      .lsq_mem_b_ready_o     (vpu_mem_b_ready_o),
      .lsq_cfg_mem_stall_o   (lsq_cfg_mem_stall),
      .lsq_cfg_mem_busy_o    (lsq_cfg_mem_busy),
      .lsq_ctu_stale_o       (lsq_ctu_stale)
  );

  sph_ctu u_ctu (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .issue_ctu_alloc_i    (issue_ctu_alloc),
      .ctu_issue_rob_tail_o (ctu_issue_rob_tail),
      .ctu_issue_rob_full_o (ctu_issue_rob_full),
      .lg_ctu_done_i        (lg_ctu_done),
      .lsq_ctu_done_i       (lsq_ctu_done),
      .xlu_ctu_done_i       (xlu_ctu_done),
      .lsq_all_store_err_i  (lsq_all_store_err),
      .lg_ctu_stale_i       (lg_ctu_stale),
      .lsq_ctu_stale_i      (lsq_ctu_stale),
      .xlu_ctu_stale_i      (xlu_ctu_stale),
      .ctu_all_commit_o     (ctu_all_commit),
      .ctu_all_flush_o      (ctu_all_flush),
      .ctu_all_epoch_o      (ctu_all_epoch),
      .ctu_core_cmpl_valid_o(vpu_core_cmpl_valid_o),
      .ctu_core_cmpl_o      (vpu_core_cmpl_o),
      .core_ctu_cmpl_ready_i(core_vpu_cmpl_ready_i),
      .ctu_cfg_elem_ops_o   (ctu_cfg_elem_ops)
  );

  sph_cfg u_cfg (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_cfg_req_i      (apb_vpu_req_i),
      .cfg_apb_rsp_o      (vpu_apb_rsp_o),
      .cfg_all_ctx_o      (cfg_all_ctx),
      .ctu_cfg_elem_ops_i (ctu_cfg_elem_ops),
      .issue_cfg_stall_i  (issue_cfg_stall),
      .lsq_cfg_mem_stall_i(lsq_cfg_mem_stall),
      .lsq_all_store_err_i(lsq_all_store_err),
      .lsq_cfg_mem_busy_i (lsq_cfg_mem_busy),
      .cfg_core_error_o   (vpu_core_error_o),
      .cfg_irq_o          (vpu_irq_o)
  );

endmodule
