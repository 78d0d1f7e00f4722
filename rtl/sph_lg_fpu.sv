// Lane group FMA pipe

module sph_lg_fpu
  import sph_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  op_e                op_i,
    input  logic               sew64_i,
    input  logic         [2:0] rm_i,
    input  lg_halves_t         active_i,
    input  lg_row_data_t       op1_i,
    input  lg_row_data_t       vs2_i,
    input  lg_row_data_t       vs3_i,
    output lg_row_data_t       result_o,
    output fflags_t            flags_o
);

  localparam int HalfW = 32;
  localparam int Stages = 6;
  localparam logic [WordW-1:0] One64 = 64'h3ff0_0000_0000_0000;
  localparam logic [HalfW-1:0] One32 = 32'h3f80_0000;

  typedef struct packed {
    logic sew64;
    lg_halves_t active;
  } fpu_ctrl_t;

  // Map the operation onto a x b + c
  logic use_one;
  logic neg_product;
  logic neg_addend;
  logic mul_only;
  lg_row_data_t a;
  lg_row_data_t b;
  lg_row_data_t c;
  lg_row_data_t one;

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_one
    assign one[l*WordW+:WordW] = sew64_i ? One64 : {One32, One32};
  end

  always_comb begin
    use_one = 1'b0;
    neg_product = 1'b0;
    neg_addend = 1'b0;
    mul_only = 1'b0;
    a = op1_i;
    b = vs2_i;
    c = vs3_i;
    case (op_i)
      OpFadd, OpFsub, OpFrsub: begin
        use_one = 1'b1;
        a = vs2_i;
        c = op1_i;
        neg_product = (op_i == OpFrsub);
        neg_addend = (op_i == OpFsub);
      end
      OpFmul: begin
        a = vs2_i;
        b = op1_i;
        mul_only = 1'b1;
      end
      OpFnmacc: begin
        neg_product = 1'b1;
        neg_addend  = 1'b1;
      end
      OpFmsac:  neg_addend = 1'b1;
      OpFnmsac: neg_product = 1'b1;
      OpFmadd, OpFnmadd, OpFmsub, OpFnmsub: begin
        b = vs3_i;
        c = vs2_i;
        neg_product = (op_i == OpFnmadd) || (op_i == OpFnmsub);
        neg_addend = (op_i == OpFnmadd) || (op_i == OpFmsub);
      end
      default:  ;
    endcase
    if (use_one) b = one;
  end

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
