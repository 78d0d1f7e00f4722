// Lane group

module sph_lane_group
  import sph_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input lg_id_t lg_id_i,

    input flush_t                   ctu_all_flush_i,
    input epoch_t      [NumCtx-1:0] ctu_all_epoch_i,
    input preg_alloc_t              issue_lg_alloc_i,

    // Row steps
    input  lg_op_t   rs_lg_op_i,
    output logic     lg_rs_op_ready_o,
    input  lg_xfer_t rs_lg_xfer_i,
    output logic     lg_rs_xfer_ready_o,

    // Row readiness and completion
    output row_evt_t [         1:0]                 lg_rs_evt_o,
    output logic     [NumPregs-1:0][RowsPerReg-1:0] lg_all_ready_o,
    output lg_done_t                                lg_ctu_done_o,

    // Load-store queue
    output xfer_data_t lg_lsq_xfer_o,
    input  vrf_wr_t    lsq_lg_wr_i,
    output logic       lg_lsq_wr_ready_o,

    // Cross-lane unit
    input  vrf_rd_t      xlu_lg_rd_i,
    output logic         lg_xlu_rd_ready_o,
    output logic         lg_xlu_rdata_valid_o,
    output lg_row_data_t lg_xlu_rdata_o,
    input  vrf_wr_t      xlu_lg_wr_i,
    output logic         lg_xlu_wr_ready_o,
    output cmp_bits_t    lg_xlu_cmp_o
);

endmodule
