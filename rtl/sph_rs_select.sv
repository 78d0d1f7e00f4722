// Reservation station step select

module sph_rs_select
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input logic                  flush_valid_i,
    input ctx_t                  flush_ctx_i,

    // Candidates, the oldest eligible entry of each context
    input logic [RsEntries-1:0] oldest_i,
    input ctx_t [RsEntries-1:0] ctx_i,

    // Pick, taken when advance_i is high
    output logic [RsEntries-1:0] pick_o,
    output logic                 pick_valid_o,
    input  logic                 advance_i
);

  localparam int CostW = 3;

  logic [NumCtx-1:0] ctx_req;
  logic [NumCtx-1:0][CostW-1:0] ctx_cost;
  weight_t [NumCtx-1:0] ctx_weight;
  logic [NumCtx-1:0][CreditW-1:0] ctx_burst;
  logic [NumCtx-1:0] ctx_grant;
  logic grant_valid;
  logic [$clog2(NumCtx > 1 ? NumCtx : 2)-1:0] grant_idx;
  logic unused_grant_idx;
  logic [NumCtx-1:0][CreditW+1:0] ctx_credit;
  logic unused_credit;

  // Collect requests per context
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_req[c] = 1'b0;
      for (int i = 0; i < RsEntries; i++) begin
        if (oldest_i[i] && (ctx_i[i] == ctx_t'(c))) begin
          ctx_req[c] = 1'b1;
        end
      end
      if (flush_valid_i && (flush_ctx_i == ctx_t'(c))) begin
        ctx_req[c] = 1'b0;
      end
      ctx_cost[c] = CostW'(1);
    end
  end

  // Register the weights, treating a zero weight as one so that a requester always refills
  // The copy is one cycle late, which keeps the configuration registers off the select path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_weight <= '0;
      ctx_burst  <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        ctx_weight[c] <= (cfg_all_ctx_i[c].weight == '0) ? weight_t'(1) : cfg_all_ctx_i[c].weight;
        ctx_burst[c]  <= cfg_all_ctx_i[c].burst_credit;
      end
    end
  end

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (CostW),
      .CreditW(CreditW)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ctx_req),
      .wait_i       ('0),
      .cost_i       (ctx_cost),
      .weight_i     (ctx_weight),
      .burst_i      (ctx_burst),
      .credit_o     (ctx_credit),
      .grant_o      (ctx_grant),
      .grant_valid_o(grant_valid),
      .grant_idx_o  (grant_idx),
      .advance_i    (advance_i)
  );

  // Take the candidate of the granted context
  always_comb begin
    for (int i = 0; i < RsEntries; i++) begin
      pick_o[i] = oldest_i[i] && ctx_grant[ctx_i[i]];
    end
  end

  assign pick_valid_o = grant_valid;
  assign unused_grant_idx = ^grant_idx;
  assign unused_credit = ^ctx_credit;

endmodule
