// Sorter intake probe

module sph_drain_rate_probe
  import sph_pkg::*;
(
    input logic    clk_i,
    input logic    intake_i,
    input isc_in_t group_i
);

  // Record every store group that the sorter takes
  always @(posedge clk_i) begin
    if (intake_i && group_i.store) begin
      sph_tests_scatter_pkg::note_intake(int'(group_i.ctx), int'(group_i.tag));
    end
  end

endmodule

bind sph_lsq sph_drain_rate_probe u_drain_rate_probe (
    .clk_i   (clk_i),
    .intake_i(lsq_isc_valid_o && isc_lsq_ready_i),
    .group_i (lsq_isc_o)
);
