// Top-level tests

package sph_tests_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_ref_progs rvv;

  // Main path on context 0 at one SEW and LMUL
  class sph_test_main extends sph_tb_test;
    int sew;
    int lmul;

    function new(string name, virtual sph_tb_if vif, int sew, int lmul);
      super.new(name, vif);
      this.sew  = sew;
      this.lmul = lmul;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_main_path(0, sew, lmul, vlmax(sew, lmul), base);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Every supported arithmetic op and form
  class sph_test_alu_forms extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_forms(int sew, int lmul, longint unsigned base);
      bit [5:0] int_ops[6] = '{F6Add, F6Sub, F6Rsub, F6And, F6Or, F6Xor};
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned out = base + 2 * bytes;
      int vd = 2 * lmul;
      int va = 0;
      int vb = lmul;
      preload_fp(base, sew, vlmax(sew, lmul));
      preload_fp(base + bytes, sew, vlmax(sew, lmul));
      add(0, rvv::vsetvli(5, 10, sew, lmul), vlmax(sew, lmul));
      add(0, rvv::vle(sew, va, 11), base);
      add(0, rvv::vle(sew, vb, 12), base + bytes);

      // Integer ops in every form, results kept in memory
      foreach (int_ops[i]) begin
        if (int_ops[i] != F6Rsub) begin
          add(0, rvv::opv(int_ops[i], Opivv, vd, va, vb));
          add(0, rvv::vse(sew, vd, 13), out);
          out += bytes;
        end
        add(0, rvv::opv(int_ops[i], Opivx, vd, vb, 14), {$urandom(), $urandom()});
        add(0, rvv::vse(sew, vd, 13), out);
        out += bytes;
        add(0, rvv::opv(int_ops[i], Opivi, vd, va, $urandom_range(31, 0)));
        add(0, rvv::vse(sew, vd, 13), out);
        out += bytes;
      end

      // FP ops, scalar NaN-boxed at SEW 32
      for (int form = 0; form < 5; form++) begin
        longint unsigned scalar = random_fp(sew);
        if (sew == 32) scalar[63:32] = 32'hFFFF_FFFF;
        case (form)
          0: add(0, rvv::vfadd_vv(vd, va, vb), 0, 0, 0, $urandom_range(4, 0));
          1: add(0, rvv::vfsub_vv(vd, va, vb), 0, 0, 0, $urandom_range(4, 0));
          2: add(0, rvv::vfadd_vf(vd, vb, 15), 0, 0, scalar, $urandom_range(4, 0));
          3: add(0, rvv::vfsub_vf(vd, vb, 15), 0, 0, scalar, $urandom_range(4, 0));
          default: add(0, rvv::vfrsub_vf(vd, va, 15), 0, 0, scalar, $urandom_range(4, 0));
        endcase
        add(0, rvv::vse(sew, vd, 13), out);
        out += bytes;
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_forms(64, 2, base);
      add_forms(32, 4, base + 64'h4_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vl below VLMAX and off a row boundary, with a vstart write
  class sph_test_partial_vl extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_partial(int sew, int lmul, longint unsigned base);
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned full = vlmax(sew, lmul);
      longint unsigned row_elems = longint'(NumLanes * 64 / sew);
      longint unsigned avl;
      do avl = $urandom_range(int'(full) - 1, 1); while (avl % row_elems == 0);
      sph_tb_log::info($sformatf("SEW %0d LMUL %0d: vl %0d of %0d", sew, lmul, avl, full));
      preload_fp(base, sew, full);
      preload_fp(base + bytes, sew, full);
      preload_fp(base + 2 * bytes, sew, full);

      // Fill the destinations whole, then work on the short body
      add(0, rvv::vsetvli(5, 10, sew, lmul), full);
      add(0, rvv::vle(sew, 8, 11), base);
      add(0, rvv::vle(sew, 16, 11), base + bytes);
      add(0, rvv::vle(sew, 24, 11), base + 2 * bytes);
      add(0, rvv::vsetvli(5, 10, sew, lmul), avl);
      add(0, rvv::vadd_vv(24, 8, 16));
      add(0, rvv::vfadd_vv(16, 8, 24), 0, 0, 0, $urandom_range(4, 0));
      add(0, rvv::csrwi(CsrVstart, $urandom_range(int'(avl) < 31 ? int'(avl) : 31, 1)));
      add(0, rvv::vsub_vx(8, 8, 12), {$urandom(), $urandom()});
      add(0, rvv::vse(sew, 24, 13), base + 3 * bytes);
      add(0, rvv::vse(sew, 16, 13), base + 4 * bytes);
      add(0, rvv::vse(sew, 8, 13), base + 5 * bytes);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      add_partial(64, 4, base);
      add_partial(32, 2, base + 64'h4_0000);
      add_partial(64, 1, base + 64'h8_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Strided loads with positive, negative and zero stride
  class sph_test_strided extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base;
      longint unsigned span = 64'h8000;
      longint unsigned out = base + span;
      longint unsigned bytes = group_bytes(2);
      use_ctx(0, base, base + WinSize);
      preload_bytes(src, span);

      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::vlse(64, 8, 11, 12), src + 8, 24);
      add(0, rvv::vse(64, 8, 13), out);
      add(0, rvv::vlse(64, 16, 11, 12), src + span - 8, -64'sd16);
      add(0, rvv::vse(64, 16, 13), out + bytes);
      add(0, rvv::vlse(64, 24, 11, 12), src + 64'h100, 0);
      add(0, rvv::vse(64, 24, 13), out + 2 * bytes);
      add(0, rvv::vxor_vv(2, 8, 16));
      add(0, rvv::vse(64, 2, 13), out + 3 * bytes);

      // SEW 32 with a stride that is not a multiple of eight
      add(0, rvv::vsetvli(5, 10, 32, 1), vlmax(32, 1) - 3);
      add(0, rvv::vlse(32, 4, 11, 12), src + 4, 12);
      add(0, rvv::vse(32, 4, 13), out + 4 * bytes);
      add(0, rvv::vlse(32, 5, 11, 12), src + span - 4, -64'sd132);
      add(0, rvv::vse(32, 5, 13), out + 5 * bytes);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vmv.x.s back to the core
  class sph_test_mv_x_s extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      preload_bytes(base, group_bytes(8));

      // Negative first elements check the sign extension
      preload_elem(base, 64, 64'h8123_4567_89AB_CDEF);
      preload_elem(base + 64'h100, 32, 64'h0000_0000_F00D_BEEF);

      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vmv_x_s(6, 8));
      add(0, rvv::vadd_vi(9, 8, -3));
      add(0, rvv::vmv_x_s(6, 9));
      add(0, rvv::vsetvli(5, 10, 32, 2), 17);
      add(0, rvv::vle(32, 2, 11), base + 64'h100);
      add(0, rvv::vmv_x_s(6, 2));
      add(0, rvv::vxor_vx(4, 2, 12), 64'h5555_5555_5555_5555);
      add(0, rvv::vmv_x_s(7, 4));

      // vmv.x.s ignores vl, so vl 0 still reads element 0
      add(0, rvv::vsetvli(5, 10, 64, 1), 0);
      add(0, rvv::vmv_x_s(6, 8));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Masked arithmetic with v0 loaded as data
  class sph_test_masked extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bytes8 = group_bytes(8);
      use_ctx(0, base, base + WinSize);
      preload_bytes(base, group_bytes(1));
      preload_fp(base + bytes8, 64, 3 * vlmax(64, 8));

      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), base);

      // SEW 64, LMUL 1
      add(0, rvv::vle(64, 8, 11), base + bytes8);
      add(0, rvv::vle(64, 16, 11), base + 2 * bytes8);
      add(0, rvv::vle(64, 24, 11), base + 3 * bytes8);
      add(0, rvv::vadd_vv(24, 8, 16, 0));
      add(0, rvv::vse(64, 24, 13), base + 4 * bytes8);

      // SEW 32, LMUL 4, every masked form
      add(0, rvv::vsetvli(5, 10, 32, 4), vlmax(32, 4) - 5);
      add(0, rvv::vle(32, 8, 11), base + bytes8);
      add(0, rvv::vle(32, 12, 11), base + 2 * bytes8);
      add(0, rvv::vle(32, 16, 11), base + 3 * bytes8);
      add(0, rvv::vle(32, 20, 11), base + 3 * bytes8);
      add(0, rvv::vadd_vv(16, 8, 12, 0));
      add(0, rvv::vsub_vx(20, 12, 14, 0), {$urandom(), $urandom()});
      add(0, rvv::vrsub_vi(8, 8, 7, 0));
      add(0, rvv::vfadd_vv(12, 16, 12, 0), 0, 0, 0, $urandom_range(4, 0));
      add(0, rvv::vse(32, 16, 13), base + 5 * bytes8);
      add(0, rvv::vse(32, 20, 13), base + 5 * bytes8 + group_bytes(4));

      // SEW 64, LMUL 8
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base + bytes8);
      add(0, rvv::vle(64, 16, 11), base + 2 * bytes8);
      add(0, rvv::vfsub_vv(16, 8, 16, 0), 0, 0, 0, $urandom_range(4, 0));
      add(0, rvv::vse(64, 16, 13), base + 6 * bytes8);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Vector CSR reads and vstart writes
  class sph_test_vector_csr extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      preload_bytes(base, group_bytes(2));

      add(0, rvv::csrr(6, CsrVtype));
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::vsetvli(5, 10, 64, 2), 37);
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::csrr(6, CsrVtype));
      add(0, rvv::csrr(6, CsrVlenb));
      add(0, rvv::csrr(6, CsrVstart));

      // vstart applies to the next vector instruction
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::csrrw(6, CsrVstart, 7), 5);
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::vadd_vv(8, 8, 8));
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::vse(64, 8, 13), base + 64'h1_0000);

      // The other vset forms and the AVL rules
      add(0, rvv::vsetvl(5, 10, 11), 1000, rvv::vtype_bits(32, 4));
      add(0, rvv::csrr(6, CsrVtype));
      add(0, rvv::vsetivli(5, 13, 64, 1));
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::vsetvli(5, 0, 64, 4));
      add(0, rvv::vsetvli(0, 0, 32, 2));
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::vsetvli(5, 10, 16, 1), 8);
      add(0, rvv::csrr(6, CsrVtype));
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::vsetvli(5, 10, 64, -2), 8);
      add(0, rvv::csrr(6, CsrVtype));
      add(0, rvv::vsetvli(5, 10, 64, 1), 3);
      add(0, rvv::csrr(6, CsrVtype));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Illegal instructions trap and the context goes on
  class sph_test_illegal_trap extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      cores[0].max_shadow = 3;
      preload_fp(base, 64, 2 * vlmax(64, 2));

      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vle(64, 16, 11), base + group_bytes(1));

      // Widening and fixed point are not in the subset
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::vadd_vv(24, 8, 16));
      add(0, rvv::vsaddu_vv(25, 8, 16));
      add(0, rvv::csrr(6, CsrVxrm));
      add(0, rvv::csrr(6, CsrVxsat));

      // A write to a read-only CSR
      add(0, rvv::csrrw(6, CsrVl, 7), 3);
      add(0, rvv::vadd_vx(25, 24, 12), 17);

      // Misaligned group and masked op over v0
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::vadd_vv(3, 8, 16));
      add(0, rvv::vsub_vv(0, 8, 16, 0));
      add(0, rvv::vsub_vv(26, 8, 16));

      // EEW 8 data and an unsupported SEW
      add(0, rvv::vle(8, 4, 11), base);
      add(0, rvv::vsetvli(5, 10, 8, 1), 16);
      add(0, rvv::vadd_vv(4, 8, 16));
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vor_vv(4, 8, 16));

      add(0, rvv::vse(64, 24, 13), base + 64'h1_0000);
      add(0, rvv::vse(64, 4, 13), base + 64'h1_1000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Access faults on the window, resumed from vstart after widening it
  class sph_test_window_fault extends sph_tb_test;
    longint unsigned bounds[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bytes = group_bytes(2);
      longint unsigned elems = vlmax(64, 2);
      longint unsigned first = base + 64'h1_0000;
      longint unsigned second = base + 64'h2_0000;
      longint unsigned load_at = first - 8 * $urandom_range(int'(elems) - 1, 1);
      longint unsigned store_at = second - 8 * $urandom_range(int'(elems) - 1, 1);

      // The load crosses the first bound, the store the second
      use_ctx(0, base, first);
      bounds = '{second, base + WinSize};
      preload_fp(base, 64, elems);
      preload_fp(load_at, 64, elems);

      add(0, rvv::vsetvli(5, 10, 64, 2), elems);
      add(0, rvv::vle(64, 16, 11), base);
      add(0, rvv::vle(64, 8, 11), load_at);
      add(0, rvv::vfadd_vv(24, 8, 16), 0, 0, 0, $urandom_range(4, 0));
      add(0, rvv::vse(64, 24, 11), store_at);
      add(0, rvv::vse(64, 8, 11), second + bytes);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if ((res.cause == CauseLoadAccess || res.cause == CauseStoreAccess) && bounds.size() > 0) begin
        longint unsigned bound = bounds.pop_front();
        sph_tb_log::info($sformatf(
                         "context %0d: #%0d faulted at element %0d, bound now 0x%0h",
                         ctx,
                         index,
                         res.vstart,
                         bound
                         ));
        set_window(ctx, win_base[ctx], bound);
        resume = index;
      end else begin
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      end
    endtask

    virtual task final_checks();
      if (cores[0].traps != 2)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 2", cores[0].traps));
    endtask
  endclass

  // Every context runs the main path at once
  class sph_test_all_ctx extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      int sews [4] = '{64, 32, 64, 32};
      int lmuls[4] = '{8, 8, 1, 4};
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        use_ctx(c, base, base + WinSize);
        add_main_path(c, sews[c%4], lmuls[c%4], vlmax(sews[c%4], lmuls[c%4]), base);
        add_main_path(c, sews[(c+1)%4], lmuls[(c+1)%4], vlmax(sews[(c+1)%4], lmuls[(c+1)%4]) - 1,
                      base + 64'h4_0000);
        add_dump(c, base + WinSize - dump_bytes());
      end
    endfunction
  endclass

  // Store error after commit is reported late
  class sph_test_store_slverr extends sph_tb_test;
    longint unsigned err_lo;
    longint unsigned err_hi;
    longint unsigned store_lo;
    longint unsigned store_hi;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bytes = group_bytes(2);
      use_ctx(0, base, base + WinSize);
      ctx_ctrl[0] = 32'h3;
      store_lo = base + 2 * bytes;
      store_hi = store_lo + bytes;
      err_lo = store_lo + LineBytes * $urandom_range(int'(bytes / LineBytes) - 1, 0);
      err_hi = err_lo + LineBytes;
      mem.add_error(err_lo, err_hi, AxiRespSlverr, 1);

      preload_fp(base, 64, 2 * vlmax(64, 2));
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vle(64, 16, 11), base + bytes);
      add(0, rvv::vadd_vv(24, 8, 16));
      add(0, rvv::vse(64, 24, 13), store_lo, 0, 0, 0, ErrAny);
    endfunction

    virtual task body();
      bit [31:0] addr_lo;
      bit [31:0] addr_hi;
      longint unsigned err_addr;
      int waited = 0;
      start_cores();
      wait_cores();

      // Wait for the error output
      while (vif.vpu_core_error[0] !== 1'b1) begin
        @(posedge vif.clk);
        waited++;
        if (waited > 5000) sph_tb_log::fail("vpu_core_error_o never rose after the SLVERR");
      end
      sph_tb_log::info("store error raised");
      if (vif.vpu_irq !== 1'b1) sph_tb_log::fail("vpu_irq_o low with the interrupt enabled");
      apb.check(12'h008, 32'h1, 32'h1);
      apb.check(ctx_reg(0, 12'h40), 32'h1, 32'h1);
      apb.read(ctx_reg(0, 12'h44), addr_lo);
      apb.read(ctx_reg(0, 12'h48), addr_hi);
      err_addr = {addr_hi[15:0], addr_lo};
      if (err_addr < store_lo || err_addr >= store_hi)
        sph_tb_log::fail($sformatf("ERR_ADDR 0x%0h outside the store at 0x%0h", err_addr, store_lo
                         ));

      // The next response carries the flag, the one after does not
      add(0, rvv::csrr(6, CsrVl), 0, 0, 0, 0, ErrSet);
      add(0, rvv::csrr(6, CsrVl), 0, 0, 0, 0, ErrClear);
      wait_cores();
      if (vif.vpu_core_error[0] !== 1'b1) sph_tb_log::fail("error status cleared by a response");

      // Clear the status
      apb.write(ctx_reg(0, 12'h40), 32'h1);
      wait_cycles(2);
      if (vif.vpu_core_error[0] !== 1'b0) sph_tb_log::fail("vpu_core_error_o high after clear");
      if (vif.vpu_irq !== 1'b0) sph_tb_log::fail("vpu_irq_o high after clear");
      apb.check(ctx_reg(0, 12'h40), 32'h0, 32'h1);
      add(0, rvv::csrr(6, CsrVl), 0, 0, 0, 0, ErrClear);
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      wait_cores();
    endtask
  endclass

  // Random streams from the reference program generator on every context
  class sph_test_random_stream extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      int count = 200;
      void'($value$plusargs("insns=%d", count));
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        core_issue_t prog[$];
        longint unsigned addrs[$];
        byte unsigned values[$];
        use_ctx(c, base, base + WinSize);
        cores[c].max_shadow = 2;
        progs.random_program(c, base, base + WinSize, count, prog, addrs, values);
        foreach (addrs[i]) preload8(addrs[i], values[i]);
        foreach (prog[i])
        add(c, prog[i].insn, prog[i].rs1, prog[i].rs2, prog[i].fscalar, prog[i].frm);
        sph_tb_log::info($sformatf(
                         "context %0d: %0d random instructions, %0d bytes preloaded",
                         c,
                         prog.size(),
                         addrs.size()
                         ));
      end
    endfunction
  endclass

  // Read bus errors in the middle of a load, resumed from vstart
  class sph_test_load_bus_error extends sph_tb_test;
    longint unsigned error_lines[$];
    bit resume_at_trap[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Element whose bytes first fall in a line, walking up from element 0
    static function longint unsigned first_elem_on_line(
        longint unsigned start, longint signed stride, longint unsigned count,
        longint unsigned line);
      for (longint unsigned i = 0; i < count; i++) begin
        longint unsigned addr = start + i * stride;
        if (addr >= line && addr < line + LineBytes) return i;
      end
      return count;
    endfunction

    static function longint unsigned line_of(longint unsigned addr);
      return addr & ~64'(LineBytes - 1);
    endfunction

    // Trap on SLVERR, store what is left untouched, set vstart and trap again on DECERR
    function void add_case(int lmul, longint unsigned start, longint signed stride, bit strided,
                           longint unsigned old, longint unsigned out);
      longint unsigned count = vlmax(64, lmul);
      longint unsigned middle = count / 2 - $urandom_range(3, 0);
      longint unsigned later = middle + count / 4 + $urandom_range(3, 0);
      longint unsigned slverr_line = line_of(start + middle * stride);
      longint unsigned decerr_line = line_of(start + later * stride);
      longint unsigned slverr_elem = first_elem_on_line(start, stride, count, slverr_line);
      bit [31:0] load = strided ? rvv::vlse(64, 16, 11, 12) : rvv::vle(64, 16, 11);

      sph_tb_log::info($sformatf(
                       "%s LMUL %0d: SLVERR line 0x%0h (element %0d), DECERR line 0x%0h",
                       strided ? "vlse64" : "vle64",
                       lmul,
                       slverr_line,
                       slverr_elem,
                       decerr_line
                       ));
      add_read_error(slverr_line, AxiRespSlverr);
      add_read_error(decerr_line, AxiRespDecerr);
      error_lines.push_back(slverr_line);
      resume_at_trap.push_back(0);
      error_lines.push_back(decerr_line);
      resume_at_trap.push_back(1);

      // Fill the destination with known old values
      add(0, rvv::vsetvli(5, 10, 64, lmul), count);
      add(0, rvv::vle(64, 16, 11), old);

      // Trap on the SLVERR line, then store the untouched part from vstart
      add(0, load, start, stride);
      add(0, rvv::vse(64, 16, 13), out);
      add(0, rvv::vse(64, 16, 13), out + group_bytes(lmul));

      // Resume from the first trap's vstart and trap on the DECERR line
      add(0, rvv::csrw(CsrVstart, 14), slverr_elem);
      add(0, load, start, stride);
      add(0, rvv::vse(64, 16, 13), out + 2 * group_bytes(lmul));
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned unit_start = base + 8 * $urandom_range(7, 0);
      longint unsigned strided_start = base + 64'h1_8000 - 8;
      use_ctx(0, base, base + WinSize);
      preload_fp(base, 64, 2 * vlmax(64, 8) + 8);
      preload_fp(base + 64'h1_0000, 64, 64'h1_0000 / 8);

      add_case(8, unit_start, 8, 0, base + group_bytes(8) + 64'h40, base + 64'h4_0000);
      add_case(4, strided_start, -64'sd24, 1, base + 64'h1_8000, base + 64'h6_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    // Remove the error line and resume either here or at the next instruction
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      longint unsigned line;
      bit here;
      if (res.cause != CauseLoadAccess || error_lines.size() == 0)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      line = error_lines.pop_front();
      here = resume_at_trap.pop_front();
      sph_tb_log::info($sformatf(
                       "context %0d: #%0d took a bus error at element %0d, line 0x%0h cleared",
                       ctx,
                       index,
                       res.vstart,
                       line
                       ));
      remove_read_error(line);
      resume = here ? index : index + 1;
    endtask

    virtual task final_checks();
      if (cores[0].traps != 4)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 4", cores[0].traps));
    endtask
  endclass

  // vmv.x.s reads element 0 even with vl 0
  class sph_test_mv_x_s_vl0 extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      preload_bytes(base, 64'h1000);
      preload_elem(base, 64, 64'h8123_4567_89AB_CDEF);
      preload_elem(base + 64'h200, 32, 64'h0000_0000_F00D_BEEF);

      // Load at a nonzero vl, then read with vl 0 at SEW 64
      add(0, rvv::vsetvli(5, 10, 64, 4), 3);
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::vsetvli(5, 10, 64, 4), 0);
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::vmv_x_s(6, 8));
      add(0, rvv::vadd_vv(8, 8, 8));
      add(0, rvv::vmv_x_s(6, 8));
      add(0, rvv::vsetivli(5, 0, 64, 1));
      add(0, rvv::vmv_x_s(7, 8));

      // The same at SEW 32, sign-extended
      add(0, rvv::vsetvli(5, 10, 32, 2), 5);
      add(0, rvv::vle(32, 2, 11), base + 64'h200);
      add(0, rvv::vsetvli(5, 10, 32, 2), 0);
      add(0, rvv::vmv_x_s(6, 2));
      add(0, rvv::vsetvli(5, 10, 32, 1), 0);
      add(0, rvv::vmv_x_s(6, 8));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Reset with or without traffic, then access every port in the first cycle
  class sph_test_reset extends sph_tb_test;
    bit traffic;
    bit quiet_ports;

    function new(string name, virtual sph_tb_if vif, bit traffic);
      super.new(name, vif);
      this.traffic = traffic;
    endfunction

    virtual function void build();
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        use_ctx(c, base, base + WinSize);
        if (traffic) begin
          for (int pass = 0; pass < 3; pass++)
          add_main_path(c, 64, 8, vlmax(64, 8), base + pass * 64'h1_0000);
          add_dump(c, base + WinSize - dump_bytes());
        end else if (c == 0) begin
          add_main_path(c, 64, 1, vlmax(64, 1), base);
        end
      end
    endfunction

    function bit reads_open();
      foreach (ports[p]) if (ports[p].rd_wait.size() > 0 || ports[p].rd_cur != null) return 1;
      return 0;
    endfunction

    function bit writes_open();
      foreach (ports[p])
      if (ports[p].aw_q.size() > 0 || ports[p].b_wait.size() > 0 || ports[p].b_cur != null)
        return 1;
      return 0;
    endfunction

    // Wait until reads, writes and issue offers are open at once
    task wait_traffic();
      int waited = 0;
      while (!(reads_open() && writes_open() && vif.core_vpu_issue_valid != '0)) begin
        @(posedge vif.clk);
        waited++;
        if (waited > 30000)
          sph_tb_log::fail($sformatf(
                           "reads, writes and offers never open at once: %s", outstanding()));
      end
      sph_tb_log::info($sformatf("traffic open: %s", outstanding()));
    endtask

    // Memory and completion channels stay idle while every context is disabled
    task watch_quiet();
      while (quiet_ports) begin
        @(negedge vif.clk);
        if (!quiet_ports) break;
        if (vif.vpu_mem_ar_valid !== '0 || vif.vpu_mem_aw_valid !== '0 ||
            vif.vpu_mem_w_valid !== '0)
          sph_tb_log::fail("memory request after reset with every context disabled");
        if (vif.vpu_core_cmpl_valid !== '0 || vif.vpu_core_vl_valid !== '0)
          sph_tb_log::fail("core response after reset with every context disabled");
      end
    endtask

    // Post-reset program, checked against a fresh reference
    function void build_after_reset();
      fresh_model();
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        add(c, rvv::csrr(6, CsrVtype));
        add(c, rvv::csrr(6, CsrVl));
        add(c, rvv::csrr(6, CsrVstart));
        add_main_path(c, c % 2 ? 32 : 64, 2, vlmax(c % 2 ? 32 : 64, 2) - 1, base + 64'h8_0000);
        add_dump(c, base + WinSize - dump_bytes());
      end
    endfunction

    virtual task body();
      apb_req_t req;
      bit [31:0] data;
      bit [31:0] stale_base = 32'h0ABC_0000 | 32'($urandom_range(16'hFFFF, 1)) << 6;

      // Run until busy or until idle
      start_cores();
      if (traffic) begin
        wait_traffic();
      end else begin
        wait_cores();
        wait_quiet();
      end

      // Start a window write and reset in its access phase
      @(posedge vif.clk);
      #1;
      req = '0;
      req.psel = 1;
      req.pwrite = 1;
      req.paddr = ctx_reg(0, 12'h08);
      req.pwdata = stale_base;
      req.pstrb = 4'hF;
      vif.apb_vpu_req = req;
      @(posedge vif.clk);
      #1;
      req.penable = 1;
      vif.apb_vpu_req = req;
      #1;
      reset_block($urandom_range(12, 3));

      // First cycle: issue offers on disabled contexts, AXI ready, an APB read
      build_after_reset();
      foreach (cores[c]) begin
        cores[c].expect_disabled = 1;
        cores[c].offer_now();
      end
      foreach (ports[p]) ports[p].ready_all();
      quiet_ports = 1;
      fork
        watch_quiet();
      join_none
      sph_tb_log::info("first cycle after reset: offers on every context, APB read");
      apb.read(ctx_reg(0, 12'h08), data, 0, 1);
      if (data !== 32'h0)
        sph_tb_log::fail($sformatf("WIN_BASE_LO of context 0 is 0x%08h after reset", data));

      // Reset values that traffic changes
      apb.check(12'h008, 32'h0);
      for (int c = 0; c < NumCtx; c++) begin
        apb.check(ctx_reg(c, 12'h00), 32'h0);
        apb.check(ctx_reg(c, 12'h30), 32'h0);
        apb.check(ctx_reg(c, 12'h34), 32'h0);
        apb.check(ctx_reg(c, 12'h40), 32'h0);
        apb.check(ctx_reg(c, 12'h44), 32'h0);
      end
      if (cores[0].accepted != 0) sph_tb_log::fail("an offer was accepted on a disabled context");

      // Configure again and run to completion
      quiet_ports = 0;
      configure_contexts();
      wait_cores();
    endtask
  endclass

  // A disabled context keeps ready low while another one runs
  class sph_test_disabled_ctx extends sph_tb_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base0 = ctx_base(0);
      longint unsigned base1 = ctx_base(1);
      use_ctx(0, base0, base0 + WinSize);
      use_ctx(1, base1, base1 + WinSize);
      ctx_ctrl[1] = 32'h2;
      cores[1].expect_disabled = 1;
      cores[1].gap_pct = 0;
      add_main_path(0, 64, 8, vlmax(64, 8), base0);
      add_main_path(0, 32, 4, vlmax(32, 4) - 7, base0 + 64'h4_0000);
      add_dump(0, base0 + WinSize - dump_bytes());
      add_main_path(1, 64, 1, vlmax(64, 1), base1);
      add_dump(1, base1 + WinSize - dump_bytes());
    endfunction

    virtual task body();
      start_cores();
      while (!cores[0].done()) @(posedge vif.clk);
      sph_tb_log::info("context 0 has completed, context 1 still waits");
      if (cores[1].accepted != 0)
        sph_tb_log::fail($sformatf(
                         "%0d instructions accepted on disabled context 1", cores[1].accepted));
      apb.check(ctx_reg(1, 12'h30), 32'h0);
      apb.check(ctx_reg(1, 12'h38), 32'h0);

      // Enable it; the offer held since the start is taken now
      cores[1].expect_disabled = 0;
      apb.write(ctx_reg(1, 12'h00), 32'h1);
      wait_cores();
    endtask
  endclass

  // One register of the context block
  typedef struct {
    bit [11:0] offset;
    string name;
    bit rw;
    bit [31:0] mask;
    bit [31:0] reset;
  } sph_test_reg_t;

  // Register map through APB alone
  class sph_test_regmap extends sph_tb_test;
    sph_test_reg_t regs[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void reg_add(bit [11:0] offset, string name, bit rw, bit [31:0] mask,
                          bit [31:0] reset);
      sph_test_reg_t r;
      r.offset = offset;
      r.name = name;
      r.rw = rw;
      r.mask = mask;
      r.reset = reset;
      regs.push_back(r);
    endfunction

    virtual function void build();
      reg_add(12'h00, "CTRL", 1, 32'h0000_0003, 32'h0);
      reg_add(12'h04, "ARB", 1, 32'h0000_FF0F, 32'h0000_2001);
      reg_add(12'h08, "WIN_BASE_LO", 1, 32'hFFFF_FFFF, 32'h0);
      reg_add(12'h0C, "WIN_BASE_HI", 1, 32'h0000_FFFF, 32'h0);
      reg_add(12'h10, "WIN_BOUND_LO", 1, 32'hFFFF_FFFF, 32'h0);
      reg_add(12'h14, "WIN_BOUND_HI", 1, 32'h0000_FFFF, 32'h0);
      reg_add(12'h18, "PREG", 1, 32'h0000_003F, Small ? 32'd32 : 32'd16);
      reg_add(12'h1C, "RS", 1, 32'h0000_1F1F, Small ? 32'h0000_0C02 : 32'h0000_0802);
      reg_add(12'h20, "RDTRK", 1, 32'h0000_FFFF, Small ? 32'h0000_3008 : 32'h0000_6008);
      reg_add(12'h24, "WRTRK", 1, 32'h0000_7F7F, Small ? 32'h0000_1804 : 32'h0000_3004);
      reg_add(12'h28, "SDB", 1, 32'h0000_1F1F, Small ? 32'h0000_0503 : 32'h0000_1D03);
      reg_add(12'h30, "ELEMOPS_LO", 0, 32'h0, 32'h0);
      reg_add(12'h34, "ELEMOPS_HI", 0, 32'h0, 32'h0);
      reg_add(12'h38, "DSTALL", 0, 32'h0, 32'h0);
      reg_add(12'h3C, "MSTALL", 0, 32'h0, 32'h0);
      reg_add(12'h40, "ERR_STATUS", 0, 32'h0, 32'h0);
      reg_add(12'h44, "ERR_ADDR_LO", 0, 32'h0, 32'h0);
      reg_add(12'h48, "ERR_ADDR_HI", 0, 32'h0, 32'h0);
      reg_add(12'h4C, "STATUS", 0, 32'h0, 32'h0);
    endfunction

    // A weight of 0 reads as 1
    static function bit [31:0] read_value(sph_test_reg_t r, bit [31:0] stored);
      bit [31:0] value = stored & r.mask;
      if (r.name == "ARB" && value[3:0] == 0) value[3:0] = 4'd1;
      return value;
    endfunction

    static function bit [31:0] strobe_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    task check_reg(int ctx, sph_test_reg_t r, bit [31:0] expected);
      bit [31:0] data;
      apb.read(ctx_reg(ctx, r.offset), data);
      if (data !== expected)
        sph_tb_log::fail(
            $sformatf("context %0d %s reads 0x%08h, expected 0x%08h", ctx, r.name, data, expected));
    endtask

    // Reset values of the build in use
    task check_resets();
      apb.check(12'h000, 32'h5350_4856);
      apb.check(12'h004, {16'(Vlen), 4'(NumPorts), 4'(LanesPerLg), 4'(NumLg), 4'(NumCtx)});
      apb.check(12'h008, 32'h0);
      for (int c = 0; c < NumCtx; c++) foreach (regs[i]) check_reg(c, regs[i], regs[i].reset);
      sph_tb_log::info("every reset value matches");
    endtask

    // Read-only registers ignore writes without an error
    task check_read_only();
      bit [11:0] globals [3] = '{12'h000, 12'h004, 12'h008};
      bit [31:0] previous[3];
      foreach (globals[i]) apb.read(globals[i], previous[i]);
      foreach (globals[i]) apb.write(globals[i], $urandom());
      foreach (globals[i]) apb.check(globals[i], previous[i]);
      for (int c = 0; c < NumCtx; c++) begin
        foreach (regs[i]) begin
          if (regs[i].rw) continue;
          apb.write(ctx_reg(c, regs[i].offset), 32'hFFFF_FFFF);
          check_reg(c, regs[i], 32'h0);
        end
      end
      sph_tb_log::info("read-only registers and ERR_STATUS ignore writes");
    endtask

    // Every RW field, whole words and byte strobes
    task check_read_write(int ctx, sph_test_reg_t r);
      bit [31:0] stored = r.reset;
      bit [11:0] addr = ctx_reg(ctx, r.offset);
      apb.write(addr, 32'hFFFF_FFFF);
      stored = 32'hFFFF_FFFF;
      check_reg(ctx, r, read_value(r, stored));
      apb.write(addr, 32'h0);
      stored = 32'h0;
      check_reg(ctx, r, read_value(r, stored));
      for (int n = 0; n < 8; n++) begin
        bit [31:0] data = $urandom();
        bit [ 3:0] strb = 4'($urandom_range(15, 1));
        apb.write(addr, data, 0, strb);
        stored = (stored & ~strobe_mask(strb)) | (data & strobe_mask(strb));
        check_reg(ctx, r, read_value(r, stored));
      end

      // paddr[1:0] are ignored
      apb.check(addr | 12'h3, read_value(r, stored));
      apb.write(addr, r.reset);
      check_reg(ctx, r, read_value(r, r.reset));
    endtask

    // Unmapped addresses read 0, ignore writes and set pslverr
    task check_unmapped();
      bit [11:0] holes[$] = '{12'h00C, 12'h0FC, 12'h100 + 12'h080 * NumCtx, 12'hFFC};
      bit [31:0] data;
      for (int c = 0; c < NumCtx; c++) begin
        holes.push_back(ctx_reg(c, 12'h2C));
        holes.push_back(ctx_reg(c, 12'h50));
        holes.push_back(ctx_reg(c, 12'h7C));
      end
      foreach (holes[i]) begin
        apb.write(holes[i], 32'hFFFF_FFFF, 1);
        apb.read(holes[i], data, 1);
        if (data !== 32'h0)
          sph_tb_log::fail($sformatf("unmapped 0x%03h reads 0x%08h", holes[i], data));
      end
      check_resets();
      sph_tb_log::info($sformatf("%0d unmapped addresses answer pslverr", holes.size()));
    endtask

    // Refused writes leave the whole register unchanged
    task write_refused(int ctx, bit [11:0] offset, bit [31:0] data, bit [31:0] keep);
      apb.write(ctx_reg(ctx, offset), data, 1);
      apb.check(ctx_reg(ctx, offset), keep);
    endtask

    task check_minimums();
      bit [11:0] offsets[4] = '{12'h1C, 12'h20, 12'h24, 12'h28};
      int totals[4] = '{RsEntries, NumRdTrk, NumWrTrk, NumSdbSlots};
      bit [31:0] resets[4];
      foreach (offsets[i]) resets[i] = regs[offsets[i]/4].reset;

      // Floors on an enabled context
      apb.write(ctx_reg(0, 12'h00), 32'h1);
      apb.check(ctx_reg(0, 12'h00), 32'h1);
      write_refused(0, 12'h20, {resets[1][31:8], 8'd7}, resets[1]);
      write_refused(0, 12'h28, {16'h0, 8'h1F, 8'd2}, resets[3]);
      sph_tb_log::info("minimums below the floors are refused on an enabled context");

      // Sums of enabled contexts' minimums, one over and exactly full
      apb.write(ctx_reg(1, 12'h00), 32'h1);
      foreach (offsets[i]) begin
        int other = resets[i][7:0];
        bit [31:0] over = resets[i];
        bit [31:0] full = resets[i];
        over[7:0]  = 8'(totals[i] - other + 1);
        over[12:8] = 5'h1;
        full[7:0]  = 8'(totals[i] - other);
        write_refused(0, offsets[i], over, resets[i]);
        apb.write(ctx_reg(0, offsets[i]), full);
        apb.check(ctx_reg(0, offsets[i]), full);
        apb.write(ctx_reg(0, offsets[i]), resets[i]);
      end
      sph_tb_log::info("minimums that overflow a resource are refused");

      // Enables refused by the context's own minimums
      apb.write(ctx_reg(1, 12'h00), 32'h0);
      apb.write(ctx_reg(1, 12'h20), {resets[1][31:8], 8'd7});
      write_refused(1, 12'h00, 32'h1, 32'h0);
      apb.write(ctx_reg(1, 12'h20), resets[1]);
      apb.write(ctx_reg(1, 12'h28), {resets[3][31:8], 8'd2});
      write_refused(1, 12'h00, 32'h3, 32'h0);
      apb.write(ctx_reg(1, 12'h28), resets[3]);

      // An enable that would overflow the read trackers
      apb.write(ctx_reg(0, 12'h20), {resets[1][31:8], 8'(NumRdTrk - 8)});
      apb.write(ctx_reg(1, 12'h20), {resets[1][31:8], 8'd9});
      write_refused(1, 12'h00, 32'h1, 32'h0);
      apb.write(ctx_reg(1, 12'h20), resets[1]);
      apb.write(ctx_reg(1, 12'h00), 32'h1);
      apb.check(ctx_reg(1, 12'h00), 32'h1);
      sph_tb_log::info("enables below the floors or past a resource are refused");

      // Restore
      apb.write(ctx_reg(0, 12'h20), resets[1]);
      apb.write(ctx_reg(1, 12'h00), 32'h0);
      apb.write(ctx_reg(0, 12'h00), 32'h0);
    endtask

    virtual task body();
      check_resets();
      check_read_only();
      for (int c = 0; c < NumCtx; c++) begin
        foreach (regs[i]) if (regs[i].rw) check_read_write(c, regs[i]);
        sph_tb_log::info($sformatf("context %0d: every RW field reads back", c));
      end
      check_unmapped();
      check_minimums();
      check_resets();
    endtask
  endclass

  // Memory holds and a lock on the APB host for trap handlers
  class sph_test_holds extends sph_tb_test;
    semaphore apb_lock;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      apb_lock = new(1);
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    function int held(longint unsigned line, bit write);
      return ports[port_of(line)].held_count(line, write);
    endfunction

    // Trap handlers of several contexts may move windows at once
    task move_window(int ctx, longint unsigned base, longint unsigned bound);
      apb_lock.get(1);
      set_window(ctx, base, bound);
      apb_lock.put(1);
    endtask

    // The shadow instructions must have been taken before the trap for the resume to line up
    function void check_no_offer(int ctx, int index);
      if (cores[ctx].valid)
        sph_tb_log::fail(
            $sformatf(
            "context %0d: #%0d still offered when #%0d trapped", ctx, cores[ctx].next, index));
    endfunction

    task wait_held(longint unsigned line, bit write, int limit, output bit seen);
      int waited = 0;
      while (held(
          line, write
      ) == 0 && waited < limit) begin
        @(posedge vif.clk);
        waited++;
      end
      seen = held(line, write) > 0;
    endtask
  endclass

  // A read dropped by one flush answers only after a second flush
  class sph_test_stale_read extends sph_test_holds;
    longint unsigned line_a;
    longint unsigned line_b;
    int first_trap = -1;
    bit early_held = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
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

      // The held load of B keeps the illegal instruction from committing
      add(0, rvv::vsetvli(5, 10, 64, 1), 8);
      add(0, rvv::vle(64, 3, 11), line_b);
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::vle(64, 2, 11), line_a);

      // Write A, flush again, then read A
      add(0, rvv::vse(64, 3, 12), line_a);
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::vle(64, 4, 11), line_a);
      add(0, rvv::vse(64, 4, 13), base + 64'h3000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task body();
      bit seen;
      ports[port_of(line_b)].hold_line(line_b, 0);
      ports[port_of(line_a)].hold_line(line_a, 0);
      start_cores();

      // Release B once the early read of A is held
      fork
        begin
          wait_held(line_a, 0, 3000, seen);
          if (seen) begin
            sph_tb_log::info("early read of line A held");
          end else begin
            sph_tb_log::info("no early read of line A within 3000 cycles, hold dropped");
            ports[port_of(line_a)].cancel_hold(line_a, 0);
          end
          ports[port_of(line_b)].release_line(line_b, 0);
          sph_tb_log::info("read of line B released");
        end
      join_none
      wait_cores();
    endtask

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause != CauseIllegal)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));

      // Skip the flushed load after the first trap, unless it is still offered
      if (first_trap < 0) begin
        first_trap = index;
        early_held = held(line_a, 0) > 0;
        sph_tb_log::info($sformatf("first flush at #%0d, %0d read of A held", index, held(line_a, 0)
                         ));
        resume = cores[ctx].valid ? index + 1 : index + 2;
        return;
      end

      sph_tb_log::info($sformatf("second flush at #%0d, held read of A released", index));
      ports[port_of(line_a)].release_line(line_a, 0);
      resume = index + 1;
    endtask

    virtual task final_checks();
      if (cores[0].traps != 2)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 2", cores[0].traps));
      if (!early_held)
        sph_tb_log::info("line A was not read before the first flush, no dropped read exercised");
    endtask
  endclass

  // A committed store still waiting for B survives a flush
  class sph_test_flush_store extends sph_test_holds;
    longint unsigned line_a;
    longint unsigned line_c;
    longint unsigned line_out;
    int hold_cycles = 3000;
    int trap_index = 4;
    int fence_index = 7;
    int held_at_flush = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      line_a   = base + 64'h1000;
      line_c   = base + 64'h4000;
      line_out = base + 64'h3000;
      use_ctx(0, base, base + WinSize);
      cores[0].min_shadow = 1;
      cores[0].max_shadow = 1;
      preload_fp(line_a, 64, 8);
      preload_fp(line_c, 64, 8);
      preload_fp(base + 64'h2000, 64, 8);

      // The held load of C keeps the illegal instruction from committing until A is on AXI
      add(0, rvv::vsetvli(5, 10, 64, 1), 8);
      add(0, rvv::vle(64, 3, 11), base + 64'h2000);
      add(0, rvv::vse(64, 3, 12), line_a);
      add(0, rvv::vle(64, 5, 11), line_c);
      add(0, rvv::vwaddu_vv(24, 8, 16));
      add(0, rvv::vle(64, 4, 11), line_a);
      add(0, rvv::vse(64, 4, 13), line_out);
      add(0, rvv::fence());
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task body();
      bit seen;
      ports[port_of(line_a)].hold_line(line_a, 1);
      ports[port_of(line_c)].hold_line(line_c, 0);
      start_cores();

      // Hold B of the store to A for a long time
      fork
        begin
          wait_held(line_a, 1, 20000, seen);
          if (!seen) sph_tb_log::fail("the store to line A never reached AXI");
          ports[port_of(line_c)].release_line(line_c, 0);
          sph_tb_log::info($sformatf("write of line A held for %0d cycles", hold_cycles));
          wait_cycles(hold_cycles);
          ports[port_of(line_a)].release_line(line_a, 1);
          sph_tb_log::info("write of line A released");
        end
      join_none
      wait_cores();
    endtask

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause != CauseIllegal || index != trap_index)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      held_at_flush = held(line_a, 1);
      sph_tb_log::info($sformatf("flush at #%0d, %0d write of A waiting for B", index, held_at_flush
                       ));
      resume = index + 1;
    endtask

    virtual task final_checks();
      sph_tb_axi_port  port_a = ports[port_of(line_a)];
      sph_tb_axi_port  port_out = ports[port_of(line_out)];
      longint unsigned trap_at = cores[0].resp_cycle[trap_index];
      longint unsigned fence_at = cores[0].resp_cycle[fence_index];
      if (cores[0].traps != 1)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 1", cores[0].traps));
      if (!port_a.b_cycle.exists(line_a) || !port_out.b_cycle.exists(line_out))
        sph_tb_log::fail("no B response for the store to A or to the output line");
      sph_tb_log::info($sformatf(
                       "trap at %0d, B of A at %0d, B of output at %0d, fence at %0d",
                       trap_at,
                       port_a.b_cycle[line_a],
                       port_out.b_cycle[line_out],
                       fence_at
                       ));
      if (held_at_flush == 0)
        sph_tb_log::fail("the store to A was not waiting for B at the flush, case not exercised");
      if (fence_at <= port_a.b_cycle[line_a] || fence_at <= port_out.b_cycle[line_out])
        sph_tb_log::fail("FENCE completed before an older store had its B");
    endtask
  endclass

  // A load faulting at element 100 with a younger vsetvli already decoded
  class sph_test_fault_younger_vset extends sph_test_holds;
    int fault_elem   = 100;
    int trap_index   = 5;
    int resume_index = 8;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned load_at = base + 64'h1_0000;
      longint unsigned out = base + 64'h2_0000;
      longint unsigned bytes1 = group_bytes(1);
      use_ctx(0, base, load_at + 8 * fault_elem);
      cores[0].gap_pct = 0;
      cores[0].min_shadow = 2;
      cores[0].max_shadow = 2;
      preload_fp(base, 32, 2 * vlmax(32, 1));
      preload_fp(load_at, 64, vlmax(64, 8));

      add(0, rvv::vsetvli(5, 10, 32, 1), vlmax(32, 1));
      add(0, rvv::vle(32, 2, 11), base);
      add(0, rvv::vle(32, 3, 11), base + bytes1);
      add(0, rvv::vadd_vv(1, 2, 3));
      add(0, rvv::vsetvli(5, 10, 64, 8), 512);
      add(0, rvv::vle(64, 8, 11), load_at);
      add(0, rvv::vsetvli(5, 10, 32, 1), vlmax(32, 1));
      add(0, rvv::vadd_vv(1, 2, 3));

      // Reached only through the trap handler
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::csrr(6, CsrVtype));
      add(0, rvv::csrr(6, CsrVl));
      add(0, rvv::vle(64, 8, 11), load_at);
      add(0, rvv::vsetvli(5, 10, 32, 1), vlmax(32, 1));
      add(0, rvv::vadd_vv(1, 2, 3));
      add(0, rvv::vse(32, 1, 12), out);
      add(0, rvv::vsetvli(5, 10, 64, 8), 512);
      add(0, rvv::vse(64, 8, 12), out + bytes1);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause != CauseLoadAccess || index != trap_index)
        sph_tb_log::fail($sformatf("unexpected trap of #%0d with cause %0d", index, res.cause));
      check_no_offer(ctx, index);
      sph_tb_log::info(
          $sformatf(
          "context %0d: #%0d faulted at element %0d, window widened", ctx, index, res.vstart));
      move_window(ctx, win_base[ctx], ctx_base(ctx) + WinSize);
      resume = resume_index;
    endtask

    virtual task final_checks();
      if (cores[0].traps != 1)
        sph_tb_log::fail($sformatf("%0d traps seen, expected 1", cores[0].traps));
      if (cores[0].discarded != 2)
        sph_tb_log::fail($sformatf("%0d instructions discarded, expected 2", cores[0].discarded));
    endtask
  endclass

  // Every context faults on its window at its own element while the others run
  class sph_test_multi_ctx_faults extends sph_test_holds;
    int fault_elem[NumCtx];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      for (int c = 0; c < NumCtx; c++) begin
        longint unsigned base = ctx_base(c);
        longint unsigned bound = base + 64'h2_0000;
        longint unsigned load_at;
        fault_elem[c] = 5 + 23 * c;
        load_at = bound - 8 * fault_elem[c];
        use_ctx(c, base, bound);
        cores[c].min_shadow = 1;
        cores[c].max_shadow = 1;

        // Stagger the faults behind a different amount of work
        for (int pass = 0; pass < c; pass++)
        add_main_path(c, 64, 1, vlmax(64, 1), base + pass * 64'h4000);

        preload_fp(base + 64'h1_0000, 64, vlmax(64, 2));
        preload_fp(load_at, 64, vlmax(64, 2));
        add(c, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
        add(c, rvv::vle(64, 16, 11), base + 64'h1_0000);
        add(c, rvv::vle(64, 8, 11), load_at);
        add(c, rvv::vfadd_vv(24, 8, 16), 0, 0, 0, $urandom_range(4, 0));
        add(c, rvv::vse(64, 24, 12), base + 64'h1_8000);
        add_main_path(c, 32, 2, vlmax(32, 2) - 3, base + 64'h3_0000);
        add_dump(c, base + WinSize - dump_bytes());
        sph_tb_log::info(
            $sformatf("context %0d faults at element %0d after %0d passes", c, fault_elem[c], c));
      end
    endfunction

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (res.cause != CauseLoadAccess || res.vstart != fault_elem[ctx])
        sph_tb_log::fail($sformatf(
                         "context %0d: unexpected trap of #%0d, cause %0d vstart %0d",
                         ctx,
                         index,
                         res.cause,
                         res.vstart
                         ));
      check_no_offer(ctx, index);
      sph_tb_log::info(
          $sformatf(
          "context %0d: #%0d faulted at element %0d, window widened", ctx, index, res.vstart));
      move_window(ctx, win_base[ctx], ctx_base(ctx) + WinSize);
      resume = index;
    endtask

    virtual task final_checks();
      for (int c = 0; c < NumCtx; c++)
        if (cores[c].traps != 1)
          sph_tb_log::fail($sformatf("context %0d: %0d traps seen, expected 1", c, cores[c].traps));
    endtask
  endclass

  // Base of the tests that need the extended arithmetic subset
  class sph_test_arith extends sph_tb_test;
    longint unsigned out;
    longint unsigned out_end;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    // Integers that hit carries, signs and shift limits
    function longint unsigned random_int(int sew);
      longint unsigned value;
      case ($urandom_range(
          7, 0
      ))
        0: value = 0;
        1: value = '1;
        2: value = 64'h8000_0000_0000_0000 >> (64 - sew);
        3: value = 64'h7FFF_FFFF_FFFF_FFFF >> (64 - sew);
        4: value = $urandom_range(70, 0);
        default: value = {$urandom(), $urandom()};
      endcase
      return sew == 64 ? value : value & 64'hFFFF_FFFF;
    endfunction

    function void preload_int(longint unsigned addr, int sew, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++)
      preload_elem(addr + i * (sew / 8), sew, random_int(sew));
    endfunction

    // FP values of every class
    function void preload_corner_fp(longint unsigned addr, int sew, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++)
      preload_elem(addr + i * (sew / 8), sew,
                   sew == 64 ? sph_ref_progs::random_fp64() : 64'(sph_ref_progs::random_fp32()));
    endfunction

    function longint unsigned fp_scalar(int sew);
      if (sew == 64) return sph_ref_progs::random_fp64();
      return {32'hFFFF_FFFF, sph_ref_progs::random_fp32()};
    endfunction

    // Store a result group and move on
    function void keep(int sew, int vd, longint unsigned vl);
      longint unsigned bytes = (vl * (sew / 8) + 63) & ~64'd63;
      if (out + bytes > out_end) sph_tb_log::fail("result area full");
      add(0, rvv::vse(sew, vd, 13), out);
      out += bytes;
    endfunction

    function void start_results(longint unsigned base);
      out = base + 64'h2_0000;
      out_end = base + WinSize - dump_bytes();
    endfunction

    // Fill v0 with a random mask
    function void add_mask(longint unsigned addr);
      preload_bytes(addr, group_bytes(1));
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), addr);
    endfunction
  endclass

  // Every new integer and multiply instruction in every form
  class sph_test_int_ops extends sph_test_arith;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_config(int sew, int lmul, longint unsigned src, bit masked_first);
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned full = vlmax(sew, lmul);
      longint unsigned vl = full - $urandom_range(int'(full / 4), 1);
      bit [31:0] forms[$];
      int va = 8;
      int vb = 16;
      int vd = 24;
      sph_tb_log::info($sformatf("integer forms at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      preload_int(src, sew, full);
      preload_int(src + bytes, sew, full);
      preload_int(src + 2 * bytes, sew, full);
      add(0, rvv::vsetvli(5, 10, sew, lmul), full);
      add(0, rvv::vle(sew, va, 11), src);
      add(0, rvv::vle(sew, vb, 11), src + bytes);
      add(0, rvv::vle(sew, vd, 11), src + 2 * bytes);
      add(0, rvv::vsetvli(5, 10, sew, lmul), vl);

      // Alternate the mask so that every form runs masked and unmasked across configs
      for (int form = 0; form < 37; form++) begin
        bit vm = (form % 2 == 0) != masked_first;
        int imm = $urandom_range(31, 0);
        case (form)
          0: add(0, rvv::vsll_vv(vd, va, vb, vm));
          1: add(0, rvv::vsll_vx(vd, va, 14, vm), random_int(64));
          2: add(0, rvv::vsll_vi(vd, va, imm, vm));
          3: add(0, rvv::vsrl_vv(vd, va, vb, vm));
          4: add(0, rvv::vsrl_vx(vd, va, 14, vm), random_int(64));
          5: add(0, rvv::vsrl_vi(vd, va, imm, vm));
          6: add(0, rvv::vsra_vv(vd, va, vb, vm));
          7: add(0, rvv::vsra_vx(vd, va, 14, vm), random_int(64));
          8: add(0, rvv::vsra_vi(vd, va, imm, vm));
          9: add(0, rvv::vminu_vv(vd, va, vb, vm));
          10: add(0, rvv::vminu_vx(vd, va, 14, vm), random_int(sew));
          11: add(0, rvv::vmin_vv(vd, va, vb, vm));
          12: add(0, rvv::vmin_vx(vd, va, 14, vm), random_int(sew));
          13: add(0, rvv::vmaxu_vv(vd, va, vb, vm));
          14: add(0, rvv::vmaxu_vx(vd, va, 14, vm), random_int(sew));
          15: add(0, rvv::vmax_vv(vd, va, vb, vm));
          16: add(0, rvv::vmax_vx(vd, va, 14, vm), random_int(sew));
          17: add(0, rvv::vmv_v_v(vd, vb));
          18: add(0, rvv::vmv_v_x(vd, 14), random_int(64));
          19: add(0, rvv::vmv_v_i(vd, imm));
          20: add(0, rvv::vid_v(vd, vm));
          21: add(0, rvv::vmul_vv(vd, va, vb, vm));
          22: add(0, rvv::vmul_vx(vd, va, 14, vm), random_int(64));
          23: add(0, rvv::vmulh_vv(vd, va, vb, vm));
          24: add(0, rvv::vmulh_vx(vd, va, 14, vm), random_int(sew));
          25: add(0, rvv::vmulhu_vv(vd, va, vb, vm));
          26: add(0, rvv::vmulhu_vx(vd, va, 14, vm), random_int(sew));
          27: add(0, rvv::vmulhsu_vv(vd, va, vb, vm));
          28: add(0, rvv::vmulhsu_vx(vd, va, 14, vm), random_int(sew));
          29: add(0, rvv::vmacc_vv(vd, vb, va, vm));
          30: add(0, rvv::vmacc_vx(vd, 14, va, vm), random_int(sew));
          31: add(0, rvv::vnmsac_vv(vd, vb, va, vm));
          32: add(0, rvv::vnmsac_vx(vd, 14, va, vm), random_int(sew));
          33: add(0, rvv::vmadd_vv(vd, vb, va, vm));
          34: add(0, rvv::vmadd_vx(vd, 14, va, vm), random_int(sew));
          35: add(0, rvv::vnmsub_vv(vd, vb, va, vm));
          default: add(0, rvv::vnmsub_vx(vd, 14, va, vm), random_int(sew));
        endcase
        keep(sew, vd, vl);
      end

      // The move forms are unmasked only, so cover a masked vid from vstart
      add(0, rvv::csrwi(CsrVstart, 3));
      add(0, rvv::vid_v(vd, 0));
      keep(sew, vd, vl);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      start_results(base);
      add_mask(base);
      add_config(64, 1, base + 64'h1000, 0);
      add_config(64, 8, base + 64'h4000, 1);
      add_config(32, 1, base + 64'h1000, 1);
      add_config(32, 8, base + 64'h4000, 0);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Every new FP instruction, rounding mode and corner operand
  class sph_test_fp_ops extends sph_test_arith;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Operand triples (vs2, vs1, vd) at the start of the groups
    function void preload_corners(int sew, longint unsigned a, longint unsigned b,
                                  longint unsigned c);
      longint unsigned av[$];
      longint unsigned bv[$];
      longint unsigned cv[$];
      if (sew == 64) begin
        // Subnormal ties, tiny after rounding, overflow, underflow, signed zeros, NaN payloads
        av = '{
            64'h1E68_0000_0000_0000,
            64'h1E74_0000_0000_0000,
            64'h9E60_0000_0000_0000,
            64'h7FEF_FFFF_FFFF_FFFF,
            64'h0100_0000_0000_0000,
            64'h8000_0000_0000_0000,
            64'h7FF0_0000_0000_0000,
            64'h7FF0_0000_0000_0123,
            64'h3FF0_0000_0040_0000,
            64'h3FF0_0000_0000_0000,
            64'h7FF8_0000_0000_0456,
            64'h000F_FFFF_FFFF_FFFF
        };
        bv = '{
            64'h1E60_0000_0000_0000,
            64'h1E60_0000_0000_0000,
            64'h1E50_0000_0000_0000,
            64'h4000_0000_0000_0000,
            64'h0100_0000_0000_0000,
            64'h3FF0_0000_0000_0000,
            64'h0000_0000_0000_0000,
            64'h3FF0_0000_0000_0000,
            64'h3FEF_FFFF_FF80_0000,
            64'h3FF0_0000_0000_0000,
            64'h3FF0_0000_0000_0000,
            64'h3FF0_0000_0000_0000
        };
        cv = '{
            64'h0000_0000_0000_0000,
            64'h0000_0000_0000_0001,
            64'h0010_0000_0000_0000,
            64'h0000_0000_0000_0000,
            64'h8000_0000_0000_0000,
            64'h0000_0000_0000_0000,
            64'h7FF8_0000_0000_0789,
            64'h3FF0_0000_0000_0000,
            64'hBFF0_0000_0000_0000,
            64'hBFF0_0000_0000_0000,
            64'hFFF0_0000_0000_0000,
            64'h0000_0000_0000_0001
        };
      end else begin
        av = '{
            32'h1A40_0000,
            32'h1AA0_0000,
            32'h9A80_0000,
            32'h7F7F_FFFF,
            32'h0C00_0000,
            32'h8000_0000,
            32'h7F80_0000,
            32'h7F80_0123,
            32'h3F80_0001,
            32'h3F80_0000,
            32'h7FC0_0456,
            32'h007F_FFFF
        };
        bv = '{
            32'h1A80_0000,
            32'h1A80_0000,
            32'h1A00_0000,
            32'h4000_0000,
            32'h0C00_0000,
            32'h3F80_0000,
            32'h0000_0000,
            32'h3F80_0000,
            32'h3FC0_0000,
            32'h3F80_0000,
            32'h3F80_0000,
            32'h3F80_0000
        };
        cv = '{
            32'h0000_0000,
            32'h0000_0001,
            32'h0080_0000,
            32'h0000_0000,
            32'h8000_0000,
            32'h0000_0000,
            32'h7FC0_0789,
            32'h3F80_0000,
            32'h0000_0000,
            32'hBF80_0000,
            32'hFF80_0000,
            32'h0000_0001
        };
      end
      foreach (av[i]) begin
        preload_elem(a + i * (sew / 8), sew, av[i]);
        preload_elem(b + i * (sew / 8), sew, bv[i]);
        preload_elem(c + i * (sew / 8), sew, cv[i]);
      end
    endfunction

    // One instruction of the FP set, chosen by number
    function void add_fp(int op, int vd, int va, int vb, bit vm, longint unsigned scalar, int frm);
      case (op)
        0: add(0, rvv::vfmul_vv(vd, va, vb, vm), 0, 0, 0, frm);
        1: add(0, rvv::vfmul_vf(vd, va, 15, vm), 0, 0, scalar, frm);
        2: add(0, rvv::vfmacc_vv(vd, vb, va, vm), 0, 0, 0, frm);
        3: add(0, rvv::vfmacc_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        4: add(0, rvv::vfnmacc_vv(vd, vb, va, vm), 0, 0, 0, frm);
        5: add(0, rvv::vfnmacc_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        6: add(0, rvv::vfmsac_vv(vd, vb, va, vm), 0, 0, 0, frm);
        7: add(0, rvv::vfmsac_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        8: add(0, rvv::vfnmsac_vv(vd, vb, va, vm), 0, 0, 0, frm);
        9: add(0, rvv::vfnmsac_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        10: add(0, rvv::vfmadd_vv(vd, vb, va, vm), 0, 0, 0, frm);
        11: add(0, rvv::vfmadd_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        12: add(0, rvv::vfnmadd_vv(vd, vb, va, vm), 0, 0, 0, frm);
        13: add(0, rvv::vfnmadd_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        14: add(0, rvv::vfmsub_vv(vd, vb, va, vm), 0, 0, 0, frm);
        15: add(0, rvv::vfmsub_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        16: add(0, rvv::vfnmsub_vv(vd, vb, va, vm), 0, 0, 0, frm);
        17: add(0, rvv::vfnmsub_vf(vd, 15, va, vm), 0, 0, scalar, frm);
        18: add(0, rvv::vfcvt_xu_f_v(vd, va, vm), 0, 0, 0, frm);
        19: add(0, rvv::vfcvt_x_f_v(vd, va, vm), 0, 0, 0, frm);
        20: add(0, rvv::vfcvt_f_xu_v(vd, va, vm), 0, 0, 0, frm);
        21: add(0, rvv::vfcvt_f_x_v(vd, va, vm), 0, 0, 0, frm);
        22: add(0, rvv::vfcvt_rtz_xu_f_v(vd, va, vm), 0, 0, 0, frm);
        23: add(0, rvv::vfcvt_rtz_x_f_v(vd, va, vm), 0, 0, 0, frm);
        24: add(0, rvv::vfmin_vv(vd, va, vb, vm), 0, 0, 0, frm);
        25: add(0, rvv::vfmin_vf(vd, va, 15, vm), 0, 0, scalar, frm);
        26: add(0, rvv::vfmax_vv(vd, va, vb, vm), 0, 0, 0, frm);
        27: add(0, rvv::vfmax_vf(vd, va, 15, vm), 0, 0, scalar, frm);
        28: add(0, rvv::vfsgnj_vv(vd, va, vb, vm), 0, 0, 0, frm);
        29: add(0, rvv::vfsgnj_vf(vd, va, 15, vm), 0, 0, scalar, frm);
        30: add(0, rvv::vfsgnjn_vv(vd, va, vb, vm), 0, 0, 0, frm);
        31: add(0, rvv::vfsgnjn_vf(vd, va, 15, vm), 0, 0, scalar, frm);
        32: add(0, rvv::vfsgnjx_vv(vd, va, vb, vm), 0, 0, 0, frm);
        33: add(0, rvv::vfsgnjx_vf(vd, va, 15, vm), 0, 0, scalar, frm);
        34: add(0, rvv::vfclass_v(vd, va, vm), 0, 0, 0, frm);
        default: add(0, rvv::vfmv_v_f(vd, 15), 0, 0, scalar, frm);
      endcase
    endfunction

    function void add_config(int sew, int lmul, longint unsigned src);
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned full = vlmax(sew, lmul);
      longint unsigned vl = full - $urandom_range(5, 1);
      int va = 8;
      int vb = 16;
      int vd = 24;
      sph_tb_log::info($sformatf("FP forms at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      preload_corner_fp(src, sew, 3 * full);
      preload_corners(sew, src, src + bytes, src + 2 * bytes);
      add(0, rvv::vsetvli(5, 10, sew, lmul), full);
      add(0, rvv::vle(sew, va, 11), src);
      add(0, rvv::vle(sew, vb, 11), src + bytes);
      add(0, rvv::vsetvli(5, 10, sew, lmul), vl);

      // Every op in every rounding mode, reloading the accumulator each time
      for (int op = 0; op < 36; op++) begin
        for (int frm = 0; frm < 5; frm++) begin
          bit vm = $urandom_range(1, 0);
          if (op >= 24 && frm != op % 5) continue;
          add(0, rvv::vle(sew, vd, 11), src + 2 * bytes);
          add_fp(op, vd, va, vb, vm, fp_scalar(sew), frm);
          keep(sew, vd, vl);
        end
      end

      // Each corner element alone, so that its flags are checked by themselves
      for (int elem = 0; elem < 12; elem++) begin
        for (int op = 0; op < 24; op += 2) begin
          int frm = (op / 2 + elem) % 5;
          add(0, rvv::vsetvli(5, 10, sew, lmul), elem + 1);
          add(0, rvv::vle(sew, vd, 11), src + 2 * bytes);
          add(0, rvv::csrwi(CsrVstart, elem));
          add_fp(op, vd, va, vb, 1'b1, 0, frm);
          add(0, rvv::vse(sew, vd, 13), out);
          out += 64'h80;
        end
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      start_results(base);
      add_mask(base);
      add_config(64, 1, base + 64'h1000);
      add_config(32, 1, base + 64'h4000);
      add_config(64, 2, base + 64'h8000);
      add_config(32, 4, base + 64'h1_0000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vle, vfmacc.vv and vse at every LMUL, then dependent chains across the classes
  class sph_test_chain_fmacc extends sph_test_arith;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void add_axpy(int sew, int lmul, longint unsigned src);
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned full = vlmax(sew, lmul);
      sph_tb_log::info($sformatf("vfmacc loop at SEW %0d LMUL %0d", sew, lmul));
      preload_fp(src, sew, 4 * full);
      add(0, rvv::vsetvli(5, 10, sew, lmul), full);
      add(0, rvv::vle(sew, 8, 11), src);
      for (int step = 0; step < 3; step++) begin
        add(0, rvv::vle(sew, 16, 11), src + (1 + step) * bytes);
        add(0, rvv::vle(sew, 24, 11), src + (2 + step % 2) * bytes);
        add(0, rvv::vfmacc_vv(24, 8, 16), 0, 0, 0, step);
        add(0, rvv::vse(sew, 24, 13), out);
        out += bytes;
      end
    endfunction

    // Each instruction reads the one before it
    function void add_chain(int sew, int lmul, longint unsigned src);
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned full = vlmax(sew, lmul);
      int a = 8;
      int b = 16;
      int c = 24;
      sph_tb_log::info($sformatf("dependent chain at SEW %0d LMUL %0d", sew, lmul));
      preload_fp(src, sew, 2 * full);
      add(0, rvv::vsetvli(5, 10, sew, lmul), full);
      add(0, rvv::vle(sew, a, 11), src);
      add(0, rvv::vle(sew, b, 11), src + bytes);
      add(0, rvv::vfmul_vv(c, a, b), 0, 0, 0, 0);
      add(0, rvv::vfmacc_vv(c, a, c), 0, 0, 0, 4);
      add(0, rvv::vfadd_vv(b, c, a), 0, 0, 0, 1);
      add(0, rvv::vfcvt_x_f_v(a, b), 0, 0, 0, 2);
      add(0, rvv::vsll_vi(a, a, 3));
      add(0, rvv::vmul_vv(c, a, a));
      add(0, rvv::vmacc_vx(c, 14, a), 64'h1234_5678);
      add(0, rvv::vmax_vv(b, c, a));
      add(0, rvv::vid_v(a, 1'b0));
      add(0, rvv::vadd_vv(b, b, a));
      add(0, rvv::vfcvt_f_x_v(c, b), 0, 0, 0, 3);
      add(0, rvv::vfmin_vf(a, c, 15), 0, 0, fp_scalar(sew));
      add(0, rvv::vfsgnjx_vv(b, a, c));
      add(0, rvv::vmv_v_v(c, b));
      add(0, rvv::vfnmsub_vv(c, b, a), 0, 0, 0, 0);
      add(0, rvv::vfclass_v(a, c));
      add(0, rvv::vsrl_vv(b, c, a));
      add(0, rvv::vse(sew, c, 13), out);
      add(0, rvv::vse(sew, b, 13), out + bytes);
      out += 2 * bytes;
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      use_ctx(0, base, base + WinSize);
      start_results(base);
      add_mask(base);
      for (int lmul = 1; lmul <= 8; lmul *= 2) begin
        add_axpy(64, lmul, base + 64'h1000);
        add_axpy(32, lmul, base + 64'h1000);
      end
      add_chain(64, 1, base + 64'h1000);
      add_chain(32, 2, base + 64'h1000);
      add_chain(64, 8, base + 64'h1000);
      add_chain(32, 8, base + 64'h1000);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Random streams with the extended arithmetic subset on every context
  class sph_test_random_arith extends sph_test_random_stream;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_main main_test;
    sph_test_alu_forms alu_forms;
    sph_test_partial_vl partial_vl;
    sph_test_strided strided;
    sph_test_mv_x_s mv_x_s;
    sph_test_masked masked;
    sph_test_vector_csr vector_csr;
    sph_test_illegal_trap illegal_trap;
    sph_test_window_fault window_fault;
    sph_test_all_ctx all_ctx;
    sph_test_store_slverr store_slverr;
    sph_test_random_stream random_stream;
    sph_test_load_bus_error load_bus_error;
    sph_test_mv_x_s_vl0 mv_x_s_vl0;
    sph_test_reset reset_test;
    sph_test_disabled_ctx disabled_ctx;
    sph_test_regmap regmap;
    sph_test_stale_read stale_read;
    sph_test_flush_store flush_store;
    sph_test_fault_younger_vset fault_younger_vset;
    sph_test_multi_ctx_faults multi_ctx_faults;
    sph_test_int_ops int_ops;
    sph_test_fp_ops fp_ops;
    sph_test_chain_fmacc chain_fmacc;
    sph_test_random_arith random_arith;
    case (name)
      "main_e64_m1": begin
        main_test = new(name, vif, 64, 1);
        return main_test;
      end
      "main_e64_m8": begin
        main_test = new(name, vif, 64, 8);
        return main_test;
      end
      "main_e32_m1": begin
        main_test = new(name, vif, 32, 1);
        return main_test;
      end
      "main_e32_m8": begin
        main_test = new(name, vif, 32, 8);
        return main_test;
      end
      "alu_forms": begin
        alu_forms = new(name, vif);
        return alu_forms;
      end
      "partial_vl": begin
        partial_vl = new(name, vif);
        return partial_vl;
      end
      "strided": begin
        strided = new(name, vif);
        return strided;
      end
      "mv_x_s": begin
        mv_x_s = new(name, vif);
        return mv_x_s;
      end
      "masked_add": begin
        masked = new(name, vif);
        return masked;
      end
      "vector_csr": begin
        vector_csr = new(name, vif);
        return vector_csr;
      end
      "illegal_trap": begin
        illegal_trap = new(name, vif);
        return illegal_trap;
      end
      "window_fault": begin
        window_fault = new(name, vif);
        return window_fault;
      end
      "all_ctx": begin
        all_ctx = new(name, vif);
        return all_ctx;
      end
      "store_slverr": begin
        store_slverr = new(name, vif);
        return store_slverr;
      end
      "random_stream": begin
        random_stream = new(name, vif);
        return random_stream;
      end
      "load_bus_error": begin
        load_bus_error = new(name, vif);
        return load_bus_error;
      end
      "mv_x_s_vl0": begin
        mv_x_s_vl0 = new(name, vif);
        return mv_x_s_vl0;
      end
      "reset_mid_traffic": begin
        reset_test = new(name, vif, 1);
        return reset_test;
      end
      "reset_idle": begin
        reset_test = new(name, vif, 0);
        return reset_test;
      end
      "disabled_ctx": begin
        disabled_ctx = new(name, vif);
        return disabled_ctx;
      end
      "regmap": begin
        regmap = new(name, vif);
        return regmap;
      end
      "stale_read_two_flushes": begin
        stale_read = new(name, vif);
        return stale_read;
      end
      "flush_keeps_committed_store": begin
        flush_store = new(name, vif);
        return flush_store;
      end
      "fault_with_younger_vset": begin
        fault_younger_vset = new(name, vif);
        return fault_younger_vset;
      end
      "multi_ctx_window_faults": begin
        multi_ctx_faults = new(name, vif);
        return multi_ctx_faults;
      end
      "int_ops": begin
        int_ops = new(name, vif);
        return int_ops;
      end
      "fp_ops": begin
        fp_ops = new(name, vif);
        return fp_ops;
      end
      "chain_fmacc": begin
        chain_fmacc = new(name, vif);
        return chain_fmacc;
      end
      "random_arith": begin
        random_arith = new(name, vif);
        return random_arith;
      end
      default: return null;
    endcase
  endfunction

endpackage
