// Pipelined fused multiply-add

module sph_lg_fma
  import sph_pkg::*;
#(
    parameter  int ExpW  = 11,
    parameter  int ManW  = 52,
    localparam int Width = 1 + ExpW + ManW
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  logic    [      2:0] rm_i,
    input  logic                neg_product_i,
    input  logic                neg_addend_i,
    input  logic                mul_only_i,
    input  logic    [Width-1:0] a_i,
    input  logic    [Width-1:0] b_i,
    input  logic    [Width-1:0] c_i,
    output logic    [Width-1:0] result_o,
    output fflags_t             flags_o
);

  localparam int Stages = 6;
  localparam int Prec = ManW + 1;
  localparam int Bias = 2 ** (ExpW - 1) - 1;
  localparam int AbsW = ExpW + ManW;

  // Multiplier slices, sized so that one slice product and its carry chain fit the first stage
  localparam int ChunkW = (Prec > 24) ? 9 : 8;
  localparam int Chunks = (Prec + ChunkW - 1) / ChunkW;
  localparam int SigPadW = Chunks * ChunkW;
  localparam int PartW = 2 * ChunkW;
  localparam int ProdW = 2 * SigPadW;
  localparam int PpRows = 2 * Chunks;

  // Sum window: guard bits, product, gap, addend, carry bit, sign bit
  localparam int Guard = 3;
  localparam int AddendLsb = 2 * Prec + 3 + Guard;
  localparam int SumMagW = 3 * Prec + 4 + Guard;
  localparam int SumW = SumMagW + 1;
  localparam int AlignW = SumMagW + Prec;
  localparam int ShiftMax = AddendLsb + Prec;
  localparam int ShiftW = $clog2(ShiftMax + 1);
  localparam int AddW = 32;
  localparam int AddChunks = (SumW + AddW - 1) / AddW;
  localparam int LzcLevels = $clog2(SumMagW);
  localparam int LzcW = LzcLevels;

  // Exponent arithmetic
  localparam int ExpCalcW = ExpW + 3;
  localparam int ExpFieldW = ExpW + 2;
  localparam int RoundW = ExpFieldW + ManW;

  localparam logic [2:0] RoundToZero = 3'd1;
  localparam logic [2:0] RoundDown = 3'd2;
  localparam logic [2:0] RoundUp = 3'd3;
  localparam logic [2:0] RoundNearestMax = 3'd4;
  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic [Width-1:0] CanonicalNan = {1'b0, ExpOnes, 1'b1, {(ManW - 1) {1'b0}}};

  // Number of rows left after a given count of 3:2 levels
  function automatic int csa_rows(int rows, int levels);
    int count;
    count = rows;
    for (int l = 0; l < levels; l++) count = 2 * (count / 3) + (count % 3);
    return count;
  endfunction

  function automatic int csa_levels(int rows);
    int levels;
    levels = 0;
    while (csa_rows(rows, levels) > 2) levels++;
    return levels;
  endfunction

  localparam int CsaLevels = csa_levels(PpRows);

  typedef struct packed {
    logic sign;
    logic [ExpW-1:0] exp;
    logic [Prec-1:0] sig;
    logic zero;
    logic infinite;
    logic nan;
    logic snan;
  } fma_operand_t;

  typedef struct packed {
    logic [2:0] rm;
    logic special;
    logic [Width-1:0] special_value;
    fflags_t special_flags;
    logic sign;
    logic eff_sub;
    logic [ExpFieldW-1:0] top_exp;
  } fma_ctrl_t;

  typedef logic [Chunks-1:0][Chunks-1:0][PartW-1:0] fma_parts_t;

  // Split a value into sign, adjusted exponent and significand
  function automatic fma_operand_t unpack(logic [Width-1:0] value);
    fma_operand_t operand;
    logic [ExpW-1:0] exp_field;
    logic [ManW-1:0] frac;
    exp_field = value[ManW+:ExpW];
    frac = value[ManW-1:0];
    operand.sign = value[Width-1];
    operand.exp = (exp_field == '0) ? ExpW'(1) : exp_field;
    operand.sig = {exp_field != '0, frac};
    operand.zero = (exp_field == '0) && (frac == '0);
    operand.infinite = (exp_field == ExpOnes) && (frac == '0);
    operand.nan = (exp_field == ExpOnes) && (frac != '0);
    operand.snan = operand.nan && !frac[ManW-1];
    return operand;
  endfunction

  // Stage valids
  logic [Stages-2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-3:0], in_valid_i};
  end

  // Stage 1: classify, exponents, partial products

  fma_operand_t a_s1;
  fma_operand_t b_s1;
  fma_operand_t c_s1;
  logic product_sign_s1;
  logic addend_sign_s1;
  logic eff_sub_s1;

  // Drop the addend of a plain multiply
  assign a_s1 = unpack(a_i);
  assign b_s1 = unpack(b_i);
  assign c_s1 = unpack(mul_only_i ? '0 : c_i);
  assign product_sign_s1 = a_s1.sign ^ b_s1.sign ^ neg_product_i;
  assign addend_sign_s1 = c_s1.sign ^ neg_addend_i;
  assign eff_sub_s1 = product_sign_s1 ^ addend_sign_s1;

  // Resolve NaN, infinite and zero operands
  logic inf_times_zero_s1;
  logic any_nan_s1;
  logic product_inf_s1;
  logic product_zero_s1;
  logic inf_minus_inf_s1;
  logic invalid_s1;
  logic zero_sign_s1;
  fma_ctrl_t ctrl_s1;

  assign inf_times_zero_s1 = (a_s1.infinite && b_s1.zero) || (a_s1.zero && b_s1.infinite);
  assign any_nan_s1 = a_s1.nan || b_s1.nan || c_s1.nan;
  assign product_inf_s1 = (a_s1.infinite || b_s1.infinite) && !a_s1.nan && !b_s1.nan && !inf_times_zero_s1;
  assign product_zero_s1 = a_s1.zero || b_s1.zero;
  assign inf_minus_inf_s1 = product_inf_s1 && c_s1.infinite && eff_sub_s1;
  assign invalid_s1 = a_s1.snan || b_s1.snan || c_s1.snan || inf_times_zero_s1 || inf_minus_inf_s1;

  always_comb begin
    if (mul_only_i || !eff_sub_s1) zero_sign_s1 = product_sign_s1;
    else zero_sign_s1 = (rm_i == RoundDown);
  end

  always_comb begin
    ctrl_s1.rm = rm_i;
    ctrl_s1.special = 1'b1;
    ctrl_s1.special_flags = '0;
    ctrl_s1.special_value = CanonicalNan;
    if (any_nan_s1 || inf_times_zero_s1 || inf_minus_inf_s1) begin
      ctrl_s1.special_flags[4] = invalid_s1;
    end else if (product_inf_s1) begin
      ctrl_s1.special_value = {product_sign_s1, ExpOnes, {ManW{1'b0}}};
    end else if (c_s1.infinite) begin
      ctrl_s1.special_value = {addend_sign_s1, ExpOnes, {ManW{1'b0}}};
    end else if (product_zero_s1 && c_s1.zero) begin
      ctrl_s1.special_value = {zero_sign_s1, {AbsW{1'b0}}};
    end else if (product_zero_s1) begin
      ctrl_s1.special_value = {addend_sign_s1, c_i[AbsW-1:0]};
    end else begin
      ctrl_s1.special = 1'b0;
    end
  end

  // Place the addend against the product
  logic signed [ExpCalcW-1:0] product_exp_s1;
  logic signed [ExpCalcW-1:0] addend_exp_s1;
  logic signed [ExpCalcW-1:0] shift_raw_s1;
  logic [ExpFieldW-1:0] top_exp_s1;
  logic product_sticky_s1;
  logic [ShiftW-1:0] shift_s1;

  assign product_exp_s1 = ExpCalcW'(a_s1.exp) + ExpCalcW'(b_s1.exp);
  assign addend_exp_s1 = ExpCalcW'(c_s1.exp);
  assign shift_raw_s1 = product_exp_s1 - addend_exp_s1 + ExpCalcW'(Prec + 4 - Bias);
  assign product_sticky_s1 = shift_raw_s1 < 0;

  // A product that lies wholly below the addend's round bit is kept only as a sticky bit
  always_comb begin
    if (product_sticky_s1) begin
      shift_s1   = '0;
      top_exp_s1 = ExpFieldW'(addend_exp_s1 + ExpCalcW'(1));
    end else begin
      if (shift_raw_s1 > ExpCalcW'(ShiftMax)) shift_s1 = ShiftW'(ShiftMax);
      else shift_s1 = ShiftW'(shift_raw_s1);
      top_exp_s1 = ExpFieldW'(product_exp_s1 + ExpCalcW'(Prec + 5 - Bias));
    end
  end

  assign ctrl_s1.sign = product_sign_s1;
  assign ctrl_s1.eff_sub = eff_sub_s1;
  assign ctrl_s1.top_exp = top_exp_s1;

  // Multiply slice by slice
  logic [SigPadW-1:0] a_sig_s1;
  logic [SigPadW-1:0] b_sig_s1;
  fma_parts_t parts_s1;

  assign a_sig_s1 = SigPadW'(a_s1.sig);
  assign b_sig_s1 = SigPadW'(b_s1.sig);

  always_comb begin
    for (int i = 0; i < Chunks; i++) begin
      for (int j = 0; j < Chunks; j++) begin
        parts_s1[i][j] = a_sig_s1[i*ChunkW+:ChunkW] * b_sig_s1[j*ChunkW+:ChunkW];
      end
    end
  end

  fma_ctrl_t [Stages-2:0] ctrl_q;
  fma_parts_t parts_q1;
  logic [Prec-1:0] addend_sig_q1;
  logic [ShiftW-1:0] shift_q1;
  logic product_sticky_q1;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      ctrl_q[0] <= ctrl_s1;
      parts_q1 <= parts_s1;
      addend_sig_q1 <= c_s1.sig;
      shift_q1 <= shift_s1;
      product_sticky_q1 <= product_sticky_s1;
    end
  end

  for (genvar s = 1; s < Stages - 1; s++) begin : g_ctrl
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  // Stage 2: compress the product, align the addend

  // Pack slices of one parity of weight into shared rows
  logic [PpRows-1:0][ProdW-1:0] rows_s2;

  always_comb begin
    rows_s2 = '0;
    for (int i = 0; i < Chunks; i++) begin
      for (int j = 0; j < Chunks; j++) begin
        rows_s2[((i+j)&1)*Chunks+i][(i+j)*ChunkW+:PartW] = parts_q1[i][j];
      end
    end
  end

  // Reduce the rows with 3:2 counters
  for (genvar l = 0; l <= CsaLevels; l++) begin : g_csa
    localparam int RowsIn = csa_rows(PpRows, l);
    logic [RowsIn-1:0][ProdW-1:0] level;

    if (l == 0) begin : g_first
      assign level = rows_s2;
    end else begin : g_next
      localparam int RowsPrev = csa_rows(PpRows, l - 1);
      localparam int Groups = RowsPrev / 3;

      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic [ProdW-1:0] x;
        logic [ProdW-1:0] y;
        logic [ProdW-1:0] z;

        assign x = g_csa[l-1].level[3*g];
        assign y = g_csa[l-1].level[3*g+1];
        assign z = g_csa[l-1].level[3*g+2];
        assign level[2*g] = x ^ y ^ z;
        assign level[2*g+1] = {
          ((x[ProdW-2:0] & y[ProdW-2:0]) | (x[ProdW-2:0] & z[ProdW-2:0]) |
                                (y[ProdW-2:0] & z[ProdW-2:0])),
          1'b0
        };
      end

      for (genvar r = 3 * Groups; r < RowsPrev; r++) begin : g_pass
        assign level[2*Groups+r-3*Groups] = g_csa[l-1].level[r];
      end
    end
  end

  logic [ProdW-1:0] product_sum_s2;
  logic [ProdW-1:0] product_carry_s2;

  assign product_sum_s2   = g_csa[CsaLevels].level[0];
  assign product_carry_s2 = g_csa[CsaLevels].level[1];

  // Shift the addend right, collecting the bits that fall out
  logic [AlignW-1:0] align_in_s2;
  logic [AlignW-1:0] align_out_s2;
  logic addend_sticky_s2;
  logic [SumW-1:0] addend_row_s2;
  logic [SumW-1:0] product_row_s2;
  logic [SumW-1:0] carry_row_s2;

  assign align_in_s2 = {1'b0, addend_sig_q1, {(AlignW - 1 - Prec) {1'b0}}};
  assign align_out_s2 = align_in_s2 >> shift_q1;
  assign addend_sticky_s2 = |align_out_s2[Prec-1:0];

  // Invert the addend for subtraction, the missing one is added in stage 4
  assign addend_row_s2 = {1'b0, align_out_s2[AlignW-1:Prec]} ^ {SumW{ctrl_q[0].eff_sub}};
  assign product_row_s2 = product_sticky_q1 ? SumW'(1) : SumW'({product_sum_s2, {Guard{1'b0}}});
  assign carry_row_s2 = product_sticky_q1 ? '0 : SumW'({product_carry_s2, {Guard{1'b0}}});

  // Merge the three rows
  logic [SumW-1:0] sum_s2;
  logic [SumW-1:0] carry_s2;

  assign sum_s2 = product_row_s2 ^ carry_row_s2 ^ addend_row_s2;
  assign carry_s2 = {
    (product_row_s2[SumW-2:0] & carry_row_s2[SumW-2:0]) |
    (product_row_s2[SumW-2:0] & addend_row_s2[SumW-2:0]) |
    (carry_row_s2[SumW-2:0] & addend_row_s2[SumW-2:0]),
    1'b0
  };

  logic [SumW-1:0] sum_q2;
  logic [SumW-1:0] carry_q2;
  logic addend_sticky_q2;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sum_q2 <= sum_s2;
      carry_q2 <= carry_s2;
      addend_sticky_q2 <= addend_sticky_s2;
    end
  end

  // Stage 3: add each slice with carry-in 0 and 1

  logic [SumW-1:0] total0_s3;
  logic [SumW-1:0] total1_s3;
  logic [AddChunks-2:0] cout0_s3;
  logic [AddChunks-2:0] cout1_s3;

  for (genvar k = 0; k < AddChunks; k++) begin : g_add
    localparam int Lo = k * AddW;
    localparam int W = (SumW - Lo < AddW) ? SumW - Lo : AddW;

    if (k < AddChunks - 1) begin : g_mid
      assign {cout0_s3[k], total0_s3[Lo+:W]} = (W + 1)'(sum_q2[Lo+:W]) + (W + 1)'(carry_q2[Lo+:W]);
      assign {cout1_s3[k], total1_s3[Lo+:W]} = (W + 1)'(sum_q2[Lo+:W]) +
          (W + 1)'(carry_q2[Lo+:W]) + (W + 1)'(1);
    end else begin : g_top
      assign total0_s3[Lo+:W] = sum_q2[Lo+:W] + carry_q2[Lo+:W];
      assign total1_s3[Lo+:W] = sum_q2[Lo+:W] + carry_q2[Lo+:W] + W'(1);
    end
  end

  // Resolve the carry into each slice for the sum (carry-in 0) and the sum plus one (carry-in 1)
  logic [AddChunks-1:0] cin_low_s3;
  logic [AddChunks-1:0] cin_high_s3;

  assign cin_low_s3[0]  = 1'b0;
  assign cin_high_s3[0] = 1'b1;

  for (genvar k = 0; k < AddChunks - 1; k++) begin : g_carry
    assign cin_low_s3[k+1]  = cin_low_s3[k] ? cout1_s3[k] : cout0_s3[k];
    assign cin_high_s3[k+1] = cin_high_s3[k] ? cout1_s3[k] : cout0_s3[k];
  end

  logic [SumMagW-1:0] total0_q3;
  logic [SumMagW-1:0] total1_q3;
  logic top0_q3;
  logic top1_q3;
  logic [AddChunks-1:0] cin_low_q3;
  logic [AddChunks-1:0] cin_high_q3;
  logic addend_sticky_q3;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      total0_q3 <= total0_s3[SumMagW-1:0];
      total1_q3 <= total1_s3[SumMagW-1:0];
      top0_q3 <= total0_s3[SumW-1];
      top1_q3 <= total1_s3[SumW-1];
      cin_low_q3 <= cin_low_s3;
      cin_high_q3 <= cin_high_s3;
      addend_sticky_q3 <= addend_sticky_q2;
    end
  end

  // Stage 4: take the magnitude, count leading zeros

  // The sum plus one completes the two's complement of the addend, unless the
  // shifted-out addend bits were nonzero, where the plain sum is the floor.
  // A negative result is the complement of the plain sum.
  logic use_high_s4;
  logic top_low_s4;
  logic top_high_s4;
  logic negative_s4;
  logic [AddChunks-1:0][1:0] pick_s4;
  logic [SumMagW-1:0] mag_s4;
  logic zero_s4;

  assign use_high_s4 = ctrl_q[2].eff_sub && !addend_sticky_q3;
  assign top_low_s4  = cin_low_q3[AddChunks-1] ? top1_q3 : top0_q3;
  assign top_high_s4 = cin_high_q3[AddChunks-1] ? top1_q3 : top0_q3;
  assign negative_s4 = ctrl_q[2].eff_sub && (use_high_s4 ? top_high_s4 : top_low_s4);

  // Pick each slice of the magnitude among total0, total1 and their complements
  for (genvar k = 0; k < AddChunks; k++) begin : g_pick
    logic take_total1;

    assign take_total1 = (use_high_s4 && !negative_s4) ? cin_high_q3[k] : cin_low_q3[k];
    assign pick_s4[k]  = {negative_s4, take_total1};
  end

  // Count leading zeros slice by slice
  // Each slice of the magnitude is one of four values, all known from the stage 3 flops.
  // Counting all four beside the sign and the pick leaves only a priority merge behind them.
  logic [AddChunks-1:0] slice_nonzero_s4;
  logic [AddChunks-1:0][LzcW-1:0] slice_count_s4;

  for (genvar k = 0; k < AddChunks; k++) begin : g_lzc
    localparam int Lo = k * AddW;
    localparam int MagW = (SumMagW - Lo < AddW) ? SumMagW - Lo : AddW;
    localparam int Above = SumMagW - Lo - MagW;
    localparam int SliceLzcW = $clog2(MagW + 1);

    logic [3:0][MagW-1:0] variant;
    logic [3:0] variant_nonzero;
    logic [3:0][LzcW-1:0] variant_count;

    assign variant[0] = total0_q3[Lo+:MagW];
    assign variant[1] = total1_q3[Lo+:MagW];
    assign variant[2] = ~total0_q3[Lo+:MagW];
    assign variant[3] = ~total1_q3[Lo+:MagW];

    for (genvar v = 0; v < 4; v++) begin : g_variant
      logic [SliceLzcW-1:0] zeros;

      sph_lzc #(
          .Width(MagW)
      ) u_lzc (
          .bits_i (variant[v]),
          .count_o(zeros)
      );

      assign variant_nonzero[v] = |variant[v];
      assign variant_count[v]   = LzcW'(Above) + LzcW'(zeros);
    end

    assign mag_s4[Lo+:MagW] = variant[pick_s4[k]];
    assign slice_nonzero_s4[k] = variant_nonzero[pick_s4[k]];
    assign slice_count_s4[k] = variant_count[pick_s4[k]];
  end

  // Take the count of the highest slice that holds a one
  logic [LzcW-1:0] lead_zeros_s4;

  always_comb begin
    lead_zeros_s4 = slice_count_s4[0];
    for (int k = 1; k < AddChunks; k++) begin
      if (slice_nonzero_s4[k]) lead_zeros_s4 = slice_count_s4[k];
    end
  end

  assign zero_s4 = (slice_nonzero_s4 == '0) && !addend_sticky_q3;

  logic [SumMagW-1:0] mag_q4;
  logic [LzcW-1:0] lead_zeros_q4;
  logic sign_q4;
  logic zero_q4;
  logic sticky_q4;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      mag_q4 <= mag_s4;
      lead_zeros_q4 <= lead_zeros_s4;
      sign_q4 <= ctrl_q[2].sign ^ negative_s4;
      zero_q4 <= zero_s4;
      sticky_q4 <= addend_sticky_q3;
    end
  end

  // Stage 5: normalize, stopping at the subnormal exponent

  logic [ExpFieldW-1:0] shift_limit_s5;
  logic [LzcW-1:0] norm_shift_s5;
  logic [SumMagW-1:0] norm_s5;
  logic [ExpFieldW-1:0] exp_field_s5;

  assign shift_limit_s5 = ctrl_q[3].top_exp - ExpFieldW'(1);
  assign norm_shift_s5 = (ExpFieldW'(lead_zeros_q4) > shift_limit_s5) ?
      shift_limit_s5[LzcW-1:0] : lead_zeros_q4;
  assign norm_s5 = mag_q4 << norm_shift_s5;
  assign exp_field_s5 = norm_s5[SumMagW-1] ? ctrl_q[3].top_exp - ExpFieldW'(norm_shift_s5) : '0;

  logic [ExpFieldW-1:0] exp_field_q5;
  logic [ManW-1:0] frac_q5;
  logic round_bit_q5;
  logic half_bit_q5;
  logic sticky_q5;
  logic sign_q5;
  logic zero_q5;

  // Keep a second round bit for tininess after rounding
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      exp_field_q5 <= exp_field_s5;
      frac_q5 <= norm_s5[SumMagW-2-:ManW];
      round_bit_q5 <= norm_s5[SumMagW-1-Prec];
      half_bit_q5 <= norm_s5[SumMagW-2-Prec];
      sticky_q5 <= (|norm_s5[SumMagW-3-Prec:0]) || sticky_q4;
      sign_q5 <= sign_q4;
      zero_q5 <= zero_q4;
    end
  end

  // Stage 6: round, detect overflow and underflow

  logic sticky_s6;
  logic inexact_s6;
  logic round_up_s6;
  logic wide_round_up_s6;
  logic [RoundW-1:0] rounded_s6;
  logic overflow_s6;
  logic tiny_s6;
  logic [Width-1:0] max_finite_s6;
  logic [Width-1:0] infinity_s6;
  logic [Width-1:0] overflow_value_s6;

  assign sticky_s6  = half_bit_q5 || sticky_q5;
  assign inexact_s6 = round_bit_q5 || sticky_s6;

  always_comb begin
    case (ctrl_q[4].rm)
      RoundToZero: round_up_s6 = 1'b0;
      RoundDown: round_up_s6 = sign_q5 && inexact_s6;
      RoundUp: round_up_s6 = !sign_q5 && inexact_s6;
      RoundNearestMax: round_up_s6 = round_bit_q5;
      // Nearest even, also for the reserved encodings
      default: round_up_s6 = round_bit_q5 && (sticky_s6 || frac_q5[0]);
    endcase
  end

  // Round one bit lower, as an unbounded exponent would below the normal range
  always_comb begin
    case (ctrl_q[4].rm)
      RoundToZero: wide_round_up_s6 = 1'b0;
      RoundDown: wide_round_up_s6 = sign_q5 && (half_bit_q5 || sticky_q5);
      RoundUp: wide_round_up_s6 = !sign_q5 && (half_bit_q5 || sticky_q5);
      RoundNearestMax: wide_round_up_s6 = half_bit_q5;
      // Nearest even, also for the reserved encodings
      default: wide_round_up_s6 = half_bit_q5 && (sticky_q5 || round_bit_q5);
    endcase
  end

  sph_incr #(
      .Width(RoundW)
  ) u_round (
      .value_i({exp_field_q5, frac_q5}),
      .carry_i(round_up_s6),
      .sum_o  (rounded_s6)
  );

  assign overflow_s6 = rounded_s6[RoundW-1-:ExpFieldW] >= ExpFieldW'(ExpOnes);
  assign tiny_s6 = (exp_field_q5 == '0) && !((&frac_q5) && round_bit_q5 && wide_round_up_s6);
  assign max_finite_s6 = {sign_q5, ExpOnes - ExpW'(1), {ManW{1'b1}}};
  assign infinity_s6 = {sign_q5, ExpOnes, {ManW{1'b0}}};

  always_comb begin
    case (ctrl_q[4].rm)
      RoundToZero: overflow_value_s6 = max_finite_s6;
      RoundDown: overflow_value_s6 = sign_q5 ? infinity_s6 : max_finite_s6;
      RoundUp: overflow_value_s6 = sign_q5 ? max_finite_s6 : infinity_s6;
      default: overflow_value_s6 = infinity_s6;
    endcase
  end

  // Select the result and flags
  logic [Width-1:0] result_s6;
  fflags_t flags_s6;

  always_comb begin
    flags_s6 = '0;
    if (ctrl_q[4].special) begin
      result_s6 = ctrl_q[4].special_value;
      flags_s6  = ctrl_q[4].special_flags;
    end else if (zero_q5) begin
      result_s6 = {ctrl_q[4].rm == RoundDown, {AbsW{1'b0}}};
    end else if (overflow_s6) begin
      result_s6   = overflow_value_s6;
      flags_s6[2] = 1'b1;
      flags_s6[0] = 1'b1;
    end else begin
      result_s6   = {sign_q5, rounded_s6[AbsW-1:0]};
      flags_s6[1] = tiny_s6 && inexact_s6;
      flags_s6[0] = inexact_s6;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      result_o <= result_s6;
      flags_o  <= flags_s6;
    end
  end

endmodule
