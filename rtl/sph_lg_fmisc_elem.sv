// FP misc element datapath

module sph_lg_fmisc_elem
  import sph_pkg::*;
#(
    parameter  int ExpW  = 11,
    parameter  int ManW  = 52,
    localparam int Width = 1 + ExpW + ManW
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  op_e                 op_i,
    input  logic    [      2:0] rm_i,
    input  logic    [Width-1:0] op1_i,
    input  logic    [Width-1:0] vs2_i,
    output logic    [Width-1:0] result_o,
    output fflags_t             flags_o
);

  localparam int ClassW = 10;
  localparam int MagW = ExpW + ManW;
  localparam logic [2:0] RoundToZero = 3'd1;
  localparam logic [ExpW-1:0] ExpOnes = '1;
  localparam logic [Width-1:0] CanonicalNan = {1'b0, ExpOnes, 1'b1, {(ManW - 1) {1'b0}}};

  typedef enum logic [1:0] {
    PathDirect,
    PathToInt,
    PathToFp
  } fmisc_path_e;

  typedef struct packed {
    logic [Width-1:0] value;
    logic invalid;
  } fmisc_direct_t;

  // Steer the operation to its path
  fmisc_path_e path_s1;
  logic to_int_valid;
  logic to_int_signed;
  logic [2:0] to_int_rm;
  logic to_fp_valid;
  logic to_fp_signed;
  logic direct_valid;

  always_comb begin
    case (op_i)
      OpFcvtXuF, OpFcvtXF, OpFcvtRtzXuF, OpFcvtRtzXF: path_s1 = PathToInt;
      OpFcvtFXu, OpFcvtFX: path_s1 = PathToFp;
      default: path_s1 = PathDirect;
    endcase
  end

  assign to_int_valid = in_valid_i && (path_s1 == PathToInt);
  assign to_fp_valid = in_valid_i && (path_s1 == PathToFp);
  assign direct_valid = in_valid_i && (path_s1 == PathDirect);
  assign to_int_signed = (op_i == OpFcvtXF) || (op_i == OpFcvtRtzXF);
  assign to_int_rm = ((op_i == OpFcvtRtzXuF) || (op_i == OpFcvtRtzXF)) ? RoundToZero : rm_i;
  assign to_fp_signed = (op_i == OpFcvtFX);

  // Stage valids and path select
  logic valid_q;
  logic direct_valid_q;
  fmisc_path_e [1:0] path_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      direct_valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
      direct_valid_q <= direct_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) path_q[0] <= path_s1;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) path_q[1] <= path_q[0];
  end

  // Classify both operands
  logic a_sign;
  logic b_sign;
  logic [ExpW-1:0] a_exp;
  logic [ExpW-1:0] b_exp;
  logic [ManW-1:0] a_frac;
  logic [ManW-1:0] b_frac;
  logic a_nan;
  logic b_nan;
  logic a_snan;
  logic b_snan;

  assign a_sign = vs2_i[Width-1];
  assign b_sign = op1_i[Width-1];
  assign a_exp  = vs2_i[ManW+:ExpW];
  assign b_exp  = op1_i[ManW+:ExpW];
  assign a_frac = vs2_i[ManW-1:0];
  assign b_frac = op1_i[ManW-1:0];
  assign a_nan  = (a_exp == ExpOnes) && (a_frac != '0);
  assign b_nan  = (b_exp == ExpOnes) && (b_frac != '0);
  assign a_snan = a_nan && !a_frac[ManW-1];
  assign b_snan = b_nan && !b_frac[ManW-1];

  // Order the operands, with -0 below +0
  logic a_mag_less;
  logic a_mag_greater;
  logic a_less;
  logic [Width-1:0] min_value;
  logic [Width-1:0] max_value;
  logic [Width-1:0] pick_min;
  logic [Width-1:0] pick_max;

  assign a_mag_less = vs2_i[MagW-1:0] < op1_i[MagW-1:0];
  assign a_mag_greater = vs2_i[MagW-1:0] > op1_i[MagW-1:0];

  always_comb begin
    if (a_sign != b_sign) a_less = a_sign;
    else if (a_sign) a_less = a_mag_greater;
    else a_less = a_mag_less;
  end

  assign pick_min = a_less ? vs2_i : op1_i;
  assign pick_max = a_less ? op1_i : vs2_i;

  // Let a single NaN give the other operand
  always_comb begin
    if (a_nan && b_nan) begin
      min_value = CanonicalNan;
      max_value = CanonicalNan;
    end else if (a_nan) begin
      min_value = op1_i;
      max_value = op1_i;
    end else if (b_nan) begin
      min_value = vs2_i;
      max_value = vs2_i;
    end else begin
      min_value = pick_min;
      max_value = pick_max;
    end
  end

  // Compare vs2 with op1, where +0 equals -0 and a NaN is unordered
  logic both_zero;
  logic unordered;
  logic cmp_equal;
  logic cmp_less;
  logic cmp_signaling;

  assign both_zero = (vs2_i[MagW-1:0] == '0) && (op1_i[MagW-1:0] == '0);
  assign unordered = a_nan || b_nan;
  assign cmp_equal = !unordered && ((vs2_i == op1_i) || both_zero);
  assign cmp_less = !unordered && a_less && !cmp_equal;
  assign cmp_signaling = (op_i == OpMflt) || (op_i == OpMfle) || (op_i == OpMfgt) ||
      (op_i == OpMfge);

  // Build the class mask of vs2
  logic a_inf;
  logic a_zero;
  logic a_subnormal;
  logic a_normal;
  logic [ClassW-1:0] class_mask;

  assign a_inf = (a_exp == ExpOnes) && (a_frac == '0);
  assign a_zero = (a_exp == '0) && (a_frac == '0);
  assign a_subnormal = (a_exp == '0) && (a_frac != '0);
  assign a_normal = (a_exp != '0) && (a_exp != ExpOnes);

  always_comb begin
    class_mask = '0;
    class_mask[0] = a_sign && a_inf;
    class_mask[1] = a_sign && a_normal;
    class_mask[2] = a_sign && a_subnormal;
    class_mask[3] = a_sign && a_zero;
    class_mask[4] = !a_sign && a_zero;
    class_mask[5] = !a_sign && a_subnormal;
    class_mask[6] = !a_sign && a_normal;
    class_mask[7] = !a_sign && a_inf;
    class_mask[8] = a_snan;
    class_mask[9] = a_nan && !a_snan;
  end

  // Select the direct result
  fmisc_direct_t direct_s1;

  always_comb begin
    direct_s1.invalid = 1'b0;
    case (op_i)
      OpFmin: begin
        direct_s1.value   = min_value;
        direct_s1.invalid = a_snan || b_snan;
      end
      OpFmax: begin
        direct_s1.value   = max_value;
        direct_s1.invalid = a_snan || b_snan;
      end
      OpFsgnj:  direct_s1.value = {b_sign, vs2_i[MagW-1:0]};
      OpFsgnjn: direct_s1.value = {!b_sign, vs2_i[MagW-1:0]};
      OpFsgnjx: direct_s1.value = {a_sign ^ b_sign, vs2_i[MagW-1:0]};
      OpFclass: direct_s1.value = Width'(class_mask);
      OpMfeq, OpMfne, OpMflt, OpMfle, OpMfgt, OpMfge: begin
        case (op_i)
          OpMfeq:  direct_s1.value = Width'(cmp_equal);
          OpMfne:  direct_s1.value = Width'(!cmp_equal);
          OpMflt:  direct_s1.value = Width'(cmp_less);
          OpMfle:  direct_s1.value = Width'(cmp_less || cmp_equal);
          OpMfgt:  direct_s1.value = Width'(!unordered && !cmp_less && !cmp_equal);
          default: direct_s1.value = Width'(!unordered && !cmp_less);
        endcase
        direct_s1.invalid = cmp_signaling ? unordered : (a_snan || b_snan);
      end
      default:  direct_s1.value = vs2_i;
    endcase
  end

  fmisc_direct_t [1:0] direct_q;

  always_ff @(posedge clk_i) begin
    if (direct_valid) direct_q[0] <= direct_s1;
  end

  always_ff @(posedge clk_i) begin
    if (direct_valid_q) direct_q[1] <= direct_q[0];
  end

  // Converters
  logic [Width-1:0] to_int_result;
  logic [Width-1:0] to_fp_result;
  fflags_t to_int_flags;
  fflags_t to_fp_flags;

  sph_lg_fmisc_to_int #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_to_int (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(to_int_valid),
      .signed_i  (to_int_signed),
      .rm_i      (to_int_rm),
      .x_i       (vs2_i),
      .result_o  (to_int_result),
      .flags_o   (to_int_flags)
  );

  sph_lg_fmisc_to_fp #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_to_fp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(to_fp_valid),
      .signed_i  (to_fp_signed),
      .rm_i      (rm_i),
      .x_i       (vs2_i),
      .result_o  (to_fp_result),
      .flags_o   (to_fp_flags)
  );

  // Select the path result
  always_comb begin
    case (path_q[1])
      PathToInt: begin
        result_o = to_int_result;
        flags_o  = to_int_flags;
      end
      PathToFp: begin
        result_o = to_fp_result;
        flags_o  = to_fp_flags;
      end
      default: begin
        result_o = direct_q[1].value;
        flags_o  = {direct_q[1].invalid, 4'b0000};
      end
    endcase
  end

endmodule
