// Lane group

module sph_lane_group
  import sph_pkg::*;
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

  localparam int NumBanks = 8;
  localparam int BankW = $clog2(NumBanks);
  localparam int BankDepth = NumPregs * RowsPerReg / NumBanks;
  localparam int BankAddrW = $clog2(BankDepth);
  localparam int NumOpnds = 3;
  localparam int OpndVs1 = 0;
  localparam int OpndVs2 = 1;
  localparam int OpndVs3 = 2;
  localparam int FmaStages = 6;
  localparam int FmaLast = FmaStages - 1;
  localparam int MidStages = 2;
  localparam int MidLast = MidStages - 1;
  localparam int HalfW = 32;

  // Cycles from leaving the collector to write-back, per unit
  localparam int WbLatAlu = 3;
  localparam int WbLatMid = WbLatAlu + MidStages;
  localparam int WbLatFma = WbLatAlu + FmaStages;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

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

  function automatic bank_t bank_of(logic preg_odd, row_t row);
    return {preg_odd, row};
  endfunction

  function automatic bank_addr_t addr_of(preg_t preg);
    return bank_addr_t'(preg >> 1);
  endfunction

  function automatic logic is_live(ctx_t ctx, epoch_t epoch, logic flush_valid, ctx_t flush_ctx,
                                   epoch_t [NumCtx-1:0] epochs);
    return (epoch == epochs[ctx]) && !(flush_valid && (flush_ctx == ctx));
  endfunction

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

  // Arithmetic step intake

  lg_op_t op_skid_q;
  lg_op_t op_skid_d;
  logic op_skid_en;
  logic op_accept;
  logic op_in_live;
  logic op_skid_live;

  lg_op_t c_q;
  lg_op_t c_d;
  logic c_en;
  logic c_live;
  logic c_go;
  logic c_take;
  logic [NumOpnds-1:0] c_need_q;
  logic [NumOpnds-1:0] c_need_d;
  logic [NumOpnds-1:0] c_fresh_q;
  logic [NumOpnds-1:0] c_fresh_d;
  lg_row_data_t [NumOpnds-1:0] c_opnd_q;
  logic [NumOpnds-1:0] c_served;

  logic op_ready;

  assign op_ready = !op_skid_q.valid;
  assign op_accept = rs_lg_op_i.valid && op_ready;
  assign op_in_live = is_live(
      rs_lg_op_i.ctx, rs_lg_op_i.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign op_skid_live = op_skid_q.valid && is_live(
      op_skid_q.ctx, op_skid_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );

  // Hold an accepted step while the collector is busy
  always_comb begin
    op_skid_d  = op_skid_q;
    op_skid_en = 1'b0;
    if (op_skid_q.valid && (c_take || !op_skid_live)) begin
      op_skid_d.valid = 1'b0;
      op_skid_en = 1'b1;
    end
    if (op_accept && !c_take) begin
      op_skid_d = rs_lg_op_i;
      op_skid_d.valid = op_in_live;
      op_skid_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) op_skid_q <= '0;
    else if (op_skid_en) op_skid_q <= op_skid_d;
  end

  // Operand collector

  preg_t [NumOpnds-1:0] c_preg;
  bank_t [NumOpnds-1:0] c_bank;
  bank_addr_t [NumOpnds-1:0] c_addr;

  assign c_preg[OpndVs1] = c_q.vs1;
  assign c_preg[OpndVs2] = c_q.vs2;
  assign c_preg[OpndVs3] = c_q.vs3;

  for (genvar k = 0; k < NumOpnds; k++) begin : g_opnd
    assign c_bank[k] = bank_of(c_preg[k][0], c_q.row);
    assign c_addr[k] = addr_of(c_preg[k]);
  end

  logic [WbLatFma:1] wb_slot_q;
  logic [WbLatFma:1] wb_slot_d;
  logic [WbLatFma:1] c_slot;

  assign c_live = c_q.valid && is_live(
      c_q.ctx, c_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );

  // Claim the write-back cycle of the step's unit. A step waits here while
  // another unit holds that cycle, because the VRF takes one arithmetic row
  // per cycle.
  always_comb begin
    c_slot = '0;
    case (c_q.fu)
      FuFma: c_slot[WbLatFma] = 1'b1;
      FuMul, FuFmisc: c_slot[WbLatMid] = 1'b1;
      default: c_slot[WbLatAlu] = 1'b1;
    endcase
  end

  assign c_go = c_live && ((c_need_q & ~c_served) == '0) && ((c_slot & wb_slot_q) == '0);
  assign wb_slot_d = {1'b0, wb_slot_q[WbLatFma:2]} |
      ({1'b0, c_slot[WbLatFma:2]} & {WbLatFma{c_go}});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_slot_q <= '0;
    else wb_slot_q <= wb_slot_d;
  end

  assign c_take = !c_q.valid || !c_live || c_go;

  // Load the next step or keep collecting
  always_comb begin
    c_d = c_q;
    c_need_d = c_need_q & ~c_served;
    c_fresh_d = c_served;
    c_en = 1'b0;
    if (c_take) begin
      c_en = 1'b1;
      c_fresh_d = '0;
      if (op_skid_live) begin
        c_d = op_skid_q;
      end else if (op_accept) begin
        c_d = rs_lg_op_i;
        c_d.valid = op_in_live;
      end else begin
        c_d.valid = 1'b0;
      end
      c_need_d[OpndVs1] = c_d.rd_vs1;
      c_need_d[OpndVs2] = c_d.rd_vs2;
      c_need_d[OpndVs3] = c_d.rd_vs3;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_q <= '0;
      c_need_q <= '0;
      c_fresh_q <= '0;
    end else begin
      if (c_en) c_q <= c_d;
      c_need_q  <= c_need_d;
      c_fresh_q <= c_fresh_d;
    end
  end

  // Capture operands that return while the step waits
  for (genvar k = 0; k < NumOpnds; k++) begin : g_capture
    always_ff @(posedge clk_i) begin
      if (c_fresh_q[k]) c_opnd_q[k] <= vrf_rd_data[c_bank[k]];
    end
  end

  // Read data stage

  lg_op_t d_q;
  lg_op_t d_d;
  logic [NumOpnds-1:0] d_fresh_q;
  lg_row_data_t [NumOpnds-1:0] d_opnd_q;
  lg_row_data_t [NumOpnds-1:0] d_opnd_d;
  bank_t [NumOpnds-1:0] d_bank;

  always_comb begin
    d_d = c_q;
    d_d.valid = c_go;
  end

  for (genvar k = 0; k < NumOpnds; k++) begin : g_d_opnd
    assign d_opnd_d[k] = c_fresh_q[k] ? vrf_rd_data[c_bank[k]] : c_opnd_q[k];

    always_ff @(posedge clk_i) begin
      if (c_go) d_opnd_q[k] <= d_opnd_d[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q <= '0;
      d_fresh_q <= '0;
    end else begin
      d_q <= d_d;
      if (c_go) d_fresh_q <= c_served;
    end
  end

  assign d_bank[OpndVs1] = bank_of(d_q.vs1[0], d_q.row);
  assign d_bank[OpndVs2] = bank_of(d_q.vs2[0], d_q.row);
  assign d_bank[OpndVs3] = bank_of(d_q.vs3[0], d_q.row);

  // Assemble operands, replacing vs1 by the scalar for .vx, .vi and .vf forms
  lg_row_data_t [NumOpnds-1:0] d_opnd;
  lg_row_data_t d_scalar;
  logic d_live;

  for (genvar k = 0; k < NumOpnds; k++) begin : g_d_sel
    assign d_opnd[k] = d_fresh_q[k] ? vrf_rd_data[d_bank[k]] : d_opnd_q[k];
  end

  assign d_scalar = d_q.sew64 ? {LanesPerLg{d_q.scalar}} : {LgHalves{d_q.scalar[HalfW-1:0]}};
  assign d_live = d_q.valid && is_live(
      d_q.ctx, d_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );

  // Execute

  lg_op_t x_q;
  lg_op_t x_d;
  lg_row_data_t x_op1_q;
  lg_row_data_t x_vs2_q;
  lg_row_data_t x_vs3_q;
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
      .op_i      (x_q.op),
      .sew64_i   (x_q.sew64),
      .rm_i      (x_q.frm),
      .active_i  (x_q.active),
      .op1_i     (x_op1_q),
      .vs2_i     (x_vs2_q),
      .vs3_i     (x_vs3_q),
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
  assign wb_bank = bank_of(wb_q.vd[0], wb_q.row);

  // Next cycle's arithmetic write, for the read-modify-write reservation
  logic  arith_next_valid;
  bank_t arith_next_bank;

  always_comb begin
    if (x_q.valid && x_alu) begin
      arith_next_valid = 1'b1;
      arith_next_bank  = bank_of(x_q.vd[0], x_q.row);
    end else if (mid_q[MidLast].valid) begin
      arith_next_valid = 1'b1;
      arith_next_bank  = bank_of(mid_q[MidLast].vd[0], mid_q[MidLast].row);
    end else begin
      arith_next_valid = fma_q[FmaLast].valid;
      arith_next_bank  = bank_of(fma_q[FmaLast].vd[0], fma_q[FmaLast].row);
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

  always_comb begin
    done.valid = wb_live && wb_q.last;
    done.ctx = wb_q.ctx;
    done.epoch = wb_q.epoch;
    done.rob = wb_q.rob;
    done.fflags = acc_flags_d;
  end

  assign lg_ctu_done_o = done;

  // Load and cross-lane writes

  ext_wr_t e0_q;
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
  assign e0_bank = bank_of(e0_q.wr.preg[0], e0_q.wr.row);
  assign e1_bank = bank_of(e1_q.wr.preg[0], e1_q.wr.row);

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_ext_lane
    assign e0_lanes[l] = e0_q.wr.half_en[2*l] || e0_q.wr.half_en[2*l+1];
    assign e1_lanes[l] = e1_q.wr.half_en[2*l] || e1_q.wr.half_en[2*l+1];
  end

  assign e0_partial = e0_q.wr.half_en != lanes_to_halves(e0_lanes);

  // Whole words write at once, half words read first and write next cycle.
  // The read claims next cycle's write port of the bank, so it waits while
  // an arithmetic result is about to be written there.
  assign e0_wr_go = e0_live && !e0_partial && !(wb_live && (wb_bank == e0_bank)) &&
      !(e1_live && (e1_bank == e0_bank)) && !(e1_live && e1_q.xlu && e0_q.xlu);
  assign e0_rd_go = e0_live && e0_partial && !xr_busy_e0 &&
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

  // Merge the old word under the enabled halves
  lg_row_data_t e1_data;

  assign e1_data = merge_halves(e1_q.wr.half_en, e1_q.wr.data, vrf_rd_data[e1_bank]);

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
  assign xr_bank = bank_of(xr_q.preg[0], xr_q.row);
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

  // Transfer rows

  lg_xfer_t xf_skid_q;
  lg_xfer_t xf_skid_d;
  logic xf_skid_en;
  logic xf_accept;
  logic xf_in_live;
  logic xf_skid_live;
  lg_xfer_t t_q;
  lg_xfer_t t_d;
  logic t_en;
  logic t_live;
  logic t_go;
  logic t_take;
  bank_t t_bank;
  lg_xfer_t t2_q;
  lg_xfer_t t2_d;
  xfer_data_t xfer_q;
  xfer_data_t xfer_d;

  logic xf_ready;

  assign xf_ready = !xf_skid_q.valid;
  assign xf_accept = rs_lg_xfer_i.valid && xf_ready;
  assign xf_in_live = is_live(
      rs_lg_xfer_i.ctx,
      rs_lg_xfer_i.epoch,
      ctu_all_flush_i.valid,
      ctu_all_flush_i.ctx,
      ctu_all_epoch_i
  );
  assign xf_skid_live = xf_skid_q.valid && is_live(
      xf_skid_q.ctx, xf_skid_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign t_live = t_q.valid && is_live(
      t_q.ctx, t_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i
  );
  assign t_take = !t_q.valid || !t_live || t_go;
  assign t_bank = bank_of(t_q.src[0], t_q.row);

  always_comb begin
    xf_skid_d  = xf_skid_q;
    xf_skid_en = 1'b0;
    if (xf_skid_q.valid && (t_take || !xf_skid_live)) begin
      xf_skid_d.valid = 1'b0;
      xf_skid_en = 1'b1;
    end
    if (xf_accept && !t_take) begin
      xf_skid_d = rs_lg_xfer_i;
      xf_skid_d.valid = xf_in_live;
      xf_skid_en = 1'b1;
    end
  end

  always_comb begin
    t_d  = t_q;
    t_en = t_take;
    if (xf_skid_live) begin
      t_d = xf_skid_q;
    end else if (xf_accept) begin
      t_d = rs_lg_xfer_i;
      t_d.valid = xf_in_live;
    end else begin
      t_d.valid = 1'b0;
    end
  end

  always_comb begin
    t2_d = t_q;
    t2_d.valid = t_go;
  end

  always_comb begin
    xfer_d.valid = t2_q.valid &&
        is_live(t2_q.ctx, t2_q.epoch, ctu_all_flush_i.valid, ctu_all_flush_i.ctx, ctu_all_epoch_i);
    xfer_d.ctx = t2_q.ctx;
    xfer_d.epoch = t2_q.epoch;
    xfer_d.rob = t2_q.rob;
    xfer_d.kind = t2_q.kind;
    xfer_d.row = t2_q.row;
    xfer_d.last = t2_q.last;
    xfer_d.data = vrf_rd_data[bank_of(t2_q.src[0], t2_q.row)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xf_skid_q <= '0;
      t_q <= '0;
      t2_q <= '0;
      xfer_q <= '0;
    end else begin
      if (xf_skid_en) xf_skid_q <= xf_skid_d;
      if (t_en) t_q <= t_d;
      t2_q <= t2_d;
      if (xfer_d.valid || xfer_q.valid) xfer_q <= xfer_d;
    end
  end

  always_comb begin
    lg_lsq_xfer_o = xfer_q;
    lg_lsq_xfer_o.valid = xfer_q.valid && is_live(xfer_q.ctx, xfer_q.epoch, ctu_all_flush_i.valid,
                                                  ctu_all_flush_i.ctx, ctu_all_epoch_i);
  end

  // Bank read arbitration

  // Priority is cross-lane read, read-modify-write, then the collector and the
  // transfer row, which take turns after a conflict. A read of a word that a
  // pending load write still holds waits for the write.
  logic [NumBanks-1:0] base_busy;
  logic [NumBanks-1:0] c_busy;
  logic [NumBanks-1:0] c_bank_used;
  bank_addr_t [NumBanks-1:0] c_bank_addr;
  logic [NumOpnds-1:0] c_req;
  logic t_req;
  logic t_first_q;
  logic t_first_d;
  logic t_pri_go;
  logic e0_holds_t;

  function automatic logic e0_holds(logic e0_valid, preg_t e0_preg, row_t e0_row, preg_t preg,
                                    row_t row);
    return e0_valid && (e0_preg == preg) && (e0_row == row);
  endfunction

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      base_busy[b] = (xr_q.valid && (xr_bank == bank_t'(b))) ||
          (e0_rd_go && (e0_bank == bank_t'(b)));
    end
  end

  for (genvar k = 0; k < NumOpnds; k++) begin : g_req
    assign c_req[k] = c_live && c_need_q[k] && !e0_holds(
        e0_q.wr.valid, e0_q.wr.preg, e0_q.wr.row, c_preg[k], c_q.row
    );
  end

  assign e0_holds_t = e0_holds(e0_q.wr.valid, e0_q.wr.preg, e0_q.wr.row, t_q.src, t_q.row);
  assign t_req = t_live && !e0_holds_t;
  assign t_pri_go = t_req && !base_busy[t_bank];

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      c_busy[b] = base_busy[b] || (t_first_q && t_pri_go && (t_bank == bank_t'(b)));
    end
  end

  // Grant each operand whose bank is free, sharing a read between operands of one word
  always_comb begin
    c_served = '0;
    c_bank_used = '0;
    c_bank_addr = '0;
    for (int k = 0; k < NumOpnds; k++) begin
      logic blocked;
      blocked = c_busy[c_bank[k]];
      for (int j = 0; j < k; j++) begin
        if (c_req[j] && (c_bank[j] == c_bank[k]) && (c_addr[j] != c_addr[k])) blocked = 1'b1;
      end
      if (c_req[k] && !blocked) begin
        c_served[k] = 1'b1;
        c_bank_used[c_bank[k]] = 1'b1;
        c_bank_addr[c_bank[k]] = c_addr[k];
      end
    end
  end

  assign t_go = t_first_q ? t_pri_go : (t_pri_go && !c_bank_used[t_bank]);
  assign t_first_d = t_req && !t_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) t_first_q <= 1'b0;
    else t_first_q <= t_first_d;
  end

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
      end else if (c_bank_used[b]) begin
        vrf_rd_en[b] = 1'b1;
      end else if (t_go && (t_bank == bank_t'(b))) begin
        vrf_rd_en[b]   = 1'b1;
        vrf_rd_addr[b] = addr_of(t_q.src);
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

  assign unused_inputs  = ^ctu_all_flush_i;

  // Work of an older epoch held for the context
  // Every stage compares its epoch with the context's current one and drops a mismatch, so no
  // write or report of a flushed row leaves the pipeline.
  assign lg_ctu_stale_o = '0;

endmodule
