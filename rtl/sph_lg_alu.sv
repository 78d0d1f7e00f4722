// Lane group integer ALU

module sph_lg_alu
  import sph_pkg::*;
(
    input  op_e                op_i,
    input  logic               sew64_i,
    input  lg_id_t             lg_id_i,
    input  row_t               row_i,
    input  logic         [2:0] uop_idx_i,
    input  lg_row_data_t       op1_i,
    input  lg_row_data_t       vs2_i,
    input  lg_row_data_t       vs3_i,
    input  xlen_t              scalar_i,
    output lg_row_data_t       result_o
);

  localparam int HalfW = 32;
  localparam int LaneW = (LanesPerLg > 1) ? $clog2(LanesPerLg) : 1;
  localparam int Shamt64W = $clog2(WordW);
  localparam int Shamt32W = $clog2(HalfW);

  logic signed_compare;
  logic take_vs2_when_ge;
  vl_t  mask_vstart;
  vl_t  mask_vl;

  assign signed_compare = (op_i == OpMin) || (op_i == OpMax) || (op_i == OpMslt) ||
      (op_i == OpMsle) || (op_i == OpMsgt);
  assign take_vs2_when_ge = (op_i == OpMaxu) || (op_i == OpMax);

  // Mask-register logic carries its bit body in the scalar
  assign mask_vl = scalar_i[VlW-1:0];
  assign mask_vstart = scalar_i[2*VlW-1:VlW];

  logic unused_scalar;

  assign unused_scalar = ^scalar_i[XlenW-1:2*VlW];

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
    logic [WordW-1:0] op1;
    logic [WordW-1:0] vs2;
    logic [WordW-1:0] vs3;
    logic [1:0] equal;
    logic [1:0] compare;
    logic [WordW-1:0] compare_word;
    logic [WordW-1:0] mask_logic;
    logic [WordW-1:0] mask_body;
    logic [WordW-1:0] mask_word;
    logic [WordW-1:0] sign_flip;
    logic [WordW-1:0] lhs;
    logic [WordW-1:0] rhs;
    logic [HalfW:0] low_sum;
    logic [HalfW:0] high_sum;
    logic carry_in;
    logic high_carry_in;
    logic [WordW-1:0] sum;
    logic [1:0] vs2_ge;
    logic [WordW-1:0] min_max;
    logic [WordW-1:0] shift64;
    logic [WordW-1:0] shift32;
    logic [WordW-1:0] index;
    logic [LaneW-1:0] lane;

    assign op1  = op1_i[l*WordW+:WordW];
    assign vs2  = vs2_i[l*WordW+:WordW];
    assign vs3  = vs3_i[l*WordW+:WordW];
    assign lane = LaneW'(l);

    // Bias signed compares so that an unsigned carry orders them
    always_comb begin
      sign_flip = '0;
      if (signed_compare) begin
        sign_flip[WordW-1] = 1'b1;
        sign_flip[HalfW-1] = !sew64_i;
      end
    end

    // Form the adder inputs, subtracting by inverting the right operand
    always_comb begin
      lhs = vs2;
      rhs = op1;
      carry_in = 1'b0;
      case (op_i)
        OpSub: begin
          rhs = ~op1;
          carry_in = 1'b1;
        end
        OpRsub: begin
          lhs = op1;
          rhs = ~vs2;
          carry_in = 1'b1;
        end
        OpMinu, OpMin, OpMaxu, OpMax, OpMsltu, OpMslt, OpMsleu, OpMsle, OpMsgtu, OpMsgt: begin
          lhs = vs2 ^ sign_flip;
          rhs = ~(op1 ^ sign_flip);
          carry_in = 1'b1;
        end
        default: ;
      endcase
    end

    // Split the carry chain at SEW 32
    assign low_sum = {1'b0, lhs[HalfW-1:0]} + {1'b0, rhs[HalfW-1:0]} + (HalfW + 1)'(carry_in);
    assign high_carry_in = sew64_i ? low_sum[HalfW] : carry_in;

    // Add the upper half for both carries, so the lower carry only selects
    logic [HalfW:0] high_sum0;
    logic [HalfW:0] high_sum1;

    assign high_sum0 = {1'b0, lhs[WordW-1:HalfW]} + {1'b0, rhs[WordW-1:HalfW]};
    assign high_sum1 = {1'b0, lhs[WordW-1:HalfW]} + {1'b0, rhs[WordW-1:HalfW]} + (HalfW + 1)'(1);
    assign high_sum = high_carry_in ? high_sum1 : high_sum0;
    assign sum = {high_sum[HalfW-1:0], low_sum[HalfW-1:0]};

    // Pick min or max per element from the carry out
    assign vs2_ge[0] = sew64_i ? high_sum[HalfW] : low_sum[HalfW];
    assign vs2_ge[1] = high_sum[HalfW];

    for (genvar k = 0; k < 2; k++) begin : g_min_max
      assign min_max[k*HalfW+:HalfW] = (vs2_ge[k] == take_vs2_when_ge) ?
          vs2[k*HalfW+:HalfW] : op1[k*HalfW+:HalfW];
    end

    // Compare each element, one result bit in bit 0 of the element
    assign equal[0] = sew64_i ? (vs2 == op1) : (vs2[HalfW-1:0] == op1[HalfW-1:0]);
    assign equal[1] = sew64_i ? equal[0] : (vs2[WordW-1:HalfW] == op1[WordW-1:HalfW]);

    for (genvar k = 0; k < 2; k++) begin : g_compare
      always_comb begin
        case (op_i)
          OpMseq: compare[k] = equal[k];
          OpMsne: compare[k] = !equal[k];
          OpMsltu, OpMslt: compare[k] = !vs2_ge[k];
          OpMsleu, OpMsle: compare[k] = !vs2_ge[k] || equal[k];
          default: compare[k] = vs2_ge[k] && !equal[k];
        endcase
      end
    end

    always_comb begin
      compare_word = '0;
      compare_word[0] = compare[0];
      compare_word[HalfW] = !sew64_i && compare[1];
    end

    // Combine mask registers bit by bit inside the body
    always_comb begin
      case (op_i)
        OpMaskAnd: mask_logic = vs2 & op1;
        OpMaskNand: mask_logic = ~(vs2 & op1);
        OpMaskAndn: mask_logic = vs2 & ~op1;
        OpMaskXor: mask_logic = vs2 ^ op1;
        OpMaskOr: mask_logic = vs2 | op1;
        OpMaskNor: mask_logic = ~(vs2 | op1);
        OpMaskOrn: mask_logic = vs2 | ~op1;
        default: mask_logic = ~(vs2 ^ op1);
      endcase
    end

    sph_lg_alu_body #(
        .BitBase(l * WordW)
    ) u_body (
        .lg_id_i (lg_id_i),
        .row_i   (row_i),
        .vstart_i(mask_vstart),
        .vl_i    (mask_vl),
        .body_o  (mask_body)
    );

    assign mask_word = (mask_logic & mask_body) | (vs3 & ~mask_body);

    // Shift by the low bits of each element of op1
    always_comb begin
      case (op_i)
        OpSll:   shift64 = vs2 << op1[Shamt64W-1:0];
        OpSrl:   shift64 = vs2 >> op1[Shamt64W-1:0];
        default: shift64 = $signed(vs2) >>> op1[Shamt64W-1:0];
      endcase
    end

    for (genvar k = 0; k < 2; k++) begin : g_shift32
      logic [HalfW-1:0] value;
      logic [Shamt32W-1:0] amount;

      assign value  = vs2[k*HalfW+:HalfW];
      assign amount = op1[k*HalfW+:Shamt32W];

      always_comb begin
        case (op_i)
          OpSll:   shift32[k*HalfW+:HalfW] = value << amount;
          OpSrl:   shift32[k*HalfW+:HalfW] = value >> amount;
          default: shift32[k*HalfW+:HalfW] = $signed(value) >>> amount;
        endcase
      end
    end

    // Number the elements of the register from the layout position
    always_comb begin
      index = '0;
      if (sew64_i) begin
        index = WordW'({uop_idx_i, row_i, lg_id_i, lane});
      end else begin
        index[HalfW-1:0] = HalfW'({uop_idx_i, row_i, lg_id_i, lane, 1'b0});
        index[WordW-1:HalfW] = HalfW'({uop_idx_i, row_i, lg_id_i, lane, 1'b1});
      end
    end

    always_comb begin
      case (op_i)
        OpAdd, OpSub, OpRsub: result_o[l*WordW+:WordW] = sum;
        OpAnd: result_o[l*WordW+:WordW] = vs2 & op1;
        OpOr: result_o[l*WordW+:WordW] = vs2 | op1;
        OpXor: result_o[l*WordW+:WordW] = vs2 ^ op1;
        OpSll, OpSrl, OpSra: result_o[l*WordW+:WordW] = sew64_i ? shift64 : shift32;
        OpMinu, OpMin, OpMaxu, OpMax: result_o[l*WordW+:WordW] = min_max;
        OpMv, OpMerge, OpMergeInv: result_o[l*WordW+:WordW] = op1;
        OpId: result_o[l*WordW+:WordW] = index;
        OpCopy: result_o[l*WordW+:WordW] = vs2;
        OpMseq, OpMsne, OpMsltu, OpMslt, OpMsleu, OpMsle, OpMsgtu, OpMsgt:
        result_o[l*WordW+:WordW] = compare_word;
        OpMaskAnd, OpMaskNand, OpMaskAndn, OpMaskXor, OpMaskOr, OpMaskNor, OpMaskOrn, OpMaskXnor:
        result_o[l*WordW+:WordW] = mask_word;
        default: result_o[l*WordW+:WordW] = '0;
      endcase
    end
  end

endmodule
