// Precise memory fault tests

package sph_tests_fault_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;
  import sph_tests_mem_pkg::*;

  typedef sph_ref_progs rvv;

  // Elements of a store that is planned to trap, in element order
  class sph_store_trap_check;
    string name;
    int size;
    longint unsigned elems[$];
    longint unsigned addrs[$];
    bit active[$];
  endclass

  // Strided and indexed stores faulting on the window part way through, resumed from vstart
  class sph_test_store_window extends sph_mem_fault_test;
    localparam int DrainLimit = 4000;
    localparam longint unsigned DestArea = 64'h2_0000;
    localparam longint unsigned MaskArea = 64'h4_0000;
    localparam longint unsigned FirstBound = 64'hA_0000;

    sph_store_trap_check checks[$];
    longint unsigned bound;
    longint unsigned dest_next;
    longint unsigned mask_next;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    static function longint unsigned page_after(longint unsigned addr);
      return ((addr + 64'hFFF) & ~64'hFFF) + 64'h4000;
    endfunction

    // Write a mask register image of its own and load it into v0
    function void add_mask_load(ref bit bits[$]);
      longint unsigned addr = mask_next;
      mask_next += Vlen / 8;
      for (int b = 0; b < Vlen / 8; b++) begin
        byte unsigned value;
        value = 0;
        for (int i = 0; i < 8; i++) if (b * 8 + i < bits.size() && bits[b*8+i]) value[i] = 1'b1;
        preload8(addr + b, value);
      end
      add(0, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(0, rvv::vle(64, 0, 11), addr);
    endfunction

    static function void random_mask(longint unsigned count, ref bit bits[$]);
      bits.delete();
      for (longint unsigned i = 0; i < count; i++) bits.push_back($urandom_range(3, 0) != 0);
    endfunction

    // Strided store whose first active element at or past the bound faults
    function void add_strided(int sew, int lmul, int stride_elems, bit masked);
      sph_store_trap_check check = new();
      longint unsigned count = vlmax(sew, lmul);
      int size = sew / 8;
      longint unsigned stride = longint'(stride_elems * size);
      longint unsigned first_out = count * 5 / 8 + 1;
      longint unsigned start = bound - first_out * stride;
      longint unsigned fault = first_out;
      longint unsigned new_bound;
      bit bits[$];

      // Mask off the first element past the bound, so the next one faults
      if (masked) begin
        random_mask(count, bits);
        bits[first_out] = 1'b0;
        bits[first_out+1] = 1'b1;
        fault = first_out + 1;
        add_mask_load(bits);
      end
      preload_bytes(start, count * stride + 64);
      new_bound  = page_after(start + count * stride);
      check.name = $sformatf("%svsse%0d LMUL %0d", masked ? "masked " : "", sew, lmul);
      check.size = size;
      for (longint unsigned i = 0; i < count; i++) begin
        check.elems.push_back(i);
        check.addrs.push_back(start + i * stride);
        check.active.push_back(!masked || bits[i]);
      end
      checks.push_back(check);
      sph_tb_log::info($sformatf(
                       "%s, vl %0d, stride %0d at 0x%0h, window fault at element %0d",
                       check.name,
                       count,
                       stride,
                       start,
                       fault
                       ));

      add(0, rvv::vsetvli(5, 10, sew, lmul), count);
      add(0, rvv::vsse(sew, StoreReg, 11, 12, !masked), start, stride);
      plan(CauseStoreAccess, fault, 0, new_bound, 1);
      bound = new_bound;
    endfunction

    // Indexed store with one index past the bound, or one misaligned index
    function void add_indexed(bit ordered, int index_eew, int sew, int lmul, bit masked,
                              bit misaligned);
      sph_store_trap_check check = new();
      longint unsigned count = vlmax(sew, lmul);
      int size = sew / 8;
      longint unsigned dest = dest_next;
      longint unsigned fault = longint'($urandom_range(int'(count * 3 / 4), int'(count / 4)));
      longint unsigned far = bound + 64'h100;
      longint unsigned offsets[$];
      longint unsigned slots[$];
      longint unsigned new_bound = misaligned ? bound : page_after(far + 64);
      bit bits[$];
      string form;

      // Distinct slots in a fresh area, then the faulting index
      for (longint unsigned i = 0; i < 2 * count; i++) slots.push_back(i);
      for (int i = int'(2 * count) - 1; i > 0; i--) begin
        int j;
        longint unsigned swap;
        j = $urandom_range(i, 0);
        swap = slots[i];
        slots[i] = slots[j];
        slots[j] = swap;
      end
      for (longint unsigned i = 0; i < count; i++) offsets.push_back(slots[i] * size);
      if (misaligned) offsets[fault] = 2 * count * size + 64'(size / 2);
      else offsets[fault] = far - dest;
      dest_next = (dest + (2 * count + 2) * size + 63) & ~64'd63;
      preload_bytes(dest, (2 * count + 2) * size);
      preload_bytes(far, 64);

      // A masked-off element below the fault points far outside the window and never faults
      if (masked) begin
        longint unsigned hidden = longint'($urandom_range(int'(fault) - 1, 0));
        random_mask(count, bits);
        bits[fault] = 1'b1;
        bits[hidden] = 1'b0;
        offsets[hidden] = 64'h10_0000_0000;
        add_mask_load(bits);
      end
      add_index_load(0, IndexReg, index_eew, offsets);

      form =
          $sformatf("%s%s%0d", masked ? "masked " : "", ordered ? "vsoxei" : "vsuxei", index_eew);
      check.name = $sformatf("%s SEW %0d LMUL %0d", form, sew, lmul);
      check.size = size;
      for (longint unsigned i = 0; i < count; i++) begin
        check.elems.push_back(i);
        check.addrs.push_back(dest + offsets[i]);
        check.active.push_back(!masked || bits[i]);
      end
      checks.push_back(check);
      sph_tb_log::info($sformatf(
                       "%s, vl %0d, %s fault at element %0d",
                       check.name,
                       count,
                       misaligned ? "misaligned" : "window",
                       fault
                       ));

      add(0, rvv::vsetvli(5, 10, sew, lmul), count);
      add(0, ordered ? rvv::vsoxei(index_eew, StoreReg, 11, IndexReg, !masked) : rvv::vsuxei(
          index_eew, StoreReg, 11, IndexReg, !masked), dest);
      if (misaligned) begin
        plan(CauseStoreMisaligned, fault, 0, 0, 0);
        add(0, rvv::csrw(CsrVstart, 14), 0);
      end else begin
        plan(CauseStoreAccess, fault, 0, new_bound, 1);
        bound = new_bound;
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      bound = base + FirstBound;
      dest_next = base + DestArea;
      mask_next = base + MaskArea;
      use_ctx(0, base, bound);
      set_latency(40, 160);
      cores[0].max_shadow = 4;
      cores[0].min_shadow = 1;
      add_register_init(0);

      add_strided(64, 8, 3, 0);
      add_strided(32, 1, 2, 0);
      add_strided(64, 1, 1, 0);
      add_strided(32, 4, 5, 1);

      add_indexed(0, 32, 64, 1, 0, 0);
      add_indexed(1, 32, 64, 8, 1, 0);
      add_indexed(0, 64, 32, 1, 1, 0);
      add_indexed(1, 64, 64, 8, 0, 0);
      add_indexed(1, 32, 32, 1, 1, 0);
      add_indexed(0, 32, 64, 8, 0, 0);
      add_indexed(0, 64, 64, 8, 1, 0);
      add_indexed(1, 64, 64, 1, 0, 0);
      add_indexed(0, 64, 64, 2, 0, 1);
      add_dump(0, base + 64'h9_0000);
    endfunction

    function int unwritten(sph_store_trap_check check, longint unsigned vstart);
      int count = 0;
      foreach (check.addrs[i]) begin
        if (check.elems[i] >= vstart || !check.active[i]) continue;
        for (int k = 0; k < check.size; k++) begin
          if (mem.read(check.addrs[i] + k) != model.mem_read(check.addrs[i] + k)) count++;
        end
      end
      return count;
    endfunction

    // Wait for the part below the fault to drain, then check that nothing at or above it moved
    task check_memory(sph_store_trap_check check, longint unsigned vstart);
      int waited = 0;
      int below = 0;
      int above = 0;
      while (unwritten(
          check, vstart
      ) != 0) begin
        @(posedge vif.clk);
        waited++;
        if (waited > DrainLimit) begin
          sph_tb_log::fail($sformatf(
                           "%s: %0d bytes below element %0d not written %0d cycles after the trap",
                           check.name,
                           unwritten(
                               check, vstart
                           ),
                           vstart,
                           DrainLimit
                           ));
        end
      end
      wait_quiet();
      foreach (check.addrs[i]) begin
        bit low;
        low = check.elems[i] < vstart && check.active[i];
        for (int k = 0; k < check.size; k++) begin
          longint unsigned a;
          a = check.addrs[i] + k;
          if (!low && mem.writes_of(a) != 0)
            sph_tb_log::fail($sformatf(
                             "%s: byte 0x%0h of element %0d written, but the trap is at element %0d",
                             check.name,
                             a,
                             check.elems[i],
                             vstart
                             ));
          if (check.active[i] && mem.read(a) != model.mem_read(a))
            sph_tb_log::fail($sformatf(
                             "%s: byte 0x%0h of element %0d is 0x%02h, expected 0x%02h",
                             check.name,
                             a,
                             check.elems[i],
                             mem.read(
                                 a
                             ),
                             model.mem_read(
                                 a
                             )
                             ));
        end
        if (low) below++;
        else if (check.active[i]) above++;
      end
      sph_tb_log::info($sformatf(
                       "%s: %0d elements below %0d written, %0d active elements from it untouched",
                       check.name,
                       below,
                       vstart,
                       above
                       ));
    endtask

    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      if (checks.size() == 0) begin
        sph_tb_log::fail($sformatf("unplanned trap of #%0d", index));
      end else begin
        sph_store_trap_check check = checks.pop_front();
        if (!dry()) check_memory(check, res.vstart);
      end
      super.on_trap(ctx, index, res, resume);
    endtask
  endclass

  // A bus error on a line that returns after the higher rows of the same load
  class sph_test_load_error_late extends sph_mem_fault_test;
    localparam int HoldCycles = 400;
    localparam int Count = 64;

    longint unsigned held_line;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base + TableArea;
      int lmul = Count * 64 / Vlen;
      if (lmul < 1) lmul = 1;
      use_ctx(0, base, base + WinSize);
      set_latency(40, 120);
      preload_bytes(src, 64'h1000);
      add_register_init(0);

      // Line 0 is held until every other line has returned, and line 1 returns SLVERR
      held_line = src;
      add_read_error(src + LineBytes, AxiRespSlverr);
      sph_tb_log::info(
          $sformatf("vle64 of %0d elements at LMUL %0d, line 0 held, SLVERR on line 1", Count, lmul
          ));
      add(0, rvv::vsetvli(5, 10, 64, lmul), Count);
      add(0, rvv::vle(64, DataReg, 11), src);
      plan(CauseLoadAccess, LineBytes / 8, src + LineBytes, 0, 0);

      // vstart is still 8, so this stores exactly the elements that must keep their old values
      add(0, rvv::vse(64, DataReg, 11), take_out(0, Count * 8));
      add(0, rvv::vse(64, DataReg, 11), take_out(0, Count * 8));

      // Run the load again from element 8 to the end
      add(0, rvv::csrw(CsrVstart, 14), LineBytes / 8);
      add(0, rvv::vle(64, DataReg, 11), src);
      add(0, rvv::vse(64, DataReg, 11), take_out(0, Count * 8));
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    virtual task body();
      ports[port_of(held_line)].hold_line(held_line, 0);
      start_cores();
      fork
        begin
          while (ports[port_of(held_line)].held_count(held_line, 0) == 0) @(posedge vif.clk);
          sph_tb_log::info($sformatf("line 0x%0h held", held_line));
          wait_cycles(HoldCycles);
          ports[port_of(held_line)].release_line(held_line, 0);
          sph_tb_log::info("held line released");
        end
      join_none
      wait_cores();
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_store_window store_window;
    sph_test_load_error_late load_error_late;
    case (name)
      "mem_store_window": begin
        store_window = new(name, vif);
        return store_window;
      end
      "mem_load_error_late": begin
        load_error_late = new(name, vif);
        return load_error_late;
      end
      default: return null;
    endcase
  endfunction

endpackage
