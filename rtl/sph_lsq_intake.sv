// Sorter intake arbitration

module sph_lsq_intake
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,

    // Strided load groups from address generation
    input  logic    [NumCtx-1:0] ld_valid_i,
    input  isc_in_t [NumCtx-1:0] ld_i,
    output logic    [NumCtx-1:0] ld_ready_o,

    // Indexed load group at the index reader's output
    input  logic    idx_valid_i,
    input  isc_in_t idx_i,
    output logic    idx_ready_o,

    // Store groups from the drains
    input  logic    [NumCtx-1:0] st_valid_i,
    input  isc_in_t [NumCtx-1:0] st_i,
    output logic    [NumCtx-1:0] st_ready_o,

    // Sorter
    output logic    isc_valid_o,
    output isc_in_t isc_o,
    input  logic    isc_ready_i
);

  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef enum logic [1:0] {
    KindStore,
    KindIndex,
    KindStride
  } kind_e;

  // Kinds waiting in every context
  logic [NumCtx-1:0][2:0] waiting;
  logic [NumCtx-1:0] req;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      waiting[c][KindStore] = st_valid_i[c];
      waiting[c][KindIndex] = idx_valid_i && (idx_i.ctx == ctx_t'(c));
      waiting[c][KindStride] = ld_valid_i[c];
      req[c] = |waiting[c];
    end
  end

  // Pick a context by weighted deficit, one group a cycle
  logic [NumCtx-1:0][WeightW-1:0] arb_weight;
  logic [NumCtx-1:0][CreditW-1:0] arb_burst;
  logic [NumCtx-1:0][CreditW+1:0] arb_credit;
  logic [NumCtx-1:0] arb_grant;
  logic arb_valid;
  logic [CtxIdxW-1:0] arb_idx;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      arb_weight[c] = (cfg_i[c].weight == '0) ? WeightW'(1) : cfg_i[c].weight;
      arb_burst[c]  = cfg_i[c].burst_credit;
    end
  end

  sph_wdrr_arb #(
      .N      (NumCtx),
      .WeightW(WeightW),
      .CostW  (1),
      .CreditW(CreditW)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req),
      .wait_i       ('0),
      .cost_i       ('1),
      .weight_i     (arb_weight),
      .burst_i      (arb_burst),
      .credit_o     (arb_credit),
      .grant_o      (arb_grant),
      .grant_valid_o(arb_valid),
      .grant_idx_o  (arb_idx),
      .advance_i    (isc_ready_i)
  );

  // Take the kinds of the picked context in turn
  kind_e [NumCtx-1:0] last_kind_q;
  kind_e kind;
  always_comb begin
    logic found;
    logic [3:0] kinds;
    found = 1'b0;
    kind  = KindStore;
    kinds = {1'b0, waiting[arb_idx]};
    for (int k = 1; k <= 3; k++) begin
      int next;
      logic [1:0] candidate;
      next = int'(last_kind_q[arb_idx]) + k;
      if (next >= 3) next -= 3;
      candidate = 2'(next);
      if (!found && kinds[candidate]) begin
        found = 1'b1;
        kind  = kind_e'(candidate);
      end
    end
  end

  logic take;
  assign take = arb_valid && isc_ready_i;
  assign isc_valid_o = arb_valid;

  always_comb begin
    unique case (kind)
      KindStore: isc_o = st_i[arb_idx];
      KindIndex: isc_o = idx_i;
      default: begin
        isc_o = ld_i[arb_idx];
        isc_o.ctx = ctx_t'(arb_idx);
      end
    endcase
  end

  always_comb begin
    st_ready_o = '0;
    ld_ready_o = '0;
    st_ready_o[arb_idx] = take && (kind == KindStore);
    ld_ready_o[arb_idx] = take && (kind == KindStride);
    idx_ready_o = take && (kind == KindIndex);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_kind_q <= {NumCtx{KindStride}};
    end else if (take) begin
      last_kind_q[arb_idx] <= kind;
    end
  end

  // Credits stay inside the arbiter
  logic unused_credit;
  assign unused_credit = ^{arb_credit, arb_grant};

endmodule
