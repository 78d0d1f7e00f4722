// Lane group FP misc pipe

module sph_lg_fmisc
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
  localparam int Stages = 2;

  typedef struct packed {
    logic sew64;
    lg_halves_t active;
  } fmisc_ctrl_t;

  // Carry width and mask to the last stage
  logic valid_q;
  fmisc_ctrl_t [Stages-1:0] ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) ctrl_q[0] <= '{sew64: sew64_i, active: active_i};
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) ctrl_q[1] <= ctrl_q[0];
  end

  // Element datapaths, one FP64 and two FP32 per lane
  logic [LanesPerLg-1:0] valid64;
  lg_halves_t valid32;
  fflags_t [LanesPerLg-1:0] flags64;
  fflags_t [LgHalves-1:0] flags32;
  lg_row_data_t result64;
  lg_row_data_t result32;

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
    assign valid64[l] = in_valid_i && sew64_i;

    sph_lg_fmisc_elem #(
        .ExpW(11),
        .ManW(52)
    ) u_elem64 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(valid64[l]),
        .op_i      (op_i),
        .rm_i      (rm_i),
        .op1_i     (op1_i[l*WordW+:WordW]),
        .vs2_i     (vs2_i[l*WordW+:WordW]),
        .result_o  (result64[l*WordW+:WordW]),
        .flags_o   (flags64[l])
    );

    for (genvar k = 0; k < 2; k++) begin : g_half
      localparam int H = 2 * l + k;

      assign valid32[H] = in_valid_i && !sew64_i;

      sph_lg_fmisc_elem #(
          .ExpW(8),
          .ManW(23)
      ) u_elem32 (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .in_valid_i(valid32[H]),
          .op_i      (op_i),
          .rm_i      (rm_i),
          .op1_i     (op1_i[H*HalfW+:HalfW]),
          .vs2_i     (vs2_i[H*HalfW+:HalfW]),
          .result_o  (result32[H*HalfW+:HalfW]),
          .flags_o   (flags32[H])
      );
    end
  end

  // Select results and gather flags of active elements
  fmisc_ctrl_t ctrl_last;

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
