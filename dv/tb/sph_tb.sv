// Top-level testbench

module sph_tb;
  import sph_pkg::*;
  import sph_tb_pkg::*;

  sph_tb_if tb_if ();

  sph_vpu u_dut (
      .clk_i                 (tb_if.clk),
      .rst_ni                (tb_if.rst_n),
      .core_vpu_issue_valid_i(tb_if.core_vpu_issue_valid),
      .core_vpu_issue_i      (tb_if.core_vpu_issue),
      .vpu_core_issue_ready_o(tb_if.vpu_core_issue_ready),
      .vpu_core_vl_valid_o   (tb_if.vpu_core_vl_valid),
      .vpu_core_vl_o         (tb_if.vpu_core_vl),
      .vpu_core_cmpl_valid_o (tb_if.vpu_core_cmpl_valid),
      .vpu_core_cmpl_o       (tb_if.vpu_core_cmpl),
      .core_vpu_cmpl_ready_i (tb_if.core_vpu_cmpl_ready),
      .core_vpu_trap_ack_i   (tb_if.core_vpu_trap_ack),
      .vpu_core_error_o      (tb_if.vpu_core_error),
      .vpu_irq_o             (tb_if.vpu_irq),
      .apb_vpu_req_i         (tb_if.apb_vpu_req),
      .vpu_apb_rsp_o         (tb_if.vpu_apb_rsp),
      .vpu_mem_ar_valid_o    (tb_if.vpu_mem_ar_valid),
      .vpu_mem_ar_o          (tb_if.vpu_mem_ar),
      .mem_vpu_ar_ready_i    (tb_if.mem_vpu_ar_ready),
      .mem_vpu_r_valid_i     (tb_if.mem_vpu_r_valid),
      .mem_vpu_r_i           (tb_if.mem_vpu_r),
      .vpu_mem_r_ready_o     (tb_if.vpu_mem_r_ready),
      .vpu_mem_aw_valid_o    (tb_if.vpu_mem_aw_valid),
      .vpu_mem_aw_o          (tb_if.vpu_mem_aw),
      .mem_vpu_aw_ready_i    (tb_if.mem_vpu_aw_ready),
      .vpu_mem_w_valid_o     (tb_if.vpu_mem_w_valid),
      .vpu_mem_w_o           (tb_if.vpu_mem_w),
      .mem_vpu_w_ready_i     (tb_if.mem_vpu_w_ready),
      .mem_vpu_b_valid_i     (tb_if.mem_vpu_b_valid),
      .mem_vpu_b_i           (tb_if.mem_vpu_b),
      .vpu_mem_b_ready_o     (tb_if.vpu_mem_b_ready)
  );

  // Select and run the test
  initial begin
    string name;
    sph_tb_test test;
    if (!$value$plusargs("test=%s", name)) name = "main_e64_m1";
    test = sph_tests_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_mem_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_fault_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_xlu_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_iso_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_gather_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_scatter_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_lanes_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_dispatch_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_prog_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_xlu_directed_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_review_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_fsum_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_drain_copy_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_fred_pkg::sph_tests_create(name, tb_if);
    if (test == null) test = sph_tests_corner_pkg::sph_tests_create(name, tb_if);
    if (test == null) begin
      $display("TEST FAILED: %s: no such test", name);
      $fatal(1);
    end
    test.run();
  end

endmodule
