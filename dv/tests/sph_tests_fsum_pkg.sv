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
  longint unsigned last_uop_cycle = 0;
  longint unsigned ready_cycle = 0;

  function automatic void arm(int ctx);
    armed = 1;
    seen_last = 0;
    watch_ctx = ctx;
    watch_pregs.delete();
    last_uop_cycle = 0;
    ready_cycle = 0;
  endfunction

  function automatic void take_uop(ctx_t ctx, preg_t vs2, logic last);
    if (!armed || seen_last || int'(ctx) != watch_ctx) return;
    watch_pregs.push_back(vs2);
    if (last) begin
      seen_last = 1;
      last_uop_cycle = sph_tb_log::cycle;
    end
  endfunction

  function automatic void take_ready(logic [NumPregs-1:0][RowsPerReg-1:0] ready);
    bit all = 1;
    if (!armed || !seen_last || ready_cycle != 0) return;
    foreach (watch_pregs[k]) if (ready[watch_pregs[k]] != '1) all = 0;
    if (all) ready_cycle = sph_tb_log::cycle;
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

  // Time each reduction from its last source row being ready to its completion
  class sph_test_fsum_latency extends sph_test_xlu;
    typedef struct {
      int sew;
      bit [5:0] funct6;
      int frm;
      longint unsigned data;
      longint unsigned scalar;
    } latency_case_t;

    latency_case_t cases[$];
    longint unsigned worst = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_case(int sew, bit [5:0] funct6, int frm);
      latency_case_t item;
      longint unsigned count = vlmax(sew, 8);
      int limit = sew == 64 ? 1 << 20 : 1 << 12;
      item.sew = sew;
      item.funct6 = funct6;
      item.frm = frm;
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
      add_case(64, F6Fredusum, 0);
      add_case(32, F6Fredusum, 2);
      add_case(64, F6Fredmin, 0);
      add_case(32, F6Fredmax, 0);
      add_case(64, F6Fredusum, 3);
    endfunction

    // Load the sources and reduce at once, so the reduction waits on its rows
    task run_case(latency_case_t item, int number);
      int index;
      longint unsigned latency;
      longint unsigned elements = vlmax(item.sew, 8);
      add(0, rvv::vsetvli(5, 10, item.sew, 1), 1);
      add(0, rvv::vle(item.sew, 16, 11), item.scalar);
      while (!cores[0].done()) @(posedge vif.clk);
      arm(0);
      add(0, rvv::vsetvli(5, 10, item.sew, 8), elements);
      add(0, rvv::vle(item.sew, 8, 11), item.data);
      index = cores[0].prog.size();
      add(0, rvv::vfred_vs(item.funct6, 24, 8, 16), 0, 0, 0, item.frm);
      add(0, rvv::vfmv_f_s(6, 24));
      while (!cores[0].done()) @(posedge vif.clk);
      armed = 0;
      if (ready_cycle == 0) sph_tb_log::fail($sformatf("case %0d: no ready rows seen", number));
      latency = cores[0].resp_cycle[index] - ready_cycle;
      sph_tb_log::info($sformatf(
                       "case %0d: %0d elements at SEW %0d, funct6 0x%0h: rows ready %0d cycles after the last micro-op reached the unit, done %0d cycles after the last row",
                       number,
                       elements,
                       item.sew,
                       item.funct6,
                       ready_cycle - last_uop_cycle,
                       latency
                       ));
      if (ready_cycle == last_uop_cycle)
        sph_tb_log::info($sformatf(
                         "case %0d: rows were ready before the last micro-op arrived", number));
      if (latency > LatencyLimit)
        sph_tb_log::fail($sformatf(
                         "case %0d: reduction done %0d cycles after its last row, limit %0d",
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
                       "%0d reductions, worst %0d cycles after the last row, limit %0d",
                       cases.size(),
                       worst,
                       LatencyLimit
                       ));
    endtask
  endclass

  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_fsum_latency latency;
    case (name)
      "xlu_fredusum_latency": begin
        latency = new(name, vif);
        return latency;
      end
      default: return null;
    endcase
  endfunction

endpackage
