// Memory-order queue checker

module sph_lsq_moq_check
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [MoqEntries-1:0][UopsPerInsn-1:0][RowsPerReg-1:0][RowCntW-1:0] cnt_q,

    input moq_ptr_t ag_ptr_i,
    input logic     ag_cnt_valid_i,
    input uop_idx_t ag_cnt_uop_i,
    input row_cnt_t ag_cnt_rows_i,
    input moq_idx_t srt_cnt_moq_i,
    input uop_idx_t srt_cnt_uop_i,
    input row_cnt_t srt_rows_i,
    input logic     idx_sent_i,
    input moq_idx_t idx_sent_moq_i,
    input uop_idx_t idx_sent_uop_i,
    input row_t     idx_sent_row_i
);

  localparam int SumW = RowCntW + 2;

  // Add this cycle's new lines to every row count, before any line is taken off
  logic [MoqEntries-1:0][UopsPerInsn-1:0][RowsPerReg-1:0] row_over;

  always_comb begin
    for (int j = 0; j < MoqEntries; j++) begin
      for (int u = 0; u < UopsPerInsn; u++) begin
        for (int r = 0; r < RowsPerReg; r++) begin
          logic [SumW-1:0] sum;
          sum = SumW'(cnt_q[j][u][r]);
          if (ag_cnt_valid_i && (ag_ptr_i[MoqW-1:0] == MoqW'(j)) && (ag_cnt_uop_i == UopW'(u))) begin
            sum = sum + SumW'(ag_cnt_rows_i[r]);
          end
          if ((srt_cnt_moq_i == MoqW'(j)) && (srt_cnt_uop_i == UopW'(u))) begin
            sum = sum + SumW'(srt_rows_i[r]);
          end
          if (idx_sent_i && (idx_sent_moq_i == MoqW'(j)) && (idx_sent_uop_i == UopW'(u))
              && (idx_sent_row_i == row_t'(r))) begin
            sum = sum + SumW'(1);
          end
          row_over[j][u][r] = (sum >= SumW'(1 << RowCntW));
        end
      end
    end
  end

  a_row_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_over == '0)
  else $error("a load row's line count overflows its %0d bits", RowCntW);

endmodule

bind sph_lsq_moq sph_lsq_moq_check u_sph_lsq_moq_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cnt_q         (cnt_q),
    .ag_ptr_i      (ag_ptr_i),
    .ag_cnt_valid_i(ag_cnt_valid_i),
    .ag_cnt_uop_i  (ag_cnt_uop_i),
    .ag_cnt_rows_i (ag_cnt_rows_i),
    .srt_cnt_moq_i (srt_cnt_moq_i),
    .srt_cnt_uop_i (srt_cnt_uop_i),
    .srt_rows_i    (srt_rows_i),
    .idx_sent_i    (idx_sent_i),
    .idx_sent_moq_i(idx_sent_moq_i),
    .idx_sent_uop_i(idx_sent_uop_i),
    .idx_sent_row_i(idx_sent_row_i)
);
