// Store data buffer checker

module sph_lsq_sdb_check
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                    take,
    input logic [            1:0]                  take_idx,
    input logic [NumSdbSlots-1:0]                  valid_q,
    input logic [NumSdbSlots-1:0]                  committed_q,
    input logic [NumSdbSlots-1:0]                  free_vec,
    input logic [NumSdbSlots-1:0]                  checked_q,
    input logic [     NumCtx-1:0][NumSdbSlots-1:0] commit_data,
    input logic [     NumCtx-1:0][         SdbW:0] cq_rd_q,
    input logic [     NumCtx-1:0][         SdbW:0] cq_wr_q
);

  // Take a store only when its slots are free
  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> ($countones(
      ~valid_q
  ) > int'(take_idx)))
  else $error("store dispatched without enough free slots");

  // Free only committed slots
  a_free_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_vec & ~(valid_q & committed_q)) == '0);

  // Commit a store only after its window check
  for (genvar c = 0; c < NumCtx; c++) begin : gen_commit
    a_commit_checked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_data[c] & ~checked_q) == '0)
    else $error("store committed before its window check");
  end

  // Keep each commit order queue within the buffer
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    a_queue_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cq_wr_q[c] - cq_rd_q[c]) <= (SdbW + 1)'(NumSdbSlots));
  end

endmodule

bind sph_lsq_sdb sph_lsq_sdb_check u_sdb_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take       (take),
    .take_idx   (take_idx),
    .valid_q    (valid_q),
    .committed_q(committed_q),
    .free_vec   (free_vec),
    .checked_q  (checked_q),
    .commit_data(commit_data),
    .cq_rd_q    (cq_rd_q),
    .cq_wr_q    (cq_wr_q)
);
