// Lane group integer ALU

module sph_lg_alu
  import sph_pkg::*;
(
    input  op_e          op_i,
    input  logic         sew64_i,
    input  lg_row_data_t op1_i,
    input  lg_row_data_t vs2_i,
    output lg_row_data_t result_o
);

  localparam int HalfW = 32;

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
    logic [WordW-1:0] op1;
    logic [WordW-1:0] vs2;
    logic [WordW-1:0] lhs;
    logic [WordW-1:0] rhs;
    logic [HalfW:0] low_sum;
    logic [HalfW-1:0] high_sum;
    logic carry_in;
    logic high_carry_in;
    logic [WordW-1:0] sum;

    assign op1 = op1_i[l*WordW+:WordW];
    assign vs2 = vs2_i[l*WordW+:WordW];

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
        default: ;
      endcase
    end

    // Split the carry chain at SEW 32
    assign low_sum = {1'b0, lhs[HalfW-1:0]} + {1'b0, rhs[HalfW-1:0]} + (HalfW + 1)'(carry_in);
    assign high_carry_in = sew64_i ? low_sum[HalfW] : carry_in;
    assign high_sum = lhs[WordW-1:HalfW] + rhs[WordW-1:HalfW] + HalfW'(high_carry_in);
    assign sum = {high_sum, low_sum[HalfW-1:0]};

    always_comb begin
      case (op_i)
        OpAdd, OpSub, OpRsub: result_o[l*WordW+:WordW] = sum;
        OpAnd: result_o[l*WordW+:WordW] = vs2 & op1;
        OpOr: result_o[l*WordW+:WordW] = vs2 | op1;
        OpXor: result_o[l*WordW+:WordW] = vs2 ^ op1;
        OpCopy: result_o[l*WordW+:WordW] = vs2;
        default: result_o[l*WordW+:WordW] = '0;
      endcase
    end
  end

endmodule
