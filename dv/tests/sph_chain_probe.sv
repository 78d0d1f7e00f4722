// Chaining probe of the RS banks

module sph_chain_probe
  import sph_pkg::*;
(
    input logic      clk_i,
    input lg_id_t    lg_id_i,
    input row_post_t post_i,
    input lg_op_t    op_i,
    input logic      op_ready_i
);

  // Pass load posts and taken FMA row steps to the test
  always @(posedge clk_i) begin
    if (post_i.valid) sph_tests_mem_pkg::chain_post(int'(lg_id_i), post_i);
    if (op_i.valid && op_ready_i && op_i.fu == FuFma)
      sph_tests_mem_pkg::chain_fma_step(int'(lg_id_i), op_i);
  end

endmodule

bind sph_rs_bank sph_chain_probe u_chain_probe (
    .clk_i     (clk_i),
    .lg_id_i   (lg_id_i),
    .post_i    (lsq_rs_post_i),
    .op_i      (rs_lg_op_o),
    .op_ready_i(lg_rs_op_ready_i)
);
