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
  localparam int TagDepth = 8;
  localparam int TagPtrW = $clog2(TagDepth);
  localparam int TagCountW = $clog2(TagDepth + 1);

  // Mask bits come in chunks of one SEW 64 register, always inside one slice
  localparam int ChunkW = Vlen / 64;
  localparam int ChunksPerRow = RowW / ChunkW;
  localparam int ChunksPerLg = LgRowW / ChunkW;
  localparam int ChunkRowW = $clog2(ChunksPerRow);
  localparam int ChunkIdxW = $clog2(ChunksPerLg);
  localparam int ResultW = (MaxElemsPerReg > XlenW) ? MaxElemsPerReg : XlenW;
  localparam row_t JobRow = '0;

  typedef enum logic {
    JobMask,
    JobReport
  } job_kind_e;

  typedef logic [ChunkIdxW-1:0] chunk_idx_t;
  typedef logic [ResultW-1:0] result_t;

  typedef struct packed {
    epoch_t     epoch;
    rob_idx_t   rob;
    job_kind_e  kind;
    logic       sew64;
    logic       nanbox;
    preg_t      preg;
    logic [2:0] uop_idx;
  } job_t;

  typedef struct packed {
    ctx_t     ctx;
    epoch_t   epoch;
    rob_idx_t rob;
  } tag_id_t;

  typedef struct packed {
    job_kind_e  kind;
    logic       sew64;
    logic       nanbox;
    lg_id_t     src_lg;
    chunk_idx_t chunk;
  } tag_fmt_t;

  logic [NumCtx-1:0] flushed;

  job_t issue_job;
  logic [NumCtx-1:0] job_push;
  logic [NumCtx-1:0] job_pop;
  job_t [NumCtx-1:0][JobDepth-1:0] job_q;
  logic [NumCtx-1:0][JobPtrW-1:0] job_wr_ptr_q;
  logic [NumCtx-1:0][JobPtrW-1:0] job_rd_ptr_q;
  logic [NumCtx-1:0][JobCountW-1:0] job_count_q;
  job_t [NumCtx-1:0] job_head;
  logic [NumCtx-1:0] job_req;

  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0][WeightW-1:0] arb_weight;
  logic [NumCtx-1:0] arb_grant;
  logic arb_grant_valid;
  ctx_t arb_grant_idx;

  job_t rd_job;
  logic rd_fire;
  logic [ChunkRowW-1:0] rd_chunk_row;
  tag_id_t rd_id;
  tag_fmt_t rd_fmt;

  tag_id_t [TagDepth-1:0] tag_id_q;
  tag_fmt_t [TagDepth-1:0] tag_fmt_q;
  result_t [TagDepth-1:0] tag_result_q;
  logic [TagDepth-1:0] tag_live_q;
  logic [TagDepth-1:0][NumLg-1:0] tag_returned_q;
  logic [TagPtrW-1:0] tag_wr_ptr_q;
  logic [TagPtrW-1:0] tag_rd_ptr_q;
  logic [TagCountW-1:0] tag_count_q;
  logic [NumLg-1:0][TagPtrW-1:0] lg_ptr_q;
  result_t [NumLg-1:0] lg_result;
  logic [NumLg-1:0] lg_src;

  tag_id_t retire_id;
  job_kind_e retire_kind;
  logic retire;
  logic retire_live;

  logic mask_valid_q;
  logic done_valid_q;
  tag_id_t out_id_q;
  result_t out_result_q;

  // Decode flush per context
  always_comb begin
    flushed = '0;
    flushed[ctu_all_flush_i.ctx] = ctu_all_flush_i.valid;
  end

  // Classify the incoming job
  always_comb begin
    issue_job.epoch = issue_all_uop_i.epoch;
    issue_job.rob = issue_all_uop_i.rob;
    issue_job.kind = (issue_all_uop_i.masked && (issue_all_uop_i.fu != FuXlu)) ? JobMask
                                                                                 : JobReport;
    issue_job.sew64 = issue_all_uop_i.sew64;
    issue_job.nanbox = (issue_all_uop_i.op == OpFmvFs);
    issue_job.preg = (issue_job.kind == JobMask) ? issue_all_uop_i.v0 : issue_all_uop_i.vs2;
    issue_job.uop_idx = issue_all_uop_i.uop_idx;
  end

  // Job queue per context
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    logic [NumLg-1:0] head_row_ready;

    assign job_push[c] = issue_xlu_valid_i && (issue_all_uop_i.ctx == ctx_t'(c)) && !flushed[c] &&
        (issue_all_uop_i.epoch == ctu_all_epoch_i[c]);
    assign job_pop[c] = rd_fire && (arb_grant_idx == ctx_t'(c));
    assign job_head[c] = job_q[c][job_rd_ptr_q[c]];
    // Leave room for the job on the dispatch stage
    assign xlu_issue_ready_o[c] = (job_count_q[c] != JobCountW'(JobDepth)) &&
        !(issue_xlu_valid_i && (issue_all_uop_i.ctx == ctx_t'(c)) &&
          (job_count_q[c] == JobCountW'(JobDepth - 1)));

    // Request only when every lane group has the row
    for (genvar g = 0; g < NumLg; g++) begin : gen_lg_ready
      assign head_row_ready[g] = lg_xlu_ready_i[g][job_head[c].preg][JobRow];
    end

    assign job_req[c] = (job_count_q[c] != '0) && (&head_row_ready) && !flushed[c];

    // Weight 0 counts as 1
    assign arb_weight[c] = (cfg_all_ctx_i[c].weight == '0) ? WeightW'(1) : cfg_all_ctx_i[c].weight;
    assign arb_burst[c] = cfg_all_ctx_i[c].burst_credit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_wr_ptr_q[c] <= '0;
        job_rd_ptr_q[c] <= '0;
        job_count_q[c]  <= '0;
      end else if (flushed[c]) begin
        job_wr_ptr_q[c] <= '0;
        job_rd_ptr_q[c] <= '0;
        job_count_q[c]  <= '0;
      end else begin
        if (job_push[c]) job_wr_ptr_q[c] <= job_wr_ptr_q[c] + 1'b1;
        if (job_pop[c]) job_rd_ptr_q[c] <= job_rd_ptr_q[c] + 1'b1;
        if (job_push[c] != job_pop[c]) begin
          job_count_q[c] <= job_push[c] ? job_count_q[c] + 1'b1 : job_count_q[c] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (job_push[c]) job_q[c][job_wr_ptr_q[c]] <= issue_job;
    end
  end

  // Pick a context, one row step per grant
  logic [NumCtx-1:0][CreditW+1:0] arb_credit;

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
      .grant_idx_o  (arb_grant_idx),
      .advance_i    (rd_fire)
  );

  // Send the read to every lane group at once
  always_comb begin
    rd_job = '0;
    for (int c = 0; c < NumCtx; c++) begin
      rd_job |= arb_grant[c] ? job_head[c] : '0;
    end
  end

  assign rd_fire = arb_grant_valid && (&lg_xlu_rd_ready_i) && (tag_count_q != TagCountW'(TagDepth));

  assign xlu_lg_rd_o.valid = rd_fire;
  assign xlu_lg_rd_o.preg = rd_job.preg;
  assign xlu_lg_rd_o.row = JobRow;

  // Locate the job's bits in the row
  assign rd_chunk_row = rd_job.sew64 ? ChunkRowW'(rd_job.uop_idx)
                                     : ChunkRowW'({rd_job.uop_idx, 1'b0});

  always_comb begin
    rd_id.ctx = arb_grant_idx;
    rd_id.epoch = rd_job.epoch;
    rd_id.rob = rd_job.rob;
    rd_fmt.kind = rd_job.kind;
    rd_fmt.sew64 = rd_job.sew64;
    rd_fmt.nanbox = rd_job.nanbox;
    if (rd_job.kind == JobMask) begin
      rd_fmt.src_lg = lg_id_t'(rd_chunk_row >> ChunkIdxW);
      rd_fmt.chunk  = rd_chunk_row[ChunkIdxW-1:0];
    end else begin
      rd_fmt.src_lg = '0;
      rd_fmt.chunk  = '0;
    end
  end

  // Extract each lane group's part of the result
  for (genvar g = 0; g < NumLg; g++) begin : gen_lg
    tag_fmt_t lg_tag;
    logic [ChunksPerLg-1:0][ChunkW-1:0] chunks;
    logic [XlenW-1:0] word;
    logic [XlenW-1:0] scalar;
    logic [MaxElemsPerReg-1:0] bits;

    assign lg_tag = tag_fmt_q[lg_ptr_q[g]];
    assign lg_src[g] = (lg_tag.src_lg == lg_id_t'(g));
    assign chunks = lg_xlu_rdata_i[g];
    assign word = lg_xlu_rdata_i[g][XlenW-1:0];

    always_comb begin
      if (lg_tag.sew64) begin
        scalar = word;
      end else if (lg_tag.nanbox) begin
        scalar = {{(XlenW - 32) {1'b1}}, word[31:0]};
      end else begin
        scalar = {{(XlenW - 32) {word[31]}}, word[31:0]};
      end
    end

    // SEW 32 takes two chunks, the even one first
    assign bits = lg_tag.sew64 ? MaxElemsPerReg'(chunks[lg_tag.chunk])
                               : {chunks[lg_tag.chunk|chunk_idx_t'(1)], chunks[lg_tag.chunk]};

    assign lg_result[g] = (lg_tag.kind == JobReport) ? ResultW'(scalar) : ResultW'(bits);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lg_ptr_q[g] <= '0;
      end else if (lg_xlu_rdata_valid_i[g]) begin
        lg_ptr_q[g] <= lg_ptr_q[g] + 1'b1;
      end
    end
  end

  // Retire the oldest read once every lane group has answered it
  assign retire_id = tag_id_q[tag_rd_ptr_q];
  assign retire_kind = tag_fmt_q[tag_rd_ptr_q].kind;
  assign retire = (tag_count_q != '0) && (&tag_returned_q[tag_rd_ptr_q]);
  assign retire_live = tag_live_q[tag_rd_ptr_q] && !flushed[retire_id.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_ptr_q   <= '0;
      tag_rd_ptr_q   <= '0;
      tag_count_q    <= '0;
      tag_live_q     <= '0;
      tag_returned_q <= '0;
    end else begin
      if (rd_fire) tag_wr_ptr_q <= tag_wr_ptr_q + 1'b1;
      if (retire) tag_rd_ptr_q <= tag_rd_ptr_q + 1'b1;
      if (rd_fire != retire) begin
        tag_count_q <= rd_fire ? tag_count_q + 1'b1 : tag_count_q - 1'b1;
      end

      // Kill a flushed context's reads, their data still has to drain
      for (int t = 0; t < TagDepth; t++) begin
        if (flushed[tag_id_q[t].ctx]) tag_live_q[t] <= 1'b0;
      end
      if (rd_fire) begin
        tag_live_q[tag_wr_ptr_q] <= 1'b1;
        tag_returned_q[tag_wr_ptr_q] <= '0;
      end

      for (int g = 0; g < NumLg; g++) begin
        if (lg_xlu_rdata_valid_i[g]) tag_returned_q[lg_ptr_q[g]][g] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) tag_id_q[tag_wr_ptr_q] <= rd_id;
    if (rd_fire) tag_fmt_q[tag_wr_ptr_q] <= rd_fmt;
    for (int g = 0; g < NumLg; g++) begin
      if (lg_xlu_rdata_valid_i[g] && lg_src[g]) tag_result_q[lg_ptr_q[g]] <= lg_result[g];
    end
  end

  // Results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      mask_valid_q <= retire && retire_live && (retire_kind == JobMask);
      done_valid_q <= retire && retire_live && (retire_kind == JobReport);
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      out_id_q <= retire_id;
      out_result_q <= tag_result_q[tag_rd_ptr_q];
    end
  end

  assign xlu_all_mask_o.valid = mask_valid_q;
  assign xlu_all_mask_o.ctx = out_id_q.ctx;
  assign xlu_all_mask_o.rob = out_id_q.rob;
  assign xlu_all_mask_o.bits = out_result_q[MaxElemsPerReg-1:0];
  assign xlu_ctu_done_o.valid = done_valid_q;
  assign xlu_ctu_done_o.ctx = out_id_q.ctx;
  assign xlu_ctu_done_o.epoch = out_id_q.epoch;
  assign xlu_ctu_done_o.rob = out_id_q.rob;
  assign xlu_ctu_done_o.scalar = out_result_q[XlenW-1:0];

  // No VRF writes until compare packing and reductions are added
  assign xlu_lg_wr_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{lg_xlu_wr_ready_i, lg_xlu_cmp_i, ctu_all_flush_i, cfg_all_ctx_i,
                           issue_all_uop_i, arb_credit};

  // Work of an older epoch held for the context
  // A flush ends the context's job at once, so no report of an older epoch leaves this unit.
  assign xlu_ctu_stale_o = '0;

endmodule
