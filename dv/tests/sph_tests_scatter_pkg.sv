// Scatter and store-path tests

package sph_tests_scatter_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Store groups taken by the sorter, from the intake probe
  longint unsigned intake_cycle[$];
  int intake_ctx[$];
  int intake_tag[$];

  function automatic void note_intake(int ctx, int tag);
    intake_cycle.push_back(sph_tb_log::cycle);
    intake_ctx.push_back(ctx);
    intake_tag.push_back(tag);
  endfunction

  // Write bursts as the AXI write channel shows them
  class sph_scatter_base extends sph_tb_test;
    int aw_open[NumPorts];
    int aw_open_max[NumPorts];
    longint unsigned aw_addr[$];
    int aw_beats[$];
    longint unsigned aw_cycle[$];
    bit track_open = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      foreach (aw_open[p]) begin
        aw_open[p] = 0;
        aw_open_max[p] = 0;
      end
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    // Count writes from AW to B on every port
    task monitor();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) continue;
        for (int p = 0; p < NumPorts; p++) begin
          if (vif.vpu_mem_aw_valid[p] === 1'b1 && vif.mem_vpu_aw_ready[p] === 1'b1) begin
            aw_open[p]++;
            aw_addr.push_back(vif.vpu_mem_aw[p].addr);
            aw_beats.push_back(int'(vif.vpu_mem_aw[p].len) + 1);
            aw_cycle.push_back(sph_tb_log::cycle);
          end
          if (vif.mem_vpu_b_valid[p] === 1'b1 && vif.vpu_mem_b_ready[p] === 1'b1) aw_open[p]--;
          if (track_open && aw_open[p] > aw_open_max[p]) aw_open_max[p] = aw_open[p];
        end
      end
    endtask

    // Write bursts that touch [lo, hi) since a cycle
    function int aw_count(longint unsigned lo, longint unsigned hi, longint unsigned since = 0);
      int count = 0;
      foreach (aw_addr[i]) begin
        if (aw_cycle[i] >= since && aw_addr[i] < hi && aw_addr[i] + aw_beats[i] * LineBytes > lo)
          count++;
      end
      return count;
    endfunction

    function longint unsigned last_aw_cycle(longint unsigned lo, longint unsigned hi);
      longint unsigned at = 0;
      foreach (aw_addr[i]) begin
        if (aw_addr[i] < hi && aw_addr[i] + aw_beats[i] * LineBytes > lo) at = aw_cycle[i];
      end
      return at;
    endfunction

    function void set_latency(int lat_min, int lat_max);
      foreach (ports[p]) begin
        ports[p].lat_min = lat_min;
        ports[p].lat_max = lat_max;
      end
    endfunction

    // Set the test base flag too, because the run copies it into the model after build
    function void extended();
      mem_extended_legal = 1;
      model.mem_extended_legal = 1'b1;
    endfunction

    function void start_monitor();
      fork
        monitor();
      join_none
    endfunction

    // Index vector of EEW ieew, loaded into vreg
    function void load_index(int ctx, int sew, int lmul, int ieew, int vreg, longint unsigned addr,
                             longint unsigned offsets[$]);
      int index_lmul = lmul * ieew / sew;
      if (index_lmul < 1) index_lmul = 1;
      foreach (offsets[i]) preload_elem(addr + i * (ieew / 8), ieew, offsets[i]);
      add(ctx, rvv::vsetvli(5, 10, ieew, index_lmul), offsets.size());
      add(ctx, rvv::vle(ieew, vreg, 11), addr);
    endfunction

    // Mask bits in v0, loaded as data
    function void load_mask(int ctx, longint unsigned addr, int kind);
      for (int i = 0; i < Vlen / 8; i++) begin
        byte unsigned value;
        case (kind)
          0: value = 8'h00;
          1: value = 8'hFF;
          default: value = byte'($urandom());
        endcase
        preload8(addr + i, value);
      end
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(ctx, rvv::vle(64, 0, 11), addr);
    endfunction
  endclass

  // Context 0 waits on its own held write while context 1 drains
  class sph_test_drain_independent extends sph_scatter_base;
    longint unsigned line_a;
    longint unsigned out_b;
    int hold_cycles = 300;
    int bound = 300;
    longint unsigned held_at = 0;
    longint unsigned started_at = 0;
    longint unsigned released_at = 0;
    int fence0_index;
    int fence1_index;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      longint unsigned base1 = ctx_base(1);
      line_a = base0 + 64'h2000;
      out_b  = base1 + 64'h4000;
      set_latency(40, 80);
      use_ctx(0, base0, base0 + WinSize);
      use_ctx(1, base1, base1 + WinSize);
      preload_fp(base0, 64, 64);
      preload_fp(base1, 64, 64);

      // Two stores to line A, the second held behind the first one's B
      add(0, rvv::vsetvli(5, 10, 64, 1), 8);
      add(0, rvv::vle(64, 3, 11), base0);
      add(0, rvv::vle(64, 4, 11), base0 + 64'h100);
      add(0, rvv::vse(64, 3, 12), line_a);
      add(0, rvv::vse(64, 4, 12), line_a);
      fence0_index = 5;
      add(0, rvv::fence());

      // Stores of context 1 to lines of its own
      add(1, rvv::vsetvli(5, 10, 64, 1), 16);
      add(1, rvv::vle(64, 1, 11), base1);
      add(1, rvv::vse(64, 1, 12), out_b);
      add(1, rvv::vse(64, 1, 12), out_b + 64'h400);
      add(1, rvv::vse(64, 1, 12), out_b + 64'h800);
      fence1_index = 5;
      add(1, rvv::fence());
    endfunction

    virtual task body();
      int waited = 0;
      start_monitor();
      ports[port_of(line_a)].hold_line(line_a, 1);
      cores[0].go = 1;

      // Start context 1 once context 0's first write waits for its B
      while (ports[port_of(
          line_a
      )].held_count(
          line_a, 1
      ) == 0) begin
        @(posedge vif.clk);
        waited++;
        if (waited > 20000) sph_tb_log::fail("the first store to line A never reached AXI");
      end
      held_at = sph_tb_log::cycle;
      sph_tb_log::info($sformatf("write of line A held at cycle %0d", held_at));
      started_at  = sph_tb_log::cycle;
      cores[1].go = 1;
      fork
        begin
          wait_cycles(hold_cycles);
          released_at = sph_tb_log::cycle;
          ports[port_of(line_a)].release_line(line_a, 1);
          sph_tb_log::info($sformatf("write of line A released at cycle %0d", released_at));
        end
      join_none
      wait_cores();
    endtask

    virtual task final_checks();
      longint unsigned fence0_at = cores[0].resp_cycle[fence0_index];
      longint unsigned fence1_at = cores[1].resp_cycle[fence1_index];
      int writes_a = aw_count(line_a, line_a + LineBytes);
      sph_tb_log::info($sformatf(
                       "context 1 fence %0d cycles after its start, context 0 fence at %0d",
                       fence1_at - started_at,
                       fence0_at
                       ));
      if (fence1_at >= released_at)
        sph_tb_log::fail("context 1 completed only after context 0's held write was released");
      if (fence1_at - started_at > bound)
        sph_tb_log::fail($sformatf(
                         "context 1 took %0d cycles, bound %0d", fence1_at - started_at, bound));
      if (writes_a != 2) sph_tb_log::fail($sformatf("%0d writes to line A, expected 2", writes_a));
      if (last_aw_cycle(line_a, line_a + LineBytes) <= released_at)
        sph_tb_log::fail("the second write to line A went out before the first one's B");
      if (fence0_at <= released_at)
        sph_tb_log::fail("context 0's fence completed before its held write had its B");
    endtask
  endclass

  // A scatter over four chunks keeps several writes open, and 16 equal indices write once
  class sph_test_scatter_chunk_overlap extends sph_scatter_base;
    longint unsigned region;
    longint unsigned same_line;
    int max_open = 0;
    int same_writes = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned offsets[$];
      int order[$];
      extended();
      use_ctx(0, base, base + WinSize);
      region = base + 64'h8000;
      same_line = base + 64'hA040;
      preload_fp(base, 64, 16);

      // Sixteen distinct lines of four chunks, in random order
      for (int i = 0; i < 16; i++) order.push_back(i);
      order.shuffle();
      foreach (order[i])
      offsets.push_back(64'h8000 + order[i] * LineBytes + 8 * $urandom_range(7, 0));
      load_index(0, 64, 1, 64, 16, base + 64'h1000, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 1), 16);
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vsoxei(64, 8, 12, 16), base);
      add(0, rvv::fence());

      // Sixteen equal indices
      offsets.delete();
      for (int i = 0; i < 16; i++) offsets.push_back(64'hA048);
      load_index(0, 64, 1, 64, 17, base + 64'h1100, offsets);
      add(0, rvv::vsetvli(5, 10, 64, 1), 16);
      add(0, rvv::vsoxei(64, 8, 12, 17), base);
      add(0, rvv::fence());
    endfunction

    virtual task body();
      start_monitor();
      track_open = 1;
      start_cores();
      wait_cores();
    endtask

    virtual task final_checks();
      foreach (aw_open_max[p]) if (aw_open_max[p] > max_open) max_open = aw_open_max[p];
      same_writes = aw_count(same_line, same_line + LineBytes);
      sph_tb_log::info($sformatf(
                       "%0d writes to the 16 lines, at most %0d open at once, %0d to the shared line",
                       aw_count(
                           region, region + 16 * LineBytes
                       ),
                       max_open,
                       same_writes
                       ));
      if (max_open < 2) sph_tb_log::fail("never more than one write open during the scatter");
      if (same_writes != 1)
        sph_tb_log::fail($sformatf("%0d writes for 16 equal indices, expected 1", same_writes));
    endtask
  endclass

  // Strided, masked and indexed stores at both SEWs against the reference
  class sph_test_scatter_forms extends sph_scatter_base;
    longint unsigned empty_lo;
    longint unsigned empty_hi;
    longint unsigned index_at;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function longint unsigned random_offset(longint unsigned lo, longint unsigned span, int size);
      return lo + ($urandom_range(int'(span / size) - 1, 0) * size);
    endfunction

    function void add_strided(int sew, int lmul, longint unsigned base, longint unsigned out,
                              bit masked);
      longint unsigned vl = $urandom_range(int'(vlmax(sew, lmul)), 1);
      longint signed   stride = longint'(sew / 8) * $urandom_range(20, 0);
      if ($urandom_range(3, 0) == 0) stride = -stride;
      if ($urandom_range(5, 0) == 0) stride = 0;
      if (stride < 0) out = out + vl * longint'(-stride);
      sph_tb_log::info($sformatf(
                       "strided store, SEW %0d LMUL %0d vl %0d stride %0d masked %0d",
                       sew,
                       lmul,
                       vl,
                       stride,
                       masked
                       ));
      add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
      add(0, rvv::vle(sew, 8, 11), base);
      add(0, rvv::vsse(sew, 8, 12, 13, !masked), out, stride);
    endfunction

    function void add_indexed(int sew, int lmul, int ieew, longint unsigned base,
                              longint unsigned out, bit masked, bit ordered);
      longint unsigned vl = $urandom_range(int'(vlmax(sew, lmul)), 1);
      longint unsigned offsets[$];
      for (longint unsigned i = 0; i < vl; i++) begin
        // Mostly distinct words, with some repeated ones
        if (i > 0 && $urandom_range(5, 0) == 0)
          offsets.push_back(offsets[$urandom_range(int'(i)-1, 0)]);
        else offsets.push_back(random_offset(0, 64'h4000, sew / 8));
      end
      sph_tb_log::info($sformatf(
                       "indexed store, SEW %0d LMUL %0d index EEW %0d vl %0d masked %0d ordered %0d",
                       sew,
                       lmul,
                       ieew,
                       vl,
                       masked,
                       ordered
                       ));
      // Give every case its own index table, because all preloads land before the run
      load_index(0, sew, lmul, ieew, 16, index_at, offsets);
      index_at += 64'h1000;
      add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
      add(0, rvv::vle(sew, 8, 11), base);
      if (ordered) add(0, rvv::vsoxei(ieew, 8, 12, 16, !masked), out);
      else add(0, rvv::vsuxei(ieew, 8, 12, 16, !masked), out);
    endfunction

    // Forms to run: strided, masked, indexed
    bit run_strided = 0;
    bit run_masked  = 0;
    bit run_indexed = 0;

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned out = base + 64'h10000;
      int sews[2] = '{32, 64};
      extended();
      use_ctx(0, base, base + WinSize);
      preload_fp(base, 64, vlmax(64, 8));
      empty_lo = 0;
      empty_hi = 0;
      index_at = base + 64'h4000;

      foreach (sews[s]) begin
        int sew = sews[s];

        // Strided, with and without a mask
        for (int k = 0; k < 3 && run_strided; k++) begin
          add_strided(sew, 1 << $urandom_range(2, 0), base, out, 1'b0);
          out += 64'h4000;
        end
        if (run_masked) begin
          load_mask(0, base + 64'h3000, 2);
          add_strided(sew, 1 << $urandom_range(2, 0), base, out, 1'b1);
          out += 64'h4000;
          add(0, rvv::vsetvli(5, 10, sew, 2), $urandom_range(int'(vlmax(sew, 2)), 1));
          add(0, rvv::vle(sew, 8, 11), base);
          add(0, rvv::vse(sew, 8, 12, 1'b0), out);
          out += 64'h4000;
        end

        // Indexed at both index widths, ordered and unordered
        for (int ieew = 32; ieew <= 64; ieew += 32) begin
          if (run_indexed) begin
            add_indexed(sew, 1 << $urandom_range(1, 0), ieew, base, out, 1'b0, $urandom_range(1, 0
                        ));
            out += 64'h4000;
          end
          if (run_masked) begin
            load_mask(0, base + 64'h3000, 2);
            add_indexed(sew, 1 << $urandom_range(1, 0), ieew, base, out, 1'b1, $urandom_range(1, 0
                        ));
            out += 64'h4000;
          end
        end
      end

      // All-masked unit-stride, strided and indexed stores write nothing
      if (run_masked) begin
        empty_lo = out;
        empty_hi = out + 64'h4000;
        load_mask(0, base + 64'h3000, 0);
        add(0, rvv::vsetvli(5, 10, 64, 2), 100);
        add(0, rvv::vse(64, 8, 12, 1'b0), out);
        add(0, rvv::vsse(64, 8, 12, 13, 1'b0), out, 24);
        add_indexed(64, 1, 64, base, out, 1'b1, 1'b0);
      end
      add(0, rvv::fence());
    endfunction

    virtual task body();
      start_monitor();
      start_cores();
      wait_cores();
    endtask

    virtual task final_checks();
      int writes = aw_count(empty_lo, empty_hi);
      if (writes != 0) sph_tb_log::fail($sformatf("%0d writes from an all-masked store", writes));
    endtask
  endclass

  // Drain rates: sorter intake and W channel busy cycles while one store drains
  // The stores wait behind a load whose line is held, so their data, indices and window
  // checks are all in before the first commit, and the drain alone sets the rate.
  class sph_test_drain_rate extends sph_scatter_base;
    typedef enum {
      RateIntake,
      RateLines,
      RateStrided
    } rate_e;

    rate_e kind = RateIntake;
    real target = 0.9;
    longint unsigned gate_line;
    int hold_cycles = 1500;
    longint unsigned w_first[NumPorts];
    longint unsigned w_last[NumPorts];
    longint unsigned w_beats[NumPorts];
    longint unsigned released_at = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      foreach (w_beats[p]) begin
        w_first[p] = 0;
        w_last[p]  = 0;
        w_beats[p] = 0;
      end
    endfunction

    // Offsets of one store, in bytes from its output
    function void make_offsets(int count, output longint unsigned offsets[$]);
      offsets.delete();
      if (kind == RateIntake) begin
        // Each group of 16 falls in one line of each port, in random order
        for (int g = 0; g < count / 16; g++) begin
          longint unsigned group[$];
          for (int k = 0; k < 16; k++) begin
            group.push_back(
                longint'(g) * 2 * InterleaveBytes + (k / 8) * InterleaveBytes + (k % 8) * 8);
          end
          group.shuffle();
          foreach (group[k]) offsets.push_back(group[k]);
        end
      end else begin
        // Every element in a line of its own, lines in random order
        for (int i = 0; i < count; i++) offsets.push_back(longint'(i) * LineBytes);
        offsets.shuffle();
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned out = base + 64'h20000;
      longint unsigned count = vlmax(64, 8);
      longint unsigned offsets[$];
      extended();
      use_ctx(0, base, base + WinSize);
      foreach (ports[p]) begin
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
      end
      set_latency(40, 40);

      // Answer writes after 20 cycles, so that a context's write trackers cover one burst a cycle
      foreach (ports[p]) begin
        ports[p].b_lat_min = 20;
        ports[p].b_lat_max = 20;
      end
      preload_fp(base, 64, count);
      gate_line = base + 64'h8000;
      preload_fp(gate_line, 64, 8);

      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      add(0, rvv::vle(64, 8, 11), base);
      if (kind != RateStrided) begin
        make_offsets(int'(count), offsets);
        load_index(0, 64, 8, 64, 16, base + 64'h10000, offsets);
        add(0, rvv::vsetvli(5, 10, 64, 8), count);
      end
      add(0, rvv::vsetvli(5, 10, 64, 1), 8);
      add(0, rvv::vle(64, 24, 11), gate_line);
      add(0, rvv::vsetvli(5, 10, 64, 8), count);
      case (kind)
        RateIntake: begin
          add(0, rvv::vsuxei(64, 8, 12, 16), out);
          add(0, rvv::vsoxei(64, 8, 12, 16), out + 64'h10000);
        end
        RateLines: add(0, rvv::vsuxei(64, 8, 12, 16), out);
        default:   add(0, rvv::vsse(64, 8, 12, 13), out, LineBytes);
      endcase
      add(0, rvv::fence());
    endfunction

    // Count W beats per port
    task watch_w();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1 || released_at == 0) continue;
        for (int p = 0; p < NumPorts; p++) begin
          if (vif.vpu_mem_w_valid[p] === 1'b1 && vif.mem_vpu_w_ready[p] === 1'b1) begin
            if (w_beats[p] == 0) w_first[p] = sph_tb_log::cycle;
            w_last[p] = sph_tb_log::cycle;
            w_beats[p]++;
          end
        end
      end
    endtask

    virtual task body();
      ports[port_of(gate_line)].hold_line(gate_line, 1'b0);
      intake_cycle.delete();
      intake_ctx.delete();
      intake_tag.delete();
      start_monitor();
      fork
        watch_w();
        begin
          wait_cycles(hold_cycles);
          released_at = sph_tb_log::cycle;
          sph_tb_log::info($sformatf("gate load released at cycle %0d", released_at));
          ports[port_of(gate_line)].release_line(gate_line, 1'b0);
        end
      join_none
      start_cores();
      wait_cores();
    endtask

    // Busy share of the cycles from the first to the last event
    function real share(longint unsigned events, longint unsigned first, longint unsigned last);
      if (events == 0) return 0.0;
      return real'(events) / real'(last - first + 1);
    endfunction

    function void check_share(string check, string what, real busy);
      sph_tb_log::info($sformatf(
                       "drain rate: %s busy in %0.1f%% of the drain's cycles", what, 100.0 * busy));
      if (busy < target)
        sph_tb_log::miss(check, $sformatf(
                         "%s busy in %0.1f%% of the drain's cycles, below %0.0f%%",
                         what,
                         100.0 * busy,
                         100.0 * target
                         ));
    endfunction

    virtual task final_checks();
      if (kind == RateIntake) begin
        int tags[$];
        foreach (intake_tag[i]) if (!(intake_tag[i] inside {tags})) tags.push_back(intake_tag[i]);
        if (tags.size() != 2)
          sph_tb_log::fail($sformatf("%0d stores seen at the sorter intake, 2 expected", tags.size()
                           ));
        foreach (tags[t]) begin
          longint unsigned first = 0;
          longint unsigned last = 0;
          longint unsigned groups = 0;
          foreach (intake_tag[i]) begin
            if (intake_tag[i] != tags[t]) continue;
            if (groups == 0) first = intake_cycle[i];
            last = intake_cycle[i];
            groups++;
          end
          sph_tb_log::info($sformatf(
                           "store %0d: %0d groups from cycle %0d to %0d", t, groups, first, last));
          check_share("intake_rate", $sformatf("sorter intake, store %0d", t), share(
                      groups, first, last));
        end
      end else begin
        for (int p = 0; p < NumPorts; p++) begin
          sph_tb_log::info(
              $sformatf(
              "port %0d: %0d W beats from cycle %0d to %0d", p, w_beats[p], w_first[p], w_last[p]));
          check_share("w_rate", $sformatf("W channel of port %0d", p), share(
                      w_beats[p], w_first[p], w_last[p]));
        end
      end
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_drain_independent drain_independent;
    sph_test_scatter_chunk_overlap chunk_overlap;
    sph_test_scatter_forms forms;
    sph_test_drain_rate rate;
    case (name)
      "drain_independent": begin
        drain_independent = new(name, vif);
        return drain_independent;
      end
      "scatter_chunk_overlap": begin
        chunk_overlap = new(name, vif);
        return chunk_overlap;
      end
      "scatter_strided", "scatter_masked", "scatter_indexed": begin
        forms = new(name, vif);
        forms.run_strided = (name == "scatter_strided");
        forms.run_masked = (name == "scatter_masked");
        forms.run_indexed = (name == "scatter_indexed");
        return forms;
      end
      "scatter_rate", "scatter_lines_rate", "strided_store_rate": begin
        rate = new(name, vif);
        if (name == "scatter_lines_rate") rate.kind = sph_test_drain_rate::RateLines;
        if (name == "strided_store_rate") rate.kind = sph_test_drain_rate::RateStrided;
        return rate;
      end
      default: return null;
    endcase
  endfunction

endpackage
