// Top-level cover points

module sph_vpu_cover
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [NumCtx-1:0] core_vpu_issue_valid_i,
    input core_issue_t [NumCtx-1:0] core_vpu_issue_i,
    input logic        [NumCtx-1:0] vpu_core_issue_ready_o,
    input logic        [NumCtx-1:0] vpu_core_cmpl_valid_o,
    input core_cmpl_t  [NumCtx-1:0] vpu_core_cmpl_o,
    input logic        [NumCtx-1:0] core_vpu_cmpl_ready_i,
    input apb_req_t                 apb_vpu_req_i,
    input apb_rsp_t                 vpu_apb_rsp_o,

    input logic   [NumPorts-1:0] vpu_mem_ar_valid_o,
    input logic   [NumPorts-1:0] mem_vpu_ar_ready_i,
    input logic   [NumPorts-1:0] mem_vpu_r_valid_i,
    input axi_r_t [NumPorts-1:0] mem_vpu_r_i,
    input logic   [NumPorts-1:0] vpu_mem_r_ready_o,

    input flush_t                                ctu_all_flush,
    input logic       [  NumCtx-1:0]             issue_lsq_desc_valid,
    input mem_desc_t  [  NumCtx-1:0]             issue_lsq_desc,
    input logic       [  NumCtx-1:0]             lsq_issue_desc_ready,
    input logic       [  NumCtx-1:0]             lsq_issue_sdb_wait,
    input logic       [   NumLg-1:0][NumCtx-1:0] rs_issue_wait,
    input lg_op_t     [   NumLg-1:0]             rs_lg_op,
    input logic       [   NumLg-1:0]             lg_rs_op_ready,
    input mask_dist_t                            xlu_all_mask,
    input store_err_t [NumPorts-1:0]             lsq_all_store_err,
    input logic                                  lsq_isc_valid,
    input isc_in_t                               lsq_isc,
    input logic                                  isc_lsq_ready
);

  localparam int AgeW = $clog2(LatFma + 1);
  localparam int OpenW = $clog2(NumPorts * NumRdTrk + 1);

  default clocking cb @(posedge clk_i);
  endclocking

  // Sorter groups of equal addresses
  logic group_taken;
  logic group_full;
  logic group_same;

  assign group_taken = lsq_isc_valid && isc_lsq_ready;

  always_comb begin
    group_full = 1'b1;
    group_same = 1'b1;
    for (int s = 0; s < SorterWidth; s++) begin
      group_full &= lsq_isc.elems[s].valid;
      group_same &= (lsq_isc.elems[s].addr == lsq_isc.elems[0].addr);
    end
  end

  c_scatter_16way_dup :
  cover property (disable iff (!rst_ni) group_taken && lsq_isc.store && group_full && group_same);

  // Micro-ops whose every element is masked off
  c_mask_all_off :
  cover property (disable iff (!rst_ni) xlu_all_mask.valid && (xlu_all_mask.bits == '0));

  // Traps part way through a memory access
  logic [NumCtx-1:0] cmpl_taken;
  logic [NumCtx-1:0] load_fault_mid;
  logic [NumCtx-1:0] store_fault_mid;

  assign cmpl_taken = vpu_core_cmpl_valid_o & core_vpu_cmpl_ready_i;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      load_fault_mid[c] = cmpl_taken[c] && vpu_core_cmpl_o[c].trap &&
          (vpu_core_cmpl_o[c].cause == CauseLoadAccess) && (vpu_core_cmpl_o[c].vstart != '0);
      store_fault_mid[c] = cmpl_taken[c] && vpu_core_cmpl_o[c].trap &&
          (vpu_core_cmpl_o[c].cause == CauseStoreAccess) && (vpu_core_cmpl_o[c].vstart != '0);
    end
  end

  c_load_fault_mid_vector :
  cover property (disable iff (!rst_ni) |load_fault_mid);

  c_store_fault_mid_vector :
  cover property (disable iff (!rst_ni) |store_fault_mid);

  // Memory descriptors by kind
  logic [NumCtx-1:0] desc_taken;
  logic [NumCtx-1:0] gather_resume;
  logic [NumCtx-1:0] early_load;
  logic [NumCtx-1:0] fence;

  assign desc_taken = issue_lsq_desc_valid & lsq_issue_desc_ready;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      gather_resume[c] = desc_taken[c] && !issue_lsq_desc[c].store &&
          (issue_lsq_desc[c].mode inside {MemIdxOrd, MemIdxUnord}) &&
          (issue_lsq_desc[c].vstart != '0);
      early_load[c] = desc_taken[c] && issue_lsq_desc[c].early;
      fence[c] = desc_taken[c] && (issue_lsq_desc[c].mode == MemFence);
    end
  end

  c_gather_resume_vstart :
  cover property (disable iff (!rst_ni) |gather_resume);

  c_early_load :
  cover property (disable iff (!rst_ni) |early_load);

  c_fence :
  cover property (disable iff (!rst_ni) |fence);

  // Bus errors
  logic [NumPorts-1:0] r_error;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      r_error[p] = mem_vpu_r_valid_i[p] && vpu_mem_r_ready_o[p] && mem_vpu_r_i[p].resp[1];
    end
  end

  c_read_error :
  cover property (disable iff (!rst_ni) |r_error);

  logic [NumPorts-1:0] store_error;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) store_error[p] = lsq_all_store_err[p].valid;
  end

  c_store_error :
  cover property (disable iff (!rst_ni) |store_error);

  c_apb_error :
  cover property (disable iff (!rst_ni)
      apb_vpu_req_i.psel && apb_vpu_req_i.penable && vpu_apb_rsp_o.pready && vpu_apb_rsp_o.pslverr);

  // Flush of one context beside another's FMA rows
  logic [NumLg-1:0][NumCtx-1:0][AgeW-1:0] fma_age_q;
  logic [NumCtx-1:0] fma_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fma_age_q <= '0;
    end else begin
      for (int g = 0; g < NumLg; g++) begin
        for (int c = 0; c < NumCtx; c++) begin
          if (rs_lg_op[g].valid && lg_rs_op_ready[g] && (rs_lg_op[g].fu == FuFma) &&
              (rs_lg_op[g].ctx == ctx_t'(c))) begin
            fma_age_q[g][c] <= AgeW'(LatFma);
          end else if (fma_age_q[g][c] != '0) begin
            fma_age_q[g][c] <= fma_age_q[g][c] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    fma_busy = '0;
    for (int g = 0; g < NumLg; g++) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (fma_age_q[g][c] != '0) fma_busy[c] = 1'b1;
      end
    end
  end

  c_flush_beside_fma :
  cover property (disable iff (!rst_ni)
      ctu_all_flush.valid && |(fma_busy & ~(NumCtx'(1) << ctu_all_flush.ctx)));

  // Contention between contexts
  c_all_ctx_issue :
  cover property (disable iff (!rst_ni) &(core_vpu_issue_valid_i & vpu_core_issue_ready_o));

  c_rs_shared_wait :
  cover property (disable iff (!rst_ni) |rs_issue_wait);

  c_sdb_wait :
  cover property (disable iff (!rst_ni) |lsq_issue_sdb_wait);

  // Reset with reads open on AXI
  logic [OpenW-1:0] reads_open_q;
  logic [OpenW-1:0] ar_count;
  logic [OpenW-1:0] r_last_count;

  always_comb begin
    ar_count = '0;
    r_last_count = '0;
    for (int p = 0; p < NumPorts; p++) begin
      ar_count += OpenW'(vpu_mem_ar_valid_o[p] && mem_vpu_ar_ready_i[p]);
      r_last_count += OpenW'(mem_vpu_r_valid_i[p] && vpu_mem_r_ready_o[p] && mem_vpu_r_i[p].last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reads_open_q <= '0;
    else reads_open_q <= reads_open_q + ar_count - r_last_count;
  end

  c_reset_mid_traffic :
  cover property (rst_ni && (reads_open_q != '0) ##1 !rst_ni);

  // FMA row steps by rounding mode and width
  logic [4:0] fma_rm32;
  logic [4:0] fma_rm64;

  always_comb begin
    fma_rm32 = '0;
    fma_rm64 = '0;
    for (int g = 0; g < NumLg; g++) begin
      if (rs_lg_op[g].valid && lg_rs_op_ready[g] && (rs_lg_op[g].fu == FuFma) &&
          (rs_lg_op[g].frm <= 3'd4)) begin
        if (rs_lg_op[g].sew64) fma_rm64[rs_lg_op[g].frm] = 1'b1;
        else fma_rm32[rs_lg_op[g].frm] = 1'b1;
      end
    end
  end

  c_fma_rne_fp32 :
  cover property (disable iff (!rst_ni) fma_rm32[0]);

  c_fma_rne_fp64 :
  cover property (disable iff (!rst_ni) fma_rm64[0]);

  c_fma_rtz_fp32 :
  cover property (disable iff (!rst_ni) fma_rm32[1]);

  c_fma_rtz_fp64 :
  cover property (disable iff (!rst_ni) fma_rm64[1]);

  c_fma_rdn_fp32 :
  cover property (disable iff (!rst_ni) fma_rm32[2]);

  c_fma_rdn_fp64 :
  cover property (disable iff (!rst_ni) fma_rm64[2]);

  c_fma_rup_fp32 :
  cover property (disable iff (!rst_ni) fma_rm32[3]);

  c_fma_rup_fp64 :
  cover property (disable iff (!rst_ni) fma_rm64[3]);

  c_fma_rmm_fp32 :
  cover property (disable iff (!rst_ni) fma_rm32[4]);

  c_fma_rmm_fp64 :
  cover property (disable iff (!rst_ni) fma_rm64[4]);

  // Memory instructions by form and direction
  logic [MemFence:0] form_load;
  logic [MemFence:0] form_store;

  always_comb begin
    form_load  = '0;
    form_store = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (desc_taken[c] && issue_lsq_desc[c].store) form_store[issue_lsq_desc[c].mode] = 1'b1;
      if (desc_taken[c] && !issue_lsq_desc[c].store) form_load[issue_lsq_desc[c].mode] = 1'b1;
    end
  end

  c_mem_unit_load :
  cover property (disable iff (!rst_ni) form_load[MemUnit]);

  c_mem_unit_store :
  cover property (disable iff (!rst_ni) form_store[MemUnit]);

  c_mem_strided_load :
  cover property (disable iff (!rst_ni) form_load[MemStrided]);

  c_mem_strided_store :
  cover property (disable iff (!rst_ni) form_store[MemStrided]);

  c_mem_ordered_load :
  cover property (disable iff (!rst_ni) form_load[MemIdxOrd]);

  c_mem_ordered_store :
  cover property (disable iff (!rst_ni) form_store[MemIdxOrd]);

  c_mem_unordered_load :
  cover property (disable iff (!rst_ni) form_load[MemIdxUnord]);

  c_mem_unordered_store :
  cover property (disable iff (!rst_ni) form_store[MemIdxUnord]);

  // Whole-register loads travel as unit-stride descriptors, so take them from the issue channel
  logic whole_load_taken;

  always_comb begin
    whole_load_taken = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (core_vpu_issue_valid_i[c] && vpu_core_issue_ready_o[c]
          && (core_vpu_issue_i[c].insn[6:0] == 7'b0000111)
          && (core_vpu_issue_i[c].insn[27:26] == 2'b00)
          && (core_vpu_issue_i[c].insn[24:20] == 5'b01000))
        whole_load_taken = 1'b1;
    end
  end

  c_mem_whole_load :
  cover property (disable iff (!rst_ni) whole_load_taken);

  c_mem_whole_store :
  cover property (disable iff (!rst_ni) form_store[MemWhole]);

  c_mem_mask_load :
  cover property (disable iff (!rst_ni) form_load[MemMask]);

  c_mem_mask_store :
  cover property (disable iff (!rst_ni) form_store[MemMask]);

  // Traps by cause
  logic [CauseStoreAccess:0] trap_cause;

  always_comb begin
    trap_cause = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (cmpl_taken[c] && vpu_core_cmpl_o[c].trap && (vpu_core_cmpl_o[c].cause <= CauseStoreAccess)) begin
        trap_cause[vpu_core_cmpl_o[c].cause] = 1'b1;
      end
    end
  end

  c_trap_illegal :
  cover property (disable iff (!rst_ni) trap_cause[CauseIllegal]);

  c_trap_load_misaligned :
  cover property (disable iff (!rst_ni) trap_cause[CauseLoadMisaligned]);

  c_trap_load_access :
  cover property (disable iff (!rst_ni) trap_cause[CauseLoadAccess]);

  c_trap_store_misaligned :
  cover property (disable iff (!rst_ni) trap_cause[CauseStoreMisaligned]);

  c_trap_store_access :
  cover property (disable iff (!rst_ni) trap_cause[CauseStoreAccess]);

endmodule

bind sph_vpu sph_vpu_cover u_vpu_cover (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .core_vpu_issue_valid_i(core_vpu_issue_valid_i),
    .core_vpu_issue_i      (core_vpu_issue_i),
    .vpu_core_issue_ready_o(vpu_core_issue_ready_o),
    .vpu_core_cmpl_valid_o (vpu_core_cmpl_valid_o),
    .vpu_core_cmpl_o       (vpu_core_cmpl_o),
    .core_vpu_cmpl_ready_i (core_vpu_cmpl_ready_i),
    .apb_vpu_req_i         (apb_vpu_req_i),
    .vpu_apb_rsp_o         (vpu_apb_rsp_o),
    .vpu_mem_ar_valid_o    (vpu_mem_ar_valid_o),
    .mem_vpu_ar_ready_i    (mem_vpu_ar_ready_i),
    .mem_vpu_r_valid_i     (mem_vpu_r_valid_i),
    .mem_vpu_r_i           (mem_vpu_r_i),
    .vpu_mem_r_ready_o     (vpu_mem_r_ready_o),
    .ctu_all_flush         (ctu_all_flush),
    .issue_lsq_desc_valid  (issue_lsq_desc_valid),
    .issue_lsq_desc        (issue_lsq_desc),
    .lsq_issue_desc_ready  (lsq_issue_desc_ready),
    .lsq_issue_sdb_wait    (lsq_issue_sdb_wait),
    .rs_issue_wait         (rs_issue_wait),
    .rs_lg_op              (rs_lg_op),
    .lg_rs_op_ready        (lg_rs_op_ready),
    .xlu_all_mask          (xlu_all_mask),
    .lsq_all_store_err     (lsq_all_store_err),
    .lsq_isc_valid         (lsq_isc_valid),
    .lsq_isc               (lsq_isc),
    .isc_lsq_ready         (isc_lsq_ready)
);
