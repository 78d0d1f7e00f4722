// Commit boundary register

module sph_commit_stage
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  commit_t [NumCtx-1:0] ctu_commit_i,
    output commit_t [NumCtx-1:0] unit_commit_o
);

  commit_t [NumCtx-1:0] commit_q;

  // Register the commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else begin
      commit_q <= ctu_commit_i;
    end
  end

  assign unit_commit_o = commit_q;

endmodule
