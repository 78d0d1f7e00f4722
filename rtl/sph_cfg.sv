// Configuration and monitoring

module sph_cfg
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_cfg_req_i,
    output apb_rsp_t cfg_apb_rsp_o,

    output ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_o,

    // Monitoring
    input logic       [NumCtx-1:0][ElemOpsW-1:0] ctu_cfg_elem_ops_i,
    input logic       [NumCtx-1:0]               issue_cfg_stall_i,
    input logic       [NumCtx-1:0]               lsq_cfg_mem_stall_i,
    input store_err_t                            lsq_all_store_err_i,

    output logic [NumCtx-1:0] cfg_core_error_o,
    output logic              cfg_irq_o
);

endmodule
