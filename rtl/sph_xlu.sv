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
    output xlu_done_t xlu_ctu_done_o,
    output logic [NumCtx-1:0] xlu_ctu_stale_o
);

  localparam int JobDepth = 8;
  localparam int JobPtrW = $clog2(JobDepth);
  localparam int JobCountW = $clog2(JobDepth + 1);
  localparam int TagDepth = 4;
  localparam int TagPtrW = $clog2(TagDepth);
  localparam int TagCountW = $clog2(TagDepth + 1);
  localparam int WqDepth = TagDepth;
  localparam int WqPtrW = $clog2(WqDepth);
  localparam int WqCountW = $clog2(WqDepth + 1);
  localparam int NumSteps = 14;
  localparam int StepW = $clog2(NumSteps);
  localparam int HalfW = 32;
  localparam int Elems64 = MaxElemsPerReg / 2;
  localparam int RankOffsetW = $clog2(8 * MaxElemsPerReg + 1) + 3;

  // Steps of a job, taken in this order and skipped when not needed
  localparam int StepMask = 0;
  localparam int StepInit = 1;
  localparam int StepSrc = 2;
  localparam int StepDrain = 6;
  localparam int StepOld = 7;
  localparam int StepGather = 11;
  localparam int StepDest = 12;
  localparam int StepFinish = 13;

  typedef enum logic [2:0] {
    JobMaskDist,
    JobScalar,
    JobCompare,
    JobReduce,
    JobGather
  } job_kind_e;

  typedef enum logic [2:0] {
    UseGather,
    UseMaskDist,
    UseMask,
    UseInit,
    UseReduce,
    UseFred,
    UseScalar,
    UseCopy
  } use_e;

  typedef logic [NumSteps-1:0] steps_t;

  typedef struct packed {
    job_kind_e kind;
    epoch_t epoch;
    rob_idx_t rob;
    op_e op;
    logic sew64;
    logic [2:0] frm;
    logic masked;
    logic [2:0] uop_idx;
    logic last;
    preg_t vd;
    preg_t old_vd;
    preg_t vs1;
    preg_t vs2;
    preg_t v0;
    logic by_scalar;
    xlen_t scalar;
    reg_elem_t body_start;
    reg_elem_t body_end;
  } job_t;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    logic live;
    use_e use_kind;
    logic [1:0] gather_use;
    logic [4:0] src;
    logic sew64;
    logic compress;
    logic [RowHalves-1:0] halves;
    logic [RankOffsetW-1:0] offset;
    row_t row;
  } tag_t;

  typedef struct packed {
    ctx_t ctx;
    epoch_t epoch;
    preg_t preg;
    row_t row;
    logic [RowW-1:0] data;
  } wq_entry_t;

  function automatic logic is_fred(op_e op);
    return op inside {OpFredusum, OpFredosum, OpFredmin, OpFredmax};
  endfunction

  function automatic logic is_compare(op_e op);
    return op inside {OpMseq, OpMsne, OpMsltu, OpMslt, OpMsleu, OpMsle, OpMsgtu, OpMsgt, OpMfeq,
                      OpMfne, OpMflt, OpMfle, OpMfgt, OpMfge};
  endfunction

  // Steps each job needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic steps_t job_steps(job_t job);
    steps_t steps;
    logic   writes_dest;
    steps = '0;
    writes_dest = job.last && ((job.kind == JobCompare) || (job.kind == JobReduce));
    steps[StepMask] = job.masked;
    steps[StepInit] = (job.kind == JobReduce) && (job.uop_idx == '0);
    for (int r = 0; r < RowsPerReg; r++) begin
      steps[StepSrc+r] = (job.kind == JobReduce) || ((job.kind == JobScalar) && (r == 0));
      steps[StepOld+r] = writes_dest;
    end
    steps[StepDrain]  = writes_dest;
    steps[StepGather] = (job.kind == JobGather);
    steps[StepDest]   = writes_dest || (job.kind == JobGather);
    steps[StepFinish] = 1'b1;
    return steps;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [StepW-1:0] first_step(steps_t steps);
    logic [StepW-1:0] step;
    step = StepW'(StepFinish);
    for (int s = NumSteps - 1; s >= 0; s--) begin
      if (steps[s]) step = StepW'(s);
    end
    return step;
  endfunction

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
  logic [WqCountW-1:0] wq_count_q;
  logic rd_room;
  logic [NumCtx-1:0] tags_held;
  logic [NumCtx-1:0] tags_stale;
  logic [NumCtx-1:0] reduce_busy;
  logic [NumCtx-1:0] reduce_stale;
  logic [NumCtx-1:0] fred_busy;
  logic [NumCtx-1:0] fred_stale;
  xlen_t [NumCtx-1:0] fred_acc;
  logic [NumCtx-1:0] fred_flags_take;
  fflags_t [NumCtx-1:0] fred_flags;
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
  logic [NumCtx-1:0] job_pop;
  logic [NumCtx-1:0][JobCountW-1:0] job_count_q;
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

  // Active halves of one row of a job: in the body and, when masked, set in v0
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowHalves-1:0] row_active(job_t job, logic [RowW-1:0] mask, row_t row);
    logic [RowHalves-1:0] active;
    logic [RowHalves-1:0] mask32;
    logic [ NumLanes-1:0] mask64;
    mask32 = mask[{job.uop_idx, row}*RowHalves+:RowHalves];
    mask64 = mask[{job.uop_idx, row}*NumLanes+:NumLanes];
    for (int h = 0; h < RowHalves; h++) begin
      reg_elem_t index;
      logic mask_bit;
      if (job.sew64) begin
        index = reg_elem_t'(row) * reg_elem_t'(NumLanes) + reg_elem_t'(h / 2);
        mask_bit = mask64[h/2];
      end else begin
        index = reg_elem_t'(row) * reg_elem_t'(RowHalves) + reg_elem_t'(h);
        mask_bit = mask32[h];
      end
      active[h] = (index >= job.body_start) && (index < job.body_end) && (!job.masked || mask_bit);
    end
    return active;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    job_t [JobDepth-1:0] job_q;
    logic [JobPtrW-1:0] job_wr_ptr_q;
    logic [JobPtrW-1:0] job_rd_ptr_q;
    steps_t done_q;
    steps_t done_d;
    steps_t todo;
    logic [StepW-1:0] step;
    logic head_valid;
    logic is_read;
    logic rows_ready;
    logic dest_ready;
    logic idle;
    logic step_done;
    logic reports;
    logic closed_q;
    logic closes;
    logic fred_wait;

    job_t head_q;
    job_t head_d;
    logic head_load;

    assign job_push[c] = issue_xlu_valid_i && (issue_all_uop_i.ctx == ctx_t'(c)) && !flushed[c] &&
        (issue_all_uop_i.epoch == ctu_all_epoch_i[c]);
    assign job_head[c] = head_q;
    assign head_valid = (job_count_q[c] != '0);

    // Keep a copy of the queue head in its own register to take the pointer mux off the steps
    assign head_load = job_pop[c] || (job_push[c] && (job_count_q[c] == '0));
    assign head_d = (job_pop[c] && (job_count_q[c] > JobCountW'(1))) ? job_q[job_rd_ptr_q+1'b1] :
        issue_job;

    always_ff @(posedge clk_i) begin
      if (head_load) head_q <= head_d;
    end

    // A compare's bits collect per context, so the next compare waits for the mask write
    assign closes = job_push[c] && (issue_job.kind inside {JobCompare, JobGather}) &&
        issue_job.last;
    // Count the job on the dispatch stage, and close on it as it arrives
    assign xlu_issue_ready_o[c] = rst_ni && (job_count_q[c] != JobCountW'(JobDepth)) && !closed_q &&
        !closes && !(issue_xlu_valid_i && (issue_all_uop_i.ctx == ctx_t'(c)) &&
                     (job_count_q[c] == JobCountW'(JobDepth - 1)));

    // Keep the first step still to do in a register. Its candidates are formed from
    // registers, so that only the grant picks among them late in the cycle.
    logic [StepW-1:0] step_q;
    logic [StepW-1:0] step_d;
    logic [StepW-1:0] step_after;
    logic [StepW-1:0] step_queued;
    logic [StepW-1:0] step_issued;
    logic [StepW-1:0] step_restart;

    always_comb begin
      todo = job_steps(head_q) & ~done_q;
      todo[step_q] = 1'b0;
    end

    assign step_after = first_step(todo);
    assign step_queued = first_step(job_steps(job_q[job_rd_ptr_q+1'b1]));
    assign step_issued = first_step(job_steps(issue_job));
    assign step_restart = first_step(job_steps(head_q));
    assign step = step_q;

    always_comb begin
      if (flushed[c]) begin
        step_d = step_restart;
      end else if (head_load) begin
        step_d = (job_pop[c] && (job_count_q[c] > JobCountW'(1))) ? step_queued : step_issued;
      end else if (step_done) begin
        step_d = step_after;
      end else begin
        step_d = step_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) step_q <= StepW'(StepFinish);
      else step_q <= step_d;
    end

    assign is_read = (step < StepW'(StepDrain)) ||
        ((step >= StepW'(StepOld)) && (step < StepW'(StepGather)));

    always_comb begin
      step_preg[c] = job_head[c].vs2;
      step_row[c]  = row_t'(step - StepW'(StepSrc));
      step_use[c]  = UseScalar;
      if (job_head[c].kind == JobReduce) begin
        step_use[c] = is_fred(job_head[c].op) ? UseFred : UseReduce;
      end
      if (step == StepW'(StepMask)) begin
        step_preg[c] = (job_head[c].op == OpCompress) ? job_head[c].vs1 : job_head[c].v0;
        step_row[c]  = '0;
        step_use[c]  = (job_head[c].kind inside {JobMaskDist, JobCompare}) ? UseMaskDist : UseMask;
      end else if (step == StepW'(StepInit)) begin
        step_preg[c] = job_head[c].vs1;
        step_row[c]  = '0;
        step_use[c]  = UseInit;
      end else if (step == StepW'(StepGather)) begin
        step_preg[c] = gather_preg[c];
        step_row[c]  = gather_row[c];
        step_use[c]  = UseGather;
      end else if (step >= StepW'(StepOld)) begin
        step_preg[c] = job_head[c].old_vd;
        step_row[c]  = row_t'(step - StepW'(StepOld));
        step_use[c]  = UseCopy;
      end
    end

    // A gather starts once all its micro-ops have given their source registers
    assign gather_start[c] = head_valid && (step == StepW'(StepGather)) && closed_q;
    assign gather_grant[c] = rd_fire && (rd_ctx == ctx_t'(c)) && (step == StepW'(StepGather));
    assign gather_clear[c] = job_pop[c] && (job_head[c].kind == JobGather);
    assign head_sew64[c] = job_head[c].sew64;
    assign head_by_scalar[c] = job_head[c].by_scalar;
    assign head_compress[c] = (job_head[c].op == OpCompress);
    assign head_last[c] = job_head[c].last;
    assign head_uop_idx[c] = job_head[c].uop_idx;
    assign head_scalar[c] = job_head[c].scalar;
    assign head_vs1[c] = job_head[c].vs1;
    assign head_old[c] = job_head[c].old_vd;

    for (genvar r = 0; r < RowsPerReg; r++) begin : gen_active
      assign head_active[c][r] = row_active(job_head[c], mask_q[c], row_t'(r));
    end

    // Keep the source registers of a gather, one per micro-op
    always_ff @(posedge clk_i) begin
      if (job_push[c] && (issue_job.kind == JobGather)) begin
        gather_table_q[c][issue_job.uop_idx] <= issue_job.vs2;
        if (issue_job.last) gather_count_q[c] <= 4'(issue_job.uop_idx) + 4'd1;
      end
    end

    // Read only rows that are ready in every lane group
    assign rows_ready = all_ready[step_preg[c]][step_row[c]];
    assign dest_ready = &all_ready[job_head[c].vd];

    // An FP reduction reads its next row once the last one is consumed
    assign fred_wait = (step_use[c] == UseFred) && (fred_busy[c] || tags_held[c]);
    assign job_req[c] = head_valid && rows_ready && !fred_wait && !flushed[c] &&
        (is_read || (gather_start[c] && gather_want[c]));

    // Wait for reads, rows in flight and compare bits before the last steps
    assign idle = !tags_held[c] && !reduce_busy[c] && !fred_busy[c] && !scalar_busy[c];
    assign reports = (job_head[c].kind inside {JobScalar, JobReduce, JobGather}) ||
        ((job_head[c].kind == JobCompare) && job_head[c].last);

    always_comb begin
      step_done = 1'b0;
      if (head_valid && !flushed[c]) begin
        if (is_read) begin
          step_done = rd_fire && (rd_ctx == ctx_t'(c));
        end else if (step == StepW'(StepDrain)) begin
          step_done = idle && !((job_head[c].kind == JobCompare) && cmp_pending[c]);
        end else if (step == StepW'(StepGather)) begin
          step_done = gather_done[c];
        end else if (step == StepW'(StepDest)) begin
          step_done = dest_ready;
        end else begin
          step_done = idle && !(reports && report_valid_q[c]);
        end
      end
    end

    assign job_pop[c]   = step_done && (step == StepW'(StepFinish));
    assign cmp_clear[c] = job_pop[c] && (job_head[c].kind == JobCompare) && job_head[c].last;

    always_comb begin
      done_d = done_q;
      if (job_pop[c]) begin
        done_d = '0;
      end else if (step_done) begin
        done_d[step] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_wr_ptr_q <= '0;
        job_rd_ptr_q <= '0;
        job_count_q[c] <= '0;
        done_q <= '0;
        closed_q <= 1'b0;
      end else if (flushed[c]) begin
        job_wr_ptr_q <= '0;
        job_rd_ptr_q <= '0;
        job_count_q[c] <= '0;
        done_q <= '0;
        closed_q <= 1'b0;
      end else begin
        if (job_push[c]) job_wr_ptr_q <= job_wr_ptr_q + 1'b1;
        if (job_pop[c]) job_rd_ptr_q <= job_rd_ptr_q + 1'b1;
        if (job_push[c] != job_pop[c]) begin
          job_count_q[c] <= job_push[c] ? job_count_q[c] + 1'b1 : job_count_q[c] - 1'b1;
        end
        done_q <= done_d;
        if (closes) closed_q <= 1'b1;
        else if (cmp_clear[c] || (gather_clear[c] && job_head[c].last)) closed_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (job_push[c]) job_q[job_wr_ptr_q] <= issue_job;
    end

    // Hold one report until the completion port takes it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        report_valid_q[c] <= 1'b0;
      end else if (flushed[c]) begin
        report_valid_q[c] <= 1'b0;
      end else if (job_pop[c] && reports) begin
        report_valid_q[c] <= 1'b1;
      end else if (report_take[c]) begin
        report_valid_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (job_pop[c] && reports) begin
        report_rob_q[c]   <= job_head[c].rob;
        report_epoch_q[c] <= job_head[c].epoch;
        report_value_q[c] <= (job_head[c].kind == JobScalar) ? scalar_result[c] : '0;
        report_flags_q[c] <= fred_flags[c];
      end
    end

    // Hand the reduction flags accrued so far to this report
    assign fred_flags_take[c] = job_pop[c] && reports;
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
  assign rd_room = (32'(tag_count_q) + 32'(ret_valid_q) + 32'(wq_count_q)) < WqDepth;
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

  assign red_active = row_active(ret_job, mask_q[ret_tag.ctx], ret_tag.row);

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
      .row_valid_i    (ret_live && (ret_tag.use_kind == UseFred)),
      .row_ctx_i      (ret_tag.ctx),
      .row_epoch_i    (ret_tag.epoch),
      .row_op_i       (ret_job.op),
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
      .want_o        (gather_want),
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

  assign red_result = is_fred(ret_job.op) ? fred_acc[ret_tag.ctx] : reduce_acc[ret_tag.ctx];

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
  wq_entry_t [WqDepth-1:0] wq_q;
  logic [WqPtrW-1:0] wq_wr_ptr_q;
  logic [WqPtrW-1:0] wq_rd_ptr_q;
  wq_entry_t wq_head;
  logic wq_pop;
  logic wq_live;

  assign wq_head = wq_q[wq_rd_ptr_q];
  assign wq_live = (wq_count_q != '0) && !flushed[wq_head.ctx] &&
      (wq_head.epoch == ctu_all_epoch_i[wq_head.ctx]);
  assign wq_pop = (wq_count_q != '0) && (!wq_live || (&lg_xlu_wr_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wr_ptr_q <= '0;
      wq_rd_ptr_q <= '0;
      wq_count_q  <= '0;
    end else begin
      if (wq_push) wq_wr_ptr_q <= wq_wr_ptr_q + 1'b1;
      if (wq_pop) wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      if (wq_push != wq_pop) begin
        wq_count_q <= wq_push ? wq_count_q + 1'b1 : wq_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_push) wq_q[wq_wr_ptr_q] <= wq_new;
  end

  for (genvar g = 0; g < NumLg; g++) begin : gen_wr
    always_comb begin
      xlu_lg_wr_o[g].valid = wq_live && (&lg_xlu_wr_ready_i);
      xlu_lg_wr_o[g].ctx = wq_head.ctx;
      xlu_lg_wr_o[g].epoch = wq_head.epoch;
      xlu_lg_wr_o[g].preg = wq_head.preg;
      xlu_lg_wr_o[g].row = wq_head.row;
      xlu_lg_wr_o[g].data = wq_head.data[g*LgRowW+:LgRowW];
      xlu_lg_wr_o[g].half_en = '1;
      xlu_lg_wr_o[g].keep_bytes = '0;
    end
  end

  always_comb begin
    wq_stale = '0;
    for (int w = 0; w < WqDepth; w++) begin
      if ((WqCountW'(w) < wq_count_q) &&
          (wq_q[WqPtrW'(wq_rd_ptr_q + WqPtrW'(w))].epoch !=
           ctu_all_epoch_i[wq_q[WqPtrW'(wq_rd_ptr_q + WqPtrW'(w))].ctx])) begin
        wq_stale[wq_q[WqPtrW'(wq_rd_ptr_q+WqPtrW'(w))].ctx] = 1'b1;
      end
    end
  end

  // Send one report a cycle, rotating between contexts
  ctx_t report_ptr_q;
  logic report_any;
  ctx_t report_pick;
  logic done_valid_q;
  ctx_t done_ctx_q;
  epoch_t done_epoch_q;
  rob_idx_t done_rob_q;
  xlen_t done_value_q;
  fflags_t done_flags_q;

  always_comb begin
    report_any  = 1'b0;
    report_pick = report_ptr_q;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      ctx_t c;
      c = ctx_t'(32'(report_ptr_q) + i);
      if (report_valid_q[c]) begin
        report_any  = 1'b1;
        report_pick = c;
      end
    end
    report_take = '0;
    report_take[report_pick] = report_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_ptr_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= report_any && !flushed[report_pick];
      if (report_any) report_ptr_q <= report_pick + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_any) begin
      done_ctx_q   <= report_pick;
      done_epoch_q <= report_epoch_q[report_pick];
      done_rob_q   <= report_rob_q[report_pick];
      done_value_q <= report_value_q[report_pick];
      done_flags_q <= report_flags_q[report_pick];
    end
  end

  assign xlu_ctu_done_o.valid = done_valid_q;
  assign xlu_ctu_done_o.ctx = done_ctx_q;
  assign xlu_ctu_done_o.epoch = done_epoch_q;
  assign xlu_ctu_done_o.rob = done_rob_q;
  assign xlu_ctu_done_o.scalar = done_value_q;
  assign xlu_ctu_done_o.fflags = done_flags_q;

  // Work of an older epoch held for the context
  logic [NumCtx-1:0] report_stale;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      report_stale[c] = done_valid_q && (done_ctx_q == ctx_t'(c)) &&
          (done_epoch_q != ctu_all_epoch_i[c]);
    end
  end

  assign xlu_ctu_stale_o = tags_stale | reduce_stale | fred_stale | scalar_stale | wq_stale |
      report_stale;

  logic unused_inputs;
  assign unused_inputs = ^{lg_xlu_rdata_valid_i, issue_all_uop_i, arb_grant, ret_job, arb_credit};

endmodule
