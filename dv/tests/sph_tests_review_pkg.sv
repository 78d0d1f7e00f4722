// Reduction order, counter and design review tests

package sph_tests_review_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;
  import sph_tests_mem_pkg::*;

  typedef sph_ref_progs rvv;

  localparam bit [11:0] RegCtrl = 12'h00;
  localparam bit [11:0] RegWinBaseLo = 12'h08;
  localparam bit [11:0] RegWinBaseHi = 12'h0C;
  localparam bit [11:0] RegWinBoundLo = 12'h10;
  localparam bit [11:0] RegWinBoundHi = 12'h14;
  localparam bit [11:0] RegPreg = 12'h18;
  localparam bit [11:0] RegElemOpsLo = 12'h30;
  localparam bit [11:0] RegStatus = 12'h4C;

  // Preset of the low half of a context's element-operation counter, forced by
  // sph_elemops_preset while valid is set
  bit elemops_preset_valid[NumCtx];
  bit [31:0] elemops_preset_low[NumCtx];

  // Shared helpers
  class sph_review_test extends sph_mem_fault_test;

    // Address handshakes seen on every port, by the context whose window holds the address
    longint unsigned ar_seen[NumCtx];
    longint unsigned aw_seen[NumCtx];
    bit monitor_started = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
      xlu_extended_legal   = 1;
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    function int ctx_of(longint unsigned addr);
      foreach (ctx_used[c]) if (ctx_used[c] && addr >= win_base[c] && addr < win_bound[c]) return c;
      return -1;
    endfunction

    // Count AR and AW handshakes per context, sampled where the memory model samples them
    task watch_requests();
      if (monitor_started) return;
      monitor_started = 1;
      foreach (ar_seen[c]) begin
        ar_seen[c] = 0;
        aw_seen[c] = 0;
      end
      fork
        forever begin
          @(negedge vif.clk);
          if (vif.rst_n !== 1'b1) continue;
          for (int p = 0; p < NumPorts; p++) begin
            if (vif.vpu_mem_ar_valid[p] && vif.mem_vpu_ar_ready[p]) begin
              int c = ctx_of(longint'(vif.vpu_mem_ar[p].addr));
              if (c >= 0) ar_seen[c]++;
            end
            if (vif.vpu_mem_aw_valid[p] && vif.mem_vpu_aw_ready[p]) begin
              int c = ctx_of(longint'(vif.vpu_mem_aw[p].addr));
              if (c >= 0) aw_seen[c]++;
            end
          end
        end
      join_none
    endtask

    // FP values of one kind: moderate, three magnitudes far apart, specials, subnormals
    function longint unsigned kind_fp(int sew, int kind);
      longint unsigned value = random_fp(sew);
      int pick = $urandom_range(99, 0);
      case (kind)
        1: begin
          int step = $urandom_range(2, 0);
          if (sew == 64) value[62:52] = 11'(1023 + 60 * step - 60);
          else value[30:23] = 8'(127 + 28 * step - 28);
        end
        2: if (pick < 30) value = special_fp(sew);
        3: begin
          if (pick < 60) begin
            if (sew == 64) value[62:52] = 0;
            else value[30:23] = 0;
          end else if (pick < 70) begin
            value = special_fp(sew);
          end else if (sew == 64) begin
            value[62:52] = 11'($urandom_range(3, 1));
          end else begin
            value[30:23] = 8'($urandom_range(3, 1));
          end
        end
        default: ;
      endcase
      return value;
    endfunction

    static function longint unsigned special_fp(int sew);
      longint unsigned value;
      bit sign = $urandom_range(1, 0);
      if (sew == 64) begin
        case ($urandom_range(
            8, 0
        ))
          0: value = 0;
          1: value = 64'h7FF0_0000_0000_0000;
          2: value = 64'h7FF8_0000_0000_0000;
          3: value = 64'h7FF8_0000_0000_0000 | 64'($urandom());
          4: value = 64'h7FF0_0000_0000_0001 | 64'($urandom_range(255, 0)) << 8;
          5: value = 64'h0000_0000_0000_0001;
          6: value = {12'h000, 20'($urandom()), 32'($urandom())};
          7: value = 64'h7FEF_FFFF_FFFF_FFFF;
          default: value = 64'h0010_0000_0000_0000;
        endcase
        value[63] = sign;
      end else begin
        case ($urandom_range(
            8, 0
        ))
          0: value = 0;
          1: value = 64'h7F80_0000;
          2: value = 64'h7FC0_0000;
          3: value = 64'h7FC0_0000 | 64'($urandom_range(32'h3F_FFFF, 0));
          4: value = 64'h7F80_0001 | 64'($urandom_range(255, 0)) << 8;
          5: value = 64'h0000_0001;
          6: value = 64'($urandom_range(32'h7F_FFFF, 1));
          7: value = 64'h7F7F_FFFF;
          default: value = 64'h0080_0000;
        endcase
        value[31] = sign;
      end
      return value;
    endfunction

    function void fill_fp(longint unsigned addr, int sew, longint unsigned count, int kind);
      for (longint unsigned i = 0; i < count; i++)
      preload_elem(addr + i * (sew / 8), sew, kind_fp(sew, kind));
    endfunction

    // Mask bytes: all set, all clear, half or one in eight
    function void fill_mask(longint unsigned addr, int density);
      for (longint unsigned i = 0; i < group_bytes(1); i++) begin
        byte unsigned value;
        case (density)
          0: value = 8'hFF;
          1: value = 8'h00;
          2: value = byte'($urandom());
          default: value = byte'(1 << $urandom_range(7, 0)) & byte'($urandom());
        endcase
        preload8(addr + i, value);
      end
    endfunction

    // Sources in v8 to v15, scalars in v16 to v23 and a mask in v0
    function void add_fred_data(int ctx, longint unsigned addr, int sew, int kind, int density);
      fill_fp(addr, sew, vlmax(sew, 8), kind);
      fill_fp(addr + group_bytes(8), sew, vlmax(sew, 8), 2);
      fill_mask(addr + 2 * group_bytes(8), density);
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(ctx, rvv::vle(64, 8, 11), addr);
      add(ctx, rvv::vle(64, 16, 11), addr + group_bytes(8));
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(ctx, rvv::vle(64, 0, 11), addr + 2 * group_bytes(8));
    endfunction

    function longint unsigned fred_avl(int sew, int lmul);
      longint unsigned max = vlmax(sew, lmul);
      case ($urandom_range(
          9, 0
      ))
        0, 1, 2: return max;
        3: return longint'($urandom_range(3, 1));
        4: return 0;
        default: return longint'($urandom_range(int'(max), 1));
      endcase
    endfunction

    // One vfredusum, vfredmin and vfredmax at every LMUL, each read back by vfmv.f.s
    function void add_fred_round(int ctx, int sew, int per_lmul);
      int lmuls[4] = '{1, 2, 4, 8};
      bit [5:0] ops[3] = '{F6Fredusum, F6Fredmin, F6Fredmax};
      foreach (lmuls[l]) begin
        add(ctx, rvv::vsetvli(5, 10, sew, lmuls[l]), fred_avl(sew, lmuls[l]));
        for (int k = 0; k < per_lmul; k++) begin
          bit [5:0] funct6 = (k < 3) ? ops[k] : ops[$urandom_range(2, 0)];
          bit vm = $urandom_range(1, 0);
          int vd = 24 + $urandom_range(7, 0);
          int vs1 = 16 + $urandom_range(7, 0);
          add(ctx, rvv::opv(funct6, Opfvv, vd, 8, vs1, vm), 0, 0, 0, $urandom_range(4, 0));
          add(ctx, rvv::vfmv_f_s(6, vd));
        end
      end
    endfunction

    // Keep a few gathers queued on a context until told to stop
    bit feed_stop = 0;

    task feed_gathers(int ctx, longint unsigned table_addr);
      fork
        begin
          while (!feed_stop) begin
            if (cores[ctx].prog.size() - cores[ctx].next < 4)
              add(ctx, rvv::vluxei(64, DataReg, 11, IndexReg), table_addr);
            @(posedge vif.clk);
          end
        end
      join_none
    endtask

    // Index load and vsetvli for gathers at SEW 64 and LMUL 8 over a table of its own
    function longint unsigned add_gather_setup(int ctx, longint unsigned table_bytes);
      longint unsigned offsets[$];
      longint unsigned table_addr = ctx_base(ctx) + TableArea;
      preload_bytes(table_addr, table_bytes);
      random_offsets(vlmax(64, 8), 8, table_bytes / 8, 0, 10, offsets);
      add_index_load(ctx, IndexReg, 64, offsets);
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      return table_addr;
    endfunction

    // Wait until the bytes of a store below its trap are written. Masked-off elements past the
    // bound are never written, so only bytes the reference knows are compared.
    task wait_written(longint unsigned addr, longint unsigned bytes, int limit);
      int waited = 0;
      while (1) begin
        longint unsigned missing = 0;
        longint unsigned first = 0;
        for (longint unsigned b = 0; b < bytes; b++) begin
          if (model.mem_known(addr + b) && mem.read(addr + b) != model.mem_read(addr + b)) begin
            if (missing == 0) first = b;
            missing++;
          end
        end
        if (missing == 0) break;
        if (waited > limit)
          sph_tb_log::fail($sformatf(
                           "%0d of the %0d bytes at 0x%0h below the trap not written %0d cycles after it, first byte %0d (0x%02h, expected 0x%02h)",
                           missing,
                           bytes,
                           addr,
                           limit,
                           first,
                           mem.read(
                               addr + first
                           ),
                           model.mem_read(
                               addr + first
                           )
                           ));
        @(posedge vif.clk);
        waited++;
      end
    endtask

    // Follow the trap plans if the test has any, else skip the trap, which the core model has
    // already checked against the reference
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (planned != 0) begin
        super.on_trap(ctx, index, res, resume);
        return;
      end
      sph_tb_log::info($sformatf(
                       "context %0d: #%0d trapped with cause %0d vstart %0d as predicted, skipped",
                       ctx,
                       index,
                       res.cause,
                       res.vstart
                       ));
      resume = index + 1;
    endtask

  endclass

  // Random vfredusum, vfredmin and vfredmax against the tree order
  class sph_test_fred_random extends sph_review_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int sews[2] = '{64, 32};
      watchdog.limit = 1_000_000;
      use_ctx(0, base, base + WinSize);
      add_register_init(0);
      foreach (sews[s]) begin
        for (int kind = 0; kind < 4; kind++) begin
          add_fred_data(0, base + TableArea, sews[s], kind, (kind + s) % 4);
          add_fred_round(0, sews[s], 3);
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Two contexts reduce unordered while another runs vfredosum
  class sph_test_fred_two_ctx extends sph_review_test;
    int osum_ctx;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      int reducers = (NumCtx >= 3) ? 2 : 1;
      watchdog.limit = 1_000_000;
      osum_ctx = reducers;
      for (int c = 0; c <= osum_ctx; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        add_register_init(c);
      end

      // Long ordered sums
      add_fred_data(osum_ctx, ctx_base(osum_ctx) + TableArea, 64, 0, 2);
      add(osum_ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int i = 0; i < 6; i++) begin
        add(osum_ctx, rvv::opv(F6Fredosum, Opfvv, 24, 8, 16 + i, i % 2), 0, 0, 0, i % 5);
        add(osum_ctx, rvv::vfmv_f_s(6, 24));
        if (NumCtx < 3) begin
          add(osum_ctx, rvv::opv(F6Fredusum, Opfvv, 25, 8, 17 + i, 1), 0, 0, 0, (i + 2) % 5);
          add(osum_ctx, rvv::vfmv_f_s(6, 25));
        end
      end
      add_dump(osum_ctx, ctx_base(osum_ctx) + WinSize - dump_bytes());

      // Unordered reductions of the others at both SEWs
      for (int c = 0; c < reducers; c++) begin
        for (int round = 0; round < 2; round++) begin
          int sew = (round + c) % 2 ? 32 : 64;
          add_fred_data(c, ctx_base(c) + TableArea, sew, $urandom_range(3, 0), $urandom_range(3, 0
                        ));
          add_fred_round(c, sew, 4);
        end
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    // Start the others once the first ordered sum is accepted
    virtual task body();
      cores[osum_ctx].go = 1;
      while (cores[osum_ctx].accepted < 12) @(posedge vif.clk);
      if (cores[osum_ctx].done())
        sph_tb_log::fail("the ordered sums ended before the others began");
      sph_tb_log::info("ordered sums under way, the other contexts start");
      for (int c = 0; c < osum_ctx; c++) cores[c].go = 1;
      wait_cores();
    endtask

    // Cycles from acceptance to response of a context's ordered or unordered FP reductions
    function void reduction_spans(int ctx, bit ordered, ref longint unsigned starts[$],
                                  ref longint unsigned ends[$]);
      foreach (cores[ctx].prog[i]) begin
        bit [31:0] insn = cores[ctx].prog[i].insn;
        bit is_fred = insn[6:0] == OpcodeOpV && insn[14:12] == Opfvv &&
            insn[31:26] inside {F6Fredusum, F6Fredosum, F6Fredmin, F6Fredmax};
        if (!is_fred || ((insn[31:26] == F6Fredosum) != ordered)) continue;
        if (!cores[ctx].accept_cycle.exists(i) || !cores[ctx].resp_cycle.exists(i)) continue;
        starts.push_back(cores[ctx].accept_cycle[i]);
        ends.push_back(cores[ctx].resp_cycle[i]);
      end
    endfunction

    // Cycles in which reductions of both kinds and contexts were in flight together
    function longint unsigned overlap_cycles(int ctx_a, bit ordered_a, int ctx_b, bit ordered_b);
      longint unsigned starts_a[$];
      longint unsigned ends_a[$];
      longint unsigned starts_b[$];
      longint unsigned ends_b[$];
      longint unsigned total = 0;
      reduction_spans(ctx_a, ordered_a, starts_a, ends_a);
      reduction_spans(ctx_b, ordered_b, starts_b, ends_b);
      foreach (starts_a[i]) begin
        foreach (starts_b[k]) begin
          longint unsigned first = (starts_a[i] > starts_b[k]) ? starts_a[i] : starts_b[k];
          longint unsigned last = (ends_a[i] < ends_b[k]) ? ends_a[i] : ends_b[k];
          if (last > first) total += last - first;
        end
      end
      return total;
    endfunction

    // Check that the reductions really ran at once
    virtual task final_checks();
      longint unsigned beside_osum = overlap_cycles(0, 1'b0, osum_ctx, 1'b1);
      super.final_checks();
      sph_tb_log::info($sformatf(
                       "context 0 had unordered reductions in flight beside ordered sums for %0d cycles",
                       beside_osum
                       ));
      if (beside_osum == 0) sph_tb_log::fail("no unordered reduction ran beside an ordered sum");
      if (osum_ctx == 2) begin
        longint unsigned together = overlap_cycles(0, 1'b0, 1, 1'b0);
        sph_tb_log::info(
            $sformatf(
            "contexts 0 and 1 had unordered reductions in flight together for %0d cycles", together
            ));
        if (together == 0) sph_tb_log::fail("the two contexts never reduced at once");
      end
    endtask
  endclass

  // ELEMOPS counts the body of a merge once
  class sph_test_merge_elemops extends sph_review_test;
    int mismatches = 0;
    string first_mismatch = "";

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_register_init(0);
    endfunction

    function void add_merges(int sew);
      longint unsigned fscalar = {$urandom(), $urandom()};
      if (sew == 32) fscalar[63:32] = 32'hFFFF_FFFF;
      add(0, rvv::vmerge_vvm(24, 8, 16));
      add(0, rvv::vmerge_vxm(24, 8, 11), {$urandom(), $urandom()});
      add(0, rvv::vmerge_vim(24, 8, $urandom_range(31, 0)));
      add(0, rvv::vfmerge_vfm(24, 8, 11), 0, 0, fscalar);
      add(0, rvv::vmerge_vvm(16, 8, 16));
      add(0, rvv::vmerge_vvm(8, 8, 24));
    endfunction

    virtual task body();
      int sews [2] = '{64, 32};
      int lmuls[4] = '{1, 2, 4, 8};
      cores[0].go = 1;
      wait_program(0, 50000);
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          longint unsigned avl = (l % 2) ? vlmax(
              sews[s], lmuls[l]
          ) : longint'($urandom_range(
              int'(vlmax(sews[s], lmuls[l])), 1
          ));
          longint unsigned count_start;
          longint unsigned count_end;
          longint unsigned model_before;
          longint unsigned model_delta;
          add(0, rvv::vsetvli(5, 10, sews[s], lmuls[l]), avl);
          wait_program(0, 5000);
          apb.read64(ctx_reg(0, RegElemOpsLo), count_start);
          model_before = model.get_elem_ops(0);
          add_merges(sews[s]);
          wait_program(0, 20000);
          wait_cycles(4);
          apb.read64(ctx_reg(0, RegElemOpsLo), count_end);
          model_delta = model.get_elem_ops(0) - model_before;
          sph_tb_log::info($sformatf(
                           "SEW %0d LMUL %0d vl %0d: six merges add %0d to ELEMOPS, expected %0d",
                           sews[s],
                           lmuls[l],
                           model.get_vl(
                               0
                           ),
                           count_end - count_start,
                           model_delta
                           ));
          if (count_end - count_start != model_delta) begin
            if (mismatches == 0)
              first_mismatch = $sformatf(
                  "six merges at SEW %0d LMUL %0d vl %0d added %0d to ELEMOPS, expected %0d",
                  sews[s],
                  lmuls[l],
                  model.get_vl(
                      0
                  ),
                  count_end - count_start,
                  model_delta
              );
            mismatches++;
          end
        end
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask

    virtual task final_checks();
      if (mismatches != 0)
        sph_tb_log::fail($sformatf(
                         "%0d of 8 merge sets miscounted, first: %s", mismatches, first_mismatch));
    endtask
  endclass

  // ELEMOPS crossing 2^32, read as a pair and with a write to ELEMOPS_LO between
  class sph_test_elemops_carry extends sph_review_test;
    localparam int Rounds = 6;
    int failures = 0;
    string first_failure = "";

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_register_init(0);
    endfunction

    function void mismatch(string what);
      sph_tb_log::info({"mismatch: ", what});
      if (failures == 0) first_failure = what;
      failures++;
    endfunction

    // Load the low half in a quiet cycle, keeping the high half
    task preset_low(bit [31:0] value);
      @(posedge vif.clk);
      elemops_preset_low[0]   = value;
      elemops_preset_valid[0] = 1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      elemops_preset_valid[0] = 0;
      @(posedge vif.clk);
    endtask

    virtual task body();
      cores[0].go = 1;
      wait_program(0, 50000);
      for (int round = 0; round < Rounds; round++) begin
        int lmul = 1 << $urandom_range(3, 0);
        longint unsigned vl = longint'($urandom_range(int'(vlmax(64, lmul)), 1));
        int count = $urandom_range(6, 2);
        bit [31:0] below = 32'($urandom_range(int'(vl) * count - 1, 1));
        bit [31:0] start_low = 32'hFFFF_FFFF - below + 1;
        longint unsigned earlier;
        longint unsigned start;
        longint unsigned expected;
        longint unsigned value;
        bit [31:0] high;
        bit [31:0] junk = $urandom();

        // Set vl first, so that only the adds count from the preset on
        add(0, rvv::vsetvli(5, 10, 64, lmul), vl);
        wait_program(0, 5000);
        wait_cycles(4);
        apb.read64(ctx_reg(0, RegElemOpsLo), earlier);

        // Counter at 2^32 minus less than the adds' elements, then read as a pair
        preset_low(start_low);
        start = {earlier[63:32], start_low};
        apb.read64(ctx_reg(0, RegElemOpsLo), value);
        if (value != start)
          mismatch($sformatf(
                   "round %0d: ELEMOPS reads 0x%016h after the preset, expected 0x%016h",
                   round,
                   value,
                   start
                   ));

        // Cross into the next high value, each add counting vl elements
        for (int i = 0; i < count; i++) add(0, rvv::vadd_vv(24, 8, 16));
        wait_program(0, 20000);
        wait_cycles(4);
        expected = start + longint'(count) * vl;
        sph_tb_log::info($sformatf(
                         "round %0d: %0d vadd.vv at LMUL %0d vl %0d from 0x%016h, expected 0x%016h",
                         round,
                         count,
                         lmul,
                         vl,
                         start,
                         expected
                         ));

        // A write to the read-only ELEMOPS_LO is ignored and latches nothing
        apb.write(ctx_reg(0, RegElemOpsLo), junk);
        apb.read(ctx_reg(0, RegElemOpsLo + 12'h4), high);
        if (high != start[63:32])
          mismatch($sformatf(
                   "round %0d: ELEMOPS_HI reads 0x%08h after a write to ELEMOPS_LO, expected 0x%08h from the last read",
                   round,
                   high,
                   start[63:32]
                   ));

        // The pair read as one value
        apb.read64(ctx_reg(0, RegElemOpsLo), value);
        if (value != expected)
          mismatch($sformatf(
                   "round %0d: ELEMOPS reads 0x%016h, expected 0x%016h", round, value, expected));
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask

    virtual task final_checks();
      if (failures != 0)
        sph_tb_log::fail($sformatf("%0d ELEMOPS reads differ, first: %s", failures, first_failure));
    endtask
  endclass

  // vs<n>r.v meeting a bound 1, 2 or 3 bytes past a word boundary
  class sph_test_whole_store_bytes extends sph_review_test;
    localparam longint unsigned StoreArea = 64'hA_0000;
    localparam int DrainLimit = 4000;

    longint unsigned group_addr[$];
    longint unsigned group_size[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int counts[6] = '{1, 2, 4, 8, 8, 2};
      int regs[6] = '{1, 2, 4, 8, 16, 26};
      int past[6] = '{1, 2, 3, 1, 2, 3};
      longint unsigned bounds[7];
      longint unsigned faults[6];
      longint unsigned addrs[6];
      foreach (counts[j]) begin
        longint unsigned words = group_bytes(counts[j]) / 4;
        addrs[j]  = base + StoreArea + j * 64'h2000;
        faults[j] = 4 * longint'($urandom_range(int'(words) - 1, 1)) + longint'(past[j]);
        bounds[j] = addrs[j] + faults[j];
      end
      bounds[6] = base + WinSize;
      use_ctx(0, base, bounds[0]);
      set_latency(40, 160, 60, 300);
      add_register_init(0);
      add(0, rvv::vsetvli(5, 10, 32, 1), 3);
      foreach (counts[j]) begin
        sph_tb_log::info($sformatf(
                         "vs%0dr.v v%0d at 0x%0h with the bound at byte %0d, %0d past a word",
                         counts[j],
                         regs[j],
                         addrs[j],
                         faults[j],
                         past[j]
                         ));
        preload_bytes(addrs[j], group_bytes(counts[j]));
        group_addr.push_back(addrs[j]);
        group_size.push_back(group_bytes(counts[j]));
        add(0, rvv::vsr(counts[j], regs[j], 11), addrs[j]);
        plan(CauseStoreAccess, faults[j], 0, bounds[j+1], 1);
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    // The bytes below the trap are written and none from it on, before the store resumes
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      longint unsigned addr;
      longint unsigned size;
      int above = 0;
      if (group_addr.size() == 0) sph_tb_log::fail($sformatf("unplanned trap of #%0d", index));
      addr = group_addr.pop_front();
      size = group_size.pop_front();
      wait_written(addr, res.vstart, DrainLimit);
      wait_quiet();
      for (longint unsigned b = res.vstart; b < size; b++)
        if (mem.writes_of(addr + b) != 0) above++;
      if (above != 0)
        sph_tb_log::fail($sformatf(
                         "%0d bytes at or above byte %0d of the group at 0x%0h written before the resume",
                         above,
                         res.vstart,
                         addr
                         ));
      sph_tb_log::info(
          $sformatf(
          "group at 0x%0h: the %0d bytes below the bound written, none above", addr, res.vstart));
      super.on_trap(ctx, index, res, resume);
    endtask
  endclass

  // Disable a running context, wait for STATUS busy to clear, and see it stay off memory
  class sph_test_ctx_disable extends sph_review_test;
    localparam int ClearLimit = 3000;
    localparam int OffCycles = 1500;

    longint unsigned store_line;
    longint unsigned read_line;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      store_line = base + 64'h2_0000;
      read_line  = base + 64'h3_0000;
      use_ctx(0, base, base + WinSize);
      use_ctx(1, ctx_base(1), ctx_base(1) + WinSize);
      set_latency(40, 120);
      cores[0].gap_pct = 0;
      add_register_init(0);
      preload_bytes(read_line, group_bytes(1));
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vse(64, 8, 11), store_line);
      add(0, rvv::vle(64, 9, 11), read_line);
      for (int i = 0; i < 24; i++) begin
        add(0, rvv::vadd_vv(10 + i % 6, 8, 9));
        add(0, rvv::vse(64, 10 + i % 6, 11), base + 64'h4_0000 + i * group_bytes(1));
        add(0, rvv::vle(64, 16 + i % 8, 11), base + 64'h4_0000 + i * group_bytes(1));
      end
      add_dump(0, base + WinSize - dump_bytes());
      add_main_path(1, 64, 8, vlmax(64, 8), ctx_base(1) + TableArea);
      add_main_path(1, 32, 4, vlmax(32, 4) - 3, ctx_base(1) + TableArea + 64'h2_0000);
      add_dump(1, ctx_base(1) + WinSize - dump_bytes());
    endfunction

    virtual task body();
      bit [31:0] status;
      longint unsigned start;
      longint unsigned ar_off;
      longint unsigned aw_off;
      int waited = 0;
      watch_requests();
      ports[port_of(store_line)].hold_line(store_line, 1);
      ports[port_of(read_line)].hold_line(read_line, 0);
      start_cores();

      // Disable while a store waits for B and a load for R
      while (ports[port_of(
          store_line
      )].held_count(
          store_line, 1
      ) == 0 || ports[port_of(
          read_line
      )].held_count(
          read_line, 0
      ) == 0) begin
        @(posedge vif.clk);
        if (++waited > 20000) sph_tb_log::fail("the store and load of context 0 never reached AXI");
      end
      apb.write(ctx_reg(0, RegCtrl), 32'h0);
      wait_cycles(2);
      cores[0].expect_disabled = 1;
      sph_tb_log::info($sformatf("context 0 disabled after %0d responses", cores[0].responses));
      apb.check(ctx_reg(0, RegStatus), 32'h1);
      wait_cycles(200);
      apb.check(ctx_reg(0, RegStatus), 32'h1);

      // Let the held work finish and poll STATUS until busy clears
      ports[port_of(store_line)].release_line(store_line, 1);
      ports[port_of(read_line)].release_line(read_line, 0);
      start  = sph_tb_log::cycle;
      status = 32'h1;
      while (status[0]) begin
        apb.read(ctx_reg(0, RegStatus), status);
        if (sph_tb_log::cycle - start > ClearLimit)
          sph_tb_log::fail($sformatf(
                           "STATUS busy of the disabled context 0 still set %0d cycles after the release",
                           ClearLimit
                           ));
      end
      sph_tb_log::info(
          $sformatf("STATUS busy clear %0d cycles after the release", sph_tb_log::cycle - start));

      // Nothing of context 0 may reach memory while it stays disabled
      ar_off = ar_seen[0];
      aw_off = aw_seen[0];
      wait_cycles(OffCycles);
      if (ar_seen[0] != ar_off || aw_seen[0] != aw_off)
        sph_tb_log::fail($sformatf(
                         "%0d reads and %0d writes of disabled context 0 after STATUS busy cleared",
                         ar_seen[0] - ar_off,
                         aw_seen[0] - aw_off
                         ));
      apb.check(ctx_reg(0, RegStatus), 32'h0);

      // Enable again and finish
      cores[0].expect_disabled = 0;
      apb.write(ctx_reg(0, RegCtrl), 32'h1);
      sph_tb_log::info("context 0 enabled again");
      wait_cores();
    endtask
  endclass

  // Staged window writes move the window whole at WIN_BOUND_HI
  class sph_test_window_staged extends sph_review_test;
    longint unsigned old_lo;
    longint unsigned old_hi;
    longint unsigned new_lo;
    longint unsigned new_hi;
    longint unsigned gap;
    longint unsigned old_data;
    longint unsigned new_data;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned index_area;
      longint unsigned sets[3][3];
      old_lo = base + 64'h8_0000;
      old_hi = base + WinSize;
      new_lo = base;
      new_hi = base + 64'h4_0000;
      gap = base + 64'h6_0000;
      old_data = old_lo + 64'h2_0000;
      new_data = new_lo + 64'h2_0000;
      index_area = old_lo + 64'h1_0000;
      use_ctx(0, old_lo, old_hi);
      add_register_init(0, old_lo);

      // Old, gap, new. New, old, gap. Gap, new, old.
      sets[0] = '{old_data + 64'h100, gap, new_data + 64'h100};
      sets[1] = '{new_data + 64'h200, old_data + 64'h200, gap + 64'h40};
      sets[2] = '{gap + 64'h80, new_data + 64'h300, old_data + 64'h300};
      add(0, rvv::vsetvli(5, 10, 64, 1), 3);
      for (int s = 0; s < 3; s++) begin
        for (int e = 0; e < 3; e++) preload_elem(index_area + s * 64 + e * 8, 64, sets[s][e]);
        add(0, rvv::vle(64, 16 + s, 11), index_area + s * 64);
      end
      add_old_jobs();
    endfunction

    // Jobs whose outcome is the same under the old window alone
    function void add_old_jobs();
      add(0, rvv::vsuxei(64, 8, 11, 16), 0);
      add(0, rvv::vluxei(64, 24, 11, 16), 0);
      add(0, rvv::vsuxei(64, 9, 11, 17), 0);
      add(0, rvv::vlse(64, 25, 11, 12), old_lo + 64'h40, -64'sd64);
      add(0, rvv::vse(64, 10, 11), gap + 64'h100);
      add(0, rvv::vle(64, 26, 11), old_data);
      add(0, rvv::vse(64, 26, 11), old_data + 64'h1000);
    endfunction

    // Jobs whose first element lies in neither window
    function void add_gap_jobs();
      for (int i = 0; i < 4; i++) begin
        add(0, rvv::vsuxei(64, 8, 11, 18), 0);
        add(0, rvv::vluxei(64, 24, 11, 18), 0);
        add(0, rvv::vse(64, 10, 11), gap + 64'h200 + i * 64);
      end
    endfunction

    task move_model_window();
      win_base[0]  = new_lo;
      win_bound[0] = new_hi;
      model.set_window(0, new_lo, new_hi);
      mem.add_window(0, new_lo, new_hi);
    endtask

    virtual task body();
      cores[0].go = 1;
      wait_program(0, 30000);
      sph_tb_log::info("jobs under the old window done");

      // Stage the new base and bound low, with jobs run in between
      apb.write(ctx_reg(0, RegWinBaseLo), new_lo[31:0]);
      add_old_jobs();
      wait_program(0, 20000);
      apb.write(ctx_reg(0, RegWinBaseHi), {16'h0, new_lo[47:32]});
      add_old_jobs();
      wait_program(0, 20000);
      apb.write(ctx_reg(0, RegWinBoundLo), new_hi[31:0]);
      apb.check(ctx_reg(0, RegWinBaseLo), new_lo[31:0]);
      apb.check(ctx_reg(0, RegWinBoundLo), new_hi[31:0]);
      add_old_jobs();
      wait_program(0, 20000);
      sph_tb_log::info("jobs with the new base and bound staged checked against the old window");

      // Move the window with jobs in flight that fault at element 0 under either
      add_gap_jobs();
      while (cores[0].accepted < cores[0].prog.size() - 9) @(posedge vif.clk);
      apb.write(ctx_reg(0, RegWinBoundHi), {16'h0, new_hi[47:32]});
      move_model_window();
      sph_tb_log::info("WIN_BOUND_HI written with jobs in flight");
      wait_program(0, 20000);

      // Jobs under the new window
      add(0, rvv::vsuxei(64, 11, 11, 17), 0);
      add(0, rvv::vluxei(64, 27, 11, 17), 0);
      add(0, rvv::vsuxei(64, 12, 11, 16), 0);
      add(0, rvv::vle(64, 28, 11), old_data);
      add(0, rvv::vse(64, 13, 11), new_data + 64'h400);
      add(0, rvv::vle(64, 29, 11), new_data + 64'h400);
      add_dump(0, new_hi - dump_bytes());
      wait_cores();
    endtask
  endclass

  // An indexed store then an early strided load of one context, beside gathering contexts
  class sph_test_sorter_store_strided extends sph_review_test;
    localparam int Rounds = 6;
    localparam int Limit = 150000;
    localparam longint unsigned StoreTable = 64'h8000;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned table_addr = base + TableArea;
      watchdog.limit = 400000;
      for (int c = 0; c < NumCtx; c++) use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
      set_latency(40, 300);
      add_register_init(0);
      preload_bytes(table_addr, StoreTable);
      for (int round = 0; round < Rounds; round++) begin
        longint unsigned offsets[$];
        random_offsets(vlmax(64, 8), 8, StoreTable / 8, 5, 20, offsets);
        add_index_load(0, IndexReg, 64, offsets);
        add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
        add(0, rvv::vadd_vi(StoreReg, StoreReg, 1));
        add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), table_addr);
        add(0, rvv::vlse(64, DataReg, 11, 12), table_addr + round * 8, 64);
        add(0, rvv::vse(64, DataReg, 11), take_out(0, group_bytes(8)));
      end
      add_dump(0, base + WinSize - dump_bytes());

      // Gathers on every other context
      for (int c = 1; c < NumCtx; c++) begin
        longint unsigned gather_table;
        add_register_init(c);
        gather_table = add_gather_setup(c, 64'h1_0000);
        for (int i = 0; i < 10; i++) begin
          add(c, rvv::vluxei(64, DataReg, 11, IndexReg), gather_table);
          if (i % 3 == 2) add(c, rvv::vse(64, DataReg, 11), take_out(c, group_bytes(8)));
        end
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    virtual task body();
      start_cores();
      wait_program(0, Limit);
      sph_tb_log::info("context 0 finished its indexed stores and strided loads");
      wait_cores();
    endtask
  endclass

  // Gathers keep their rate while another context's scatter waits on a byte hold
  class sph_test_sorter_hold_rate extends sph_review_test;
    localparam int Measure = 2000;
    localparam int RatePercent = 75;

    longint unsigned held_line;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned dest = base + TableArea;
      longint unsigned offsets[$];
      longint unsigned count = vlmax(64, 8);
      watchdog.limit = 400000;
      for (int c = 0; c < NumCtx; c++) use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
      set_latency(100, 100, 100, 100);
      foreach (ports[p]) begin
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
        ports[p].interleave_pct = 0;
      end

      // A duplicate address in groups 0 and 2, with the B of its line held
      add_register_init(0);
      random_offsets(count, 8, 2 * count, 0, 20, offsets);
      offsets[40] = offsets[2];
      held_line   = dest + (offsets[2] & ~64'd63);
      add_index_load(0, IndexReg, 64, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vsoxei(64, StoreReg, 11, IndexReg), dest);
      add(0, rvv::vluxei(64, DataReg, 11, IndexReg), dest);
      add_group_store(0, DataReg, 64, 8);
      add_dump(0, base + WinSize - dump_bytes());

      for (int c = 1; c < NumCtx; c++) begin
        add_register_init(c);
        void'(add_gather_setup(c, 64'h1_0000));
      end
    endfunction

    function longint unsigned gather_reads();
      longint unsigned count = 0;
      for (int c = 1; c < NumCtx; c++) count += ar_seen[c];
      return count;
    endfunction

    task measure(output real rate);
      longint unsigned start = gather_reads();
      wait_cycles(Measure);
      rate = real'(gather_reads() - start) / Measure;
    endtask

    virtual task body();
      real free_rate;
      real held_rate;
      int  waited = 0;
      int  port = port_of(held_line);
      watch_requests();
      ports[port].hold_line(held_line, 1);
      for (int c = 1; c < NumCtx; c++) begin
        cores[c].go = 1;
        feed_gathers(c, ctx_base(c) + TableArea);
      end
      for (int c = 1; c < NumCtx; c++) while (cores[c].responses < 10) @(posedge vif.clk);
      measure(free_rate);
      sph_tb_log::info($sformatf("gathers alone: %0.3f AR per cycle", free_rate));

      // Start the scatter and measure once its line waits
      cores[0].go = 1;
      while (ports[port].held_count(
          held_line, 1
      ) == 0) begin
        @(posedge vif.clk);
        if (++waited > 40000) sph_tb_log::fail("the scatter's held line never reached AXI");
      end
      wait_cycles(300);
      measure(held_rate);
      sph_tb_log::info($sformatf(
                       "gathers beside the held scatter: %0.3f AR per cycle, %0.1f%% of alone, at least %0d%% required",
                       held_rate,
                       100.0 * held_rate / free_rate,
                       RatePercent
                       ));
      if (ports[port].held_count(held_line, 1) == 0)
        sph_tb_log::fail("the scatter's line was released before the measurement ended");
      if (cores[0].done()) sph_tb_log::fail("context 0 finished with a scatter B still held");
      if (held_rate * 100.0 < free_rate * RatePercent)
        sph_tb_log::miss("gather_rate", $sformatf(
                         "gathers fell to %0.3f AR per cycle beside the held scatter, from %0.3f",
                         held_rate,
                         free_rate
                         ));

      // Release and finish
      ports[port].release_line(held_line, 1);
      feed_stop = 1;
      wait_cycles(2);
      for (int c = 1; c < NumCtx; c++) add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // A scatter whose last group hits a histogram bin, then zeros stored over the histogram
  class sph_test_scatter_zero_fill extends sph_review_test;
    localparam longint unsigned HistArea = 64'h2_0000;
    localparam longint unsigned HistBytes = 512;
    localparam int Rounds = 6;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      int lmuls[Rounds] = '{8, 1, 4, 8, 2, 8};
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        use_ctx(c, base, base + WinSize);
        add_register_init(c);
        preload_bytes(base + TableArea, 64'h8000);
        for (int round = 0; round < Rounds; round++) begin
          longint unsigned hist = HistArea + round * 64'h400;
          longint unsigned count = vlmax(64, lmuls[round]);
          longint unsigned offsets[$];
          int last_group = (count > SorterWidth) ? int'(count) - SorterWidth : 0;
          int bin_slot;
          preload_bytes(base + hist, HistBytes);
          random_offsets(count, 8, 64'h8000 / 8, 5, 20, offsets);
          foreach (offsets[i]) offsets[i] += TableArea;
          bin_slot = $urandom_range(int'(count) - 1, last_group);
          offsets[bin_slot] = hist + 8 * longint'($urandom_range(63, 0));
          bin_slot = int'(count) - 1;
          if ($urandom_range(1, 0)) offsets[bin_slot] = hist + 8 * longint'($urandom_range(63, 0));
          add_index_load(c, IndexReg, 64, offsets);
          add(c, rvv::vsetvli(5, 10, 64, lmuls[round]), count);
          add(c, rvv::vadd_vi(StoreReg, StoreReg, 1));
          add(c, rvv::vsuxei(64, StoreReg, 11, IndexReg), base);
          add(c, rvv::vsetvli(5, 10, 64, 8), HistBytes / 8);
          add(c, rvv::vmv_v_i(DataReg, 0));
          add(c, rvv::vse(64, DataReg, 11), base + hist);
        end
        add_dump(c, base + WinSize - dump_bytes());
      end
    endfunction
  endclass

  // Traps while decode, rename and dispatch are busy, past the spare private registers
  class sph_test_flush_busy_front extends sph_review_test;
    localparam int Rounds = 12;
    localparam longint unsigned Bound = 64'hC_0000;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_stream(int count, longint unsigned data);
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      for (int i = 0; i < count; i++) begin
        case (i % 4)
          0: add(0, rvv::vadd_vv(1 + i % 6, 8, 9));
          1: add(0, rvv::vle(64, 2 + i % 5, 11), data + i * 64'h40);
          2: add(0, rvv::vfadd_vv(3 + i % 4, 9, 10), 0, 0, 0, i % 5);
          default: add(0, rvv::vse(64, 1 + i % 6, 11), take_out(0, group_bytes(1)));
        endcase
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned data = base + TableArea;
      watchdog.limit = 400000;
      use_ctx(0, base, base + Bound);
      cores[0].gap_pct = 0;
      cores[0].min_shadow = 8;
      cores[0].max_shadow = 14;
      add_register_init(0);
      preload_fp(data, 64, vlmax(64, 8));
      preload_fp(base + Bound - group_bytes(8), 64, vlmax(64, 8));
      for (int round = 0; round < Rounds; round++) begin
        if (round % 2 == 0) begin
          add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
          add(0, rvv::vle(64, 2, 11), data + round * 64'h100);
          add(0, rvv::vfmacc_vv(3, 2, 2));
          add(0, rvv::vwaddu_vv(24, 8, 16));
        end else begin
          longint unsigned fault = longint'($urandom_range(int'(vlmax(64, 8)) - 1, 1));
          add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
          add(0, rvv::vle(64, 16, 11), base + Bound - 8 * fault);
        end
        add_stream(14, data);
      end

      // Rename pressure that needs every spare private register back
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int i = 0; i < 6; i++) begin
        add(0, rvv::vadd_vv(8, 16, 24));
        add(0, rvv::vadd_vv(16, 8, 24));
        add(0, rvv::vadd_vv(24, 8, 16));
        add(0, rvv::vle(64, 0, 11), data);
      end
      add_dump(0, base + Bound - group_bytes(8) - dump_bytes());

      for (int c = 1; c < NumCtx; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        for (int i = 0; i < 3; i++)
        add_main_path(c, i % 2 ? 32 : 64, 8 >> i, vlmax(64, 8 >> i) - i, ctx_base(c
                      ) + TableArea + i * 64'h2_0000);
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    // Leave context 0 its private registers only, so that a leaked one shows as a hang
    virtual task body();
      apb.write(ctx_reg(0, RegPreg), 32'h0);
      apb.check(ctx_reg(0, RegPreg), 32'h0);
      start_cores();
      wait_cores();
    endtask

    virtual task final_checks();
      if (cores[0].traps != Rounds)
        sph_tb_log::fail($sformatf("%0d traps on context 0, expected %0d", cores[0].traps, Rounds));
    endtask
  endclass

  // Stores and loads faulting mid-vector, repeated beside other contexts
  class sph_test_fault_mid_vector extends sph_review_test;
    localparam int Rounds = 10;
    localparam longint unsigned Bound = 64'hC_0000;
    localparam int DrainLimit = 4000;

    int traps = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      watchdog.limit = 400000;
      use_ctx(0, base, base + Bound);
      set_latency(40, 200, 60, 300);
      add_register_init(0);
      preload_bytes(base + Bound - group_bytes(8), group_bytes(8));
      for (int round = 0; round < Rounds; round++) begin
        int lmul = (round % 4 == 2) ? 1 : 8;
        longint unsigned max = vlmax(64, lmul);
        longint unsigned fault = longint'($urandom_range(int'(max) - 1, 1));
        longint unsigned addr = base + Bound - 8 * fault;
        bit vm = (round % 3 != 1);
        add(0, rvv::vsetvli(5, 10, 64, lmul), max);
        if (round % 2 == 0) begin
          add(0, rvv::vadd_vi(24, 24, round + 1));
          add(0, rvv::vse(64, 24, 11, vm), addr);
          add(0, rvv::vsetvli(5, 10, 64, lmul), fault);
          add(0, rvv::vle(64, 8, 11), addr);
          add(0, rvv::vse(64, 8, 11), take_out(0, group_bytes(lmul)));
        end else begin
          add(0, rvv::vle(64, 8, 11, vm), addr);
          add(0, rvv::vfadd_vv(16, 8, 8), 0, 0, 0, round % 5);
          add(0, rvv::vse(64, 16, 11), take_out(0, group_bytes(lmul)));
        end
      end
      add_dump(0, base + Bound - group_bytes(8) - dump_bytes());

      for (int c = 1; c < NumCtx; c++) begin
        longint unsigned table_addr;
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        add_register_init(c);
        if (c % 2) begin
          table_addr = add_gather_setup(c, 64'h1_0000);
          for (int i = 0; i < 6; i++) begin
            add(c, rvv::vluxei(64, DataReg, 11, IndexReg), table_addr);
            add(c, rvv::vse(64, DataReg, 11), take_out(c, group_bytes(8)));
          end
        end else begin
          for (int i = 0; i < 3; i++)
          add_main_path(c, 64, 8, vlmax(64, 8), ctx_base(c) + OutArea + i * 64'h2_0000);
        end
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    // A store's elements below the trap reach memory, and the bound keeps the rest out
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (ctx == 0 && res.cause == CauseStoreAccess) begin
        longint unsigned addr = cores[0].prog[index].rs1;
        wait_written(addr, 8 * res.vstart, DrainLimit);
        sph_tb_log::info(
            $sformatf("store at 0x%0h: the %0d elements below the trap written", addr, res.vstart));
      end
      if (ctx == 0) traps++;
      super.on_trap(ctx, index, res, resume);
    endtask

    virtual task final_checks();
      if (traps < Rounds / 2)
        sph_tb_log::fail($sformatf("only %0d traps on context 0 in %0d rounds", traps, Rounds));
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_fred_random fred_random;
    sph_test_fred_two_ctx fred_two_ctx;
    sph_test_merge_elemops merge_elemops;
    sph_test_elemops_carry elemops_carry;
    sph_test_whole_store_bytes whole_store_bytes;
    sph_test_ctx_disable ctx_disable;
    sph_test_window_staged window_staged;
    sph_test_sorter_store_strided sorter_store_strided;
    sph_test_sorter_hold_rate sorter_hold_rate;
    sph_test_scatter_zero_fill scatter_zero_fill;
    sph_test_flush_busy_front flush_busy_front;
    sph_test_fault_mid_vector fault_mid_vector;
    case (name)
      "fred_random": begin
        fred_random = new(name, vif);
        return fred_random;
      end
      "fred_two_ctx": begin
        fred_two_ctx = new(name, vif);
        return fred_two_ctx;
      end
      "merge_elemops": begin
        merge_elemops = new(name, vif);
        return merge_elemops;
      end
      "elemops_carry": begin
        elemops_carry = new(name, vif);
        return elemops_carry;
      end
      "whole_store_bytes": begin
        whole_store_bytes = new(name, vif);
        return whole_store_bytes;
      end
      "ctx_disable": begin
        ctx_disable = new(name, vif);
        return ctx_disable;
      end
      "window_staged": begin
        window_staged = new(name, vif);
        return window_staged;
      end
      "sorter_store_strided": begin
        sorter_store_strided = new(name, vif);
        return sorter_store_strided;
      end
      "sorter_hold_rate": begin
        sorter_hold_rate = new(name, vif);
        return sorter_hold_rate;
      end
      "scatter_zero_fill": begin
        scatter_zero_fill = new(name, vif);
        return scatter_zero_fill;
      end
      "flush_busy_front": begin
        flush_busy_front = new(name, vif);
        return flush_busy_front;
      end
      "fault_mid_vector": begin
        fault_mid_vector = new(name, vif);
        return fault_mid_vector;
      end
      default: return null;
    endcase
  endfunction

endpackage
