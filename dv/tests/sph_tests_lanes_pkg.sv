// Lane group rate tests

package sph_tests_lanes_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Back-to-back vfmacc.vv at LMUL 8 with every operand already loaded
  class sph_test_lane_rate extends sph_tb_test;
    localparam int NumFmacc = 16;
    localparam int MinRatePct = 95;

    // Lane groups reached by name, which covers 0 to 3 in the large build and
    // 0 and 1 twice in the small one
    localparam int LgFirst = 0;
    localparam int LgSecond = 1;
    localparam int LgThird = NumLg - 2;
    localparam int LgFourth = NumLg - 1;

    int steps[NumLg];
    longint unsigned first[NumLg];
    longint unsigned last[NumLg];
    bit counting = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bytes = group_bytes(8);
      use_ctx(0, base, base + WinSize);
      cores[0].gap_pct = 0;
      cores[0].cmpl_ready_pct = 100;
      preload_fp(base, 64, 3 * vlmax(64, 8));
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vle(64, 16, 11), base + bytes);
      add(0, rvv::vle(64, 24, 11), base + 2 * bytes);
    endfunction

    // Record the accepted FMA steps of each lane group
    function void take_steps(int lg, bit fire);
      if (!fire) return;
      if (steps[lg] == 0) first[lg] = sph_tb_log::cycle;
      last[lg] = sph_tb_log::cycle;
      steps[lg]++;
    endfunction

    task watch_steps();
      forever begin
        @(negedge vif.clk);
        if (!counting) continue;
        take_steps(LgFirst,
                   sph_tb.u_dut.gen_lg[LgFirst].u_lane_group.rs_lg_op_i.valid &&
                   sph_tb.u_dut.gen_lg[LgFirst].u_lane_group.lg_rs_op_ready_o &&
                   sph_tb.u_dut.gen_lg[LgFirst].u_lane_group.rs_lg_op_i.fu == FuFma);
        take_steps(LgSecond,
                   sph_tb.u_dut.gen_lg[LgSecond].u_lane_group.rs_lg_op_i.valid &&
                   sph_tb.u_dut.gen_lg[LgSecond].u_lane_group.lg_rs_op_ready_o &&
                   sph_tb.u_dut.gen_lg[LgSecond].u_lane_group.rs_lg_op_i.fu == FuFma);
        if (NumLg > 2) begin
          take_steps(LgThird,
                     sph_tb.u_dut.gen_lg[LgThird].u_lane_group.rs_lg_op_i.valid &&
                     sph_tb.u_dut.gen_lg[LgThird].u_lane_group.lg_rs_op_ready_o &&
                     sph_tb.u_dut.gen_lg[LgThird].u_lane_group.rs_lg_op_i.fu == FuFma);
          take_steps(LgFourth,
                     sph_tb.u_dut.gen_lg[LgFourth].u_lane_group.rs_lg_op_i.valid &&
                     sph_tb.u_dut.gen_lg[LgFourth].u_lane_group.lg_rs_op_ready_o &&
                     sph_tb.u_dut.gen_lg[LgFourth].u_lane_group.rs_lg_op_i.fu == FuFma);
        end
      end
    endtask

    virtual task body();
      longint unsigned base = ctx_base(0);
      int expected = NumFmacc * 8 * RowsPerReg;

      // Load the operands and wait for them
      sph_tb_log::info("loading v8, v16 and v24");
      start_cores();
      wait_cores();

      // Run the accumulations while counting steps
      sph_tb_log::info($sformatf("issuing %0d vfmacc.vv at SEW 64, LMUL 8", NumFmacc));
      foreach (steps[g]) steps[g] = 0;
      counting = 1;
      fork
        watch_steps();
      join_none
      for (int i = 0; i < NumFmacc; i++) add(0, rvv::vfmacc_vv(24, 8, 16), 0, 0, 0, i % 5);
      wait_cores();
      counting = 0;

      // Report the rate of each lane group
      foreach (steps[g]) begin
        longint unsigned cycles = last[g] - first[g] + 1;
        int rate_pct = steps[g] == 0 ? 0 : int'(longint'(steps[g]) * 1000 / cycles);
        sph_tb_log::info($sformatf(
                         "lane group %0d: %0d FMA row steps in %0d cycles, %0d.%03d per cycle",
                         g,
                         steps[g],
                         cycles,
                         rate_pct / 1000,
                         rate_pct % 1000
                         ));
        if (steps[g] != expected)
          sph_tb_log::fail($sformatf(
                           "lane group %0d took %0d steps, expected %0d", g, steps[g], expected));
        else if (rate_pct < MinRatePct * 10)
          sph_tb_log::fail($sformatf("lane group %0d ran below 0.%0d rows per cycle", g, MinRatePct
                           ));
      end

      add(0, rvv::vse(64, 24, 13), base + 3 * group_bytes(8));
      add_dump(0, base + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_lane_rate lane_rate;
    case (name)
      "lane_rate_fmacc": begin
        lane_rate = new(name, vif);
        return lane_rate;
      end
      default: return null;
    endcase
  endfunction

endpackage
