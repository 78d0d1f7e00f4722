// Cross-lane unit types

package sph_xlu_pkg;
  import sph_pkg::*;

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

  function automatic logic is_ftree(op_e op);
    return op inside {OpFredusum, OpFredmin, OpFredmax};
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

  // Halves of one row of a job that lie in its body
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowHalves-1:0] body_halves(job_t job, row_t row);
    logic [RowHalves-1:0] body;
    for (int h = 0; h < RowHalves; h++) begin
      reg_elem_t index;
      if (job.sew64) index = reg_elem_t'(row) * reg_elem_t'(NumLanes) + reg_elem_t'(h / 2);
      else index = reg_elem_t'(row) * reg_elem_t'(RowHalves) + reg_elem_t'(h);
      body[h] = (index >= job.body_start) && (index < job.body_end);
    end
    return body;
  endfunction

  // Halves of one row of a job that v0 leaves active
  function automatic logic [RowHalves-1:0] mask_halves(job_t job, logic [RowW-1:0] mask, row_t row);
    logic [RowHalves-1:0] active;
    logic [RowHalves-1:0] mask32;
    logic [ NumLanes-1:0] mask64;
    mask32 = mask[{job.uop_idx, row}*RowHalves+:RowHalves];
    mask64 = mask[{job.uop_idx, row}*NumLanes+:NumLanes];
    for (int h = 0; h < RowHalves; h++) begin
      active[h] = !job.masked || (job.sew64 ? mask64[h/2] : mask32[h]);
    end
    return active;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Control of one row or partial value in the FP reduction datapath
  typedef struct packed {
    ctx_t       ctx;
    epoch_t     epoch;
    logic [2:0] slot;
    logic       sew64;
    logic       minmax;
    logic       max;
    logic [2:0] rm;
  } fsum_t;

  // Work of a context that no flush has passed
  function automatic logic ctx_live(ctx_t ctx, epoch_t epoch, logic flush_valid, ctx_t flush_ctx,
                                    epoch_t [NumCtx-1:0] epochs);
    return (epoch == epochs[ctx]) && !(flush_valid && (flush_ctx == ctx));
  endfunction

endpackage
