// Weighted deficit round-robin arbiter

module sph_wdrr_arb #(
    parameter int N = 4,
    parameter int WeightW = 4,
    parameter int CostW = 3,
    parameter int CreditW = 8,
    parameter int Quantum = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Requesters
    input logic [N-1:0]              req_i,
    input logic [N-1:0]              wait_i,
    input logic [N-1:0][  CostW-1:0] cost_i,
    input logic [N-1:0][WeightW-1:0] weight_i,
    input logic [N-1:0][CreditW-1:0] burst_i,

    // Credit of every requester
    output logic [N-1:0][CreditW+1:0] credit_o,

    // Grant, taken when advance_i is high
    output logic [                    N-1:0] grant_o,
    output logic                             grant_valid_o,
    output logic [$clog2(N > 1 ? N : 2)-1:0] grant_idx_o,
    input  logic                             advance_i
);

  localparam int IdxW = $clog2(N > 1 ? N : 2);
  localparam int AccW = CreditW + 2;

  logic [N-1:0][AccW-1:0] credit_q;
  logic [N-1:0][AccW-1:0] credit_d;
  logic [N-1:0][AccW-1:0] credit_refill;
  logic [N-1:0][AccW-1:0] credit_view;
  logic [N-1:0] eligible_now;
  logic [N-1:0] eligible_refill;
  logic [N-1:0] eligible_view;
  logic refill;
  logic [IdxW-1:0] last_q;

  // Refill adds weight times quantum, capped for idle requesters
  // Eligibility after a refill is worked out from the uncapped sum, which is the same for a
  // requester, so the request reaches the grant through the refill decision only.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic [AccW:0] sum;
      sum = {1'b0, credit_q[i]} + (AccW + 1)'(weight_i[i] * Quantum);
      eligible_refill[i] = (sum >= (AccW + 1)'(cost_i[i]));
      if (!(req_i[i] || wait_i[i]) && (sum > (AccW + 1)'(burst_i[i]))) begin
        sum = (credit_q[i] > AccW'(burst_i[i])) ? {1'b0, credit_q[i]} : (AccW + 1)'(burst_i[i]);
      end
      if (sum[AccW]) begin
        credit_refill[i] = '1;
      end else begin
        credit_refill[i] = sum[AccW-1:0];
      end
      eligible_now[i] = req_i[i] && (credit_q[i] >= AccW'(cost_i[i]));
    end
  end

  // Refill only when a requester could take the grant
  // Waiters gain credit with every round that requesters start, but a cycle in which every
  // context only waits is not a round. Refilling then as well ran every waiter's credit up to
  // the limit within a few cycles, and the ties that followed lost the weights.
  assign refill = (|req_i) && !(|eligible_now);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      credit_view[i] = refill ? credit_refill[i] : credit_q[i];
      eligible_view[i] = req_i[i] && (refill ? eligible_refill[i] : (credit_q[i] >= AccW'(cost_i[i])));
    end
  end

  // Round robin among eligible requesters after the last grant
  always_comb begin
    grant_o = '0;
    grant_idx_o = '0;
    grant_valid_o = 1'b0;
    for (int k = 1; k <= N; k++) begin
      logic [IdxW:0] idx;
      idx = {1'b0, last_q} + (IdxW + 1)'(k);
      if (idx >= (IdxW + 1)'(N)) begin
        idx = idx - (IdxW + 1)'(N);
      end
      if (!grant_valid_o && eligible_view[idx[IdxW-1:0]]) begin
        grant_valid_o = 1'b1;
        grant_o[idx[IdxW-1:0]] = 1'b1;
        grant_idx_o = idx[IdxW-1:0];
      end
    end
  end

  always_comb begin
    credit_d = credit_view;
    if (grant_valid_o && advance_i) begin
      credit_d[grant_idx_o] = credit_view[grant_idx_o] - AccW'(cost_i[grant_idx_o]);
    end
  end

  assign credit_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      last_q   <= IdxW'(N - 1);
    end else begin
      credit_q <= credit_d;
      if (grant_valid_o && advance_i) begin
        last_q <= grant_idx_o;
      end
    end
  end

endmodule
