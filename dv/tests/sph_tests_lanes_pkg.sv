// Lane group rate tests

package sph_tests_lanes_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Accepted FMA steps per lane group, counted by the probe bound into each lane group
  int lane_steps[NumLg];
  longint unsigned lane_first[NumLg];
  longint unsigned lane_last[NumLg];
  bit lane_counting = 0;

  function automatic void take_step(int lg);
    if (!lane_counting) return;
    if (lane_steps[lg] == 0) lane_first[lg] = sph_tb_log::cycle;
    lane_last[lg] = sph_tb_log::cycle;
    lane_steps[lg]++;
  endfunction

  // Back-to-back vfmacc.vv at LMUL 8 with every operand already loaded, alone and
  // interleaved with stores of one of their sources
  class sph_test_lane_rate extends sph_tb_test;
    localparam int NumFmacc = 16;
    localparam int MinRatePct = 95;
    localparam longint unsigned StoreOffset = 64'h1_0000;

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

    // Count FMA row steps over one batch of accumulations and check the rate
    task run_batch(string label, bit with_stores);
      longint unsigned base = ctx_base(0);
      int expected = NumFmacc * 8 * RowsPerReg;

      sph_tb_log::info($sformatf(
                       "issuing %0d vfmacc.vv at SEW 64, LMUL 8%s",
                       NumFmacc,
                       with_stores ? ", each followed by a vse64 at LMUL 4 of v8" : ""
                       ));
      foreach (lane_steps[g]) lane_steps[g] = 0;
      lane_counting = 1;
      for (int i = 0; i < NumFmacc; i++) begin
        add(0, rvv::vfmacc_vv(24, 8, 16), 0, 0, 0, i % 5);
        if (with_stores) begin
          add(0, rvv::vsetvli(5, 10, 64, 4), vlmax(64, 4));
          add(0, rvv::vse(64, 8, 13), base + StoreOffset + longint'(i) * group_bytes(4));
          add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
        end
      end
      wait_cores();
      lane_counting = 0;

      // Report the rate of each lane group
      foreach (lane_steps[g]) begin
        longint unsigned cycles = lane_last[g] - lane_first[g] + 1;
        int rate_pct = lane_steps[g] == 0 ? 0 : int'(longint'(lane_steps[g]) * 1000 / cycles);
        sph_tb_log::info($sformatf(
                         "%s, lane group %0d: %0d FMA row steps in %0d cycles, %0d.%03d per cycle",
                         label,
                         g,
                         lane_steps[g],
                         cycles,
                         rate_pct / 1000,
                         rate_pct % 1000
                         ));
        if (lane_steps[g] != expected)
          sph_tb_log::fail(
              $sformatf(
              "%s: lane group %0d took %0d steps, expected %0d", label, g, lane_steps[g], expected
              ));
        else if (rate_pct < MinRatePct * 10)
          sph_tb_log::fail(
              $sformatf("%s: lane group %0d ran below 0.%0d rows per cycle", label, g, MinRatePct));
      end
    endtask

    virtual task body();
      longint unsigned base = ctx_base(0);

      // Load the operands and wait for them
      sph_tb_log::info("loading v8, v16 and v24");
      start_cores();
      wait_cores();

      // Accumulate alone, then beside store transfer rows that read v8's banks
      run_batch("FMA alone", 1'b0);
      run_batch("FMA with stores", 1'b1);

      add(0, rvv::vse(64, 24, 13), base + 3 * group_bytes(8));
      add_dump(0, base + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // Partly covered and masked load rows under both tail and mask policies
  class sph_test_load_merge extends sph_tb_test;
    int untouched   = 0;
    bit masked_part = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      mem_extended_legal = 1;
    endfunction

    // Fill a register whole so that every element has a known old value
    function void fill(int sew, int vd, longint unsigned addr);
      add(0, rvv::vsetvli(5, 10, sew, 1), vlmax(sew, 1));
      add(0, rvv::vle(sew, vd, 11), addr);
    endfunction

    function void add_policy(int sew, bit agnostic, longint unsigned base);
      longint unsigned bytes = group_bytes(1);
      longint unsigned full = vlmax(sew, 1);
      longint unsigned row_elems = longint'(NumLanes * 64 / sew);
      longint unsigned avl;
      int start;
      int start_max = int'(full) - 1 < 31 ? int'(full) - 1 : 31;
      bit [10:0] vtype = rvv::vtype_bits(sew, 1, agnostic, agnostic);

      // Pick a vl and a vstart that fall inside a row
      do avl = $urandom_range(int'(full) - 1, 1); while (avl % row_elems == 0);
      do start = $urandom_range(start_max, 1); while (start % int'(row_elems) == 0);
      sph_tb_log::info($sformatf(
                       "SEW %0d, %s: vl %0d of %0d, vstart %0d",
                       sew,
                       agnostic ? "tail and mask agnostic" : "tail and mask undisturbed",
                       avl,
                       full,
                       start
                       ));
      preload_bytes(base, 4 * bytes);

      // Tail past vl
      fill(sew, 8, base);
      add(0, rvv::vsetvli_raw(5, 10, vtype), avl);
      add(0, rvv::vle(sew, 8, 11), base + bytes);
      untouched += int'(full - avl);

      // Prestart below vstart
      fill(sew, 16, base + 2 * bytes);
      add(0, rvv::vsetvli_raw(5, 10, vtype), full);
      add(0, rvv::csrwi(CsrVstart, start));
      add(0, rvv::vle(sew, 16, 11), base + 3 * bytes);
      untouched += start;
    endfunction

    function void add_masked(int sew, bit agnostic, longint unsigned base);
      longint unsigned bytes = group_bytes(1);
      bit [10:0] vtype = rvv::vtype_bits(sew, 1, agnostic, agnostic);
      sph_tb_log::info($sformatf("SEW %0d, masked, %s", sew, agnostic ? "agnostic" : "undisturbed"
                       ));
      preload_bytes(base, 3 * bytes);
      fill(64, 0, base);
      fill(sew, 24, base + bytes);
      add(0, rvv::vsetvli_raw(5, 10, vtype), vlmax(sew, 1));
      add(0, rvv::vle(sew, 24, 11, 1'b0), base + 2 * bytes);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_policy(64, 1'b0, base);
      add_policy(64, 1'b1, base + 64'h1_0000);
      add_policy(32, 1'b0, base + 64'h2_0000);
      add_policy(32, 1'b1, base + 64'h3_0000);
      add_dump(0, base + WinSize - 2 * dump_bytes());

      // Masked rows last, so that the partial rows are checked even where masked loads trap
      add_masked(64, 1'b0, base + 64'h4_0000);
      add_masked(64, 1'b1, base + 64'h5_0000);
      add_masked(32, 1'b0, base + 64'h6_0000);
      add_masked(32, 1'b1, base + 64'h7_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    // Check the partial rows stored so far, then fail, because a trapped
    // masked load leaves its rows unchecked
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      wait_quiet();
      compare_memory();
      sph_tb_log::info($sformatf("%0d tail and prestart elements kept their old values", untouched
                       ));
      sph_tb_log::fail($sformatf(
                       "context %0d: #%0d trapped with cause %0d, so its rows cannot be checked",
                       ctx,
                       index,
                       res.cause
                       ));
    endtask

    virtual task final_checks();
      sph_tb_log::info($sformatf("%0d tail and prestart elements kept their old values", untouched
                       ));
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_lane_rate  lane_rate;
    sph_test_load_merge load_merge;
    case (name)
      "lane_rate_fmacc": begin
        lane_rate = new(name, vif);
        return lane_rate;
      end
      "load_merge_policies": begin
        load_merge = new(name, vif);
        return load_merge;
      end
      default: return null;
    endcase
  endfunction

endpackage
