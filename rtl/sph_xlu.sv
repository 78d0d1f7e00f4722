// Cross-lane unit

module sph_xlu
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input flush_t                ctu_all_flush_i,
    input epoch_t   [NumCtx-1:0] ctu_all_epoch_i,

    // Jobs
    input  logic              issue_xlu_valid_i,
    input  uop_t              issue_all_uop_i,
    output logic [NumCtx-1:0] xlu_issue_ready_o,

    // Lane group ports
    input  logic         [NumLg-1:0][NumPregs-1:0][RowsPerReg-1:0] lg_xlu_ready_i,
    output vrf_rd_t                                                xlu_lg_rd_o,
    input  logic         [NumLg-1:0]                               lg_xlu_rd_ready_i,
    input  logic         [NumLg-1:0]                               lg_xlu_rdata_valid_i,
    input  lg_row_data_t [NumLg-1:0]                               lg_xlu_rdata_i,
    output vrf_wr_t      [NumLg-1:0]                               xlu_lg_wr_o,
    input  logic         [NumLg-1:0]                               lg_xlu_wr_ready_i,
    input  cmp_bits_t    [NumLg-1:0]                               lg_xlu_cmp_i,

    output mask_dist_t xlu_all_mask_o,
    output xlu_done_t  xlu_ctu_done_o
);

endmodule
