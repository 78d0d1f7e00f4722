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

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_store_err_pair store_err_pair;
    case (name)
      "store_err_two_ports": begin
        store_err_pair = new(name, vif);
        return store_err_pair;
      end
      default: return null;
    endcase
  endfunction

endpackage
