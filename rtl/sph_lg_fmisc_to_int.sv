// Floating-point to integer converter

module sph_lg_fmisc_to_int
  import sph_pkg::*;
#(
    parameter  int ExpW  = 11,
    parameter  int ManW  = 52,
    localparam int Width = 1 + ExpW + ManW
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  logic                signed_i,
    input  logic    [      2:0] rm_i,
    input  logic    [Width-1:0] x_i,
    output logic    [Width-1:0] result_o,
    output fflags_t             flags_o
);

  localparam int Bias = (1 << (ExpW - 1)) - 1;
  localparam int TopExp = Bias + Width - 1;
  localparam int ShiftW = $clog2(2 * Width);
  localparam logic [2:0] RoundNearestEven = 3'd0;
  localparam logic [2:0] RoundToZero = 3'd1;
  localparam logic [2:0] RoundDown = 3'd2;
  localparam logic [2:0] RoundUp = 3'd3;
  localparam logic [2:0] RoundNearestMax = 3'd4;
  localparam logic [ExpW-1:0] ExpOnes = '1;

  typedef struct packed {
    logic [Width-1:0] flipped;
    logic round_bit;
    logic sticky;
    logic sign;
    logic increment;
    logic nan;
    logic too_large;
    logic signed_int;
  } to_int_shift_t;

  typedef struct packed {
    logic [Width-1:0] sum;
    logic invalid;
    logic inexact;
    logic saturate_low;
    logic signed_int;
  } to_int_round_t;

  // Stage valid
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  // Unpack the operand
  logic x_sign;
  logic [ExpW-1:0] x_exp;
  logic [ManW-1:0] x_frac;
  logic [ExpW-1:0] x_exp_adj;
  logic [Width-1:0] x_sig_top;

  assign x_sign = x_i[Width-1];
  assign x_exp = x_i[ManW+:ExpW];
  assign x_frac = x_i[ManW-1:0];
  assign x_exp_adj = (x_exp == '0) ? ExpW'(1) : x_exp;
  assign x_sig_top = {x_exp != '0, x_frac, {ExpW{1'b0}}};

  // Shift the integer part into the upper word and flip it for a negative operand
  //
  // The shift stops at Width + 1, so an operand below one half keeps every significand bit in the
  // sticky bit. A longer shift would drop them and lose the inexact flag of a subnormal.
  logic [ExpW-1:0] shift_distance;
  logic [ShiftW-1:0] shift_amount;
  logic [2*Width-1:0] shift_wide;
  logic round_bit_s1;
  logic sticky_s1;
  logic inexact_s1;
  logic increment_s1;
  to_int_shift_t shift_s1;

  assign shift_distance = ExpW'(TopExp) - x_exp_adj;
  assign shift_amount = (shift_distance > ExpW'(Width + 1)) ? ShiftW'(Width + 1) :
      ShiftW'(shift_distance);
  assign shift_wide = {x_sig_top, {Width{1'b0}}} >> shift_amount;
  assign round_bit_s1 = shift_wide[Width-1];
  assign sticky_s1 = |shift_wide[Width-2:0];
  assign inexact_s1 = round_bit_s1 || sticky_s1;

  // Decide the rounding here, so the next stage starts its carry chain from a register
  always_comb begin
    case (rm_i)
      RoundNearestEven: increment_s1 = round_bit_s1 && (sticky_s1 || shift_wide[Width]);
      RoundToZero: increment_s1 = 1'b0;
      RoundDown: increment_s1 = x_sign && inexact_s1;
      RoundUp: increment_s1 = !x_sign && inexact_s1;
      RoundNearestMax: increment_s1 = round_bit_s1;
      default: increment_s1 = round_bit_s1 && (sticky_s1 || shift_wide[Width]);
    endcase
  end

  always_comb begin
    shift_s1.flipped = shift_wide[2*Width-1:Width] ^ {Width{x_sign}};
    shift_s1.round_bit = round_bit_s1;
    shift_s1.sticky = sticky_s1;
    shift_s1.sign = x_sign;
    shift_s1.increment = increment_s1;
    shift_s1.nan = (x_exp == ExpOnes) && (x_frac != '0);
    shift_s1.too_large = x_exp > ExpW'(TopExp);
    shift_s1.signed_int = signed_i;
  end

  to_int_shift_t shift_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) shift_q <= shift_s1;
  end

  // Undo the sign flip for the range checks
  logic [Width-1:0] whole;
  logic inexact;
  logic increment;

  assign whole = shift_q.flipped ^ {Width{shift_q.sign}};
  assign inexact = shift_q.round_bit || shift_q.sticky;
  assign increment = shift_q.increment;

  // Check the range before the increment, so the stage holds one carry chain
  logic whole_top;
  logic low_zero;
  logic low_ones;
  logic overflow;

  assign whole_top = whole[Width-1];
  assign low_zero  = (whole[Width-2:0] == '0);
  assign low_ones  = &whole[Width-2:0];

  always_comb begin
    case ({
      shift_q.signed_int, shift_q.sign
    })
      2'b00:   overflow = shift_q.too_large || (whole_top && low_ones && increment);
      2'b01:   overflow = shift_q.too_large || whole_top || !low_zero || increment;
      2'b10:   overflow = shift_q.too_large || whole_top || (low_ones && increment);
      default: overflow = shift_q.too_large || (whole_top && (!low_zero || increment));
    endcase
  end

  // Round and negate with one incrementer
  logic bump;
  logic [Width-1:0] rounded;
  to_int_round_t round_s2;

  assign bump = shift_q.sign ^ increment;

  sph_incr #(
      .Width(Width)
  ) u_round (
      .value_i(shift_q.flipped),
      .carry_i(bump),
      .sum_o  (rounded)
  );

  always_comb begin
    round_s2.sum = rounded;
    round_s2.invalid = shift_q.nan || overflow;
    round_s2.inexact = inexact;
    round_s2.saturate_low = shift_q.sign && !shift_q.nan;
    round_s2.signed_int = shift_q.signed_int;
  end

  to_int_round_t round_q;

  always_ff @(posedge clk_i) begin
    if (valid_q) round_q <= round_s2;
  end

  // Saturate invalid results
  logic [Width-1:0] saturated;

  always_comb begin
    if (round_q.saturate_low) saturated = {round_q.signed_int, {(Width - 1) {1'b0}}};
    else saturated = {!round_q.signed_int, {(Width - 1) {1'b1}}};
  end

  always_comb begin
    flags_o = '0;
    if (round_q.invalid) begin
      result_o   = saturated;
      flags_o[4] = 1'b1;
    end else begin
      result_o   = round_q.sum;
      flags_o[0] = round_q.inexact;
    end
  end

endmodule
