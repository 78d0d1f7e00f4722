// Cross-lane FP reduction node

module sph_xlu_fnode
  import sph_pkg::*;
#(
    parameter bit Fp64   = 1'b1,
    parameter int Halves = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             in_valid_i,
    input logic             in_minmax_i,
    input logic             in_max_i,
    input logic             in_sew64_i,
    input logic [      2:0] in_rm_i,
    input logic [WordW-1:0] a_i,
    input logic [WordW-1:0] b_i,
    input logic [      1:0] a_has_i,
    input logic [      1:0] b_has_i,

    output logic    [WordW-1:0] result_o,
    output logic    [      1:0] has_o,
    output fflags_t             flags_o
);

  localparam int Latency = 6;
  localparam int MiscLatency = 2;
  localparam int HalfW = 32;
  localparam logic [WordW-1:0] One64 = 64'h3ff0_0000_0000_0000;
  localparam logic [HalfW-1:0] One32 = 32'h3f80_0000;

  typedef struct packed {
    logic minmax;
    logic sew64;
    logic [1:0] has;
  } node_ctrl_t;

  // Stand a lone operand against itself for min and max, and against a zero of its own sign for
  // a sum. Either gives the operand back, a NaN canonical, which is what any later join would do.
  function automatic logic [WordW-1:0] partner64(logic [WordW-1:0] value, logic minmax);
    return minmax ? value : {value[WordW-1], {(WordW - 1) {1'b0}}};
  endfunction

  function automatic logic [HalfW-1:0] partner32(logic [HalfW-1:0] value, logic minmax);
    return minmax ? value : {value[HalfW-1], {(HalfW - 1) {1'b0}}};
  endfunction

  logic [WordW-1:0] x64;
  logic [WordW-1:0] y64;
  logic [1:0][HalfW-1:0] x32;
  logic [1:0][HalfW-1:0] y32;
  logic [1:0] out_has;

  // Select the operands of each element
  always_comb begin
    x64 = a_has_i[0] ? a_i : b_i;
    y64 = (a_has_i[0] && b_has_i[0]) ? b_i : partner64(x64, in_minmax_i);
    for (int h = 0; h < 2; h++) begin
      x32[h] = a_has_i[h] ? a_i[h*HalfW+:HalfW] : b_i[h*HalfW+:HalfW];
      y32[h] = (a_has_i[h] && b_has_i[h]) ? b_i[h*HalfW+:HalfW] : partner32(x32[h], in_minmax_i);
      out_has[h] = a_has_i[h] || b_has_i[h];
    end
    if (in_sew64_i) out_has[1] = 1'b0;
  end

  // Delay the control to the result
  node_ctrl_t [Latency-1:0] ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q[0] <= '{minmax: in_minmax_i, sew64: in_sew64_i, has: in_valid_i ? out_has : 2'b00};
      for (int s = 1; s < Latency; s++) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  // Add in the FMA and compare in the FP misc element
  logic add_valid;
  logic misc_valid;
  op_e misc_op;
  logic [WordW-1:0] add64_result;
  logic [WordW-1:0] misc64_result;
  fflags_t add64_flags;
  fflags_t misc64_flags;
  logic [1:0][HalfW-1:0] add32_result;
  logic [1:0][HalfW-1:0] misc32_result;
  fflags_t [1:0] add32_flags;
  fflags_t [1:0] misc32_flags;

  assign add_valid  = in_valid_i && !in_minmax_i;
  assign misc_valid = in_valid_i && in_minmax_i;
  assign misc_op    = in_max_i ? OpFmax : OpFmin;

  if (Fp64) begin : g_fp64
    sph_lg_fma #(
        .ExpW(11),
        .ManW(52)
    ) u_add64 (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .in_valid_i   (add_valid && in_sew64_i),
        .rm_i         (in_rm_i),
        .neg_product_i(1'b0),
        .neg_addend_i (1'b0),
        .mul_only_i   (1'b0),
        .a_i          (x64),
        .b_i          (One64),
        .c_i          (y64),
        .result_o     (add64_result),
        .flags_o      (add64_flags)
    );

    sph_lg_fmisc_elem #(
        .ExpW(11),
        .ManW(52)
    ) u_misc64 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(misc_valid && in_sew64_i),
        .op_i      (misc_op),
        .rm_i      (in_rm_i),
        .op1_i     (y64),
        .vs2_i     (x64),
        .result_o  (misc64_result),
        .flags_o   (misc64_flags)
    );
  end else begin : g_pass64
    // Carry a SEW 64 value through unchanged
    logic [Latency-1:0][WordW-1:0] pass_q;

    always_ff @(posedge clk_i) begin
      pass_q[0] <= x64;
      for (int s = 1; s < Latency; s++) pass_q[s] <= pass_q[s-1];
    end

    assign add64_result  = pass_q[Latency-1];
    assign misc64_result = pass_q[MiscLatency-1];
    assign add64_flags   = '0;
    assign misc64_flags  = '0;
  end

  for (genvar h = 0; h < 2; h++) begin : g_fp32
    if (h < Halves) begin : g_used
      sph_lg_fma #(
          .ExpW(8),
          .ManW(23)
      ) u_add32 (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .in_valid_i   (add_valid && !in_sew64_i),
          .rm_i         (in_rm_i),
          .neg_product_i(1'b0),
          .neg_addend_i (1'b0),
          .mul_only_i   (1'b0),
          .a_i          (x32[h]),
          .b_i          (One32),
          .c_i          (y32[h]),
          .result_o     (add32_result[h]),
          .flags_o      (add32_flags[h])
      );

      sph_lg_fmisc_elem #(
          .ExpW(8),
          .ManW(23)
      ) u_misc32 (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .in_valid_i(misc_valid && !in_sew64_i),
          .op_i      (misc_op),
          .rm_i      (in_rm_i),
          .op1_i     (y32[h]),
          .vs2_i     (x32[h]),
          .result_o  (misc32_result[h]),
          .flags_o   (misc32_flags[h])
      );
    end else begin : g_unused
      assign add32_result[h]  = '0;
      assign misc32_result[h] = '0;
      assign add32_flags[h]   = '0;
      assign misc32_flags[h]  = '0;
    end
  end

  // Hold compare results until the adds of the same row are done
  logic [Latency-MiscLatency-1:0][WordW-1:0] misc_result_q;
  fflags_t [Latency-MiscLatency-1:0][1:0] misc_flags_q;

  always_ff @(posedge clk_i) begin
    misc_result_q[0] <= ctrl_q[MiscLatency-1].sew64 ? misc64_result :
        {misc32_result[1], misc32_result[0]};
    misc_flags_q[0][0] <= ctrl_q[MiscLatency-1].sew64 ? misc64_flags : misc32_flags[0];
    misc_flags_q[0][1] <= ctrl_q[MiscLatency-1].sew64 ? '0 : misc32_flags[1];
    for (int s = 1; s < Latency - MiscLatency; s++) begin
      misc_result_q[s] <= misc_result_q[s-1];
      misc_flags_q[s]  <= misc_flags_q[s-1];
    end
  end

  // The join of the tree takes one FP32 half and no FP64 operation
  logic unused_operands;

  assign unused_operands = ^{y64, y32};

  // Select the result and keep the flags of elements that hold a value
  node_ctrl_t done;

  assign done = ctrl_q[Latency-1];

  always_comb begin
    has_o   = done.has;
    flags_o = '0;
    if (done.minmax) begin
      result_o = misc_result_q[Latency-MiscLatency-1];
      for (int h = 0; h < 2; h++) begin
        if (done.has[h]) flags_o = flags_o | misc_flags_q[Latency-MiscLatency-1][h];
      end
    end else if (done.sew64) begin
      result_o = add64_result;
      if (done.has[0]) flags_o = add64_flags;
    end else begin
      result_o = {add32_result[1], add32_result[0]};
      for (int h = 0; h < 2; h++) begin
        if (done.has[h]) flags_o = flags_o | add32_flags[h];
      end
    end
  end

endmodule
