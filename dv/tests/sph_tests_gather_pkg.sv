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
      model.mem_extended_legal = 1;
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
      model.mem_extended_legal = 1;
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

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_gather_forms gather_forms;
    sph_test_gather_fault_resume gather_fault_resume;
    case (name)
      "gather_forms": begin
        gather_forms = new(name, vif);
        return gather_forms;
      end
      "gather_fault_resume": begin
        gather_fault_resume = new(name, vif);
        return gather_fault_resume;
      end
      default: return null;
    endcase
  endfunction

endpackage
