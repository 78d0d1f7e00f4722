// Reset from unknown state

module sph_gate_reset_tb;
  import sph_pkg::*;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 8;

  sph_tb_if tb_if ();

  int checked;
  int unknown;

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

  // Check one control output
  function automatic void check(string name, logic [63:0] value, int width, bit report);
    logic [63:0] mask = (64'd1 << width) - 64'd1;
    checked++;
    if ($isunknown(value & mask)) begin
      unknown++;
      $display("reset: %s = %b, unknown", name, value[15:0]);
    end else if (report) begin
      $display("reset: %s = %0b, known", name, value & mask);
    end
  endfunction

  // Check every control output
  function automatic void check_all(bit report);
    check("vpu_core_issue_ready_o", 64'(tb_if.vpu_core_issue_ready), NumCtx, report);
    check("vpu_core_vl_valid_o", 64'(tb_if.vpu_core_vl_valid), NumCtx, report);
    check("vpu_core_cmpl_valid_o", 64'(tb_if.vpu_core_cmpl_valid), NumCtx, report);
    check("vpu_core_error_o", 64'(tb_if.vpu_core_error), NumCtx, report);
    check("vpu_irq_o", 64'(tb_if.vpu_irq), 1, report);
    check("vpu_apb_rsp_o.pready", 64'(tb_if.vpu_apb_rsp.pready), 1, report);
    check("vpu_apb_rsp_o.pslverr", 64'(tb_if.vpu_apb_rsp.pslverr), 1, report);
    check("vpu_mem_ar_valid_o", 64'(tb_if.vpu_mem_ar_valid), NumPorts, report);
    check("vpu_mem_r_ready_o", 64'(tb_if.vpu_mem_r_ready), NumPorts, report);
    check("vpu_mem_aw_valid_o", 64'(tb_if.vpu_mem_aw_valid), NumPorts, report);
    check("vpu_mem_w_valid_o", 64'(tb_if.vpu_mem_w_valid), NumPorts, report);
    check("vpu_mem_b_ready_o", 64'(tb_if.vpu_mem_b_ready), NumPorts, report);
  endfunction

  // Count unknown bits of a data output
  function automatic int unknown_bits(logic [1023:0] value, int width);
    int count = 0;
    for (int i = 0; i < width; i++) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  // Report the data outputs, which need not be known after reset
  function automatic void report_data();
    int bits = 0;
    int unknown_data = 0;
    unknown_data += unknown_bits(1024'(tb_if.vpu_core_vl), $bits(tb_if.vpu_core_vl));
    unknown_data += unknown_bits(1024'(tb_if.vpu_core_cmpl), $bits(tb_if.vpu_core_cmpl));
    unknown_data += unknown_bits(1024'(tb_if.vpu_apb_rsp.prdata), $bits(tb_if.vpu_apb_rsp.prdata));
    unknown_data += unknown_bits(1024'(tb_if.vpu_mem_ar), $bits(tb_if.vpu_mem_ar));
    unknown_data += unknown_bits(1024'(tb_if.vpu_mem_aw), $bits(tb_if.vpu_mem_aw));
    unknown_data += unknown_bits(1024'(tb_if.vpu_mem_w), $bits(tb_if.vpu_mem_w));
    bits = $bits(tb_if.vpu_core_vl) + $bits(tb_if.vpu_core_cmpl) + $bits(tb_if.vpu_apb_rsp.prdata) +
        $bits(tb_if.vpu_mem_ar) + $bits(tb_if.vpu_mem_aw) + $bits(tb_if.vpu_mem_w);
    $display("reset: %0d of %0d data output bits unknown, not checked", unknown_data, bits);
  endfunction

  // Clock at 400 MHz
  initial begin
    tb_if.clk = 0;
    forever #1250ps tb_if.clk = ~tb_if.clk;
  end

  initial begin
    // Hold the inputs low and the block in reset
    tb_if.rst_n = 0;
    tb_if.core_vpu_issue_valid = '0;
    tb_if.core_vpu_issue = '0;
    tb_if.core_vpu_cmpl_ready = '0;
    tb_if.core_vpu_trap_ack = '0;
    tb_if.apb_vpu_req = '0;
    tb_if.mem_vpu_ar_ready = '0;
    tb_if.mem_vpu_r_valid = '0;
    tb_if.mem_vpu_r = '0;
    tb_if.mem_vpu_aw_ready = '0;
    tb_if.mem_vpu_w_ready = '0;
    tb_if.mem_vpu_b_valid = '0;
    tb_if.mem_vpu_b = '0;
    $display("reset: asserted for %0d cycles from an unknown state", ResetCycles);
    #1ps;
    report_data();
    repeat (ResetCycles) @(posedge tb_if.clk);

    // Release just after an edge
    #1ps;
    tb_if.rst_n = 1;
    $display("reset: released");

    // Check every control output each cycle, and report them on the first
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge tb_if.clk);
      check_all(cycle == 0);
    end
    report_data();
    $display("reset: %0d checks over %0d cycles, %0d unknown", checked, CheckCycles, unknown);
    if (unknown != 0) begin
      $display("TEST FAILED: reset_from_x: %0d unknown control outputs", unknown);
      $fatal(1);
    end
    $display("TEST PASSED: reset_from_x");
    $finish;
  end

endmodule
