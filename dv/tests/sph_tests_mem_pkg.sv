// Memory access tests

package sph_tests_mem_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Shared helpers of the memory tests
  class sph_mem_test extends sph_tb_test;

    // Register groups: data in v8, indices in v16, store data in v24
    localparam int DataReg = 8;
    localparam int IndexReg = 16;
    localparam int StoreReg = 24;

    // Areas inside each context's window
    localparam longint unsigned OldArea = 64'h0_0000;
    localparam longint unsigned IndexArea = 64'h1_0000;
    localparam longint unsigned TableArea = 64'h4_0000;
    localparam longint unsigned OutArea = 64'h8_0000;

    longint unsigned index_next[NumCtx];
    longint unsigned out_next  [NumCtx];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      mem_extended_legal = 1;
      foreach (index_next[c]) begin
        index_next[c] = ctx_base(c) + IndexArea;
        out_next[c]   = ctx_base(c) + OutArea;
      end
    endfunction

    // Memory timing of this test
    function void set_latency(int lat_min, int lat_max, int b_min = -1, int b_max = -1,
                              int interleave = 20);
      int ready = $urandom_range(95, 40);
      int valid = $urandom_range(95, 50);
      foreach (ports[p]) begin
        ports[p].lat_min = lat_min;
        ports[p].lat_max = lat_max;
        ports[p].b_lat_min = b_min;
        ports[p].b_lat_max = b_max;
        ports[p].interleave_pct = interleave;
        ports[p].ready_pct = ready;
        ports[p].valid_pct = valid;
      end
      sph_tb_log::info($sformatf("AXI ready %0d%% and R and B valid %0d%% of cycles", ready, valid
                       ));
      sph_tb_log::info($sformatf(
                       "memory latency %0d to %0d cycles, B %0d to %0d, %0d%% R interleave",
                       lat_min,
                       lat_max,
                       b_min < 0 ? lat_min : b_min,
                       b_min < 0 ? lat_max : b_max,
                       interleave
                       ));
    endfunction

    static function int index_lmul(int eew, longint unsigned count);
      int lmul = 1;
      while (lmul < 8 && longint'(lmul) * Vlen / eew < count) lmul *= 2;
      return lmul;
    endfunction

    // Write indices to memory and load them into a register group at their own EEW
    function void add_index_load(int ctx, int vreg, int eew, ref longint unsigned values[$]);
      longint unsigned addr = index_next[ctx];
      int lmul = index_lmul(eew, values.size());
      foreach (values[i]) preload_elem(addr + i * (eew / 8), eew, values[i]);
      index_next[ctx] = (addr + values.size() * (eew / 8) + 63) & ~64'd63;
      add(ctx, rvv::vsetvli(5, 10, eew, lmul), values.size());
      add(ctx, rvv::vle(eew, vreg, 11), addr);
    endfunction

    // Fill every register of a context with known values
    function void add_register_init(int ctx, longint unsigned addr = 0);
      if (addr == 0) addr = ctx_base(ctx) + OldArea;
      preload_bytes(addr, dump_bytes());
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int group = 0; group < 4; group++)
      add(ctx, rvv::vle(64, group * 8, 11), addr + group * group_bytes(8));
    endfunction

    // Store a register group whole, at VLMAX of its SEW and LMUL
    function void add_group_store(int ctx, int vreg, int sew, int lmul);
      add(ctx, rvv::vsetvli(5, 10, sew, lmul), vlmax(sew, lmul));
      add(ctx, rvv::vse(sew, vreg, 11), out_next[ctx]);
      out_next[ctx] += group_bytes(lmul);
    endfunction

    function longint unsigned take_out(int ctx, longint unsigned bytes);
      longint unsigned addr = out_next[ctx];
      out_next[ctx] = (addr + bytes + 63) & ~64'd63;
      return addr;
    endfunction

    // Byte offsets of elements of a given size, mostly spread, partly on recent lines
    static function void random_offsets(longint unsigned count, int size, longint unsigned slots,
                                        int dup_pct, int near_pct, ref longint unsigned values[$]);
      values.delete();
      for (longint unsigned i = 0; i < count; i++) begin
        int pick = $urandom_range(99, 0);
        longint unsigned slot;
        if (i > 0 && pick < dup_pct) begin
          values.push_back(values[$urandom_range(int'(i)-1, 0)]);
          continue;
        end
        slot = {$urandom, $urandom} % slots;
        if (i > 0 && pick < dup_pct + near_pct) begin
          slot = (values[i-1] / size + $urandom_range(64 / size - 1, 0)) % slots;
        end
        values.push_back(slot * size);
      end
    endfunction

    // Element count of a random vl, VLMAX a third of the time
    static function longint unsigned random_vl(int sew, int lmul);
      longint unsigned max = vlmax(sew, lmul);
      if ($urandom_range(2, 0) == 0) return max;
      return longint'($urandom_range(int'(max), 1));
    endfunction

    // Writes seen on every port
    function longint unsigned total_writes();
      longint unsigned count = 0;
      foreach (ports[p]) count += ports[p].writes;
      return count;
    endfunction

    // Run the programs through the reference alone, to check the tests themselves
    task dry_run();
      for (int c = 0; c < NumCtx; c++) begin
        int index = 0;
        if (!ctx_used[c]) continue;
        while (index < cores[c].prog.size()) begin
          sph_ref_result_t res = model.execute(c, cores[c].prog[index]);
          if (res.fof_vl_valid)
            sph_tb_log::info($sformatf("context %0d: #%0d trims vl to %0d", c, index, res.fof_vl));
          if (res.trap) begin
            int resume = index + 1;
            on_trap(c, index, res, resume);
            index = resume;
          end else begin
            index++;
          end
        end
        sph_tb_log::info($sformatf("context %0d: %0d instructions run on the reference", c, index));
      end
      final_checks();
      sph_tb_log::pass();
    endtask

    function bit dry();
      return $test$plusargs("dry_run");
    endfunction

    virtual task body();
      if (dry()) dry_run();
      start_cores();
      wait_cores();
    endtask

    task wait_program(int ctx, int limit);
      int waited = 0;
      while (!cores[ctx].done()) begin
        @(posedge vif.clk);
        waited++;
        if (waited > limit)
          sph_tb_log::fail(
              $sformatf(
              "context %0d did not finish within %0d cycles: %s", ctx, limit, outstanding()));
      end
    endtask
  endclass

  // Every indexed form at both index EEWs, both SEWs and LMUL 1 to 8
  class sph_test_indexed_forms extends sph_mem_test;
    bit store;
    static bit ordered_list[2] = '{0, 1};
    static int eew_list[2] = '{32, 64};

    function new(string name, virtual sph_tb_if vif, bit store);
      super.new(name, vif);
      this.store = store;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_addr = base + TableArea;
      longint unsigned table_bytes = 64'h1_0000;
      longint unsigned dest = table_addr;
      int cases = 0;

      use_ctx(0, base, base + WinSize);
      set_latency($urandom_range(120, 40), $urandom_range(300, 150));
      if (!store) preload_bytes(table_addr, table_bytes);
      add_register_init(0);

      foreach (ordered_list[o]) begin
        foreach (eew_list[e]) begin
          foreach (eew_list[s]) begin
            for (int lmul = 1; lmul <= 8; lmul *= 2) begin
              bit ordered = ordered_list[o];
              int index_eew = eew_list[e];
              int sew = eew_list[s];
              longint unsigned vl = random_vl(sew, lmul);
              longint unsigned slots;
              longint unsigned offsets[$];
              if (index_eew * lmul / sew > 8) continue;

              // Indices over the table, or over a fresh area for a scatter
              slots = store ? 2 * vl + 8 : table_bytes / (sew / 8);
              random_offsets(vl, sew / 8, slots, store ? 4 : 8, store ? 10 : 40, offsets);
              add_index_load(0, IndexReg, index_eew, offsets);
              add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
              sph_tb_log::info($sformatf(
                               "%s%0d, SEW %0d, LMUL %0d, vl %0d",
                               store ? (ordered ? "vsoxei" : "vsuxei") :
                                   (ordered ? "vloxei" : "vluxei"),
                               index_eew,
                               sew,
                               lmul,
                               vl
                               ));
              if (store) begin
                add(0, ordered ? rvv::vsoxei(index_eew, StoreReg, 11, IndexReg) : rvv::vsuxei(
                    index_eew, StoreReg, 11, IndexReg), dest);
                dest = (dest + slots * (sew / 8) + 63) & ~64'd63;
              end else begin
                add(0, ordered ? rvv::vloxei(index_eew, DataReg, 11, IndexReg) : rvv::vluxei(
                    index_eew, DataReg, 11, IndexReg), table_addr);
                add_group_store(0, DataReg, sew, lmul);
              end
              cases++;
            end
          end
        end
      end
      sph_tb_log::info($sformatf("%0d indexed cases", cases));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Strided stores with positive, negative, zero and line-sized strides
  class sph_test_strided_store extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint signed steps[9] = '{1, 2, 3, 8, 9, -1, -5, 0, 33};
      int lmuls[9] = '{8, 2, 8, 8, 1, 2, 4, 8, 2};
      use_ctx(0, base, base + WinSize);
      set_latency(40, 200);
      add_register_init(0);

      foreach (steps[k]) begin
        for (int sew = 32; sew <= 64; sew += 32) begin
          int lmul = lmuls[k];
          longint unsigned vl = random_vl(sew, lmul);
          longint signed stride = steps[k] * (sew / 8);
          longint unsigned span = (stride < 0 ? -stride : stride) * vl + sew / 8;
          longint unsigned start = take_out(0, span + 64) + 64'($urandom_range(7, 0) * (sew / 8));
          if (stride < 0) start += span - sew / 8;
          sph_tb_log::info(
              $sformatf(
              "vsse%0d, LMUL %0d, vl %0d, stride %0d at 0x%0h", sew, lmul, vl, stride, start));
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
          add(0, rvv::vsse(sew, StoreReg, 11, 12), start, stride);

          // Read it back with the strided load as well
          add(0, rvv::vlse(sew, DataReg, 11, 12), start, stride);
          add_group_store(0, DataReg, sew, lmul);
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Masked unit-stride, strided, indexed and fault-only-first loads and stores
  class sph_test_masked_mem extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_addr = base + TableArea;
      longint unsigned mask_addr = base + IndexArea - 64'h1000;
      use_ctx(0, base, base + WinSize);
      set_latency(40, 160);
      preload_bytes(table_addr, 64'h1_0000);
      preload_bytes(mask_addr, Vlen / 8);
      add_register_init(0);
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), mask_addr);

      for (int sew = 32; sew <= 64; sew += 32) begin
        for (int lmul = 1; lmul <= 8; lmul *= 4) begin
          longint unsigned vl = random_vl(sew, lmul);
          longint unsigned offsets[$];
          int index_eew = (lmul == 8 && sew == 32) ? 32 : 96 - sew;
          longint signed stride = (sew / 8) * ($urandom_range(1, 0) ? 3 : -2);
          longint unsigned span = vl * 3 * (sew / 8);
          longint unsigned strided_at = take_out(0, 2 * span + 64) + span;
          sph_tb_log::info($sformatf("masked forms at SEW %0d, LMUL %0d, vl %0d", sew, lmul, vl));

          random_offsets(vl, sew / 8, 64'h2000 / (sew / 8), 5, 30, offsets);
          add_index_load(0, IndexReg, index_eew, offsets);
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);

          // Loads into known old values, each stored whole
          add(0, rvv::vle(sew, DataReg, 11, 0), table_addr + 64'h100);
          add_group_store(0, DataReg, sew, lmul);
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
          add(0, rvv::vlse(sew, DataReg, 11, 12, 0), table_addr + 64'h8000, stride * 2);
          add_group_store(0, DataReg, sew, lmul);
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
          add(0, rvv::vluxei(index_eew, DataReg, 11, IndexReg, 0), table_addr);
          add_group_store(0, DataReg, sew, lmul);
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
          add(0, rvv::vloxei(index_eew, DataReg, 11, IndexReg, 0), table_addr);
          add_group_store(0, DataReg, sew, lmul);
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
          add(0, rvv::vleff(sew, DataReg, 11, 0), table_addr + 64'h40);
          add_group_store(0, DataReg, sew, lmul);

          // Stores over the area the unmasked elements leave alone
          add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
          add(0, rvv::vse(sew, StoreReg, 11, 0), take_out(0, vl * (sew / 8)));
          add(0, rvv::vsse(sew, StoreReg, 11, 12, 0), strided_at, stride);
          add(0, rvv::vsuxei(index_eew, StoreReg, 11, IndexReg, 0), take_out(0, 64'h2000));
          add(0, rvv::vsoxei(index_eew, StoreReg, 11, IndexReg, 0), take_out(0, 64'h2000));
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Whole-register and mask loads and stores with vl below VLMAX
  class sph_test_whole_mask extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base + TableArea;
      int counts[4] = '{1, 2, 4, 8};
      use_ctx(0, base, base + WinSize);
      set_latency(40, 120);
      preload_bytes(src, 8 * group_bytes(8));
      add_register_init(0);

      // vl far below VLMAX must not shorten them
      add(0, rvv::vsetvli(5, 10, 64, 1), 3);
      foreach (counts[i]) begin
        int n = counts[i];
        int eew = i % 2 ? 32 : 64;
        int vreg = 8 * (i % 2 + 1);
        sph_tb_log::info($sformatf("vl%0dre%0d.v and vs%0dr.v with vl 3", n, eew, n));
        add(0, rvv::vlre(n, eew, vreg, 11), src + i * group_bytes(8));
        add(0, rvv::vsr(n, vreg, 11), take_out(0, group_bytes(n)));
      end

      // vstart still applies
      add(0, rvv::csrw(CsrVstart, 14), 5);
      add(0, rvv::vlre(2, 64, 2, 11), src + 64'h40);
      add(0, rvv::csrw(CsrVstart, 14), 17);
      add(0, rvv::vsr(4, 4, 11), take_out(0, group_bytes(4)));
      add(0, rvv::vsr(2, 2, 11), take_out(0, group_bytes(2)));

      // Mask loads and stores cover ceil(vl / 8) bytes
      add(0, rvv::vsetvli(5, 10, 64, 1), 37);
      add(0, rvv::vlm(0, 11), src + 64'h1000);
      add(0, rvv::vsm(0, 11), take_out(0, 64));
      add(0, rvv::vle(64, 8, 11, 0), src + 64'h2000);
      add(0, rvv::vsetvli(5, 10, 32, 8), vlmax(32, 8) - 9);
      add(0, rvv::vlm(3, 11), src + 64'h3000);
      add(0, rvv::vsm(3, 11), take_out(0, 256));
      add(0, rvv::vsm(3, 11), take_out(0, 256) + 5);
      add(0, rvv::vsetvli(5, 10, 32, 1), 0);
      add(0, rvv::vlm(5, 11), src + 64'h4000);
      add(0, rvv::vsm(5, 11), take_out(0, 64));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vsm.v over a filled area, with vl not a multiple of 8 or 32
  class sph_test_mask_store_tail extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned area = base + OutArea;
      longint unsigned max = vlmax(32, 8);
      longint unsigned lengths[$] = '{1, 9, 37, 71, 100, max / 2 + 13, max - 3, max};
      int slot = 0;
      use_ctx(0, base, base + WinSize);
      set_latency(40, 120);
      add_register_init(0);
      preload_bytes(area, 64'h2000);

      // Store each mask register at a byte offset into its own filled slot
      foreach (lengths[i]) begin
        longint unsigned vl = lengths[i];
        longint unsigned addr = area + slot * 64'h100 + (i % 4) * 3;
        int vreg = (i * 5) % 32;
        sph_tb_log::info(
            $sformatf(
            "vsm.v v%0d with vl %0d writes %0d bytes at 0x%0h", vreg, vl, (vl + 7) / 8, addr));
        add(0, rvv::vsetvli(5, 10, 32, 8), vl);
        add(0, rvv::vsm(vreg, 11), addr);
        slot++;
      end

      // Bytes below vstart stay as they were
      add(0, rvv::vsetvli(5, 10, 64, 1), 61);
      add(0, rvv::csrw(CsrVstart, 14), 3);
      add(0, rvv::vsm(7, 11), area + slot * 64'h100 + 1);
      slot++;
      add(0, rvv::csrw(CsrVstart, 14), 6);
      add(0, rvv::vsm(9, 11), area + slot * 64'h100);
      slot++;

      // Nothing is written for vl 0 or vstart at or past ceil(vl / 8)
      add(0, rvv::vsetvli(5, 10, 64, 1), 0);
      add(0, rvv::vsm(11, 11), area + slot * 64'h100);
      add(0, rvv::vsetvli(5, 10, 64, 1), 17);
      add(0, rvv::csrw(CsrVstart, 14), 3);
      add(0, rvv::vsm(12, 11), area + slot * 64'h100);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vlm.v into v0 as the mask of a vadd, with vl not a multiple of 8
  class sph_test_mask_load_vadd extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned masks = base + TableArea;
      struct {
        int sew;
        int lmul;
        longint unsigned vl;
      } cases[$];
      use_ctx(0, base, base + WinSize);
      set_latency(40, 160);
      add_register_init(0);
      preload_bytes(masks, 64'h1000);
      cases.push_back('{64, 8, vlmax(64, 8) - 5});
      cases.push_back('{32, 8, vlmax(32, 8)});
      cases.push_back('{32, 4, 77});
      cases.push_back('{64, 2, 13});
      cases.push_back('{32, 1, 3});

      // Load the mask, then add under it at once
      foreach (cases[i]) begin
        int dst = (i % 2) ? 16 : 24;
        sph_tb_log::info($sformatf(
                         "vlm.v v0 with vl %0d at SEW %0d LMUL %0d, then vadd.vv under v0",
                         cases[i].vl,
                         cases[i].sew,
                         cases[i].lmul
                         ));
        add(0, rvv::vsetvli(5, 10, cases[i].sew, cases[i].lmul), cases[i].vl);
        add(0, rvv::vlm(0, 11), masks + i * 64'h100);
        add(0, rvv::vadd_vv(dst, 8, dst, 0), 0);
        add_group_store(0, dst, cases[i].sew, cases[i].lmul);
      end

      // A mask load at a vstart inside a word keeps the bytes below it
      add(0, rvv::vsetvli(5, 10, 64, 1), 45);
      add(0, rvv::csrw(CsrVstart, 14), 2);
      add(0, rvv::vlm(0, 11), masks + 64'h800);
      add(0, rvv::vadd_vv(24, 8, 24, 0), 0);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vs<n>r.v for every n with vl 1 at SEW 32
  class sph_test_whole_store_vl1 extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int counts[4] = '{1, 2, 4, 8};
      use_ctx(0, base, base + WinSize);
      set_latency(40, 200);
      add_register_init(0);
      add(0, rvv::vsetvli(5, 10, 32, 1), 1);

      // Every byte of the group is written whatever vl is
      foreach (counts[i]) begin
        int n = counts[i];
        int vreg = (n == 8) ? 8 : n * (i + 1);
        sph_tb_log::info($sformatf("vs%0dr.v v%0d with vl 1 at SEW 32", n, vreg));
        add(0, rvv::vsr(n, vreg, 11), take_out(0, group_bytes(n)));
      end
      add(0, rvv::vsetvli(5, 10, 32, 1), 1);
      add(0, rvv::vadd_vv(1, 2, 3), 0);
      add(0, rvv::vsr(1, 1, 11), take_out(0, group_bytes(1)));
    endfunction
  endclass

  // What a trap handler does before the core resumes
  typedef struct {
    int cause;
    longint unsigned vstart;
    longint unsigned error_line;
    longint unsigned new_bound;
    bit resume_here;
  } sph_mem_trap_plan_t;

  // Trap plans shared by the fault tests
  class sph_mem_fault_test extends sph_mem_test;
    sph_mem_trap_plan_t plans[$];
    int planned = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void plan(int cause, longint unsigned vstart, longint unsigned error_line,
                       longint unsigned new_bound, bit resume_here);
      sph_mem_trap_plan_t trap_plan;
      trap_plan.cause = cause;
      trap_plan.vstart = vstart;
      trap_plan.error_line = error_line;
      trap_plan.new_bound = new_bound;
      trap_plan.resume_here = resume_here;
      plans.push_back(trap_plan);
      planned++;
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      sph_mem_trap_plan_t trap_plan;
      if (plans.size() == 0)
        sph_tb_log::fail(
            $sformatf("unplanned trap of #%0d, cause %0d vstart %0d", index, res.cause, res.vstart
            ));
      trap_plan = plans.pop_front();
      if (res.cause != trap_plan.cause || res.vstart != trap_plan.vstart)
        sph_tb_log::fail($sformatf(
                         "trap of #%0d with cause %0d vstart %0d, planned cause %0d vstart %0d",
                         index,
                         res.cause,
                         res.vstart,
                         trap_plan.cause,
                         trap_plan.vstart
                         ));
      sph_tb_log::info($sformatf(
                       "context %0d: #%0d trapped with cause %0d at element %0d as planned",
                       ctx,
                       index,
                       res.cause,
                       res.vstart
                       ));
      if (trap_plan.error_line != 0) remove_read_error(trap_plan.error_line);
      if (trap_plan.new_bound != 0) set_window(ctx, win_base[ctx], trap_plan.new_bound);
      resume = trap_plan.resume_here ? index : index + 1;
    endtask

    virtual task final_checks();
      if (plans.size() != 0)
        sph_tb_log::fail($sformatf("%0d of %0d planned traps never came", plans.size(), planned));
    endtask
  endclass

  // Fault-only-first loads against window faults and read errors
  class sph_test_fof extends sph_mem_fault_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    static function longint unsigned line_of(longint unsigned addr);
      return addr & ~64'(LineBytes - 1);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bound = base + 64'hC_0000;
      longint unsigned src = base + TableArea;
      longint unsigned line;
      longint unsigned start;
      int fault;
      use_ctx(0, base, bound);
      set_latency(40, 200);
      preload_bytes(src, 64'h1_0000);
      preload_bytes(bound - 64'h1000, 64'h1000);
      add_register_init(0);

      // Window fault late in the group trims vl
      fault = int'(vlmax(64, 4)) - 28;
      sph_tb_log::info($sformatf("vle64ff with a window fault at element %0d", fault));
      add(0, rvv::vsetvli(5, 10, 64, 4), vlmax(64, 4));
      add(0, rvv::vleff(64, DataReg, 11), bound - fault * 8);
      add(0, rvv::vse(64, DataReg, 11), take_out(0, group_bytes(4)));
      add(0, rvv::csrr(6, CsrVl));
      add_group_store(0, DataReg, 64, 4);

      // Window fault at element 0 traps, then the window grows and the load runs again
      sph_tb_log::info("vle32ff with a window fault at element 0");
      add(0, rvv::vsetvli(5, 10, 32, 2), vlmax(32, 2) - 3);
      add(0, rvv::vleff(32, DataReg, 11), bound);
      plan(CauseLoadAccess, 0, 0, bound + 64'h1000, 1);
      preload_bytes(bound, 64'h1000);
      add_group_store(0, DataReg, 32, 2);

      // SLVERR on the line of element 37 trims vl to the first element of that line
      start = src + 64'h20;
      line  = line_of(start + 37 * 4);
      sph_tb_log::info("vle32ff with SLVERR in the middle");
      add_read_error(line, AxiRespSlverr);
      add(0, rvv::vsetvli(5, 10, 32, 8), vlmax(32, 8));
      add(0, rvv::vleff(32, DataReg, 11), start);
      add(0, rvv::vse(32, DataReg, 11), take_out(0, group_bytes(8)));
      add_group_store(0, DataReg, 32, 8);

      // DECERR on every line from element 200 of 512 on trims vl to 200
      fault = int'(vlmax(64, 8)) * 25 / 64 / 8 * 8;
      start = src + 64'hA000;
      sph_tb_log::info($sformatf("vle64ff with DECERR from element %0d on", fault));
      for (int line_index = fault / 8; line_index < int'(vlmax(64, 8)) / 8; line_index++)
      add_read_error(start + line_index * LineBytes, AxiRespDecerr);
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vleff(64, DataReg, 11), start);
      add(0, rvv::vse(64, DataReg, 11), take_out(0, group_bytes(8)));

      // DECERR at element 0 traps, then the line is cleared and the load runs again
      start = src + 64'h4000;
      sph_tb_log::info("vle64ff with DECERR at element 0");
      add_read_error(line_of(start), AxiRespDecerr);
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8) - 1);
      add(0, rvv::vleff(64, DataReg, 11), start);
      plan(CauseLoadAccess, 0, line_of(start), 0, 1);
      add(0, rvv::vse(64, DataReg, 11), take_out(0, group_bytes(8)));

      // DECERR on the line of a masked-off element 0 trims vl to 1
      start = src + 64'h8000;
      sph_tb_log::info("masked vle64ff with DECERR at element 1");
      add_read_error(line_of(start + 8), AxiRespDecerr);
      preload_bytes(base + IndexArea - 64'h1000, Vlen / 8);
      preload_elem(base + IndexArea - 64'h1000, 64, 64'hFFFF_FFFF_FFFF_FFFE);
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), base + IndexArea - 64'h1000);
      add(0, rvv::vleff(64, DataReg, 11, 0), start);
      add(0, rvv::csrr(6, CsrVl));
      add_group_store(0, DataReg, 64, 1);

      // A read error past the bound is never requested, and a clean load leaves vl alone
      sph_tb_log::info("vle64ff with a window fault ahead of a read error, then a clean one");
      add_read_error(bound + 64'h1000, AxiRespSlverr);
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::vleff(64, DataReg, 11), bound + 64'h1000 - 8 * 20);
      add(0, rvv::vleff(64, DataReg + 2, 11), src + 64'h100);
      add(0, rvv::csrr(6, CsrVl));
      add_group_store(0, DataReg, 64, 4);
      add_dump(0, bound - dump_bytes());
    endfunction
  endclass

  // A gather faulting mid-vector with younger work in flight, resumed from vstart
  class sph_test_gather_fault extends sph_mem_fault_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bound = base + 64'hC_0000;
      longint unsigned table_addr = base + TableArea;
      longint unsigned far_table = bound + 64'h1_0000;
      longint unsigned offsets[$];
      longint unsigned count = vlmax(64, 8);
      longint unsigned fault_at = count / 4 + 3;
      use_ctx(0, base, bound);
      set_latency(60, 250);
      cores[0].max_shadow = 6;
      cores[0].min_shadow = 3;
      preload_bytes(table_addr, 64'h1_0000);
      preload_bytes(far_table, 64'h100);
      add_register_init(0);

      // Element fault_at reaches past the bound
      random_offsets(count, 8, 64'h1_0000 / 8, 5, 20, offsets);
      offsets[fault_at] = far_table - table_addr + 64'h40;
      add_index_load(0, IndexReg, 64, offsets);
      sph_tb_log::info($sformatf("vluxei64 at LMUL 8 faulting at element %0d", fault_at));
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vluxei(64, DataReg, 11, IndexReg), table_addr);
      plan(CauseLoadAccess, fault_at, 0, far_table + 64'h1000, 1);

      // Younger work decoded before the trap, run again after the resume
      add(0, rvv::vsetvli(5, 10, 32, 1), 7);
      add(0, rvv::vadd_vv(StoreReg, DataReg, DataReg));
      add(0, rvv::vse(32, StoreReg, 11), take_out(0, 64));
      add_group_store(0, DataReg, 64, 8);

      // An ordered gather at SEW 32 with a misaligned element, skipped with vstart cleared
      random_offsets(vlmax(32, 4), 4, 64'h1_0000 / 4, 0, 50, offsets);
      offsets[45] += 2;
      add_index_load(0, IndexReg, 32, offsets);
      add(0, rvv::vsetvli(5, 10, 32, 4), vlmax(32, 4));
      add(0, rvv::vloxei(32, DataReg, 11, IndexReg), table_addr);
      plan(CauseLoadMisaligned, 45, 0, 0, 0);
      add(0, rvv::csrw(CsrVstart, 0));
      add_group_store(0, DataReg, 32, 4);

      // A masked-off element past the bound does not fault
      preload_bytes(base + IndexArea - 64'h1000, Vlen / 8);
      preload_elem(base + IndexArea - 64'h1000, 64, 64'hFFFF_FFFF_FFFF_FF7F);
      random_offsets(vlmax(64, 1), 8, 64'h1_0000 / 8, 0, 0, offsets);
      offsets[7] = 64'h10_0000_0000;
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), base + IndexArea - 64'h1000);
      add(0, rvv::vluxei(64, DataReg, 11, IndexReg, 0), table_addr);
      add_group_store(0, DataReg, 64, 1);
      add_dump(0, bound - dump_bytes());
    endfunction
  endclass

  // vs8r.v that crosses the window bound part way through its group
  class sph_test_whole_store_fault extends sph_mem_fault_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned reg_bytes = group_bytes(1);
      longint unsigned addr = take_out(0, group_bytes(8));
      longint unsigned fault_at = reg_bytes + reg_bytes / 2 + 8;
      use_ctx(0, base, addr + fault_at);
      set_latency(40, 160, 60, 300);
      cores[0].max_shadow = 6;
      cores[0].min_shadow = 3;
      preload_bytes(addr, group_bytes(8));
      add_register_init(0);

      // The bytes below the bound are written, and the store resumes there once it moves
      sph_tb_log::info($sformatf("vs8r.v v8 faulting at byte %0d of %0d", fault_at, group_bytes(8)
                       ));
      add(0, rvv::vsetvli(5, 10, 32, 2), 5);
      add(0, rvv::vsr(8, 8, 11), addr);
      plan(CauseStoreAccess, fault_at, 0, base + WinSize, 1);

      // Younger work decoded before the trap, run again after the resume
      add(0, rvv::vadd_vv(16, 8, 8), 0);
      add(0, rvv::vsr(2, 16, 11), take_out(0, group_bytes(8)));

      // A second fault at the first byte of a vstart inside a word, skipped
      add(0, rvv::csrw(CsrVstart, 14), 6);
      add(0, rvv::vsr(4, 4, 11), base + WinSize - 4);
      plan(CauseStoreAccess, 6, 0, 0, 0);
      add(0, rvv::csrw(CsrVstart, 0));
      add(0, rvv::vsr(1, 0, 11), take_out(0, group_bytes(1)));
      add_dump(0, base + WinSize - dump_bytes() - 64'h1000);
    endfunction
  endclass

  // Index rows written by an arithmetic step just before the gather that reads them
  class sph_test_index_rows extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_addr = base + TableArea;
      longint unsigned count = vlmax(64, 8);
      use_ctx(0, base, base + WinSize);
      set_latency(40, 300, -1, -1, 40);
      preload_bytes(table_addr, 64'h1_0000);
      add_register_init(0);
      for (int pass = 0; pass < 3; pass++) begin
        longint unsigned elements = base + IndexArea + pass * 64'h1000;
        for (longint unsigned i = 0; i < count; i++)
        preload_elem(elements + i * 4, 32, $urandom_range(64'h1_0000 / 8 - 1, 0));

        // Element numbers, scaled to byte offsets, then the gather at e64/m8
        add(0, rvv::vsetvli(5, 10, 32, 4), count);
        add(0, rvv::vle(32, 4, 11), elements);
        add(0, rvv::vsll_vi(4, 4, 3));
        add(0, rvv::vsetvli(5, 10, 64, 8), pass == 1 ? count - 37 : count);
        add(0, rvv::vluxei(32, DataReg, 11, 4), table_addr);
        add_group_store(0, DataReg, 64, 8);
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Indexed loads and stores that enter the station while their index rows are being written
  class sph_test_index_rows_racing extends sph_mem_test;
    // Fewer rounds on the large build, whose VLMAX rounds take four times as long to simulate
    localparam int Rounds = Small ? 24 : 8;
    localparam longint unsigned TableBytes = 64'h1_0000;
    localparam longint unsigned StoreTable = 64'h6_0000;
    localparam int SlotReg = 8;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned load_table = base + TableArea;
      longint unsigned store_table = base + StoreTable;
      longint unsigned count = vlmax(64, 8);
      watchdog.limit = 80000;
      use_ctx(0, base, base + WinSize);
      set_latency($urandom_range(80, 40), $urandom_range(200, 100));
      cores[0].gap_pct = $urandom_range(30, 0);
      preload_bytes(load_table, TableBytes);
      add_register_init(0);

      for (int round = 0; round < Rounds; round++) begin
        bit store = $urandom_range(1, 0);
        longint unsigned vl = random_vl(64, 8);
        int spacing = $urandom_range(3, 0);
        longint unsigned slots = index_next[0];
        index_next[0] += group_bytes(8);
        for (longint unsigned i = 0; i < count; i++)
        preload_elem(slots + i * 8, 64, $urandom_range(int'(TableBytes / 8) - 1, 0));
        sph_tb_log::info($sformatf(
                         "round %0d: %s vl %0d, %0d instructions between the index step and it",
                         round,
                         store ? "vsuxei64" : "vluxei64",
                         vl,
                         spacing
                         ));

        // Element numbers arrive from memory and are scaled to byte offsets row by row
        add(0, rvv::vsetvli(5, 10, 64, 8), vl);
        add(0, rvv::vle(64, SlotReg, 11), slots);
        add(0, rvv::vsll_vi(IndexReg, SlotReg, 3));
        for (int i = 0; i < spacing; i++) add(0, rvv::vadd_vi(0, 0, 1 + i));

        // Indexed access right behind, with the gathered group stored whole
        if (store) begin
          add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), store_table);
          add(0, rvv::vadd_vi(StoreReg, StoreReg, 3));
        end else begin
          add(0, rvv::vluxei(64, StoreReg, 11, IndexReg), load_table);
          add(0, rvv::vse(64, StoreReg, 12), take_out(0, group_bytes(8)));
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Indexed stores at every slot span while another context holds the shared store slots
  class sph_test_scatter_slots extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      longint unsigned base1 = ctx_base(1);
      longint unsigned dest = base0 + TableArea;
      int sews[4] = '{64, 64, 32, 32};
      int index_eews[4] = '{64, 32, 64, 32};
      int lmuls[4] = '{8, 2, 4, 8};
      use_ctx(0, base0, base0 + WinSize);
      use_ctx(1, base1, base1 + WinSize);
      set_latency(40, 100, 250, 300);
      add_register_init(0);
      add_register_init(1);

      // Long stores of the other context keep the shared slots busy
      add(1, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int i = 0; i < 12; i++)
      add(1, rvv::vse(64, 8 * (i % 4), 11), take_out(1, group_bytes(8)));
      add_dump(1, base1 + WinSize - dump_bytes());

      foreach (sews[k]) begin
        longint unsigned offsets[$];
        longint unsigned vl = vlmax(sews[k], lmuls[k]);
        random_offsets(vl, sews[k] / 8, 4 * vl, 3, 20, offsets);
        add_index_load(0, IndexReg, index_eews[k], offsets);
        add(0, rvv::vsetvli(5, 10, sews[k], lmuls[k]), vl);
        add(0, rvv::vsuxei(index_eews[k], 8, 11, IndexReg), dest);
        dest += 4 * vl * (sews[k] / 8);
      end
      add_dump(0, base0 + WinSize - dump_bytes());
    endfunction

    virtual task body();
      bit [31:0] slots = {19'h0, 5'(NumSdbSlots - 6), 8'd3};
      if (dry()) dry_run();
      for (int c = 0; c < 2; c++) apb.write(ctx_reg(c, 12'h28), slots);
      sph_tb_log::info($sformatf("store slots: minimum 3, cap %0d", NumSdbSlots - 6));
      start_cores();
      wait_cores();
    endtask
  endclass

  // Scatter corner cases: identical indices, duplicates across groups and micro-ops
  class sph_test_scatter_dups extends sph_mem_test;
    longint unsigned same_addr;
    longint unsigned same_addr32;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned dest = base + TableArea;
      longint unsigned offsets[$];
      longint unsigned count = vlmax(64, 8);
      use_ctx(0, base, base + WinSize);
      set_latency(40, 120, 40, 300);
      add_register_init(0);

      // Sixteen elements to one address make one write
      same_addr = dest + 64'h100;
      offsets.delete();
      repeat (16) offsets.push_back(64'h100);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 1), 16);
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), dest);
      same_addr32 = dest + 64'h204;
      offsets.delete();
      repeat (16) offsets.push_back(64'h204);
      add_index_load(0, IndexReg, 32, offsets);
      add(0, rvv::vsetvli(5, 10, 32, 1), 16);
      add(0, rvv::vsoxei(32, StoreReg, 11, IndexReg), dest);

      // Duplicates across sorter groups and micro-ops at LMUL 8
      dest += 64'h1000;
      random_offsets(count, 8, 4 * count, 0, 0, offsets);
      offsets[20] = offsets[3];
      offsets[count-1] = offsets[3];
      offsets[count/2+5] = offsets[17];
      offsets[100] = offsets[99];
      for (int i = 0; i < 16 && count / 4 + i * 16 < count; i++) offsets[count/4+i*16] = offsets[1];
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), dest);
      add(0, rvv::vluxei(64, DataReg, 11, IndexReg), dest);
      add_group_store(0, DataReg, 64, 8);

      // Every element to one address at LMUL 8, the last one wins
      dest += 64'h1000 + 4 * count * 8;
      offsets.delete();
      repeat (count) offsets.push_back(64'h48);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vsoxei(64, StoreReg, 11, IndexReg), dest);
      add(0, rvv::vle(64, DataReg, 11), dest + 64'h40);

      // SEW 32 with index EEW 64 and duplicates in the second index register
      dest += 64'h1000;
      random_offsets(vlmax(32, 4), 4, 64'h800, 10, 20, offsets);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 32, 4), vlmax(32, 4));
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), dest);
      add_group_store(0, DataReg, 64, 1);
    endfunction

    virtual task body();
      if (dry()) dry_run();
      start_cores();
      wait_cores();
      wait_quiet();
      if (mem.writes_of(same_addr) != 1 || mem.writes_of(same_addr + 7) != 1)
        sph_tb_log::fail(
            $sformatf(
            "16-way scatter wrote its address %0d times, expected once", mem.writes_of(same_addr)));
      if (mem.writes_of(same_addr32) != 1)
        sph_tb_log::fail($sformatf(
                         "16-way SEW 32 scatter wrote its address %0d times, expected once",
                         mem.writes_of(
                             same_addr32
                         )
                         ));
      sph_tb_log::info("each 16-way scatter wrote its address once");
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // A scatter held on its B keeps its own gather waiting but not another context's loads
  class sph_test_scatter_hold extends sph_mem_test;
    longint unsigned held_line;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      longint unsigned base1 = ctx_base(1);
      longint unsigned dest = base0 + TableArea;
      longint unsigned offsets[$];
      longint unsigned count = vlmax(64, 8);
      use_ctx(0, base0, base0 + WinSize);
      use_ctx(1, base1, base1 + WinSize);
      set_latency(40, 150, 100, 300);
      add_register_init(0);

      // Duplicate index across sorter groups, and the B of its line held
      random_offsets(count, 8, 2 * count, 0, 20, offsets);
      offsets[40] = offsets[2];
      held_line   = dest + (offsets[2] & ~64'd63);
      ports[(held_line/InterleaveBytes)%NumPorts].hold_line(held_line, 1);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vsoxei(64, StoreReg, 11, IndexReg), dest);
      add(0, rvv::vluxei(64, DataReg, 11, IndexReg), dest);
      add_group_store(0, DataReg, 64, 8);
      add_dump(0, base0 + WinSize - dump_bytes());

      // Strided loads of the other context meanwhile
      preload_bytes(base1 + TableArea, 64'h1_0000);
      add(1, rvv::vsetvli(5, 10, 64, 4), vlmax(64, 4));
      for (int i = 0; i < 6; i++) begin
        add(1, rvv::vlse(64, 8, 11, 12), base1 + TableArea + i * 64'h800, 8 * (i + 1));
        add(1, rvv::vse(64, 8, 11), base1 + OutArea + i * group_bytes(4));
      end
      add_dump(1, base1 + WinSize - dump_bytes());
    endfunction

    virtual task body();
      int port = int'((held_line / InterleaveBytes) % NumPorts);
      if (dry()) dry_run();
      start_cores();
      wait_program(1, 50000);
      sph_tb_log::info("context 1 finished while context 0's scatter waits for its B");
      if (cores[0].done()) sph_tb_log::fail("context 0 finished with a scatter B still held");
      if (ports[port].held_count(held_line, 1) == 0)
        sph_tb_log::fail($sformatf("no write of line 0x%0h is held", held_line));
      ports[port].release_line(held_line, 1);
      sph_tb_log::info($sformatf("B of line 0x%0h released", held_line));
      wait_cores();
    endtask
  endclass

  // Stores whose every element is masked off make no request
  class sph_test_masked_off_store extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned dest = base + TableArea;
      longint unsigned offsets[$];
      use_ctx(0, base, base + WinSize);
      set_latency(40, 80);
      add_register_init(0);
      for (int i = 0; i < Vlen / 8; i++) preload8(base + IndexArea - 64'h1000 + i, 8'h00);
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), base + IndexArea - 64'h1000);

      random_offsets(vlmax(64, 8), 8, 1024, 10, 10, offsets);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg, 0), dest);
      add(0, rvv::vsoxei(64, StoreReg, 11, IndexReg, 0), dest);
      add(0, rvv::vsse(64, StoreReg, 11, 12, 0), dest, 24);
      add(0, rvv::vse(64, StoreReg, 11, 0), dest);
      add(0, rvv::vsetvli(5, 10, 32, 2), vlmax(32, 2) - 1);
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg, 0), dest);
      add(0, rvv::vsetvli(5, 10, 64, 1), 0);
      add(0, rvv::vse(64, StoreReg, 11), dest);
      add(0, rvv::fence());
    endfunction

    virtual task body();
      if (dry()) dry_run();
      start_cores();
      wait_cores();
      wait_quiet();
      if (total_writes() != 0)
        sph_tb_log::fail($sformatf(
                         "%0d write bursts from stores with no active element", total_writes()));
      sph_tb_log::info("no write burst from the masked-off stores");
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // Loads and stores of one context on the same bytes in every order, with slow B
  class sph_test_overlap extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned area = base + TableArea;
      longint unsigned offsets[$];
      longint unsigned count = vlmax(64, 4);
      use_ctx(0, base, base + WinSize);
      set_latency(40, 100, 200, 300);
      preload_bytes(area, 64'h2_0000);
      add_register_init(0);
      add(0, rvv::vsetvli(5, 10, 64, 4), count);

      // Store then load
      sph_tb_log::info("store then load of the same bytes");
      add(0, rvv::vse(64, StoreReg, 11), area);
      add(0, rvv::vle(64, DataReg, 11), area);
      add_group_store(0, DataReg, 64, 4);

      // Load then store
      sph_tb_log::info("load then store of the same bytes");
      add(0, rvv::vle(64, DataReg, 11), area + 64'h1000);
      add(0, rvv::vse(64, StoreReg, 11), area + 64'h1000 + 8);
      add_group_store(0, DataReg, 64, 4);

      // Store over store, then a load of both
      sph_tb_log::info("store over store, then load");
      add(0, rvv::vse(64, StoreReg, 11), area + 64'h2000);
      add(0, rvv::vsse(64, DataReg, 11, 12), area + 64'h2000 + 16, 24);
      add(0, rvv::vle(64, 4, 11), area + 64'h2000);
      add_group_store(0, 4, 64, 4);

      // Scatter then gather of the same table, then a unit-stride load across it
      sph_tb_log::info("scatter then gather of the same table");
      random_offsets(count, 8, 256, 10, 30, offsets);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 4), count);
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), area + 64'h3000);
      add(0, rvv::vluxei(64, DataReg, 11, IndexReg), area + 64'h3000);
      add(0, rvv::vle(64, 4, 11), area + 64'h3000);
      add_group_store(0, DataReg, 64, 4);
      add_group_store(0, 4, 64, 4);

      // Gather then scatter over what it reads
      sph_tb_log::info("gather then scatter of the same table");
      add(0, rvv::vsetvli(5, 10, 64, 4), count);
      add(0, rvv::vloxei(64, DataReg, 11, IndexReg), area + 64'h4000);
      add(0, rvv::vsoxei(64, StoreReg + 4, 11, IndexReg), area + 64'h4000);
      add_group_store(0, DataReg, 64, 4);

      // SEW 32 store inside SEW 64 words, then a strided load across them
      sph_tb_log::info("half-word store then strided load");
      add(0, rvv::vsetvli(5, 10, 32, 2), vlmax(32, 2) - 5);
      add(0, rvv::vsse(32, StoreReg, 11, 12), area + 64'h5004, 8);
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::vlse(64, DataReg, 11, 12), area + 64'h5000 + 8 * (vlmax(64, 2) - 1), -8);
      add_group_store(0, DataReg, 64, 2);

      // Store, fence, load
      sph_tb_log::info("store, fence, load");
      add(0, rvv::vse(64, StoreReg, 11), area + 64'h6000);
      add(0, rvv::fence());
      add(0, rvv::vle(64, DataReg, 11), area + 64'h6000 + 64'h40);
      add_group_store(0, DataReg, 64, 2);

      // Negative stride store then a partial overlap on both sides
      sph_tb_log::info("strided stores overlapping each other and a load");
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vsse(64, StoreReg, 11, 12), area + 64'h8000 + 8 * vlmax(64, 8), -8);
      add(0, rvv::vse(64, DataReg, 11), area + 64'h8000 + 64'h400);
      add(0, rvv::vle(64, StoreReg, 11), area + 64'h8000 + 64'h200);
      add_group_store(0, StoreReg, 64, 8);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Unit-stride stores against loads of the same bytes, two contexts on windows that meet mid-chunk
  class sph_test_overlap_unit extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_orders(int ctx, longint unsigned area);
      int lmul = ctx == 0 ? 4 : 2;
      longint unsigned count = vlmax(64, lmul);
      longint unsigned bytes = group_bytes(lmul);
      add(ctx, rvv::vsetvli(5, 10, 64, lmul), count);

      // Store then load, with the load shifted by a line and by a word
      add(ctx, rvv::vse(64, StoreReg, 11), area);
      add(ctx, rvv::vle(64, DataReg, 11), area);
      add(ctx, rvv::vle(64, 4, 11), area + 64'h48);
      add_group_store(ctx, DataReg, 64, lmul);
      add_group_store(ctx, 4, 64, lmul);

      // Load then store over it
      add(ctx, rvv::vsetvli(5, 10, 64, lmul), count);
      add(ctx, rvv::vle(64, DataReg, 11), area + bytes);
      add(ctx, rvv::vse(64, StoreReg, 11), area + bytes + 8);
      add_group_store(ctx, DataReg, 64, lmul);

      // Two stores over each other, then a load across both
      add(ctx, rvv::vsetvli(5, 10, 64, lmul), count - 3);
      add(ctx, rvv::vse(64, StoreReg, 11), area + 2 * bytes);
      add(ctx, rvv::vse(64, DataReg, 11), area + 2 * bytes + 64'h88);
      add(ctx, rvv::vle(64, 4, 11), area + 2 * bytes + 64'h40);
      add_group_store(ctx, 4, 64, lmul);

      // SEW 32 store into the upper halves, then a strided load back down
      add(ctx, rvv::vsetvli(5, 10, 32, lmul), vlmax(32, lmul) - 1);
      add(ctx, rvv::vse(32, StoreReg, 11), area + 3 * bytes + 4);
      add(ctx, rvv::vsetvli(5, 10, 64, lmul), count);
      add(ctx, rvv::vlse(64, DataReg, 11, 12), area + 3 * bytes + 8 * (count - 1), -8);
      add_group_store(ctx, DataReg, 64, lmul);

      // Store, fence, load
      add(ctx, rvv::vse(64, StoreReg, 11), area + 5 * bytes);
      add(ctx, rvv::fence());
      add(ctx, rvv::vle(64, DataReg, 11), area + 5 * bytes + 64'hC0);
      add_group_store(ctx, DataReg, 64, lmul);
    endfunction

    virtual function void build();
      longint unsigned start = ctx_base(0);
      longint unsigned split = start + 64'h4_0040;
      use_ctx(0, start, split);
      use_ctx(1, split, split + 64'h4_0000);
      set_latency(40, 120, 200, 300);
      for (int c = 0; c < 2; c++) begin
        longint unsigned base = c == 0 ? start : split;
        out_next[c] = base + 64'h2_0000;
        add_register_init(c, base + 64'h1_0000);
      end

      // The first context works up to its bound and the second from its base
      preload_bytes(split - 64'h8000, 64'h1_0000);
      add_orders(0, split - 7 * group_bytes(4));
      add_orders(1, split);
      for (int c = 0; c < 2; c++) add_dump(c, (c == 0 ? start : split) + 64'h3_0000);
    endfunction
  endclass

  // SLVERR and DECERR on the B of committed scatters and strided stores
  class sph_test_store_b_error extends sph_mem_test;
    longint unsigned err_line;
    longint unsigned decerr_line;
    int flagged = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned dest = base + TableArea;
      longint unsigned offsets[$];
      use_ctx(0, base, base + WinSize);
      ctx_ctrl[0] = 32'h3;
      set_latency(40, 120, 100, 300);
      add_register_init(0);

      random_offsets(vlmax(64, 2), 8, 512, 5, 30, offsets);
      err_line = dest + (offsets[vlmax(64, 2)/2] & ~64'd63);
      mem.add_error(err_line, err_line + LineBytes, AxiRespSlverr, 1);
      decerr_line = dest + 64'h2000;
      mem.add_error(decerr_line, decerr_line + LineBytes, AxiRespDecerr, 1);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), dest, 0, 0, 0, ErrAny);
      add(0, rvv::vsse(64, StoreReg, 11, 12), dest + 64'h2000 - 64'h80, 16, 0, 0, ErrAny);
      add(0, rvv::fence(), 0, 0, 0, 0, ErrAny);
    endfunction

    // Count the responses that carry store_err
    task watch_flags();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.vpu_core_cmpl_valid[0] === 1'b1 &&
            vif.core_vpu_cmpl_ready[0] === 1'b1 && vif.vpu_core_cmpl[0].store_err === 1'b1)
          flagged++;
      end
    endtask

    virtual task body();
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      longint unsigned err_addr;
      int waited = 0;
      if (dry()) dry_run();
      fork
        watch_flags();
      join_none
      start_cores();
      wait_cores();

      // The fence has completed, so both B responses are back
      while (vif.vpu_core_error[0] !== 1'b1) begin
        @(posedge vif.clk);
        waited++;
        if (waited > 2000) sph_tb_log::fail("vpu_core_error_o never rose after the B errors");
      end
      sph_tb_log::info("store error raised");
      apb.check(ctx_reg(0, 12'h40), 32'h1, 32'h1);
      apb.read(ctx_reg(0, 12'h44), addr_lo);
      apb.read(ctx_reg(0, 12'h48), addr_hi);
      err_addr = {addr_hi[15:0], addr_lo};
      if (!burst_start_of(err_addr, err_line) && !burst_start_of(err_addr, decerr_line))
        sph_tb_log::fail($sformatf("ERR_ADDR 0x%0h starts no burst over a failing line", err_addr));

      // The flag reaches exactly one later response
      add(0, rvv::csrr(6, CsrVl), 0, 0, 0, 0, ErrAny);
      add(0, rvv::fence(), 0, 0, 0, 0, ErrAny);
      add(0, rvv::csrr(6, CsrVl), 0, 0, 0, 0, ErrClear);
      apb.write(ctx_reg(0, 12'h40), 32'h1);
      wait_cores();
      wait_cycles(2);
      if (vif.vpu_core_error[0] !== 1'b0) sph_tb_log::fail("vpu_core_error_o high after clear");
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask

    // A burst over the line starts on a line of the same 256-byte chunk at or below it
    static function bit burst_start_of(longint unsigned addr, longint unsigned line);
      return addr % LineBytes == 0 && addr <= line &&
          addr / InterleaveBytes == line / InterleaveBytes;
    endfunction

    virtual task final_checks();
      if (dry()) return;
      sph_tb_log::info($sformatf("%0d responses carried store_err", flagged));
      if (flagged < 1 || flagged > 2)
        sph_tb_log::fail(
            $sformatf(
            "store_err on %0d responses, expected one per error at most and at least one", flagged
            ));
    endtask
  endclass

  // Two contexts run SpMV gathers on adjacent windows with small tracker minimums
  class sph_test_spmv_two_ctx extends sph_mem_test;
    localparam int Rows = 512;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    // Banded column indices with a share of random ones, as byte offsets of x
    static function void csr_columns(int rows, int band, int random_pct,
                                     ref longint unsigned cols[$]);
      cols.delete();
      for (int row = 0; row < rows; row++) begin
        int nnz = $urandom_range(12, 4);
        for (int k = 0; k < nnz; k++) begin
          int col;
          if ($urandom_range(99, 0) < random_pct) col = $urandom_range(rows - 1, 0);
          else col = row - band + $urandom_range(2 * band, 0);
          if (col < 0) col = 0;
          if (col >= rows) col = rows - 1;
          cols.push_back(longint'(col) * 8);
        end
      end
    endfunction

    virtual function void build();
      longint unsigned start = ctx_base(0) + 64'h40;
      longint unsigned split = start + 64'h8_0040;
      for (int c = 0; c < 2; c++) begin
        longint unsigned base = c == 0 ? start : split;
        longint unsigned bound = c == 0 ? split : split + 64'h8_0040;
        longint unsigned x_addr = c == 0 ? split - Rows * 8 : split;
        longint unsigned vals = base + 64'h1_0000;
        longint unsigned cols[$];
        longint unsigned chunk = vlmax(64, 8);
        longint unsigned acc_out = base + 64'h6_0000;
        use_ctx(c, base, bound);
        out_next[c] = acc_out;
        csr_columns(Rows, 8, 30, cols);
        preload_fp(x_addr, 64, Rows);
        preload_fp(vals, 64, cols.size());
        foreach (cols[i]) preload_elem(base + 64'h3_0000 + i * 8, 64, cols[i]);
        sph_tb_log::info($sformatf(
                         "context %0d: %0d nonzeros, x at 0x%0h, window [0x%0h, 0x%0h)",
                         c,
                         cols.size(),
                         x_addr,
                         base,
                         bound
                         ));

        // Accumulate value times x over every chunk of nonzeros
        add(c, rvv::vsetvli(5, 10, 64, 8), chunk);
        add(c, rvv::vle(64, 0, 11), vals);
        for (longint unsigned first = 0; first < cols.size(); first += chunk) begin
          longint unsigned vl = cols.size() - first < chunk ? cols.size() - first : chunk;
          add(c, rvv::vsetvli(5, 10, 64, 8), vl);
          add(c, rvv::vle(64, 8, 11), vals + first * 8);
          add(c, rvv::vle(64, 16, 11), base + 64'h3_0000 + first * 8);
          add(c, rvv::vluxei(64, 24, 11, 16), x_addr);
          add(c, rvv::vfmacc_vv(0, 8, 24), 0, 0, 0, 0);
        end
        add_group_store(c, 0, 64, 8);
        add_group_store(c, 24, 64, 8);
        add_dump(c, base + 64'h7_0000);
      end
    endfunction

    virtual task body();
      int trackers = NumRdTrk;
      bit [31:0] setting = {16'h0, 8'(trackers - 16), 8'd8};
      if (dry()) dry_run();
      for (int c = 0; c < 2; c++) apb.write(ctx_reg(c, 12'h20), setting);
      sph_tb_log::info($sformatf("read trackers: minimum 8, cap %0d", trackers - 16));
      start_cores();
      wait_cores();
    endtask
  endclass

  // Random memory streams over every load and store form
  class sph_mem_stream;
    sph_ref_model shadow;
    core_issue_t prog[$];
    int ctx;
    longint unsigned data_lo;
    longint unsigned data_hi;
    longint unsigned index32_lo;
    longint unsigned index64_lo;
    longint unsigned index_count;

    function new(int ctx, longint unsigned base, longint unsigned bound);
      this.ctx = ctx;
      shadow = new();
      shadow.mem_extended_legal = 1;
      shadow.set_window(ctx, base, bound);
    endfunction

    function void emit(bit [31:0] insn, longint unsigned rs1 = 0, longint unsigned rs2 = 0);
      core_issue_t req = rvv::issue(insn, rs1, rs2);
      void'(shadow.execute(ctx, req));
      prog.push_back(req);
    endfunction

    function longint unsigned random_addr(longint unsigned span, int size);
      longint unsigned slots = (data_hi - data_lo - span) / size;
      return data_lo + ({$urandom, $urandom} % slots) * size;
    endfunction

    // An address whose access crosses the top of the window now and then
    function longint unsigned edge_addr(longint unsigned span, int size);
      if ($urandom_range(99, 0) < 4)
        return data_hi - size * $urandom_range(
            int'(span / size) > 1 ? int'(span / size) - 1 : 1, 1
        );
      return random_addr(span, size);
    endfunction

    function void maybe_vstart();
      longint unsigned vl = shadow.get_vl(ctx);
      if (vl > 1 && $urandom_range(99, 0) < 10)
        emit(rvv::csrw(CsrVstart, 14), $urandom_range(int'(vl) - 1, 1));
    endfunction

    function void gen_vset();
      int sew = $urandom_range(1, 0) ? 64 : 32;
      int lmul = 1 << $urandom_range(3, 0);
      longint unsigned max = sph_tb_test::vlmax(sew, lmul);
      emit(rvv::vsetvli(5, 10, sew, lmul), $urandom_range(3, 0) == 0 ? max + 3 : $urandom_range(
           int'(max), 0));
    endfunction

    function int data_group(int emul);
      return 8 + emul * $urandom_range(8 / emul - 1, 0);
    endfunction

    // Unit-stride, strided and fault-only-first at a legal EEW
    function void gen_unit(bit store, bit strided, bit fof);
      int sew = shadow.get_sew(ctx);
      int lmul = shadow.get_lmul(ctx);
      int eew = $urandom_range(1, 0) ? 64 : 32;
      int size = eew / 8;
      int emul = lmul * eew / sew;
      bit vm = $urandom_range(99, 0) >= 30;
      longint unsigned vl = shadow.get_vl(ctx);
      longint signed stride = size * (int'($urandom_range(8, 0)) - 3);
      longint unsigned span;
      longint unsigned addr;
      int vreg;
      if (emul < 1 || emul > 8) begin
        eew  = sew;
        size = eew / 8;
        emul = lmul;
      end
      if (!strided) stride = size;
      if ($urandom_range(9, 0) == 0) stride = 64 + size;
      vreg = (store && $urandom_range(1, 0)) ? 24 - 16 * (emul == 8) : data_group(emul);
      span = (stride < 0 ? -stride : stride) * (vl + 1) + size;
      addr = (fof || store) ? edge_addr(span, size) : random_addr(span, size);
      if (stride < 0) addr = random_addr(span, size) + span - size;
      maybe_vstart();
      if (fof) emit(rvv::vleff(eew, vreg, 11, vm), addr);
      else if (strided && store) emit(rvv::vsse(eew, vreg, 11, 12, vm), addr, stride);
      else if (strided) emit(rvv::vlse(eew, vreg, 11, 12, vm), addr, stride);
      else if (store) emit(rvv::vse(eew, vreg, 11, vm), addr);
      else emit(rvv::vle(eew, vreg, 11, vm), addr);
    endfunction

    // Reload an index group from the tables, then run an indexed access
    function void gen_indexed(bit store, bit ordered);
      int sew = shadow.get_sew(ctx);
      int lmul = shadow.get_lmul(ctx);
      longint unsigned vl = shadow.get_vl(ctx);
      int index_eew = $urandom_range(1, 0) ? 64 : 32;
      int index_lmul;
      bit vm = $urandom_range(99, 0) >= 30;
      longint unsigned table_lo;
      if (index_eew * lmul / sew > 8) index_eew = sew;
      index_lmul = index_eew * lmul / sew;
      if (index_lmul < 1) index_lmul = 1;
      table_lo = index_eew == 64 ? index64_lo : index32_lo;
      emit(rvv::vsetvli(5, 10, index_eew, index_lmul), vl);
      emit(rvv::vle(index_eew, 16, 11), table_lo + (index_eew / 8) * $urandom_range(
           int'(index_count / 2), 0));
      emit(rvv::vsetvli(5, 10, sew, lmul), vl);
      maybe_vstart();
      if (store)
        emit(ordered ? rvv::vsoxei(index_eew, data_group(lmul), 11, 16, vm) : rvv::vsuxei(
             index_eew, data_group(lmul), 11, 16, vm), data_lo);
      else
        emit(ordered ? rvv::vloxei(index_eew, data_group(lmul), 11, 16, vm) : rvv::vluxei(
             index_eew, data_group(lmul), 11, 16, vm), data_lo);
    endfunction

    function void gen_whole(bit store);
      int n = 1 << $urandom_range(3, 0);
      int vreg = n * $urandom_range(32 / n - 1, 0);
      longint unsigned addr = edge_addr(Vlen / 8 * n, 8);
      maybe_vstart();
      if (store) emit(rvv::vsr(n, vreg, 11), addr);
      else emit(rvv::vlre(n, $urandom_range(1, 0) ? 64 : 32, vreg, 11), addr);
    endfunction

    function void gen_mask(bit store);
      longint unsigned addr = random_addr(Vlen / 8, 1);
      if (store) emit(rvv::vsm($urandom_range(31, 0), 11), addr);
      else emit(rvv::vlm($urandom_range(1, 0) ? 0 : $urandom_range(31, 1), 11), addr);
    endfunction

    function void generate_stream(int count);
      emit(rvv::vsetvli(5, 10, 64, 8), sph_tb_test::vlmax(64, 8));
      for (int group = 0; group < 4; group++)
      emit(rvv::vle(64, group * 8, 11), data_lo + group * sph_tb_test::group_bytes(8));
      for (int i = 0; i < count; i++) begin
        int pick = $urandom_range(99, 0);
        if (shadow.get_vill(ctx) || pick < 8) gen_vset();
        else if (pick < 18) gen_unit(0, 0, 0);
        else if (pick < 26) gen_unit(1, 0, 0);
        else if (pick < 33) gen_unit(0, 1, 0);
        else if (pick < 40) gen_unit(1, 1, 0);
        else if (pick < 46) gen_unit(0, 0, 1);
        else if (pick < 56) gen_indexed(0, $urandom_range(1, 0));
        else if (pick < 66) gen_indexed(1, $urandom_range(1, 0));
        else if (pick < 72) gen_whole(0);
        else if (pick < 78) gen_whole(1);
        else if (pick < 83) gen_mask(0);
        else if (pick < 87) gen_mask(1);
        else if (pick < 90) emit(rvv::fence());
        else if (pick < 95) emit(rvv::vlm(0, 11), random_addr(Vlen / 8, 1));
        else emit(rvv::vadd_vv(data_group(shadow.get_lmul(ctx)), 24, 8));
      end
    endfunction
  endclass

  class sph_test_mem_random extends sph_mem_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      int count = 150;
      int lat_min = $urandom_range(150, 40);
      void'($value$plusargs("insns=%d", count));
      set_latency(lat_min, $urandom_range(300, lat_min), -1, -1, $urandom_range(40, 0));
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        longint unsigned data_bytes = 16 * group_bytes(8);
        longint unsigned index_count = 2 * vlmax(32, 8);
        longint unsigned bound;
        sph_mem_stream stream;
        longint unsigned addr = base + dump_bytes();
        longint unsigned hot[$];

        // Dump area, index tables, then the data area up to the bound
        bound = addr + index_count * 12 + data_bytes;
        use_ctx(c, base, bound);
        stream = new(c, base, bound);
        stream.index_count = index_count;
        stream.index32_lo = addr;
        stream.index64_lo = addr + index_count * 4;
        stream.data_lo = addr + index_count * 12;
        stream.data_hi = bound;
        random_offsets(index_count, 8, data_bytes / 8 - 1, 10, 30, hot);
        foreach (hot[i]) begin
          preload_elem(stream.index32_lo + i * 4, 32, hot[i]);
          preload_elem(stream.index64_lo + i * 8, 64, hot[hot.size()-1-i]);
        end
        for (longint unsigned a = stream.data_lo; a < bound; a++) begin
          byte unsigned value = byte'($urandom());
          preload8(a, value);
          stream.shadow.mem_write(a, value);
        end
        for (longint unsigned a = stream.index32_lo; a < stream.data_lo; a++)
        stream.shadow.mem_write(a, model.mem_read(a));
        stream.generate_stream(count);
        foreach (stream.prog[i])
        add(c, stream.prog[i].insn, stream.prog[i].rs1, stream.prog[i].rs2);
        add_dump(c, base);
        cores[c].max_shadow = 3;
        sph_tb_log::info(
            $sformatf(
            "context %0d: %0d instructions over [0x%0h, 0x%0h)", c, stream.prog.size(), base, bound
            ));
      end
    endfunction
  endclass

  // Memory requests of gathers over generated CSR index streams
  class sph_test_coalescing extends sph_mem_test;
    longint unsigned x_addr;
    longint unsigned x_bytes;
    longint unsigned lines_touched = 0;
    longint unsigned gather_reads = 0;
    longint unsigned gather_beats = 0;
    longint unsigned groups = 0;
    bit counting = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Read one index a line as a hex byte offset
    function void read_stream(string path, ref longint unsigned offsets[$]);
      int fd = $fopen(path, "r");
      longint unsigned value;
      offsets.delete();
      if (fd == 0) sph_tb_log::fail($sformatf("cannot open the index stream %s", path));
      while ($fscanf(fd, "%h", value) == 1) offsets.push_back(value);
      $fclose(fd);
      if (offsets.size() == 0) sph_tb_log::fail($sformatf("no index in %s", path));
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned offsets[$];
      longint unsigned chunk = vlmax(64, 8);
      string path;
      longint unsigned max_offset = 0;
      if (!$value$plusargs("csr_file=%s", path)) sph_tb_log::fail("no +csr_file given");
      read_stream(path, offsets);
      use_ctx(0, base, base + WinSize);
      set_latency(80, 80, -1, -1, 0);
      watchdog.limit = 5_000_000;
      foreach (offsets[i]) if (offsets[i] > max_offset) max_offset = offsets[i];

      // Indices and results take the lower areas, so x sits high in the window
      x_addr  = base + 64'hE_0000;
      x_bytes = max_offset + 8;
      preload_fp(x_addr, 64, x_bytes / 8);

      // Distinct lines of each aligned group of 16 elements
      for (int first = 0; first < offsets.size(); first += 16) begin
        bit lines[longint unsigned];
        for (int i = first; i < first + 16 && i < offsets.size(); i++) lines[offsets[i]/64] = 1;
        lines_touched += lines.size();
        groups++;
      end
      sph_tb_log::info(
          $sformatf(
          "%0d indices in %0d groups of 16 touch %0d lines", offsets.size(), groups, lines_touched
          ));
      for (longint unsigned first = 0; first < offsets.size(); first += chunk) begin
        longint unsigned vl = offsets.size() - first < chunk ? offsets.size() - first : chunk;
        longint unsigned part[$];
        for (longint unsigned i = first; i < first + vl; i++) part.push_back(offsets[i]);
        add_index_load(0, IndexReg, 64, part);
        add(0, rvv::vsetvli(5, 10, 64, 8), vl);
        add(0, rvv::vluxei(64, DataReg, 11, IndexReg), x_addr);
        add(0, rvv::vse(64, DataReg, 11), take_out(0, vl * 8));
      end
    endfunction

    // Count read bursts into x as they are accepted
    task count_reads();
      forever begin
        @(negedge vif.clk);
        for (int p = 0; p < NumPorts; p++) begin
          if (vif.rst_n === 1'b1 && vif.vpu_mem_ar_valid[p] === 1'b1 &&
              vif.mem_vpu_ar_ready[p] === 1'b1 && vif.vpu_mem_ar[p].addr >= x_addr &&
              vif.vpu_mem_ar[p].addr < x_addr + x_bytes) begin
            gather_reads++;
            gather_beats += vif.vpu_mem_ar[p].len + 1;
          end
        end
      end
    endtask

    virtual task body();
      real ratio;
      if (dry()) dry_run();
      fork
        count_reads();
      join_none
      start_cores();
      wait_cores();
      ratio = real'(gather_reads) / real'(lines_touched);
      sph_tb_log::info($sformatf(
                       "coalescing: %0d requests for %0d distinct lines in %0d groups, %.3f per line (target 1.05)",
                       gather_reads,
                       lines_touched,
                       groups,
                       ratio
                       ));

      // Beats show lines fetched twice, which two-line bursts hide from the request count
      sph_tb_log::info($sformatf(
                       "coalescing: %0d beats, %.3f per distinct line",
                       gather_beats,
                       real'(gather_beats) / real'(lines_touched)
                       ));
      if (ratio > 1.05) sph_tb_log::fail($sformatf("coalescing ratio %.3f above 1.05", ratio));
    endtask
  endclass

  // Fault-only-first loads cut by the window inside a row, each used by a dependent vadd
  class sph_test_fof_window_add extends sph_mem_fault_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // A fault element past the first row and off every row boundary
    static function int off_row_elem(int sew, longint unsigned vl);
      int row = NumLanes * 64 / sew;
      int fault;
      do fault = $urandom_range(int'(vl) - 1, row + 1); while (fault % row == 0);
      return fault;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bound = base + 64'hC_0000;
      longint unsigned mask_addr = base + IndexArea - 64'h1000;
      int sews[4] = '{64, 32, 32, 64};
      int lmuls[4] = '{4, 8, 2, 8};
      bit masked[4] = '{0, 1, 0, 1};
      use_ctx(0, base, bound);
      set_latency(40, 200);
      preload_bytes(bound - 64'h1_0000, 64'h1_0000);
      preload_bytes(mask_addr, Vlen / 8);
      add_register_init(0);

      foreach (sews[k]) begin
        longint unsigned vl = vlmax(sews[k], lmuls[k]);
        int fault = off_row_elem(sews[k], vl);
        string form = masked[k] ? "masked" : "unmasked";
        sph_tb_log::info($sformatf(
                         "%s vle%0dff at LMUL %0d, window fault at element %0d of %0d",
                         form,
                         sews[k],
                         lmuls[k],
                         fault,
                         vl
                         ));

        // Set the mask bit of the fault element so that the cut stays off the row boundary
        if (masked[k]) begin
          preload8(mask_addr + fault / 8, mem.read(mask_addr + fault / 8
                   ) | byte'(1 << (fault % 8)));
          add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
          add(0, rvv::vle(64, 0, 11), mask_addr);
        end

        // Load, add on the trimmed vl, read vl and store the sum at that vl
        add(0, rvv::vsetvli(5, 10, sews[k], lmuls[k]), vl);
        add(0, rvv::vleff(sews[k], DataReg, 11, !masked[k]), bound - fault * (sews[k] / 8));
        add(0, rvv::vadd_vv(IndexReg, DataReg, StoreReg));
        add(0, rvv::csrr(6, CsrVl));
        add(0, rvv::vse(sews[k], IndexReg, 11), take_out(0, group_bytes(lmuls[k])));

        // Store both groups whole, so that their tails are compared
        add_group_store(0, DataReg, sews[k], lmuls[k]);
        add_group_store(0, IndexReg, sews[k], lmuls[k]);
      end

      // Trap an older load on the window while a fault-only-first load waits in its shadow
      sph_tb_log::info("vle64 window fault at element 100 with a vle64ff in its shadow");
      preload_bytes(bound, 64'h1000);
      cores[0].min_shadow = 1;
      cores[0].max_shadow = 1;
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, DataReg, 11), bound - 100 * 8);
      plan(CauseLoadAccess, 100, 0, bound + 64'h1000, 1);
      add(0, rvv::vleff(64, IndexReg, 11), bound + 64'h1000 - 37 * 8);
      add(0, rvv::csrr(6, CsrVl));
      add_group_store(0, DataReg, 64, 8);
      add_group_store(0, IndexReg, 64, 8);
      add_dump(0, base + OutArea - dump_bytes());
    endfunction
  endclass

  // Fault-only-first loads on context 0 while context 1 keeps loading
  class sph_test_fof_two_ctx extends sph_mem_test;
    localparam int FofLoads = 6;
    localparam int OtherLoads = 400;
    int fof_index[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      longint unsigned bound0 = base0 + 64'hC_0000;
      longint unsigned base1 = ctx_base(1);
      longint unsigned src0 = bound0 - 64'h1_0000;
      longint unsigned src1 = base1 + TableArea;
      longint unsigned vl = vlmax(64, 8);
      use_ctx(0, base0, bound0);
      use_ctx(1, base1, base1 + WinSize);
      set_latency(80, 160);
      preload_bytes(src0, 64'h1_0000);
      preload_bytes(src1, 64'h1_0000);

      // Context 0: loads cut by the window, by a read error or not at all
      for (int k = 0; k < FofLoads; k++) begin
        longint unsigned start;
        if (k % 3 == 0) begin
          int fault = $urandom_range(int'(vl) - 1, 1);
          start = bound0 - fault * 8;
          sph_tb_log::info($sformatf(
                           "context 0: vle64ff #%0d, window fault at element %0d", k, fault));
        end else if (k % 3 == 1) begin
          int fault = $urandom_range(int'(vl) - 1, 8);
          start = src0 + k * group_bytes(8);
          add_read_error((start + fault * 8) & ~64'(LineBytes - 1), AxiRespSlverr);
          sph_tb_log::info($sformatf("context 0: vle64ff #%0d, SLVERR at element %0d", k, fault));
        end else begin
          start = src0 + k * group_bytes(8);
          sph_tb_log::info($sformatf("context 0: vle64ff #%0d, no fault", k));
        end
        add(0, rvv::vsetvli(5, 10, 64, 8), vl);
        fof_index.push_back(cores[0].prog.size());
        add(0, rvv::vleff(64, DataReg, 11), start);
        add(0, rvv::vadd_vv(IndexReg, DataReg, DataReg));
        add(0, rvv::vse(64, IndexReg, 11), take_out(0, group_bytes(8)));
      end

      // Context 1: a long stream of loads, whose last values are stored at the end
      // Stores are left out because their data slots come from a pool that context 0's stores
      // may hold, which would slow context 1 for reasons of its own.
      add(1, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      for (int k = 0; k < OtherLoads; k++) begin
        add(1, rvv::vle(64, DataReg + k % 8, 11), src1 + (k % 16) * group_bytes(1));
      end
      add_dump(1, base1 + OutArea);
    endfunction

    function int count_in(longint unsigned cycles[int], longint unsigned first,
                          longint unsigned last);
      int count = 0;
      foreach (cycles[i]) if (cycles[i] > first && cycles[i] < last) count++;
      return count;
    endfunction

    // Context 1 must accept and complete work while each load of context 0 is open
    virtual task final_checks();
      longint unsigned last_fof = 0;
      longint unsigned last_other = 0;
      foreach (fof_index[k]) begin
        longint unsigned opened = cores[0].accept_cycle[fof_index[k]];
        longint unsigned closed = cores[0].resp_cycle[fof_index[k]];
        int accepts = count_in(cores[1].accept_cycle, opened, closed);
        int responses = count_in(cores[1].resp_cycle, opened, closed);
        sph_tb_log::info($sformatf(
                         "vle64ff #%0d open for %0d cycles, context 1 accepted %0d and completed %0d meanwhile",
                         k,
                         closed - opened,
                         accepts,
                         responses
                         ));
        if (accepts == 0 || responses == 0)
          sph_tb_log::fail($sformatf("context 1 stalled while vle64ff #%0d of context 0 was open", k
                           ));
        if (closed > last_fof) last_fof = closed;
      end
      foreach (cores[1].resp_cycle[i])
        if (cores[1].resp_cycle[i] > last_other) last_other = cores[1].resp_cycle[i];
      if (last_other < last_fof)
        sph_tb_log::fail(
            "context 1 ran out of loads before context 0 finished, so the check is weak");
    endtask
  endclass

  // vlm.v from byte offsets inside a line, with its mask used at once
  class sph_test_vlm_offsets extends sph_mem_fault_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
      xlu_extended_legal   = 1;
    endfunction

    // Load v0, then AND it into a register of its own and add under it
    function void add_mask_case(int index, int sew, int lmul, longint unsigned vl,
                                longint unsigned vstart, longint unsigned addr);
      sph_tb_log::info($sformatf(
                       "vlm.v at byte %0d of a line, vl %0d at SEW %0d LMUL %0d, vstart %0d",
                       addr % LineBytes,
                       vl,
                       sew,
                       lmul,
                       vstart
                       ));
      add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
      if (vstart != 0) add(0, rvv::csrw(CsrVstart, 14), vstart);
      add(0, rvv::vlm(0, 11), addr);
      add(0, rvv::vmlogic_mm(F6Mand, 1 + index, 0, 7), 0);
      add(0, rvv::vadd_vv(DataReg, DataReg, IndexReg, 1'b0), 0);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned masks = base + TableArea;
      longint unsigned error_line = masks + 64'h440;
      longint unsigned fault_line = take_out(0, 2 * LineBytes);
      use_ctx(0, base, fault_line + 10);
      set_latency(40, 200);
      preload_bytes(masks, 64'h1000);
      preload_bytes(fault_line, 2 * LineBytes);
      add_register_init(0);

      // The bound cuts a load from byte 3 of a line at its byte 7, which resumes once it moves
      add_mask_case(0, 32, 4, 95, 2, fault_line + 3);
      plan(CauseLoadAccess, 7, 0, base + WinSize, 1);

      // Offsets 1, 2 and 63, none with vl a multiple of 8
      add_mask_case(1, 32, 1, 13, 0, masks + 64'h41);
      add_mask_case(2, 32, 4, 77, 3, masks + 64'h82);
      add_mask_case(3, 64, 8, vlmax(64, 8) - 3, 5, masks + 64'h13F);

      // SLVERR on the second line of a load from byte 61 traps at its byte 3
      add_read_error(error_line + LineBytes, AxiRespSlverr);
      add_mask_case(4, 32, 8, vlmax(32, 8) - 5, 0, error_line + 61);
      plan(CauseLoadAccess, 3, error_line + LineBytes, 0, 1);

      add_group_store(0, DataReg, 32, 8);
      add_dump(0, base + WinSize - dump_bytes() - 64'h1000);
    endfunction
  endclass

  // Test names
  // Chaining events of context 0, recorded by the RS bank probes while armed
  bit chain_armed = 0;
  longint unsigned chain_post_first = 0;
  int chain_posts = 0;
  longint unsigned chain_fma_first = 0;
  int chain_fma_uop = 0;
  int chain_fma_row = 0;

  function automatic void chain_post(int lane_group, sph_pkg::row_post_t post);
    if (!chain_armed || post.ctx != '0) return;
    if (chain_posts == 0) chain_post_first = sph_tb_log::cycle;
    chain_posts++;
  endfunction

  function automatic void chain_fma_step(int lane_group, sph_pkg::lg_op_t op);
    if (!chain_armed || op.ctx != '0 || chain_fma_first != 0) return;
    chain_fma_first = sph_tb_log::cycle;
    chain_fma_uop   = int'(op.uop_idx);
    chain_fma_row   = int'(op.row);
  endfunction

  // A dependent FMA starts on the first lines of a load whose last lines are late
  class sph_test_chain_first_beats extends sph_mem_test;
    localparam int EarlyLatency = 40;
    localparam int LateLatency = 300;

    longint unsigned late_lines[$];
    longint unsigned late_r_last;
    longint unsigned early_r_first;
    string failures = "";

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    // Start the last line of each load on a chunk of its own, so that no burst holds it with the
    // load's first line
    function longint unsigned source(int lmul);
      longint unsigned skew = (InterleaveBytes - group_bytes(
          lmul
      ) % InterleaveBytes + LineBytes) % InterleaveBytes;
      return ctx_base(0) + TableArea + (lmul == 1 ? 0 : 64'h1_0000) + skew;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      foreach (ports[p]) begin
        ports[p].lat_min   = EarlyLatency;
        ports[p].lat_max   = EarlyLatency;
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
      end
      cores[0].gap_pct = 0;
      preload_fp(base + OldArea, 64, 2 * vlmax(64, 8));
      preload_fp(source(1), 64, vlmax(64, 1));
      preload_fp(source(8), 64, vlmax(64, 8));

      // Operands of the FMA, loaded before the watched load
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 16, 11), base + OldArea);
      add(0, rvv::vle(64, 24, 11), base + OldArea + group_bytes(8));
    endfunction

    // Record R beats of the late lines and the first R beat after arming
    task watch_r();
      longint unsigned addr[NumPorts][int];
      int sent[NumPorts][int];
      forever begin
        @(posedge vif.clk);
        for (int p = 0; p < NumPorts; p++) begin
          if (vif.vpu_mem_ar_valid[p] && vif.mem_vpu_ar_ready[p]) begin
            addr[p][int'(vif.vpu_mem_ar[p].id)] = vif.vpu_mem_ar[p].addr;
            sent[p][int'(vif.vpu_mem_ar[p].id)] = 0;
          end
          if (vif.mem_vpu_r_valid[p] && vif.vpu_mem_r_ready[p]) begin
            int id = int'(vif.mem_vpu_r[p].id);
            longint unsigned line = addr[p][id] + sent[p][id] * LineBytes;
            sent[p][id]++;
            if (chain_armed && early_r_first == 0) early_r_first = sph_tb_log::cycle;
            foreach (late_lines[i]) if (late_lines[i] == line) late_r_last = sph_tb_log::cycle;
          end
        end
      end
    endtask

    // Release the late lines a fixed time after the first of them was requested
    task release_late();
      longint unsigned requested = 0;
      while (requested == 0) begin
        @(posedge vif.clk);
        foreach (late_lines[i]) begin
          int port = int'((late_lines[i] / InterleaveBytes) % NumPorts);
          if (ports[port].held_count(late_lines[i], 0) > 0) requested = sph_tb_log::cycle;
        end
      end
      while (sph_tb_log::cycle < requested + LateLatency) @(posedge vif.clk);
      foreach (late_lines[i]) begin
        int port = int'((late_lines[i] / InterleaveBytes) % NumPorts);
        ports[port].cancel_hold(late_lines[i], 0);
        ports[port].release_line(late_lines[i], 0);
      end
      sph_tb_log::info($sformatf("late lines released at cycle %0d", sph_tb_log::cycle));
    endtask

    // Load v8, chain a vfmacc.vv on it and store the result
    task run_case(int lmul);
      longint unsigned src = source(lmul);
      int late_count = lmul == 1 ? 1 : int'(group_bytes(1) / LineBytes);
      int index;
      sph_tb_log::info($sformatf(
                       "case LMUL %0d: %0d late lines from 0x%0h",
                       lmul,
                       late_count,
                       src + group_bytes(
                           lmul
                       ) - late_count * LineBytes
                       ));

      // Hold the last lines of the load until the late release
      late_lines.delete();
      for (int i = 0; i < late_count; i++) begin
        longint unsigned line = src + group_bytes(lmul) - (late_count - i) * LineBytes;
        late_lines.push_back(line);
        ports[int'((line/InterleaveBytes)%NumPorts)].hold_line(line, 0);
      end

      // Arm the probes, then issue the load, the FMA and the store
      chain_posts = 0;
      chain_post_first = 0;
      chain_fma_first = 0;
      late_r_last = 0;
      early_r_first = 0;
      chain_armed = 1;
      fork
        release_late();
      join_none
      add(0, rvv::vsetvli(5, 10, 64, lmul), vlmax(64, lmul));
      add(0, rvv::vle(64, 8, 11), src);
      add(0, rvv::vfmacc_vv(24, 8, 16), 0, 0, 0, 0);
      index = cores[0].prog.size();
      add(0, rvv::vse(64, 24, 11), take_out(0, group_bytes(lmul)));
      while (!cores[0].resp_cycle.exists(index)) @(posedge vif.clk);
      chain_armed = 0;

      // Compare the first post and the first FMA row step with the last late R beat
      sph_tb_log::info($sformatf(
                       "case LMUL %0d: first R beat at %0d, first load post at %0d, first FMA row step at %0d (micro-op %0d row %0d), last late R beat at %0d",
                       lmul,
                       early_r_first,
                       chain_post_first,
                       chain_fma_first,
                       chain_fma_uop,
                       chain_fma_row,
                       late_r_last
                       ));
      if (late_r_last == 0 || chain_post_first == 0 || chain_fma_first == 0) begin
        failures = {failures, $sformatf(" LMUL %0d: an event was not seen;", lmul)};
      end else begin
        if (chain_post_first >= late_r_last)
          failures = {
            failures,
            $sformatf(
                " LMUL %0d: first load post %0d cycles after the last late R beat;",
                lmul,
                chain_post_first - late_r_last
            )
          };
        if (chain_fma_first >= late_r_last)
          failures = {
            failures,
            $sformatf(
                " LMUL %0d: first FMA row step %0d cycles after the last late R beat;",
                lmul,
                chain_fma_first - late_r_last
            )
          };
        else
          sph_tb_log::info($sformatf(
                           "case LMUL %0d: the FMA started %0d cycles before the last late R beat",
                           lmul,
                           late_r_last - chain_fma_first
                           ));
      end
    endtask

    virtual task body();
      fork
        watch_r();
      join_none
      start_cores();
      wait_cores();
      run_case(1);
      run_case(8);
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask

    virtual task final_checks();
      if (failures != "") sph_tb_log::fail({"chaining on the first lines:", failures});
    endtask
  endclass

  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_indexed_forms indexed_forms;
    sph_test_index_rows_racing index_rows_racing;
    sph_test_strided_store strided_store;
    sph_test_masked_mem masked_mem;
    sph_test_whole_mask whole_mask;
    sph_test_fof fof;
    sph_test_gather_fault gather_fault;
    sph_test_scatter_dups scatter_dups;
    sph_test_index_rows index_rows;
    sph_test_scatter_slots scatter_slots;
    sph_test_masked_off_store masked_off_store;
    sph_test_scatter_hold scatter_hold;
    sph_test_overlap overlap;
    sph_test_overlap_unit overlap_unit;
    sph_test_store_b_error store_b_error;
    sph_test_spmv_two_ctx spmv_two_ctx;
    sph_test_mem_random mem_random;
    sph_test_vlm_offsets vlm_offsets;
    sph_test_coalescing coalescing;
    sph_test_mask_store_tail mask_store_tail;
    sph_test_mask_load_vadd mask_load_vadd;
    sph_test_whole_store_vl1 whole_store_vl1;
    sph_test_whole_store_fault whole_store_fault;
    sph_test_fof_window_add fof_window_add;
    sph_test_fof_two_ctx fof_two_ctx;
    sph_test_chain_first_beats chain_first_beats;
    case (name)
      "mem_gather_forms": begin
        indexed_forms = new(name, vif, 0);
        return indexed_forms;
      end
      "mem_scatter_forms": begin
        indexed_forms = new(name, vif, 1);
        return indexed_forms;
      end
      "mem_strided_store": begin
        strided_store = new(name, vif);
        return strided_store;
      end
      "mem_masked": begin
        masked_mem = new(name, vif);
        return masked_mem;
      end
      "mem_whole_mask": begin
        whole_mask = new(name, vif);
        return whole_mask;
      end
      "mem_fof": begin
        fof = new(name, vif);
        return fof;
      end
      "mem_gather_fault": begin
        gather_fault = new(name, vif);
        return gather_fault;
      end
      "mem_index_rows": begin
        index_rows = new(name, vif);
        return index_rows;
      end
      "mem_scatter_slots": begin
        scatter_slots = new(name, vif);
        return scatter_slots;
      end
      "mem_scatter_dups": begin
        scatter_dups = new(name, vif);
        return scatter_dups;
      end
      "mem_masked_off_store": begin
        masked_off_store = new(name, vif);
        return masked_off_store;
      end
      "mem_scatter_hold": begin
        scatter_hold = new(name, vif);
        return scatter_hold;
      end
      "mem_overlap": begin
        overlap = new(name, vif);
        return overlap;
      end
      "mem_overlap_unit": begin
        overlap_unit = new(name, vif);
        return overlap_unit;
      end
      "mem_store_b_error": begin
        store_b_error = new(name, vif);
        return store_b_error;
      end
      "mem_spmv_two_ctx": begin
        spmv_two_ctx = new(name, vif);
        return spmv_two_ctx;
      end
      "mem_random": begin
        mem_random = new(name, vif);
        return mem_random;
      end
      "mem_coalescing": begin
        coalescing = new(name, vif);
        return coalescing;
      end
      "mem_mask_store_tail": begin
        mask_store_tail = new(name, vif);
        return mask_store_tail;
      end
      "mem_mask_load_vadd": begin
        mask_load_vadd = new(name, vif);
        return mask_load_vadd;
      end
      "mem_whole_store_vl1": begin
        whole_store_vl1 = new(name, vif);
        return whole_store_vl1;
      end
      "mem_whole_store_fault": begin
        whole_store_fault = new(name, vif);
        return whole_store_fault;
      end
      "mem_fof_window_add": begin
        fof_window_add = new(name, vif);
        return fof_window_add;
      end
      "mem_fof_two_ctx": begin
        fof_two_ctx = new(name, vif);
        return fof_two_ctx;
      end
      "chain_first_beats": begin
        chain_first_beats = new(name, vif);
        return chain_first_beats;
      end
      "mem_vlm_offsets": begin
        vlm_offsets = new(name, vif);
        return vlm_offsets;
      end
      "index_rows_racing": begin
        index_rows_racing = new(name, vif);
        return index_rows_racing;
      end
      default: return null;
    endcase
  endfunction

endpackage
