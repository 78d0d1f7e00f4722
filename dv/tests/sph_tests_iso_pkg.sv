// Isolation, fairness and throughput tests

package sph_tests_iso_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Context register offsets
  localparam bit [11:0] RegCtrl = 12'h00;
  localparam bit [11:0] RegArb = 12'h04;
  localparam bit [11:0] RegPreg = 12'h18;
  localparam bit [11:0] RegRs = 12'h1C;
  localparam bit [11:0] RegRdTrk = 12'h20;
  localparam bit [11:0] RegWrTrk = 12'h24;
  localparam bit [11:0] RegSdb = 12'h28;
  localparam bit [11:0] RegElemOpsLo = 12'h30;
  localparam bit [11:0] RegDstall = 12'h38;
  localparam bit [11:0] RegMstall = 12'h3C;

  // Caps of a context that runs alone, from the user guide
  localparam int SingleRsCap = 14;
  localparam int SingleRdTrkCapLarge = 120;
  localparam int SingleRdTrkCapSmall = 56;

  // What holds each context, counted by the probes bound into rename, decode and the ROB
  typedef enum {
    ProbeDispatch,
    ProbeEmpty,
    ProbeRob,
    ProbeXlu,
    ProbeRs,
    ProbeRsShared,
    ProbePreg,
    ProbePregShared,
    ProbeSdb,
    ProbeSdbShared,
    ProbeOutranked,
    ProbeLost,
    ProbeNoOffer,
    ProbeIqFull,
    ProbeMoqFull,
    ProbeOtherRefuse,
    ProbeHeadStore,
    ProbeHeadLoad,
    ProbeHeadXlu,
    ProbeHeadLg,
    ProbeHeadOther,
    ProbeCauses
  } probe_e;

  bit probe_counting = 0;
  longint unsigned probe_cycles[NumCtx];
  longint unsigned probe_count[NumCtx][ProbeCauses];
  longint unsigned probe_rob_sum[NumCtx];
  longint unsigned probe_slot_sum[NumCtx];
  longint unsigned probe_done_sum[NumCtx];
  longint unsigned probe_drain_state[NumCtx][32];
  longint unsigned probe_tracker_sum[NumCtx];
  longint unsigned probe_tracker_wait[NumCtx];
  int probe_shared_held[NumCtx];
  int probe_shared_committed[NumCtx];
  int probe_shared_peak[NumCtx];

  function automatic void probe_rename(int ctx, probe_e cause);
    if (!probe_counting) return;
    probe_cycles[ctx]++;
    probe_count[ctx][cause]++;
  endfunction

  function automatic void probe_issue(int ctx, probe_e cause);
    if (probe_counting) probe_count[ctx][cause]++;
  endfunction

  function automatic void probe_rob(int ctx, probe_e cause);
    if (probe_counting) probe_count[ctx][cause]++;
  endfunction

  function automatic void probe_rob_count(int ctx, int count);
    if (probe_counting) probe_rob_sum[ctx] += longint'(count);
  endfunction

  function automatic void probe_slots(int ctx, int held, int committed);
    if (!probe_counting) return;
    probe_slot_sum[ctx] += longint'(held);
    probe_done_sum[ctx] += longint'(committed);
  endfunction

  // Summed over the ports
  function automatic void probe_trackers(int ctx, int held, bit waiting);
    if (!probe_counting) return;
    probe_tracker_sum[ctx] += longint'(held);
    if (waiting) probe_tracker_wait[ctx]++;
  endfunction

  function automatic void probe_drain(int ctx, int state);
    if (probe_counting) probe_drain_state[ctx][state]++;
  endfunction

  // Cycles in which the cross-lane unit reports work of a flushed epoch, counted always
  longint unsigned xlu_stale_cycles[NumCtx];

  function automatic void probe_xlu_stale(int ctx);
    xlu_stale_cycles[ctx]++;
  endfunction

  function automatic void probe_clear();
    foreach (probe_drain_state[c, k]) probe_drain_state[c][k] = 0;
    foreach (probe_count[c, k]) probe_count[c][k] = 0;
    foreach (probe_cycles[c]) begin
      probe_cycles[c] = 0;
      probe_rob_sum[c] = 0;
      probe_slot_sum[c] = 0;
      probe_done_sum[c] = 0;
      probe_tracker_sum[c] = 0;
      probe_tracker_wait[c] = 0;
    end
  endfunction

  // Print one line per context, each cause as a percentage of the cycles counted
  function automatic void probe_report(string phase);
    for (int c = 0; c < NumCtx; c++) begin
      string text = "";
      real   cycles = probe_cycles[c] > 0 ? real'(probe_cycles[c]) : 1.0;
      for (int k = 0; k < int'(ProbeCauses); k++) begin
        probe_e cause = probe_e'(k);
        if (probe_count[c][k] == 0) continue;
        text = {
          text, $sformatf(" %s %0.1f", cause.name(), 100.0 * real'(probe_count[c][k]) / cycles)
        };
      end
      sph_tb_log::info(
          $sformatf(
          "%s: probe context %0d, ROB %0.1f,%s", phase, c, real'(probe_rob_sum[c]) / cycles, text));
      sph_tb_log::info($sformatf(
                       "%s: probe context %0d, read trackers %0.1f held, waiting %0.1f%% of port cycles",
                       phase,
                       c,
                       real'(probe_tracker_sum[c]) / cycles,
                       100.0 * real'(probe_tracker_wait[c]) / (cycles * NumPorts)
                       ));
      text = "";
      for (int k = 0; k < 32; k++)
      if (probe_drain_state[c][k] != 0)
        text = {text, $sformatf(" %0d:%0.1f", k, 100.0 * real'(probe_drain_state[c][k]) / cycles)};
      sph_tb_log::info($sformatf(
                       "%s: probe context %0d, store slots %0.1f held, %0.1f committed, drain states%s",
                       phase,
                       c,
                       real'(probe_slot_sum[c]) / cycles,
                       real'(probe_done_sum[c]) / cycles,
                       text
                       ));
    end
  endfunction

  // Kernels a saturating context can run
  typedef enum {
    KernelLoop,
    KernelLoop32,
    KernelGather,
    KernelStrided,
    KernelRegGather,
    KernelFma,
    KernelLoadFma
  } kernel_e;

  // Shared machinery of the isolation tests and measurements
  class sph_test_iso_base extends sph_tb_test;
    bit feeding[NumCtx];
    kernel_e kernel[NumCtx];
    int weight[NumCtx];
    int iterations[NumCtx];
    int ahead = 24;
    bit missed = 0;
    string missed_text = "";

    // Buffers of each context, offsets within its window
    localparam longint unsigned SrcOffset = 64'h0_0000;
    localparam longint unsigned DstOffset = 64'h4_0000;
    localparam longint unsigned IdxOffset = 64'h8_0000;
    localparam longint unsigned TableOffset = 64'hA_0000;
    localparam longint unsigned TableBytes = 64'h4_0000;
    localparam int SrcBuffers = 4;
    localparam int DstBuffers = 4;
    localparam longint unsigned TableStride = 64'd448;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
      foreach (weight[c]) begin
        weight[c] = 1;
        feeding[c] = 0;
        kernel[c] = KernelLoop;
        iterations[c] = 0;
      end
    endfunction

    // Fixed memory latency without backpressure
    function void fixed_memory(int latency);
      foreach (ports[p]) begin
        ports[p].lat_min   = latency;
        ports[p].lat_max   = latency;
        ports[p].ready_pct = 100;
        ports[p].valid_pct = 100;
      end
    endfunction

    static function string kernel_text(kernel_e kind);
      case (kind)
        KernelLoop32: return "the SEW 32 loop";
        KernelGather: return "gathers";
        KernelStrided: return "strided loads";
        KernelRegGather: return "register gathers";
        KernelFma: return "the register FMA loop";
        KernelLoadFma: return "the load and FMA loop";
        default: return "the SEW 64 loop";
      endcase
    endfunction

    // Weights 1:1:2:4
    static function int ladder_weight(int ctx);
      return ctx % 4 == 3 ? 4 : ctx % 4 == 2 ? 2 : 1;
    endfunction

    function void eager_core(int ctx);
      cores[ctx].gap_pct = 0;
      cores[ctx].cmpl_ready_pct = 100;
    endfunction

    function longint unsigned src_buffer(int ctx, int index, int sew);
      return ctx_base(ctx) + SrcOffset + longint'(index % SrcBuffers) * group_bytes(8);
    endfunction

    function longint unsigned dst_buffer(int ctx, int index);
      return ctx_base(ctx) + DstOffset + longint'(index % DstBuffers) * group_bytes(8);
    endfunction

    // Moderate FP values, so that long accumulations stay finite
    function void preload_moderate(longint unsigned addr, int sew, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++) begin
        longint unsigned value;
        if (sew == 64) begin
          value = {$urandom(), $urandom()};
          value[62:52] = 11'(1023 - 4 + $urandom_range(4, 0));
        end else begin
          value = 64'($urandom());
          value[30:23] = 8'(127 - 4 + $urandom_range(4, 0));
        end
        preload_elem(addr + i * (sew / 8), sew, value);
      end
    endfunction

    // Random 8-byte aligned offsets into the context's gather table
    function void preload_indices(int ctx, longint unsigned addr, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++)
      preload_elem(addr + i * 8, 64, TableOffset + 8 * longint'($urandom_range(
                   int'(TableBytes / 8) - 1, 0)));
    endfunction

    // Data and registers of a saturating context
    function void add_prologue(int ctx);
      longint unsigned base = ctx_base(ctx);
      int sew = kernel[ctx] == KernelLoop32 ? 32 : 64;
      if (!ctx_used[ctx]) use_ctx(ctx, base, base + WinSize);
      eager_core(ctx);
      for (int i = 0; i < SrcBuffers; i++)
      preload_moderate(src_buffer(ctx, i, sew), sew, vlmax(sew, 8));
      preload_moderate(dst_buffer(ctx, 0), sew, vlmax(sew, 8));
      preload_moderate(base + IdxOffset + group_bytes(8), sew, vlmax(sew, 8));
      add(ctx, rvv::vsetvli(5, 10, sew, 8), vlmax(sew, 8));
      case (kernel[ctx])
        KernelGather: begin
          mem_extended_legal = 1;
          cores[ctx].unbuilt_note = "indexed loads are not built, the gather kernel cannot run";
          preload_bytes(base + TableOffset, TableBytes);
          preload_indices(ctx, base + IdxOffset, 2 * vlmax(64, 8));
          add(ctx, rvv::vle(64, 16, 11), base + IdxOffset);
          add(ctx, rvv::vle(64, 24, 11), base + IdxOffset + group_bytes(8));
          add(ctx, rvv::vluxei(64, 8, 12, 16), base);
        end
        KernelStrided: begin
          preload_bytes(base + TableOffset, TableBytes);
          add_iteration(ctx);
        end
        KernelRegGather: begin
          for (longint unsigned i = 0; i < vlmax(64, 8); i++)
          preload_elem(base + IdxOffset + i * 8, 64, longint'($urandom_range(
                       int'(vlmax(64, 8)) - 1, 0)));
          add(ctx, rvv::vle(64, 24, 11), base + IdxOffset);
          add(ctx, rvv::vle(64, 16, 11), src_buffer(ctx, 0, 64));
          add_iteration(ctx);
        end
        default: begin
          add(ctx, rvv::vle(sew, 24, 11), base + IdxOffset + group_bytes(8));
          add(ctx, rvv::vle(sew, 16, 11), dst_buffer(ctx, 0));
          if (kernel[ctx] == KernelFma) add(ctx, rvv::vle(sew, 8, 11), src_buffer(ctx, 0, sew));
        end
      endcase
    endfunction

    // One iteration of the context's kernel
    virtual function void add_iteration(int ctx);
      int index = iterations[ctx];
      int sew = kernel[ctx] == KernelLoop32 ? 32 : 64;
      longint unsigned base = ctx_base(ctx);
      case (kernel[ctx])
        KernelGather: begin
          add(ctx, rvv::vluxei(64, 8, 12, index % 2 ? 24 : 16), base);
        end
        KernelStrided: begin
          add(ctx, rvv::vlse(64, 8, 11, 12), base + TableOffset + 8 * longint'($urandom_range(
              4000, 0)), TableStride);
        end
        KernelRegGather: begin
          add(ctx, rvv::vrgather_vv(8, 16, 24));
        end
        KernelFma: begin
          add(ctx, rvv::vfmacc_vv(16, 24, 8), 0, 0, 0, 0);
        end
        KernelLoadFma: begin
          add(ctx, rvv::vle(64, 8, 11), src_buffer(ctx, index, 64));
          add(ctx, rvv::vfmacc_vv(16, 24, 8), 0, 0, 0, 0);
        end
        default: begin
          add(ctx, rvv::vle(sew, 8, 11), src_buffer(ctx, index, sew));
          add(ctx, rvv::vfmacc_vv(16, 24, 8), 0, 0, 0, 0);
          add(ctx, rvv::vse(sew, 16, 12), dst_buffer(ctx, index + 1));
        end
      endcase
      iterations[ctx]++;
    endfunction

    // Load LMUL 8 groups within one memory latency
    // Once the context's spare private registers are taken, the later groups are renamed onto
    // shared registers and keep them as architectural state when they commit.
    function void add_load_groups(int ctx, int groups[$]);
      longint unsigned base = ctx_base(ctx);
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      foreach (groups[i]) begin
        preload_moderate(src_buffer(ctx, i, 64), 64, vlmax(64, 8));
        add(ctx, rvv::vle(64, groups[i], 11), src_buffer(ctx, i, 64));
      end
    endfunction

    // Area of the held load and its data, clear of the buffers above and of the dump
    localparam longint unsigned HeldOffset = 64'hE_8000;

    static function bit [31:0] rs_value(int minimum, int cap);
      return {19'h0, 5'(cap), 3'h0, 5'(minimum)};
    endfunction

    static function int rs_cap_reset();
      return Small ? 12 : 8;
    endfunction

    // Set a context's RS minimum in every bank, keeping the reset cap
    task set_rs_min(int ctx, int minimum);
      apb.write(ctx_reg(ctx, RegRs), rs_value(minimum, rs_cap_reset()));
      apb.check(ctx_reg(ctx, RegRs), rs_value(minimum, rs_cap_reset()), 32'h1F1F);
    endtask

    // Rename v1 to v31 behind a load whose line the memory holds. Once the spare private
    // registers are taken, the later moves land in shared registers and keep them as
    // architectural state when the load returns. The moves give every register known data.
    function longint unsigned add_shared_take(int ctx);
      longint unsigned line = ctx_base(ctx) + HeldOffset;
      int port = int'((line / InterleaveBytes) % NumPorts);
      preload_bytes(line, LineBytes);
      ports[port].hold_line(line, 0);
      add(ctx, rvv::vsetvli(5, 10, 64, 1), LineBytes / 8);
      add(ctx, rvv::vle(64, 1, 11), line);
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      for (int v = 2; v < NumArchRegs; v++) add(ctx, rvv::vmv_v_x(v, 12), {$urandom(), $urandom()});
      return line;
    endfunction

    // Release the held line once the context has offered its whole program or waited long enough
    task release_when_renamed(int ctx, longint unsigned line, int limit = 2000);
      int port = int'((line / InterleaveBytes) % NumPorts);
      int waited = 0;
      while (cores[ctx].next < cores[ctx].prog.size() && waited < limit) begin
        @(posedge vif.clk);
        waited++;
      end
      wait_cycles(100);
      sph_tb_log::info($sformatf(
                       "context %0d: %0d shared registers held behind the held load, line released",
                       ctx,
                       probe_shared_held[ctx]
                       ));
      ports[port].release_line(line, 0);
    endtask

    // Cycles within which copies return the given number of shared registers
    static function int copy_return_bound(int shared);
      return 8 * shared + 64;
    endfunction

    // Keep every fed context's queue ahead of its issue
    task feed();
      forever begin
        @(posedge vif.clk);
        foreach (feeding[c])
        if (feeding[c]) while (cores[c].prog.size() - cores[c].next < ahead) add_iteration(c);
      end
    endtask

    function void start_feeding(int ctx);
      feeding[ctx] = 1;
      while (cores[ctx].prog.size() - cores[ctx].next < ahead) add_iteration(ctx);
      cores[ctx].go = 1;
    endfunction

    // Weights and limits through the register interface
    task write_weights();
      foreach (ctx_used[c]) begin
        if (!ctx_used[c]) continue;
        apb.write(ctx_reg(c, RegArb), {16'h0, 8'h20, 4'h0, 4'(weight[c])});
        apb.check(ctx_reg(c, RegArb), {16'h0, 8'h20, 4'h0, 4'(weight[c])}, 32'hFF0F);
      end
    endtask

    task read_elem_ops(int ctx, output longint unsigned value);
      apb.read64(ctx_reg(ctx, RegElemOpsLo), value);
    endtask

    // Return the verdict as a string, because a conditional of literals pads to the longest
    static function string verdict(bit checked, bit met);
      string text;
      if (!checked) text = "no target";
      else if (met) text = "met";
      else text = "missed";
      return text;
    endfunction

    // One line per figure, named by its target
    function void figure(string target, string text);
      $display("FIGURE %s: %s", target, text);
    endfunction

    function void miss(string text);
      missed = 1;
      if (missed_text == "") missed_text = text;
    endfunction

    static function longint unsigned percentile(longint unsigned samples[$], real fraction);
      longint unsigned sorted[$] = samples;
      int rank;
      sorted.sort();
      rank = int'($ceil(fraction * real'(sorted.size())));
      if (rank < 1) rank = 1;
      return sorted[rank-1];
    endfunction

    // Finish feeding and let every program drain
    task stop_all();
      foreach (feeding[c]) feeding[c] = 0;
      wait_cores();
    endtask

    virtual task final_checks();
      if (missed) sph_tb_log::fail(missed_text);
    endtask
  endclass

  // vle64, vfmacc.vv, vse64 at LMUL 8 and VLMAX, 100 cycles of memory latency
  class sph_test_perf_throughput extends sph_test_iso_base;
    string label = "throughput";
    bit check = 1;
    bit holders = 0;
    longint unsigned held_lines[NumCtx];
    int warm = 16;
    int window = 96;
    int fma_index[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      void'($value$plusargs("window=%d", window));
      watchdog.limit = 2000000;
      fixed_memory(100);
      add_prologue(0);

      // The other contexts enabled with nothing to run, reported without a target
      if ($test$plusargs("idle_contexts")) begin
        for (int c = 1; c < NumCtx; c++) use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        label = $sformatf("throughput, %0d idle contexts enabled", NumCtx - 1);
        check = 0;
      end

      // The other contexts leave state in shared registers and go idle before the loop starts
      if ($test$plusargs("shared_holders")) begin
        holders = 1;
        for (int c = 1; c < NumCtx; c++) begin
          use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
          eager_core(c);
          held_lines[c] = add_shared_take(c);
        end
        label = $sformatf("throughput after %0d contexts left shared registers and went idle",
                          NumCtx - 1);
        check = 0;
      end
      for (int i = 0; i < warm + window + 8; i++) begin
        fma_index.push_back(cores[0].prog.size() + 1);
        add_iteration(0);
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      sph_tb_log::info(
          $sformatf(
          "throughput loop: %0d iterations of %0d elements", warm + window + 8, vlmax(64, 8)));
    endfunction

    // Start context 0 once the others are idle and their shared registers are back
    task start_after_holders();
      int waited = 0;
      int held = 0;
      int peak = 0;
      bit busy = 1;
      for (int c = 1; c < NumCtx; c++) cores[c].go = 1;
      for (int c = 1; c < NumCtx; c++) begin
        automatic int ctx = c;
        fork
          release_when_renamed(ctx, held_lines[ctx]);
        join_none
      end

      // Track the most shared registers the other contexts hold while they run
      while (busy) begin
        @(posedge vif.clk);
        held = 0;
        busy = 0;
        for (int c = 1; c < NumCtx; c++) begin
          held += probe_shared_held[c];
          if (!cores[c].done()) busy = 1;
        end
        if (held > peak) peak = held;
      end
      sph_tb_log::info(
          $sformatf(
          "idle contexts hold %0d shared registers, at most %0d while they ran", held, peak));
      if (peak == 0)
        miss("the other contexts never held a shared register, so nothing was returned");
      while (held != 0 && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
        held = 0;
        for (int c = 1; c < NumCtx; c++) held += probe_shared_held[c];
      end
      sph_tb_log::info($sformatf(
                       "idle contexts hold %0d shared registers after %0d cycles", held, waited));
      cores[0].go = 1;
    endtask

    // Count the stage probes between the window's two FMA responses
    task probe_window();
      while (!cores[0].resp_cycle.exists(fma_index[warm])) @(posedge vif.clk);
      sph_perf_pkg::clear();
      sph_perf_pkg::on = 1;
      while (!cores[0].resp_cycle.exists(fma_index[warm+window])) @(posedge vif.clk);
      sph_perf_pkg::on = 0;
    endtask

    virtual task body();
      longint unsigned first;
      longint unsigned last;
      longint unsigned ops_after;
      bit [31:0] dispatch_stalls;
      bit [31:0] memory_stalls;
      real rate;
      real target = 0.85 * real'(NumLanes);
      int rs_cap = SingleRsCap;
      int rdtrk_cap = Small ? SingleRdTrkCapSmall : SingleRdTrkCapLarge;
      bit alone = !holders && !$test$plusargs("idle_contexts") && !$test$plusargs("reset_caps");

      // Give context 0 the caps of a single tenant, or others reported without a target
      if ($value$plusargs("rs_cap=%d", rs_cap) | $value$plusargs("rdtrk_cap=%d", rdtrk_cap)) begin
        label = $sformatf("%s, RS cap %0d, read-tracker cap %0d", label, rs_cap, rdtrk_cap);
        check = 0;
        alone = 1;
      end else if (alone) begin
        label = $sformatf("%s, single-tenant caps", label);
      end else begin
        label = $sformatf("%s, reset caps", label);
        check = 0;
      end
      if (alone) begin
        apb.write(ctx_reg(0, RegRs), rs_value(2, rs_cap));
        apb.write(ctx_reg(0, RegRdTrk), {16'h0, 8'(rdtrk_cap), 8'd8});
      end
      if (holders) begin
        start_after_holders();
      end else begin
        start_cores();
      end
      fork
        probe_window();
      join_none
      wait_cores();
      sph_perf_pkg::report(label);

      // Steady window between two FMA responses
      first = cores[0].resp_cycle[fma_index[warm]];
      last  = cores[0].resp_cycle[fma_index[warm+window]];
      rate  = real'(window) * real'(vlmax(64, 8)) / real'(last - first);
      read_elem_ops(0, ops_after);
      apb.read(ctx_reg(0, RegDstall), dispatch_stalls);
      apb.read(ctx_reg(0, RegMstall), memory_stalls);
      sph_tb_log::info($sformatf(
                       "context 0: %0d dispatch stall cycles, %0d memory stall cycles",
                       dispatch_stalls,
                       memory_stalls
                       ));
      sph_tb_log::info($sformatf(
                       "%0d FMA instructions committed in cycles %0d to %0d, ELEMOPS %0d",
                       window,
                       first,
                       last,
                       ops_after
                       ));
      figure(label, $sformatf(
             "%0.2f FP64 FMAs per cycle over %0d iterations (%0.1f%% of %0d), target %0.2f: %s",
             rate,
             window,
             100.0 * rate / real'(NumLanes),
             NumLanes,
             target,
             verdict(
                 check, rate >= target
             )
             ));
      if (check && rate < target)
        miss($sformatf("throughput %0.2f FMAs per cycle is below %0.2f", rate, target));
    endtask
  endclass

  // Four saturating contexts at weights 1:1:2:4, then the heaviest one idle
  class sph_test_perf_fairness extends sph_test_iso_base;
    int warm_cycles = 10000;
    int window_cycles = 50000;
    int windows = 2;
    int settle_cycles = 4000;
    bit mixed = 0;
    bit check = 1;
    real worst = 0.0;
    int worst_ctx = 0;
    string label = "fairness";

    // The load and FMA loop, whose contexts all wait on the shared RS entries and read trackers
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      foreach (weight[c]) begin
        weight[c] = ladder_weight(c);
        kernel[c] = KernelLoadFma;
      end
    endfunction

    virtual function void build();
      string name;
      void'($value$plusargs("window_cycles=%d", window_cycles));
      void'($value$plusargs("windows=%d", windows));
      // Other kernels on every context: the throughput loop and the gather kernel are checked too,
      // the FMA kernel is reported without a target
      if ($value$plusargs("kernel=%s", name)) begin
        kernel_e kind;
        case (name)
          "fma": kind = KernelFma;
          "loadfma": kind = KernelLoadFma;
          "gather": kind = KernelGather;
          default: kind = KernelLoop;
        endcase
        foreach (kernel[c]) kernel[c] = kind;
        if (kind != KernelLoadFma) label = $sformatf("fairness-%s, %s", name, kernel_text(kind));
        if (kind == KernelFma) check = 0;
      end
      watchdog.limit = 2000000;
      fixed_memory(100);
      foreach (cores[c]) add_prologue(c);
    endfunction

    // Shares of committed element-operations over one window
    task measure(string phase, bit active[NumCtx], output longint unsigned total);
      longint unsigned start_ops[NumCtx];
      longint unsigned end_ops[NumCtx];
      int weight_sum = 0;
      total = 0;
      foreach (start_ops[c]) read_elem_ops(c, start_ops[c]);
      probe_clear();
      probe_counting = 1;
      wait_cycles(window_cycles);
      probe_counting = 0;
      foreach (end_ops[c]) read_elem_ops(c, end_ops[c]);
      probe_report(phase);
      foreach (end_ops[c]) begin
        total += end_ops[c] - start_ops[c];
        if (active[c]) weight_sum += weight[c];
      end
      foreach (end_ops[c]) begin
        real share = real'(end_ops[c] - start_ops[c]) / real'(total);
        real expected = active[c] ? real'(weight[c]) / real'(weight_sum) : 0.0;
        real deviation = expected > 0.0 ? (share - expected) / expected : share;
        if (deviation < 0.0) deviation = -deviation;
        if (active[c] && deviation > worst) begin
          worst = deviation;
          worst_ctx = c;
        end
        sph_tb_log::info($sformatf(
                         "%s: context %0d, weight %0d, %s: %0d element-operations, share %0.3f, expected %0.3f, off by %0.1f%%",
                         phase,
                         c,
                         weight[c],
                         kernel_text(
                             kernel[c]
                         ),
                         end_ops[c] - start_ops[c],
                         share,
                         expected,
                         100.0 * deviation
                         ));
        if (check && active[c] && deviation > 0.10)
          miss($sformatf(
               "%s: context %0d share %0.3f is more than 10%% off %0.3f", phase, c, share, expected
               ));
      end
      sph_tb_log::info($sformatf(
                       "%s: %0.2f element-operations per cycle in all",
                       phase,
                       real'(total) / real'(window_cycles)
                       ));
    endtask

    virtual task body();
      bit active[NumCtx];
      longint unsigned full_total = 0;
      longint unsigned idle_total;
      longint unsigned total;
      int idle_ctx = NumCtx - 1;
      int preg_cap;
      real kept;
      fork
        feed();
      join_none
      write_weights();

      // Another shared-register cap, reported without a target
      if ($value$plusargs("preg_cap=%d", preg_cap)) begin
        foreach (cores[c]) apb.write(ctx_reg(c, RegPreg), 32'(preg_cap));
        label = $sformatf("fairness, shared-register cap %0d", preg_cap);
        check = 0;
      end
      foreach (cores[c]) begin
        active[c] = 1;
        start_feeding(c);
      end
      sph_tb_log::info($sformatf("warming up for %0d cycles", warm_cycles));
      wait_cycles(warm_cycles);

      // Every context saturating
      for (int w = 0; w < windows; w++) begin
        measure($sformatf("window %0d, all contexts", w), active, total);
        full_total += total;
      end
      full_total /= longint'(windows);

      // The heaviest context goes idle and its share moves to the others
      if (!mixed) begin
        feeding[idle_ctx] = 0;
        active[idle_ctx]  = 0;
        while (!cores[idle_ctx].done()) @(posedge vif.clk);
        sph_tb_log::info($sformatf("context %0d idle", idle_ctx));
        wait_cycles(settle_cycles);
        measure($sformatf("context %0d idle", idle_ctx), active, idle_total);
        kept = real'(idle_total) / real'(full_total);
        sph_tb_log::info(
            $sformatf(
            "with context %0d idle the others commit %0.1f%% of the total", idle_ctx, 100.0 * kept
            ));
        if (check && kept < 0.90)
          miss($sformatf(
               "the idle context's share was not taken up (%0.1f%% of the total)", 100.0 * kept));
        figure(label, $sformatf(
               "worst share %0.1f%% off its weight (context %0d) over %0d %s of %0d cycles, target 10%%, idle share taken up to %0.1f%%: %s",
               100.0 * worst,
               worst_ctx,
               windows + 1,
               "windows",
               window_cycles,
               100.0 * kept,
               verdict(
                   check, !missed
               )
               ));
      end else begin
        figure(label, $sformatf(
               "worst share %0.1f%% off its weight (context %0d) over %0d %s of %0d cycles, target 10%%: %s",
               100.0 * worst,
               worst_ctx,
               windows,
               windows == 1 ? "window" : "windows",
               window_cycles,
               verdict(
                   check, !missed
               )
               ));
      end
      stop_all();
    endtask
  endclass

  // One kernel on contexts 0 and 2 and another on 1 and 3, without the idle phase
  class sph_test_perf_mixed extends sph_test_perf_fairness;
    function new(string name, virtual sph_tb_if vif, kernel_e light, kernel_e heavy);
      super.new(name, vif);
      mixed = 1;
      foreach (kernel[c]) kernel[c] = c % 2 ? heavy : light;
      label = {
        "fairness-mixed, ",
        kernel_text(light),
        " on contexts 0 and 2 against ",
        kernel_text(heavy),
        " on 1 and 3"
      };
    endfunction
  endclass

  // Victim vle64 latency beside three gathering contexts
  class sph_test_perf_isolation extends sph_test_iso_base;
    int unloaded_samples = 40;
    int loaded_samples = 300;
    int warm_cycles = 3000;
    int victim_lmul;
    longint unsigned victim_vl;
    longint unsigned unloaded[$];
    longint unsigned loaded[$];
    string label = "isolation";
    bit check = 1;
    bit cut = 0;
    longint unsigned budget_cycles = 150000;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      foreach (kernel[c]) kernel[c] = KernelGather;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      string aggressor;
      void'($value$plusargs("samples=%d", loaded_samples));

      // Strided loads of one line per element stand in for gathers, reported without a target
      if ($value$plusargs("aggressor=%s", aggressor) && aggressor == "strided") begin
        foreach (kernel[c]) kernel[c] = KernelStrided;
        label = "isolation-strided";
        check = 0;
      end
      watchdog.limit = 2000000;
      fixed_memory(80);

      // 256 elements, or VLMAX at LMUL 8 where that is less
      victim_lmul = 8;
      while (victim_lmul > 1 && vlmax(64, victim_lmul / 2) >= 256) victim_lmul /= 2;
      victim_vl = vlmax(64, victim_lmul) < 256 ? vlmax(64, victim_lmul) : 256;
      use_ctx(0, base, base + WinSize);
      eager_core(0);
      preload_bytes(base, 4 * group_bytes(8));
      add(0, rvv::vsetvli(5, 10, 64, victim_lmul), victim_vl);

      // Each aggressor's prologue includes one gather, so a missing feature shows at once
      for (int c = 1; c < NumCtx; c++) add_prologue(c);
    endfunction

    // One load at a time, each after a random gap
    task sample (int count, bit beside);
      longint unsigned start = sph_tb_log::cycle;
      for (int i = 0; i < count; i++) begin
        int index = cores[0].prog.size();
        longint unsigned added = sph_tb_log::cycle;
        longint unsigned latency;
        add(0, rvv::vle(64, 8, 11), ctx_base(0) + longint'(i % 4) * group_bytes(8));
        while (!cores[0].resp_cycle.exists(
            index
        )) begin
          @(posedge vif.clk);

          // Keep the run short when the victim starves, counting the open load as a lower bound
          if (sph_tb_log::cycle - start > budget_cycles) begin
            cut = 1;
            loaded.push_back(sph_tb_log::cycle - added);
            sph_tb_log::info($sformatf("cycle budget spent after %0d loads", loaded.size()));
            return;
          end
        end
        latency = cores[0].resp_cycle[index] - cores[0].accept_cycle[index] + 1;
        if (beside) loaded.push_back(latency);
        else unloaded.push_back(latency);
        wait_cycles($urandom_range(60, 10));
      end
    endtask

    virtual task body();
      string bound_text = "";
      longint unsigned base_latency;
      longint unsigned tail_latency;
      real ratio;
      fork
        feed();
      join_none
      start_cores();
      wait_cores();
      sph_tb_log::info("every aggressor has run one gather");

      // Victim alone
      sample (unloaded_samples, 0);
      base_latency = percentile(unloaded, 0.5);
      sph_tb_log::info($sformatf(
                       "unloaded: median %0d, minimum %0d, maximum %0d cycles",
                       base_latency,
                       percentile(
                           unloaded, 0.0
                       ),
                       percentile(
                           unloaded, 1.0
                       )
                       ));

      // Victim beside the gathers
      for (int c = 1; c < NumCtx; c++) start_feeding(c);
      wait_cycles(warm_cycles);
      probe_clear();
      probe_counting = 1;
      sample (loaded_samples, 1);
      probe_counting = 0;
      probe_report("loaded");
      if (cut) bound_text = "at least ";
      tail_latency = percentile(loaded, 0.99);
      ratio = real'(tail_latency) / real'(base_latency);
      sph_tb_log::info($sformatf(
                       "loaded: median %0d, 99th percentile %0d, maximum %0d cycles",
                       percentile(
                           loaded, 0.5
                       ),
                       tail_latency,
                       percentile(
                           loaded, 1.0
                       )
                       ));
      figure(label, $sformatf(
             "victim vle64 of %0d elements, 99th percentile %s%0d cycles over %0d loads beside %0d contexts of %s, unloaded %0d, ratio %0.2f, target 1.50: %s",
             victim_vl,
             bound_text,
             tail_latency,
             loaded.size(),
             NumCtx - 1,
             kernel_text(
                 kernel[NumCtx-1]
             ),
             base_latency,
             ratio,
             verdict(
                 check, ratio <= 1.5
             )
             ));
      if (check && ratio > 1.5) miss($sformatf("isolation ratio %0.2f is above 1.5", ratio));
      stop_all();
    endtask
  endclass

  // A context inside its minimums commits within a bound while the others saturate
  class sph_test_iso_min_share extends sph_test_iso_base;
    int unloaded_rounds = 4;
    int loaded_rounds = 16;
    int warm_cycles = 2000;
    int mem_latency = 100;
    int kinds = 3;

    // Figures of the stated commit bound: ARB burst credit at reset, lane-group latency, and the
    // mask step's entry and broadcast around its read grant
    localparam longint unsigned BurstCredit = 32;
    localparam longint unsigned LaneLatency = 10;
    localparam longint unsigned XluMaskLatency = 6;
    string names[4] = '{"vle64", "vfadd.vv", "vse64", "masked vadd.vv"};
    longint unsigned unloaded[4][$];
    longint unsigned loaded[4][$];
    longint unsigned bound[4];

    // Rounds of the masked add against the worst case of the other contexts' cross-lane credit
    int forced_rounds = 0;
    int victim_gathers = 5;
    int other_gathers = 3;
    localparam longint unsigned IndexArea = 64'h3000;
    longint unsigned forced[$];

    function new(string name, virtual sph_tb_if vif, kernel_e aggressor);
      super.new(name, vif);
      foreach (kernel[c]) kernel[c] = aggressor;

      // Masked work takes its mask through the cross-lane unit
      if (aggressor == KernelRegGather) begin
        kinds = 4;
        forced_rounds = 6;
        xlu_extended_legal = 1;
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      watchdog.limit = 400000;
      fixed_memory(mem_latency);
      use_ctx(0, base, base + WinSize);
      eager_core(0);
      preload_fp(base, 64, 3 * vlmax(64, 1));
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 2, 11), base + group_bytes(1));
      if (kinds > 3) add(0, rvv::vle(64, 0, 11), base + 2 * group_bytes(1));
      if (forced_rounds > 0) begin
        for (longint unsigned i = 0; i < vlmax(64, 1); i++)
        preload_elem(base + IndexArea + i * 8, 64, longint'($urandom_range(int'(vlmax(64, 1)) - 1, 0
                     )));
        add(0, rvv::vle(64, 6, 11), base + IndexArea);
      end
      for (int c = 1; c < NumCtx; c++) add_prologue(c);
    endfunction

    // Stated bound of a lane micro-op inside the minimums, with the cross-lane term for a mask
    function longint unsigned stated_bound(bit masked);
      longint unsigned rename_wait = NumCtx - 1;
      longint unsigned select_wait = 4 * NumCtx;
      longint unsigned xlu_grants = NumCtx;
      for (int c = 1; c < NumCtx; c++) begin
        longint unsigned held = BurstCredit > 4 * weight[c] ? BurstCredit : 4 * weight[c];
        rename_wait += held + 4 * weight[c];
        select_wait += held + 4 * weight[c];
        xlu_grants += held + 4 * weight[c];
      end
      return rename_wait + 1 + (masked ? 2 * xlu_grants + XluMaskLatency : 0) + select_wait +
          LaneLatency + 2;
    endfunction

    // A load, an FP add and a store, each alone in flight
    task round(int number, bit beside);
      longint unsigned base = ctx_base(0);
      for (int kind = 0; kind < kinds; kind++) begin
        int index = cores[0].prog.size();
        longint unsigned added = sph_tb_log::cycle;
        longint unsigned latency;
        case (kind)
          0: add(0, rvv::vle(64, 1, 11), base);
          1: add(0, rvv::vfadd_vv(3, 1, 2), 0, 0, 0, 0);
          2: add(0, rvv::vse(64, 3, 12), base + 64'h1_0000 + number * group_bytes(1));
          default: add(0, rvv::vadd_vv(4, 1, 2, 1'b0));
        endcase
        while (!cores[0].resp_cycle.exists(
            index
        )) begin
          @(posedge vif.clk);
          if (beside && sph_tb_log::cycle - added > bound[kind])
            sph_tb_log::fail($sformatf(
                             "%s of a context inside its minimums still open after %0d cycles, bound %0d",
                             names[kind],
                             sph_tb_log::cycle - added,
                             bound[kind]
                             ));
        end
        latency = cores[0].resp_cycle[index] - cores[0].accept_cycle[index] + 1;
        if (beside) loaded[kind].push_back(latency);
        else unloaded[kind].push_back(latency);
        wait_cycles($urandom_range(20, 5));
      end
    endtask

    // Hold a line's next read and return the port that will serve it
    function int hold_read(longint unsigned line);
      int port = int'((line / InterleaveBytes) % NumPorts);
      ports[port].hold_line(line, 0);
      return port;
    endfunction

    task wait_held(longint unsigned line);
      int port = int'((line / InterleaveBytes) % NumPorts);
      while (ports[port].held_count(line, 0) == 0) @(posedge vif.clk);
    endtask

    // The other contexts fill their cross-lane credit while the victim drains its own with
    // gathers. Their gathers and the victim's masked add then wait on held lines, which are
    // released together, so the victim asks for its mask read beside full credits.
    task forced_round(int number);
      longint unsigned base = ctx_base(0);
      longint unsigned mask_line = base + 2 * group_bytes(1);
      longint unsigned started;
      longint unsigned released;
      longint unsigned latency;
      int index;
      int last_gather;

      // Let the other contexts go idle
      for (int c = 1; c < NumCtx; c++) feeding[c] = 0;
      for (int c = 1; c < NumCtx; c++) while (!cores[c].done()) @(posedge vif.clk);

      // Block their gathers on the first line of their index group
      for (int c = 1; c < NumCtx; c++) begin
        longint unsigned line = ctx_base(c) + IdxOffset;
        void'(hold_read(line));
        add(c, rvv::vle(64, 24, 11), line);
        for (int k = 0; k < other_gathers; k++) add(c, rvv::vrgather_vv(8, 16, 24));
      end

      // Spend the victim's credit, then load the mask from a held line and queue the masked add
      started = sph_tb_log::cycle;
      for (int k = 0; k < victim_gathers; k++) add(0, rvv::vrgather_vv(5, 2, 6));
      last_gather = cores[0].prog.size() - 1;
      void'(hold_read(mask_line));
      add(0, rvv::vle(64, 0, 11), mask_line);
      index = cores[0].prog.size();
      add(0, rvv::vadd_vv(4, 1, 2, 1'b0));

      // Release the others first, and the victim's mask a few cycles later
      for (int c = 1; c < NumCtx; c++) wait_held(ctx_base(c) + IdxOffset);
      wait_held(mask_line);
      while (!cores[0].resp_cycle.exists(last_gather)) @(posedge vif.clk);
      wait_cycles(20);
      for (int c = 1; c < NumCtx; c++) begin
        longint unsigned line = ctx_base(c) + IdxOffset;
        ports[int'((line/InterleaveBytes)%NumPorts)].release_line(line, 0);
      end
      wait_cycles(4);
      ports[int'((mask_line/InterleaveBytes)%NumPorts)].release_line(mask_line, 0);
      released = sph_tb_log::cycle;

      // Time the masked add from the release of its mask
      while (!cores[0].resp_cycle.exists(
          index
      )) begin
        @(posedge vif.clk);
        if (sph_tb_log::cycle - released > bound[3] + 2 * mem_latency) break;
      end
      if (!cores[0].resp_cycle.exists(index)) begin
        sph_tb_log::fail($sformatf(
                         "forced round %0d: masked vadd.vv still open %0d cycles after its mask was released",
                         number,
                         sph_tb_log::cycle - released
                         ));
        return;
      end
      latency = cores[0].resp_cycle[index] - released + 1;
      forced.push_back(latency);
      sph_tb_log::info($sformatf(
                       "forced round %0d: victim gathers took %0d cycles, masked vadd.vv done %0d cycles after its mask was released",
                       number,
                       cores[0].resp_cycle[last_gather] - started,
                       latency
                       ));
      if (latency > bound[3])
        sph_tb_log::fail($sformatf(
                         "forced round %0d: masked vadd.vv took %0d cycles, above the stated bound %0d",
                         number,
                         latency,
                         bound[3]
                         ));
      for (int c = 1; c < NumCtx; c++) while (!cores[c].done()) @(posedge vif.clk);
    endtask

    virtual task body();
      int weight_sum = 0;
      fork
        feed();
      join_none
      start_cores();
      wait_cores();
      for (int i = 0; i < unloaded_rounds; i++) round(i, 0);

      // The bound is the unloaded latency stretched by the weight ratio, plus one memory latency
      foreach (weight[c]) weight_sum += weight[c];
      for (int k = 0; k < 3; k++)
        bound[k] = percentile(unloaded[k], 1.0) * longint'(weight_sum / weight[0]) +
            longint'(mem_latency);
      bound[3] = stated_bound(1);
      if (kinds > 3)
        sph_tb_log::info(
            $sformatf("stated bound %0d cycles unmasked, %0d masked", stated_bound(0), bound[3]));

      // Keep the gathering contexts off the shared registers, so that none claims a shared pool
      if (kinds > 3) for (int c = 1; c < NumCtx; c++) apb.write(ctx_reg(c, RegPreg), 32'h0);

      for (int c = 1; c < NumCtx; c++) start_feeding(c);
      wait_cycles(warm_cycles);
      for (int i = 0; i < loaded_rounds; i++) round(unloaded_rounds + i, 1);
      for (int i = 0; i < forced_rounds; i++) forced_round(i);
      if (forced_rounds > 0)
        sph_tb_log::info($sformatf(
                         "masked vadd.vv beside %0d contexts holding full cross-lane credit: worst %0d, median %0d, bound %0d",
                         NumCtx - 1,
                         percentile(
                             forced, 1.0
                         ),
                         percentile(
                             forced, 0.5
                         ),
                         bound[3]
                         ));
      for (int k = 0; k < kinds; k++)
        sph_tb_log::info($sformatf(
                         "%s: alone %0d cycles, beside %0d contexts of %s worst %0d, bound %0d",
                         names[k],
                         percentile(
                             unloaded[k], 1.0
                         ),
                         NumCtx - 1,
                         kernel_text(
                             kernel[NumCtx-1]
                         ),
                         percentile(
                             loaded[k], 1.0
                         ),
                         bound[k]
                         ));
      stop_all();
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // Register pressure on every context with the shared caps moving, checked by dumps
  class sph_test_iso_reg_owner extends sph_test_iso_base;
    int rounds = 12;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Every register group of the context gets its own data
    function void add_fill(int ctx);
      longint unsigned base = ctx_base(ctx);
      preload_bytes(base, 4 * group_bytes(8));
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int group = 0; group < 4; group++)
      add(ctx, rvv::vle(64, group * 8, 11), base + group * group_bytes(8));
    endfunction

    // Independent LMUL 8 work, so that many destinations are renamed at once
    function void add_pressure(int ctx, int round);
      longint unsigned base = ctx_base(ctx);
      int groups[$] = '{0, 8, 16, 24};
      groups.shuffle();
      add(ctx, rvv::vle(64, groups[0], 11), base + longint'(round % 4) * group_bytes(8));
      add(ctx, rvv::vadd_vv(groups[1], groups[2], groups[3]));
      add(ctx, rvv::vxor_vx(groups[2], groups[3], 12), {$urandom(), $urandom()});
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      for (int r = 1; r < 8; r++) add(ctx, rvv::vadd_vi(groups[3] + r, groups[1] + r, r));
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(ctx, rvv::vse(64, groups[1], 13), base + 64'h2_0000 + longint'(round % 8) * group_bytes(8
          ));
    endfunction

    virtual function void build();
      for (int c = 0; c < NumCtx; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        add_fill(c);

        // Context 0 keeps running after the others go idle holding what they renamed
        for (int r = 0; r < (c == 0 ? 2 * rounds : rounds); r++) add_pressure(c, r);
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    bit caps_done;

    // Move the shared-register caps while the contexts run
    task move_caps();
      int caps[4] = '{0, 8, 32, 16};
      for (int step = 0; step < 6 && !cores_done(); step++) begin
        wait_cycles($urandom_range(1500, 500));
        foreach (ctx_used[c]) begin
          int cap = caps[(c+step)%4];
          apb.write(ctx_reg(c, RegPreg), 32'(cap));
          apb.check(ctx_reg(c, RegPreg), 32'(cap), 32'h3F);
        end
        sph_tb_log::info($sformatf("shared register caps moved, step %0d", step));
      end
      caps_done = 1;
    endtask

    // Read the counters only once the cap thread has left the APB bus, which has one host
    virtual task body();
      bit [31:0] stall;
      caps_done = 0;
      start_cores();
      fork
        move_caps();
      join_none
      wait_cores();
      wait (caps_done);
      foreach (ctx_used[c]) begin
        apb.read(ctx_reg(c, RegDstall), stall);
        sph_tb_log::info($sformatf("context %0d: %0d dispatch stall cycles", c, stall));
      end
    endtask
  endclass

  // The other contexts leave architectural state in shared registers and go idle, then context 0
  // renames destinations from the shared pool up to its cap
  class sph_test_iso_shared_return extends sph_test_iso_base;
    int cap = 24;
    int hold_cycles = 500;
    longint unsigned held_lines[NumCtx];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      watchdog.limit = 400000;
      fixed_memory(300);
      for (int c = 0; c < NumCtx; c++) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        eager_core(c);
        if (c != 0) held_lines[c] = add_shared_take(c);
      end
    endfunction

    function int others_held(bit committed);
      int total = 0;
      for (int c = 1; c < NumCtx; c++)
      total += committed ? probe_shared_committed[c] : probe_shared_held[c];
      return total;
    endfunction

    virtual task body();
      longint unsigned line;
      int waited = 0;
      int held;
      int bound;
      int leftover;

      // Hold off copies with an RS minimum of 0 while the other contexts fill their registers
      apb.write(ctx_reg(0, RegPreg), 32'(cap));
      apb.check(ctx_reg(0, RegPreg), 32'(cap), 32'h3F);
      for (int c = 1; c < NumCtx; c++) set_rs_min(c, 0);
      start_cores();
      for (int c = 1; c < NumCtx; c++) begin
        automatic int ctx = c;
        fork
          release_when_renamed(ctx, held_lines[ctx]);
        join_none
      end
      wait_cores();

      // Check that the idle contexts keep their shared registers while copies are held off
      held = others_held(0);
      sph_tb_log::info(
          $sformatf("idle contexts hold %0d shared registers, %0d committed", held, others_held(1)
          ));
      if (others_held(1) <= NumSharedRegs - cap)
        sph_tb_log::fail($sformatf(
                         "the other contexts committed only %0d shared registers, too few to test",
                         others_held(
                             1
                         )
                         ));
      wait_cycles(hold_cycles);
      if (others_held(0) != held)
        sph_tb_log::fail($sformatf(
                         "idle contexts with an RS minimum of 0 went from %0d to %0d shared registers",
                         held,
                         others_held(
                             0
                         )
                         ));

      // Restore the RS minimums and wait for the copies to return every shared register
      for (int c = 1; c < NumCtx; c++) apb.write(ctx_reg(c, RegRs), rs_value(2, rs_cap_reset()));
      bound = copy_return_bound(held) + 2;
      while (others_held(
          0
      ) != 0 && waited < bound) begin
        @(posedge vif.clk);
        waited++;
      end
      leftover = others_held(0);
      sph_tb_log::info($sformatf(
                       "%0d shared registers still held by idle contexts %0d cycles after the RS write",
                       leftover,
                       waited
                       ));
      if (leftover != 0)
        sph_tb_log::fail($sformatf(
                         "idle contexts kept %0d of %0d shared registers for %0d cycles, the bound",
                         leftover,
                         held,
                         bound
                         ));

      // Rename v0 to v31 of context 0 behind a held load, then check every context's registers
      probe_shared_peak[0] = 0;
      line = ctx_base(0) + HeldOffset;
      preload_bytes(line, LineBytes);
      ports[int'((line/InterleaveBytes)%NumPorts)].hold_line(line, 0);
      add(0, rvv::vsetvli(5, 10, 64, 1), LineBytes / 8);
      add(0, rvv::vle(64, 0, 11), line);
      for (int v = 1; v < NumArchRegs; v++) add(0, rvv::vmv_v_x(v, 12), {$urandom(), $urandom()});
      release_when_renamed(0, line);
      wait_cores();
      for (int c = 0; c < NumCtx; c++) add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      wait_cores();
      sph_tb_log::info(
          $sformatf(
          "context 0 held at most %0d shared registers, cap %0d", probe_shared_peak[0], cap));
      if (probe_shared_peak[0] != cap)
        sph_tb_log::fail($sformatf(
                         "context 0 held at most %0d shared registers, below its cap of %0d",
                         probe_shared_peak[0],
                         cap
                         ));
    endtask
  endclass

  // One context flushed while the others run chained FMAs on the same lane groups
  class sph_test_iso_flush_chain extends sph_test_iso_base;
    int rounds = 8;
    int trap_indices[$];
    int fma_indices[NumCtx][$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Load, then an FMA that chains on the load rows, then a store
    function void add_chain(int ctx, int round);
      longint unsigned base = ctx_base(ctx);
      add(ctx, rvv::vle(64, 8, 11), src_buffer(ctx, round, 64));
      fma_indices[ctx].push_back(cores[ctx].prog.size());
      add(ctx, rvv::vfmacc_vv(16, 24, 8), 0, 0, 0, round % 5);
      add(ctx, rvv::vse(64, 16, 12), dst_buffer(ctx, round));
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      watchdog.limit = 600000;
      for (int c = 0; c < NumCtx; c++) add_prologue(c);

      // Context 0 shrinks its window, so every load at its end faults partway
      set_fault_window();
      cores[0].min_shadow = 2;
      cores[0].max_shadow = 5;
      for (int r = 0; r < rounds; r++) begin
        add_chain(0, r);
        add(0, rvv::vfmul_vv(0, 8, 24), 0, 0, 0, 1);
        if (r % 2 == 0) begin
          add(0, rvv::vwaddu_vv(4, 8, 16));
        end else begin
          add(0, rvv::vle(64, 8, 11), win_bound[0] - 8 * longint'($urandom_range(
              int'(vlmax(64, 8)) - 1, 20)));
        end
        add(0, rvv::vfmacc_vv(16, 0, 8), 0, 0, 0, 2);
        add(0, rvv::vse(64, 16, 12), dst_buffer(0, r + 2));
      end
      add_dump(0, base0 + 64'h8_0000);
      for (int c = 1; c < NumCtx; c++) begin
        for (int r = 0; r < 3 * rounds; r++) add_chain(c, r);
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    function void set_fault_window();
      win_bound[0] = ctx_base(0) + 64'h9_0000;
      model.set_window(0, win_base[0], win_bound[0]);
      preload_fp(win_bound[0] - 64'h1000, 64, 64'h1000 / 8);
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (ctx != 0 || !(res.cause inside {CauseIllegal, CauseLoadAccess}))
        sph_tb_log::fail(
            $sformatf("context %0d: unexpected trap of #%0d with cause %0d", ctx, index, res.cause
            ));
      trap_indices.push_back(index);
      resume = index + 1;
    endtask

    // Count flushes with another context's FMA accepted and not yet committed
    virtual task final_checks();
      int beside = 0;
      foreach (trap_indices[t]) begin
        longint unsigned at = cores[0].resp_cycle[trap_indices[t]];
        bit found = 0;
        for (int c = 1; c < NumCtx; c++) begin
          foreach (fma_indices[c][i]) begin
            int index = fma_indices[c][i];
            if (cores[c].accept_cycle.exists(
                    index
                ) && cores[c].accept_cycle[index] <= at && cores[c].resp_cycle[index] > at)
              found = 1;
          end
        end
        if (found) beside++;
      end
      sph_tb_log::info(
          $sformatf(
          "%0d flushes of context 0, %0d beside another context's FMA", trap_indices.size(), beside
          ));
      if (trap_indices.size() != rounds)
        sph_tb_log::fail($sformatf("%0d flushes, expected %0d", trap_indices.size(), rounds));
      if (NumCtx > 1 && beside == 0)
        sph_tb_log::fail("no flush happened while another context had an FMA in flight");
      super.final_checks();
    endtask
  endclass

  // FP reductions of a flushed context leave no flags on another context's reduction
  class sph_test_iso_flush_xlu_flags extends sph_test_iso_base;
    localparam bit [5:0] Osum = 6'b000011;
    localparam bit [5:0] Usum = 6'b000001;
    localparam longint unsigned HeldArea = 64'h3_0000;
    localparam int HoldCycles = 150;
    int rounds = 6;
    int sums = 30;
    int trap_indices[$];
    int sum_indices[$];
    longint unsigned held_lines[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      xlu_extended_legal = 1;
    endfunction

    // FP64 values whose sum overflows, or small integers that add exactly
    function void preload_sum_operands(int ctx, bit overflow);
      longint unsigned base = ctx_base(ctx);
      for (longint unsigned i = 0; i < vlmax(64, 1); i++) begin
        longint unsigned value = overflow ? {12'h7FE, 20'($urandom()), $urandom()} :
            64'h4000_0000_0000_0000 + (longint'($urandom_range(
            7, 0
        )) << 49);
        preload_elem(base + SrcOffset + i * 8, 64, value);
      end
      preload_elem(base + SrcOffset + group_bytes(1), 64, 64'h3FF0_0000_0000_0000);
      preload_fp(base + HeldArea, 64, 64'h1000 / 8);
    endfunction

    function void add_operands(int ctx);
      longint unsigned base = ctx_base(ctx);
      use_ctx(ctx, base, base + WinSize);
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(ctx, rvv::vle(64, 16, 11), base + SrcOffset);
      add(ctx, rvv::vle(64, 3, 11), base + SrcOffset + group_bytes(1));
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      watchdog.limit = 400000;
      fixed_memory(60);
      preload_sum_operands(0, 1);
      add_operands(0);
      if (NumCtx > 1) begin
        preload_sum_operands(1, 0);
        add_operands(1);
      end

      // A held load keeps an illegal instruction from trapping while two sums run behind it
      cores[0].min_shadow = 2;
      cores[0].max_shadow = 2;
      for (int r = 0; r < rounds; r++) begin
        longint unsigned line = base0 + HeldArea + longint'(r) * 64'h200;
        held_lines.push_back(line);
        ports[int'((line/InterleaveBytes)%NumPorts)].hold_line(line, 0);
        add(0, rvv::vle(64, 8, 11), line);
        add(0, rvv::vwaddu_vv(4, 8, 16));
        add(0, rvv::vfred_vs(Osum, 1, 16, 3), 0, 0, 0, r % 5);
        add(0, rvv::vfred_vs(Usum, 2, 16, 3), 0, 0, 0, (r + 1) % 5);
      end
      add_dump(0, base0 + WinSize - dump_bytes());

      // The other context sums exactly all along
      if (NumCtx > 1) begin
        for (int n = 0; n < sums; n++) begin
          sum_indices.push_back(cores[1].prog.size());
          add(1, rvv::vfred_vs(n % 2 ? Usum : Osum, 1, 16, 3), 0, 0, 0, n % 5);
        end
        add_dump(1, ctx_base(1) + WinSize - dump_bytes());
      end
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (ctx != 0 || res.cause != CauseIllegal)
        sph_tb_log::fail(
            $sformatf("context %0d: unexpected trap of #%0d with cause %0d", ctx, index, res.cause
            ));
      trap_indices.push_back(index);
      resume = index + 1;
    endtask

    // Answer each held load a fixed time after its request
    task release_held();
      foreach (held_lines[i]) begin
        int port = int'((held_lines[i] / InterleaveBytes) % NumPorts);
        while (ports[port].held_count(held_lines[i], 0) == 0) @(posedge vif.clk);
        wait_cycles(HoldCycles);
        ports[port].release_line(held_lines[i], 0);
        sph_tb_log::info($sformatf("held load %0d of context 0 released", i));
      end
    endtask

    virtual task body();
      foreach (xlu_stale_cycles[c]) xlu_stale_cycles[c] = 0;
      fork
        release_held();
      join_none
      start_cores();
      wait_cores();
    endtask

    // Every flush must meet another context's sum in flight and stale work in the unit
    virtual task final_checks();
      int beside = 0;
      foreach (trap_indices[t]) begin
        longint unsigned at = cores[0].resp_cycle[trap_indices[t]];
        foreach (sum_indices[i]) begin
          int index = sum_indices[i];
          if (NumCtx > 1 && cores[1].accept_cycle.exists(
                  index
              ) && cores[1].accept_cycle[index] <= at && cores[1].resp_cycle[index] > at) begin
            beside++;
            break;
          end
        end
      end
      sph_tb_log::info($sformatf(
                       "%0d flushes of context 0, %0d beside a sum of context 1, %0d cycles of stale cross-lane work",
                       trap_indices.size(),
                       beside,
                       xlu_stale_cycles[0]
                       ));
      if (trap_indices.size() != rounds)
        sph_tb_log::fail($sformatf("%0d flushes, expected %0d", trap_indices.size(), rounds));
      if (NumCtx > 1 && beside != rounds)
        sph_tb_log::fail($sformatf("only %0d of %0d flushes met a sum of context 1", beside, rounds
                         ));
      if (xlu_stale_cycles[0] == 0)
        sph_tb_log::fail(
            "the cross-lane unit held no flushed work, so no flushed add was in flight");
      super.final_checks();
    endtask
  endclass

  // An illegal instruction becomes the oldest while a younger register gather reads its rows
  class sph_test_iso_trap_beside_gather extends sph_test_iso_base;
    localparam longint unsigned HeldArea = 64'h3_0000;
    localparam longint unsigned BurstCredit = 32;
    localparam longint unsigned LaneLatency = 10;
    localparam int HoldCycles = 120;
    int rounds = 6;
    int load_indices[$];
    int trap_indices[$];
    longint unsigned held_lines[$];
    longint unsigned shadow_accepts[$];
    longint unsigned stale_before_flush = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      xlu_extended_legal = 1;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      watchdog.limit = 400000;
      fixed_memory(60);
      use_ctx(0, base, base + WinSize);
      eager_core(0);

      // Gather source and in-range indices at LMUL 8
      preload_fp(base + SrcOffset, 64, vlmax(64, 8));
      for (longint unsigned i = 0; i < vlmax(64, 8); i++)
      preload_elem(base + IdxOffset + i * 8, 64, longint'($urandom_range(int'(vlmax(64, 8)) - 1, 0
                   )));
      preload_fp(base + HeldArea, 64, longint'(rounds) * vlmax(64, 8));
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base + SrcOffset);
      add(0, rvv::vle(64, 16, 11), base + IdxOffset);

      // A load with one held line keeps the illegal instruction from the head while the
      // gather starts, all at LMUL 8 so that no vsetvli stands between them. The core offers
      // the gather in the trap's shadow.
      cores[0].min_shadow = 1;
      cores[0].max_shadow = 1;
      for (int r = 0; r < rounds; r++) begin
        longint unsigned group = base + HeldArea + longint'(r) * group_bytes(8);
        longint unsigned line = group + group_bytes(8) / 2;
        held_lines.push_back(line);
        ports[int'((line/InterleaveBytes)%NumPorts)].hold_line(line, 0);
        load_indices.push_back(cores[0].prog.size());
        add(0, rvv::vle(64, 0, 11), group);
        trap_indices.push_back(cores[0].prog.size());
        add(0, rvv::vwaddu_vv(0, 8, 16));
        add(0, rvv::vrgather_vv(24, 8, 16));
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (ctx != 0 || res.cause != CauseIllegal)
        sph_tb_log::fail(
            $sformatf("context %0d: unexpected trap of #%0d with cause %0d", ctx, index, res.cause
            ));
      resume = index + 1;
    endtask

    // Answer each held load a fixed time after its request
    task release_held();
      foreach (held_lines[i]) begin
        int port = int'((held_lines[i] / InterleaveBytes) % NumPorts);
        while (ports[port].held_count(held_lines[i], 0) == 0) @(posedge vif.clk);
        wait_cycles(HoldCycles);
        ports[port].release_line(held_lines[i], 0);
        sph_tb_log::info($sformatf("held load %0d released", i));
      end
    endtask

    // Bound of the interface guide for a micro-op without memory access inside the minimums
    function longint unsigned stated_bound();
      longint unsigned rename_wait = NumCtx - 1;
      longint unsigned select_wait = 4 * NumCtx;
      for (int c = 1; c < NumCtx; c++) begin
        longint unsigned held = BurstCredit > 4 * weight[c] ? BurstCredit : 4 * weight[c];
        rename_wait += held + 4 * weight[c];
        select_wait += held + 4 * weight[c];
      end
      return rename_wait + 1 + select_wait + LaneLatency + 2;
    endfunction

    // Note when the core hands over an instruction in a trap's shadow, which is the gather
    task watch_shadow();
      int seen = 0;
      forever begin
        @(posedge vif.clk);
        while (seen < cores[0].discarded) begin
          shadow_accepts.push_back(sph_tb_log::cycle);
          seen++;
        end
      end
    endtask

    // Count the unit's stale cycles of context 0 until the first held load answers. No
    // flush of the context can have come before, so no work of an older epoch exists.
    task watch_first_round();
      while (!cores[0].resp_cycle.exists(
          load_indices[0]
      )) begin
        stale_before_flush = xlu_stale_cycles[0];
        @(posedge vif.clk);
      end
    endtask

    virtual task body();
      foreach (xlu_stale_cycles[c]) xlu_stale_cycles[c] = 0;
      fork
        release_held();
        watch_shadow();
        watch_first_round();
      join_none
      start_cores();
      wait_cores();
    endtask

    // Each trap must follow the held load's response within the bound, with the gather accepted
    virtual task final_checks();
      longint unsigned bound = stated_bound();
      sph_tb_log::info($sformatf(
                       "cross-lane unit stale for context 0 in %0d cycles before its first flush",
                       stale_before_flush
                       ));
      if (stale_before_flush != 0)
        sph_tb_log::fail($sformatf(
                         "the cross-lane unit reported context 0 stale in %0d cycles before any flush of it",
                         stale_before_flush
                         ));
      foreach (trap_indices[r]) begin
        longint unsigned load_at = cores[0].resp_cycle[load_indices[r]];
        longint unsigned trap_at = cores[0].resp_cycle[trap_indices[r]];
        longint unsigned gather_at = r < shadow_accepts.size() ? shadow_accepts[r] : load_at;
        sph_tb_log::info($sformatf(
                         "round %0d: gather accepted in cycle %0d, load answered in cycle %0d, trap %0d cycles after it, bound %0d",
                         r,
                         gather_at,
                         load_at,
                         trap_at - load_at,
                         bound
                         ));
        if (gather_at + HoldCycles / 2 > load_at)
          sph_tb_log::fail(
              $sformatf("round %0d: the gather was accepted too late to read beside the trap", r));
        if (trap_at - load_at > bound)
          sph_tb_log::fail($sformatf(
                           "round %0d: the illegal instruction trapped %0d cycles after it became the oldest, bound %0d",
                           r,
                           trap_at - load_at,
                           bound
                           ));
      end
      super.final_checks();
    endtask
  endclass

  // A flush with early reads on AXI and committed stores still draining
  class sph_test_iso_flush_drain extends sph_test_iso_base;
    longint unsigned area_a;
    longint unsigned area_s;
    longint unsigned area_c;
    longint unsigned area_d;
    longint unsigned held_lines_d[$];
    longint unsigned held_lines_s[$];
    int trap_index;
    int reads_at_flush = 0;
    int writes_at_flush = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    function int held(longint unsigned line, bit write);
      return ports[port_of(line)].held_count(line, write);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bytes = group_bytes(8);
      area_a = base + 64'h1_0000;
      area_s = base + 64'h2_0000;
      area_c = base + 64'h3_0000;
      area_d = base + 64'h4_0000;
      watchdog.limit = 400000;
      use_ctx(0, base, base + WinSize);
      cores[0].min_shadow = 2;
      cores[0].max_shadow = 2;
      preload_fp(area_a, 64, vlmax(64, 8));
      preload_fp(area_s, 64, vlmax(64, 8));
      preload_fp(area_c, 64, vlmax(64, 8));
      preload_fp(area_d, 64, vlmax(64, 8));

      // The held read of C keeps the illegal instruction from committing
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), area_a);
      add(0, rvv::vse(64, 8, 12), area_s);
      add(0, rvv::vle(64, 16, 11), area_c);
      trap_index = cores[0].prog.size();
      add(0, rvv::vwaddu_vv(4, 8, 16));
      add(0, rvv::vle(64, 24, 11), area_d);
      add(0, rvv::vle(64, 0, 11), area_s);
      add(0, rvv::vfadd_vv(16, 0, 24), 0, 0, 0, 0);
      add(0, rvv::vse(64, 16, 12), area_a + bytes);
      add(0, rvv::fence());
      add_dump(0, base + WinSize - dump_bytes());

      // Other contexts keep their own traffic going
      for (int c = 1; c < NumCtx; c++) begin
        add_prologue(c);
        for (int i = 0; i < 12; i++) add_iteration(c);
        add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      end
    endfunction

    virtual task body();
      // Hold one line of C and two of D. Only the last register of S is held, so that the
      // store can commit whole while its B waits.
      ports[port_of(area_c)].hold_line(area_c + 64'h100, 0);
      held_lines_d = '{area_d, area_d + 64'h340};
      held_lines_s = '{
          area_s + group_bytes(8) - group_bytes(1),
          area_s + group_bytes(8) - LineBytes
      };
      foreach (held_lines_d[i]) ports[port_of(held_lines_d[i])].hold_line(held_lines_d[i], 0);
      foreach (held_lines_s[i]) ports[port_of(held_lines_s[i])].hold_line(held_lines_s[i], 1);
      start_cores();

      // Let C answer once the early reads of D and the store to S are held
      fork
        begin
          int waited = 0;
          while (waited < 20000 && !(held(
              held_lines_d[0], 0
          ) > 0 && held(
              held_lines_s[0], 1
          ) > 0)) begin
            @(posedge vif.clk);
            waited++;
          end
          sph_tb_log::info($sformatf(
                           "after %0d cycles: %0d read of D held, %0d write of S held",
                           waited,
                           held(
                               held_lines_d[0], 0
                           ),
                           held(
                               held_lines_s[0], 1
                           )
                           ));
          ports[port_of(area_c)].release_line(area_c + 64'h100, 0);
        end
      join_none
      wait_cores();
    endtask

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (ctx != 0 || res.cause != CauseIllegal || index != trap_index)
        sph_tb_log::fail(
            $sformatf("context %0d: unexpected trap of #%0d with cause %0d", ctx, index, res.cause
            ));
      foreach (held_lines_d[i]) reads_at_flush += held(held_lines_d[i], 0);
      foreach (held_lines_s[i]) writes_at_flush += held(held_lines_s[i], 1);
      sph_tb_log::info($sformatf(
                       "flush at #%0d with %0d reads of D and %0d writes of S held",
                       index,
                       reads_at_flush,
                       writes_at_flush
                       ));

      // Release the dropped reads first, then the stores
      fork
        begin
          wait_cycles(400);
          foreach (held_lines_d[i])
          ports[port_of(held_lines_d[i])].release_line(held_lines_d[i], 0);
          sph_tb_log::info("held reads of D released");
          wait_cycles(1200);
          foreach (held_lines_s[i])
          ports[port_of(held_lines_s[i])].release_line(held_lines_s[i], 1);
          sph_tb_log::info("held writes of S released");
        end
      join_none
      resume = index + 1;
    endtask

    virtual task final_checks();
      if (cores[0].traps != 1)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 1", cores[0].traps));
      if (reads_at_flush == 0) sph_tb_log::fail("no early read was held at the flush");
      if (writes_at_flush == 0) sph_tb_log::fail("no committed store was draining at the flush");
      super.final_checks();
    endtask
  endclass

  // Reset in the middle of saturating traffic with every limit moved from its reset value
  class sph_test_iso_reset_load extends sph_test_iso_base;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      foreach (weight[c]) weight[c] = ladder_weight(c);
    endfunction

    virtual function void build();
      watchdog.limit = 400000;
      foreach (cores[c]) add_prologue(c);
    endfunction

    // Reset values of the arbitration and limit registers
    static function bit [31:0] reset_value(bit [11:0] offset);
      case (offset)
        RegArb: return 32'h0000_2001;
        RegPreg: return Small ? 32'd32 : 32'd16;
        RegRs: return Small ? 32'h0C02 : 32'h0802;
        RegRdTrk: return Small ? 32'h3008 : 32'h6008;
        RegWrTrk: return Small ? 32'h1804 : 32'h3004;
        RegSdb: return Small ? 32'h0503 : 32'h1D03;
        default: return 32'h0;
      endcase
    endfunction

    task write_limits();
      foreach (ctx_used[c]) begin
        apb.write(ctx_reg(c, RegPreg), 32'd8);
        apb.write(ctx_reg(c, RegRs), 32'h0603);
        apb.write(ctx_reg(c, RegRdTrk), 32'h2010);
        apb.write(ctx_reg(c, RegWrTrk), 32'h1008);
        apb.write(ctx_reg(c, RegSdb), 32'h0504);
      end
    endtask

    function bit reads_open();
      foreach (ports[p]) if (ports[p].rd_wait.size() > 0 || ports[p].rd_cur != null) return 1;
      return 0;
    endfunction

    function bit writes_open();
      foreach (ports[p]) if (ports[p].aw_q.size() > 0 || ports[p].b_wait.size() > 0) return 1;
      return 0;
    endfunction

    // Post-reset programs against a fresh reference
    function void build_after_reset();
      fresh_model();
      foreach (feeding[c]) feeding[c] = 0;
      foreach (cores[c]) cores[c].cmpl_ready_pct = 70;
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        add(c, rvv::csrr(6, CsrVl));
        add_main_path(c, 64, 8, vlmax(64, 8), base + 64'h8_0000);
        add_dump(c, base + WinSize - dump_bytes());
      end
    endfunction

    virtual task body();
      apb_req_t req;
      bit [31:0] data;
      int waited = 0;
      fork
        feed();
      join_none
      write_weights();
      write_limits();
      foreach (cores[c]) start_feeding(c);
      wait_cycles($urandom_range(6000, 3000));

      // Hold completions of context 0 so one is offered at the reset
      cores[0].cmpl_ready_pct = 0;
      while (!(reads_open() && writes_open() && vif.core_vpu_issue_valid != '0 &&
               vif.vpu_core_cmpl_valid[0] === 1'b1)) begin
        @(posedge vif.clk);
        waited++;
        if (waited > 20000)
          sph_tb_log::fail($sformatf("traffic never open on every interface: %s", outstanding()));
      end
      sph_tb_log::info($sformatf("every interface busy: %s", outstanding()));
      foreach (feeding[c]) feeding[c] = 0;

      // Reset in the access phase of a weight write
      @(posedge vif.clk);
      #1;
      req = '0;
      req.psel = 1;
      req.pwrite = 1;
      req.paddr = ctx_reg(0, RegArb);
      req.pwdata = 32'h0000_2007;
      req.pstrb = 4'hF;
      vif.apb_vpu_req = req;
      @(posedge vif.clk);
      #1;
      req.penable = 1;
      vif.apb_vpu_req = req;
      #1;
      reset_block($urandom_range(10, 2));

      // First cycle after reset: offers, AXI ready and an APB read
      build_after_reset();
      foreach (cores[c]) begin
        cores[c].expect_disabled = 1;
        cores[c].offer_now();
      end
      foreach (ports[p]) ports[p].ready_all();
      apb.read(ctx_reg(0, RegArb), data, 0, 1);
      if (data !== reset_value(RegArb))
        sph_tb_log::fail($sformatf("ARB of context 0 reads 0x%08h after reset", data));

      // Limits and counters are back at their reset values
      foreach (ctx_used[c]) begin
        bit [11:0] offsets[8] = '{
            RegCtrl,
            RegArb,
            RegPreg,
            RegRs,
            RegRdTrk,
            RegWrTrk,
            RegSdb,
            RegElemOpsLo
        };
        foreach (offsets[i]) apb.check(ctx_reg(c, offsets[i]), reset_value(offsets[i]));
        apb.check(ctx_reg(c, RegDstall), 32'h0);
        apb.check(ctx_reg(c, RegMstall), 32'h0);
      end
      foreach (cores[c])
        if (cores[c].accepted != 0) sph_tb_log::fail("an offer was accepted on a disabled context");

      // Configure again and run to completion
      configure_contexts();
      write_weights();
      wait_cores();
    endtask
  endclass

  // A window moved by four writes, base first, under running indexed stores
  class sph_test_iso_window_move extends sph_tb_test;
    localparam longint unsigned OldBase = 64'h8000_0000;
    localparam longint unsigned OldBound = 64'hC000_0000;
    localparam longint unsigned NewBase = 64'h1000_0000;
    localparam longint unsigned NewBound = 64'h2000_0000;
    localparam longint unsigned GapAt = 64'h5000_0000;
    localparam longint unsigned AreaOffset = 64'h10_0000;
    localparam int Elems = 16;
    localparam int OldRounds = 28;
    localparam int GapStores = 40;
    localparam int NewRounds = 10;

    // Program indices that pace the window writes
    int write_at  [3];
    int gap_first;
    int gap_end;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      mem_extended_legal = 1;
    endfunction

    static function bit in_gap(longint unsigned addr);
      return addr >= NewBound && addr < OldBase;
    endfunction

    // An address in neither window, 0x5000_0000 on element 0 of every third round
    static function longint unsigned gap_addr(int round, int elem);
      if (elem == 0 && round % 3 == 0) return GapAt;
      return NewBound + 64'({$urandom_range(32'h0FFF_FFFF, 0), 3'b000}) % (OldBase - NewBound);
    endfunction

    // Indices of one store, kept in the given window, and the element that leaves it
    function void add_round(int round, longint unsigned base, longint unsigned other_base,
                            bit whole);
      longint unsigned index_at = base + AreaOffset + 64'(round) * Elems * 8;
      longint unsigned out_at = base + 2 * AreaOffset + 64'(round) * Elems * 24;
      int leave = whole ? Elems : $urandom_range(Elems - 1, 0);
      for (int i = 0; i < Elems; i++) begin
        longint unsigned addr = out_at + 64'(i) * 24;
        if (i == leave) addr = gap_addr(round, i);
        else if (i > leave && $urandom_range(2, 0) == 0)
          addr = (i % 2 == 0) ? gap_addr(round, i) : other_base + 2 * AreaOffset + 64'(i) * 8;
        preload_elem(index_at + 64'(i) * 8, 64, addr);
      end
      add(0, rvv::vle(64, 16, 11), index_at);
      add(0, rvv::vsuxei(64, 24, 0, 16), 0);
    endfunction

    virtual function void build();
      longint unsigned gap_index = OldBase + 3 * AreaOffset;
      use_ctx(0, OldBase, OldBound);
      preload_fp(OldBase, 64, Elems);
      add(0, rvv::vsetvli(5, 10, 64, 1), Elems);
      add(0, rvv::vle(64, 24, 11), OldBase);

      // Stores under the old window, which the first three writes must not move
      for (int r = 0; r < OldRounds; r++) begin
        if (r == 4) write_at[0] = cores[0].prog.size();
        if (r == 12) write_at[1] = cores[0].prog.size();
        if (r == 20) write_at[2] = cores[0].prog.size();
        add_round(r, OldBase, NewBase, $urandom_range(3, 0) == 0);
      end

      // Stores that fault at element 0 in both windows, in flight at the last write
      for (int i = 0; i < Elems; i++) preload_elem(gap_index + 64'(i) * 8, 64, gap_addr(i, i));
      add(0, rvv::vle(64, 16, 11), gap_index);
      gap_first = cores[0].prog.size();
      for (int i = 0; i < GapStores; i++) add(0, rvv::vsuxei(64, 24, 0, 16), 0);
      gap_end = cores[0].prog.size();

      // Stores under the new window
      for (int r = 0; r < NewRounds; r++)
      add_round(OldRounds + r, NewBase, OldBase, $urandom_range(3, 0) == 0);
    endfunction

    task wait_ports_idle(int cycles);
      int quiet = 0;
      while (quiet < cycles) begin
        bit idle = 1;
        @(posedge vif.clk);
        foreach (ports[p]) if (!ports[p].idle()) idle = 0;
        quiet = idle ? quiet + 1 : 0;
      end
    endtask

    task wait_accepted(int index);
      while (cores[0].next <= index) begin
        @(posedge vif.clk);
        if (cores[0].done())
          sph_tb_log::fail($sformatf("program ended before #%0d was offered", index));
      end
    endtask

    virtual task body();
      bit [11:0] offsets[3] = '{12'h08, 12'h0C, 12'h10};
      bit [31:0] values [3] = '{NewBase[31:0], {16'h0, NewBase[47:32]}, NewBound[31:0]};
      start_cores();

      // Write base and the low bound word while the stores run
      foreach (offsets[i]) begin
        wait_accepted(write_at[i]);
        apb.write(ctx_reg(0, offsets[i]), values[i]);
        apb.check(ctx_reg(0, offsets[i]), values[i]);
        sph_tb_log::info(
            $sformatf(
            "context 0 at #%0d: wrote 0x%08h to offset 0x%02h", cores[0].next, values[i], offsets[i]
            ));
      end

      // Complete the move once the first store of the gap block has trapped
      // Older stores drain first, because the drain checks each element again against the window
      // in force, and the reference does not know when that happens.
      while (!cores[0].resp_cycle.exists(gap_first)) @(posedge vif.clk);
      wait_ports_idle(50);
      apb.write(ctx_reg(0, 12'h14), {16'h0, NewBound[47:32]});
      win_base[0]  = NewBase;
      win_bound[0] = NewBound;
      model.set_window(0, NewBase, NewBound);
      mem.add_window(0, NewBase, NewBound);
      if (cores[0].accept_cycle.exists(gap_end))
        sph_tb_log::fail("a store after the gap block was accepted before the window moved");
      sph_tb_log::info(
          $sformatf(
          "context 0 at #%0d: window moved to [0x%0h, 0x%0h)", cores[0].next, NewBase, NewBound));
      wait_cores();
    endtask

    // Nothing in the gap, and something in each window
    virtual task final_checks();
      int gap_bytes = 0;
      int old_bytes = 0;
      int new_bytes = 0;
      foreach (mem.written[a]) begin
        if (in_gap(a)) gap_bytes++;
        else if (a >= OldBase && a < OldBound) old_bytes++;
        else if (a >= NewBase && a < NewBound) new_bytes++;
      end
      sph_tb_log::info($sformatf(
                       "%0d bytes written under the old window, %0d under the new, %0d between",
                       old_bytes,
                       new_bytes,
                       gap_bytes
                       ));
      if (gap_bytes != 0)
        sph_tb_log::fail($sformatf("%0d bytes written outside both windows", gap_bytes));
      if (old_bytes == 0 || new_bytes == 0) sph_tb_log::fail("a window saw no store");
    endtask
  endclass

  // STATUS busy bit over a held B and over reads dropped by a flush
  class sph_test_iso_mem_busy extends sph_tb_test;
    localparam bit [11:0] RegStatus = 12'h4C;
    localparam int ClearBound = 16;

    longint unsigned area_a;
    longint unsigned area_s;
    longint unsigned area_c;
    longint unsigned area_d;
    int trap_index;
    bit resume_ok = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    function int held(longint unsigned line, bit write);
      return ports[port_of(line)].held_count(line, write);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      area_a = base + 64'h1_0000;
      area_s = base + 64'h2_0000;
      area_c = base + 64'h3_0000;
      area_d = base + 64'h4_0000;
      use_ctx(0, base, base + WinSize);
      use_ctx(1, ctx_base(1), ctx_base(1) + WinSize);
      cores[0].min_shadow = 2;
      cores[0].max_shadow = 2;
      preload_fp(area_a, 64, vlmax(64, 1));
      preload_fp(area_c, 64, vlmax(64, 1));
      preload_fp(area_d, 64, vlmax(64, 1));

      // A store whose B is held after it commits
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 8, 11), area_a);
      add(0, rvv::vse(64, 8, 12), area_s);
    endfunction

    // A held read of C keeps the illegal instruction from committing while D is read early
    function void add_flush_program();
      add(0, rvv::vle(64, 16, 11), area_c);
      trap_index = cores[0].prog.size();
      add(0, rvv::vwaddu_vv(4, 8, 16));
      add(0, rvv::vle(64, 24, 11), area_d);
      add(0, rvv::vle(64, 0, 11), area_a);
      add(0, rvv::vse(64, 24, 12), area_s + group_bytes(1));
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (index != trap_index || res.cause != CauseIllegal)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      while (!resume_ok) @(posedge vif.clk);
      resume = index + 1;
    endtask

    // Read STATUS a few times, expecting one value for context 0 and 0 for context 1
    task expect_status(bit busy, int reads, string when);
      for (int i = 0; i < reads; i++) begin
        apb.check(ctx_reg(0, RegStatus), {31'b0, busy});
        apb.check(ctx_reg(1, RegStatus), 32'h0);
      end
      sph_tb_log::info($sformatf("STATUS of context 0 read %0d times as %0d %s", reads, busy, when
                       ));
    endtask

    // Poll STATUS from the cycle memory went quiet until it reads 0
    task expect_clear(string after);
      longint unsigned start;
      bit [31:0] data = 32'h1;
      bit quiet = 0;
      while (!quiet) begin
        @(posedge vif.clk);
        quiet = 1;
        foreach (ports[p]) if (!ports[p].idle()) quiet = 0;
      end
      start = sph_tb_log::cycle;
      while (data[0]) begin
        apb.read(ctx_reg(0, RegStatus), data);
        if (sph_tb_log::cycle - start > ClearBound)
          sph_tb_log::fail(
              $sformatf("STATUS still busy %0d cycles after %s", sph_tb_log::cycle - start, after));
      end
      sph_tb_log::info($sformatf(
                       "STATUS clear %0d cycles after %s", sph_tb_log::cycle - start, after));
      expect_status(0, 2, {"after ", after});
    endtask

    virtual task body();
      bit seen;
      expect_status(0, 1, "before any instruction");

      // Committed store behind a held B
      ports[port_of(area_s)].hold_line(area_s, 1);
      start_cores();
      do begin
        @(posedge vif.clk);
        seen = cores[0].done() && held(area_s, 1) > 0;
      end while (!seen && sph_tb_log::cycle < 40000);
      if (!seen)
        sph_tb_log::fail($sformatf("store not committed with its B held: %s", outstanding()));
      expect_status(1, 8, "with the store committed and its B held");
      ports[port_of(area_s)].release_line(area_s, 1);
      expect_clear("the last B");

      // Early reads dropped by a flush
      ports[port_of(area_c)].hold_line(area_c, 0);
      ports[port_of(area_d)].hold_line(area_d, 0);
      add_flush_program();
      do begin
        @(posedge vif.clk);
        seen = held(area_c, 0) > 0 && held(area_d, 0) > 0;
      end while (!seen && sph_tb_log::cycle < 80000);
      if (!seen) sph_tb_log::fail($sformatf("reads of C and D not both held: %s", outstanding()));
      expect_status(1, 2, "with reads of C and D held");
      ports[port_of(area_c)].release_line(area_c, 0);
      while (!cores[0].resp_cycle.exists(trap_index)) @(posedge vif.clk);
      if (held(area_d, 0) == 0) sph_tb_log::fail("the read of D returned before the flush");
      expect_status(1, 8, "with the flushed read of D held");
      ports[port_of(area_d)].release_line(area_d, 0);
      expect_clear("the dropped read");
      resume_ok = 1;
      wait_cores();
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_perf_throughput throughput;
    sph_test_perf_fairness fairness;
    sph_test_perf_mixed mixed;
    sph_test_perf_isolation isolation;
    sph_test_iso_min_share min_share;
    sph_test_iso_reg_owner reg_owner;
    sph_test_iso_shared_return shared_return;
    sph_test_iso_flush_chain flush_chain;
    sph_test_iso_flush_drain flush_drain;
    sph_test_iso_reset_load reset_load;
    sph_test_iso_flush_xlu_flags flush_xlu_flags;
    sph_test_iso_trap_beside_gather trap_beside_gather;
    sph_test_iso_window_move window_move;
    sph_test_iso_mem_busy mem_busy;
    case (name)
      "perf_throughput": begin
        throughput = new(name, vif);
        return throughput;
      end
      "perf_fairness": begin
        fairness = new(name, vif);
        return fairness;
      end
      "perf_mixed_sew": begin
        mixed = new(name, vif, KernelLoop32, KernelLoop);
        return mixed;
      end
      "perf_mixed_gather": begin
        mixed = new(name, vif, KernelGather, KernelLoop);
        return mixed;
      end
      "perf_isolation": begin
        isolation = new(name, vif);
        return isolation;
      end
      "iso_min_share_commit": begin
        min_share = new(name, vif, KernelLoop);
        return min_share;
      end
      "iso_min_share_strided": begin
        min_share = new(name, vif, KernelStrided);
        return min_share;
      end
      "iso_min_share_xlu": begin
        min_share = new(name, vif, KernelRegGather);
        return min_share;
      end
      "iso_reg_owner": begin
        reg_owner = new(name, vif);
        return reg_owner;
      end
      "iso_shared_return": begin
        shared_return = new(name, vif);
        return shared_return;
      end
      "iso_flush_beside_chain": begin
        flush_chain = new(name, vif);
        return flush_chain;
      end
      "iso_flush_early_reads": begin
        flush_drain = new(name, vif);
        return flush_drain;
      end
      "iso_trap_beside_gather": begin
        trap_beside_gather = new(name, vif);
        return trap_beside_gather;
      end
      "iso_flush_xlu_flags": begin
        flush_xlu_flags = new(name, vif);
        return flush_xlu_flags;
      end
      "iso_reset_under_load": begin
        reset_load = new(name, vif);
        return reset_load;
      end
      "iso_window_move": begin
        window_move = new(name, vif);
        return window_move;
      end
      "iso_mem_busy": begin
        mem_busy = new(name, vif);
        return mem_busy;
      end
      default: return null;
    endcase
  endfunction

endpackage
