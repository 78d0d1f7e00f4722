// Cross-lane reduction row probe

module sph_fsum_probe
  import sph_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           issue_valid_i,
    input uop_t                                           issue_uop_i,
    input logic [NumLg-1:0][NumPregs-1:0][RowsPerReg-1:0] ready_i
);

  // Note the source registers of a reduction and when all their rows are ready
  always @(posedge clk_i) begin
    logic [NumPregs-1:0][RowsPerReg-1:0] all_ready;
    all_ready = '1;
    for (int g = 0; g < NumLg; g++) all_ready &= ready_i[g];
    if (issue_valid_i && (issue_uop_i.op inside {OpFredusum, OpFredmin, OpFredmax}))
      sph_tests_fsum_pkg::take_uop(issue_uop_i.ctx, issue_uop_i.vs2, issue_uop_i.uop_last);
    sph_tests_fsum_pkg::take_ready(all_ready);
  end

endmodule

bind sph_xlu sph_fsum_probe u_fsum_probe (
    .clk_i        (clk_i),
    .issue_valid_i(issue_xlu_valid_i),
    .issue_uop_i  (issue_all_uop_i),
    .ready_i      (lg_xlu_ready_i)
);
