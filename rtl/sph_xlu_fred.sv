// Cross-lane ordered FP sum, one element at a time per context

module sph_xlu_fred
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    // Accumulator start value, vs1[0]
    input logic  init_valid_i,
    input ctx_t  init_ctx_i,
    input xlen_t init_value_i,

    // One source row into the context's buffer
    input logic                   row_valid_i,
    input ctx_t                   row_ctx_i,
    input epoch_t                 row_epoch_i,
    input logic                   row_sew64_i,
    input logic   [          2:0] row_frm_i,
    input logic   [RowHalves-1:0] row_active_i,
    input logic   [     RowW-1:0] row_data_i,

    output xlen_t [NumCtx-1:0] acc_o,

    // Flags accrued since the last report of the context
    input  logic    [NumCtx-1:0] flags_take_i,
    output fflags_t [NumCtx-1:0] flags_o,

    output logic [NumCtx-1:0] busy_o,
    output logic [NumCtx-1:0] stale_o
);

  localparam int HalfW = 32;
  localparam int FmaStages = 7;
  localparam int HalfIdxW = $clog2(RowHalves);
  localparam logic [WordW-1:0] One64 = 64'h3ff0_0000_0000_0000;
  localparam logic [HalfW-1:0] One32 = 32'h3f80_0000;

  typedef struct packed {
    logic   valid;
    ctx_t   ctx;
    epoch_t epoch;
    logic   sew64;
  } flight_t;

  function automatic logic is_live(logic valid, ctx_t ctx, epoch_t epoch, logic flush_valid,
                                   ctx_t flush_ctx, epoch_t [NumCtx-1:0] epochs);
    return valid && (epoch == epochs[ctx]) && !(flush_valid && (flush_ctx == ctx));
  endfunction

  // Row buffer per context
  logic [NumCtx-1:0] buf_valid_q;
  logic [NumCtx-1:0][RowW-1:0] buf_data_q;
  logic [NumCtx-1:0][RowHalves-1:0] buf_active_q;
  epoch_t [NumCtx-1:0] buf_epoch_q;
  logic [NumCtx-1:0] buf_sew64_q;
  logic [NumCtx-1:0][2:0] buf_frm_q;
  logic [NumCtx-1:0] inflight_q;
  xlen_t [NumCtx-1:0] acc_q;

  // Find each context's next element in order
  logic [NumCtx-1:0] has_next;
  logic [NumCtx-1:0][HalfIdxW-1:0] next_idx;
  logic [NumCtx-1:0] can_issue;

  for (genvar c = 0; c < NumCtx; c++) begin : g_next
    logic [RowHalves-1:0] candidates;

    assign candidates = buf_sew64_q[c] ? (buf_active_q[c] & {(RowHalves / 2) {2'b01}}) :
        buf_active_q[c];

    always_comb begin
      next_idx[c] = '0;
      for (int h = RowHalves - 1; h >= 0; h--) begin
        if (candidates[h]) next_idx[c] = HalfIdxW'(h);
      end
    end

    assign has_next[c]  = |candidates;
    // A flush clears the buffer, so an element sent in the flush cycle is dropped at the end
    assign can_issue[c] = buf_valid_q[c] && has_next[c] && !inflight_q[c];
  end

  // Take turns between contexts, one element a cycle
  ctx_t turn_q;
  logic issue;
  ctx_t issue_ctx;

  always_comb begin
    issue = 1'b0;
    issue_ctx = turn_q;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      ctx_t c;
      c = ctx_t'(32'(turn_q) + i);
      if (can_issue[c]) begin
        issue = 1'b1;
        issue_ctx = c;
      end
    end
  end

  // Read the element and the accumulator
  logic issue_sew64;
  logic [2:0] issue_frm;
  logic [WordW-1:0] issue_word;
  logic [HalfW-1:0] issue_half;
  xlen_t issue_acc;

  assign issue_sew64 = buf_sew64_q[issue_ctx];
  assign issue_frm   = buf_frm_q[issue_ctx];
  assign issue_half  = buf_data_q[issue_ctx][next_idx[issue_ctx]*HalfW+:HalfW];
  assign issue_word  = buf_data_q[issue_ctx][next_idx[issue_ctx][HalfIdxW-1:1]*WordW+:WordW];
  assign issue_acc   = acc_q[issue_ctx];

  // Register the operands ahead of the datapaths
  logic op_fma_q;
  logic op_sew64_q;
  logic [2:0] op_frm_q;
  logic [WordW-1:0] op_word_q;
  logic [HalfW-1:0] op_half_q;
  xlen_t op_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_fma_q <= 1'b0;
    end else begin
      op_fma_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_sew64_q <= issue_sew64;
      op_frm_q   <= issue_frm;
      op_word_q  <= issue_word;
      op_half_q  <= issue_half;
      op_acc_q   <= issue_acc;
    end
  end

  // Add in the FMA
  logic fma64_valid;
  logic fma32_valid;
  logic [WordW-1:0] fma64_result;
  logic [HalfW-1:0] fma32_result;
  fflags_t fma64_flags;
  fflags_t fma32_flags;

  assign fma64_valid = op_fma_q && op_sew64_q;
  assign fma32_valid = op_fma_q && !op_sew64_q;

  sph_lg_fma #(
      .ExpW(11),
      .ManW(52)
  ) u_fma64 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (fma64_valid),
      .rm_i         (op_frm_q),
      .neg_product_i(1'b0),
      .neg_addend_i (1'b0),
      .mul_only_i   (1'b0),
      .a_i          (op_word_q),
      .b_i          (One64),
      .c_i          (op_acc_q),
      .result_o     (fma64_result),
      .flags_o      (fma64_flags)
  );

  sph_lg_fma #(
      .ExpW(8),
      .ManW(23)
  ) u_fma32 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (fma32_valid),
      .rm_i         (op_frm_q),
      .neg_product_i(1'b0),
      .neg_addend_i (1'b0),
      .mul_only_i   (1'b0),
      .a_i          (op_half_q),
      .b_i          (One32),
      .c_i          (op_acc_q[HalfW-1:0]),
      .result_o     (fma32_result),
      .flags_o      (fma32_flags)
  );

  // Track each add to its result
  flight_t issue_flight;
  flight_t [FmaStages-1:0] fma_q;

  assign issue_flight = '{
          valid: 1'b1,
          ctx: issue_ctx,
          epoch: buf_epoch_q[issue_ctx],
          sew64: issue_sew64
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fma_q <= '0;
    end else begin
      fma_q[0] <= issue ? issue_flight : '0;
      for (int s = 1; s < FmaStages; s++) fma_q[s] <= fma_q[s-1];
    end
  end

  flight_t fma_done;
  xlen_t   fma_value;

  assign fma_done  = fma_q[FmaStages-1];
  assign fma_value = fma_done.sew64 ? fma64_result : XlenW'(fma32_result);

  // Update buffers, accumulators and the in-flight bit per context
  logic [NumCtx-1:0] fma_live;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic flushed;
    logic load;
    logic take;
    logic fma_here;

    assign flushed = ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c));
    assign load = row_valid_i && (row_ctx_i == ctx_t'(c)) && is_live(
        1'b1, row_ctx_i, row_epoch_i, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
    );
    assign take = issue && (issue_ctx == ctx_t'(c));
    assign fma_here = fma_done.valid && (fma_done.ctx == ctx_t'(c)) && is_live(
        1'b1,
        fma_done.ctx,
        fma_done.epoch,
        ctu_all_flush_i.valid,
        ctu_all_flush_i.ctx,
        ctu_all_epoch_i
    );

    assign fma_live[c] = fma_here;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_valid_q[c] <= 1'b0;
        buf_active_q[c] <= '0;
        inflight_q[c] <= 1'b0;
        acc_q[c] <= '0;
      end else if (flushed) begin
        buf_valid_q[c]  <= 1'b0;
        buf_active_q[c] <= '0;
        inflight_q[c]   <= 1'b0;
      end else begin
        if (load) begin
          buf_valid_q[c]  <= 1'b1;
          buf_active_q[c] <= row_active_i;
        end else if (take) begin
          buf_active_q[c][next_idx[c]] <= 1'b0;
          buf_active_q[c][next_idx[c]|HalfIdxW'(buf_sew64_q[c])] <= 1'b0;
        end else if (buf_valid_q[c] && !has_next[c] && !inflight_q[c]) begin
          buf_valid_q[c] <= 1'b0;
        end
        if (take) inflight_q[c] <= 1'b1;
        else if (fma_here) inflight_q[c] <= 1'b0;
        if (init_valid_i && (init_ctx_i == ctx_t'(c))) acc_q[c] <= init_value_i;
        else if (fma_here) acc_q[c] <= fma_value;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        buf_data_q[c]  <= row_data_i;
        buf_epoch_q[c] <= row_epoch_i;
        buf_sew64_q[c] <= row_sew64_i;
        buf_frm_q[c]   <= row_frm_i;
      end
    end

    // Results still in flight count as held
    always_comb begin
      busy_o[c]  = buf_valid_q[c] || inflight_q[c];
      stale_o[c] = buf_valid_q[c] && (buf_epoch_q[c] != ctu_all_epoch_i[c]);
      for (int s = 0; s < FmaStages; s++) begin
        if (fma_q[s].valid && (fma_q[s].ctx == ctx_t'(c))) begin
          busy_o[c]  = 1'b1;
          stale_o[c] = stale_o[c] || (fma_q[s].epoch != ctu_all_epoch_i[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) turn_q <= '0;
    else if (issue) turn_q <= issue_ctx + 1'b1;
  end

  assign acc_o = acc_q;

  // Accrue the flags of each finished step until the context's next report takes them
  fflags_t fma_flags;
  fflags_t [NumCtx-1:0] flags_q;

  assign fma_flags = fma_done.sew64 ? fma64_flags : fma32_flags;

  for (genvar c = 0; c < NumCtx; c++) begin : g_flags
    fflags_t flags_new;

    assign flags_new = fma_live[c] ? fma_flags : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flags_q[c] <= '0;
      end else if (ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c))) begin
        flags_q[c] <= '0;
      end else begin
        flags_q[c] <= (flags_take_i[c] ? '0 : flags_q[c]) | flags_new;
      end
    end
  end

  assign flags_o = flags_q;

  // Only the flush's context is used here
  logic unused_flush;

  assign unused_flush = ^{ctu_all_flush_i.vtype, ctu_all_flush_i.vill, ctu_all_flush_i.vl,
                          ctu_all_flush_i.vstart};

endmodule
