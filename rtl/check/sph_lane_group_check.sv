// Lane group checker

module sph_lane_group_check
  import sph_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_valid,
    input ctx_t                flush_ctx,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input logic lg_rs_op_ready_o,
    input logic lg_rs_xfer_ready_o,
    input logic lg_lsq_wr_ready_o,
    input logic lg_xlu_rd_ready_o,
    input logic lg_xlu_wr_ready_o,
    input logic xlu_rd_valid,
    input logic lg_xlu_rdata_valid_o,

    input logic         d_valid,
    input logic         d_live,
    input logic         x_valid,
    input logic         x_live,
    input logic         x_alu,
    input logic         mid_start,
    input logic         fma_start,
    input logic         mid_last_valid,
    input logic         mid_last_live,
    input logic         fma_last_valid,
    input logic         fma_last_live,
    input logic         wb_slot_next,
    input logic         wb_valid,
    input logic         wb_live,
    input ctx_t         wb_ctx,
    input epoch_t       wb_epoch,
    input logic   [2:0] wb_bank,
    input logic         done_valid,
    input logic         load_done,

    input logic         e0_wr_go,
    input logic         e0_rd_go,
    input ctx_t         e0_ctx,
    input epoch_t       e0_epoch,
    input logic   [2:0] e0_bank,
    input logic         e1_live,
    input ctx_t         e1_ctx,
    input epoch_t       e1_epoch,
    input logic   [2:0] e1_bank
);

  localparam int XluReadLatency = 3;
  localparam int MidStages = 2;
  localparam int FmaStages = 6;
  localparam int NumEpochs = 1 << EpochW;

  // Readies stay low in reset. The check samples the reset on the clock,
  // which the lint reports as mixed use of an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) !rst_ni |-> !lg_rs_op_ready_o && !lg_rs_xfer_ready_o &&
                   !lg_lsq_wr_ready_o && !lg_xlu_rd_ready_o && !lg_xlu_wr_ready_o);
  /* verilator lint_on SYNCASYNCNET */

  // Return cross-lane reads after a fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   xlu_rd_valid && lg_xlu_rd_ready_o |-> ##XluReadLatency lg_xlu_rdata_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lg_xlu_rdata_valid_o |-> $past(
      xlu_rd_valid && lg_xlu_rd_ready_o, XluReadLatency
  ));

  // Give every bank at most one write a cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(wb_live && e1_live && (wb_bank == e1_bank)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(wb_live && e0_wr_go && (wb_bank == e0_bank)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(e1_live && e0_wr_go && (e1_bank == e0_bank)));

  // Keep the bank reserved by a read-modify-write free of arithmetic results
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   e0_rd_go |=> !(wb_live && (wb_bank == e1_bank)));

  // Finish at most one arithmetic row, and so at most one done, per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {x_valid && x_alu, mid_last_valid, fma_last_valid}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> wb_live || load_done);

  // Move every live row on to write-back
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_live |=> x_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_live && x_alu |=> wb_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mid_last_live |=> wb_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_last_live |=> wb_valid);

  // Finish each pipe after its own fixed depth
  assert property (@(posedge clk_i) disable iff (!rst_ni) mid_last_valid |-> $past(
      mid_start, MidStages
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fma_last_valid |-> $past(
      fma_start, FmaStages
  ));

  // Write back only in a cycle that the collector claimed
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid |-> $past(wb_slot_next));

  // Track epochs that a flush has retired
  logic [NumCtx-1:0][NumEpochs-1:0] retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else if (flush_valid) begin
      retired_q[flush_ctx][ctu_all_epoch_i[flush_ctx]] <= 1'b1;
      retired_q[flush_ctx][epoch_t'(ctu_all_epoch_i[flush_ctx]+1'b1)] <= 1'b0;
    end
  end

  // Write nothing of a flushed context from the flush on
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_live |-> !retired_q[wb_ctx][wb_epoch] &&
                   !(flush_valid && (flush_ctx == wb_ctx)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   e1_live |-> !retired_q[e1_ctx][e1_epoch] &&
                   !(flush_valid && (flush_ctx == e1_ctx)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   e0_wr_go |-> !retired_q[e0_ctx][e0_epoch] &&
                   !(flush_valid && (flush_ctx == e0_ctx)));

endmodule

bind sph_lane_group sph_lane_group_check u_lane_group_check (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .flush_valid         (ctu_all_flush_i.valid),
    .flush_ctx           (ctu_all_flush_i.ctx),
    .ctu_all_epoch_i     (ctu_all_epoch_i),
    .lg_rs_op_ready_o    (lg_rs_op_ready_o),
    .lg_rs_xfer_ready_o  (lg_rs_xfer_ready_o),
    .lg_lsq_wr_ready_o   (lg_lsq_wr_ready_o),
    .lg_xlu_rd_ready_o   (lg_xlu_rd_ready_o),
    .lg_xlu_wr_ready_o   (lg_xlu_wr_ready_o),
    .xlu_rd_valid        (xlu_lg_rd_i.valid),
    .lg_xlu_rdata_valid_o(lg_xlu_rdata_valid_o),
    .d_valid             (d_q.valid),
    .d_live              (d_live),
    .x_valid             (x_q.valid),
    .x_live              (x_live),
    .x_alu               (x_alu),
    .mid_start           (mid_start),
    .fma_start           (fma_start),
    .mid_last_valid      (mid_q[1].valid),
    .mid_last_live       (mid_last_live),
    .fma_last_valid      (fma_q[5].valid),
    .fma_last_live       (fma_last_live),
    .wb_slot_next        (u_collector.wb_slot_q[1]),
    .wb_valid            (wb_q.valid),
    .wb_live             (wb_live),
    .wb_ctx              (wb_q.ctx),
    .wb_epoch            (wb_q.epoch),
    .wb_bank             (wb_bank),
    .done_valid          (lg_ctu_done_o.valid),
    .load_done           (ld_done.valid),
    .e0_wr_go            (e0_wr_go),
    .e0_rd_go            (e0_rd_go),
    .e0_ctx              (e0_q.wr.ctx),
    .e0_epoch            (e0_q.wr.epoch),
    .e0_bank             (e0_bank),
    .e1_live             (e1_live),
    .e1_ctx              (e1_q.wr.ctx),
    .e1_epoch            (e1_q.wr.epoch),
    .e1_bank             (e1_bank)
);
