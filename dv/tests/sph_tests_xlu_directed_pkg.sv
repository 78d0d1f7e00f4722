// Directed cross-lane tests

package sph_tests_xlu_directed_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // funct6 of the instructions under test
  localparam bit [5:0] F6Mseq = 6'b011000;
  localparam bit [5:0] F6Msne = 6'b011001;
  localparam bit [5:0] F6Msltu = 6'b011010;
  localparam bit [5:0] F6Mslt = 6'b011011;
  localparam bit [5:0] F6Msleu = 6'b011100;
  localparam bit [5:0] F6Msle = 6'b011101;
  localparam bit [5:0] F6Msgtu = 6'b011110;
  localparam bit [5:0] F6Msgt = 6'b011111;
  localparam bit [5:0] F6Mfeq = 6'b011000;
  localparam bit [5:0] F6Mfle = 6'b011001;
  localparam bit [5:0] F6Mflt = 6'b011011;
  localparam bit [5:0] F6Mfne = 6'b011100;
  localparam bit [5:0] F6Mfgt = 6'b011101;
  localparam bit [5:0] F6Mfge = 6'b011111;
  localparam bit [5:0] F6Unary0 = 6'b010000;
  localparam bit [5:0] F6Mvnr = 6'b100111;
  localparam bit [4:0] Vs1Cpop = 5'b10000;
  localparam bit [4:0] Vs1First = 5'b10001;

  // Integer compare funct6 and the forms RVV defines for each
  localparam bit [5:0] IntCmp[8] = '{
      F6Mseq,
      F6Msne,
      F6Msltu,
      F6Mslt,
      F6Msleu,
      F6Msle,
      F6Msgtu,
      F6Msgt
  };
  localparam bit [5:0] FpCmp[6] = '{F6Mfeq, F6Mfle, F6Mflt, F6Mfne, F6Mfgt, F6Mfge};

  // Base of the directed cross-lane tests, checked against the reference model
  class sph_test_xlu extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
      xlu_extended_legal   = 1;
    endfunction

    // Load every register, because a result that keeps old bits is only
    // predicted where the old value is known
    function void add_random_regs(int ctx, longint unsigned base);
      preload_bytes(base, group_bytes(8) * 4);
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int g = 0; g < 4; g++) add(ctx, rvv::vle(64, 8 * g, 11), base + g * group_bytes(8));
    endfunction

    // Equal elements make the equality compares hit
    function void add_equal_elems(int ctx, int sew, int lmul, int vdst, int vsrc);
      add(ctx, rvv::vsetvli(5, 10, sew, lmul), vlmax(sew, lmul));
      add(ctx, rvv::vadd_vi(vdst, vsrc, 0, 0));
    endfunction

  endclass

  // Integer compares in every form, masked and not, partial vl, vd on a source and v0
  class sph_test_xlu_compare extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int sews[2] = '{64, 32};
      int lmuls[3] = '{1, 2, 8};
      use_ctx(0, base, base + WinSize);
      add_random_regs(0, base);
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          int lmul = lmuls[l];
          int va = 8;
          int vb = 16;
          longint unsigned avl = vlmax(sews[s], lmul) - $urandom_range(3, 0);
          add_equal_elems(0, sews[s], lmul, vb, va);
          add(0, rvv::vsetvli(5, 10, sews[s], lmul), avl);
          foreach (IntCmp[i]) begin
            bit vm = i % 2;
            int vd = 24 + i % 8;
            if (IntCmp[i] != F6Msgtu && IntCmp[i] != F6Msgt)
              add(0, rvv::opv(IntCmp[i], Opivv, vd, va, vb, vm));
            add(0, rvv::opv(IntCmp[i], Opivx, vd + 1 - 2 * (i % 2), va, 14, !vm), $urandom_range(
                2, 0) == 0 ? get_seed_elem() : {$urandom(), $urandom()});
            if (IntCmp[i] != F6Msltu && IntCmp[i] != F6Mslt)
              add(0, rvv::opv(IntCmp[i], Opivi, vd, vb, $urandom_range(31, 0), vm));
          end

          // The destination may be the first source register or v0
          add(0, rvv::opv(F6Mslt, Opivv, va, va, vb));
          add(0, rvv::opv(F6Msne, Opivv, 0, vb, va, 0));
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    function longint unsigned get_seed_elem();
      return 64'($urandom_range(7, 0));
    endfunction
  endclass

  // FP compares with NaNs, zeros of both signs and equal values
  class sph_test_xlu_fcompare extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int sews[2] = '{64, 32};
      int lmuls[2] = '{1, 4};
      use_ctx(0, base, base + WinSize);
      preload_fp(base, 64, 4 * vlmax(64, 8));
      for (int i = 0; i < 12; i++) begin
        preload_elem(base + 8 * $urandom_range(vlmax(64, 8) - 1, 0), 64, 64'h7FF0_0000_0000_0001);
        preload_elem(base + 8 * $urandom_range(vlmax(64, 8) - 1, 0), 64, 64'h8000_0000_0000_0000);
        preload_elem(base + 4 * $urandom_range(vlmax(32, 8) - 1, 0), 32, 64'h7F80_0001);
        preload_elem(base + 4 * $urandom_range(vlmax(32, 8) - 1, 0), 32, 64'h7FC0_0000);
      end
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 0, 11), base);
      add(0, rvv::vle(64, 8, 11), base + group_bytes(8));
      add(0, rvv::vle(64, 16, 11), base + 2 * group_bytes(8));
      add(0, rvv::vle(64, 24, 11), base + 3 * group_bytes(8));
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          int lmul = lmuls[l];
          longint unsigned fscalar = (sews[s] == 32) ? {32'hFFFF_FFFF, 32'h0000_0000} : 64'h0;
          add_equal_elems(0, sews[s], lmul, 16, 8);
          add(0, rvv::vsetvli(5, 10, sews[s], lmul), vlmax(sews[s], lmul) - $urandom_range(5, 0));
          foreach (FpCmp[i]) begin
            bit vm = i % 2;
            int vd = 24 + i;
            if (FpCmp[i] != F6Mfgt && FpCmp[i] != F6Mfge)
              add(0, rvv::opv(FpCmp[i], Opfvv, vd, 8, 16, vm), 0, 0, 0, $urandom_range(4, 0));
            add(0, rvv::opv(FpCmp[i], Opfvf, vd + 1, 16, 1, !vm), 0, 0, fscalar, $urandom_range(4, 0
                ));
          end
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Integer reductions, every op, masked and not, at both SEWs and several LMULs
  class sph_test_xlu_reduce extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int sews[2] = '{32, 64};
      int lmuls[4] = '{1, 2, 4, 8};
      use_ctx(0, base, base + WinSize);
      add_random_regs(0, base);
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          int lmul = lmuls[l];
          longint unsigned avl = vlmax(sews[s], lmul);
          if (l % 2 == 1) avl = $urandom_range(avl - 1, 1);
          add(0, rvv::vsetvli(5, 10, sews[s], lmul), avl);
          for (int op = 0; op < 8; op++) begin
            int vd = 24 + op;
            add(0, rvv::opv(6'(op), Opmvv, vd, 8, 16 + op, op % 2));
            add(0, rvv::vmv_x_s(6, vd));
          end

          // Destination on a source and on v0
          add(0, rvv::opv(6'b000000, Opmvv, 8, 8, 8));
          add(0, rvv::opv(6'b000111, Opmvv, 0, 16, 0, 0));
        end
      end
      add(0, rvv::vsetvli(5, 10, 64, 1), 0);
      add(0, rvv::opv(6'b000000, Opmvv, 24, 8, 16));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // FP reductions, ordered and not, masked and not, every rounding mode
  class sph_test_xlu_freduce extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int sews[2] = '{32, 64};
      int lmuls[3] = '{1, 2, 8};
      bit [5:0] ops[4] = '{6'b000011, 6'b000001, 6'b000101, 6'b000111};
      use_ctx(0, base, base + WinSize);
      preload_fp(base, 64, 3 * vlmax(64, 8));
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 0, 11), base);
      add(0, rvv::vle(64, 8, 11), base + group_bytes(8));
      add(0, rvv::vle(64, 16, 11), base + 2 * group_bytes(8));
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          int lmul = lmuls[l];
          longint unsigned avl = vlmax(sews[s], lmul);
          if (l == 1) avl = $urandom_range(avl - 1, 1);
          add(0, rvv::vsetvli(5, 10, sews[s], lmul), avl);
          foreach (ops[o]) begin
            add(0, rvv::opv(ops[o], Opfvv, 24 + o, 8, 16 + o, o % 2), 0, 0, 0, $urandom_range(4, 0
                ));
            add(0, rvv::vmv_x_s(6, 24 + o));
          end
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Scalar moves and mask counts
  class sph_test_xlu_scalar extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_random_regs(0, base);
      for (int pass = 0; pass < 6; pass++) begin
        int sew = (pass % 2) ? 32 : 64;
        int lmul = 1 << (pass % 4);
        longint unsigned avl = (pass < 2) ? vlmax(sew, lmul) : $urandom_range(vlmax(sew, lmul), 1);
        add(0, rvv::vsetvli(5, 10, sew, lmul), avl);
        add(0, rvv::opv(F6Unary0, Opmvv, 6, 8 + pass, Vs1Cpop));
        add(0, rvv::opv(F6Unary0, Opmvv, 6, 8 + pass, Vs1Cpop, 0));
        add(0, rvv::opv(F6Unary0, Opmvv, 6, 16 + pass, Vs1First));
        add(0, rvv::opv(F6Unary0, Opmvv, 6, 16 + pass, Vs1First, 0));
        add(0, rvv::opv(F6Unary0, Opfvv, 6, 8 + pass, 0));
        add(0, rvv::opv(F6Unary0, Opmvx, 24 + pass, 0, 12), {$urandom(), $urandom()});
        add(0, rvv::opv(F6Unary0, Opfvf, 24 + pass + 1, 0, 1), 0, 0,
            (pass == 3) ? 64'h1234_5678 : {32'hFFFF_FFFF, $urandom()});
      end

      // An empty mask gives -1 and 0
      add(0, rvv::vsetvli(5, 10, 32, 8), vlmax(32, 8));
      add(0, rvv::vmv_v_i(8, 0));
      add(0, rvv::opv(F6Unary0, Opmvx, 8, 0, 12), 64'h0);
      add(0, rvv::opv(F6Unary0, Opmvv, 6, 8, Vs1First));
      add(0, rvv::opv(F6Unary0, Opmvv, 6, 8, Vs1Cpop));

      // vl 0 still answers
      add(0, rvv::vsetvli(5, 10, 64, 1), 0);
      add(0, rvv::opv(F6Unary0, Opmvv, 6, 16, Vs1Cpop));
      add(0, rvv::opv(F6Unary0, Opmvv, 6, 16, Vs1First));
      add(0, rvv::opv(F6Unary0, Opmvx, 16, 0, 12), 64'h55);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Mask-register logic and whole-register moves below VLMAX
  class sph_test_xlu_mask_logic extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_random_regs(0, base);
      for (int pass = 0; pass < 4; pass++) begin
        int sew = (pass % 2) ? 32 : 64;
        add(0, rvv::vsetvli(5, 10, sew, 8), (pass == 0) ? vlmax(sew, 8) : $urandom_range(
            vlmax(sew, 8), 1));
        for (int op = 0; op < 8; op++)
        add(0, rvv::opv({3'b011, 3'(op)}, Opmvv, 24 + op, 8 + op + pass, 16 + op));
        add(0, rvv::opv(6'b011001, Opmvv, 9, 9, 9));
      end
      add(0, rvv::vsetvli(5, 10, 32, 1), 3);
      add(0, rvv::opv(F6Mvnr, Opivi, 24, 8, 0));
      add(0, rvv::opv(F6Mvnr, Opivi, 26, 10, 1));
      add(0, rvv::vsetvli(5, 10, 64, 2), 1);
      add(0, rvv::opv(F6Mvnr, Opivi, 28, 12, 3));
      add(0, rvv::opv(F6Mvnr, Opivi, 16, 0, 7));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Merges in every form, with vd on vs1, on vs2 and on both
  class sph_test_xlu_merge extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      int sews[2] = '{64, 32};
      int lmuls[3] = '{1, 2, 8};
      use_ctx(0, base, base + WinSize);
      add_random_regs(0, base);
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          int lmul = lmuls[l];
          longint unsigned avl = vlmax(sews[s], lmul);
          if (l == 1) avl = $urandom_range(avl - 1, 1);
          add(0, rvv::vsetvli(5, 10, sews[s], lmul), avl);
          add(0, rvv::opv(6'b010111, Opivv, 24, 8, 16, 0));
          add(0, rvv::opv(6'b010111, Opivx, 16, 8, 12, 0), {$urandom(), $urandom()});
          add(0, rvv::opv(6'b010111, Opivi, 8, 8, $urandom_range(31, 0), 0));
          add(0, rvv::opv(6'b010111, Opfvf, 24, 16, 1, 0), 0, 0,
              (lmul == 2) ? 64'h3f80_0000 : {$urandom(), $urandom()});
          add(0, rvv::opv(6'b010111, Opivv, 16, 8, 16, 0));
          add(0, rvv::opv(6'b010111, Opivv, 8, 8, 8, 0));
          add(0, rvv::opv(6'b010111, Opivv, 24, 24, 16, 0));
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Register gathers in every form, indices past VLMAX included
  class sph_test_xlu_gather extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned idx_base = base + 4 * group_bytes(8);
      int sews[2] = '{64, 32};
      int lmuls[3] = '{1, 2, 8};
      use_ctx(0, base, base + WinSize);
      add_random_regs(0, base);
      foreach (sews[s]) begin
        foreach (lmuls[l]) begin
          int lmul = lmuls[l];
          longint unsigned limit = vlmax(sews[s], lmul);
          longint unsigned avl = (l == 1) ? $urandom_range(limit - 1, 1) : limit;
          for (longint unsigned i = 0; i < limit; i++)
          preload_elem(idx_base + i * (sews[s] / 8), sews[s], $urandom_range(limit + limit / 8, 0));
          add(0, rvv::vsetvli(5, 10, sews[s], lmul), avl);
          add(0, rvv::vle(sews[s], 16, 11), idx_base);
          add(0, rvv::opv(6'b001100, Opivv, 24, 8, 16, l % 2));
          add(0, rvv::vse(sews[s], 24, 13), idx_base + group_bytes(8));
          add(0, rvv::opv(6'b001100, Opivx, 24, 8, 12, (l + 1) % 2),
              (l == 2) ? limit + 3 : $urandom_range(limit - 1, 0));
          add(0, rvv::opv(6'b001100, Opivi, 16, 8, $urandom_range(31, 0), l % 2));
          idx_base += 2 * group_bytes(8);
        end
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Every context reduces and compares at once
  class sph_test_xlu_all_ctx extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        use_ctx(c, base, base + WinSize);
        add_random_regs(c, base);
        for (int pass = 0; pass < 4; pass++) begin
          int sew = (pass % 2) ? 32 : 64;
          int lmul = (c + pass) % 2 ? 8 : 2;
          add(c, rvv::vsetvli(5, 10, sew, lmul), vlmax(sew, lmul) - pass);
          add(c, rvv::opv(6'(pass + c), Opmvv, 24, 8, 16, pass % 2));
          add(c, rvv::vmv_x_s(6, 24));
          add(c, rvv::opv(IntCmp[(pass+c)%6], Opivv, 25, 8, 16, (pass + 1) % 2));
          add(c, rvv::opv(F6Unary0, Opmvv, 6, 25, Vs1Cpop));
          add(c, rvv::vadd_vv(16, 16, 8, 0));
        end
        add_dump(c, base + WinSize - dump_bytes());
      end
    endfunction
  endclass

  // Short reductions of one context beside long ordered sums of another
  class sph_test_xlu_osum_neighbour extends sph_test_xlu;
    localparam int Short = 16;
    localparam int StepsPerShort = 4 * 1 + 5 + 1;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      for (int c = 0; c < 2; c++) begin
        longint unsigned base = ctx_base(c);
        use_ctx(c, base, base + WinSize);
        preload_fp(base, 64, 3 * vlmax(64, 8));
      end
      cores[1].gap_pct = 0;
      cores[1].cmpl_ready_pct = 100;
      add(1, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(1, rvv::vle(64, 8, 11), ctx_base(1));
      add(1, rvv::vle(64, 16, 11), ctx_base(1) + group_bytes(8));
      add(1, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
    endfunction

    // One burst of short reductions, timed from its first offer to its last response
    task automatic run_short(output longint unsigned cycles);
      longint unsigned start;
      for (int i = 0; i < Short; i++) begin
        add(1, rvv::opv(6'b000000, Opmvv, 24, 8 + i % 8, 16 + i % 8));
        add(1, rvv::vmv_x_s(6, 24));
      end
      start = sph_tb_log::cycle;
      while (!cores[1].done()) @(posedge vif.clk);
      cycles = sph_tb_log::cycle - start;
    endtask

    virtual task body();
      longint unsigned alone;
      longint unsigned beside;
      longint unsigned bound;
      cores[1].go = 1;
      wait_cores();
      run_short(alone);
      sph_tb_log::info($sformatf("%0d short reductions alone: %0d cycles", Short, alone));

      // Start the ordered sums and wait until they hold the adder
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), ctx_base(0));
      add(0, rvv::vle(64, 16, 11), ctx_base(0) + group_bytes(8));
      add(0, rvv::vsetvli(5, 10, 32, 8), vlmax(32, 8));
      for (int i = 0; i < 3; i++) add(0, rvv::opv(6'b000011, Opfvv, 24, 8, 16), 0, 0, 0, i);
      add(0, rvv::vmv_x_s(6, 24));
      cores[0].go = 1;
      while (cores[0].responses < 4) @(posedge vif.clk);
      wait_cycles(200);
      if (cores[0].done()) sph_tb_log::fail("the ordered sums ended before the measurement");

      run_short(beside);
      bound = alone + Short * StepsPerShort;
      sph_tb_log::info(
          $sformatf(
          "%0d short reductions beside vfredosum: %0d cycles, bound %0d", Short, beside, bound));
      if (cores[0].done()) sph_tb_log::fail("the ordered sums ended during the measurement");
      if (beside > bound)
        sph_tb_log::fail($sformatf(
                         "short reductions took %0d cycles, over the bound %0d", beside, bound));
      wait_cores();
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_xlu_compare compare;
    sph_test_xlu_fcompare fcompare;
    sph_test_xlu_reduce reduce;
    sph_test_xlu_freduce freduce;
    sph_test_xlu_scalar scalar;
    sph_test_xlu_mask_logic mask_logic;
    sph_test_xlu_all_ctx all_ctx;
    sph_test_xlu_merge merge;
    sph_test_xlu_gather gather;
    sph_test_xlu_osum_neighbour osum_neighbour;
    case (name)
      "xlu_directed_compare": begin
        compare = new(name, vif);
        return compare;
      end
      "xlu_directed_fcompare": begin
        fcompare = new(name, vif);
        return fcompare;
      end
      "xlu_directed_reduce": begin
        reduce = new(name, vif);
        return reduce;
      end
      "xlu_directed_freduce": begin
        freduce = new(name, vif);
        return freduce;
      end
      "xlu_directed_scalar": begin
        scalar = new(name, vif);
        return scalar;
      end
      "xlu_directed_mask_logic": begin
        mask_logic = new(name, vif);
        return mask_logic;
      end
      "xlu_directed_osum_neighbour": begin
        osum_neighbour = new(name, vif);
        return osum_neighbour;
      end
      "xlu_directed_gather": begin
        gather = new(name, vif);
        return gather;
      end
      "xlu_directed_merge": begin
        merge = new(name, vif);
        return merge;
      end
      "xlu_directed_all_ctx": begin
        all_ctx = new(name, vif);
        return all_ctx;
      end
      default: return null;
    endcase
  endfunction

endpackage
