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
    input logic [                    N-1:0][  CostW-1:0] cost_i,
    input logic [                    N-1:0][WeightW-1:0] weight_i,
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
    .cost_i       (cost_i),
    .weight_i     (weight_i),
    .grant_o      (grant_o),
    .grant_valid_o(grant_valid_o),
    .grant_idx_o  (grant_idx_o),
    .advance_i    (advance_i)
);

/* verilator lint_on SYNCASYNCNET */
