// FMA pipe cover points

module sph_lg_fpu_cover
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            last_in_valid,
    input logic                            last_sew64,
    input logic         [LanesPerLg*2-1:0] last_active,
    input lg_row_data_t                    result_o
);

  localparam int ExpW = 11;
  localparam int ManW = 52;

  // Align the result with the last pipe stage
  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else out_valid_q <= last_in_valid;
  end

  // FP64 results below the normal range
  logic subnormal64;

  always_comb begin
    subnormal64 = 1'b0;
    for (int l = 0; l < LanesPerLg; l++) begin
      if (last_active[2*l] && (result_o[l*WordW+ManW+:ExpW] == '0) &&
          (result_o[l*WordW+:ManW] != '0)) begin
        subnormal64 = 1'b1;
      end
    end
  end

  c_fp64_subnormal_fma :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q && last_sew64 && subnormal64);

endmodule

bind sph_lg_fpu sph_lg_fpu_cover u_lg_fpu_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .last_in_valid(valid_q[Stages-2]),
    .last_sew64   (ctrl_last.sew64),
    .last_active  (ctrl_last.active),
    .result_o     (result_o)
);
