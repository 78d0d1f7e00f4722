// Load-store queue

module sph_lsq
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input flush_t                ctu_all_flush_i,
    input epoch_t   [NumCtx-1:0] ctu_all_epoch_i,
    input commit_t  [NumCtx-1:0] ctu_all_commit_i,

    // Descriptors and dispatch
    input  logic      [NumCtx-1:0]      issue_lsq_desc_valid_i,
    input  mem_desc_t [NumCtx-1:0]      issue_lsq_desc_i,
    output logic      [NumCtx-1:0]      lsq_issue_desc_ready_o,
    output moq_idx_t  [NumCtx-1:0]      lsq_issue_moq_tail_o,
    input  logic                        issue_lsq_valid_i,
    input  uop_t                        issue_all_uop_i,
    output logic      [NumCtx-1:0][2:0] lsq_issue_sdb_credit_o,
    output fof_done_t                   lsq_issue_fof_o,

    output lsq_done_t  lsq_ctu_done_o,
    output store_err_t lsq_all_store_err_o,

    // Lane groups
    input  xfer_data_t [NumLg-1:0] lg_lsq_xfer_i,
    output vrf_wr_t    [NumLg-1:0] lsq_lg_wr_o,
    input  logic       [NumLg-1:0] lg_lsq_wr_ready_i,
    output row_post_t  [NumLg-1:0] lsq_rs_post_o,
    input  mask_dist_t             xlu_all_mask_i,

    // Sorter
    output logic     lsq_isc_valid_o,
    output isc_in_t  lsq_isc_o,
    input  logic     isc_lsq_ready_i,
    input  logic     isc_lsq_valid_i,
    input  isc_out_t isc_lsq_i,
    output logic     lsq_isc_ready_o,

    // AXI4 read
    output logic    [NumPorts-1:0] lsq_mem_ar_valid_o,
    output axi_ar_t [NumPorts-1:0] lsq_mem_ar_o,
    input  logic    [NumPorts-1:0] mem_lsq_ar_ready_i,
    input  logic    [NumPorts-1:0] mem_lsq_r_valid_i,
    input  axi_r_t  [NumPorts-1:0] mem_lsq_r_i,
    output logic    [NumPorts-1:0] lsq_mem_r_ready_o,

    // AXI4 write
    output logic    [NumPorts-1:0] lsq_mem_aw_valid_o,
    output axi_aw_t [NumPorts-1:0] lsq_mem_aw_o,
    input  logic    [NumPorts-1:0] mem_lsq_aw_ready_i,
    output logic    [NumPorts-1:0] lsq_mem_w_valid_o,
    output axi_w_t  [NumPorts-1:0] lsq_mem_w_o,
    input  logic    [NumPorts-1:0] mem_lsq_w_ready_i,
    input  logic    [NumPorts-1:0] mem_lsq_b_valid_i,
    input  axi_b_t  [NumPorts-1:0] mem_lsq_b_i,
    output logic    [NumPorts-1:0] lsq_mem_b_ready_o,

    output logic [NumCtx-1:0] lsq_cfg_mem_stall_o
);

endmodule
