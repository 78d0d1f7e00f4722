// Store drain and copy micro-op tests

package sph_tests_drain_copy_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;
  import sph_tests_mem_pkg::*;
  import sph_tests_iso_pkg::*;
  import sph_tests_review_pkg::*;

  typedef sph_ref_progs rvv;

  localparam bit [11:0] RegCtrl = 12'h00;
  localparam bit [11:0] RegArb = 12'h04;
  localparam bit [11:0] RegRs = 12'h1C;
  localparam bit [11:0] RegDstall = 12'h38;

  // Handshakes of every port by line, sampled where the memory model samples them
  class sph_line_monitor;
    virtual sph_tb_if vif;
    longint unsigned ar_cycles[longint unsigned][$];
    longint unsigned aw_first[longint unsigned];
    longint unsigned aw_cycles[longint unsigned][$];
    longint unsigned b_last[longint unsigned];
    longint unsigned aw_addr[NumPorts][int unsigned];
    int aw_beats[NumPorts][int unsigned];

    function new(virtual sph_tb_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) continue;
        for (int p = 0; p < NumPorts; p++) begin
          if (vif.vpu_mem_ar_valid[p] && vif.mem_vpu_ar_ready[p]) begin
            longint unsigned addr = longint'(vif.vpu_mem_ar[p].addr);
            for (int beat = 0; beat <= int'(vif.vpu_mem_ar[p].len); beat++)
            ar_cycles[addr+beat*LineBytes].push_back(sph_tb_log::cycle);
          end
          if (vif.vpu_mem_aw_valid[p] && vif.mem_vpu_aw_ready[p]) begin
            longint unsigned addr = longint'(vif.vpu_mem_aw[p].addr);
            int beats = int'(vif.vpu_mem_aw[p].len) + 1;
            aw_addr[p][vif.vpu_mem_aw[p].id]  = addr;
            aw_beats[p][vif.vpu_mem_aw[p].id] = beats;
            for (int beat = 0; beat < beats; beat++) begin
              if (!aw_first.exists(addr + beat * LineBytes))
                aw_first[addr+beat*LineBytes] = sph_tb_log::cycle;
              aw_cycles[addr+beat*LineBytes].push_back(sph_tb_log::cycle);
            end
          end
          if (vif.mem_vpu_b_valid[p] && vif.vpu_mem_b_ready[p]) begin
            int unsigned id = vif.mem_vpu_b[p].id;
            if (aw_addr[p].exists(id))
              for (int beat = 0; beat < aw_beats[p][id]; beat++)
              b_last[aw_addr[p][id]+beat*LineBytes] = sph_tb_log::cycle;
          end
        end
      end
    endtask

    function bit written_by(longint unsigned line, longint unsigned cycle);
      return aw_first.exists(line) && aw_first[line] < cycle;
    endfunction

    // First AW of the line in cycle from or later, 0 if none
    function longint unsigned first_aw_since(longint unsigned line, longint unsigned from);
      if (aw_cycles.exists(line))
        foreach (aw_cycles[line][i]) if (aw_cycles[line][i] >= from) return aw_cycles[line][i];
      return 0;
    endfunction
  endclass

  // Shared helpers of the drain tests
  class sph_drain_test extends sph_review_test;
    sph_line_monitor lines;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void start_monitor();
      lines = new(vif);
      fork
        lines.run();
      join_none
    endfunction

    // Memory with one fixed latency and no backpressure
    function void steady_memory(int latency);
      foreach (ports[p]) begin
        ports[p].lat_min   = latency;
        ports[p].lat_max   = latency;
        ports[p].b_lat_min = latency;
        ports[p].b_lat_max = latency;
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
      end
      sph_tb_log::info($sformatf("memory answers reads and writes after %0d cycles", latency));
    endfunction

    static function longint unsigned line_of(longint unsigned addr);
      return addr & ~longint'(LineBytes - 1);
    endfunction

    // Dense strided loads of the other contexts at weight 8 against weight 1 for context 0
    localparam longint unsigned LoadBytes = 64'h8000;
    bit feed_loads = 1;

    function void add_strided(int ctx);
      longint unsigned stride = $urandom_range(1, 0) ? 8 : 16;
      longint unsigned span = stride * vlmax(64, 8);
      longint unsigned start = 64 * longint'($urandom_range(int'((LoadBytes - span) / 64), 0));
      add(ctx, rvv::vlse(64, 8 * $urandom_range(3, 1), 11, 12), ctx_base(ctx) + TableArea + start,
          stride);
    endfunction

    task feed();
      while (feed_loads) begin
        for (int c = 1; c < NumCtx; c++)
        while (cores[c].prog.size() - cores[c].next < 8) add_strided(c);
        @(posedge vif.clk);
      end
    endtask

    task slow_intake();
      for (int c = 0; c < NumCtx; c++) begin
        bit [31:0] arb = {16'h0, 8'h20, 4'h0, 4'(c == 0 ? 1 : 8)};
        apb.write(ctx_reg(c, RegArb), arb);
        apb.check(ctx_reg(c, RegArb), arb, 32'hFF0F);
      end
      for (int c = 1; c < NumCtx; c++) cores[c].go = 1;
      fork
        feed();
      join_none
      wait_cycles(500);
      sph_tb_log::info($sformatf("%0d contexts run strided loads at weight 8", NumCtx - 1));
    endtask

    // Data register group from preloaded memory
    function void add_data_load(int ctx, int vreg, int lmul, longint unsigned avl,
                                longint unsigned addr);
      preload_bytes(addr, group_bytes(lmul));
      add(ctx, rvv::vsetvli(5, 10, 64, lmul), avl);
      add(ctx, rvv::vle(64, vreg, 11), addr);
    endfunction
  endclass

  // A store of one group to line X, then a load of X in the same context
  class sph_test_store_then_load_line extends sph_drain_test;
    localparam longint unsigned LineArea = 64'h2_0000;
    localparam longint unsigned DataArea = 64'h3_0000;
    int rounds = 16;
    longint unsigned round_line[$];
    int round_fence[$];
    string round_kind[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      watchdog.limit = 200000;
      steady_memory(40);
      use_ctx(0, base, base + WinSize);
      cores[0].gap_pct = 0;
      cores[0].cmpl_ready_pct = 100;

      for (int r = 0; r < rounds; r++) begin
        bit indexed = r % 2 == 0;
        bit fenced = (r / 2) % 2 == 1;
        longint unsigned line = base + LineArea + longint'(r) * 5 * LineBytes;
        longint unsigned data = base + DataArea + longint'(r) * group_bytes(1);
        longint unsigned out = take_out(0, LineBytes);
        preload_bytes(line, LineBytes);

        // Indices or stride and data, all eight elements inside line X
        if (indexed) begin
          longint unsigned offsets[$];
          for (int i = 0; i < 8; i++) offsets.push_back(8 * i);
          offsets.shuffle();
          add_index_load(0, IndexReg, 64, offsets);
        end
        add_data_load(0, StoreReg, 1, 8, data);

        // Store, optional fence, then the load of the same line and a store of what it read
        if (indexed) begin
          add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), line);
        end else if ($urandom_range(1, 0)) begin
          add(0, rvv::vsse(64, StoreReg, 11, 12), line, 8);
        end else begin
          add(0, rvv::vsse(64, StoreReg, 11, 12), line + 56, -64'sd8);
        end
        round_line.push_back(line);
        round_kind.push_back(indexed ? "vsuxei64" : "vsse64");
        if (fenced) begin
          round_fence.push_back(cores[0].prog.size());
          add(0, rvv::fence());
        end else begin
          round_fence.push_back(-1);
        end
        add(0, rvv::vle(64, DataReg, 11), line);
        add(0, rvv::vse(64, DataReg, 11), out);
      end
    endfunction

    virtual task body();
      start_monitor();
      start_cores();
      wait_cores();
    endtask

    // Each load of X must follow the last B of its store, and each fence must answer after it
    virtual task final_checks();
      int late_loads = 0;
      int early_fences = 0;
      foreach (round_line[r]) begin
        longint unsigned line = round_line[r];
        longint unsigned b_cycle;
        longint unsigned ar_cycle;
        if (!lines.b_last.exists(line) || !lines.ar_cycles.exists(line)) begin
          sph_tb_log::fail($sformatf("round %0d: line 0x%0h saw no read or no B", r, line));
          continue;
        end
        b_cycle  = lines.b_last[line];
        ar_cycle = lines.ar_cycles[line][0];
        sph_tb_log::info($sformatf(
                         "round %0d, %s: last B of line 0x%0h in cycle %0d, its read in cycle %0d",
                         r,
                         round_kind[r],
                         line,
                         b_cycle,
                         ar_cycle
                         ));
        if (ar_cycle <= b_cycle) begin
          late_loads++;
          sph_tb_log::info($sformatf(
                           "round %0d: the load read line 0x%0h %0d cycles before the store's B",
                           r,
                           line,
                           b_cycle - ar_cycle
                           ));
        end
        if (round_fence[r] >= 0) begin
          longint unsigned fence_cycle = cores[0].resp_cycle[round_fence[r]];
          sph_tb_log::info($sformatf("round %0d: fence answered in cycle %0d", r, fence_cycle));
          if (fence_cycle <= b_cycle) early_fences++;
        end
      end
      if (late_loads != 0 || early_fences != 0)
        sph_tb_log::fail($sformatf(
                         "%0d loads read their line before the older store's B and %0d fences completed before it",
                         late_loads,
                         early_fences
                         ));
      super.final_checks();
    endtask
  endclass

  // A younger load of context 0 traps on the window while its long scatter drains
  class sph_test_flush_during_scatter extends sph_drain_test;
    localparam longint unsigned TableBytes = 64'h1_0000;
    localparam int FenceLimit = 20000;
    localparam int Retries = 12;
    localparam int DelayMax = 1200;
    int gaps[$] = '{0, 1, 2, 3, 4, 6, 8, 12, 16, 24};
    longint unsigned store_lines[$][$];
    int scatter_index[$];
    int trap_index[$];
    int fence_index[$];
    int round_gap[$];
    int round_written[int];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Scatter at LMUL 8 and VLMAX over the table, then independent adds
    function void add_scatter(int gap);
      longint unsigned table_addr = ctx_base(0) + TableArea;
      longint unsigned offsets[$];
      longint unsigned lines_of_round[$];
      bit seen[longint unsigned];

      // Indices spread over the table, a few on the same line
      random_offsets(vlmax(64, 8), 8, TableBytes / 8, 3, 10, offsets);
      foreach (offsets[i]) begin
        longint unsigned line = line_of(table_addr + offsets[i]);
        if (seen.exists(line)) continue;
        seen[line] = 1;
        lines_of_round.push_back(line);
      end
      store_lines.push_back(lines_of_round);
      round_gap.push_back(gap);
      add_index_load(0, IndexReg, 64, offsets);
      add_data_load(0, StoreReg, 8, vlmax(64, 8), take_out(0, group_bytes(8)));
      scatter_index.push_back(cores[0].prog.size());
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), table_addr);

      // Independent work that lets the drain start before the trap
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      for (int i = 0; i < gap; i++) add(0, rvv::vadd_vi(1 + i % 7, 1 + i % 7, 1));
    endfunction

    // Load that crosses the window bound at element fault, unit-stride or strided, then a fence
    function void add_trap_load(int fault, bit strided);
      longint unsigned addr = ctx_base(0) + WinSize - 8 * longint'(fault);
      trap_index.push_back(cores[0].prog.size());
      if (strided) add(0, rvv::vlse(64, DataReg, 11, 12), addr, 8);
      else add(0, rvv::vle(64, DataReg, 11), addr);
      fence_index.push_back(cores[0].prog.size());
      add(0, rvv::fence());
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      watchdog.limit = 400000;
      set_latency(40, 80, 40, 80, 0);
      use_ctx(0, base, base + WinSize);
      cores[0].gap_pct = 0;
      cores[0].cmpl_ready_pct = 100;
      preload_bytes(base + TableArea, TableBytes);

      // Other contexts keep the sorter intake busy with dense strided loads
      for (int c = 1; c < NumCtx; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        cores[c].gap_pct = 0;
        cores[c].cmpl_ready_pct = 100;
        preload_bytes(ctx_base(c) + TableArea, LoadBytes);
        add(c, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      end

      foreach (gaps[r]) begin
        add_scatter(gaps[r]);
        add_trap_load($urandom_range(int'(vlmax(64, 1)) - 1, 0), r % 2 == 1);
      end
    endfunction

    // Count the lines that this round's scatter wrote before the trap, and check the fence
    // against the last B. Lines repeat across rounds, so only AWs after the scatter was
    // accepted count.
    function int check_round(int r);
      longint unsigned start = cores[0].accept_cycle[scatter_index[r]];
      longint unsigned trap_cycle = cores[0].resp_cycle[trap_index[r]];
      longint unsigned fence_cycle = cores[0].resp_cycle[fence_index[r]];
      longint unsigned last_b = 0;
      longint unsigned first_aw = 0;
      longint unsigned last_aw = 0;
      int written = 0;
      foreach (store_lines[r][i]) begin
        longint unsigned line = store_lines[r][i];
        longint unsigned aw = lines.first_aw_since(line, start);
        if (aw != 0 && aw < trap_cycle) written++;
        if (aw != 0 && (first_aw == 0 || aw < first_aw)) first_aw = aw;
        if (aw > last_aw) last_aw = aw;
        if (lines.b_last.exists(line) && lines.b_last[line] > last_b) last_b = lines.b_last[line];
      end
      sph_tb_log::info($sformatf(
                       "round %0d, %0d instructions between: %0d of %0d lines written at the trap, fence %0d cycles after it",
                       r,
                       round_gap[r],
                       written,
                       store_lines[r].size(),
                       fence_cycle - trap_cycle
                       ));
      sph_tb_log::info($sformatf(
                       "round %0d: scatter accepted in cycle %0d, lines written from cycle %0d to %0d, trap in cycle %0d",
                       r,
                       start,
                       first_aw,
                       last_aw,
                       trap_cycle
                       ));
      if (fence_cycle <= last_b)
        sph_tb_log::fail($sformatf(
                         "round %0d: fence answered in cycle %0d, before the store's last B in cycle %0d",
                         r,
                         fence_cycle,
                         last_b
                         ));
      return written;
    endfunction

    function bit mid_drain(int r, int written);
      return written > 0 && written < store_lines[r].size();
    endfunction

    // Check every round whose fence has answered
    task follow_rounds(ref bit checked[int], ref int met);
      foreach (trap_index[r]) begin
        if (checked.exists(r) || !cores[0].resp_cycle.exists(trap_index[r])) continue;
        if (!cores[0].resp_cycle.exists(fence_index[r])) begin
          if (sph_tb_log::cycle - cores[0].resp_cycle[trap_index[r]] > FenceLimit)
            sph_tb_log::fail(
                $sformatf("round %0d: no fence response %0d cycles after the trap", r, FenceLimit));
          continue;
        end
        checked[r] = 1;
        round_written[r] = check_round(r);
        if (mid_drain(r, round_written[r])) met++;
      end
    endtask

    virtual task body();
      int met = 0;
      bit checked[int];
      int delay_lo = 0;
      int delay_hi = DelayMax;
      start_monitor();
      slow_intake();
      cores[0].go = 1;

      // Follow each round's trap and fence
      while (!cores[0].done() || checked.size() < trap_index.size()) begin
        @(posedge vif.clk);
        follow_rounds(checked, met);
      end
      sph_tb_log::info($sformatf("%0d of %0d traps met the scatter mid-drain", met, gaps.size()));

      // Without a hit, offer a load that faults at element 0 a chosen number of cycles after
      // the scatter, because only such a load can trap before the scatter has finished. The
      // delay is halved toward the drain: up after a trap before the first AW, down after one
      // behind the last.
      for (int retry = 0; retry < Retries && met == 0; retry++) begin
        int r = trap_index.size();
        int delay = (delay_lo + delay_hi) / 2;
        int written;
        add_scatter(0);
        while (!cores[0].accept_cycle.exists(scatter_index[r])) @(posedge vif.clk);
        wait_cycles(delay);
        sph_tb_log::info(
            $sformatf(
            "retry %0d: faulting vlse64 offered %0d cycles after the scatter", retry, delay));
        add_trap_load(0, 1'b1);
        while (!cores[0].done()) begin
          @(posedge vif.clk);
          follow_rounds(checked, met);
        end
        follow_rounds(checked, met);
        if (!checked.exists(r)) sph_tb_log::fail($sformatf("round %0d was not checked", r));
        written = round_written[r];
        if (written == 0) delay_lo = delay;
        else if (written == store_lines[r].size()) delay_hi = delay;
      end
      feed_loads = 0;
      wait_cores();
      sph_tb_log::info($sformatf(
                       "%0d of %0d traps met the scatter mid-drain", met, trap_index.size()));
      if (met == 0)
        sph_tb_log::fail("no trap met the scatter while it drained, nothing was tested");
    endtask
  endclass

  // A weight-1 scatter drains beside weight-8 strided loads at the sorter intake
  class sph_test_drain_weighted_intake extends sph_drain_test;
    localparam longint unsigned TableBytes = 64'h1_0000;
    int stores = 4;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      watchdog.limit = 400000;
      set_latency(40, 80, 40, 80, 0);
      foreach (ports[p]) begin
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
      end
      for (int c = 0; c < NumCtx; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        cores[c].gap_pct = 0;
        cores[c].cmpl_ready_pct = 100;
      end

      // Scatters of context 0 at LMUL 8
      preload_bytes(base + TableArea, TableBytes);
      for (int s = 0; s < stores; s++) begin
        longint unsigned offsets[$];
        random_offsets(vlmax(64, 8), 8, TableBytes / 8, 5, 30, offsets);
        add_index_load(0, IndexReg, 64, offsets);
        add_data_load(0, StoreReg, 8, vlmax(64, 8), take_out(0, group_bytes(8)));
        add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), base + TableArea);
      end
      add(0, rvv::fence());

      // Dense strided loads, so that every group takes one or two lines
      for (int c = 1; c < NumCtx; c++) begin
        preload_bytes(ctx_base(c) + TableArea, LoadBytes);
        add(c, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      end
    endfunction

    virtual task body();
      longint unsigned ar_before[NumCtx];
      longint unsigned start;

      watch_requests();
      slow_intake();

      // Run the scatters while the loads keep the intake busy
      foreach (ar_before[c]) ar_before[c] = ar_seen[c];
      start = sph_tb_log::cycle;
      cores[0].go = 1;
      while (!cores[0].done()) @(posedge vif.clk);
      sph_tb_log::info($sformatf(
                       "context 0 finished %0d scatters in %0d cycles, %0d write bursts",
                       stores,
                       sph_tb_log::cycle - start,
                       aw_seen[0]
                       ));
      for (int c = 1; c < NumCtx; c++)
        sph_tb_log::info($sformatf(
                         "context %0d: %0d read bursts meanwhile", c, ar_seen[c] - ar_before[c]));

      // Stop the loads and check every register
      feed_loads = 0;
      wait_cores();
      for (int c = 0; c < NumCtx; c++) add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // Shared helpers of the copy tests
  class sph_copy_test extends sph_test_iso_base;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_vset_stream(int ctx, int count);
      for (int i = 0; i < count; i++)
      add(ctx, rvv::vsetvli(5, 10, $urandom_range(1, 0) ? 64 : 32, 1 << $urandom_range(3, 0)),
          longint'($urandom_range(300, 0)));
    endfunction
  endclass

  // Context 0 returns its shared registers while other contexts rename a vsetvli every cycle
  class sph_test_copy_under_busy_rename extends sph_copy_test;
    bit busy = 1;
    int busy_ctx[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      watchdog.limit = 200000;
      fixed_memory(100);
      for (int c = 0; c < NumCtx && c < 3; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        eager_core(c);
        if (c != 0) busy_ctx.push_back(c);
      end
    endfunction

    task keep_busy();
      while (busy) begin
        foreach (busy_ctx[i])
        if (cores[busy_ctx[i]].prog.size() - cores[busy_ctx[i]].next < 16)
          add_vset_stream(busy_ctx[i], 16);
        @(posedge vif.clk);
      end
    endtask

    virtual task body();
      longint unsigned line;
      int accepted_before = 0;
      int accepted_after = 0;
      int held;
      int bound;
      int waited = 0;

      // Start the vsetvli streams
      foreach (busy_ctx[i]) begin
        add_vset_stream(busy_ctx[i], 16);
        cores[busy_ctx[i]].go = 1;
      end
      fork
        keep_busy();
      join_none

      // Fill context 0's registers with copies held off, and let it go idle
      set_rs_min(0, 0);
      line = add_shared_take(0);
      cores[0].go = 1;
      release_when_renamed(0, line);
      while (!cores[0].done()) @(posedge vif.clk);
      held = probe_shared_held[0];
      sph_tb_log::info($sformatf("context 0 is idle with %0d shared registers", held));
      if (held == 0) sph_tb_log::fail("context 0 took no shared register, nothing to return");

      // Allow copies again and time the return while rename stays busy
      // Count from the RS write, which applies within two cycles
      foreach (busy_ctx[i]) accepted_before += cores[busy_ctx[i]].accepted;
      apb.write(ctx_reg(0, RegRs), rs_value(2, rs_cap_reset()));
      bound = copy_return_bound(held) + 2;
      while (probe_shared_held[0] != 0 && waited < 4 * bound) begin
        @(posedge vif.clk);
        waited++;
      end
      foreach (busy_ctx[i]) accepted_after += cores[busy_ctx[i]].accepted;
      sph_tb_log::info($sformatf(
                       "context 0 holds %0d shared registers %0d cycles after the RS write, bound %0d",
                       probe_shared_held[0],
                       waited,
                       bound
                       ));
      sph_tb_log::info($sformatf(
                       "the busy contexts had %0d instructions accepted in those %0d cycles",
                       accepted_after - accepted_before,
                       waited
                       ));
      if (probe_shared_held[0] != 0 || waited > bound)
        sph_tb_log::fail($sformatf(
                         "context 0 returned %0d of %0d shared registers in %0d cycles, bound %0d",
                         held - probe_shared_held[0],
                         held,
                         waited,
                         bound
                         ));

      // Stop the streams and check every register
      apb.check(ctx_reg(0, RegRs), rs_value(2, rs_cap_reset()), 32'h1F1F);
      busy = 0;
      wait_cores();
      foreach (ctx_used[c]) if (ctx_used[c]) add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // A disabled context's shared registers must not cost an enabled context its RS minimum
  class sph_test_copy_disabled_ctx extends sph_copy_test;
    int victim = 0;
    int busy_ctx = -1;
    int off_ctx;
    int victim_min;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      off_ctx = NumCtx - 1;
      if (NumCtx > 2) busy_ctx = 1;
      victim_min = NumCtx > 2 ? RsEntries / 2 : RsEntries;
    endfunction

    virtual function void build();
      watchdog.limit = 300000;
      fixed_memory(100);
      foreach (cores[c]) begin
        if (c != victim && c != busy_ctx && c != off_ctx) continue;
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        eager_core(c);
      end
      if (busy_ctx >= 0) begin
        kernel[busy_ctx] = KernelFma;
        weight[busy_ctx] = 15;
        add_prologue(busy_ctx);
      end
    endfunction

    // Victim's micro-ops fill exactly its RS minimum behind one held load
    function longint unsigned add_victim(int count);
      longint unsigned line = ctx_base(victim) + HeldOffset + 64'h1000;
      int port = int'((line / InterleaveBytes) % NumPorts);
      preload_bytes(line, LineBytes);
      ports[port].hold_line(line, 0);
      add(victim, rvv::vsetvli(5, 10, 64, 1), LineBytes / 8);
      add(victim, rvv::vle(64, 1, 11), line);
      for (int v = 2; v <= count; v++) add(victim, rvv::vadd_vi(v, 1, v % 15));
      return line;
    endfunction

    virtual task body();
      longint unsigned line;
      longint unsigned victim_line;
      int held;
      int held_after;
      bit [31:0] dstall;

      // The context to be disabled fills its registers with copies held off
      write_weights();
      apb.write(ctx_reg(off_ctx, RegArb), {16'h0, 8'h00, 4'h0, 4'h1});
      set_rs_min(off_ctx, 0);
      line = add_shared_take(off_ctx);
      cores[off_ctx].go = 1;
      release_when_renamed(off_ctx, line);
      while (!cores[off_ctx].done()) @(posedge vif.clk);
      held = probe_shared_held[off_ctx];
      sph_tb_log::info($sformatf("context %0d is idle with %0d shared registers", off_ctx, held));
      if (held == 0) sph_tb_log::fail("the context took no shared register, nothing to test");

      // Busy lanes, so that a copy would wait long in the RS banks
      if (busy_ctx >= 0) begin
        start_feeding(busy_ctx);
        fork
          feed();
        join_none
        wait_cycles(300);
      end

      // The sequence of the finding, every write accepted
      apb.write(ctx_reg(victim, RegRs), rs_value(victim_min, rs_cap_reset()));
      if (busy_ctx >= 0) apb.write(ctx_reg(busy_ctx, RegRs), rs_value(victim_min, rs_cap_reset()));
      wait_cycles(200);
      apb.write(ctx_reg(off_ctx, RegCtrl), 32'h0);
      cores[off_ctx].expect_disabled = 1;
      set_rs_min(off_ctx, 2);
      apb.check(ctx_reg(victim, RegRs), rs_value(victim_min, rs_cap_reset()), 32'h1F1F);
      sph_tb_log::info($sformatf(
                       "context %0d disabled with RS minimum 2, context %0d at minimum %0d",
                       off_ctx,
                       victim,
                       victim_min
                       ));

      // Victim fills its minimum while the disabled context's copies could run
      probe_clear();
      probe_counting = 1;
      cores[victim].gap_pct = 100;
      cores[victim].gap_max = 12;
      victim_line = add_victim(victim_min);
      cores[victim].go = 1;
      wait_cycles(1500);
      held_after = probe_shared_held[off_ctx];
      ports[int'((victim_line/InterleaveBytes)%NumPorts)].release_line(victim_line, 0);
      while (!cores[victim].done()) @(posedge vif.clk);
      probe_counting = 0;
      apb.read(ctx_reg(victim, RegDstall), dstall);
      sph_tb_log::info($sformatf(
                       "context %0d: %0d rename cycles waiting for an RS entry, %0d for a shared one, DSTALL %0d",
                       victim,
                       probe_count[victim][ProbeRs],
                       probe_count[victim][ProbeRsShared],
                       dstall
                       ));
      sph_tb_log::info(
          $sformatf(
          "disabled context %0d went from %0d to %0d shared registers", off_ctx, held, held_after));
      if (held_after != held)
        sph_tb_log::fail($sformatf(
                         "disabled context %0d sent copies, its shared registers went from %0d to %0d",
                         off_ctx,
                         held,
                         held_after
                         ));
      if (probe_count[victim][ProbeRs] + probe_count[victim][ProbeRsShared] != 0)
        sph_tb_log::fail($sformatf(
                         "context %0d waited %0d rename cycles for an RS entry inside its minimum",
                         victim,
                         probe_count[victim][ProbeRs] + probe_count[victim][ProbeRsShared]
                         ));

      // Restore the minimums, enable the context again and check every register
      foreach (feeding[c]) feeding[c] = 0;
      if (busy_ctx >= 0) wait_cores();
      apb.write(ctx_reg(victim, RegRs), rs_value(2, rs_cap_reset()));
      if (busy_ctx >= 0) apb.write(ctx_reg(busy_ctx, RegRs), rs_value(2, rs_cap_reset()));
      cores[off_ctx].expect_disabled = 0;
      apb.write(ctx_reg(off_ctx, RegCtrl), 32'h1);
      foreach (ctx_used[c]) if (ctx_used[c]) add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_store_then_load_line store_then_load;
    sph_test_flush_during_scatter flush_scatter;
    sph_test_drain_weighted_intake weighted_intake;
    sph_test_copy_under_busy_rename busy_rename;
    sph_test_copy_disabled_ctx disabled_ctx;
    case (name)
      "store_then_load_line": begin
        store_then_load = new(name, vif);
        return store_then_load;
      end
      "flush_during_scatter": begin
        flush_scatter = new(name, vif);
        return flush_scatter;
      end
      "drain_weighted_intake": begin
        weighted_intake = new(name, vif);
        return weighted_intake;
      end
      "copy_under_busy_rename": begin
        busy_rename = new(name, vif);
        return busy_rename;
      end
      "copy_disabled_ctx": begin
        disabled_ctx = new(name, vif);
        return disabled_ctx;
      end
      default: return null;
    endcase
  endfunction

endpackage
