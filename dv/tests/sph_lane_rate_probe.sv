// Lane group step probe

module sph_lane_rate_probe
  import sph_pkg::*;
(
    input logic   clk_i,
    input lg_id_t lg_id_i,
    input logic   step_fire_i,
    input fu_e    step_fu_i
);

  // Count accepted FMA steps for the rate test
  always @(posedge clk_i) begin
    if (step_fire_i && (step_fu_i == FuFma)) sph_tests_lanes_pkg::take_step(int'(lg_id_i));
  end

endmodule

bind sph_lane_group sph_lane_rate_probe u_lane_rate_probe (
    .clk_i      (clk_i),
    .lg_id_i    (lg_id_i),
    .step_fire_i(rs_lg_op_i.valid && lg_rs_op_ready_o),
    .step_fu_i  (rs_lg_op_i.fu)
);
