// Store drain checker

module sph_lsq_drain_check
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input mem_desc_t [NumCtx-1:0][MoqEntries-1:0] moq_desc,
    input logic      [NumCtx-1:0][MoqEntries-1:0] moq_ready,
    input logic      [NumCtx-1:0][MoqEntries-1:0] moq_unfinished
);

  localparam int CountW = 6;

  // Follow every store group from its drain read until its last line is posted
  // The drain's stages are read by name, because no port of the unit carries a group's order
  // entry between the read and the offer queues.
  for (genvar c = 0; c < NumCtx; c++) begin : gen_drain
    logic read;
    moq_idx_t read_moq;
    logic drop;
    moq_idx_t drop_moq;
    logic retire;
    moq_idx_t retire_moq;
    logic [MoqEntries-1:0][CountW-1:0] groups_q;
    logic [MoqEntries-1:0] under;
    logic [MoqEntries-1:0] early;

    assign read = gen_ctx[c].u_drain.grp_issue;
    assign read_moq = gen_ctx[c].u_drain.issue_info.moq;
    assign drop = gen_ctx[c].u_drain.grp_drop && !gen_ctx[c].u_drain.u_grp.s2_q.marker;
    assign drop_moq = gen_ctx[c].u_drain.u_grp.s2_q.moq;
    assign retire = gen_ctx[c].u_drain.u_post.retire;
    assign retire_moq = gen_ctx[c].u_drain.u_post.work_q[0].moq;

    always_comb begin
      for (int j = 0; j < MoqEntries; j++) begin
        logic [CountW-1:0] out;
        logic finished;
        out = CountW'(drop && (drop_moq == moq_idx_t'(j)))
            + CountW'(retire && (retire_moq == moq_idx_t'(j)));
        under[j] = (out > groups_q[j]);
        finished = moq_ready[c][j] && moq_desc[c][j].store && !moq_unfinished[c][j];
        early[j] = finished && ((groups_q[j] != '0) || (read && (read_moq == moq_idx_t'(j))));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        groups_q <= '0;
      end else begin
        for (int j = 0; j < MoqEntries; j++) begin
          groups_q[j] <= groups_q[j] + CountW'(read && (read_moq == moq_idx_t'(j)))
              - CountW'(drop && (drop_moq == moq_idx_t'(j)))
              - CountW'(retire && (retire_moq == moq_idx_t'(j)));
        end
      end
    end

    a_group_leaves_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) under == '0)
    else $error("context %0d: a store group leaves the drain that was never read", c);

    a_finished_store_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) early == '0)
    else $error("context %0d: a store counts as finished with groups still in the drain", c);
  end

endmodule

bind sph_lsq sph_lsq_drain_check u_sph_lsq_drain_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .moq_desc      (moq_desc),
    .moq_ready     (moq_ready),
    .moq_unfinished(moq_unfinished)
);
