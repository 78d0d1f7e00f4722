// Lane group FMA pipe

module sph_lg_fpu
  import sph_pkg::*;
  import sph_lg_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic               sew64_i,
    input  logic         [2:0] rm_i,
    input  lg_halves_t         active_i,
    input  fma_in_t            fma_i,
    output lg_row_data_t       result_o,
    output fflags_t            flags_o
);

  localparam int HalfW = 32;
  localparam int Stages = 6;

  typedef struct packed {
    logic sew64;
    lg_halves_t active;
  } fpu_ctrl_t;

  logic neg_product;
  logic neg_addend;
  logic mul_only;
  lg_row_data_t a;
  lg_row_data_t b;
  lg_row_data_t c;

  assign neg_product = fma_i.neg_product;
  assign neg_addend = fma_i.neg_addend;
  assign mul_only = fma_i.mul_only;
  assign a = fma_i.a;
  assign b = fma_i.b;
  assign c = fma_i.c;

  // Carry width and mask to the last stage
  logic [Stages-2:0] valid_q;
  fpu_ctrl_t [Stages-1:0] ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-3:0], in_valid_i};
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) ctrl_q[0] <= '{sew64: sew64_i, active: active_i};
  end

  for (genvar s = 1; s < Stages; s++) begin : g_ctrl
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  // One FP64 and two FP32 units per lane
  logic [LanesPerLg-1:0] valid64;
  lg_halves_t valid32;
  fflags_t [LanesPerLg-1:0] flags64;
  fflags_t [LgHalves-1:0] flags32;
  lg_row_data_t result64;
  lg_row_data_t result32;

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
    assign valid64[l] = in_valid_i && sew64_i;

    sph_lg_fma #(
        .ExpW(11),
        .ManW(52)
    ) u_fma64 (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (valid64[l]),
        .rm_i         (rm_i),
        .neg_product_i(neg_product),
        .neg_addend_i (neg_addend),
        .mul_only_i   (mul_only),
        .a_i          (a[l*WordW+:WordW]),
        .b_i          (b[l*WordW+:WordW]),
        .c_i          (c[l*WordW+:WordW]),
        .result_o     (result64[l*WordW+:WordW]),
        .flags_o      (flags64[l])
    );

    for (genvar k = 0; k < 2; k++) begin : g_half
      localparam int H = 2 * l + k;

      assign valid32[H] = in_valid_i && !sew64_i;

      sph_lg_fma #(
          .ExpW(8),
          .ManW(23)
      ) u_fma32 (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .in_valid_i   (valid32[H]),
          .rm_i         (rm_i),
          .neg_product_i(neg_product),
          .neg_addend_i (neg_addend),
          .mul_only_i   (mul_only),
          .a_i          (a[H*HalfW+:HalfW]),
          .b_i          (b[H*HalfW+:HalfW]),
          .c_i          (c[H*HalfW+:HalfW]),
          .result_o     (result32[H*HalfW+:HalfW]),
          .flags_o      (flags32[H])
      );
    end
  end

  // Select results and gather flags of active elements
  fpu_ctrl_t ctrl_last;

  assign ctrl_last = ctrl_q[Stages-1];
  assign result_o  = ctrl_last.sew64 ? result64 : result32;

  always_comb begin
    flags_o = '0;
    for (int l = 0; l < LanesPerLg; l++) begin
      if (ctrl_last.sew64 && ctrl_last.active[2*l]) flags_o |= flags64[l];
    end
    for (int h = 0; h < LgHalves; h++) begin
      if (!ctrl_last.sew64 && ctrl_last.active[h]) flags_o |= flags32[h];
    end
  end

endmodule
