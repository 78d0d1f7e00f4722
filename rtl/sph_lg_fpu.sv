// Lane group FP add pipe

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
    output lg_row_data_t       result_o,
    output fflags_t            flags_o
);

  localparam int HalfW = 32;
  localparam int Stages = 5;

  typedef struct packed {
    logic sew64;
    lg_halves_t active;
  } fpu_ctrl_t;

  // Negate operands by flipping sign bits
  lg_halves_t   sign_mask;
  lg_row_data_t flip;
  lg_row_data_t x;
  lg_row_data_t y;

  for (genvar h = 0; h < LgHalves; h++) begin : g_sign
    assign sign_mask[h] = !sew64_i || h[0];
    assign flip[h*HalfW+:HalfW] = {sign_mask[h], {(HalfW - 1) {1'b0}}};
  end

  always_comb begin
    case (op_i)
      OpFsub: begin
        x = vs2_i;
        y = op1_i ^ flip;
      end
      OpFrsub: begin
        x = op1_i;
        y = vs2_i ^ flip;
      end
      default: begin
        x = vs2_i;
        y = op1_i;
      end
    endcase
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

  // Adders, one FP64 and two FP32 per lane
  logic [LanesPerLg-1:0] valid64;
  lg_halves_t valid32;
  fflags_t [LanesPerLg-1:0] flags64;
  fflags_t [LgHalves-1:0] flags32;
  lg_row_data_t result64;
  lg_row_data_t result32;

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
    assign valid64[l] = in_valid_i && sew64_i;

    sph_lg_fadd #(
        .ExpW(11),
        .ManW(52)
    ) u_fadd64 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(valid64[l]),
        .rm_i      (rm_i),
        .x_i       (x[l*WordW+:WordW]),
        .y_i       (y[l*WordW+:WordW]),
        .sum_o     (result64[l*WordW+:WordW]),
        .flags_o   (flags64[l])
    );

    for (genvar k = 0; k < 2; k++) begin : g_half
      localparam int H = 2 * l + k;

      assign valid32[H] = in_valid_i && !sew64_i;

      sph_lg_fadd #(
          .ExpW(8),
          .ManW(23)
      ) u_fadd32 (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .in_valid_i(valid32[H]),
          .rm_i      (rm_i),
          .x_i       (x[H*HalfW+:HalfW]),
          .y_i       (y[H*HalfW+:HalfW]),
          .sum_o     (result32[H*HalfW+:HalfW]),
          .flags_o   (flags32[H])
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
