// Pipelined floating-point adder

module sph_lg_fadd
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
    input  logic    [Width-1:0] x_i,
    input  logic    [Width-1:0] y_i,
    output logic    [Width-1:0] sum_o,
    output fflags_t             flags_o
);

  localparam int Prec = ManW + 1;
  localparam int SigW = Prec + 3;
  localparam int SumW = SigW + 1;
  localparam int MagW = ExpW + ManW;
  localparam int ShiftW = $clog2(SigW + 1);
  localparam int LzcW = $clog2(SigW + 1);
  localparam int Stages = 5;
  localparam logic [2:0] RoundNearestEven = 3'd0;
  localparam logic [2:0] RoundToZero = 3'd1;
  localparam logic [2:0] RoundDown = 3'd2;
  localparam logic [2:0] RoundUp = 3'd3;
  localparam logic [2:0] RoundNearestMax = 3'd4;
  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic [Width-1:0] CanonicalNan = {1'b0, ExpOnes, 1'b1, {(ManW - 1) {1'b0}}};

  typedef struct packed {
    logic [2:0] rm;
    logic nan;
    logic invalid;
    logic infinite;
    logic infinite_sign;
    logic zero_sign;
    logic sign;
  } fadd_ctrl_t;

  typedef struct packed {
    logic [ExpW-1:0] big_exp;
    logic [Prec-1:0] big_sig;
    logic [Prec-1:0] small_sig;
    logic [ExpW-1:0] exp_diff;
    logic eff_sub;
  } fadd_align_t;

  typedef struct packed {
    logic [ExpW-1:0] big_exp;
    logic [SigW-1:0] big_ext;
    logic [SigW-1:0] small_ext;
    logic eff_sub;
  } fadd_addend_t;

  typedef struct packed {
    logic [ExpW-1:0] big_exp;
    logic [SumW-1:0] total;
  } fadd_sum_t;

  typedef struct packed {
    logic [ExpW:0] exp_field;
    logic [SumW-1:0] total;
    logic carry;
    logic [LzcW-1:0] shift;
    logic zero;
  } fadd_norm_t;

  typedef struct packed {
    logic [ExpW:0] exp_field;
    logic [ManW-1:0] frac;
    logic round_bit;
    logic sticky;
    logic zero;
  } fadd_round_t;

  logic [Stages-2:0] valid_q;
  fadd_ctrl_t [Stages-1:0] ctrl_q;
  fadd_ctrl_t ctrl_s1;

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Stages-3:0], in_valid_i};
  end

  // Classify operands
  logic x_sign;
  logic y_sign;
  logic [ExpW-1:0] x_exp;
  logic [ExpW-1:0] y_exp;
  logic [ManW-1:0] x_frac;
  logic [ManW-1:0] y_frac;
  logic x_nan;
  logic y_nan;
  logic x_snan;
  logic y_snan;
  logic x_inf;
  logic y_inf;

  assign x_sign = x_i[Width-1];
  assign y_sign = y_i[Width-1];
  assign x_exp  = x_i[ManW+:ExpW];
  assign y_exp  = y_i[ManW+:ExpW];
  assign x_frac = x_i[ManW-1:0];
  assign y_frac = y_i[ManW-1:0];
  assign x_nan  = (x_exp == ExpOnes) && (x_frac != '0);
  assign y_nan  = (y_exp == ExpOnes) && (y_frac != '0);
  assign x_snan = x_nan && !x_frac[ManW-1];
  assign y_snan = y_nan && !y_frac[ManW-1];
  assign x_inf  = (x_exp == ExpOnes) && (x_frac == '0);
  assign y_inf  = (y_exp == ExpOnes) && (y_frac == '0);

  // Order by magnitude
  logic x_big;
  logic [ExpW-1:0] x_exp_adj;
  logic [ExpW-1:0] y_exp_adj;
  logic [ExpW-1:0] x_minus_y;
  logic [ExpW-1:0] y_minus_x;
  logic [Prec-1:0] x_sig;
  logic [Prec-1:0] y_sig;
  fadd_align_t align_s1;

  assign x_big = x_i[MagW-1:0] >= y_i[MagW-1:0];
  assign x_exp_adj = (x_exp == '0) ? ExpW'(1) : x_exp;
  assign y_exp_adj = (y_exp == '0) ? ExpW'(1) : y_exp;
  assign x_minus_y = x_exp_adj - y_exp_adj;
  assign y_minus_x = y_exp_adj - x_exp_adj;
  assign x_sig = {x_exp != '0, x_frac};
  assign y_sig = {y_exp != '0, y_frac};

  always_comb begin
    align_s1.eff_sub = x_sign ^ y_sign;
    if (x_big) begin
      align_s1.big_exp   = x_exp_adj;
      align_s1.big_sig   = x_sig;
      align_s1.small_sig = y_sig;
      align_s1.exp_diff  = x_minus_y;
    end else begin
      align_s1.big_exp   = y_exp_adj;
      align_s1.big_sig   = y_sig;
      align_s1.small_sig = x_sig;
      align_s1.exp_diff  = y_minus_x;
    end
  end

  // Resolve special operands
  always_comb begin
    ctrl_s1.rm = rm_i;
    ctrl_s1.nan = x_nan || y_nan || (x_inf && y_inf && (x_sign != y_sign));
    ctrl_s1.invalid = x_snan || y_snan || (x_inf && y_inf && (x_sign != y_sign));
    ctrl_s1.infinite = x_inf || y_inf;
    ctrl_s1.infinite_sign = x_inf ? x_sign : y_sign;
    ctrl_s1.zero_sign = (x_sign == y_sign) ? x_sign : (rm_i == RoundDown);
    ctrl_s1.sign = x_big ? x_sign : y_sign;
  end

  // Carry control along
  always_ff @(posedge clk_i) begin
    if (in_valid_i) ctrl_q[0] <= ctrl_s1;
  end

  for (genvar s = 1; s < Stages; s++) begin : g_ctrl
    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  fadd_align_t align_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) align_q <= align_s1;
  end

  // Align the smaller significand
  logic [ShiftW-1:0] align_shift;
  logic [2*SigW-1:0] align_wide;
  logic [SigW-1:0] small_shifted;
  logic align_sticky;
  fadd_addend_t addend_s2;

  assign align_shift = (align_q.exp_diff > ExpW'(SigW)) ? ShiftW'(SigW) : ShiftW'(align_q.exp_diff);
  assign align_wide = {align_q.small_sig, 3'b000, {SigW{1'b0}}} >> align_shift;
  assign small_shifted = align_wide[2*SigW-1:SigW];
  assign align_sticky = |align_wide[SigW-1:0];

  always_comb begin
    addend_s2.big_exp   = align_q.big_exp;
    addend_s2.big_ext   = {align_q.big_sig, 3'b000};
    addend_s2.small_ext = {small_shifted[SigW-1:1], small_shifted[0] | align_sticky};
    addend_s2.eff_sub   = align_q.eff_sub;
  end

  fadd_addend_t addend_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) addend_q <= addend_s2;
  end

  // Add or subtract significands
  fadd_sum_t sum_s3;

  always_comb begin
    sum_s3.big_exp = addend_q.big_exp;
    if (addend_q.eff_sub) sum_s3.total = {1'b0, addend_q.big_ext} - {1'b0, addend_q.small_ext};
    else sum_s3.total = {1'b0, addend_q.big_ext} + {1'b0, addend_q.small_ext};
  end

  fadd_sum_t sum_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) sum_q <= sum_s3;
  end

  // Count leading zeros and limit the shift at the subnormal boundary
  logic [LzcW-1:0] lead_zeros;
  logic [ExpW:0] big_exp_wide;
  logic subnormal;
  fadd_norm_t norm_s4;

  always_comb begin
    lead_zeros = LzcW'(SigW);
    for (int i = 0; i < SigW; i++) begin
      if (sum_q.total[i]) lead_zeros = LzcW'(SigW - 1 - i);
    end
  end

  assign big_exp_wide = {1'b0, sum_q.big_exp};
  assign subnormal = (ExpW + 1)'(lead_zeros) >= big_exp_wide;

  always_comb begin
    norm_s4.total = sum_q.total;
    norm_s4.carry = sum_q.total[SumW-1];
    norm_s4.zero  = (sum_q.total == '0);
    if (sum_q.total[SumW-1]) begin
      norm_s4.shift = '0;
      norm_s4.exp_field = big_exp_wide + (ExpW + 1)'(1);
    end else if (subnormal) begin
      norm_s4.shift = LzcW'(big_exp_wide - (ExpW + 1)'(1));
      norm_s4.exp_field = '0;
    end else begin
      norm_s4.shift = lead_zeros;
      norm_s4.exp_field = big_exp_wide - (ExpW + 1)'(lead_zeros);
    end
  end

  fadd_norm_t norm_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) norm_q <= norm_s4;
  end

  // Normalize
  logic [SigW-1:0] norm_sig;
  logic norm_lost;
  logic unused_lead;
  fadd_round_t round_s5;

  always_comb begin
    if (norm_q.carry) begin
      norm_sig  = norm_q.total[SumW-1:1];
      norm_lost = norm_q.total[0];
    end else begin
      norm_sig  = norm_q.total[SigW-1:0] << norm_q.shift;
      norm_lost = 1'b0;
    end
  end

  // The leading bit is implied by the exponent field
  assign unused_lead = norm_sig[SigW-1];

  always_comb begin
    round_s5.exp_field = norm_q.exp_field;
    round_s5.frac = norm_sig[SigW-2:3];
    round_s5.round_bit = norm_sig[2];
    round_s5.sticky = norm_sig[1] || norm_sig[0] || norm_lost;
    round_s5.zero = norm_q.zero;
  end

  fadd_round_t round_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) round_q <= round_s5;
  end

  // Round
  fadd_ctrl_t ctrl_s6;
  logic inexact;
  logic round_up;
  logic [MagW-1:0] rounded;
  logic overflow;
  logic tiny;
  logic [Width-1:0] overflow_value;
  logic [Width-1:0] max_finite;
  logic [Width-1:0] infinity;

  assign ctrl_s6 = ctrl_q[Stages-1];
  assign inexact = round_q.round_bit || round_q.sticky;

  always_comb begin
    case (ctrl_s6.rm)
      RoundNearestEven: round_up = round_q.round_bit && (round_q.sticky || round_q.frac[0]);
      RoundToZero: round_up = 1'b0;
      RoundDown: round_up = ctrl_s6.sign && inexact;
      RoundUp: round_up = !ctrl_s6.sign && inexact;
      RoundNearestMax: round_up = round_q.round_bit;
      default: round_up = round_q.round_bit && (round_q.sticky || round_q.frac[0]);
    endcase
  end

  assign rounded = {round_q.exp_field[ExpW-1:0], round_q.frac} + MagW'(round_up);
  assign overflow = (round_q.exp_field >= {1'b0, ExpOnes}) || (rounded[MagW-1-:ExpW] == ExpOnes);
  assign tiny = (rounded[MagW-1-:ExpW] == '0);
  assign max_finite = {ctrl_s6.sign, ExpOnes - ExpW'(1), {ManW{1'b1}}};
  assign infinity = {ctrl_s6.sign, ExpOnes, {ManW{1'b0}}};

  always_comb begin
    case (ctrl_s6.rm)
      RoundToZero: overflow_value = max_finite;
      RoundDown: overflow_value = ctrl_s6.sign ? infinity : max_finite;
      RoundUp: overflow_value = ctrl_s6.sign ? max_finite : infinity;
      default: overflow_value = infinity;
    endcase
  end

  // Select the result and flags
  always_comb begin
    flags_o = '0;
    if (ctrl_s6.nan) begin
      sum_o = CanonicalNan;
      flags_o[4] = ctrl_s6.invalid;
    end else if (ctrl_s6.infinite) begin
      sum_o = {ctrl_s6.infinite_sign, ExpOnes, {ManW{1'b0}}};
    end else if (round_q.zero) begin
      sum_o = {ctrl_s6.zero_sign, {MagW{1'b0}}};
    end else if (overflow) begin
      sum_o = overflow_value;
      flags_o[2] = 1'b1;
      flags_o[0] = 1'b1;
    end else begin
      sum_o = {ctrl_s6.sign, rounded};
      flags_o[1] = tiny && inexact;
      flags_o[0] = inexact;
    end
  end

endmodule
