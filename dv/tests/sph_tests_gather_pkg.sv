// Gather and load-path tests

package sph_tests_gather_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Common gather set-up
  class sph_test_gather_base extends sph_tb_test;
    localparam longint unsigned TableOffset = 64'h2_0000;
    localparam longint unsigned TableBytes = 64'h1_0000;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Write an index array, one random element offset in the table_at per index
    function void preload_indices(longint unsigned addr, int ieew, int sew, longint unsigned count,
                                  longint unsigned span = TableBytes);
      longint unsigned slots = span / (sew / 8);
      for (longint unsigned i = 0; i < count; i++) begin
        longint unsigned offset = longint'($urandom_range(int'(slots - 1), 0)) * (sew / 8);
        preload_elem(addr + i * (ieew / 8), ieew, offset);
      end
    endfunction

    // Load the indices at their own EEW, then gather at SEW and store the result
    function void add_gather(int ctx, int sew, int ieew, int lmul, longint unsigned vl,
                             longint unsigned index_at, longint unsigned table_at,
                             longint unsigned out, bit ordered = 0, int vd = 16, int vs2 = 8);
      int index_lmul = lmul * ieew / sew;
      bit [31:0] gather = ordered ? rvv::vloxei(ieew, vd, 11, vs2) : rvv::vluxei(ieew, vd, 11, vs2);
      sph_tb_log::info($sformatf(
                       "context %0d: %s SEW %0d index EEW %0d LMUL %0d vl %0d",
                       ctx,
                       ordered ? "vloxei" : "vluxei",
                       sew,
                       ieew,
                       lmul,
                       vl
                       ));
      if (index_lmul < 1) index_lmul = 1;
      add(ctx, rvv::vsetvli(5, 10, ieew, index_lmul), vlmax(ieew, index_lmul));
      add(ctx, rvv::vle(ieew, vs2, 11), index_at);
      add(ctx, rvv::vsetvli(5, 10, sew, lmul), vl);
      add(ctx, gather, table_at);
      add(ctx, rvv::vse(sew, vd, 12), out);
    endfunction
  endclass

  // Gathers at both SEWs, both index EEWs, LMUL 1 and 8, ordered and unordered
  class sph_test_gather_forms extends sph_test_gather_base;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned index_at = base;
      longint unsigned table_at = base + TableOffset;
      longint unsigned out = base + 64'h4_0000;
      int forms[$][3] = '{
          '{64, 64, 1},
          '{64, 64, 8},
          '{64, 32, 1},
          '{64, 32, 8},
          '{32, 32, 1},
          '{32, 32, 8},
          '{32, 64, 1},
          '{32, 64, 4}
      };
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      preload_bytes(table_at, TableBytes);
      preload_fp(base + 64'h5_0000, 64, vlmax(64, 8));

      foreach (forms[f]) begin
        int sew = forms[f][0];
        int ieew = forms[f][1];
        int lmul = forms[f][2];
        longint unsigned vl = vlmax(sew, lmul);
        if (f % 3 == 2) vl = vl - longint'($urandom_range(int'(vl / 2), 1));
        preload_indices(index_at, ieew, sew, vlmax(sew, lmul));

        // Fill the destination so that the tail is checked
        add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
        add(0, rvv::vle(64, 16, 11), base + 64'h5_0000);
        add_gather(0, sew, ieew, lmul, vl, index_at, table_at, out, f % 2);
        index_at += group_bytes(8);
        out += group_bytes(8);
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // A gather that leaves the window mid-vector, resumed from vstart once the window grows
  class sph_test_gather_fault_resume extends sph_test_gather_base;
    int expected_traps;
    longint unsigned bounds[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_case(int sew, int ieew, int lmul, longint unsigned index_at,
                           longint unsigned table_at, longint unsigned far, longint unsigned out);
      longint unsigned count = vlmax(sew, lmul);
      longint unsigned bad = count / 2 + longint'($urandom_range(int'(count / 4), 0));
      preload_indices(index_at, ieew, sew, count);
      preload_elem(index_at + bad * (ieew / 8), ieew, far - table_at);
      sph_tb_log::info(
          $sformatf(
          "SEW %0d index EEW %0d LMUL %0d: element %0d leaves the window", sew, ieew, lmul, bad));
      add_gather(0, sew, ieew, lmul, count, index_at, table_at, out);
      expected_traps++;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_at = base + TableOffset;
      longint unsigned first = base + 64'h8_0000;
      mem_extended_legal = 1;
      use_ctx(0, base, first);
      bounds = '{base + WinSize, base + WinSize + 64'h1000};
      preload_bytes(table_at, TableBytes);
      preload_bytes(first, 64'h100);
      preload_bytes(base + WinSize, 64'h100);

      // The younger vsetvli is decoded before the trap and must be undone by the flush
      add_case(64, 64, 8, base, table_at, first + 64'h40, base + 64'h4_0000);
      add(0, rvv::vsetvli(5, 10, 32, 1), 7);
      add(0, rvv::vadd_vv(24, 16, 16));
      add(0, rvv::vse(32, 24, 12), base + 64'h6_0000);

      // The second case leaves the grown window
      add_case(32, 64, 4, base + 64'h1_0000, table_at, base + WinSize + 64'h80, base + 64'h5_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause == CauseLoadAccess && bounds.size() > 0) begin
        longint unsigned bound = bounds.pop_front();
        sph_tb_log::info($sformatf(
                         "context %0d: #%0d faulted at element %0d, bound now 0x%0h",
                         ctx,
                         index,
                         res.vstart,
                         bound
                         ));
        set_window(ctx, win_base[ctx], bound);
        resume = index;
      end else begin
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      end
    endtask

    virtual task final_checks();
      if (cores[0].traps != expected_traps)
        sph_tb_log::fail($sformatf("%0d traps seen, expected %0d", cores[0].traps, expected_traps));
    endtask
  endclass

  // Sorter input rate of a gather and a strided load with every ready high
  class sph_test_rate_gather_strided extends sph_test_gather_base;
    localparam int MinRatePct = 90;
    longint unsigned cycle;
    longint unsigned first[$];
    longint unsigned last[$];
    int groups[$];
    int moq_seen[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned index_at = base;
      longint unsigned table_at = base + TableOffset;
      longint unsigned count = vlmax(64, 8);
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      foreach (ports[p]) begin
        ports[p].lat_min   = 40;
        ports[p].lat_max   = 40;
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
      end
      foreach (cores[c]) begin
        cores[c].gap_pct = 0;
        cores[c].cmpl_ready_pct = 100;
      end

      // Each group of 16 indices falls in two lines, one on each port
      for (longint unsigned i = 0; i < count; i++) begin
        longint unsigned group = i / SorterWidth;
        longint unsigned line = group * 2 * InterleaveBytes + $urandom_range(
            1, 0
        ) * InterleaveBytes;
        preload_elem(index_at + 8 * i, 64, line + 8 * $urandom_range(7, 0));
      end
      preload_bytes(table_at, TableBytes);

      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vle(64, 8, 11), index_at);
    endfunction

    // Start each access once the one before has completed, so that the indices are in place
    // and the two accesses never share the sorter
    virtual task body();
      longint unsigned base = ctx_base(0);
      longint unsigned table_at = base + TableOffset;
      fork
        monitor();
      join_none
      start_cores();
      wait_cores();
      add(0, rvv::vluxei(64, 16, 11, 8), table_at);
      add(0, rvv::vse(64, 16, 12), base + 64'h4_0000);
      wait_cores();
      add(0, rvv::vlse(64, 24, 11, 12), table_at + 64'h8000, 8);
      add(0, rvv::vse(64, 24, 12), base + 64'h5_0000);
      add_dump(0, base + WinSize - dump_bytes());
      wait_cores();
    endtask

    // Count the groups that the sorter takes, one access per memory-order entry in a row
    task monitor();
      int moq;
      forever begin
        @(posedge vif.clk);
        cycle = sph_tb_log::cycle;
        if (sph_tb.u_dut.u_lsq.lsq_isc_valid_o && sph_tb.u_dut.u_lsq.isc_lsq_ready_i
            && !sph_tb.u_dut.u_lsq.lsq_isc_o.store) begin
          moq = int'(sph_tb.u_dut.u_lsq.lsq_isc_o.tag[MoqW-1:0]);
          if (moq_seen.size() == 0 || moq_seen[$] != moq) begin
            moq_seen.push_back(moq);
            first.push_back(cycle);
            last.push_back(cycle);
            groups.push_back(0);
          end
          last[$] = cycle;
          groups[$]++;
        end
      end
    endtask

    virtual task final_checks();
      string names [2] = '{"vluxei64", "vlse64"};
      string checks[2] = '{"gather_group_rate", "strided_group_rate"};
      if (groups.size() != 2) begin
        sph_tb_log::fail($sformatf("%0d accesses seen at the sorter, expected 2", groups.size()));
        return;
      end
      foreach (groups[a]) begin
        longint unsigned span = last[a] - first[a] + 1;
        int rate = int'(100 * groups[a] / span);
        sph_tb_log::info(
            $sformatf(
            "%s: %0d groups in %0d cycles, sorter input rate %0d%%", names[a], groups[a], span, rate
            ));
        if (rate < MinRatePct)
          sph_tb_log::miss(checks[a], $sformatf(
                           "%s sorter input rate %0d%% is below %0d%%", names[a], rate, MinRatePct
                           ));
      end
    endtask
  endclass

  // SpMV-like loops behind gathers on several contexts with the read trackers contended
  class sph_test_early_dispatched_deadlock extends sph_test_gather_base;
    localparam int Rounds = 3;
    localparam longint unsigned CycleBound = 60000;
    int contexts;
    longint unsigned start_cycle;

    function new(string name, virtual sph_tb_if vif, int contexts);
      super.new(name, vif);
      this.contexts = contexts;
    endfunction

    virtual function void build();
      mem_extended_legal = 1;
      for (int c = 0; c < contexts; c++) begin
        longint unsigned base = ctx_base(c);
        longint unsigned table_at = base + TableOffset;
        use_ctx(c, base, base + WinSize);
        preload_bytes(table_at, TableBytes);
        add(c, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
        for (int r = 0; r < Rounds; r++) begin
          longint unsigned index_at = base + r * group_bytes(8);
          longint unsigned values_at = base + 64'h4_0000 + r * group_bytes(8);
          longint unsigned out = base + 64'h8_0000 + r * group_bytes(8);
          preload_indices(index_at, 64, 64, vlmax(64, 8));
          preload_fp(values_at, 64, vlmax(64, 8));
          add(c, rvv::vle(64, 8, 11), index_at);
          add(c, rvv::vluxei(64, 16, 11, 8), table_at);
          add(c, rvv::vle(64, 24, 11), values_at);
          add(c, rvv::vle(64, 0, 11), values_at);
          add(c, rvv::vadd_vv(16, 16, 24));
          add(c, rvv::vse(64, 16, 12), out);
        end
        add_dump(c, base + WinSize - dump_bytes());
      end
      watchdog.limit = 4 * CycleBound;
      sph_tb_log::info($sformatf("%0d contexts, cycle bound %0d", contexts, CycleBound));
    endfunction

    // Take the smallest read-tracker minimum and the largest cap on every context
    virtual task body();
      for (int c = 0; c < contexts; c++) begin
        apb.write(ctx_reg(c, 12'h020), {16'b0, 8'(NumRdTrk - NumCtx * 8), 8'd8});
      end
      start_cycle = sph_tb_log::cycle;
      super.body();
    endtask

    virtual task final_checks();
      longint unsigned cycles = sph_tb_log::cycle - start_cycle;
      sph_tb_log::info($sformatf("all contexts finished in %0d cycles", cycles));
      if (cycles > CycleBound)
        sph_tb_log::fail($sformatf("%0d cycles exceed the bound of %0d", cycles, CycleBound));
    endtask
  endclass

  // Whole-register loads ignore vl and vtype, and vstart still applies
  class sph_test_whole_reg_loads extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base + 64'h1_0000;
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      preload_bytes(src, 4 * group_bytes(8));

      sph_tb_log::info("vl<n>re<eew>.v with vl 3 at SEW 64, then with vstart 5, then under vill");
      add(0, rvv::vsetvli(5, 10, 64, 1), 3);
      add(0, rvv::vlre(8, 64, 8, 11), src);
      add(0, rvv::vlre(4, 32, 16, 11), src + group_bytes(8));
      add(0, rvv::vlre(2, 64, 24, 11), src + group_bytes(8) + group_bytes(4));
      add(0, rvv::csrw(CsrVstart, 14), 5);
      add(0, rvv::vlre(1, 32, 30, 11), src + 2 * group_bytes(8));
      add(0, rvv::vsetvl(5, 10, 13), 4, 64'h7f);
      add(0, rvv::vlre(1, 64, 31, 11), src + 3 * group_bytes(8));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Masked gathers, strided and unit-stride loads at both SEWs
  class sph_test_masked_loads extends sph_test_gather_base;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Load a random mask into v0 and old values into the destination group
    function void add_mask_and_old(longint unsigned mask_at, longint unsigned old_at);
      preload_bytes(mask_at, group_bytes(1));
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), mask_at);
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 16, 11), old_at);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_at = base + TableOffset;
      longint unsigned out = base + 64'h4_0000;
      longint unsigned old_at = base + 64'h6_0000;
      int sew_list[4] = '{64, 32, 32, 64};
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      preload_bytes(table_at, TableBytes);
      preload_fp(old_at, 64, vlmax(64, 8));

      foreach (sew_list[f]) begin
        int sew = sew_list[f];
        int lmul = (f % 2 == 0) ? 8 : 1;
        longint unsigned vl = vlmax(sew, lmul) - longint'($urandom_range(5, 0));
        preload_indices(base + f * group_bytes(8), sew, sew, vlmax(sew, lmul));
        sph_tb_log::info($sformatf("masked loads at SEW %0d LMUL %0d vl %0d", sew, lmul, vl));

        add_mask_and_old(base + 64'h7_0000 + f * group_bytes(1), old_at);
        add(0, rvv::vsetvli(5, 10, sew, lmul), vlmax(sew, lmul));
        add(0, rvv::vle(sew, 8, 11), base + f * group_bytes(8));
        add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
        add(0, rvv::vluxei(sew, 16, 11, 8, 1'b0), table_at);
        add(0, rvv::vse(sew, 16, 12), out);
        out += group_bytes(8);

        add_mask_and_old(base + 64'h7_8000 + f * group_bytes(1), old_at);
        add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
        add(0, rvv::vlse(sew, 16, 11, 12, 1'b0), table_at + 64'h100, 3 * sew / 8);
        add(0, rvv::vse(sew, 16, 12), out);
        out += group_bytes(8);

        add_mask_and_old(base + 64'h7_c000 + f * group_bytes(1), old_at);
        add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
        add(0, rvv::vle(sew, 16, 11, 1'b0), table_at + 64'h40);
        add(0, rvv::vse(sew, 16, 12), out);
        out += group_bytes(8);
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Gathers and strided loads behind older stores, overlapping and apart
  class sph_test_loads_after_stores extends sph_test_gather_base;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_at = base + TableOffset;
      longint unsigned values_at = base + 64'h6_0000;
      longint unsigned out = base + 64'h4_0000;
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      preload_bytes(table_at, TableBytes);
      preload_fp(values_at, 64, vlmax(64, 8));

      // Indices of the first round fall in the part of the table that the store rewrites
      preload_indices(base, 64, 64, vlmax(64, 8), group_bytes(8));
      preload_indices(base + group_bytes(8), 64, 64, vlmax(64, 8));
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vle(64, 24, 11), values_at);
      for (int round = 0; round < 2; round++) begin
        sph_tb_log::info($sformatf("round %0d: store, gather and strided load", round));
        add(0, rvv::vse(64, 24, 11), round == 0 ? table_at : base + 64'h8_0000);
        add(0, rvv::vluxei(64, 16, 11, 8), table_at);
        add(0, rvv::vse(64, 16, 12), out);
        add(0, rvv::vlse(64, 16, 11, 12), table_at + 64'h8, 24);
        add(0, rvv::vse(64, 16, 12), out + group_bytes(8));
        add(0, rvv::vle(64, 8, 11), base + group_bytes(8));
        add(0, rvv::vadd_vv(24, 24, 24));
        out += 2 * group_bytes(8);
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Fault-only-first loads with SLVERR mid-vector, which trims vl, and at element 0, which traps
  class sph_test_fof_bus_error extends sph_tb_test;
    longint unsigned first_line;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base + 64'h1_0000;
      longint unsigned count = vlmax(64, 8);
      longint unsigned middle = count / 2 + longint'($urandom_range(7, 0));
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      preload_fp(src, 64, 2 * count);
      add_read_error((src + 8 * middle) & ~64'(LineBytes - 1), AxiRespSlverr);
      first_line = src + 8 * count;
      add_read_error(first_line, AxiRespSlverr);
      sph_tb_log::info($sformatf("vle64ff: SLVERR at element %0d, then at element 0", middle));

      // The element after the trimmed vl must see the new vl
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vleff(64, 8, 11), src);
      add(0, rvv::vse(64, 8, 12), base + 64'h4_0000);
      add(0, rvv::vleff(64, 16, 11), first_line);
      add(0, rvv::vse(64, 16, 12), base + 64'h5_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    // Clear the error line of the element-0 fault and go on with the next instruction
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause != CauseLoadAccess || res.vstart != 0)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      remove_read_error(first_line);
      resume = index + 1;
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_gather_forms gather_forms;
    sph_test_gather_fault_resume gather_fault_resume;
    sph_test_rate_gather_strided rate_gather_strided;
    sph_test_early_dispatched_deadlock early_dispatched_deadlock;
    sph_test_whole_reg_loads whole_reg_loads;
    sph_test_masked_loads masked_loads;
    sph_test_loads_after_stores loads_after_stores;
    sph_test_fof_bus_error fof_bus_error;
    case (name)
      "gather_forms": begin
        gather_forms = new(name, vif);
        return gather_forms;
      end
      "gather_fault_resume": begin
        gather_fault_resume = new(name, vif);
        return gather_fault_resume;
      end
      "rate_gather_strided": begin
        rate_gather_strided = new(name, vif);
        return rate_gather_strided;
      end
      "early_dispatched_deadlock": begin
        early_dispatched_deadlock = new(name, vif, NumCtx);
        return early_dispatched_deadlock;
      end
      "early_dispatched_deadlock_two": begin
        early_dispatched_deadlock = new(name, vif, 2);
        return early_dispatched_deadlock;
      end
      "whole_reg_loads": begin
        whole_reg_loads = new(name, vif);
        return whole_reg_loads;
      end
      "masked_loads": begin
        masked_loads = new(name, vif);
        return masked_loads;
      end
      "loads_after_stores": begin
        loads_after_stores = new(name, vif);
        return loads_after_stores;
      end
      "fof_bus_error": begin
        fof_bus_error = new(name, vif);
        return fof_bus_error;
      end
      default: return null;
    endcase
  endfunction

endpackage
