// Cross-lane unit

module sph_xlu
  import sph_pkg::*;
  import sph_xlu_pkg::*;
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
    output xlu_done_t xlu_ctu_done_o,
    output logic [NumCtx-1:0] xlu_ctu_stale_o
);

  logic [NumCtx-1:0] flushed;

  always_comb begin
    flushed = '0;
    flushed[ctu_all_flush_i.ctx] = ctu_all_flush_i.valid;
  end

  // Classify the incoming micro-op
  job_t issue_job;

  always_comb begin
    issue_job.kind = JobMaskDist;
    if (is_compare(issue_all_uop_i.op)) begin
      issue_job.kind = JobCompare;
    end else if (issue_all_uop_i.op inside {OpRgather, OpRgatherX, OpCompress}) begin
      issue_job.kind = JobGather;
    end else if (issue_all_uop_i.fu == FuXlu) begin
      issue_job.kind = (issue_all_uop_i.op inside {OpMvXs, OpFmvFs, OpCpop, OpFirst}) ? JobScalar :
          JobReduce;
    end
    issue_job.epoch = issue_all_uop_i.epoch;
    issue_job.rob = issue_all_uop_i.rob;
    issue_job.op = issue_all_uop_i.op;
    issue_job.sew64 = issue_all_uop_i.sew64;
    issue_job.frm = issue_all_uop_i.frm;
    // The vcompress mask is read from vs1 in the mask step
    issue_job.masked = issue_all_uop_i.masked || (issue_all_uop_i.op == OpCompress);
    issue_job.uop_idx = issue_all_uop_i.uop_idx;
    issue_job.last = issue_all_uop_i.uop_last;
    issue_job.vd = issue_all_uop_i.vd;
    issue_job.old_vd = issue_all_uop_i.old_vd;
    issue_job.vs1 = issue_all_uop_i.vs1;
    issue_job.vs2 = issue_all_uop_i.vs2;
    issue_job.v0 = issue_all_uop_i.v0;
    issue_job.by_scalar = !issue_all_uop_i.vs1_valid;
    issue_job.scalar = issue_all_uop_i.scalar;
    issue_job.body_start = issue_all_uop_i.body_start;
    issue_job.body_end = issue_all_uop_i.body_end;
  end

  // Shared state seen by every context
  logic rd_fire;
  ctx_t rd_ctx;
  logic [NumCtx-1:0] arb_grant;
  logic arb_grant_valid;
  logic [TagCountW-1:0] tag_count_q;
  logic ret_valid_q;
  logic rd_room;
  logic [WqCountW-1:0] wq_count;
  logic [NumCtx-1:0] tags_held;
  logic [NumCtx-1:0] tags_stale;
  logic [NumCtx-1:0] reduce_busy;
  logic [NumCtx-1:0] reduce_stale;
  logic [NumCtx-1:0] fred_busy;
  logic [NumCtx-1:0] fred_stale;
  xlen_t [NumCtx-1:0] fred_acc;
  logic [NumCtx-1:0] fred_flags_take;
  fflags_t [NumCtx-1:0] fred_flags;
  logic [NumCtx-1:0] fsum_busy;
  logic [NumCtx-1:0] fsum_stale;
  logic [NumCtx-1:0] fsum_finish;
  xlen_t [NumCtx-1:0] fsum_acc;
  fflags_t [NumCtx-1:0] fsum_flags;
  fflags_t [NumCtx-1:0] report_flags_q;
  logic [NumCtx-1:0] scalar_busy;
  logic [NumCtx-1:0] scalar_stale;
  logic [NumCtx-1:0] wq_stale;
  logic [NumCtx-1:0] cmp_pending;
  logic [NumCtx-1:0] cmp_clear;
  xlen_t [NumCtx-1:0] reduce_acc;
  xlen_t [NumCtx-1:0] scalar_result;
  logic [NumCtx-1:0] report_take;

  // Per-context job queue and step sequencer
  logic [NumCtx-1:0] job_push;
  job_t [NumCtx-1:0] job_head;
  logic [NumCtx-1:0] job_req;
  preg_t [NumCtx-1:0] step_preg;
  row_t [NumCtx-1:0] step_row;
  use_e [NumCtx-1:0] step_use;
  logic [NumCtx-1:0] report_valid_q;
  rob_idx_t [NumCtx-1:0] report_rob_q;
  epoch_t [NumCtx-1:0] report_epoch_q;
  xlen_t [NumCtx-1:0] report_value_q;
  logic [NumCtx-1:0][RowW-1:0] mask_q;

  // Gather state seen by the gather datapath
  logic [NumCtx-1:0] gather_start;
  logic [NumCtx-1:0] gather_clear;
  logic [NumCtx-1:0] gather_want;
  logic [NumCtx-1:0] gather_ready;
  logic [NumCtx-1:0] gather_grant;
  logic [NumCtx-1:0] gather_done;
  preg_t [NumCtx-1:0] gather_preg;
  row_t [NumCtx-1:0] gather_row;
  logic [NumCtx-1:0][1:0] gather_use;
  logic [NumCtx-1:0][4:0] gather_src;
  logic [NumCtx-1:0][RowHalves-1:0] gather_halves;
  logic [NumCtx-1:0][RankOffsetW-1:0] gather_offset;
  logic [NumCtx-1:0] head_sew64;
  logic [NumCtx-1:0] head_by_scalar;
  logic [NumCtx-1:0] head_compress;
  logic [NumCtx-1:0] head_last;
  logic [NumCtx-1:0][2:0] head_uop_idx;
  xlen_t [NumCtx-1:0] head_scalar;
  preg_t [NumCtx-1:0] head_vs1;
  preg_t [NumCtx-1:0] head_old;
  logic [NumCtx-1:0][3:0] gather_count_q;
  preg_t [NumCtx-1:0][7:0] gather_table_q;
  logic [NumCtx-1:0][RowsPerReg-1:0][RowHalves-1:0] head_active;

  // Rows ready in every lane group
  logic [NumPregs-1:0][RowsPerReg-1:0] all_ready;

  always_comb begin
    all_ready = '1;
    for (int g = 0; g < NumLg; g++) all_ready = all_ready & lg_xlu_ready_i[g];
  end

  logic [NumCtx-1:0] gather_step;
  logic [NumCtx-1:0][JobCountW-1:0] job_count;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    logic issue_here;

    assign issue_here = issue_xlu_valid_i && (issue_all_uop_i.ctx == ctx_t'(c));
    assign job_push[c] = issue_here && !flushed[c] && (issue_all_uop_i.epoch == ctu_all_epoch_i[c]);
    assign gather_grant[c] = rd_fire && (rd_ctx == ctx_t'(c)) && gather_step[c];

    sph_xlu_job u_job (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(flushed[c]),
        .issue_here_i(issue_here),
        .push_i(job_push[c]),
        .issue_job_i(issue_job),
        .issue_ready_o(xlu_issue_ready_o[c]),
        .count_o(job_count[c]),
        .all_ready_i(all_ready),
        .req_o(job_req[c]),
        .grant_i(rd_fire && (rd_ctx == ctx_t'(c))),
        .head_o(job_head[c]),
        .preg_o(step_preg[c]),
        .row_o(step_row[c]),
        .use_o(step_use[c]),
        .mask_i(mask_q[c]),
        .active_o(head_active[c]),
        .tags_held_i(tags_held[c]),
        .busy_i(tags_held[c] || reduce_busy[c] || fred_busy[c] || fsum_busy[c] || scalar_busy[c]),
        .osum_busy_i(fred_busy[c]),
        .cmp_pending_i(cmp_pending[c]),
        .cmp_clear_o(cmp_clear[c]),
        .fsum_finish_o(fsum_finish[c]),
        .gather_want_i(gather_want[c]),
        .gather_ready_i(gather_ready[c]),
        .gather_done_i(gather_done[c]),
        .gather_preg_i(gather_preg[c]),
        .gather_row_i(gather_row[c]),
        .gather_start_o(gather_start[c]),
        .gather_step_o(gather_step[c]),
        .gather_clear_o(gather_clear[c]),
        .gather_table_o(gather_table_q[c]),
        .gather_count_o(gather_count_q[c]),
        .scalar_result_i(scalar_result[c]),
        .flags_i(fred_flags[c] | fsum_flags[c]),
        .flags_take_o(fred_flags_take[c]),
        .report_take_i(report_take[c]),
        .report_valid_o(report_valid_q[c]),
        .report_rob_o(report_rob_q[c]),
        .report_epoch_o(report_epoch_q[c]),
        .report_value_o(report_value_q[c]),
        .report_flags_o(report_flags_q[c])
    );

    assign head_sew64[c] = job_head[c].sew64;
    assign head_by_scalar[c] = job_head[c].by_scalar;
    assign head_compress[c] = (job_head[c].op == OpCompress);
    assign head_last[c] = job_head[c].last;
    assign head_uop_idx[c] = job_head[c].uop_idx;
    assign head_scalar[c] = job_head[c].scalar;
    assign head_vs1[c] = job_head[c].vs1;
    assign head_old[c] = job_head[c].old_vd;
  end

  // Pick a context, one row step per grant
  logic [NumCtx-1:0][CreditW+1:0] arb_credit;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0][WeightW-1:0] arb_weight;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      arb_weight[c] = (cfg_all_ctx_i[c].weight == '0) ? WeightW'(1) : cfg_all_ctx_i[c].weight;
      arb_burst[c]  = cfg_all_ctx_i[c].burst_credit;
    end
  end

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (1),
      .CreditW(CreditW)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (job_req),
      .wait_i       ('0),
      .cost_i       ('1),
      .weight_i     (arb_weight),
      .burst_i      (arb_burst),
      .credit_o     (arb_credit),
      .grant_o      (arb_grant),
      .grant_valid_o(arb_grant_valid),
      .grant_idx_o  (rd_ctx),
      .advance_i    (rd_fire)
  );

  // Send the read to every lane group at once, leaving room for its copy write
  assign rd_room = (32'(tag_count_q) + 32'(ret_valid_q) + 32'(wq_count)) < WqDepth;
  assign rd_fire = arb_grant_valid && (&lg_xlu_rd_ready_i) && rd_room;

  assign xlu_lg_rd_o.valid = rd_fire;
  assign xlu_lg_rd_o.preg = step_preg[rd_ctx];
  assign xlu_lg_rd_o.row = step_row[rd_ctx];

  // Reads in flight, answered in order
  tag_t [TagDepth-1:0] tag_q;
  logic [TagPtrW-1:0] tag_wr_ptr_q;
  logic [TagPtrW-1:0] tag_rd_ptr_q;
  tag_t tag_new;
  tag_t ret_tag;
  logic ret_valid;
  logic ret_live;

  always_comb begin
    tag_new.ctx = rd_ctx;
    tag_new.epoch = job_head[rd_ctx].epoch;
    tag_new.live = 1'b1;
    tag_new.use_kind = step_use[rd_ctx];
    tag_new.gather_use = gather_use[rd_ctx];
    tag_new.src = gather_src[rd_ctx];
    tag_new.sew64 = job_head[rd_ctx].sew64;
    tag_new.compress = (job_head[rd_ctx].op == OpCompress);
    tag_new.halves = gather_halves[rd_ctx];
    tag_new.offset = gather_offset[rd_ctx];
    tag_new.row = step_row[rd_ctx];
  end

  logic in_valid;
  tag_t in_tag;
  logic in_live;

  assign in_valid = lg_xlu_rdata_valid_i[0];
  assign in_tag = tag_q[tag_rd_ptr_q];
  assign in_live = in_valid && in_tag.live && !flushed[in_tag.ctx] &&
      (in_tag.epoch == ctu_all_epoch_i[in_tag.ctx]);

  // Register each returned row with its tag before it is routed
  tag_t ret_tag_q;
  logic [RowW-1:0] ret_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      ret_tag_q <= in_tag;
      ret_tag_q.live <= in_live;
      ret_data_q <= lg_xlu_rdata_i;
    end
  end

  assign ret_valid = ret_valid_q;
  assign ret_tag   = ret_tag_q;
  assign ret_live  = ret_valid && ret_tag.live && !flushed[ret_tag.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_ptr_q <= '0;
      tag_rd_ptr_q <= '0;
      tag_count_q <= '0;
      tag_q <= '0;
    end else begin
      if (rd_fire) tag_wr_ptr_q <= tag_wr_ptr_q + 1'b1;
      if (in_valid) tag_rd_ptr_q <= tag_rd_ptr_q + 1'b1;
      if (rd_fire != in_valid) begin
        tag_count_q <= rd_fire ? tag_count_q + 1'b1 : tag_count_q - 1'b1;
      end

      // Kill a flushed context's reads, their data still has to drain
      for (int t = 0; t < TagDepth; t++) begin
        if (flushed[tag_q[t].ctx]) tag_q[t].live <= 1'b0;
      end
      if (in_valid) tag_q[tag_rd_ptr_q].live <= 1'b0;
      if (rd_fire) tag_q[tag_wr_ptr_q] <= tag_new;
    end
  end

  always_comb begin
    tags_held  = '0;
    tags_stale = '0;
    for (int t = 0; t < TagDepth; t++) begin
      if (tag_q[t].live) begin
        tags_held[tag_q[t].ctx] = 1'b1;
      end
      if (tag_q[t].live && (tag_q[t].epoch != ctu_all_epoch_i[tag_q[t].ctx])) begin
        tags_stale[tag_q[t].ctx] = 1'b1;
      end
    end
    if (ret_valid && ret_tag.live) begin
      tags_held[ret_tag.ctx] = 1'b1;
      if (ret_tag.epoch != ctu_all_epoch_i[ret_tag.ctx]) tags_stale[ret_tag.ctx] = 1'b1;
    end
  end

  // Returned row and the job it serves
  logic [RowW-1:0] ret_data;
  job_t ret_job;

  assign ret_data = ret_data_q;
  assign ret_job  = job_head[ret_tag.ctx];

  // Keep v0 for the job's later rows
  for (genvar c = 0; c < NumCtx; c++) begin : gen_mask
    always_ff @(posedge clk_i) begin
      if (ret_live && (ret_tag.ctx == ctx_t'(c)) && (ret_tag.use_kind == UseMask)) begin
        mask_q[c] <= ret_data;
      end
    end
  end

  // Broadcast the mask bits of one micro-op
  logic mask_valid_q;
  ctx_t mask_ctx_q;
  rob_idx_t mask_rob_q;
  logic [MaxElemsPerReg-1:0] mask_bits_q;
  logic mask_out;

  assign mask_out = ret_live && (ret_tag.use_kind == UseMaskDist);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mask_valid_q <= 1'b0;
    else mask_valid_q <= mask_out;
  end

  // The second micro-op of a merge whose vs1 is vd takes vs2 where the mask is clear
  logic [MaxElemsPerReg-1:0] mask_slice;

  assign mask_slice = ret_job.sew64 ? MaxElemsPerReg'(ret_data[ret_job.uop_idx*Elems64+:Elems64]) :
      ret_data[ret_job.uop_idx*MaxElemsPerReg+:MaxElemsPerReg];

  always_ff @(posedge clk_i) begin
    if (mask_out) begin
      mask_ctx_q  <= ret_tag.ctx;
      mask_rob_q  <= ret_job.rob;
      mask_bits_q <= (ret_job.op == OpMergeInv) ? ~mask_slice : mask_slice;
    end
  end

  assign xlu_all_mask_o.valid = mask_valid_q;
  assign xlu_all_mask_o.ctx   = mask_ctx_q;
  assign xlu_all_mask_o.rob   = mask_rob_q;
  assign xlu_all_mask_o.bits  = mask_bits_q;

  // Active halves of a reduction row
  logic [RowHalves-1:0] red_active;

  assign red_active = head_active[ret_tag.ctx][ret_tag.row];

  sph_xlu_reduce u_reduce (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .init_valid_i   (ret_live && (ret_tag.use_kind == UseInit)),
      .init_ctx_i     (ret_tag.ctx),
      .init_op_i      (ret_job.op),
      .init_sew64_i   (ret_job.sew64),
      .init_value_i   (ret_data[XlenW-1:0]),
      .row_valid_i    (ret_live && (ret_tag.use_kind == UseReduce)),
      .row_ctx_i      (ret_tag.ctx),
      .row_epoch_i    (ret_tag.epoch),
      .row_op_i       (ret_job.op),
      .row_sew64_i    (ret_job.sew64),
      .row_active_i   (red_active),
      .row_data_i     (ret_data),
      .acc_o          (reduce_acc),
      .busy_o         (reduce_busy),
      .stale_o        (reduce_stale)
  );

  sph_xlu_fred u_fred (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .init_valid_i   (ret_live && (ret_tag.use_kind == UseInit)),
      .init_ctx_i     (ret_tag.ctx),
      .init_value_i   (ret_data[XlenW-1:0]),
      .row_valid_i    (ret_live && (ret_tag.use_kind == UseFred) && !is_ftree(ret_job.op)),
      .row_ctx_i      (ret_tag.ctx),
      .row_epoch_i    (ret_tag.epoch),
      .row_sew64_i    (ret_job.sew64),
      .row_frm_i      (ret_job.frm),
      .row_active_i   (red_active),
      .row_data_i     (ret_data),
      .acc_o          (fred_acc),
      .flags_take_i   (fred_flags_take),
      .flags_o        (fred_flags),
      .busy_o         (fred_busy),
      .stale_o        (fred_stale)
  );

  // Unordered FP reductions, tree and partial values
  logic fsum_row_valid;
  sph_xlu_pkg::fsum_t fsum_row_ctrl;
  logic [WordW-1:0] fsum_row_value;
  logic fsum_row_has;
  fflags_t fsum_row_flags;
  logic [NumCtx-1:0] ftree_busy;
  logic [NumCtx-1:0] ftree_stale;

  sph_xlu_ftree u_ftree (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .row_valid_i    (ret_live && (ret_tag.use_kind == UseFred) && is_ftree(ret_job.op)),
      .row_ctx_i      (ret_tag.ctx),
      .row_epoch_i    (ret_tag.epoch),
      .row_op_i       (ret_job.op),
      .row_sew64_i    (ret_job.sew64),
      .row_frm_i      (ret_job.frm),
      .row_slot_i     ({ret_job.uop_idx[0], ret_tag.row}),
      .row_active_i   (red_active),
      .row_data_i     (ret_data),
      .out_valid_o    (fsum_row_valid),
      .out_ctrl_o     (fsum_row_ctrl),
      .out_value_o    (fsum_row_value),
      .out_has_o      (fsum_row_has),
      .out_flags_o    (fsum_row_flags),
      .busy_o         (ftree_busy),
      .stale_o        (ftree_stale)
  );

  sph_xlu_ffold u_ffold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .init_valid_i   (ret_live && (ret_tag.use_kind == UseInit)),
      .init_ctx_i     (ret_tag.ctx),
      .init_value_i   (ret_data[XlenW-1:0]),
      .row_valid_i    (fsum_row_valid),
      .row_ctrl_i     (fsum_row_ctrl),
      .row_value_i    (fsum_row_value),
      .row_has_i      (fsum_row_has),
      .row_flags_i    (fsum_row_flags),
      .rows_busy_i    (ftree_busy),
      .rows_stale_i   (ftree_stale),
      .finish_i       (fsum_finish),
      .acc_o          (fsum_acc),
      .flags_take_i   (fred_flags_take),
      .flags_o        (fsum_flags),
      .busy_o         (fsum_busy),
      .stale_o        (fsum_stale)
  );

  sph_xlu_scalar u_scalar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .in_valid_i     (ret_live && (ret_tag.use_kind == UseScalar)),
      .in_ctx_i       (ret_tag.ctx),
      .in_epoch_i     (ret_tag.epoch),
      .in_op_i        (ret_job.op),
      .in_sew64_i     (ret_job.sew64),
      .in_masked_i    (ret_job.masked),
      .in_vl_i        (ret_job.scalar[VlW-1:0]),
      .in_mask_i      (mask_q[ret_tag.ctx]),
      .in_data_i      (ret_data),
      .result_o       (scalar_result),
      .busy_o         (scalar_busy),
      .stale_o        (scalar_stale)
  );

  // Gather datapath
  logic [RowW-1:0] gather_row_data;

  sph_xlu_gather u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flushed),
      .start_i       (gather_start),
      .clear_i       (gather_clear),
      .sew64_i       (head_sew64),
      .by_scalar_i   (head_by_scalar),
      .compress_i    (head_compress),
      .last_i        (head_last),
      .uop_idx_i     (head_uop_idx),
      .mask_i        (mask_q),
      .scalar_i      (head_scalar),
      .count_i       (gather_count_q),
      .vs1_i         (head_vs1),
      .old_i         (head_old),
      .table_i       (gather_table_q),
      .active_i      (head_active),
      .all_ready_i   (all_ready),
      .want_o        (gather_want),
      .ready_o       (gather_ready),
      .preg_o        (gather_preg),
      .row_o         (gather_row),
      .use_o         (gather_use),
      .src_o         (gather_src),
      .halves_o      (gather_halves),
      .offset_o      (gather_offset),
      .grant_i       (gather_grant),
      .reads_held_i  (tags_held),
      .done_o        (gather_done),
      .in_valid_i    (in_valid),
      .in_halves_i   (in_tag.halves),
      .ret_valid_i   (ret_live && (ret_tag.use_kind == UseGather)),
      .ret_ctx_i     (ret_tag.ctx),
      .ret_use_i     (ret_tag.gather_use),
      .ret_src_i     (ret_tag.src),
      .ret_sew64_i   (ret_tag.sew64),
      .ret_compress_i(ret_tag.compress),
      .ret_halves_i  (ret_tag.halves),
      .ret_offset_i  (ret_tag.offset),
      .ret_data_i    (ret_data),
      .merged_o      (gather_row_data)
  );

  // Compare bits, packed at the copy of old row 0
  logic [RowW-1:0] cmp_row;

  sph_xlu_cmp u_cmp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctu_all_flush_i(ctu_all_flush_i),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .lg_xlu_cmp_i   (lg_xlu_cmp_i),
      .uop_valid_i    ((|job_push) && is_compare(issue_all_uop_i.op)),
      .uop_ctx_i      (issue_all_uop_i.ctx),
      .clear_i        (cmp_clear),
      .pending_o      (cmp_pending),
      .pack_ctx_i     (ret_tag.ctx),
      .pack_sew64_i   (ret_job.sew64),
      .pack_old_i     (ret_data),
      .pack_row_o     (cmp_row)
  );

  // Form the copy write, replacing row 0 of a compare or a reduction
  wq_entry_t wq_new;
  logic wq_push;
  xlen_t red_result;

  always_comb begin
    if (is_ftree(ret_job.op)) red_result = fsum_acc[ret_tag.ctx];
    else if (is_fred(ret_job.op)) red_result = fred_acc[ret_tag.ctx];
    else red_result = reduce_acc[ret_tag.ctx];
  end

  always_comb begin
    wq_new.ctx   = ret_tag.ctx;
    wq_new.epoch = ret_tag.epoch;
    wq_new.preg  = ret_job.vd;
    wq_new.row   = ret_tag.row;
    wq_new.data  = ret_data;
    if (ret_tag.use_kind == UseGather) begin
      wq_new.data = gather_row_data;
    end else if (ret_tag.row == '0) begin
      if (ret_job.kind == JobCompare) begin
        wq_new.data = cmp_row;
      end else if (ret_job.sew64) begin
        wq_new.data[XlenW-1:0] = red_result;
      end else begin
        wq_new.data[HalfW-1:0] = red_result[HalfW-1:0];
      end
    end
  end

  assign wq_push = ret_live && ((ret_tag.use_kind == UseCopy) ||
                               ((ret_tag.use_kind == UseGather) && (ret_tag.gather_use == 2'd2)));

  // Write queue to every lane group at once

  sph_xlu_wq u_wq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flushed),
      .ctu_all_epoch_i  (ctu_all_epoch_i),
      .push_i           (wq_push),
      .entry_i          (wq_new),
      .count_o          (wq_count),
      .xlu_lg_wr_o      (xlu_lg_wr_o),
      .lg_xlu_wr_ready_i(lg_xlu_wr_ready_i),
      .stale_o          (wq_stale)
  );

  // Send one report a cycle, rotating between contexts
  logic [NumCtx-1:0] report_stale;

  sph_xlu_report u_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flushed),
      .ctu_all_epoch_i(ctu_all_epoch_i),
      .report_valid_i (report_valid_q),
      .report_rob_i   (report_rob_q),
      .report_epoch_i (report_epoch_q),
      .report_value_i (report_value_q),
      .report_flags_i (report_flags_q),
      .report_take_o  (report_take),
      .xlu_ctu_done_o (xlu_ctu_done_o),
      .stale_o        (report_stale)
  );

  assign xlu_ctu_stale_o = tags_stale | reduce_stale | fred_stale | fsum_stale | scalar_stale |
      wq_stale | report_stale;

  // The job counts are read by the bound checker
  logic unused_inputs;
  assign unused_inputs = ^{
    lg_xlu_rdata_valid_i, issue_all_uop_i, arb_grant, ret_job, arb_credit, job_count
  };

endmodule
