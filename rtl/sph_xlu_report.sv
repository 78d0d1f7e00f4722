// Cross-lane completion reports

module sph_xlu_report
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [NumCtx-1:0] flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input  logic     [NumCtx-1:0] report_valid_i,
    input  rob_idx_t [NumCtx-1:0] report_rob_i,
    input  epoch_t   [NumCtx-1:0] report_epoch_i,
    input  xlen_t    [NumCtx-1:0] report_value_i,
    input  fflags_t  [NumCtx-1:0] report_flags_i,
    output logic     [NumCtx-1:0] report_take_o,

    output xlu_done_t              xlu_ctu_done_o,
    output logic      [NumCtx-1:0] stale_o
);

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
      if (report_valid_i[c]) begin
        report_any  = 1'b1;
        report_pick = c;
      end
    end
    report_take_o = '0;
    report_take_o[report_pick] = report_any;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_ptr_q <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= report_any && !flush_i[report_pick];
      if (report_any) report_ptr_q <= report_pick + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_any) begin
      done_ctx_q   <= report_pick;
      done_epoch_q <= report_epoch_i[report_pick];
      done_rob_q   <= report_rob_i[report_pick];
      done_value_q <= report_value_i[report_pick];
      done_flags_q <= report_flags_i[report_pick];
    end
  end

  assign xlu_ctu_done_o.valid = done_valid_q;
  assign xlu_ctu_done_o.ctx = done_ctx_q;
  assign xlu_ctu_done_o.epoch = done_epoch_q;
  assign xlu_ctu_done_o.rob = done_rob_q;
  assign xlu_ctu_done_o.scalar = done_value_q;
  assign xlu_ctu_done_o.fflags = done_flags_q;

  // Work of an older epoch held for the context

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      stale_o[c] = done_valid_q && (done_ctx_q == ctx_t'(c)) &&
          (done_epoch_q != ctu_all_epoch_i[c]);
    end
  end

endmodule
