// Lane group integer multiplier

module sph_lg_mul
  import sph_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         in_valid_i,
    input  op_e          op_i,
    input  logic         sew64_i,
    input  lg_row_data_t op1_i,
    input  lg_row_data_t vs2_i,
    input  lg_row_data_t vs3_i,
    output lg_row_data_t result_o
);

  localparam int HalfW = 32;
  localparam int ProdW = 2 * WordW;
  // Rows: one partial product per multiplier bit, two sign corrections,
  // their constant and the addend
  localparam int NumRows = WordW + 4;
  localparam int RowCorrA = WordW;
  localparam int RowCorrB = WordW + 1;
  localparam int RowConst = WordW + 2;
  localparam int RowAddend = WordW + 3;
  localparam int Levels = num_levels(NumRows);
  localparam int CutLevel = Levels / 2;
  localparam int CutRows = rows_at(CutLevel);

  typedef logic [ProdW-1:0] prod_t;

  typedef struct packed {
    logic sew64;
    logic high;
    logic negate;
  } mul_ctrl_t;

  // Rows left after each level of 3:2 compressors
  function automatic int rows_at(int level);
    int rows;
    rows = NumRows;
    for (int i = 0; i < level; i++) rows = 2 * (rows / 3) + rows % 3;
    return rows;
  endfunction

  function automatic int num_levels(int rows_in);
    int rows;
    int levels;
    rows   = rows_in;
    levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  // Decode the operation
  logic a_signed;
  logic b_signed;
  logic high;
  logic negate;
  logic swap_addend;
  logic accumulate;

  always_comb begin
    a_signed = 1'b0;
    b_signed = 1'b0;
    high = 1'b0;
    negate = 1'b0;
    swap_addend = 1'b0;
    accumulate = 1'b0;
    case (op_i)
      OpMulh: begin
        a_signed = 1'b1;
        b_signed = 1'b1;
        high = 1'b1;
      end
      OpMulhu: high = 1'b1;
      OpMulhsu: begin
        a_signed = 1'b1;
        high = 1'b1;
      end
      OpMacc:  accumulate = 1'b1;
      OpNmsac: begin
        accumulate = 1'b1;
        negate = 1'b1;
      end
      OpMadd: begin
        accumulate  = 1'b1;
        swap_addend = 1'b1;
      end
      OpNmsub: begin
        accumulate = 1'b1;
        swap_addend = 1'b1;
        negate = 1'b1;
      end
      default: ;
    endcase
  end

  // Control to the last stage
  logic cut_valid_q;
  mul_ctrl_t [1:0] ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_valid_q <= 1'b0;
    else cut_valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) ctrl_q[0] <= '{sew64: sew64_i, high: high, negate: negate};
    if (cut_valid_q) ctrl_q[1] <= ctrl_q[0];
  end

  for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
    logic [WordW-1:0] a;
    logic [WordW-1:0] b;
    logic [WordW-1:0] addend;
    logic [WordW-1:0] corr_a;
    logic [WordW-1:0] corr_b;
    prod_t [NumRows-1:0] rows;
    prod_t [CutRows-1:0] cut_q;
    prod_t [1:0] sum_q;
    prod_t product;
    logic [WordW:0] low_sum;
    logic [WordW-1:0] high_plain;
    logic [WordW-1:0] high_carried;

    // Pick vs2 x op1, or op1 x vs3 plus vs2 for the madd forms
    assign a = swap_addend ? vs3_i[l*WordW+:WordW] : vs2_i[l*WordW+:WordW];
    assign b = op1_i[l*WordW+:WordW];
    always_comb begin
      addend = '0;
      if (accumulate) addend = swap_addend ? vs2_i[l*WordW+:WordW] : vs3_i[l*WordW+:WordW];
    end

    // Subtract the other operand under each negative sign bit
    always_comb begin
      corr_a = '0;
      corr_b = '0;
      if (sew64_i) begin
        if (a_signed && a[WordW-1]) corr_a = b;
        if (b_signed && b[WordW-1]) corr_b = a;
      end else begin
        for (int k = 0; k < 2; k++) begin
          if (a_signed && a[k*HalfW+HalfW-1]) corr_a[k*HalfW+:HalfW] = b[k*HalfW+:HalfW];
          if (b_signed && b[k*HalfW+HalfW-1]) corr_b[k*HalfW+:HalfW] = a[k*HalfW+:HalfW];
        end
      end
    end

    // Build the rows, keeping the two SEW 32 products in their own fields
    always_comb begin
      for (int j = 0; j < WordW; j++) begin
        logic [WordW-1:0] multiplicand;
        multiplicand = a;
        if (!sew64_i) begin
          if (j < HalfW) multiplicand[WordW-1:HalfW] = '0;
          else multiplicand[HalfW-1:0] = '0;
        end
        rows[j] = b[j] ? (prod_t'(multiplicand) << j) : '0;
      end
      if (sew64_i) begin
        rows[RowCorrA]  = {~corr_a, {WordW{1'b0}}};
        rows[RowCorrB]  = {~corr_b, {WordW{1'b0}}};
        rows[RowConst]  = prod_t'(1) << (WordW + 1);
        rows[RowAddend] = {{WordW{1'b0}}, negate ? ~addend : addend};
      end else begin
        rows[RowCorrA] = {~corr_a[WordW-1:HalfW], {HalfW{1'b0}}, ~corr_a[HalfW-1:0], {HalfW{1'b0}}};
        rows[RowCorrB] = {~corr_b[WordW-1:HalfW], {HalfW{1'b0}}, ~corr_b[HalfW-1:0], {HalfW{1'b0}}};
        rows[RowConst] = (prod_t'(1) << (WordW + HalfW + 1)) | (prod_t'(1) << (HalfW + 1));
        rows[RowAddend] = {
          {HalfW{1'b0}},
          negate ? ~addend[WordW-1:HalfW] : addend[WordW-1:HalfW],
          {HalfW{1'b0}},
          negate ? ~addend[HalfW-1:0] : addend[HalfW-1:0]
        };
      end
    end

    // Reduce with 3:2 compressors, registering at the cut
    for (genvar v = 0; v < Levels; v++) begin : g_level
      localparam int RowsIn = rows_at(v);
      localparam int Groups = RowsIn / 3;
      localparam int RowsOut = rows_at(v + 1);

      prod_t [RowsIn-1:0] level_in;
      prod_t [RowsOut-1:0] level_out;
      logic keep_cross;

      if (v == 0) begin : g_first
        assign level_in   = rows;
        assign keep_cross = sew64_i;
      end else if (v == CutLevel) begin : g_cut
        assign level_in   = cut_q;
        assign keep_cross = ctrl_q[0].sew64;
      end else if (v > CutLevel) begin : g_late
        assign level_in   = g_level[v-1].level_out;
        assign keep_cross = ctrl_q[0].sew64;
      end else begin : g_early
        assign level_in   = g_level[v-1].level_out;
        assign keep_cross = sew64_i;
      end

      for (genvar g = 0; g < Groups; g++) begin : g_csa
        prod_t x;
        prod_t y;
        prod_t z;
        prod_t carry;

        assign x = level_in[3*g];
        assign y = level_in[3*g+1];
        assign z = level_in[3*g+2];
        assign level_out[2*g] = x ^ y ^ z;
        assign carry = ((x & y) | (x & z) | (y & z)) << 1;
        assign level_out[2*g+1] = {
          carry[ProdW-1:WordW+1], carry[WordW] & keep_cross, carry[WordW-1:0]
        };
      end

      for (genvar r = 3 * Groups; r < RowsIn; r++) begin : g_pass
        assign level_out[2*Groups+r-3*Groups] = level_in[r];
      end
    end

    // Cut the tree in half
    always_ff @(posedge clk_i) begin
      if (in_valid_i) cut_q <= g_level[CutLevel-1].level_out;
    end

    always_ff @(posedge clk_i) begin
      if (cut_valid_q) begin
        sum_q <= g_level[Levels-1].level_out;
      end
    end

    // Add the last two rows, selecting the upper half on the lower carry
    assign low_sum = {1'b0, sum_q[0][WordW-1:0]} + {1'b0, sum_q[1][WordW-1:0]};
    assign high_plain = sum_q[0][ProdW-1:WordW] + sum_q[1][ProdW-1:WordW];
    assign high_carried = sum_q[0][ProdW-1:WordW] + sum_q[1][ProdW-1:WordW] + 1'b1;
    assign product = {
      (ctrl_q[1].sew64 && low_sum[WordW]) ? high_carried : high_plain, low_sum[WordW-1:0]
    };

    // Select the result half of each field
    always_comb begin
      logic [WordW-1:0] result;
      if (ctrl_q[1].sew64) begin
        result = ctrl_q[1].high ? product[ProdW-1:WordW] : product[WordW-1:0];
      end else if (ctrl_q[1].high) begin
        result = {product[ProdW-1:ProdW-HalfW], product[WordW-1:HalfW]};
      end else begin
        result = {product[WordW+HalfW-1:WordW], product[HalfW-1:0]};
      end
      if (ctrl_q[1].negate) result = ~result;
      result_o[l*WordW+:WordW] = result;
    end
  end

endmodule
