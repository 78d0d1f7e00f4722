// Element-operation counter preset

module sph_elemops_preset
  import sph_pkg::*;
(
    input logic clk_i
);

  // Hold the low half of the counter at the test's value while the request stands
  for (genvar c = 0; c < NumCtx; c++) begin : gen_preset
    always @(negedge clk_i) begin
      if (sph_tests_review_pkg::elemops_preset_valid[c]) begin
        force gen_ctx[c].u_ctx.elem_low_q = sph_tests_review_pkg::elemops_preset_low[c];
      end else begin
        release gen_ctx[c].u_ctx.elem_low_q;
      end
    end
  end

endmodule

bind sph_cfg sph_elemops_preset u_elemops_preset (.clk_i(clk_i));
