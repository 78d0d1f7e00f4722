// Reservation station bank

module sph_rs_bank
  import sph_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input lg_id_t lg_id_i,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input flush_t                ctu_all_flush_i,
    input epoch_t   [NumCtx-1:0] ctu_all_epoch_i,

    // Dispatch
    input  logic              issue_rs_valid_i,
    input  uop_t              issue_all_uop_i,
    output logic [NumCtx-1:0] rs_issue_ready_o,

    // Wake-up
    input logic       [NumPregs-1:0][RowsPerReg-1:0] lg_rs_ready_i,
    input row_evt_t   [         1:0]                 lg_rs_evt_i,
    input row_post_t                                 lsq_rs_post_i,
    input mask_dist_t                                xlu_all_mask_i,

    // Row steps
    output lg_op_t   rs_lg_op_o,
    input  logic     lg_rs_op_ready_i,
    output lg_xfer_t rs_lg_xfer_o,
    input  logic     lg_rs_xfer_ready_i
);

endmodule
