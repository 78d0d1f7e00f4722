// Unordered FP reduction tests

package sph_tests_fsum_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;
  import sph_tests_pkg::*;
  import sph_tests_xlu_pkg::*;

  typedef sph_ref_progs rvv;

  localparam longint unsigned LatencyLimit = 200;

  // Rows of the watched reduction, filled by the probe in the cross-lane unit
  bit armed = 0;
  bit seen_last = 0;
  int watch_ctx = 0;
  preg_t watch_pregs[$];
  longint unsigned ready_cycle = 0;
  longint unsigned head_cycle = 0;
  longint ready_since[NumPregs] = '{default: -1};

  function automatic void arm(int ctx);
    armed = 1;
    seen_last = 0;
    watch_ctx = ctx;
    watch_pregs.delete();
    ready_cycle = 0;
    head_cycle  = 0;
  endfunction

  function automatic void take_uop(ctx_t ctx, preg_t vs2, logic last);
    if (!armed || seen_last || int'(ctx) != watch_ctx) return;
    watch_pregs.push_back(vs2);
    if (last) seen_last = 1;
  endfunction

  function automatic void take_head(int ctx);
    if (armed && ctx == watch_ctx && head_cycle == 0) head_cycle = sph_tb_log::cycle;
  endfunction

  // Keep the cycle since which each register has all its rows ready
  function automatic void take_ready(logic [NumPregs-1:0][RowsPerReg-1:0] ready);
    longint latest = 0;
    for (int p = 0; p < NumPregs; p++) begin
      if (ready[p] != '1) ready_since[p] = -1;
      else if (ready_since[p] < 0) ready_since[p] = longint'(sph_tb_log::cycle);
    end
    if (!armed || !seen_last || ready_cycle != 0) return;
    foreach (watch_pregs[k]) begin
      if (ready_since[watch_pregs[k]] < 0) return;
      if (ready_since[watch_pregs[k]] > latest) latest = ready_since[watch_pregs[k]];
    end
    ready_cycle = longint'(latest);
  endfunction

  // Small integers, so that every order of the adds gives the same exact sum
  function automatic longint unsigned exact_fp(int sew, int value);
    longint unsigned magnitude = value < 0 ? -value : value;
    int top = 0;
    if (value == 0) return 0;
    for (int b = 0; b < 32; b++) if (magnitude[b]) top = b;
    if (sew == 64)
      return {value < 0, 11'(1023 + top), 52'((magnitude << (52 - top)) & ((64'd1 << 52) - 1))};
    return 64'({value < 0, 8'(127 + top), 23'((magnitude << (23 - top)) & ((64'd1 << 23) - 1))});
  endfunction

  // Sources ready before the reduction, loaded just ahead of it, or ready behind a vfredosum
  typedef enum {
    SourcesReady,
    SourcesLoading,
    BehindOsum
  } latency_mode_e;

  // Time each reduction from the later of its last source row being ready and its first
  // micro-op heading the context's queue, to its completion response
  class sph_test_fsum_latency extends sph_test_xlu;
    typedef struct {
      int sew;
      bit [5:0] funct6;
      int frm;
      latency_mode_e mode;
      longint unsigned data;
      longint unsigned scalar;
    } latency_case_t;

    latency_case_t cases[$];
    longint unsigned worst = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_case(int sew, bit [5:0] funct6, int frm, latency_mode_e mode);
      latency_case_t item;
      longint unsigned count = vlmax(sew, 8);
      int limit = sew == 64 ? 1 << 20 : 1 << 12;
      item.sew = sew;
      item.funct6 = funct6;
      item.frm = frm;
      item.mode = mode;
      item.data = take_src(count * (sew / 8));
      item.scalar = take_src(sew / 8);
      for (longint unsigned i = 0; i < count; i++)
      preload_elem(item.data + i * (sew / 8), sew, exact_fp(
                   sew, $urandom_range(2 * limit, 0) - limit));
      preload_elem(item.scalar, sew, exact_fp(sew, $urandom_range(2 * limit, 0) - limit));
      cases.push_back(item);
    endfunction

    virtual function void build();
      start_xlu(ctx_base(0));
      watchdog.limit = 1_000_000;
      cores[0].gap_pct = 0;
      cores[0].cmpl_ready_pct = 100;
      add_case(64, F6Fredusum, 0, SourcesReady);
      add_case(32, F6Fredusum, 2, SourcesReady);
      add_case(64, F6Fredmin, 0, SourcesReady);
      add_case(32, F6Fredmax, 0, SourcesReady);
      add_case(64, F6Fredusum, 3, SourcesLoading);
      add_case(32, F6Fredusum, 1, SourcesLoading);
      add_case(64, F6Fredusum, 4, BehindOsum);
      add_case(32, F6Fredusum, 0, BehindOsum);
    endfunction

    task wait_idle();
      while (!cores[0].done()) @(posedge vif.clk);
    endtask

    task run_case(latency_case_t item, int number);
      int index;
      longint unsigned start;
      longint unsigned latency;
      longint unsigned elements = vlmax(item.sew, 8);
      string mode = item.mode.name();

      // Load the scalar and, unless they stream in, the sources
      add(0, rvv::vsetvli(5, 10, item.sew, 1), 1);
      add(0, rvv::vle(item.sew, 16, 11), item.scalar);
      add(0, rvv::vsetvli(5, 10, item.sew, 8), elements);
      if (item.mode != SourcesLoading) add(0, rvv::vle(item.sew, 8, 11), item.data);
      wait_idle();

      arm(0);
      if (item.mode == SourcesLoading) add(0, rvv::vle(item.sew, 8, 11), item.data);
      if (item.mode == BehindOsum) add(0, rvv::vfred_vs(F6Fredosum, 25, 8, 16), 0, 0, 0, 0);
      index = cores[0].prog.size();
      add(0, rvv::vfred_vs(item.funct6, 24, 8, 16), 0, 0, 0, item.frm);
      add(0, rvv::vfmv_f_s(6, 24));
      wait_idle();
      armed = 0;

      // Check the bound
      if (ready_cycle == 0 || head_cycle == 0)
        sph_tb_log::fail($sformatf(
                         "case %0d: start not seen (rows ready at %0d, head at %0d)",
                         number,
                         ready_cycle,
                         head_cycle
                         ));
      start   = ready_cycle > head_cycle ? ready_cycle : head_cycle;
      latency = cores[0].resp_cycle[index] - start;
      sph_tb_log::info($sformatf(
                       "case %0d (%s): %0d elements at SEW %0d, funct6 0x%0h, rows ready at %0d, head at %0d, done %0d cycles after the later",
                       number,
                       mode,
                       elements,
                       item.sew,
                       item.funct6,
                       ready_cycle,
                       head_cycle,
                       latency
                       ));
      if (latency > LatencyLimit)
        sph_tb_log::fail($sformatf(
                         "case %0d: reduction done %0d cycles after its start, limit %0d",
                         number,
                         latency,
                         LatencyLimit
                         ));
      if (latency > worst) worst = latency;
    endtask

    virtual task body();
      cores[0].go = 1;
      foreach (cases[k]) run_case(cases[k], k);
      add_dump(0, out);
      wait_cores();
      sph_tb_log::info($sformatf(
                       "%0d reductions at VLMAX and LMUL 8, worst %0d cycles, limit %0d",
                       cases.size(),
                       worst,
                       LatencyLimit
                       ));
    endtask
  endclass

  // vfredusum against SoftFloat sums in the tree order of this build
  class sph_test_fsum_exact extends sph_test_xlu_fredosum;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      funct6 = F6Fredusum;
      path = NumLanes == 16 ? "dv/tests/cases/xlu/fredusum_large.vec" :
          "dv/tests/cases/xlu/fredusum_small.vec";
    endfunction

    // Leave the sum and its read-back to the SoftFloat check. The reference model still adds
    // vfredusum in element order, so its prediction of these two responses is not used.
    task skip_model_sums();
      bit skip[int];
      foreach (sum_index[k]) begin
        skip[sum_index[k]]  = 1;
        skip[move_index[k]] = 1;
      end
      forever begin
        @(negedge vif.clk);
        foreach (cores[0].expected[k]) begin
          if (skip.exists(cores[0].expected[k].index)) begin
            cores[0].expected[k].res.scalar_known = 1'b0;
            cores[0].expected[k].res.fflags_known = 1'b0;
          end
        end
      end
    endtask

    virtual task body();
      fork
        skip_model_sums();
      join_none
      super.body();
    endtask
  endclass

  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_fsum_latency latency;
    sph_test_fsum_exact   exact;
    case (name)
      "xlu_fredusum_exact": begin
        exact = new(name, vif);
        return exact;
      end
      "xlu_fredusum_latency": begin
        latency = new(name, vif);
        return latency;
      end
      default: return null;
    endcase
  endfunction

endpackage
