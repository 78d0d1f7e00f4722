// Cross-lane scalar results

module sph_xlu_scalar
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input logic              in_valid_i,
    input ctx_t              in_ctx_i,
    input epoch_t            in_epoch_i,
    input op_e               in_op_i,
    input logic              in_sew64_i,
    input logic              in_masked_i,
    input vl_t               in_vl_i,
    input logic   [RowW-1:0] in_mask_i,
    input logic   [RowW-1:0] in_data_i,

    output xlen_t [NumCtx-1:0] result_o,
    output logic  [NumCtx-1:0] busy_o,
    output logic  [NumCtx-1:0] stale_o
);

  localparam int Words = RowW / WordW;
  localparam int BitW = $clog2(WordW);
  localparam int CountW = $clog2(WordW + 1);
  localparam int HalfW = 32;

  typedef struct packed {
    logic   valid;
    ctx_t   ctx;
    epoch_t epoch;
    op_e    op;
  } stage_t;

  // Only the identity fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_live(stage_t stage, flush_t flush, epoch_t [NumCtx-1:0] epochs);
    return stage.valid && (stage.epoch == epochs[stage.ctx]) &&
        !(flush.valid && (flush.ctx == stage.ctx));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the counted bits: active mask and below vl
  stage_t in_stage;
  logic [RowW-1:0] body;
  logic [RowW-1:0] counted;
  xlen_t element;

  always_comb begin
    in_stage.valid = in_valid_i;
    in_stage.ctx   = in_ctx_i;
    in_stage.epoch = in_epoch_i;
    in_stage.op    = in_op_i;
    for (int i = 0; i < RowW; i++) begin
      body[i] = (vl_t'(i) < in_vl_i);
    end
    counted = in_data_i & body & (in_masked_i ? in_mask_i : '1);
  end

  // Element 0 sign-extended, or NaN-boxed for vfmv.f.s
  always_comb begin
    if (in_sew64_i) begin
      element = in_data_i[WordW-1:0];
    end else if (in_op_i == OpFmvFs) begin
      element = {{HalfW{1'b1}}, in_data_i[HalfW-1:0]};
    end else begin
      element = {{HalfW{in_data_i[HalfW-1]}}, in_data_i[HalfW-1:0]};
    end
  end

  // Register the counted bits before the word counts
  stage_t s0_q;
  xlen_t s0_element_q;
  logic [RowW-1:0] s0_counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_q <= '0;
    end else begin
      s0_q <= in_stage;
      s0_q.valid <= is_live(in_stage, ctu_all_flush_i, ctu_all_epoch_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s0_element_q <= element;
      s0_counted_q <= counted;
    end
  end

  // Count and find per word
  stage_t s1_q;
  xlen_t s1_element_q;
  logic [Words-1:0][CountW-1:0] s1_count_q;
  logic [Words-1:0] s1_any_q;
  logic [Words-1:0][BitW-1:0] s1_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q <= s0_q;
      s1_q.valid <= is_live(s0_q, ctu_all_flush_i, ctu_all_epoch_i);
    end
  end

  for (genvar w = 0; w < Words; w++) begin : g_word
    logic [ WordW-1:0] word;
    logic [CountW-1:0] count;
    logic [  BitW-1:0] first;

    assign word = s0_counted_q[w*WordW+:WordW];

    always_comb begin
      count = '0;
      first = '0;
      for (int b = WordW - 1; b >= 0; b--) begin
        count = count + CountW'(word[b]);
        if (word[b]) first = BitW'(b);
      end
    end

    always_ff @(posedge clk_i) begin
      if (s0_q.valid) begin
        s1_count_q[w] <= count;
        s1_any_q[w]   <= |word;
        s1_first_q[w] <= first;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_q.valid) s1_element_q <= s0_element_q;
  end

  // Sum the counts and pick the lowest word with a set bit
  xlen_t total;
  xlen_t found;

  always_comb begin
    total = '0;
    found = '1;
    for (int w = Words - 1; w >= 0; w--) begin
      total = total + XlenW'(s1_count_q[w]);
      if (s1_any_q[w]) found = XlenW'(w * WordW) + XlenW'(s1_first_q[w]);
    end
  end

  logic s1_live;
  xlen_t [NumCtx-1:0] result_q;

  assign s1_live = is_live(s1_q, ctu_all_flush_i, ctu_all_epoch_i);

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_q[c] <= '0;
      end else if (s1_live && (s1_q.ctx == ctx_t'(c))) begin
        case (s1_q.op)
          OpCpop:  result_q[c] <= total;
          OpFirst: result_q[c] <= found;
          default: result_q[c] <= s1_element_q;
        endcase
      end
    end

    logic s0_here;
    logic s1_here;

    assign s0_here = s0_q.valid && (s0_q.ctx == ctx_t'(c));
    assign s1_here = s1_q.valid && (s1_q.ctx == ctx_t'(c));
    assign busy_o[c] = s0_here || s1_here;
    assign stale_o[c] = (s0_here && (s0_q.epoch != ctu_all_epoch_i[c])) ||
        (s1_here && (s1_q.epoch != ctu_all_epoch_i[c]));
  end

  assign result_o = result_q;

endmodule
