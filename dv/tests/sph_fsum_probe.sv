// Cross-lane reduction row probe

module sph_fsum_probe
  import sph_pkg::*;
(
    input logic                                                                       clk_i,
    input logic                                                                       issue_valid_i,
    input uop_t                                                                       issue_uop_i,
    input logic              [ NumLg-1:0][              NumPregs-1:0][RowsPerReg-1:0] ready_i,
    input sph_xlu_pkg::job_t [NumCtx-1:0]                                             head_i,
    input logic              [NumCtx-1:0][sph_xlu_pkg::JobCountW-1:0]                 count_i
);

  // Note the source registers of a reduction, when all their rows are ready and when its
  // first micro-op heads its context's queue
  always @(posedge clk_i) begin
    logic [NumPregs-1:0][RowsPerReg-1:0] all_ready;
    all_ready = '1;
    for (int g = 0; g < NumLg; g++) all_ready &= ready_i[g];
    sph_tests_fsum_pkg::take_ready(all_ready);
    if (issue_valid_i && (issue_uop_i.op inside {OpFredusum, OpFredmin, OpFredmax}))
      sph_tests_fsum_pkg::take_uop(issue_uop_i.ctx, issue_uop_i.vs2, issue_uop_i.uop_last);
    for (int c = 0; c < NumCtx; c++) begin
      if ((count_i[c] != '0) && (head_i[c].op inside {OpFredusum, OpFredmin, OpFredmax}) &&
          (head_i[c].uop_idx == '0))
        sph_tests_fsum_pkg::take_head(c);
    end
  end

endmodule

bind sph_xlu sph_fsum_probe u_fsum_probe (
    .clk_i        (clk_i),
    .issue_valid_i(issue_xlu_valid_i),
    .issue_uop_i  (issue_all_uop_i),
    .ready_i      (lg_xlu_ready_i),
    .head_i       (job_head),
    .count_i      (job_count)
);
