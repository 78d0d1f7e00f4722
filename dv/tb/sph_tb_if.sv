// Testbench signal bundle

interface sph_tb_if
  import sph_pkg::*;
();

  // Clock and reset
  logic                       clk;
  logic                       rst_n;

  // Core issue channels
  logic        [  NumCtx-1:0] core_vpu_issue_valid;
  core_issue_t [  NumCtx-1:0] core_vpu_issue;
  logic        [  NumCtx-1:0] vpu_core_issue_ready;
  logic        [  NumCtx-1:0] vpu_core_vl_valid;
  xlen_t       [  NumCtx-1:0] vpu_core_vl;

  // Core completion channels
  logic        [  NumCtx-1:0] vpu_core_cmpl_valid;
  core_cmpl_t  [  NumCtx-1:0] vpu_core_cmpl;
  logic        [  NumCtx-1:0] core_vpu_cmpl_ready;
  logic        [  NumCtx-1:0] core_vpu_trap_ack;
  logic        [  NumCtx-1:0] vpu_core_error;
  logic                       vpu_irq;

  // Configuration
  apb_req_t                   apb_vpu_req;
  apb_rsp_t                   vpu_apb_rsp;

  // Memory read
  logic        [NumPorts-1:0] vpu_mem_ar_valid;
  axi_ar_t     [NumPorts-1:0] vpu_mem_ar;
  logic        [NumPorts-1:0] mem_vpu_ar_ready;
  logic        [NumPorts-1:0] mem_vpu_r_valid;
  axi_r_t      [NumPorts-1:0] mem_vpu_r;
  logic        [NumPorts-1:0] vpu_mem_r_ready;

  // Memory write
  logic        [NumPorts-1:0] vpu_mem_aw_valid;
  axi_aw_t     [NumPorts-1:0] vpu_mem_aw;
  logic        [NumPorts-1:0] mem_vpu_aw_ready;
  logic        [NumPorts-1:0] vpu_mem_w_valid;
  axi_w_t      [NumPorts-1:0] vpu_mem_w;
  logic        [NumPorts-1:0] mem_vpu_w_ready;
  logic        [NumPorts-1:0] mem_vpu_b_valid;
  axi_b_t      [NumPorts-1:0] mem_vpu_b;
  logic        [NumPorts-1:0] vpu_mem_b_ready;

endinterface
