// Arbiter properties

// The reset clears the wait counters and disables the properties.
/* verilator lint_off SYNCASYNCNET */

module sph_wdrr_arb_props #(
    parameter int N = 4,
    parameter int WeightW = 4,
    parameter int CostW = 3,
    parameter int CreditW = 8,
    parameter int Quantum = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [                    N-1:0]              req_i,
    input logic [                    N-1:0]              wait_i,
    input logic [                    N-1:0][  CostW-1:0] cost_i,
    input logic [                    N-1:0][WeightW-1:0] weight_i,
    input logic [                    N-1:0][CreditW-1:0] burst_i,
    input logic [                    N-1:0][CreditW+1:0] credit_o,
    input logic [                    N-1:0]              grant_o,
    input logic                                          grant_valid_o,
    input logic [$clog2(N > 1 ? N : 2)-1:0]              grant_idx_o,
    input logic                                          advance_i
);

  localparam int AccW = CreditW + 2;
  localparam int Bound = (N - 1) * (1 << AccW) - 1;
  localparam int WaitW = $clog2(Bound + 2);

  logic costs_set;
  logic [N-1:0] taken;
  logic [N-1:0] watched;
  logic [N-1:0][WaitW-1:0] wait_q;
  logic [N-1:0][CostW-1:0] cost_q;

  // The bound needs a nonzero cost and weight on every requester
  always_comb begin
    costs_set = 1'b1;
    for (int i = 0; i < N; i++) begin
      costs_set &= !req_i[i] || ((cost_i[i] != '0) && (weight_i[i] != '0));
    end
  end

  // Count cycles of a held request not stalled by the consumer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      cost_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        cost_q[i] <= cost_i[i];
        if (!watched[i] || taken[i]) begin
          wait_q[i] <= '0;
        end else if ((advance_i || !grant_valid_o) && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + WaitW'(1);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      taken[i] = grant_o[i] && advance_i;
      watched[i] = req_i[i] && costs_set && (int'(cost_i[i]) <= Quantum) &&
          ((wait_q[i] == '0) || (cost_i[i] == cost_q[i]));
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_valid_o == (|grant_o)) && (!grant_valid_o || grant_o[grant_idx_o]));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  for (genvar i = 0; i < N; i++) begin : gen_req
    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wait_q[i]) <= Bound);
  end

  // Grant bound at unit cost
  // A requester's credit stays within max(B, 4w) while it has not waited, requests only at cost 1
  // and keeps its weight and burst credit. Any other requester is counted at the accumulator's
  // limit, and a watch in which some requester asks at another cost is dropped.
  localparam int Limit = (1 << AccW) - 1;
  localparam int SumW = $clog2((N + 1) * (Limit + 1)) + 1;

  typedef logic [SumW-1:0] sum_t;

  logic [N-1:0] unit_req;
  logic all_unit;
  logic [N-1:0] bounded_q;
  logic [N-1:0][WeightW-1:0] weight_q;
  logic [N-1:0][CreditW-1:0] burst_q;
  logic [N-1:0] counting_q;
  logic [N-1:0][N-1:0] tight_q;
  logic [N-1:0][SumW-1:0] grants_q;
  sum_t [N-1:0] steady;
  sum_t [N-1:0] spec_bound;

  always_comb begin
    all_unit = 1'b1;
    for (int c = 0; c < N; c++) begin
      sum_t refill;

      unit_req[c] = !req_i[c] || (cost_i[c] == CostW'(1));
      all_unit &= unit_req[c] && (weight_i[c] != '0);
      refill = sum_t'(weight_i[c]) * sum_t'(Quantum);
      steady[c] = (sum_t'(burst_i[c]) > refill) ? sum_t'(burst_i[c]) : refill;
    end
  end

  // Work out the specification's bound for every watched requester
  always_comb begin
    for (int v = 0; v < N; v++) begin
      spec_bound[v] = sum_t'(N - 1);
      for (int c = 0; c < N; c++) begin
        if (c != v) begin
          spec_bound[v] += (tight_q[v][c] && (weight_i[c] == weight_q[c]) && (burst_i[c] == burst_q[c])) ?
              steady[c] + sum_t'(weight_i[c]) * sum_t'(Quantum) : sum_t'(Limit);
        end
      end
    end
  end

  // Follow the credit bound and count the grants to others
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bounded_q  <= '1;
      weight_q   <= '0;
      burst_q    <= '0;
      counting_q <= '0;
      tight_q    <= '0;
      grants_q   <= '0;
    end else begin
      weight_q <= weight_i;
      burst_q  <= burst_i;
      for (int c = 0; c < N; c++) begin
        if (wait_i[c] || !unit_req[c] || (weight_i[c] != weight_q[c]) || (burst_i[c] != burst_q[c])) begin
          bounded_q[c] <= 1'b0;
        end else if (sum_t'(credit_o[c]) <= steady[c]) begin
          bounded_q[c] <= 1'b1;
        end
      end
      for (int v = 0; v < N; v++) begin
        if (!req_i[v] || taken[v]) begin
          counting_q[v] <= 1'b0;
          grants_q[v]   <= '0;
        end else if (!counting_q[v] && (grants_q[v] == '0)) begin
          counting_q[v] <= all_unit;
          tight_q[v]    <= bounded_q;
          if (all_unit && grant_valid_o && advance_i) grants_q[v] <= SumW'(1);
        end else if (counting_q[v]) begin
          if (!all_unit) counting_q[v] <= 1'b0;
          tight_q[v] <= tight_q[v] & bounded_q;
          if (grant_valid_o && advance_i && (grants_q[v] != '1)) begin
            grants_q[v] <= grants_q[v] + SumW'(1);
          end
        end
      end
    end
  end

  a_grant_each_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) all_unit |-> (grant_valid_o == (|req_i)));

  for (genvar v = 0; v < N; v++) begin : gen_watch
    a_grant_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        counting_q[v] |-> (sum_t'(grants_q[v]) <= spec_bound[v]))
    else $error("requester %0d waited %0d grants, bound %0d", v, grants_q[v], spec_bound[v]);
  end

endmodule

bind sph_wdrr_arb sph_wdrr_arb_props #(
    .N      (N),
    .WeightW(WeightW),
    .CostW  (CostW),
    .CreditW(CreditW),
    .Quantum(Quantum)
) u_wdrr_arb_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .wait_i       (wait_i),
    .cost_i       (cost_i),
    .weight_i     (weight_i),
    .burst_i      (burst_i),
    .credit_o     (credit_o),
    .grant_o      (grant_o),
    .grant_valid_o(grant_valid_o),
    .grant_idx_o  (grant_idx_o),
    .advance_i    (advance_i)
);

/* verilator lint_on SYNCASYNCNET */
