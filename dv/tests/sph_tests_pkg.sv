// Top-level tests

package sph_tests_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;

  typedef sph_tb_rvv rvv;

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
      bit [5:0] int_ops[6] = '{
          rvv::F6Add,
          rvv::F6Sub,
          rvv::F6Rsub,
          rvv::F6And,
          rvv::F6Or,
          rvv::F6Xor
      };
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
        if (int_ops[i] != rvv::F6Rsub) begin
          add(0, rvv::ivv(int_ops[i], vd, va, vb));
          add(0, rvv::vse(sew, vd, 13), out);
          out += bytes;
        end
        add(0, rvv::ivx(int_ops[i], vd, vb, 14), {$urandom(), $urandom()});
        add(0, rvv::vse(sew, vd, 13), out);
        out += bytes;
        add(0, rvv::ivi(int_ops[i], vd, va, $urandom_range(31, 0)));
        add(0, rvv::vse(sew, vd, 13), out);
        out += bytes;
      end

      // FP ops, scalar NaN-boxed at SEW 32
      for (int form = 0; form < 5; form++) begin
        longint unsigned scalar = random_fp(sew);
        if (sew == 32) scalar[63:32] = 32'hFFFF_FFFF;
        case (form)
          0: add(0, rvv::fvv(rvv::F6Fadd, vd, va, vb), 0, 0, 0, $urandom_range(4, 0));
          1: add(0, rvv::fvv(rvv::F6Fsub, vd, va, vb), 0, 0, 0, $urandom_range(4, 0));
          2: add(0, rvv::fvf(rvv::F6Fadd, vd, vb, 15), 0, 0, scalar, $urandom_range(4, 0));
          3: add(0, rvv::fvf(rvv::F6Fsub, vd, vb, 15), 0, 0, scalar, $urandom_range(4, 0));
          default: add(0, rvv::fvf(rvv::F6Frsub, vd, va, 15), 0, 0, scalar, $urandom_range(4, 0));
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
      add(0, rvv::ivv(rvv::F6Add, 24, 8, 16));
      add(0, rvv::fvv(rvv::F6Fadd, 16, 8, 24), 0, 0, 0, $urandom_range(4, 0));
      add(0, rvv::csrwi(rvv::CsrVstart, $urandom_range(int'(avl) < 31 ? int'(avl) : 31, 1)));
      add(0, rvv::ivx(rvv::F6Sub, 8, 8, 12), {$urandom(), $urandom()});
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
      add(0, rvv::ivv(rvv::F6Xor, 2, 8, 16));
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
      add(0, rvv::ivi(rvv::F6Add, 9, 8, -3));
      add(0, rvv::vmv_x_s(6, 9));
      add(0, rvv::vsetvli(5, 10, 32, 2), 17);
      add(0, rvv::vle(32, 2, 11), base + 64'h100);
      add(0, rvv::vmv_x_s(6, 2));
      add(0, rvv::ivx(rvv::F6Xor, 4, 2, 12), 64'h5555_5555_5555_5555);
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
      add(0, rvv::ivv(rvv::F6Add, 24, 8, 16, 0));
      add(0, rvv::vse(64, 24, 13), base + 4 * bytes8);

      // SEW 32, LMUL 4, every masked form
      add(0, rvv::vsetvli(5, 10, 32, 4), vlmax(32, 4) - 5);
      add(0, rvv::vle(32, 8, 11), base + bytes8);
      add(0, rvv::vle(32, 12, 11), base + 2 * bytes8);
      add(0, rvv::vle(32, 16, 11), base + 3 * bytes8);
      add(0, rvv::vle(32, 20, 11), base + 3 * bytes8);
      add(0, rvv::ivv(rvv::F6Add, 16, 8, 12, 0));
      add(0, rvv::ivx(rvv::F6Sub, 20, 12, 14, 0), {$urandom(), $urandom()});
      add(0, rvv::ivi(rvv::F6Rsub, 8, 8, 7, 0));
      add(0, rvv::fvv(rvv::F6Fadd, 12, 16, 12, 0), 0, 0, 0, $urandom_range(4, 0));
      add(0, rvv::vse(32, 16, 13), base + 5 * bytes8);
      add(0, rvv::vse(32, 20, 13), base + 5 * bytes8 + group_bytes(4));

      // SEW 64, LMUL 8
      add(0, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(0, rvv::vle(64, 8, 11), base + bytes8);
      add(0, rvv::vle(64, 16, 11), base + 2 * bytes8);
      add(0, rvv::fvv(rvv::F6Fsub, 16, 8, 16, 0), 0, 0, 0, $urandom_range(4, 0));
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

      add(0, rvv::csrr(6, rvv::CsrVtype));
      add(0, rvv::csrr(6, rvv::CsrVl));
      add(0, rvv::vsetvli(5, 10, 64, 2), 37);
      add(0, rvv::csrr(6, rvv::CsrVl));
      add(0, rvv::csrr(6, rvv::CsrVtype));
      add(0, rvv::csrr(6, rvv::CsrVlenb));
      add(0, rvv::csrr(6, rvv::CsrVstart));

      // vstart applies to the next vector instruction
      add(0, rvv::vle(64, 8, 11), base);
      add(0, rvv::csrrw(6, rvv::CsrVstart, 7), 5);
      add(0, rvv::csrr(6, rvv::CsrVstart));
      add(0, rvv::ivv(rvv::F6Add, 8, 8, 8));
      add(0, rvv::csrr(6, rvv::CsrVstart));
      add(0, rvv::vse(64, 8, 13), base + 64'h1_0000);

      // The other vset forms and the AVL rules
      add(0, rvv::vsetvl(5, 10, 11), 1000, rvv::vtype(32, 4));
      add(0, rvv::csrr(6, rvv::CsrVtype));
      add(0, rvv::vsetivli(5, 13, 64, 1));
      add(0, rvv::csrr(6, rvv::CsrVl));
      add(0, rvv::vsetvli(5, 0, 64, 4));
      add(0, rvv::vsetvli(0, 0, 32, 2));
      add(0, rvv::csrr(6, rvv::CsrVl));
      add(0, rvv::vsetvli(5, 10, 16, 1), 8);
      add(0, rvv::csrr(6, rvv::CsrVtype));
      add(0, rvv::csrr(6, rvv::CsrVl));
      add(0, rvv::vsetvli(5, 10, 64, -2), 8);
      add(0, rvv::csrr(6, rvv::CsrVtype));
      add(0, rvv::vsetvli(5, 10, 64, 1), 3);
      add(0, rvv::csrr(6, rvv::CsrVtype));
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
      add(0, rvv::mvv(rvv::F6Waddu, 24, 8, 16));
      add(0, rvv::ivv(rvv::F6Add, 24, 8, 16));
      add(0, rvv::ivv(rvv::F6Saddu, 25, 8, 16));
      add(0, rvv::csrr(6, rvv::CsrVxrm));
      add(0, rvv::csrr(6, rvv::CsrVxsat));

      // A write to a read-only CSR
      add(0, rvv::csrrw(6, rvv::CsrVl, 7), 3);
      add(0, rvv::ivx(rvv::F6Add, 25, 24, 12), 17);

      // Misaligned group and masked op over v0
      add(0, rvv::vsetvli(5, 10, 64, 2), vlmax(64, 2));
      add(0, rvv::ivv(rvv::F6Add, 3, 8, 16));
      add(0, rvv::ivv(rvv::F6Sub, 0, 8, 16, 0));
      add(0, rvv::ivv(rvv::F6Sub, 26, 8, 16));

      // EEW 8 data and an unsupported SEW
      add(0, rvv::vle(8, 4, 11), base);
      add(0, rvv::vsetvli(5, 10, 8, 1), 16);
      add(0, rvv::ivv(rvv::F6Add, 4, 8, 16));
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::ivv(rvv::F6Or, 4, 8, 16));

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
      add(0, rvv::fvv(rvv::F6Fadd, 24, 8, 16), 0, 0, 0, $urandom_range(4, 0));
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
      add(0, rvv::ivv(rvv::F6Add, 24, 8, 16));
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
      add(0, rvv::csrr(6, rvv::CsrVl), 0, 0, 0, 0, ErrSet);
      add(0, rvv::csrr(6, rvv::CsrVl), 0, 0, 0, 0, ErrClear);
      wait_cores();
      if (vif.vpu_core_error[0] !== 1'b1) sph_tb_log::fail("error status cleared by a response");

      // Clear the status
      apb.write(ctx_reg(0, 12'h40), 32'h1);
      wait_cycles(2);
      if (vif.vpu_core_error[0] !== 1'b0) sph_tb_log::fail("vpu_core_error_o high after clear");
      if (vif.vpu_irq !== 1'b0) sph_tb_log::fail("vpu_irq_o high after clear");
      apb.check(ctx_reg(0, 12'h40), 32'h0, 32'h1);
      add(0, rvv::csrr(6, rvv::CsrVl), 0, 0, 0, 0, ErrClear);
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
      default: return null;
    endcase
  endfunction

endpackage
