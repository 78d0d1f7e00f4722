// Cross-lane job queue and steps of one context

module sph_xlu_job
  import sph_pkg::*;
  import sph_xlu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Micro-ops of this context
    input logic issue_here_i,
    input logic push_i,
    input job_t issue_job_i,
    output logic issue_ready_o,
    output logic [JobCountW-1:0] count_o,

    // Read steps
    input  logic  [NumPregs-1:0][RowsPerReg-1:0] all_ready_i,
    output logic                                 req_o,
    input  logic                                 grant_i,
    output job_t                                 head_o,
    output preg_t                                preg_o,
    output row_t                                 row_o,
    output use_e                                 use_o,

    // Active halves of each row of the head job
    input  logic [      RowW-1:0]                mask_i,
    output logic [RowsPerReg-1:0][RowHalves-1:0] active_o,

    // Datapaths
    input  logic tags_held_i,
    input  logic busy_i,
    input  logic osum_busy_i,
    input  logic cmp_pending_i,
    output logic cmp_clear_o,
    output logic fsum_finish_o,

    // Gather
    input  logic        gather_want_i,
    input  logic        gather_ready_i,
    input  logic        gather_done_i,
    input  preg_t       gather_preg_i,
    input  row_t        gather_row_i,
    output logic        gather_start_o,
    output logic        gather_step_o,
    output logic        gather_clear_o,
    output preg_t [7:0] gather_table_o,
    output logic  [3:0] gather_count_o,

    // Report of the finished job
    input  xlen_t    scalar_result_i,
    input  fflags_t  flags_i,
    output logic     flags_take_o,
    input  logic     report_take_i,
    output logic     report_valid_o,
    output rob_idx_t report_rob_o,
    output epoch_t   report_epoch_o,
    output xlen_t    report_value_o,
    output fflags_t  report_flags_o
);

  job_t [JobDepth-1:0] job_q;
  // Ready bits of every register number
  // A number past the last register reads as not ready, where an index past the
  // port's width would give an undefined bit.
  logic [2**PregW-1:0][RowsPerReg-1:0] ready_all;
  assign ready_all = ($bits(ready_all))'(all_ready_i);

  logic [JobPtrW-1:0] job_wr_ptr_q;
  logic [JobPtrW-1:0] job_rd_ptr_q;
  logic [JobCountW-1:0] job_count_q;
  logic pop;
  steps_t done_q;
  steps_t done_d;
  steps_t todo;
  logic [StepW-1:0] step;
  logic head_valid;
  logic is_read;
  logic rows_ready;
  logic dest_ready;
  logic step_done;
  logic reports;
  logic closed_q;
  logic closes;
  logic osum_wait;

  job_t head_q;
  job_t head_d;
  logic head_load;

  assign head_o = head_q;
  assign count_o = job_count_q;
  assign head_valid = (job_count_q != '0);

  // Keep a copy of the queue head in its own register to take the pointer mux off the steps
  job_t head_next;
  logic take_next;

  assign head_next = job_q[job_rd_ptr_q+1'b1];
  assign take_next = pop && (job_count_q > JobCountW'(1));
  assign head_load = pop || (push_i && (job_count_q == '0));
  assign head_d = take_next ? head_next : issue_job_i;

  always_ff @(posedge clk_i) begin
    if (head_load) head_q <= head_d;
  end

  // Find the body of each row as the head loads, so that the steps only apply the mask
  //
  // Both candidates are compared before the pop is known, because the pop follows the read
  // grant, which is settled late in the cycle.
  logic [RowsPerReg-1:0][RowHalves-1:0] body_q;
  logic [RowsPerReg-1:0][RowHalves-1:0] body_next;
  logic [RowsPerReg-1:0][RowHalves-1:0] body_issue;

  always_comb begin
    for (int r = 0; r < RowsPerReg; r++) begin
      body_next[r]  = body_halves(head_next, row_t'(r));
      body_issue[r] = body_halves(issue_job_i, row_t'(r));
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) body_q <= take_next ? body_next : body_issue;
  end

  for (genvar r = 0; r < RowsPerReg; r++) begin : g_active
    assign active_o[r] = body_q[r] & mask_halves(head_q, mask_i, row_t'(r));
  end

  // A compare's bits collect per context, so the next compare waits for the mask write
  assign closes = push_i && (issue_job_i.kind inside {JobCompare, JobGather}) && issue_job_i.last;
  // Count the job on the dispatch stage, and close on it as it arrives
  assign issue_ready_o = rst_ni && (job_count_q != JobCountW'(JobDepth)) && !closed_q && !closes &&
      !(issue_here_i && (job_count_q == JobCountW'(JobDepth - 1)));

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
  assign step_issued = first_step(job_steps(issue_job_i));
  assign step_restart = first_step(job_steps(head_q));
  assign step = step_q;

  always_comb begin
    if (flush_i) begin
      step_d = step_restart;
    end else if (head_load) begin
      step_d = (pop && (job_count_q > JobCountW'(1))) ? step_queued : step_issued;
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

  // Name the register and row of the step
  always_comb begin
    preg_o = head_q.vs2;
    row_o  = row_t'(step - StepW'(StepSrc));
    use_o  = UseScalar;
    if (head_q.kind == JobReduce) begin
      use_o = is_fred(head_q.op) ? UseFred : UseReduce;
    end
    if (step == StepW'(StepMask)) begin
      preg_o = (head_q.op == OpCompress) ? head_q.vs1 : head_q.v0;
      row_o  = '0;
      use_o  = (head_q.kind inside {JobMaskDist, JobCompare}) ? UseMaskDist : UseMask;
    end else if (step == StepW'(StepInit)) begin
      preg_o = head_q.vs1;
      row_o  = '0;
      use_o  = UseInit;
    end else if (step == StepW'(StepGather)) begin
      preg_o = gather_preg_i;
      row_o  = gather_row_i;
      use_o  = UseGather;
    end else if (step >= StepW'(StepOld)) begin
      preg_o = head_q.old_vd;
      row_o  = row_t'(step - StepW'(StepOld));
      use_o  = UseCopy;
    end
  end

  // A gather starts once all its micro-ops have given their source registers
  assign gather_step_o  = (step == StepW'(StepGather));
  assign gather_start_o = head_valid && gather_step_o && closed_q;
  assign gather_clear_o = pop && (head_q.kind == JobGather);

  // Keep the source registers of a gather, one per micro-op
  always_ff @(posedge clk_i) begin
    if (push_i && (issue_job_i.kind == JobGather)) begin
      gather_table_o[issue_job_i.uop_idx] <= issue_job_i.vs2;
      if (issue_job_i.last) gather_count_o <= 4'(issue_job_i.uop_idx) + 4'd1;
    end
  end

  // Read only rows that are ready in every lane group
  //
  // Each candidate register is looked up before the step picks one, so that the step decode
  // and the register mux do not sit in front of the wide ready lookup.
  logic ready_src;
  logic ready_mask;
  logic ready_init;
  logic ready_gather;
  logic ready_old;

  assign ready_src = ready_all[head_q.vs2][row_t'(step-StepW'(StepSrc))];
  assign ready_mask = (head_q.op == OpCompress) ? ready_all[head_q.vs1][0] :
      ready_all[head_q.v0][0];
  assign ready_init = ready_all[head_q.vs1][0];
  assign ready_gather = gather_ready_i;
  assign ready_old = ready_all[head_q.old_vd][row_t'(step-StepW'(StepOld))];

  always_comb begin
    if (step == StepW'(StepMask)) rows_ready = ready_mask;
    else if (step == StepW'(StepInit)) rows_ready = ready_init;
    else if (step == StepW'(StepGather)) rows_ready = ready_gather;
    else if (step >= StepW'(StepOld)) rows_ready = ready_old;
    else rows_ready = ready_src;
  end
  assign dest_ready = &ready_all[head_q.vd];

  // An ordered sum reads its next row once the last one is consumed
  assign osum_wait = (use_o == UseFred) && (head_q.op == OpFredosum) &&
      (osum_busy_i || tags_held_i);
  assign req_o = head_valid && rows_ready && !osum_wait && !flush_i &&
      (is_read || (gather_start_o && gather_want_i));

  // Start the final joins of an unordered FP reduction once its reads are back
  assign fsum_finish_o = head_valid && (step == StepW'(StepDrain)) && head_q.last && is_ftree(
      head_q.op
  ) && !tags_held_i;

  // Let an unordered FP reduction's earlier micro-ops go once their rows are in the tree. Only
  // the last one waits for the tree and the final joins, so that the rows keep streaming.
  logic tree_handed;

  assign tree_handed = is_ftree(head_q.op) && !head_q.last;

  // Wait for reads, rows in flight and compare bits before the last steps
  assign reports = (head_q.kind inside {JobScalar, JobReduce, JobGather}) ||
      ((head_q.kind == JobCompare) && head_q.last);

  always_comb begin
    step_done = 1'b0;
    if (head_valid && !flush_i) begin
      if (is_read) begin
        step_done = grant_i;
      end else if (step == StepW'(StepDrain)) begin
        step_done = !busy_i && !((head_q.kind == JobCompare) && cmp_pending_i);
      end else if (step == StepW'(StepGather)) begin
        step_done = gather_done_i;
      end else if (step == StepW'(StepDest)) begin
        step_done = dest_ready;
      end else if (tree_handed) begin
        step_done = !tags_held_i && !report_valid_o;
      end else begin
        step_done = !busy_i && !(reports && report_valid_o);
      end
    end
  end

  // Pop without the read grant, which the finish step never waits for, to keep the grant off
  // the enables of the head registers
  logic finish_done;

  assign finish_done = tree_handed ? (!tags_held_i && !report_valid_o) :
      (!busy_i && !(reports && report_valid_o));
  assign pop = head_valid && !flush_i && (step == StepW'(StepFinish)) && finish_done;
  assign cmp_clear_o = pop && (head_q.kind == JobCompare) && head_q.last;

  always_comb begin
    done_d = done_q;
    if (pop) begin
      done_d = '0;
    end else if (step_done) begin
      done_d[step] = 1'b1;
    end
  end

  // Advance the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_ptr_q <= '0;
      job_rd_ptr_q <= '0;
      job_count_q <= '0;
      done_q <= '0;
      closed_q <= 1'b0;
    end else if (flush_i) begin
      job_wr_ptr_q <= '0;
      job_rd_ptr_q <= '0;
      job_count_q <= '0;
      done_q <= '0;
      closed_q <= 1'b0;
    end else begin
      if (push_i) job_wr_ptr_q <= job_wr_ptr_q + 1'b1;
      if (pop) job_rd_ptr_q <= job_rd_ptr_q + 1'b1;
      if (push_i != pop) begin
        job_count_q <= push_i ? job_count_q + 1'b1 : job_count_q - 1'b1;
      end
      done_q <= done_d;
      if (closes) closed_q <= 1'b1;
      else if (cmp_clear_o || (gather_clear_o && head_q.last)) closed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) job_q[job_wr_ptr_q] <= issue_job_i;
  end

  // Hold one report until the completion port takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_o <= 1'b0;
    end else if (flush_i) begin
      report_valid_o <= 1'b0;
    end else if (pop && reports) begin
      report_valid_o <= 1'b1;
    end else if (report_take_i) begin
      report_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop && reports) begin
      report_rob_o   <= head_q.rob;
      report_epoch_o <= head_q.epoch;
      report_value_o <= (head_q.kind == JobScalar) ? scalar_result_i : '0;
      report_flags_o <= flags_i;
    end
  end

  // Hand the reduction flags accrued so far to this report
  assign flags_take_o = pop && reports;

endmodule
