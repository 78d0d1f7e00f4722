// Arbiter proof harness

module sph_wdrr_arb_formal #(
    parameter int N = 2,
    parameter int WeightW = 2,
    parameter int CostW = 2,
    parameter int CreditW = 3,
    parameter int Quantum = 4,
    parameter bit UnitCost = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [                    N-1:0]              req_i,
    input logic [                    N-1:0]              wait_i,
    input logic [                    N-1:0][  CostW-1:0] cost_i,
    input logic [                    N-1:0][WeightW-1:0] weight_i,
    input logic [                    N-1:0][CreditW-1:0] burst_i,
    input logic                                          advance_i,
    input logic [$clog2(N > 1 ? N : 2)-1:0]              watched_i
);

  localparam int IdxW = $clog2(N > 1 ? N : 2);
  localparam int AccW = CreditW + 2;

  // Cycles a held request can wait when its cost is at most Quantum
  localparam int Bound = (N - 1) * (1 << AccW) - 1;
  localparam int WaitW = $clog2(Bound + 2);

  logic [N-1:0] grant;
  logic [N-1:0][CreditW+1:0] credit;
  logic grant_valid;
  logic [IdxW-1:0] grant_idx;

  sph_wdrr_arb #(
      .N      (N),
      .WeightW(WeightW),
      .CostW  (CostW),
      .CreditW(CreditW),
      .Quantum(Quantum)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .wait_i       (wait_i),
      .cost_i       (cost_i),
      .weight_i     (weight_i),
      .burst_i      (burst_i),
      .credit_o     (credit),
      .grant_o      (grant),
      .grant_valid_o(grant_valid),
      .grant_idx_o  (grant_idx),
      .advance_i    (advance_i)
  );

  logic started_q = 1'b0;
  logic [IdxW-1:0] watched_q;
  logic held_q;
  logic [CostW-1:0] cost_q;
  logic [WaitW-1:0] wait_q;
  logic taken;
  logic counted;

  // Start in reset and hold the watched requester for the whole run
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watched_q <= watched_i;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (watched_i == watched_q);
  end

  // Count the cycles the watched request waits, except those stalled by the consumer
  assign taken   = grant[watched_i] && advance_i;
  assign counted = req_i[watched_i] && !taken && (advance_i || !grant_valid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      wait_q <= '0;
    end else begin
      held_q <= req_i[watched_i] && !taken;
      cost_q <= cost_i[watched_i];
      if (!req_i[watched_i] || taken) begin
        wait_q <= '0;
      end else if (counted && (wait_q != '1)) begin
        wait_q <= wait_q + WaitW'(1);
      end
    end
  end

  // Keep the watched request and its cost until the grant is taken
  always_comb begin
    assume (int'(watched_i) < N);
    if (rst_ni && held_q) begin
      assume (req_i[watched_i]);
      assume (cost_i[watched_i] == cost_q);
    end
    assume (int'(cost_i[watched_i]) <= Quantum);
    for (int i = 0; i < N; i++) begin
      assume (weight_i[i] != '0);
      assume (cost_i[i] != '0);
    end
  end

  // Check the grant
  always_comb begin
    if (rst_ni) begin
      assert ((grant & (grant - 1)) == '0);
      assert (grant_valid == (|grant));
      assert (!grant_valid || grant[grant_idx]);
      assert ((grant & ~req_i) == '0);
      assert (int'(wait_q) <= Bound);
    end
  end

  // Bound the wait by the credit the others can still spend and by the round-robin distance
  logic [AccW+IdxW:0] others_credit;
  logic [IdxW:0] distance;
  logic eligible;

  always_comb begin
    others_credit = '0;
    for (int i = 0; i < N; i++) begin
      if (i != int'(watched_i)) others_credit += (AccW + IdxW + 1)'(u_dut.credit_q[i]);
    end
    distance = (IdxW + 1)'((int'(watched_i) - int'(u_dut.last_q) - 1 + 2 * N) % N);
    eligible = u_dut.credit_q[watched_i] >= AccW'(cost_i[watched_i]);
  end

  always_comb begin
    if (rst_ni) begin
      if (!held_q) assert (wait_q == '0);
      if (held_q && !eligible) begin
        assert (int'(wait_q) + int'(others_credit) + N - 2 <= Bound);
        if (u_dut.last_q == watched_i) assert (wait_q == '0);
      end
      if (held_q && eligible) assert (int'(wait_q) + int'(distance) <= Bound);
    end
  end

  // Show that the bound is reached
  always_comb begin
    if (rst_ni) cover (int'(wait_q) == Bound);
  end

  // Count the grants to others while the watched request waits
  // With every cost at 1 and fixed weights and burst credits, a requester that has never waited
  // holds at most max(B, 4w) credit, and any requester at most the accumulator's limit. Before
  // the watched requester has credit, the others spend what they hold, and after it has, the
  // round robin lets each of them pass once.
  localparam int Limit = (1 << AccW) - 1;
  localparam int GrantW = $clog2((N + 1) * (Limit + 1));

  if (UnitCost) begin : gen_grants
    typedef logic [GrantW:0] sum_t;

    logic [N-1:0][WeightW-1:0] weight_q;
    logic [N-1:0][CreditW-1:0] burst_q;
    logic [N-1:0] waited_q;
    logic [GrantW-1:0] grants_q;
    sum_t [N-1:0] held_limit;
    sum_t [N-1:0] spec_credit;
    sum_t others_limit;
    sum_t spec_bound;

    always_ff @(posedge clk_i) begin
      weight_q <= weight_i;
      burst_q  <= burst_i;
      if (!rst_ni) begin
        waited_q <= '0;
        grants_q <= '0;
      end else begin
        waited_q <= waited_q | wait_i;
        if (!req_i[watched_i] || taken) begin
          grants_q <= '0;
        end else if (grant_valid && advance_i) begin
          grants_q <= grants_q + 1'b1;
        end
      end
    end

    always_comb begin
      for (int i = 0; i < N; i++) assume (cost_i[i] == CostW'(1));
      if (started_q) begin
        assume (weight_i == weight_q);
        assume (burst_i == burst_q);
      end
    end

    // Work out the held credit and the specification's count C of every other requester
    always_comb begin
      others_limit = '0;
      spec_bound   = sum_t'(N - 1);
      for (int i = 0; i < N; i++) begin
        sum_t refill;
        sum_t steady;

        refill = sum_t'(weight_i[i]) * sum_t'(Quantum);
        steady = (sum_t'(burst_i[i]) > refill) ? sum_t'(burst_i[i]) : refill;
        held_limit[i] = waited_q[i] ? sum_t'(Limit) : steady;
        spec_credit[i] = waited_q[i] ? sum_t'(Limit) : steady + refill;
        if (i != int'(watched_i)) begin
          others_limit += held_limit[i];
          spec_bound += spec_credit[i];
        end
      end
    end

    // Check the bound and the invariants that carry it
    always_comb begin
      if (rst_ni) begin
        assert ((|req_i) == grant_valid);
        for (int i = 0; i < N; i++) begin
          assert (sum_t'(u_dut.credit_q[i]) <= held_limit[i]);
        end
        if (!held_q) assert (grants_q == '0);
        if (held_q && !eligible) assert (sum_t'(grants_q) + sum_t'(others_credit) <= others_limit);
        if (held_q && eligible) begin
          assert (sum_t'(grants_q) + sum_t'(distance) <= others_limit + sum_t'(N - 1));
        end
        assert (sum_t'(grants_q) <= spec_bound);
      end
    end
  end

endmodule
