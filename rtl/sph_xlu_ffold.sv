// Cross-lane FP reduction partial values

module sph_xlu_ffold
  import sph_pkg::*;
  import sph_xlu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    // Scalar operand, vs1[0]
    input logic  init_valid_i,
    input ctx_t  init_ctx_i,
    input xlen_t init_value_i,

    // Row values from the tree
    input logic                row_valid_i,
    input fsum_t               row_ctrl_i,
    input logic    [WordW-1:0] row_value_i,
    input logic                row_has_i,
    input fflags_t             row_flags_i,

    // Rows still on their way, and the drain of a last micro-op
    input logic [NumCtx-1:0] rows_busy_i,
    input logic [NumCtx-1:0] rows_stale_i,
    input logic [NumCtx-1:0] finish_i,

    output xlen_t [NumCtx-1:0] acc_o,

    // Flags accrued since the last report of the context
    input  logic    [NumCtx-1:0] flags_take_i,
    output fflags_t [NumCtx-1:0] flags_o,

    output logic [NumCtx-1:0] busy_o,
    output logic [NumCtx-1:0] stale_o
);

  localparam int Slots = 8;
  localparam int NodeLatency = 6;

  typedef struct packed {
    logic  valid;
    fsum_t ctrl;
  } flight_t;

  logic [NumCtx-1:0][Slots-1:0][WordW-1:0] part_q;
  logic [NumCtx-1:0][Slots-1:0] part_has_q;
  fsum_t [NumCtx-1:0] part_ctrl_q;
  fflags_t [NumCtx-1:0] flags_q;
  logic [NumCtx-1:0] flushed;

  always_comb begin
    flushed = '0;
    flushed[ctu_all_flush_i.ctx] = ctu_all_flush_i.valid;
  end

  // Fold a row value into the partial value of its slot
  logic fold_valid;
  logic [WordW-1:0] fold_part;
  logic fold_part_has;
  flight_t [NodeLatency-1:0] fold_q;
  logic [WordW-1:0] fold_result;
  logic [1:0] fold_has;
  fflags_t fold_flags;

  assign fold_valid = row_valid_i && row_has_i;
  assign fold_part = part_q[row_ctrl_i.ctx][row_ctrl_i.slot];
  assign fold_part_has = part_has_q[row_ctrl_i.ctx][row_ctrl_i.slot];

  sph_xlu_fnode #(
      .Fp64  (1'b1),
      .Halves(1)
  ) u_fold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fold_valid),
      .in_minmax_i(row_ctrl_i.minmax),
      .in_max_i   (row_ctrl_i.max),
      .in_sew64_i (row_ctrl_i.sew64),
      .in_rm_i    (row_ctrl_i.rm),
      .a_i        (row_value_i),
      .b_i        (fold_part),
      .a_has_i    (2'b01),
      .b_has_i    ({1'b0, fold_part_has}),
      .result_o   (fold_result),
      .has_o      (fold_has),
      .flags_o    (fold_flags)
  );

  // Pick one final join a cycle, from the contexts in turn
  logic [NumCtx-1:0] chain_run_q;
  logic [NumCtx-1:0] chain_wait_q;
  logic [NumCtx-1:0][2:0] chain_slot_q;
  logic [NumCtx-1:0] done_q;
  logic [NumCtx-1:0] chain_want;
  ctx_t chain_ptr_q;
  logic chain_issue;
  ctx_t chain_ctx;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      chain_want[c] = chain_run_q[c] && !chain_wait_q[c] && part_has_q[c][chain_slot_q[c]];
    end
    chain_issue = 1'b0;
    chain_ctx   = chain_ptr_q;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      ctx_t c;
      c = ctx_t'(32'(chain_ptr_q) + i);
      if (chain_want[c]) begin
        chain_issue = 1'b1;
        chain_ctx   = c;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chain_ptr_q <= '0;
    else if (chain_issue) chain_ptr_q <= chain_ctx + 1'b1;
  end

  // Join the running result with the next partial value
  flight_t [NodeLatency-1:0] final_q;
  fsum_t chain_ctrl;
  logic [WordW-1:0] final_result;
  logic [1:0] final_has;
  fflags_t final_flags;

  assign chain_ctrl = '{
          ctx: chain_ctx,
          epoch: ctu_all_epoch_i[chain_ctx],
          slot: chain_slot_q[chain_ctx],
          sew64: part_ctrl_q[chain_ctx].sew64,
          minmax: part_ctrl_q[chain_ctx].minmax,
          max: part_ctrl_q[chain_ctx].max,
          rm: part_ctrl_q[chain_ctx].rm
      };

  sph_xlu_fnode #(
      .Fp64  (1'b1),
      .Halves(1)
  ) u_final (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chain_issue),
      .in_minmax_i(chain_ctrl.minmax),
      .in_max_i   (chain_ctrl.max),
      .in_sew64_i (chain_ctrl.sew64),
      .in_rm_i    (chain_ctrl.rm),
      .a_i        (part_q[chain_ctx][0]),
      .b_i        (part_q[chain_ctx][chain_slot_q[chain_ctx]]),
      .a_has_i    (2'b01),
      .b_has_i    (2'b01),
      .result_o   (final_result),
      .has_o      (final_has),
      .flags_o    (final_flags)
  );

  // Track the joins in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q  <= '0;
      final_q <= '0;
    end else begin
      fold_q[0]  <= '{valid: fold_valid, ctrl: row_ctrl_i};
      final_q[0] <= '{valid: chain_issue, ctrl: chain_ctrl};
      for (int s = 1; s < NodeLatency; s++) begin
        fold_q[s] <= fold_q[s-1];
        final_q[s] <= final_q[s-1];
        fold_q[s].valid <= fold_q[s-1].valid && ctx_live(
            fold_q[s-1].ctrl.ctx,
            fold_q[s-1].ctrl.epoch,
            ctu_all_flush_i.valid,
            ctu_all_flush_i.ctx,
            ctu_all_epoch_i
        );
        final_q[s].valid <= final_q[s-1].valid && ctx_live(
            final_q[s-1].ctrl.ctx,
            final_q[s-1].ctrl.epoch,
            ctu_all_flush_i.valid,
            ctu_all_flush_i.ctx,
            ctu_all_epoch_i
        );
      end
    end
  end

  flight_t fold_done;
  flight_t final_done;
  logic fold_live;
  logic final_live;

  assign fold_done = fold_q[NodeLatency-1];
  assign final_done = final_q[NodeLatency-1];
  assign fold_live = fold_done.valid && ctx_live(
      fold_done.ctrl.ctx,
      fold_done.ctrl.epoch,
      ctu_all_flush_i.valid,
      ctu_all_flush_i.ctx,
      ctu_all_epoch_i
  );
  assign final_live = final_done.valid && ctx_live(
      final_done.ctrl.ctx,
      final_done.ctrl.epoch,
      ctu_all_flush_i.valid,
      ctu_all_flush_i.ctx,
      ctu_all_epoch_i
  );

  // Rows of a context still being folded
  logic [NumCtx-1:0] fold_busy;

  always_comb begin
    fold_busy = '0;
    for (int s = 0; s < NodeLatency; s++) begin
      if (fold_q[s].valid) fold_busy[fold_q[s].ctrl.ctx] = 1'b1;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic init_here;
    logic fold_here;
    logic final_here;
    logic row_here;
    logic start;
    logic skip;
    logic advance;
    fflags_t flags_new;

    assign init_here = init_valid_i && (init_ctx_i == ctx_t'(c));
    assign row_here = row_valid_i && (row_ctrl_i.ctx == ctx_t'(c));
    assign fold_here = fold_live && (fold_done.ctrl.ctx == ctx_t'(c));
    assign final_here = final_live && (final_done.ctrl.ctx == ctx_t'(c));
    assign start = finish_i[c] && !rows_busy_i[c] && !row_here && !fold_busy[c] &&
        !chain_run_q[c] && !done_q[c];
    assign skip = chain_run_q[c] && !chain_wait_q[c] && !part_has_q[c][chain_slot_q[c]];
    assign advance = skip || final_here;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_has_q[c] <= '0;
        chain_run_q[c] <= 1'b0;
        chain_wait_q[c] <= 1'b0;
        chain_slot_q[c] <= '0;
        done_q[c] <= 1'b0;
      end else if (flushed[c]) begin
        part_has_q[c] <= '0;
        chain_run_q[c] <= 1'b0;
        chain_wait_q[c] <= 1'b0;
        done_q[c] <= 1'b0;
      end else begin
        if (init_here) begin
          part_has_q[c] <= Slots'(1);
          done_q[c] <= 1'b0;
        end else if (fold_here) begin
          part_has_q[c][fold_done.ctrl.slot] <= 1'b1;
        end
        if (start) begin
          chain_run_q[c]  <= 1'b1;
          chain_slot_q[c] <= 3'd1;
        end else if (advance) begin
          chain_slot_q[c] <= chain_slot_q[c] + 1'b1;
          if (chain_slot_q[c] == 3'(Slots - 1)) begin
            chain_run_q[c] <= 1'b0;
            done_q[c] <= 1'b1;
          end
        end
        if (chain_issue && (chain_ctx == ctx_t'(c))) chain_wait_q[c] <= 1'b1;
        else if (final_here) chain_wait_q[c] <= 1'b0;
      end
    end

    // Keep the operation of the context's rows for its final joins
    always_ff @(posedge clk_i) begin
      if (init_here) part_q[c][0] <= init_value_i;
      else if (final_here) part_q[c][0] <= final_result;
      else if (fold_here && (fold_done.ctrl.slot == '0)) part_q[c][0] <= fold_result;
      for (int s = 1; s < Slots; s++) begin
        if (fold_here && (fold_done.ctrl.slot == 3'(s))) part_q[c][s] <= fold_result;
      end
      if (row_here) part_ctrl_q[c] <= row_ctrl_i;
    end

    // Accrue the flags of every join that held two values
    always_comb begin
      flags_new = '0;
      if (row_here) flags_new = flags_new | row_flags_i;
      if (fold_here) flags_new = flags_new | fold_flags;
      if (final_here) flags_new = flags_new | final_flags;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) flags_q[c] <= '0;
      else if (flushed[c]) flags_q[c] <= '0;
      else flags_q[c] <= (flags_take_i[c] ? '0 : flags_q[c]) | flags_new;
    end

    assign acc_o[c] = part_q[c][0];
    assign flags_o[c] = flags_q[c];
    assign busy_o[c] = rows_busy_i[c] || fold_busy[c] || chain_run_q[c] ||
        (finish_i[c] && !done_q[c]);
  end

  always_comb begin
    stale_o = rows_stale_i;
    for (int s = 0; s < NodeLatency; s++) begin
      if (fold_q[s].valid && (fold_q[s].ctrl.epoch != ctu_all_epoch_i[fold_q[s].ctrl.ctx])) begin
        stale_o[fold_q[s].ctrl.ctx] = 1'b1;
      end
      if (final_q[s].valid && (final_q[s].ctrl.epoch != ctu_all_epoch_i[final_q[s].ctrl.ctx])) begin
        stale_o[final_q[s].ctrl.ctx] = 1'b1;
      end
    end
  end

  logic unused_has;

  assign unused_has = ^{fold_has, final_has};

  // Only the flush's context is used here
  logic unused_flush;

  assign unused_flush = ^{ctu_all_flush_i.vtype, ctu_all_flush_i.vill, ctu_all_flush_i.vl,
                          ctu_all_flush_i.vstart};

endmodule
