// Cross-lane and instruction-set tests

package sph_tests_xlu_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;
  import sph_tests_pkg::*;

  typedef sph_ref_progs rvv;

  // Check the flags of every FP reduction
  localparam bit FredFlagsChecked = 1'b1;

  // Whole-register helpers on context 0
  class sph_test_xlu extends sph_test_arith;
    int cur_sew = 64;
    int cur_lmul = 1;
    longint unsigned cur_avl = 0;
    longint unsigned src;
    longint unsigned src_end;

    // Elements last written by fill_group, element 0 first, and values it may copy
    longint unsigned filled[$];
    longint unsigned like[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Source data in the low part of the window, results above it
    function void start_xlu(longint unsigned base);
      model.xlu_extended_legal = 1;
      model.fred_flags_checked = FredFlagsChecked;
      progs.xlu_extended_legal = 1;
      use_ctx(0, base, base + WinSize);
      src = base + 64'h1000;
      src_end = base + 64'h6_0000;
      out = src_end;
      out_end = base + WinSize - dump_bytes();
    endfunction

    function void set_vtype(int sew, int lmul, longint unsigned avl);
      cur_sew  = sew;
      cur_lmul = lmul;
      cur_avl  = avl;
      add(0, rvv::vsetvli(5, 10, sew, lmul), avl);
    endfunction

    function longint unsigned take_src(longint unsigned bytes);
      longint unsigned addr = src;
      if (src + bytes > src_end) sph_tb_log::fail("source area full");
      src += (bytes + 63) & ~64'd63;
      return addr;
    endfunction

    // Store whole registers whatever vl is, so that tails and masked-off elements are checked
    function void keep_regs(int vreg, int count);
      longint unsigned bytes = group_bytes(count);
      if (out + bytes > out_end) sph_tb_log::fail("result area full");
      sph_tb_log::info(
          $sformatf(
          "v%0d after #%0d is kept at 0x%0h to 0x%0h", vreg, tag_next[0] - 1, out, out + bytes - 1
          ));
      add(0, rvv::vsetvli(5, 10, 64, count), vlmax(64, count));
      add(0, rvv::vse(64, vreg, 13), out);
      out += bytes;
      add(0, rvv::vsetvli(5, 10, cur_sew, cur_lmul), cur_avl);
    endfunction

    // Load whole registers from the values in filled, at the given SEW
    function void load_filled(int vreg, int count, int sew);
      longint unsigned addr = take_src(group_bytes(count));
      foreach (filled[i]) preload_elem(addr + i * (sew / 8), sew, filled[i]);
      add(0, rvv::vsetvli(5, 10, 64, count), vlmax(64, count));
      add(0, rvv::vle(64, vreg, 11), addr);
      add(0, rvv::vsetvli(5, 10, cur_sew, cur_lmul), cur_avl);
    endfunction

    // Random bytes, integers, FP values or copies of another group's elements
    function void fill_group(int vreg, int count, int sew, string kind, int same_pct = 0);
      longint unsigned elements = vlmax(sew, count);
      filled.delete();
      for (longint unsigned i = 0; i < elements; i++) begin
        longint unsigned value;
        case (kind)
          "int": value = random_int(sew);
          "fp": value = sew == 64 ? rvv::random_fp64() : 64'(rvv::random_fp32());
          "moderate": value = random_fp(sew);
          default: value = sew == 64 ? {$urandom(), $urandom()} : 64'($urandom());
        endcase
        if (i < like.size() && $urandom_range(99, 0) < same_pct) begin
          value = like[i];
          // Signed zeros compare equal
          if (kind == "fp" && (value << (65 - sew)) == 0 && $urandom_range(1, 0))
            value ^= 64'd1 << (sew - 1);
        end
        filled.push_back(value);
      end
      load_filled(vreg, count, sew);
    endfunction

    function void fill_mask(int vreg);
      fill_group(vreg, 1, 64, "bits");
    endfunction

    function longint unsigned random_vl(int sew, int lmul);
      longint unsigned full = vlmax(sew, lmul);
      return full - $urandom_range(int'(full / 4), 1);
    endfunction

    function longint unsigned pick(longint unsigned values[$]);
      return values[$urandom_range(values.size()-1, 0)];
    endfunction
  endclass

  // Integer and FP compares into a mask register
  class sph_test_xlu_compare extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void int_config(int sew, int lmul, bit masked_first);
      longint unsigned a[$];
      bit [5:0] vv_forms[6] = '{F6Mseq, F6Msne, F6Msltu, F6Mslt, F6Msleu, F6Msle};
      bit [5:0] vi_forms[6] = '{F6Mseq, F6Msne, F6Msleu, F6Msle, F6Msgtu, F6Msgt};
      int va = 8;
      int vb = 16;
      int vd = 24;
      int form = 0;
      longint unsigned vl = random_vl(sew, lmul);
      sph_tb_log::info($sformatf("integer compares at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      set_vtype(sew, lmul, vl);
      fill_group(va, lmul, sew, "int");
      a = filled;
      like = a;
      fill_group(vb, lmul, sew, "int", 40);
      fill_mask(0);
      fill_mask(vd);

      foreach (vv_forms[k]) begin
        add(0, rvv::vmcmp(vv_forms[k], Opivv, vd, va, vb, (form++ % 2 == 0) != masked_first));
        keep_regs(vd, 1);
      end
      for (int k = 0; k < 8; k++) begin
        add(0, rvv::vmcmp(6'(int'(F6Mseq) + k), Opivx, vd, va, 14, (form++ % 2 == 0) != masked_first
            ), $urandom_range(1, 0) ? pick(a) : random_int(64));
        keep_regs(vd, 1);
      end
      foreach (vi_forms[k]) begin
        add(0, rvv::vmcmp(
            vi_forms[k], Opivi, vd, va, $urandom_range(31, 0), (form++ % 2 == 0) != masked_first));
        keep_regs(vd, 1);
      end

      // Onto the lowest register of the source, from vstart, and a masked one into v0
      add(0, rvv::vmseq_vv(vb, vb, va));
      keep_regs(vb, 1);
      add(0, rvv::csrwi(CsrVstart, 5));
      add(0, rvv::vmslt_vx(vd, va, 14, 0), pick(a));
      keep_regs(vd, 1);
      add(0, rvv::vmsgtu_vi(0, va, 7, 0));
      keep_regs(0, 1);
    endfunction

    function void fp_config(int sew, int lmul, bit masked_first);
      longint unsigned a[$];
      bit [5:0] vv_forms[4] = '{F6Mfeq, F6Mfle, F6Mflt, F6Mfne};
      bit [5:0] vf_forms[6] = '{F6Mfeq, F6Mfle, F6Mflt, F6Mfne, F6Mfgt, F6Mfge};
      int va = 8;
      int vb = 16;
      int vd = 24;
      int form = 0;
      longint unsigned vl = random_vl(sew, lmul);
      sph_tb_log::info($sformatf("FP compares at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      set_vtype(sew, lmul, vl);
      fill_group(va, lmul, sew, "fp");
      a = filled;
      like = a;
      fill_group(vb, lmul, sew, "fp", 40);
      fill_mask(0);
      fill_mask(vd);

      foreach (vv_forms[k]) begin
        add(0, rvv::vmcmp(vv_forms[k], Opfvv, vd, va, vb, (form++ % 2 == 0) != masked_first), 0, 0,
            0, $urandom_range(4, 0));
        keep_regs(vd, 1);
      end
      foreach (vf_forms[k]) begin
        longint unsigned scalar = $urandom_range(1, 0) ? pick(a) : fp_scalar(sew);
        if (sew == 32) scalar |= 64'hFFFF_FFFF_0000_0000;
        add(0, rvv::vmcmp(vf_forms[k], Opfvf, vd, va, 3, (form++ % 2 == 0) != masked_first), 0, 0,
            scalar, $urandom_range(4, 0));
        keep_regs(vd, 1);
      end

      // In place, from vstart, and masked into v0
      add(0, rvv::vmflt_vv(va, va, vb));
      keep_regs(va, 1);
      add(0, rvv::csrwi(CsrVstart, 3));
      add(0, rvv::vmfge_vf(vd, vb, 3, 0), 0, 0, fp_scalar(sew));
      keep_regs(vd, 1);
      add(0, rvv::vmflt_vv(0, vb, vb, 0));
      keep_regs(0, 1);
    endfunction

    virtual function void build();
      start_xlu(ctx_base(0));
      for (int k = 0; k < 4; k++) begin
        int_config(64, 1 << k, k % 2);
        int_config(32, 1 << k, k % 2 == 0);
        fp_config(64, 1 << k, k % 2 == 0);
        fp_config(32, 1 << k, k % 2);
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
    endfunction
  endclass

  // vmerge and vfmerge, or mask logic, vmv.s.x, vfmv.s.f and vmv<n>r.v
  class sph_test_xlu_merge_mask extends sph_test_xlu;
    bit with_merge;

    function new(string name, virtual sph_tb_if vif, bit with_merge);
      super.new(name, vif);
      this.with_merge = with_merge;
    endfunction

    function void merge_config(int sew, int lmul);
      int va = 8;
      int vb = 16;
      int vd = 24;
      longint unsigned vl = random_vl(sew, lmul);
      longint unsigned fscalar = fp_scalar(sew);
      sph_tb_log::info($sformatf("merges at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      set_vtype(sew, lmul, vl);
      fill_group(va, lmul, sew, "int");
      fill_group(vb, lmul, sew, "fp");
      fill_mask(0);
      fill_group(vd, lmul, 64, "bits");

      add(0, rvv::vmerge_vvm(vd, va, vb));
      keep_regs(vd, lmul);
      add(0, rvv::vmerge_vxm(vd, vb, 14), random_int(64));
      keep_regs(vd, lmul);
      add(0, rvv::vmerge_vim(vd, va, $urandom_range(31, 0)));
      keep_regs(vd, lmul);
      add(0, rvv::vfmerge_vfm(vd, va, 3), 0, 0, fscalar, $urandom_range(4, 0));
      keep_regs(vd, lmul);
      add(0, rvv::csrwi(CsrVstart, 7));
      add(0, rvv::vmerge_vvm(vd, vb, va));
      keep_regs(vd, lmul);
    endfunction

    function void mask_config(int sew, int lmul);
      longint unsigned vl = random_vl(sew, lmul);
      sph_tb_log::info($sformatf("mask logic at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      set_vtype(sew, lmul, vl);
      fill_mask(1);
      fill_mask(2);
      fill_mask(3);
      for (int k = 0; k < 8; k++) begin
        add(0, rvv::vmlogic_mm(6'(int'(F6Mandn) + k), 3, 1, 2));
        keep_regs(3, 1);
      end

      // In place, onto v0, and from vstart
      add(0, rvv::vmlogic_mm(F6Mxor, 1, 1, 2));
      keep_regs(1, 1);
      add(0, rvv::vmlogic_mm(F6Mnand, 0, 2, 2));
      keep_regs(0, 1);
      add(0, rvv::csrwi(CsrVstart, 9));
      add(0, rvv::vmlogic_mm(F6Morn, 3, 2, 1));
      keep_regs(3, 1);
    endfunction

    function void scalar_moves(int sew);
      longint unsigned fscalar = fp_scalar(sew);
      sph_tb_log::info($sformatf("scalar moves at SEW %0d", sew));
      set_vtype(sew, 4, 5);
      fill_group(5, 1, 64, "bits");
      add(0, rvv::vmv_s_x(5, 14), random_int(64));
      keep_regs(5, 1);
      add(0, rvv::vfmv_s_f(5, 3), 0, 0, fscalar, $urandom_range(4, 0));
      keep_regs(5, 1);

      // An FP32 scalar that is not NaN-boxed reads as the canonical NaN
      if (sew == 32) begin
        add(0, rvv::vfmv_s_f(5, 3), 0, 0, {32'h1234_5678, fscalar[31:0]});
        keep_regs(5, 1);
      end

      // vl 0 writes nothing
      set_vtype(sew, 1, 0);
      add(0, rvv::vmv_s_x(5, 14), random_int(64));
      add(0, rvv::vfmv_s_f(5, 3), 0, 0, fscalar);
      keep_regs(5, 1);
    endfunction

    function void whole_moves(int sew);
      sph_tb_log::info($sformatf("whole-register moves at SEW %0d", sew));
      set_vtype(sew, 1, 3);
      fill_group(8, 8, 64, "bits");
      fill_group(16, 8, 64, "bits");
      for (int k = 0; k < 4; k++) begin
        int count = 1 << k;
        add(0, rvv::vmv_nr_r(count, 16, 8 + (8 - count)));
        keep_regs(16, 8);
      end
      add(0, rvv::csrwi(CsrVstart, 20));
      add(0, rvv::vmv_nr_r(4, 20, 12));
      keep_regs(16, 8);
      set_vtype(sew, 8, vlmax(sew, 8) - 1);
      add(0, rvv::vmv_nr_r(8, 24, 8));
      keep_regs(24, 8);
    endfunction

    virtual function void build();
      start_xlu(ctx_base(0));
      for (int k = 0; k < 4; k++) begin
        if (with_merge) begin
          merge_config(64, 1 << k);
          merge_config(32, 1 << k);
        end else begin
          mask_config(k % 2 == 0 ? 64 : 32, 1 << k);
        end
      end
      if (!with_merge) begin
        scalar_moves(64);
        scalar_moves(32);
        whole_moves(64);
        whole_moves(32);
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
    endfunction
  endclass

  // Integer and FP reductions
  class sph_test_xlu_reduce extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Multiples of 2^-4 below 2^9, so that no sum of them rounds
    function void fill_exact(int vreg, int count, int sew);
      longint unsigned elements = vlmax(sew, count);
      filled.delete();
      for (longint unsigned i = 0; i < elements; i++) begin
        longint signed whole = longint'($urandom_range(8191, 0));
        int flags;
        longint unsigned value;
        if ($urandom_range(1, 0)) whole = -whole;
        value = sph_ref_fp_from_int(whole, sew == 64, 1, 0, flags);

        // Divide by 16 in the exponent field
        if (whole != 0) value -= (sew == 64) ? 64'd4 << 52 : 64'd4 << 23;
        filled.push_back(value & ((sew == 64) ? '1 : 64'hFFFF_FFFF));
      end
      load_filled(vreg, count, sew);
    endfunction

    function void int_config(int sew, int lmul, bit masked_first);
      longint unsigned vl = random_vl(sew, lmul);
      sph_tb_log::info($sformatf("integer reductions at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      set_vtype(sew, lmul, vl);
      fill_group(8, lmul, sew, "int");
      fill_group(16, 1, sew, "int");
      fill_group(24, 1, 64, "bits");
      fill_mask(0);
      for (int k = 0; k < 8; k++) begin
        add(0, rvv::vred_vs(6'(int'(F6Redsum) + k), 24, 8, 16, (k % 2 == 0) != masked_first));
        keep_regs(24, 1);
      end
    endfunction

    function void fp_config(int sew, int lmul, bit masked_first);
      longint unsigned vl = random_vl(sew, lmul);
      bit [5:0] forms[4] = '{F6Fredosum, F6Fredmin, F6Fredmax, F6Fredusum};
      sph_tb_log::info($sformatf("FP reductions at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl));
      set_vtype(sew, lmul, vl);
      if ($urandom_range(1, 0)) fill_group(8, lmul, sew, "fp");
      else fill_group(8, lmul, sew, "moderate");
      fill_group(16, 1, sew, "moderate");
      fill_group(24, 1, 64, "bits");
      fill_mask(0);
      foreach (forms[k]) begin
        add(0, rvv::vfred_vs(forms[k], 24, 8, 16, (k % 2 == 0) != masked_first), 0, 0, 0,
            $urandom_range(4, 0));
        keep_regs(24, 1);
      end
      add(0, rvv::vfred_vs(F6Fredosum, 24, 8, 16, masked_first), 0, 0, 0, $urandom_range(4, 0));
      keep_regs(24, 1);

      // The unordered sum also on values whose sum is exact in any order
      fill_exact(8, lmul, sew);
      fill_exact(16, 1, sew);
      add(0, rvv::vfred_vs(F6Fredusum, 24, 8, 16, masked_first), 0, 0, 0, $urandom_range(4, 0));
      keep_regs(24, 1);
      add(0, rvv::vfred_vs(F6Fredusum, 24, 8, 16, !masked_first), 0, 0, 0, $urandom_range(4, 0));
      keep_regs(24, 1);
    endfunction

    // Destinations inside the source group and in v0, and vl 0
    function void special_cases();
      sph_tb_log::info("reductions into vs2, into v0, and at vl 0");
      set_vtype(64, 4, vlmax(64, 4) - 3);
      fill_group(8, 4, 64, "int");
      fill_group(16, 1, 64, "int");
      fill_mask(0);
      add(0, rvv::vred_vs(F6Redsum, 9, 8, 16));
      keep_regs(8, 4);
      add(0, rvv::vred_vs(F6Redmax, 0, 8, 16, 0));
      keep_regs(0, 1);
      fill_mask(0);
      add(0, rvv::vfred_vs(F6Fredmin, 0, 8, 16, 0));
      keep_regs(0, 1);
      set_vtype(32, 2, 0);
      add(0, rvv::vred_vs(F6Redsum, 16, 8, 9));
      add(0, rvv::vfred_vs(F6Fredosum, 17, 8, 9));
      keep_regs(16, 2);
    endfunction

    virtual function void build();
      start_xlu(ctx_base(0));
      for (int k = 0; k < 4; k++) begin
        int_config(64, 1 << k, k % 2);
        int_config(32, 1 << k, k % 2 == 0);
        fp_config(64, 1 << k, k % 2 == 0);
        fp_config(32, 1 << k, k % 2);
      end
      special_cases();
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
    endfunction
  endclass

  // vrgather, and vcompress after it
  class sph_test_xlu_gather extends sph_test_xlu;
    bit with_compress;

    function new(string name, virtual sph_tb_if vif, bit with_compress);
      super.new(name, vif);
      this.with_compress = with_compress;
    endfunction

    // Indices below VLMAX, at its edge and far past it
    function void fill_indices(int vreg, int lmul, int sew);
      longint unsigned full = vlmax(sew, lmul);
      longint unsigned elements = full;
      filled.delete();
      for (longint unsigned i = 0; i < elements; i++) begin
        longint unsigned index;
        case ($urandom_range(
            9, 0
        ))
          0: index = full;
          1: index = full - 1;
          2: index = sew == 64 ? 64'h1_0000_0000 + $urandom_range(5, 0) : 64'hFFFF_FFFF;
          3, 4: index = $urandom_range(int'(2 * full), 0);
          default: index = $urandom_range(int'(full - 1), 0);
        endcase
        filled.push_back(index);
      end
      load_filled(vreg, lmul, sew);
    endfunction

    function void gather_config(int sew, int lmul, bit masked_first);
      longint unsigned full = vlmax(sew, lmul);
      longint unsigned vl = random_vl(sew, lmul);
      longint unsigned indices[$];
      int vd = 24;
      sph_tb_log::info($sformatf("vrgather and vcompress at SEW %0d LMUL %0d, vl %0d", sew, lmul, vl
                       ));
      set_vtype(sew, lmul, vl);
      fill_group(8, lmul, sew, "int");
      fill_indices(16, lmul, sew);
      fill_mask(0);
      fill_mask(4);
      fill_group(vd, lmul, 64, "bits");

      add(0, rvv::vrgather_vv(vd, 8, 16, !masked_first));
      keep_regs(vd, lmul);
      add(0, rvv::vrgather_vv(vd, 8, 16, masked_first));
      keep_regs(vd, lmul);
      indices = '{0, full - 1, full, 64'h8000_0000_0000_0003, $urandom_range(int'(full - 1), 0)};
      foreach (indices[k]) begin
        add(0, rvv::vrgather_vx(vd, 8, 14, (k % 2 == 0) != masked_first), indices[k]);
        keep_regs(vd, lmul);
      end
      add(0, rvv::vrgather_vi(vd, 8, 31, masked_first));
      keep_regs(vd, lmul);
      add(0, rvv::vrgather_vi(vd, 8, $urandom_range(7, 0), !masked_first));
      keep_regs(vd, lmul);
      add(0, rvv::csrwi(CsrVstart, 11));
      add(0, rvv::vrgather_vv(vd, 8, 16));
      keep_regs(vd, lmul);

      if (!with_compress) return;
      add(0, rvv::vcompress_vm(vd, 8, 4));
      keep_regs(vd, lmul);
      add(0, rvv::vcompress_vm(vd, 16, 0));
      keep_regs(vd, lmul);
    endfunction

    virtual function void build();
      start_xlu(ctx_base(0));
      for (int k = 0; k < 4; k++) begin
        gather_config(64, 1 << k, k % 2);
        gather_config(32, 1 << k, k % 2 == 0);
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
    endfunction
  endclass

  // vcpop.m, vfirst.m, vfmv.f.s and vmv.x.s, with vl 0 among the lengths
  class sph_test_xlu_scalar extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void scalar_config(int sew, int lmul);
      longint unsigned full = vlmax(sew, lmul);
      longint unsigned lengths[$] = '{0, 1, 13, full - 1, full};
      sph_tb_log::info($sformatf("scalar results at SEW %0d LMUL %0d", sew, lmul));
      set_vtype(sew, lmul, full);
      fill_group(8, lmul, sew, "fp");
      fill_mask(0);
      fill_mask(3);

      // A mask register with only its top body bit set, and one with none
      filled.delete();
      for (int i = 0; i < Vlen / 64; i++) filled.push_back(0);
      filled[(full-1)/64] = 64'd1 << ((full - 1) % 64);
      load_filled(4, 1, 64);
      filled.delete();
      for (int i = 0; i < Vlen / 64; i++) filled.push_back(0);
      load_filled(5, 1, 64);

      foreach (lengths[k]) begin
        set_vtype(sew, lmul, lengths[k]);
        add(0, rvv::vcpop_m(6, 3));
        add(0, rvv::vcpop_m(6, 3, 0));
        add(0, rvv::vfirst_m(6, 3));
        add(0, rvv::vfirst_m(6, 3, 0));
        add(0, rvv::vfirst_m(6, 4));
        add(0, rvv::vfirst_m(6, 5));
        add(0, rvv::vcpop_m(6, 5, 0));
        add(0, rvv::vfmv_f_s(6, 8));
        add(0, rvv::vfmv_f_s(6, 8 + lmul - 1));
        add(0, rvv::vmv_x_s(6, 8));
      end
    endfunction

    virtual function void build();
      start_xlu(ctx_base(0));
      scalar_config(64, 1);
      scalar_config(32, 1);
      scalar_config(64, 8);
      scalar_config(32, 8);
      scalar_config(32, 2);
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
    endfunction
  endclass

  // One case of an ordered sum from the SoftFloat vectors
  typedef struct {
    int sew;
    int rm;
    int count;
    bit masked;
    longint unsigned scalar;
    longint unsigned result;
    bit [4:0] flags;
    bit [1023:0] mask;
    longint unsigned elements[$];
  } sph_sum_case_t;

  // vfredosum against sequential SoftFloat sums, bit for bit
  class sph_test_xlu_fredosum extends sph_test_xlu;
    sph_sum_case_t cases[$];
    int sum_index[$];
    int move_index[$];
    int sum_case[$];
    int responses = 0;
    core_cmpl_t seen[int];
    string path = "dv/tests/cases/xlu/fredosum.vec";
    bit [5:0] funct6 = F6Fredosum;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void read_cases();
      int fd = $fopen(path, "r");
      string text;
      if (fd == 0) sph_tb_log::fail($sformatf("cannot open %s", path));
      while ($fgets(
          text, fd
      ) != 0) begin
        string key;
        if (text.len() < 2 || text[0] == "#") continue;
        void'($sscanf(text, "%s", key));
        if (key == "case") begin
          sph_sum_case_t item;
          logic [63:0] scalar;
          logic [63:0] result;
          logic [63:0] flags;
          if ($sscanf(
                  text,
                  "case %d %d %d %d %h %h %h",
                  item.sew,
                  item.rm,
                  item.count,
                  item.masked,
                  scalar,
                  result,
                  flags
              ) != 7)
            sph_tb_log::fail($sformatf("bad line in %s: %s", path, text));
          item.scalar = scalar;
          item.result = result;
          item.flags  = flags[4:0];
          item.mask   = '0;
          cases.push_back(item);
        end else if (key == "mask") begin
          logic [1023:0] mask;
          void'($sscanf(text, "mask %h", mask));
          cases[$].mask = mask;
        end else if (key == "elem") begin
          logic [63:0] value;
          void'($sscanf(text, "elem %h", value));
          cases[$].elements.push_back(value);
        end else begin
          sph_tb_log::fail($sformatf("bad line in %s: %s", path, text));
        end
      end
      $fclose(fd);
      sph_tb_log::info($sformatf("%0d sums read from %s", cases.size(), path));
    endfunction

    // The reference model's adder must agree with SoftFloat before the design is judged
    function void check_model_adder(sph_sum_case_t item, int number);
      longint unsigned acc = item.scalar;
      bit [4:0] flags = 0;
      if (funct6 != F6Fredosum) return;
      foreach (item.elements[i]) begin
        int step_flags;
        if (!item.mask[i]) continue;
        acc = sph_ref_fp_addsub(acc, item.elements[i], 0, item.sew == 64, item.rm, step_flags);
        flags |= step_flags[4:0];
      end
      if (acc != item.result || flags != item.flags)
        sph_tb_log::fail($sformatf(
                         "case %0d: the reference adder gives 0x%0h flags 0x%0h, SoftFloat 0x%0h flags 0x%0h",
                         number,
                         acc,
                         flags,
                         item.result,
                         item.flags
                         ));
    endfunction

    function void add_case(sph_sum_case_t item, int number);
      int lmul = 1;
      int bytes = item.sew / 8;
      longint unsigned data = take_src(item.count * bytes);
      longint unsigned scalar = take_src(bytes);
      longint unsigned mask = take_src(group_bytes(1));

      while (lmul < 8 && vlmax(item.sew, lmul) < item.count) lmul *= 2;
      foreach (item.elements[i]) preload_elem(data + i * bytes, item.sew, item.elements[i]);
      preload_elem(scalar, item.sew, item.scalar);
      for (int i = 0; i < Vlen / 8; i++) preload8(mask + i, i < 128 ? item.mask[8*i+:8] : 8'h00);

      set_vtype(64, 1, vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), mask);
      set_vtype(item.sew, 1, 1);
      add(0, rvv::vle(item.sew, 16, 11), scalar);
      set_vtype(item.sew, lmul, item.count);
      add(0, rvv::vle(item.sew, 8, 11), data);
      sum_index.push_back(tag_next[0]);
      sum_case.push_back(number);
      add(0, rvv::vfred_vs(funct6, 24, 8, 16, !item.masked), 0, 0, 0, item.rm);
      move_index.push_back(tag_next[0]);
      add(0, rvv::vfmv_f_s(6, 24));
    endfunction

    virtual function void build();
      int skipped = 0;
      start_xlu(ctx_base(0));
      watchdog.limit = 2_000_000;
      cores[0].cmpl_ready_pct = 100;
      read_cases();
      foreach (cases[k]) begin
        check_model_adder(cases[k], k);
        if (cases[k].count > vlmax(cases[k].sew, 8)) skipped++;
        else add_case(cases[k], k);
      end
      sph_tb_log::info($sformatf(
                       "%0d sums run, %0d longer than VLMAX skipped", sum_case.size(), skipped));
      if (sum_case.size() == 0) sph_tb_log::fail("no ordered sum fits this build");
    endfunction

    // Record every response of context 0 by program position
    task watch_responses();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.vpu_core_cmpl_valid[0] && vif.core_vpu_cmpl_ready[0])
          seen[responses++] = vif.vpu_core_cmpl[0];
        @(posedge vif.clk);
      end
    endtask

    virtual task body();
      fork
        watch_responses();
      join_none
      super.body();
    endtask

    // Compare every sum first, then every sum's flags
    virtual task final_checks();
      int flag_errors = 0;
      string first = "";
      foreach (sum_case[k]) begin
        sph_sum_case_t item = cases[sum_case[k]];
        longint unsigned expected = item.sew == 64 ? item.result :
            {32'hFFFF_FFFF, item.result[31:0]};
        if (!seen.exists(sum_index[k]) || !seen.exists(move_index[k]))
          sph_tb_log::fail($sformatf("case %0d: no response seen", sum_case[k]));
        if (seen[move_index[k]].scalar != expected)
          sph_tb_log::fail($sformatf(
                           "case %0d (SEW %0d, rm %0d, %0d elements): sum 0x%0h, SoftFloat gives 0x%0h",
                           sum_case[k],
                           item.sew,
                           item.rm,
                           item.count,
                           seen[move_index[k]].scalar,
                           expected
                           ));
        if (seen[sum_index[k]].fflags != item.flags) begin
          if (first == "")
            first = $sformatf(
                "case %0d flags 0x%0h, SoftFloat gives 0x%0h",
                sum_case[k],
                seen[sum_index[k]].fflags,
                item.flags
            );
          flag_errors++;
        end
      end
      sph_tb_log::info($sformatf("%0d sums match SoftFloat bit for bit", sum_case.size()));
      if (flag_errors > 0)
        sph_tb_log::fail($sformatf("%0d sums with wrong flags, first %s", flag_errors, first));
    endtask
  endclass

  // Every illegal class traps with cause 2 and the context goes on
  class sph_test_xlu_illegal extends sph_test_xlu;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    function void expect_trap(bit [31:0] insn, longint unsigned rs1 = 0, int frm = 0);
      add(0, insn, rs1, 0, 0, frm);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      start_xlu(base);

      // Offer nothing past a trap, because the core model keeps an offer made
      // in the trap shadow pending across the acknowledge and then files the
      // response under the wrong program index.
      cores[0].max_shadow = 0;
      set_vtype(64, 2, vlmax(64, 2) - 1);
      fill_group(8, 2, 64, "int");
      fill_group(16, 2, 64, "int");
      fill_mask(0);

      // EEW 8 and 16 data, index EEW 8 and 16, and segments
      expect_trap(rvv::vle(8, 4, 11), base);
      expect_trap(rvv::vle(16, 4, 11), base);
      expect_trap(rvv::vse(16, 8, 11), base);
      expect_trap(rvv::vlse(8, 4, 11, 12), base);
      expect_trap(rvv::vluxei(8, 4, 11, 16), base);
      expect_trap(rvv::vloxei(16, 4, 11, 16), base);
      expect_trap(rvv::vsuxei(16, 8, 11, 16), base);
      expect_trap(rvv::vlseg2e(64, 4, 11), base);
      expect_trap(rvv::mem_insn(1'b1, 3, 2'b00, 1'b1, 0, 11, 32, 8), base);

      // Widening, narrowing, fixed point and its CSRs
      expect_trap(rvv::vwaddu_vv(24, 8, 16));
      expect_trap(rvv::vwmul_vv(24, 8, 16));
      expect_trap(rvv::vfwadd_vv(24, 8, 16));
      expect_trap(rvv::vnsrl_wv(24, 8, 16));
      expect_trap(rvv::vsaddu_vv(24, 8, 16));
      expect_trap(rvv::csrr(6, CsrVxrm));
      expect_trap(rvv::csrr(6, CsrVxsat));
      expect_trap(rvv::csrr(6, CsrVcsr));
      expect_trap(rvv::csrwi(CsrVxrm, 1));

      // Division and square root
      expect_trap(rvv::vdivu_vv(24, 8, 16));
      expect_trap(rvv::vdiv_vx(24, 8, 14), 3);
      expect_trap(rvv::vfdiv_vv(24, 8, 16));
      expect_trap(rvv::vfsqrt_v(24, 8));

      // Misaligned groups in each cross-lane class
      expect_trap(rvv::vmseq_vv(4, 9, 16));
      expect_trap(rvv::vred_vs(F6Redsum, 4, 9, 16));
      expect_trap(rvv::vrgather_vv(25, 8, 16));
      expect_trap(rvv::vrgather_vi(24, 9, 1));
      expect_trap(rvv::vcompress_vm(25, 8, 4));
      expect_trap(rvv::vmerge_vvm(24, 8, 17));
      expect_trap(rvv::vmv_nr_r(2, 9, 16));
      expect_trap(rvv::vmv_nr_r(4, 8, 18));
      expect_trap(rvv::vadd_vv(3, 8, 16));

      // Masked work writing v0, where only compares and reductions may
      expect_trap(rvv::vadd_vv(0, 8, 16, 0));
      expect_trap(rvv::vmerge_vim(0, 8, 3));
      expect_trap(rvv::vrgather_vv(0, 8, 16, 0));

      // Gathers over their own sources
      expect_trap(rvv::vrgather_vv(8, 8, 16));
      expect_trap(rvv::vrgather_vv(16, 8, 16, 0));
      expect_trap(rvv::vrgather_vx(8, 8, 14), 1);

      // Encodings RVV reserves
      expect_trap(rvv::opv(F6Mand, Opmvv, 3, 1, 2, 1'b0));
      expect_trap(rvv::opv(F6Compress, Opmvv, 24, 8, 4, 1'b0));
      expect_trap(rvv::opv(F6Wxunary0, Opmvx, 5, 3, 14, 1'b1), 7);
      expect_trap(rvv::vmcmp(F6Msgt, Opivv, 4, 8, 16));
      expect_trap(rvv::vmcmp(F6Msltu, Opivi, 4, 8, 3));
      expect_trap(rvv::vmv_nr_r(3, 8, 16));
      expect_trap(rvv::opv(F6Mvnr, Opivi, 8, 16, 1, 1'b0));

      // Reserved rounding modes on FP cross-lane work
      expect_trap(rvv::vmcmp(F6Mfeq, Opfvv, 4, 8, 16), 0, 5);
      expect_trap(rvv::vfred_vs(F6Fredosum, 4, 8, 16), 0, 7);
      expect_trap(rvv::vfmv_f_s(6, 8), 0, 6);

      // FP16, reserved and fractional LMUL all set vill, and then everything traps
      for (int k = 0; k < 3; k++) begin
        int sews [3] = '{16, 64, 32};
        int lmuls[3] = '{1, 3, -2};
        add(0, rvv::vsetvli(5, 10, sews[k], lmuls[k]), 8);
        expect_trap(rvv::vfadd_vv(24, 8, 16));
        expect_trap(rvv::vmseq_vv(4, 8, 16));
        expect_trap(rvv::vred_vs(F6Redsum, 4, 8, 16));
        expect_trap(rvv::vfred_vs(F6Fredosum, 4, 8, 16));
        expect_trap(rvv::vmv_s_x(4, 14), 5);
        expect_trap(rvv::vcpop_m(6, 4));
        expect_trap(rvv::vfmv_f_s(6, 8));
        expect_trap(rvv::vmv_nr_r(1, 4, 8));
        expect_trap(rvv::vrgather_vi(24, 8, 1));
      end

      // The context goes on with legal cross-lane work
      set_vtype(64, 2, vlmax(64, 2) - 1);
      add(0, rvv::vred_vs(F6Redsum, 4, 8, 16));
      keep_regs(4, 1);
      set_vtype(32, 1, 11);
      add(0, rvv::vmcmp(F6Mflt, Opfvv, 4, 8, 16));
      keep_regs(4, 1);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // Random streams over the whole subset on every context, or without vcompress
  class sph_test_xlu_random extends sph_test_random_stream;
    bit with_compress;

    function new(string name, virtual sph_tb_if vif, bit with_compress);
      super.new(name, vif);
      arith_extended_legal = 1;
      this.with_compress   = with_compress;
    endfunction

    virtual function void build();
      model.xlu_extended_legal = 1;
      model.fred_flags_checked = FredFlagsChecked;
      progs.xlu_extended_legal = 1;
      progs.compress_legal = with_compress;
      super.build();
    endfunction
  endclass

  // Short reductions of one context beside a long ordered sum of another
  class sph_test_xlu_latency extends sph_test_xlu;
    int short_ctx = 1;
    int long_ctx = 0;
    int short_count = 12;
    int long_sums = 3;
    longint unsigned accept_cycle[$];
    longint unsigned long_start = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned long_base = ctx_base(long_ctx);
      longint unsigned short_base = ctx_base(short_ctx);
      start_xlu(long_base);
      watchdog.limit = 2_000_000;
      use_ctx(short_ctx, short_base, short_base + WinSize);
      foreach (cores[c]) begin
        cores[c].gap_pct = 0;
        cores[c].cmpl_ready_pct = 100;
      end

      // The long context sums FP32 at LMUL 8 in element order
      preload_fp(long_base + 64'h1000, 32, vlmax(32, 8));
      add(long_ctx, rvv::vsetvli(5, 10, 32, 8), vlmax(32, 8));
      add(long_ctx, rvv::vle(32, 8, 11), long_base + 64'h1000);
      add(long_ctx, rvv::vle(32, 16, 11), long_base + 64'h1000);
      for (int k = 0; k < long_sums; k++)
      add(long_ctx, rvv::vfred_vs(F6Fredosum, 24 + k, 8, 16), 0, 0, 0, k % 5);
      add_dump(long_ctx, long_base + WinSize - dump_bytes());

      // The short context loads its operands before any is timed
      preload_bytes(short_base + 64'h1000, group_bytes(2));
      add(short_ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(short_ctx, rvv::vle(64, 8, 11), short_base + 64'h1000);
      add(short_ctx, rvv::vle(64, 9, 11), short_base + 64'h1000 + group_bytes(1));
    endfunction

    task watch_accepts();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.core_vpu_issue_valid[short_ctx] &&
            vif.vpu_core_issue_ready[short_ctx])
          accept_cycle.push_back(sph_tb_log::cycle);
        if (vif.rst_n === 1'b1 && long_start == 0 && vif.core_vpu_issue_valid[long_ctx] &&
            vif.vpu_core_issue_ready[long_ctx] &&
            vif.core_vpu_issue[long_ctx].insn[31:26] == F6Fredosum &&
            vif.core_vpu_issue[long_ctx].insn[14:12] == Opfvv)
          long_start = sph_tb_log::cycle;
        @(posedge vif.clk);
      end
    endtask

    // Issue one short reduction at a time and return its completion latency
    task time_one(int number, output longint unsigned latency);
      int index = cores[short_ctx].prog.size();
      add(short_ctx, rvv::vred_vs(F6Redsum, 10 + number % 8, 8, 9));
      while (!cores[short_ctx].done()) @(posedge vif.clk);
      latency = cores[short_ctx].resp_cycle[index] - accept_cycle[index];
    endtask

    virtual task body();
      longint unsigned alone = 0;
      longint unsigned loaded = 0;
      longint unsigned bound;
      longint unsigned latency;

      fork
        watch_accepts();
      join_none
      cores[short_ctx].go = 1;
      while (!cores[short_ctx].done()) @(posedge vif.clk);

      // Unloaded latency
      for (int k = 0; k < short_count; k++) begin
        time_one(k, latency);
        if (latency > alone) alone = latency;
      end
      // Allow one cycle per read step of a one-register reduction: its start
      // value, four source rows and four old rows
      bound = alone + 9;
      sph_tb_log::info($sformatf(
                       "short reduction alone: %0d cycles at most, bound beside the ordered sum %0d",
                       alone,
                       bound
                       ));

      // Loaded latency, once the long context's operands have arrived
      cores[long_ctx].go = 1;
      while (long_start == 0 || cores[long_ctx].responses < 3) @(posedge vif.clk);
      wait_cycles(20);
      for (int k = 0; k < short_count; k++) begin
        time_one(k, latency);
        sph_tb_log::info($sformatf(
                         "short reduction %0d beside the ordered sum: %0d cycles", k, latency));
        if (latency > loaded) loaded = latency;
      end
      if (cores[long_ctx].responses >= 3 + long_sums)
        sph_tb_log::fail("the ordered sums finished before the short reductions did");
      if (loaded > bound)
        sph_tb_log::fail($sformatf(
                         "short reduction took %0d cycles beside the ordered sum, bound %0d (alone %0d)",
                         loaded,
                         bound,
                         alone
                         ));
      sph_tb_log::info(
          $sformatf("short reductions: %0d cycles alone, %0d beside the ordered sum", alone, loaded
          ));
      wait_cores();
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_xlu_compare compare;
    sph_test_xlu_merge_mask merge_mask;
    sph_test_xlu_reduce reduce;
    sph_test_xlu_gather gather;
    sph_test_xlu_scalar scalar;
    sph_test_xlu_fredosum fredosum;
    sph_test_xlu_illegal illegal;
    sph_test_xlu_random random;
    sph_test_xlu_latency latency;
    case (name)
      "xlu_compare": begin
        compare = new(name, vif);
        return compare;
      end
      "xlu_merge": begin
        merge_mask = new(name, vif, 1);
        return merge_mask;
      end
      "xlu_mask_moves": begin
        merge_mask = new(name, vif, 0);
        return merge_mask;
      end
      "xlu_reduce": begin
        reduce = new(name, vif);
        return reduce;
      end
      "xlu_gather": begin
        gather = new(name, vif, 0);
        return gather;
      end
      "xlu_compress": begin
        gather = new(name, vif, 1);
        return gather;
      end
      "xlu_scalar": begin
        scalar = new(name, vif);
        return scalar;
      end
      "xlu_fredosum_exact": begin
        fredosum = new(name, vif);
        return fredosum;
      end
      "xlu_illegal": begin
        illegal = new(name, vif);
        return illegal;
      end
      "xlu_random": begin
        random = new(name, vif, 1);
        return random;
      end
      "xlu_random_no_compress": begin
        random = new(name, vif, 0);
        return random;
      end
      "xlu_redsum_latency": begin
        latency = new(name, vif);
        return latency;
      end
      default: return null;
    endcase
  endfunction

endpackage
