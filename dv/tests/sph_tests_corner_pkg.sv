// Corner-case tests of the interface rules

package sph_tests_corner_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Register offsets
  localparam bit [11:0] RegIrqStatus = 12'h008;
  localparam bit [11:0] RegRs = 12'h01C;
  localparam bit [11:0] RegErrStatus = 12'h040;
  localparam bit [11:0] RegErrAddrLo = 12'h044;
  localparam bit [11:0] RegErrAddrHi = 12'h048;

  function automatic int port_of(longint unsigned addr);
    return int'((addr / InterleaveBytes) % NumPorts);
  endfunction

  function automatic string resp_name(bit [1:0] resp);
    return resp == AxiRespDecerr ? "DECERR" : "SLVERR";
  endfunction

  // Store errors of two contexts answered on the same edge, or back to back with one port
  class sph_test_store_err_pair extends sph_tb_test;
    int first_ctx;
    int second_ctx;
    int csrr_tag[NumCtx];
    int csrr_err[NumCtx];
    bit watching = 0;
    localparam int ReadDelay = 12;
    localparam int HoldLimit = 5000;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      first_ctx  = NumCtx - 1;
      second_ctx = 0;
    endfunction

    virtual function void build();
      foreach (ctx_used[c]) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        ctx_ctrl[c] = 32'h3;
      end

      // Offer every B as soon as it is due, so that two released responses meet
      foreach (ports[p]) ports[p].valid_pct = 100;
    endfunction

    // First context on port 0, second context on the last port
    function longint unsigned store_line(int ctx, int round);
      longint unsigned chunk = ctx_base(ctx) + 64'h1000 + longint'(round) * 64'h400;
      if (ctx == second_ctx) chunk += InterleaveBytes * longint'(NumPorts - 1);
      return chunk + LineBytes * longint'($urandom_range(3, 0));
    endfunction

    function bit b_held(longint unsigned lines[2]);
      foreach (lines[n]) begin
        sph_tb_axi_port port = ports[port_of(lines[n])];
        bit found = 0;
        foreach (port.b_wait[i])
        if (port.b_wait[i].held && port.b_wait[i].addr == lines[n]) found = 1;
        if (!found) return 0;
      end
      return 1;
    endfunction

    function bit b_taken(longint unsigned lines[2]);
      foreach (lines[n]) if (!ports[port_of(lines[n])].b_cycle.exists(lines[n])) return 0;
      return 1;
    endfunction

    // Record store_err of each context's csrr response
    task watch_responses();
      forever begin
        @(negedge vif.clk);
        if (!watching) continue;
        foreach (csrr_tag[c]) begin
          if (csrr_tag[c] >= 0 && vif.vpu_core_cmpl_valid[c] && vif.core_vpu_cmpl_ready[c] &&
              int'(vif.vpu_core_cmpl[c].tag) == csrr_tag[c])
            csrr_err[c] = int'(vif.vpu_core_cmpl[c].store_err);
        end
      end
    endtask

    function bit [31:0] irq_bits(int ctx_a, int ctx_b);
      bit [31:0] bits = '0;
      bits[ctx_a] = 1;
      bits[ctx_b] = 1;
      return bits;
    endfunction

    task run_round(int round, bit [1:0] first_resp, bit [1:0] second_resp);
      int ctxs[2] = '{first_ctx, second_ctx};
      bit [1:0] resps[2] = '{first_resp, second_resp};
      longint unsigned lines[2];
      longint unsigned b_at[2];
      longint unsigned handshake;
      bit [31:0] status;
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      bit [31:0] irq;
      bit [NumCtx-1:0] error_out;
      bit irq_out;
      string problems = "";
      int waited = 0;
      int port;
      string name;

      // Issue both stores with their lines set to fail and their B held
      foreach (ctxs[i]) begin
        lines[i] = store_line(ctxs[i], round);
        mem.add_error(lines[i], lines[i] + LineBytes, resps[i], 1);
        ports[port_of(lines[i])].hold_line(lines[i], 1);
        add(ctxs[i], rvv::vsetvli(5, 10, 64, 1), 1);
        add(ctxs[i], rvv::vse(64, 24, 11), lines[i] + 8 * longint'($urandom_range(7, 0)));
        port = port_of(lines[i]);
        name = resp_name(resps[i]);
        sph_tb_log::info($sformatf(
                         "round %0d: context %0d stores to 0x%0h on port %0d, answered %s",
                         round,
                         ctxs[i],
                         lines[i],
                         port,
                         name
                         ));
      end
      wait_cores();

      // Wait until both B responses are held
      while (!b_held(
          lines
      )) begin
        @(posedge vif.clk);
        waited++;
        if (waited > HoldLimit)
          sph_tb_log::fail(
              $sformatf("round %0d: both write bursts not held after %0d cycles", round, HoldLimit
              ));
      end
      if (vif.vpu_core_error !== '0)
        sph_tb_log::fail(
            $sformatf("round %0d: vpu_core_error_o 0x%0h before any B", round, vif.vpu_core_error));
      sph_tb_log::info($sformatf("round %0d: both B responses held, releasing them together", round
                       ));

      // Release both in one time step
      foreach (lines[i]) ports[port_of(lines[i])].release_line(lines[i], 1);
      waited = 0;
      while (!b_taken(
          lines
      )) begin
        @(posedge vif.clk);
        waited++;
        if (waited > HoldLimit)
          sph_tb_log::fail($sformatf(
                           "round %0d: B responses not taken after %0d cycles", round, HoldLimit));
      end
      foreach (lines[i]) b_at[i] = ports[port_of(lines[i])].b_cycle[lines[i]];
      if (NumPorts > 1) begin
        if (b_at[0] != b_at[1])
          sph_tb_log::fail(
              $sformatf(
              "round %0d: B handshakes in cycles %0d and %0d, not together", round, b_at[0], b_at[1]
              ));
        sph_tb_log::info($sformatf(
                         "round %0d: both B responses handshaken in cycle %0d", round, b_at[0]));
      end else begin
        if (b_at[0] + 1 != b_at[1] && b_at[1] + 1 != b_at[0])
          sph_tb_log::fail($sformatf(
                           "round %0d: B handshakes in cycles %0d and %0d, not back to back",
                           round,
                           b_at[0],
                           b_at[1]
                           ));
        sph_tb_log::info($sformatf(
                         "round %0d: one port, B handshakes back to back in cycles %0d and %0d",
                         round,
                         b_at[0],
                         b_at[1]
                         ));
      end
      handshake = b_at[0] > b_at[1] ? b_at[0] : b_at[1];

      // Read the registers and issue a csrr on each context twelve cycles later
      while (sph_tb_log::cycle < handshake + ReadDelay) @(posedge vif.clk);
      error_out = vif.vpu_core_error;
      irq_out   = vif.vpu_irq;
      foreach (ctxs[i]) begin
        csrr_tag[ctxs[i]] = tag_next[ctxs[i]] % (1 << CoreTagW);
        csrr_err[ctxs[i]] = -1;
        add(ctxs[i], rvv::csrr(6, CsrVl), 0, 0, 0, 0, ErrAny);
      end
      watching = 1;
      foreach (ctxs[i]) begin
        int c = ctxs[i];
        longint unsigned err_addr;
        apb.read(ctx_reg(c, RegErrStatus), status);
        apb.read(ctx_reg(c, RegErrAddrLo), addr_lo);
        apb.read(ctx_reg(c, RegErrAddrHi), addr_hi);
        err_addr = {addr_hi[15:0], addr_lo};
        sph_tb_log::info(
            $sformatf(
            "round %0d: context %0d ERR_STATUS 0x%0h ERR_ADDR 0x%0h", round, c, status, err_addr));
        if (status[0] !== 1'b1)
          problems = {problems, $sformatf(" context %0d ERR_STATUS clear;", c)};
        if (err_addr != lines[i])
          problems = {
            problems,
            $sformatf(" context %0d ERR_ADDR 0x%0h, expected 0x%0h;", c, err_addr, lines[i])
          };
        if (error_out[c] !== 1'b1)
          problems = {problems, $sformatf(" context %0d vpu_core_error_o low;", c)};
      end
      apb.read(RegIrqStatus, irq);
      if ((irq & irq_bits(ctxs[0], ctxs[1])) != irq_bits(ctxs[0], ctxs[1]))
        problems = {
          problems, $sformatf(" IRQ_STATUS 0x%0h, expected 0x%0h;", irq, irq_bits(ctxs[0], ctxs[1]))
        };
      if (irq_out !== 1'b1) problems = {problems, " vpu_irq_o low;"};
      wait_cores();
      watching = 0;
      foreach (ctxs[i]) begin
        int c = ctxs[i];
        if (csrr_err[c] < 0)
          problems = {problems, $sformatf(" context %0d csrr response not seen;", c)};
        else if (csrr_err[c] != 1)
          problems = {problems, $sformatf(" context %0d csrr response without store_err;", c)};
      end
      if (problems != "") sph_tb_log::fail($sformatf("round %0d:%s", round, problems));
      sph_tb_log::info($sformatf(
                       "round %0d: status, address, outputs and store_err set for both", round));

      // Clear both, then the outputs must drop
      foreach (ctxs[i]) apb.write(ctx_reg(ctxs[i], RegErrStatus), 32'h1);
      wait_cycles(2);
      if (vif.vpu_core_error !== '0 || vif.vpu_irq !== 1'b0)
        sph_tb_log::fail($sformatf(
                         "round %0d: vpu_core_error_o 0x%0h vpu_irq_o %0b after both were cleared",
                         round,
                         vif.vpu_core_error,
                         vif.vpu_irq
                         ));
      foreach (csrr_tag[c]) csrr_tag[c] = -1;
    endtask

    virtual task body();
      foreach (csrr_tag[c]) csrr_tag[c] = -1;
      if (NumPorts == 1)
        sph_tb_log::info({
                         "one AXI port: the two failing B responses are handshaken back to back, ",
                         "so they never meet on one edge"
                         });
      fork
        watch_responses();
      join_none
      start_cores();
      run_round(0, AxiRespSlverr, AxiRespDecerr);
      run_round(1, AxiRespDecerr, AxiRespSlverr);
    endtask
  endclass

  // RS limits written while FMAs dispatch
  class sph_test_rs_limit_base extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    static function bit [31:0] rs_value(int minimum, int cap);
      return {19'h0, 5'(cap), 3'h0, 5'(minimum)};
    endfunction

    // Moderate FP values, so that long accumulations stay finite
    function void preload_moderate(longint unsigned addr, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++) begin
        longint unsigned value = {$urandom(), $urandom()};
        value[62:52] = 11'(1023 - 4 + $urandom_range(4, 0));
        preload_elem(addr + i * 8, 64, value);
      end
    endfunction

    task write_rs(int ctx, int minimum, int cap);
      apb.write(ctx_reg(ctx, RegRs), rs_value(minimum, cap));
      apb.check(ctx_reg(ctx, RegRs), rs_value(minimum, cap), 32'h1F1F);
    endtask
  endclass

  // Lower context 0's RS limit to minimum 2, cap 0 while twelve vfmacc.vv dispatch
  class sph_test_rs_limit_lowered extends sph_test_rs_limit_base;
    localparam int Fmas = 12;
    localparam int WriteDelay = 4;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      cores[0].gap_pct = 0;
      cores[0].cmpl_ready_pct = 100;
      preload_moderate(base, 3 * vlmax(64, 8));
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vle(64, 16, 11), base + group_bytes(8));
      add(0, rvv::vle(64, 24, 11), base + 2 * group_bytes(8));
    endfunction

    virtual task body();
      int first;
      int accepted;
      start_cores();
      wait_cores();

      // Queue the FMAs and lower the limit four cycles after the first is accepted
      first = cores[0].prog.size();
      for (int i = 0; i < Fmas; i++)
        add(0, rvv::vfmacc_vv(16, 24, 8), 0, 0, 0, $urandom_range(4, 0));
      sph_tb_log::info($sformatf("%0d vfmacc.vv at LMUL 8 queued", Fmas));
      while (!cores[0].accept_cycle.exists(first)) @(posedge vif.clk);
      wait_cycles(WriteDelay);
      accepted = cores[0].next - first;
      write_rs(0, 2, 0);
      sph_tb_log::info($sformatf(
                       "RS of context 0 set to minimum 2, cap 0, %0d of %0d %s",
                       accepted,
                       Fmas,
                       "vfmacc.vv accepted when the write started"
                       ));
      wait_cores();
      sph_tb_log::info("every vfmacc.vv completed under the lowered limit");
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // RS limits lowered and raised at random times under FMA and load traffic of every context
  class sph_test_rs_limits_random extends sph_test_rs_limit_base;
    localparam int Steps = 80;
    localparam longint unsigned DstOffset = 64'h4_0000;
    bit writer_done;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_program(int ctx);
      longint unsigned base = ctx_base(ctx);
      int lmul = 8;
      preload_moderate(base, 4 * vlmax(64, 8));
      add(ctx, rvv::vsetvli(5, 10, 64, lmul), vlmax(64, lmul));
      add(ctx, rvv::vle(64, 8, 11), base);
      add(ctx, rvv::vle(64, 16, 11), base + group_bytes(8));
      add(ctx, rvv::vle(64, 24, 11), base + 2 * group_bytes(8));
      for (int step = 0; step < Steps; step++) begin
        int pick = $urandom_range(99, 0);
        longint unsigned src = base + longint'($urandom_range(3, 0)) * group_bytes(8);
        if (pick < 10) begin
          int lmuls[4] = '{1, 2, 4, 8};
          lmul = lmuls[$urandom_range(3, 0)];
          add(ctx, rvv::vsetvli(5, 10, 64, lmul), longint'($urandom_range(int'(vlmax(64, lmul)), 1
              )));
        end else if (pick < 30) begin
          add(ctx, rvv::vle(64, 8, 11), src);
        end else if (pick < 40) begin
          add(ctx, rvv::vse(64, 16, 12), base + DstOffset + longint'(step) * group_bytes(8));
        end else if (pick < 50) begin
          add(ctx, rvv::vfmacc_vv(24, 16, 8), 0, 0, 0, $urandom_range(4, 0));
        end else begin
          add(ctx, rvv::vfmacc_vv(16, 24, 8), 0, 0, 0, $urandom_range(4, 0));
        end
      end
    endfunction

    virtual function void build();
      foreach (ctx_used[c]) begin
        use_ctx(c, ctx_base(c), ctx_base(c) + WinSize);
        add_program(c);
      end
    endfunction

    // Minimums of 1 to 3 keep the enabled sum within a bank, and a minimum of 1 keeps progress
    task move_limits();
      int writes = 0;
      while (!cores_done()) begin
        int ctx = $urandom_range(NumCtx - 1, 0);
        bit lower = $urandom_range(1, 0);
        int minimum = lower ? $urandom_range(2, 1) : $urandom_range(3, 2);
        int cap = lower ? $urandom_range(2, 0) : $urandom_range(14, 6);
        wait_cycles($urandom_range(200, 10));
        write_rs(ctx, minimum, cap);
        writes++;
        sph_tb_log::info($sformatf(
                         "RS of context %0d %s to minimum %0d, cap %0d",
                         ctx,
                         lower ? "lowered" : "raised",
                         minimum,
                         cap
                         ));
      end
      sph_tb_log::info($sformatf("%0d RS limit writes under traffic", writes));
      writer_done = 1;
    endtask

    virtual task body();
      writer_done = 0;
      start_cores();
      fork
        move_limits();
      join_none
      wait_cores();
      wait (writer_done);
      foreach (ctx_used[c]) add_dump(c, ctx_base(c) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // A gather of 16 elements in one 64-byte line must make one read request
  class sph_test_gather_one_line extends sph_tb_test;
    int ieew;
    bit counting = 0;
    longint unsigned ar_addr[$];
    int ar_len[$];
    localparam int Elements = 16;
    localparam int Latency = 80;
    localparam longint unsigned TableOffset = 64'h2_0000;
    localparam longint unsigned OutOffset = 64'h4_0000;

    function new(string name, virtual sph_tb_if vif, int ieew);
      super.new(name, vif);
      this.ieew = ieew;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned line = base + TableOffset + LineBytes * longint'($urandom_range(63, 0));
      mem_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      foreach (ports[p]) begin
        ports[p].lat_min = Latency;
        ports[p].lat_max = Latency;
      end
      preload_bytes(base + TableOffset, 64 * LineBytes);
      for (int i = 0; i < Elements; i++)
      preload_elem(base + i * (ieew / 8), ieew,
                   line - (base + TableOffset) + 8 * longint'($urandom_range(7, 0)));
      sph_tb_log::info($sformatf("16 indices at EEW %0d, all in the line at 0x%0h", ieew, line));
      add(0, rvv::vsetvli(5, 10, ieew, 1), Elements);
      add(0, rvv::vle(ieew, 8, 11), base);
    endfunction

    task watch_ar();
      forever begin
        @(negedge vif.clk);
        if (!counting) continue;
        foreach (ports[p]) begin
          if (vif.vpu_mem_ar_valid[p] && vif.mem_vpu_ar_ready[p]) begin
            ar_addr.push_back(vif.vpu_mem_ar[p].addr);
            ar_len.push_back(int'(vif.vpu_mem_ar[p].len));
          end
        end
      end
    endtask

    virtual task body();
      longint unsigned base = ctx_base(0);
      fork
        watch_ar();
      join_none
      start_cores();
      wait_cores();

      // Count the gather's read requests alone
      sph_tb_log::info("indices loaded, gather issued");
      counting = 1;
      add(0, rvv::vsetvli(5, 10, 64, 1), Elements);
      add(0, rvv::vluxei(ieew, 16, 11, 8), base + TableOffset);
      wait_cores();
      counting = 0;
      foreach (ar_addr[i])
        sph_tb_log::info($sformatf("gather AR %0d at 0x%0h len %0d", i, ar_addr[i], ar_len[i]));
      add(0, rvv::vse(64, 16, 12), base + OutOffset);
      wait_cores();
    endtask

    virtual task final_checks();
      sph_tb_log::info(
          $sformatf(
          "vluxei%0d.v of 16 elements in one line made %0d AR requests", ieew, ar_addr.size()));
      if (ar_addr.size() != 1)
        sph_tb_log::fail($sformatf(
                         "vluxei%0d.v of 16 elements in one line made %0d AR requests, expected 1",
                         ieew,
                         ar_addr.size()
                         ));
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_store_err_pair   store_err_pair;
    sph_test_rs_limit_lowered rs_limit_lowered;
    sph_test_rs_limits_random rs_limits_random;
    sph_test_gather_one_line  gather_one_line;
    case (name)
      "store_err_two_ports": begin
        store_err_pair = new(name, vif);
        return store_err_pair;
      end
      "rs_limit_lowered": begin
        rs_limit_lowered = new(name, vif);
        return rs_limit_lowered;
      end
      "rs_limits_random": begin
        rs_limits_random = new(name, vif);
        return rs_limits_random;
      end
      "gather_one_line_ei64": begin
        gather_one_line = new(name, vif, 64);
        return gather_one_line;
      end
      "gather_one_line_ei32": begin
        gather_one_line = new(name, vif, 32);
        return gather_one_line;
      end
      default: return null;
    endcase
  endfunction

endpackage
