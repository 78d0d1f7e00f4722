// Integer to floating-point converter

module sph_lg_fmisc_to_fp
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
  localparam int LzcW = $clog2(Width);
  localparam int MagW = ExpW + ManW;
  localparam int RoundPos = Width - 2 - ManW;
  localparam logic [2:0] RoundNearestEven = 3'd0;
  localparam logic [2:0] RoundToZero = 3'd1;
  localparam logic [2:0] RoundDown = 3'd2;
  localparam logic [2:0] RoundUp = 3'd3;
  localparam logic [2:0] RoundNearestMax = 3'd4;

  typedef struct packed {
    logic [Width-1:0] magnitude;
    logic sign;
    logic [2:0] rm;
  } to_fp_abs_t;

  typedef struct packed {
    logic [ExpW-1:0] exp;
    logic [ManW-1:0] frac;
    logic increment;
    logic inexact;
    logic sign;
  } to_fp_norm_t;

  // Stage valid
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= in_valid_i;
  end

  // Take the magnitude
  logic negative;
  logic [Width-1:0] inverted_plus_one;
  to_fp_abs_t abs_s1;

  assign negative = signed_i && x_i[Width-1];
  assign inverted_plus_one = ~x_i + Width'(1);

  always_comb begin
    abs_s1.sign = negative;
    abs_s1.magnitude = negative ? inverted_plus_one : x_i;
    abs_s1.rm = rm_i;
  end

  to_fp_abs_t abs_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) abs_q <= abs_s1;
  end

  // Count leading zeros
  logic [LzcW-1:0] lead_zeros;

  always_comb begin
    lead_zeros = '0;
    for (int i = 0; i < Width; i++) begin
      if (abs_q.magnitude[i]) lead_zeros = LzcW'(Width - 1 - i);
    end
  end

  // Normalize and find the rounding bits
  logic [Width-1:0] norm_sig;
  logic round_bit;
  logic sticky;
  logic inexact;
  logic increment;
  logic unused_lead;
  logic zero;
  to_fp_norm_t norm_s2;

  assign norm_sig = abs_q.magnitude << lead_zeros;
  assign round_bit = norm_sig[RoundPos];
  assign sticky = |norm_sig[RoundPos-1:0];
  assign inexact = round_bit || sticky;
  assign zero = (abs_q.magnitude == '0);

  // The leading one is implied by the exponent
  assign unused_lead = norm_sig[Width-1];

  always_comb begin
    case (abs_q.rm)
      RoundNearestEven: increment = round_bit && (sticky || norm_sig[RoundPos+1]);
      RoundToZero: increment = 1'b0;
      RoundDown: increment = abs_q.sign && inexact;
      RoundUp: increment = !abs_q.sign && inexact;
      RoundNearestMax: increment = round_bit;
      default: increment = round_bit && (sticky || norm_sig[RoundPos+1]);
    endcase
  end

  always_comb begin
    norm_s2.exp = zero ? '0 : ExpW'(TopExp) - ExpW'(lead_zeros);
    norm_s2.frac = norm_sig[Width-2-:ManW];
    norm_s2.increment = increment;
    norm_s2.inexact = inexact;
    norm_s2.sign = abs_q.sign;
  end

  to_fp_norm_t norm_q;

  always_ff @(posedge clk_i) begin
    if (valid_q) norm_q <= norm_s2;
  end

  // Round, letting a mantissa carry step the exponent
  logic [MagW-1:0] rounded;

  assign rounded = {norm_q.exp, norm_q.frac} + MagW'(norm_q.increment);

  always_comb begin
    flags_o = '0;
    flags_o[0] = norm_q.inexact;
    result_o = {norm_q.sign, rounded};
  end

endmodule
