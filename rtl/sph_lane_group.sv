// Lane group

module sph_lane_group
  import sph_pkg::*;
  import sph_lg_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input lg_id_t lg_id_i,

    input flush_t                   ctu_all_flush_i,
    input epoch_t      [NumCtx-1:0] ctu_all_epoch_i,
    input preg_alloc_t              issue_lg_alloc_i,

    // Row steps
    input  lg_op_t   rs_lg_op_i,
    output logic     lg_rs_op_ready_o,
    input  lg_xfer_t rs_lg_xfer_i,
    output logic     lg_rs_xfer_ready_o,
    input  lg_op_t   rs_lg_load_i,
    output logic     lg_rs_load_ready_o,

    // Row readiness and completion
    output row_evt_t [         1:0]                 lg_rs_evt_o,
    output logic     [NumPregs-1:0][RowsPerReg-1:0] lg_all_ready_o,
    output lg_done_t                                lg_ctu_done_o,

    // Load-store queue
    output xfer_data_t lg_lsq_xfer_o,
    input  vrf_wr_t    lsq_lg_wr_i,
    output logic       lg_lsq_wr_ready_o,

    // Cross-lane unit
    input  vrf_rd_t                   xlu_lg_rd_i,
    output logic                      lg_xlu_rd_ready_o,
    output logic                      lg_xlu_rdata_valid_o,
    output lg_row_data_t              lg_xlu_rdata_o,
    input  vrf_wr_t                   xlu_lg_wr_i,
    output logic                      lg_xlu_wr_ready_o,
    output cmp_bits_t                 lg_xlu_cmp_o,
    output logic         [NumCtx-1:0] lg_ctu_stale_o
);

  localparam int FmaLast = FmaStages - 1;
  localparam int MidLast = MidStages - 1;
  localparam int HalfW = 32;

  typedef struct packed {
    vrf_wr_t wr;
    logic    xlu;
  } ext_wr_t;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    epoch_t epoch;
    rob_idx_t rob;
    row_t row;
    logic last;
    logic [2:0] uop_idx;
    preg_t vd;
    logic cmp;
    lg_halves_t active;
  } wb_step_t;

  function automatic lg_halves_t lanes_to_halves(logic [LanesPerLg-1:0] lanes);
    lg_halves_t halves;
    for (int l = 0; l < LanesPerLg; l++) begin
      halves[2*l]   = lanes[l];
      halves[2*l+1] = lanes[l];
    end
    return halves;
  endfunction

  function automatic lg_row_data_t merge_halves(lg_halves_t select, lg_row_data_t fresh,
                                                lg_row_data_t old);
    lg_row_data_t merged;
    for (int h = 0; h < LgHalves; h++) begin
      merged[h*HalfW+:HalfW] = select[h] ? fresh[h*HalfW+:HalfW] : old[h*HalfW+:HalfW];
    end
    return merged;
  endfunction

  function automatic lg_row_data_t merge_bytes(lg_halves_t select, lg_bytes_t keep,
                                               lg_row_data_t fresh, lg_row_data_t old);
    lg_row_data_t merged;
    for (int b = 0; b < LgRowW / 8; b++) begin
      merged[b*8+:8] = (select[b/4] && !keep[b]) ? fresh[b*8+:8] : old[b*8+:8];
    end
    return merged;
  endfunction

  // Register file ports
  logic [NumBanks-1:0] vrf_rd_en;
  bank_addr_t [NumBanks-1:0] vrf_rd_addr;
  lg_row_data_t [NumBanks-1:0] vrf_rd_data;
  logic [NumBanks-1:0][LanesPerLg-1:0] vrf_wr_en;
  bank_addr_t [NumBanks-1:0] vrf_wr_addr;
  lg_row_data_t [NumBanks-1:0] vrf_wr_data;

  sph_lg_vrf #(
      .NumBanks (NumBanks),
      .BankDepth(BankDepth)
  ) u_vrf (
      .clk_i    (clk_i),
      .rd_en_i  (vrf_rd_en),
      .rd_addr_i(vrf_rd_addr),
      .rd_data_o(vrf_rd_data),
      .wr_en_i  (vrf_wr_en),
      .wr_addr_i(vrf_wr_addr),
      .wr_data_i(vrf_wr_data)
  );

  // Operand collector
  ext_wr_t e0_q;
  logic ld_wr_want;
  bank_t ld_wr_bank;
  lg_row_data_t ld_wr_data;
  lg_done_t ld_done;
  lg_op_t d_q;
  lg_row_data_t [NumOpnds-1:0] d_opnd;
  logic [NumBanks-1:0] c_busy;
  logic [NumBanks-1:0] c_bank_used;
  bank_addr_t [NumBanks-1:0] c_bank_addr;
  logic [NumCtx-1:0] c_stale;
  logic op_ready;

  sph_lg_collector u_collector (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_valid_i(ctu_all_flush_i.valid),
      .flush_ctx_i  (ctu_all_flush_i.ctx),
      .epochs_i     (ctu_all_epoch_i),
      .step_i       (rs_lg_op_i),
      .step_ready_o (op_ready),
      .bank_busy_i  (c_busy),
      .hold_valid_i (e0_q.wr.valid),
      .hold_preg_i  (e0_q.wr.preg),
      .hold_row_i   (e0_q.wr.row),
      .rd_en_o      (c_bank_used),
      .rd_addr_o    (c_bank_addr),
      .rd_data_i    (vrf_rd_data),
      .step_o       (d_q),
      .opnd_o       (d_opnd),
      .stale_o      (c_stale)
  );

  // Replace vs1 by the scalar for .vx, .vi and .vf forms
  lg_row_data_t d_scalar;
  logic d_live;

  assign d_scalar = d_q.sew64 ? {LanesPerLg{d_q.scalar}} : {LgHalves{d_q.scalar[HalfW-1:0]}};
  assign d_live   = d_q.valid;

  // Execute

  lg_op_t x_q;
  lg_op_t x_d;
  lg_row_data_t x_op1_q;
  lg_row_data_t x_vs2_q;
  lg_row_data_t x_vs3_q;
  fma_in_t x_fma_q;
  fma_in_t d_fma;
  logic x_live;
  logic x_alu;

  always_comb begin
    x_d = d_q;
    x_d.valid = d_live;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) x_q <= '0;
    else x_q <= x_d;
  end

  always_ff @(posedge clk_i) begin
    if (d_live) begin
      x_op1_q <= d_q.rd_vs1 ? d_opnd[OpndVs1] : d_scalar;
      x_vs2_q <= d_opnd[OpndVs2];
      x_vs3_q <= d_opnd[OpndVs3];
    end
  end

  // Map FP operations onto the FMA ahead of its first stage
  assign d_fma = fma_map(
      d_q.op, d_q.sew64, d_q.rd_vs1 ? d_opnd[OpndVs1] : d_scalar, d_opnd[OpndVs2], d_opnd[OpndVs3]
  );

  always_ff @(posedge clk_i) begin
    if (d_live && (d_q.fu == FuFma)) x_fma_q <= d_fma;
  end

  assign x_live = x_q.valid && is_live(
      x_q.ctx, x_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign x_alu = (x_q.fu != FuMul) && (x_q.fu != FuFma) && (x_q.fu != FuFmisc);

  // Integer ALU
  lg_row_data_t alu_result;

  sph_lg_alu u_alu (
      .op_i     (x_q.op),
      .sew64_i  (x_q.sew64),
      .lg_id_i  (lg_id_i),
      .row_i    (x_q.row),
      .uop_idx_i(x_q.uop_idx),
      .op1_i    (x_op1_q),
      .vs2_i    (x_vs2_q),
      .vs3_i    (x_vs3_q),
      .scalar_i (x_q.scalar),
      .result_o (alu_result)
  );

  // Multiplier and FP misc pipes, which finish in the same cycle
  logic mul_start;
  logic fmisc_start;
  logic mid_start;
  lg_op_t [MidStages-1:0] mid_q;
  lg_row_data_t [MidStages-1:0] mid_vs3_q;
  lg_row_data_t mul_result;
  lg_row_data_t fmisc_result;
  fflags_t fmisc_flags;
  lg_row_data_t mid_result;
  fflags_t mid_flags;
  logic mid_last_live;

  assign mul_start   = x_live && (x_q.fu == FuMul);
  assign fmisc_start = x_live && (x_q.fu == FuFmisc);
  assign mid_start   = mul_start || fmisc_start;

  sph_lg_mul u_mul (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(mul_start),
      .op_i      (x_q.op),
      .sew64_i   (x_q.sew64),
      .op1_i     (x_op1_q),
      .vs2_i     (x_vs2_q),
      .vs3_i     (x_vs3_q),
      .result_o  (mul_result)
  );

  sph_lg_fmisc u_fmisc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(fmisc_start),
      .op_i      (x_q.op),
      .sew64_i   (x_q.sew64),
      .rm_i      (x_q.frm),
      .active_i  (x_q.active),
      .op1_i     (x_op1_q),
      .vs2_i     (x_vs2_q),
      .result_o  (fmisc_result),
      .flags_o   (fmisc_flags)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q[0] <= '0;
    end else begin
      mid_q[0] <= x_q;
      mid_q[0].valid <= mid_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mid_start) mid_vs3_q[0] <= x_vs3_q;
  end

  for (genvar s = 1; s < MidStages; s++) begin : g_mid_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mid_q[s] <= '0;
      end else begin
        mid_q[s] <= mid_q[s-1];
        mid_q[s].valid <= mid_q[s-1].valid && is_live(
            mid_q[s-1].ctx,
            mid_q[s-1].epoch,
            ctu_all_flush_i.valid,
            ctu_all_flush_i.ctx,
            ctu_all_epoch_i
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (mid_q[s-1].valid) mid_vs3_q[s] <= mid_vs3_q[s-1];
    end
  end

  assign mid_last_live = mid_q[MidLast].valid && is_live(
      mid_q[MidLast].ctx,
      mid_q[MidLast].epoch,
      ctu_all_flush_i.valid,
      ctu_all_flush_i.ctx,
      ctu_all_epoch_i
  );
  assign mid_result = (mid_q[MidLast].fu == FuMul) ? mul_result : fmisc_result;
  assign mid_flags = (mid_q[MidLast].fu == FuMul) ? '0 : fmisc_flags;

  // FMA pipe
  logic fma_start;
  lg_op_t [FmaStages-1:0] fma_q;
  lg_row_data_t [FmaStages-1:0] fma_vs3_q;
  lg_row_data_t fma_result;
  fflags_t fma_flags;
  logic fma_last_live;

  assign fma_start = x_live && (x_q.fu == FuFma);

  sph_lg_fpu u_fpu (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(fma_start),
      .sew64_i   (x_q.sew64),
      .rm_i      (x_q.frm),
      .active_i  (x_q.active),
      .fma_i     (x_fma_q),
      .result_o  (fma_result),
      .flags_o   (fma_flags)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fma_q[0] <= '0;
    end else begin
      fma_q[0] <= x_q;
      fma_q[0].valid <= fma_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fma_start) fma_vs3_q[0] <= x_vs3_q;
  end

  for (genvar s = 1; s < FmaStages; s++) begin : g_fma_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fma_q[s] <= '0;
      end else begin
        fma_q[s] <= fma_q[s-1];
        fma_q[s].valid <= fma_q[s-1].valid && is_live(
            fma_q[s-1].ctx,
            fma_q[s-1].epoch,
            ctu_all_flush_i.valid,
            ctu_all_flush_i.ctx,
            ctu_all_epoch_i
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (fma_q[s-1].valid) fma_vs3_q[s] <= fma_vs3_q[s-1];
    end
  end

  assign fma_last_live = fma_q[FmaLast].valid && is_live(
      fma_q[FmaLast].ctx,
      fma_q[FmaLast].epoch,
      ctu_all_flush_i.valid,
      ctu_all_flush_i.ctx,
      ctu_all_epoch_i
  );

  // Write-back

  wb_step_t wb_q;
  wb_step_t wb_d;
  lg_row_data_t wb_data_q;
  lg_row_data_t wb_data_d;
  fflags_t wb_flags_q;
  fflags_t wb_flags_d;
  logic wb_en;
  logic wb_live;
  bank_t wb_bank;

  // Select the unit that finishes, keeping inactive halves from vs3
  // The write-back stage keeps only the fields it reports
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wb_step_t wb_step(lg_op_t step);
    wb_step_t wb;
    wb.valid = step.valid;
    wb.ctx = step.ctx;
    wb.epoch = step.epoch;
    wb.rob = step.rob;
    wb.row = step.row;
    wb.last = step.last;
    wb.uop_idx = step.uop_idx;
    wb.vd = step.vd;
    wb.cmp = step.op inside {OpMseq, OpMsne, OpMsltu, OpMslt, OpMsleu, OpMsle, OpMsgtu, OpMsgt,
                             OpMfeq, OpMfne, OpMflt, OpMfle, OpMfgt, OpMfge};
    wb.active = step.active;
    return wb;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    wb_d = wb_step(x_q);
    wb_d.valid = 1'b0;
    wb_data_d = merge_halves(x_q.active, alu_result, x_vs3_q);
    wb_flags_d = '0;
    wb_en = 1'b0;
    if (x_live && x_alu) begin
      wb_d.valid = 1'b1;
      wb_en = 1'b1;
    end else if (mid_last_live) begin
      wb_d = wb_step(mid_q[MidLast]);
      wb_data_d = merge_halves(mid_q[MidLast].active, mid_result, mid_vs3_q[MidLast]);
      wb_flags_d = mid_flags;
      wb_en = 1'b1;
    end else if (fma_last_live) begin
      wb_d = wb_step(fma_q[FmaLast]);
      wb_data_d = merge_halves(fma_q[FmaLast].active, fma_result, fma_vs3_q[FmaLast]);
      wb_flags_d = fma_flags;
      wb_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_q <= '0;
    else wb_q <= wb_d;
  end

  always_ff @(posedge clk_i) begin
    if (wb_en) begin
      wb_data_q  <= wb_data_d;
      wb_flags_q <= wb_flags_d;
    end
  end

  assign wb_live = wb_q.valid && is_live(
      wb_q.ctx, wb_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign wb_bank = bank_of(wb_q.vd, wb_q.row);

  // Next cycle's arithmetic write, for the read-modify-write reservation. It
  // is registered a cycle ahead to keep it off the bank read ports, and a row
  // flushed meanwhile only delays the read by a cycle.
  logic  arith_next_valid;
  bank_t arith_next_bank;
  logic  d_alu;

  assign d_alu = (d_q.fu != FuMul) && (d_q.fu != FuFma) && (d_q.fu != FuFmisc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arith_next_valid <= 1'b0;
      arith_next_bank  <= '0;
    end else if (d_live && d_alu) begin
      arith_next_valid <= 1'b1;
      arith_next_bank  <= bank_of(d_q.vd, d_q.row);
    end else if (mid_q[MidLast-1].valid) begin
      arith_next_valid <= 1'b1;
      arith_next_bank  <= bank_of(mid_q[MidLast-1].vd, mid_q[MidLast-1].row);
    end else begin
      arith_next_valid <= fma_q[FmaLast-1].valid;
      arith_next_bank  <= bank_of(fma_q[FmaLast-1].vd, fma_q[FmaLast-1].row);
    end
  end

  // Accrue FP flags per micro-op and report the last row
  fflags_t [NumCtx-1:0][RobEntries-1:0] acc_flags_q;
  fflags_t acc_flags_d;
  lg_done_t done;

  assign acc_flags_d = (wb_q.row == '0) ? wb_flags_q :
      (acc_flags_q[wb_q.ctx][wb_q.rob] | wb_flags_q);

  for (genvar c = 0; c < NumCtx; c++) begin : g_acc_ctx
    for (genvar r = 0; r < RobEntries; r++) begin : g_acc_rob
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          acc_flags_q[c][r] <= '0;
        end else if (wb_live && (wb_q.ctx == ctx_t'(c)) && (wb_q.rob == rob_idx_t'(r))) begin
          acc_flags_q[c][r] <= acc_flags_d;
        end
      end
    end
  end

  // Report a load's last row in a cycle without an arithmetic report
  always_comb begin
    done.valid = wb_live && wb_q.last;
    done.ctx = wb_q.ctx;
    done.epoch = wb_q.epoch;
    done.rob = wb_q.rob;
    done.fflags = acc_flags_d;
    if (ld_done.valid) done = ld_done;
  end

  assign lg_ctu_done_o = done;

  // Load and cross-lane writes

  ext_wr_t e0_d;
  ext_wr_t e1_q;
  ext_wr_t e1_d;
  logic e0_live;
  logic e1_live;
  logic e0_partial;
  logic e0_wr_go;
  logic e0_rd_go;
  logic e0_free;
  logic [LanesPerLg-1:0] e0_lanes;
  logic [LanesPerLg-1:0] e1_lanes;
  bank_t e0_bank;
  bank_t e1_bank;
  logic xlu_turn_q;
  logic xlu_turn_d;
  logic lsq_fire;
  logic xlu_fire;
  logic xr_busy_e0;

  assign e0_live = e0_q.wr.valid && is_live(
      e0_q.wr.ctx, e0_q.wr.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign e1_live = e1_q.wr.valid && is_live(
      e1_q.wr.ctx, e1_q.wr.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign e0_bank = bank_of(e0_q.wr.preg, e0_q.wr.row);
  assign e1_bank = bank_of(e1_q.wr.preg, e1_q.wr.row);

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_ext_lane
    assign e0_lanes[l] = e0_q.wr.half_en[2*l] || e0_q.wr.half_en[2*l+1];
    assign e1_lanes[l] = e1_q.wr.half_en[2*l] || e1_q.wr.half_en[2*l+1];
  end

  assign e0_partial = (e0_q.wr.half_en != lanes_to_halves(e0_lanes)) || (e0_q.wr.keep_bytes != '0);

  // Whole words write at once, half words read first and write next cycle.
  // The read claims next cycle's write port of the bank, so it waits while
  // an arithmetic result is about to be written there.
  assign e0_wr_go = e0_live && !e0_partial && !(wb_live && (wb_bank == e0_bank)) &&
      !(ld_wr_want && (ld_wr_bank == e0_bank)) &&
      !(e1_live && (e1_bank == e0_bank)) && !(e1_live && e1_q.xlu && e0_q.xlu);
  assign e0_rd_go = e0_q.wr.valid && e0_partial && !xr_busy_e0 &&
      !(arith_next_valid && (arith_next_bank == e0_bank));
  assign e0_free = !e0_q.wr.valid || !e0_live || e0_wr_go || e0_rd_go;

  // Alternate between the two sources when both offer a write
  logic lsq_wr_ready;
  logic xlu_wr_ready;

  assign lsq_wr_ready = e0_free && (!xlu_lg_wr_i.valid || !xlu_turn_q);
  assign xlu_wr_ready = e0_free && (!lsq_lg_wr_i.valid || xlu_turn_q);
  assign lsq_fire = lsq_lg_wr_i.valid && lsq_wr_ready;
  assign xlu_fire = xlu_lg_wr_i.valid && xlu_wr_ready;
  assign xlu_turn_d = (lsq_lg_wr_i.valid && xlu_lg_wr_i.valid && e0_free) ? !xlu_turn_q :
      xlu_turn_q;

  always_comb begin
    e0_d = e0_q;
    if (e0_free) begin
      e0_d.wr.valid = 1'b0;
      if (lsq_fire) begin
        e0_d.wr  = lsq_lg_wr_i;
        e0_d.xlu = 1'b0;
      end else if (xlu_fire) begin
        e0_d.wr  = xlu_lg_wr_i;
        e0_d.xlu = 1'b1;
      end
      e0_d.wr.valid = (lsq_fire || xlu_fire) && is_live(
          e0_d.wr.ctx, e0_d.wr.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i);
    end
  end

  always_comb begin
    e1_d = e0_q;
    e1_d.wr.valid = e0_rd_go;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e0_q <= '0;
      e1_q <= '0;
      xlu_turn_q <= 1'b0;
    end else begin
      if (e0_free) e0_q <= e0_d;
      e1_q <= e1_d;
      xlu_turn_q <= xlu_turn_d;
    end
  end

  // Merge the old word under the enabled bytes
  lg_row_data_t e1_data;

  assign e1_data = merge_bytes(
      e1_q.wr.half_en, e1_q.wr.keep_bytes, e1_q.wr.data, vrf_rd_data[e1_bank]
  );

  // Cross-lane reads

  vrf_rd_t xr_q;
  vrf_rd_t xr_d;
  logic xr_data_valid_q;
  bank_t xr_data_bank_q;
  logic xr_out_valid_q;
  lg_row_data_t xr_out_data_q;
  bank_t xr_bank;

  // A pending load write blocks new reads, so every read sees it
  logic xr_ready;

  assign xr_ready = e0_free;
  assign xr_bank = bank_of(xr_q.preg, xr_q.row);
  assign xr_busy_e0 = xr_q.valid && (xr_bank == e0_bank);

  always_comb begin
    xr_d = xlu_lg_rd_i;
    xr_d.valid = xlu_lg_rd_i.valid && xr_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xr_q <= '0;
      xr_data_valid_q <= 1'b0;
      xr_data_bank_q <= '0;
      xr_out_valid_q <= 1'b0;
    end else begin
      xr_q <= xr_d;
      xr_data_valid_q <= xr_q.valid;
      xr_data_bank_q <= xr_bank;
      xr_out_valid_q <= xr_data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (xr_data_valid_q) xr_out_data_q <= vrf_rd_data[xr_data_bank_q];
  end

  assign lg_xlu_rdata_valid_o = xr_out_valid_q;
  assign lg_xlu_rdata_o = xr_out_data_q;

  // Load rows
  logic ld_ready;
  logic [NumBanks-1:0] ld_rd_en;
  bank_addr_t [NumBanks-1:0] ld_rd_addr;
  logic [NumBanks-1:0] ld_wr_busy;
  logic ld_wr_en;
  bank_addr_t ld_wr_addr;
  logic ld_evt_free;
  row_evt_t ld_evt;
  logic [NumCtx-1:0] ld_stale;
  logic [NumBanks-1:0] base_busy;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      ld_wr_busy[b] = (wb_live && (wb_bank == bank_t'(b))) || (e1_live && (e1_bank == bank_t'(b)));
    end
  end

  assign ld_evt_free = !(e1_live && e1_q.xlu) && !(e0_wr_go && e0_q.xlu);

  sph_lg_load_row u_load_row (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_valid_i(ctu_all_flush_i.valid),
      .flush_ctx_i  (ctu_all_flush_i.ctx),
      .epochs_i     (ctu_all_epoch_i),
      .step_i       (rs_lg_load_i),
      .step_ready_o (ld_ready),
      .hold_valid_i (e0_q.wr.valid),
      .hold_preg_i  (e0_q.wr.preg),
      .hold_row_i   (e0_q.wr.row),
      .rd_busy_i    (base_busy),
      .rd_en_o      (ld_rd_en),
      .rd_addr_o    (ld_rd_addr),
      .rd_data_i    (vrf_rd_data),
      .wr_busy_i    (ld_wr_busy),
      .wr_want_o    (ld_wr_want),
      .wr_en_o      (ld_wr_en),
      .wr_bank_o    (ld_wr_bank),
      .wr_addr_o    (ld_wr_addr),
      .wr_data_o    (ld_wr_data),
      .evt_free_i   (ld_evt_free),
      .done_busy_i  (wb_live && wb_q.last),
      .evt_o        (ld_evt),
      .done_o       (ld_done),
      .stale_o      (ld_stale)
  );

  // Bank read arbitration

  // Transfer rows
  logic xf_ready;
  logic [NumBanks-1:0] t_first;
  logic t_go;
  bank_t t_bank;
  bank_addr_t t_addr;
  logic [NumCtx-1:0] t_stale;

  sph_lg_xfer u_xfer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_valid_i(ctu_all_flush_i.valid),
      .flush_ctx_i  (ctu_all_flush_i.ctx),
      .epochs_i     (ctu_all_epoch_i),
      .step_i       (rs_lg_xfer_i),
      .step_ready_o (xf_ready),
      .hold_valid_i (e0_q.wr.valid),
      .hold_preg_i  (e0_q.wr.preg),
      .hold_row_i   (e0_q.wr.row),
      .rd_busy_i    (base_busy | ld_rd_en),
      .rd_taken_i   (c_bank_used),
      .rd_first_o   (t_first),
      .rd_en_o      (t_go),
      .rd_bank_o    (t_bank),
      .rd_addr_o    (t_addr),
      .rd_data_i    (vrf_rd_data),
      .xfer_o       (lg_lsq_xfer_o),
      .stale_o      (t_stale)
  );

  // Priority is cross-lane read, read-modify-write, partial load rows, the
  // collector, then the transfer row, which goes first only after a long wait.
  // A read of a word that a pending load write still holds waits for the write.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      base_busy[b] = (xr_q.valid && (xr_bank == bank_t'(b))) ||
          (e0_rd_go && (e0_bank == bank_t'(b)));
    end
  end

  assign c_busy = base_busy | ld_rd_en | t_first;

  // Drive the read ports
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      vrf_rd_en[b]   = 1'b0;
      vrf_rd_addr[b] = c_bank_addr[b];
      if (xr_q.valid && (xr_bank == bank_t'(b))) begin
        vrf_rd_en[b]   = 1'b1;
        vrf_rd_addr[b] = addr_of(xr_q.preg);
      end else if (e0_rd_go && (e0_bank == bank_t'(b))) begin
        vrf_rd_en[b]   = 1'b1;
        vrf_rd_addr[b] = addr_of(e0_q.wr.preg);
      end else if (ld_rd_en[b]) begin
        vrf_rd_en[b]   = 1'b1;
        vrf_rd_addr[b] = ld_rd_addr[b];
      end else if (c_bank_used[b]) begin
        vrf_rd_en[b] = 1'b1;
      end else if (t_go && (t_bank == bank_t'(b))) begin
        vrf_rd_en[b]   = 1'b1;
        vrf_rd_addr[b] = t_addr;
      end
    end
  end

  // Drive the write ports, arithmetic results first
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      vrf_wr_en[b]   = '0;
      vrf_wr_addr[b] = addr_of(wb_q.vd);
      vrf_wr_data[b] = wb_data_q;
      if (wb_live && !wb_q.cmp && (wb_bank == bank_t'(b))) begin
        vrf_wr_en[b] = '1;
      end else if (e1_live && (e1_bank == bank_t'(b))) begin
        vrf_wr_en[b]   = e1_lanes;
        vrf_wr_addr[b] = addr_of(e1_q.wr.preg);
        vrf_wr_data[b] = e1_data;
      end else if (ld_wr_en && (ld_wr_bank == bank_t'(b))) begin
        vrf_wr_en[b]   = '1;
        vrf_wr_addr[b] = ld_wr_addr;
        vrf_wr_data[b] = ld_wr_data;
      end else if (e0_wr_go && (e0_bank == bank_t'(b))) begin
        vrf_wr_en[b]   = e0_lanes;
        vrf_wr_addr[b] = addr_of(e0_q.wr.preg);
        vrf_wr_data[b] = e0_q.wr.data;
      end
    end
  end

  // Row events and scoreboard

  row_evt_t [1:0] evt;

  always_comb begin
    evt[0].valid = wb_live && !wb_q.cmp;
    evt[0].preg  = wb_q.vd;
    evt[0].row   = wb_q.row;
    evt[1].valid = 1'b0;
    evt[1].preg  = e0_q.wr.preg;
    evt[1].row   = e0_q.wr.row;
    if (e1_live && e1_q.xlu) begin
      evt[1].valid = 1'b1;
      evt[1].preg  = e1_q.wr.preg;
      evt[1].row   = e1_q.wr.row;
    end else if (e0_wr_go && e0_q.xlu) begin
      evt[1].valid = 1'b1;
    end else if (ld_evt.valid) begin
      evt[1] = ld_evt;
    end
  end

  assign lg_rs_evt_o = evt;

  sph_lg_scoreboard u_scoreboard (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(issue_lg_alloc_i),
      .evt_i  (evt),
      .ready_o(lg_all_ready_o)
  );

  // Gate readies by the reset itself, so no port accepts a transfer in reset
  // and every port can accept one in the first cycle after it
  assign lg_rs_op_ready_o   = rst_ni && op_ready;
  assign lg_rs_xfer_ready_o = rst_ni && xf_ready;
  assign lg_rs_load_ready_o = rst_ni && ld_ready;
  assign lg_lsq_wr_ready_o  = rst_ni && lsq_wr_ready;
  assign lg_xlu_wr_ready_o  = rst_ni && xlu_wr_ready;
  assign lg_xlu_rd_ready_o  = rst_ni && xr_ready;

  // Send compare bits to the cross-lane unit instead of the VRF
  always_comb begin
    lg_xlu_cmp_o.valid = wb_live && wb_q.cmp;
    lg_xlu_cmp_o.ctx = wb_q.ctx;
    lg_xlu_cmp_o.epoch = wb_q.epoch;
    lg_xlu_cmp_o.rob = wb_q.rob;
    lg_xlu_cmp_o.uop_idx = wb_q.uop_idx;
    lg_xlu_cmp_o.row = wb_q.row;
    lg_xlu_cmp_o.active = wb_q.active;
    for (int h = 0; h < LgHalves; h++) begin
      lg_xlu_cmp_o.bits[h] = wb_data_q[h*HalfW];
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^ctu_all_flush_i;

  // Raise stale while any stage holds a row of an older epoch
  always_comb begin
    lg_ctu_stale_o = c_stale;
    lg_ctu_stale_o |= stale_of(x_q.valid, x_q.ctx, x_q.epoch, ctu_all_epoch_i);
    for (int s = 0; s < MidStages; s++) begin
      lg_ctu_stale_o |= stale_of(mid_q[s].valid, mid_q[s].ctx, mid_q[s].epoch, ctu_all_epoch_i);
    end
    for (int s = 0; s < FmaStages; s++) begin
      lg_ctu_stale_o |= stale_of(fma_q[s].valid, fma_q[s].ctx, fma_q[s].epoch, ctu_all_epoch_i);
    end
    lg_ctu_stale_o |= stale_of(wb_q.valid, wb_q.ctx, wb_q.epoch, ctu_all_epoch_i);
    lg_ctu_stale_o |= stale_of(e0_q.wr.valid, e0_q.wr.ctx, e0_q.wr.epoch, ctu_all_epoch_i);
    lg_ctu_stale_o |= stale_of(e1_q.wr.valid, e1_q.wr.ctx, e1_q.wr.epoch, ctu_all_epoch_i);
    lg_ctu_stale_o |= t_stale;
    lg_ctu_stale_o |= ld_stale;
  end

endmodule
