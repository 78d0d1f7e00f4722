// Dispatch and flush tests

package sph_tests_dispatch_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Every context fills the RS banks, its ROB and the store data buffer behind held loads
  class sph_test_dispatch_fill extends sph_tb_test;
    localparam int Rounds = 3;
    localparam int HoldCycles = 400;

    longint unsigned held_lines[$];
    int rs_min[NumCtx];
    int rs_cap[NumCtx];
    int sdb_cap[NumCtx];
    int weight[NumCtx];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    // Pick shares whose minimums always fit, so that no write is refused
    function void pick_shares();
      foreach (rs_min[c]) begin
        rs_min[c]  = $urandom_range(3, 1);
        rs_cap[c]  = $urandom_range(14, 2);
        sdb_cap[c] = $urandom_range(NumSdbSlots - 3, 1);
        weight[c]  = $urandom_range(8, 1);
        sph_tb_log::info($sformatf(
                         "context %0d: weight %0d, RS minimum %0d cap %0d, store data cap %0d",
                         c,
                         weight[c],
                         rs_min[c],
                         rs_cap[c],
                         sdb_cap[c]
                         ));
      end
    endfunction

    // A long dependent group behind one held line, then stores of its results
    function void add_round(int ctx, int round, longint unsigned base);
      longint unsigned src = base + round * 64'h4000;
      longint unsigned dst = base + 64'h4_0000 + round * 64'h8000;
      int ops = $urandom_range(12, 6);
      int lines = int'(group_bytes(8) / LineBytes);
      int held = (round == 0) ? 0 : $urandom_range(lines - 1, 0);
      held_lines.push_back(src + held * LineBytes);
      preload_fp(src, 64, vlmax(64, 8));

      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8) - $urandom_range(7, 0));
      add(ctx, rvv::vle(64, 8, 11), src);

      // Reads of vl take ROB entries only, so the ROB fills behind the held first line
      if (round == 0) begin
        for (int k = 0; k < RobEntries; k++) add(ctx, rvv::csrr(6, CsrVl));
      end
      for (int i = 0; i < ops; i++) begin
        case ($urandom_range(
            4, 0
        ))
          0: add(ctx, rvv::vadd_vv(16, 8, 16));
          1: add(ctx, rvv::vfmacc_vv(24, 8, 16), 0, 0, 0, $urandom_range(4, 0));
          2: add(ctx, rvv::vxor_vv(16, 16, 8));
          3: add(ctx, rvv::vmul_vx(24, 8, 12), $urandom());
          default: add(ctx, rvv::vse(64, 16, 13), dst + (i % 4) * group_bytes(8));
        endcase
      end
      add(ctx, rvv::vse(64, 24, 13), dst + 4 * group_bytes(8));
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(ctx, rvv::vadd_vv(1, 1, 1));
    endfunction

    virtual function void build();
      pick_shares();
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        use_ctx(c, base, base + WinSize);
        cores[c].gap_pct = 5;
        cores[c].cmpl_ready_pct = 90;
        preload_fp(base + 64'h8_0000, 64, 4 * vlmax(64, 8));
        add(c, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
        for (int g = 0; g < 4; g++)
        add(c, rvv::vle(64, g * 8, 11), base + 64'h8_0000 + g * group_bytes(8));
        for (int r = 0; r < Rounds; r++) add_round(c, r, base);
        add_dump(c, base + WinSize - dump_bytes());
      end
    endfunction

    // Write the shares, minimums first lowered so that every step fits
    task write_shares();
      for (int c = 0; c < NumCtx; c++) begin
        apb.write(ctx_reg(c, 12'h04), {16'h0, 8'd32, 4'h0, 4'(weight[c])});
        apb.write(ctx_reg(c, 12'h1C), {19'h0, 5'(rs_cap[c]), 3'h0, 5'd1});
        apb.write(ctx_reg(c, 12'h28), {19'h0, 5'(sdb_cap[c]), 3'h0, 5'd3});
      end
      for (int c = 0; c < NumCtx; c++) begin
        apb.write(ctx_reg(c, 12'h1C), {19'h0, 5'(rs_cap[c]), 3'h0, 5'(rs_min[c])});
        apb.check(ctx_reg(c, 12'h1C), {19'h0, 5'(rs_cap[c]), 3'h0, 5'(rs_min[c])});
      end
    endtask

    virtual task body();
      write_shares();
      foreach (held_lines[i]) ports[port_of(held_lines[i])].hold_line(held_lines[i], 0);
      sph_tb_log::info($sformatf("%0d lines held for %0d cycles", held_lines.size(), HoldCycles));
      start_cores();
      fork
        begin
          wait_cycles(HoldCycles);
          foreach (held_lines[i]) begin
            if (ports[port_of(held_lines[i])].held_count(held_lines[i], 0) > 0) begin
              ports[port_of(held_lines[i])].release_line(held_lines[i], 0);
            end else begin
              ports[port_of(held_lines[i])].cancel_hold(held_lines[i], 0);
            end
          end
          sph_tb_log::info("held lines released");
        end
      join_none
      wait_cores();
    endtask

    virtual task final_checks();
      foreach (cores[c]) begin
        if (cores[c].traps != 0)
          sph_tb_log::fail($sformatf("context %0d: %0d traps, expected none", c, cores[c].traps));
      end
    endtask
  endclass

  // Nine traps in a row while a dropped read of the first epoch is still on AXI
  class sph_test_nine_traps extends sph_tb_test;
    localparam int Traps = 9;
    localparam int ReadCycles = 300;

    longint unsigned line_a;
    longint unsigned line_b;
    int trap_count = 0;
    bit early_held = 0;
    semaphore released;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      released = new(0);
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      line_a = base + 64'h1000;
      line_b = base + 64'h2000;
      use_ctx(0, base, base + WinSize);
      cores[0].gap_pct = 0;
      cores[0].min_shadow = 1;
      cores[0].max_shadow = 1;
      preload_fp(line_a, 64, 8);
      preload_fp(line_b, 64, 8);
      preload_fp(base, 64, 8);

      // The held load of B keeps the first illegal instruction from committing
      add(0, rvv::vsetvli(5, 10, 64, 1), 8);
      add(0, rvv::vle(64, 2, 11), base);
      add(0, rvv::vle(64, 3, 11), line_b);
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::vle(64, 2, 11), line_a);

      // Change A, then trap eight more times while the read of A waits
      add(0, rvv::vadd_vi(3, 3, 5));
      add(0, rvv::vse(64, 3, 12), line_a);
      for (int t = 1; t < Traps; t++) begin
        add(0, rvv::vadd_vv(4 + t, 3, 3));
        add(0, rvv::vwaddu_vv(24, 8, 16));
      end

      // Read A again in the last epoch and store both registers
      add(0, rvv::vle(64, 20, 11), line_a);
      add(0, rvv::vse(64, 20, 13), base + 64'h3000);
      add(0, rvv::vse(64, 2, 13), base + 64'h3100);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task body();
      bit seen = 0;
      int waited = 0;
      ports[port_of(line_b)].hold_line(line_b, 0);
      ports[port_of(line_a)].hold_line(line_a, 0);
      start_cores();

      // Release B once the early read of A is out, and A after the last trap
      fork
        begin
          while (!seen && waited < 3000) begin
            @(posedge vif.clk);
            waited++;
            seen = ports[port_of(line_a)].held_count(line_a, 0) > 0;
          end
          if (seen) begin
            sph_tb_log::info($sformatf("early read of line A held after %0d cycles", waited));
          end else begin
            sph_tb_log::info("no early read of line A within 3000 cycles, hold dropped");
            ports[port_of(line_a)].cancel_hold(line_a, 0);
          end
          ports[port_of(line_b)].release_line(line_b, 0);
          sph_tb_log::info("read of line B released");
          released.get(1);
          if (seen) begin
            wait_cycles(ReadCycles - waited > 0 ? ReadCycles - waited : 1);
            ports[port_of(line_a)].release_line(line_a, 0);
            sph_tb_log::info("held read of line A released");
          end
        end
      join_none
      wait_cores();
    endtask

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause != CauseIllegal)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      trap_count++;
      sph_tb_log::info($sformatf("trap %0d at #%0d", trap_count, index));

      // Skip the flushed load of A after the first trap, unless it is still offered
      if (trap_count == 1) begin
        early_held = ports[port_of(line_a)].held_count(line_a, 0) > 0;
        resume = cores[ctx].valid ? index + 1 : index + 2;
        return;
      end
      if (trap_count == Traps) released.put(1);
      resume = index + 1;
    endtask

    virtual task final_checks();
      if (cores[0].traps != Traps)
        sph_tb_log::fail($sformatf("%0d traps seen, expected %0d", cores[0].traps, Traps));
      if (!early_held)
        sph_tb_log::info("line A was not read before the first flush, no dropped read exercised");
    endtask
  endclass

  // A vstart written by a CSR access survives a trap before the next vector instruction
  class sph_test_csr_vstart_trap extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Set vstart with one CSR form, trap, read it back and load from it
    function void add_case(int sew, int lmul, int form, longint unsigned vstart,
                           longint unsigned src, longint unsigned dst);
      longint unsigned vl = vlmax(sew, lmul);
      preload_fp(src, sew, vl);
      add(0, rvv::vsetvli(5, 10, sew, lmul), vl);
      add(0, rvv::vadd_vi(8, 8, 1));
      case (form)
        0: add(0, rvv::csrrw(6, CsrVstart, 7), vstart);
        1: add(0, rvv::csr_op(3'b010, 6, CsrVstart, 7), vstart);
        default: begin
          add(0, rvv::csrrw(6, CsrVstart, 7), vstart | 64'h3);
          add(0, rvv::csr_op(3'b011, 6, CsrVstart, 7), 64'h3 & ~vstart);
        end
      endcase
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::vle(sew, 8, 11), src);
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::vse(sew, 8, 13), dst);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      cores[0].max_shadow = 3;
      preload_fp(base + 64'h8_0000, 64, vlmax(64, 8));
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base + 64'h8_0000);

      add_case(64, 1, 0, 5, base, base + 64'h1_0000);
      add_case(64, 4, 1, vlmax(64, 4) / 2 + 3, base + 64'h2000, base + 64'h1_2000);
      add_case(32, 2, 2, 17, base + 64'h4000, base + 64'h1_4000);
      add_case(64, 8, 0, vlmax(64, 8) - 1, base + 64'h6000, base + 64'h1_6000);
      for (int i = 0; i < 4; i++) begin
        int sew = $urandom_range(1, 0) ? 64 : 32;
        int lmul = 1 << $urandom_range(3, 0);
        add_case(sew, lmul, $urandom_range(2, 0), $urandom_range(int'(vlmax(sew, lmul)) - 1, 0),
                 base + 64'h2_0000 + i * 64'h4000, base + 64'h3_0000 + i * 64'h4000);
      end

      // Two traps in a row keep the value too
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::csrrw(6, CsrVstart, 7), 9);
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::vsaddu_vv(24, 8, 16));
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::vle(64, 16, 11), base + 64'h8_0000);
      add(0, rvv::vse(64, 16, 13), base + 64'h1_8000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task final_checks();
      if (cores[0].traps != 10)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 10", cores[0].traps));
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    case (name)
      "dispatch_fill": begin
        sph_test_dispatch_fill t = new(name, vif);
        return t;
      end
      "nine_traps": begin
        sph_test_nine_traps t = new(name, vif);
        return t;
      end
      "csr_vstart_trap": begin
        sph_test_csr_vstart_trap t = new(name, vif);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
