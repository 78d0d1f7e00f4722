// Reservation station entry shares

module sph_rs_quota
  import sph_pkg::*;
  import sph_rs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input logic                  flush_valid_i,
    input ctx_t                  flush_ctx_i,

    // Entries taken and freed
    input logic alloc_i,
    input ctx_t alloc_ctx_i,
    input logic free_op_i,
    input ctx_t free_op_ctx_i,
    input logic free_xfer_i,
    input ctx_t free_xfer_ctx_i,

    // Micro-op on the dispatch stage, before the flush check
    input logic in_flight_i,
    input ctx_t in_flight_ctx_i,

    // Dispatch readiness, and whether a context takes or waits for a shared entry
    output logic [NumCtx-1:0] rs_issue_ready_o,
    output logic [NumCtx-1:0] rs_issue_shared_o,
    output logic [NumCtx-1:0] rs_issue_wait_o
);

  localparam int LimitW = 6;
  localparam int SumW = LimitW + $clog2(NumCtx) + 1;

  logic [NumCtx-1:0][RsCountW-1:0] count_q;
  logic [NumCtx-1:0][RsCountW-1:0] count_view;
  logic [NumCtx-1:0][RsCountW-1:0] count_d;
  logic [NumCtx-1:0] count_en;
  logic [RsCountW-1:0] held;
  logic [RsCountW-1:0] free_entries;
  logic [NumCtx-1:0][LimitW-1:0] unused_min;
  logic [SumW-1:0] unused_total;
  logic [NumCtx-1:0] below_min;
  logic [NumCtx-1:0] below_cap;
  logic [NumCtx-1:0] shared_free;

  // Count entries per context
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      count_d[c] = count_q[c];
      if (alloc_i && (alloc_ctx_i == ctx_t'(c))) begin
        count_d[c] = count_d[c] + RsCountW'(1);
      end
      if (free_op_i && (free_op_ctx_i == ctx_t'(c))) begin
        count_d[c] = count_d[c] - RsCountW'(1);
      end
      if (free_xfer_i && (free_xfer_ctx_i == ctx_t'(c))) begin
        count_d[c] = count_d[c] - RsCountW'(1);
      end
      if (flush_valid_i && (flush_ctx_i == ctx_t'(c))) begin
        count_d[c] = '0;
      end
      count_en[c] = (count_d[c] != count_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (count_en[c]) count_q[c] <= count_d[c];
      end
    end
  end

  // Count the micro-op on the dispatch stage as held
  // Rename grants in the cycle that this micro-op reaches the bank, so readiness must leave
  // room for both. A flushed micro-op is counted for that one cycle only.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      count_view[c] = count_q[c] + RsCountW'(in_flight_i && (in_flight_ctx_i == ctx_t'(c)));
    end
  end

  // Sum free entries and unused minimums of enabled contexts
  always_comb begin
    held = '0;
    unused_total = '0;
    for (int c = 0; c < NumCtx; c++) begin
      held = held + count_view[c];
      if (cfg_all_ctx_i[c].enable
          && (LimitW'(count_view[c]) < LimitW'(cfg_all_ctx_i[c].rs_min))) begin
        unused_min[c] = LimitW'(cfg_all_ctx_i[c].rs_min) - LimitW'(count_view[c]);
      end else begin
        unused_min[c] = '0;
      end
      unused_total = unused_total + SumW'(unused_min[c]);
    end
    free_entries = RsCountW'(RsEntries) - held;
  end

  // Admit within the minimum, or from entries no other minimum still needs
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      below_min[c] = cfg_all_ctx_i[c].enable
          && (LimitW'(count_view[c]) < LimitW'(cfg_all_ctx_i[c].rs_min));
      below_cap[c] = LimitW'(count_view[c])
          < (LimitW'(cfg_all_ctx_i[c].rs_min) + LimitW'(cfg_all_ctx_i[c].rs_cap));
      shared_free[c] = (SumW'(free_entries) + SumW'(unused_min[c])) > unused_total;
      rs_issue_ready_o[c] = (free_entries != '0)
          && (below_min[c] || (below_cap[c] && shared_free[c]));
      rs_issue_shared_o[c] = !below_min[c];
      rs_issue_wait_o[c] = !rs_issue_ready_o[c] && !below_min[c] && below_cap[c];
    end
  end

endmodule
