// Cross-lane unit checker

module sph_xlu_check
  import sph_pkg::*;
#(
    parameter int JobDepth = 8,
    parameter int TagDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                flush_valid,
    input ctx_t                flush_ctx,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input logic                  issue_xlu_valid_i,
    input ctx_t                  issue_ctx,
    input epoch_t                issue_epoch,
    input rob_idx_t              issue_rob,
    input logic                  issue_report,
    input logic                  issue_mask,
    input logic     [NumCtx-1:0] xlu_issue_ready_o,

    input logic    [NumLg-1:0][NumPregs-1:0][RowsPerReg-1:0] lg_xlu_ready_i,
    input vrf_rd_t                                           xlu_lg_rd_o,
    input logic    [NumLg-1:0]                               lg_xlu_rd_ready_i,
    input logic    [NumLg-1:0]                               lg_xlu_rdata_valid_i,
    input logic    [NumLg-1:0]                               lg_xlu_wr_ready_i,
    input vrf_wr_t [NumLg-1:0]                               xlu_lg_wr_o,

    input logic     mask_valid,
    input ctx_t     mask_ctx,
    input rob_idx_t mask_rob,
    input logic     done_valid,
    input ctx_t     done_ctx,
    input rob_idx_t done_rob,

    input logic [            NumCtx-1:0][$clog2(JobDepth+1)-1:0] job_count_q,
    input logic [$clog2(TagDepth+1)-1:0]                         tag_count_q,
    input logic                                                  ret_valid_q,
    input logic [$clog2(TagDepth+1)-1:0]                         wq_count_q
);

  localparam int ModelDepth = 32;
  localparam int ModelPtrW = $clog2(ModelDepth);
  localparam int ModelCountW = $clog2(ModelDepth + 1);
  localparam int ReadCountW = $clog2(TagDepth + 2);

  typedef struct packed {
    rob_idx_t [ModelDepth-1:0] rob;
    logic [ModelPtrW-1:0] head;
    logic [ModelPtrW-1:0] tail;
    logic [ModelCountW-1:0] count;
  } rob_fifo_t;

  rob_fifo_t [NumCtx-1:0] report_q;
  rob_fifo_t [NumCtx-1:0] mask_q;
  logic [NumLg-1:0][ReadCountW-1:0] reads_q;
  logic accepted;

  assign accepted = issue_xlu_valid_i && !(flush_valid && (flush_ctx == issue_ctx)) &&
      (issue_epoch == ctu_all_epoch_i[issue_ctx]);

  // Track the jobs that each context still expects a result for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
      mask_q   <= '0;
    end else begin
      if (done_valid) begin
        report_q[done_ctx].head  <= report_q[done_ctx].head + 1'b1;
        report_q[done_ctx].count <= report_q[done_ctx].count - 1'b1;
      end
      if (mask_valid) begin
        mask_q[mask_ctx].head  <= mask_q[mask_ctx].head + 1'b1;
        mask_q[mask_ctx].count <= mask_q[mask_ctx].count - 1'b1;
      end
      if (accepted && issue_report) begin
        report_q[issue_ctx].rob[report_q[issue_ctx].tail] <= issue_rob;
        report_q[issue_ctx].tail <= report_q[issue_ctx].tail + 1'b1;
        report_q[issue_ctx].count <= report_q[issue_ctx].count + 1'b1 -
            ModelCountW'(done_valid && (done_ctx == issue_ctx));
      end
      if (accepted && issue_mask) begin
        mask_q[issue_ctx].rob[mask_q[issue_ctx].tail] <= issue_rob;
        mask_q[issue_ctx].tail <= mask_q[issue_ctx].tail + 1'b1;
        mask_q[issue_ctx].count <= mask_q[issue_ctx].count + 1'b1 -
            ModelCountW'(mask_valid && (mask_ctx == issue_ctx));
      end
      if (flush_valid) begin
        report_q[flush_ctx] <= '0;
        mask_q[flush_ctx]   <= '0;
      end
    end
  end

  // Count reads each lane group still owes
  for (genvar g = 0; g < NumLg; g++) begin : gen_lg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reads_q[g] <= '0;
      end else if (xlu_lg_rd_o.valid != lg_xlu_rdata_valid_i[g]) begin
        reads_q[g] <= xlu_lg_rd_o.valid ? reads_q[g] + 1'b1 : reads_q[g] - 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        xlu_lg_rd_o.valid |-> lg_xlu_ready_i[g][xlu_lg_rd_o.preg][xlu_lg_rd_o.row]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lg_xlu_rdata_valid_i[g] |-> reads_q[g] != '0);

    // Every lane group answers in the same cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lg_xlu_rdata_valid_i[g] == lg_xlu_rdata_valid_i[0]);

    // Writes go to every lane group together and write whole rows
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        xlu_lg_wr_o[g].valid |-> xlu_lg_wr_o[0].valid && (xlu_lg_wr_o[g].half_en == '1));
  end

  // Reads go out only when every lane group takes them
  assert property (@(posedge clk_i) disable iff (!rst_ni) xlu_lg_rd_o.valid |-> &lg_xlu_rd_ready_i);

  // Rename never offers a job to a queue that was full when it granted, one cycle earlier
  logic [NumCtx-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= '0;
    else ready_q <= xlu_issue_ready_o;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_xlu_valid_i |-> ready_q[issue_ctx]);

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    assert property (@(posedge clk_i) disable iff (!rst_ni) job_count_q[c] <= ($clog2(
        JobDepth + 1
    ))'(JobDepth));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        report_q[c].count <= ModelCountW'(JobDepth + TagDepth + 1));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_count_q <= ($clog2(
      TagDepth + 1
  ))'(TagDepth));

  // Every read keeps room for its copy write, so returns never overflow the write queue
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(tag_count_q) + 32'(ret_valid_q) + 32'(wq_count_q)) <= TagDepth);

  // Writes go out only when every lane group takes them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xlu_lg_wr_o[0].valid |-> &lg_xlu_wr_ready_i);

  // One result per job, in order within a context
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid |->
      (report_q[done_ctx].count != '0) &&
      (report_q[done_ctx].rob[report_q[done_ctx].head] == done_rob));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mask_valid |->
      (mask_q[mask_ctx].count != '0) && (mask_q[mask_ctx].rob[mask_q[mask_ctx].head] == mask_rob));

endmodule

bind sph_xlu sph_xlu_check #(
    .JobDepth(sph_xlu_pkg::JobDepth),
    .TagDepth(sph_xlu_pkg::TagDepth)
) u_sph_xlu_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_valid(ctu_all_flush_i.valid),
    .flush_ctx(ctu_all_flush_i.ctx),
    .ctu_all_epoch_i(ctu_all_epoch_i),
    .issue_xlu_valid_i(issue_xlu_valid_i),
    .issue_ctx(issue_all_uop_i.ctx),
    .issue_epoch(issue_all_uop_i.epoch),
    .issue_rob(issue_all_uop_i.rob),
    .issue_report        ((issue_job.kind inside {sph_xlu_pkg::JobScalar, sph_xlu_pkg::JobReduce,
                                              sph_xlu_pkg::JobGather}) ||
                          ((issue_job.kind == sph_xlu_pkg::JobCompare) && issue_job.last)),
    .issue_mask(issue_job.masked &&
                (issue_job.kind inside {sph_xlu_pkg::JobMaskDist, sph_xlu_pkg::JobCompare})),
    .xlu_issue_ready_o(xlu_issue_ready_o),
    .lg_xlu_ready_i(lg_xlu_ready_i),
    .xlu_lg_rd_o(xlu_lg_rd_o),
    .lg_xlu_rd_ready_i(lg_xlu_rd_ready_i),
    .lg_xlu_rdata_valid_i(lg_xlu_rdata_valid_i),
    .xlu_lg_wr_o(xlu_lg_wr_o),
    .mask_valid(xlu_all_mask_o.valid),
    .mask_ctx(xlu_all_mask_o.ctx),
    .mask_rob(xlu_all_mask_o.rob),
    .done_valid(xlu_ctu_done_o.valid),
    .done_ctx(xlu_ctu_done_o.ctx),
    .done_rob(xlu_ctu_done_o.rob),
    .job_count_q(job_count),
    .tag_count_q(tag_count_q),
    .ret_valid_q(ret_valid_q),
    .wq_count_q(wq_count),
    .lg_xlu_wr_ready_i(lg_xlu_wr_ready_i)
);
