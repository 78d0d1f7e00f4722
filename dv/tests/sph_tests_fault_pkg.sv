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

  // vlm.v and vsm.v from the first and last bytes of a line
  class sph_test_mask_offsets extends sph_mem_fault_test;
    localparam longint unsigned FaultArea = 64'hA_0000;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      xlu_extended_legal = 1;
    endfunction

    static function longint unsigned line_of(longint unsigned addr);
      return addr & ~64'(LineBytes - 1);
    endfunction

    static function longint unsigned max_mask_bytes();
      return vlmax(32, 8) / 8;
    endfunction

    // A vl at SEW 32 and LMUL 8 that is not a multiple of 8 and covers at least min_bytes bytes
    static function longint unsigned mask_vl(longint unsigned min_bytes);
      int top = int'(max_mask_bytes()) - 1;
      int bottom = int'(min_bytes) - 1;
      if (bottom > top) bottom = top;
      return 8 * longint'($urandom_range(top, bottom)) + longint'($urandom_range(7, 1));
    endfunction

    // Load a mask, combine it at once and store it from the same offset
    function void add_mask_case(int index, longint unsigned addr, longint unsigned vl,
                                longint unsigned vstart);
      int vd = 1 + index % 7;
      longint unsigned out = take_out(0, 256) + addr % LineBytes;
      sph_tb_log::info($sformatf(
                       "vlm.v v%0d at line offset %0d, vl %0d (%0d bytes), vstart %0d",
                       vd,
                       addr % LineBytes,
                       vl,
                       (vl + 7) / 8,
                       vstart
                       ));
      add(0, rvv::vsetvli(5, 10, 32, 8), vl);
      if (vstart != 0) add(0, rvv::csrw(CsrVstart, 14), vstart);
      add(0, rvv::vlm(vd, 11), addr);
      add(0, rvv::vmand_mm(16 + index % 8, vd, 24 + index % 8));
      if (vstart != 0) add(0, rvv::csrw(CsrVstart, 14), vstart);
      add(0, rvv::vsm(vd, 11), out);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base + TableArea;
      int offsets[8] = '{0, 1, 2, 3, 60, 61, 62, 63};
      int index = 0;
      longint unsigned first_fault_addr = base + FaultArea + 64'h100 + 1;
      longint unsigned second_fault_addr = base + FaultArea + 64'h1000 + 62;
      longint unsigned first_vl = mask_vl(12);
      longint unsigned second_vl = mask_vl(12);
      longint unsigned first_fault = 4 * longint'($urandom_range(
          int'((first_vl + 7) / 8 - 1) / 4, 1
      ));
      longint unsigned second_fault = 8;
      longint unsigned error_addr;
      longint unsigned vl;

      // The window ends inside the body of the first faulting load
      use_ctx(0, base, first_fault_addr + first_fault);
      set_latency(40, 200);
      cores[0].max_shadow   = 4;
      cores[0].min_shadow   = 1;
      cores[0].unbuilt_note = "vlm.v from an address that is not a multiple of 4 is not built";
      preload_bytes(src, 64'h1000);
      preload_bytes(base + FaultArea, 64'h2000);
      add_register_init(0);

      // Every offset, half of them from a vstart above 0
      foreach (offsets[i]) begin
        int offset = offsets[i];
        longint unsigned reach = longint'(LineBytes - offset + 1);
        longint unsigned vstart;
        vl = mask_vl(reach <= max_mask_bytes() ? reach : 2);
        vstart = (i % 2 == 1) ? longint'($urandom_range(int'((vl + 7) / 8) - 1, 1)) : 0;
        add_mask_case(index++, src + i * 64'h100 + offset, vl, vstart);
      end

      // SLVERR on the second line, from vstart 0 and from vstart 2
      error_addr = src + 64'h900 + 61;
      vl = mask_vl(8);
      add_read_error(line_of(error_addr) + LineBytes, AxiRespSlverr);
      add_mask_case(index++, error_addr, vl, 0);
      plan(CauseLoadAccess, 3, line_of(error_addr) + LineBytes, 0, 1);
      error_addr = src + 64'hA00 + 60;
      vl = mask_vl(8);
      add_read_error(line_of(error_addr) + LineBytes, AxiRespSlverr);
      add_mask_case(index++, error_addr, vl, 2);
      plan(CauseLoadAccess, 4, line_of(error_addr) + LineBytes, 0, 1);

      // Window faults in the body, each resumed once the bound has grown
      add_mask_case(index++, first_fault_addr, first_vl, 0);
      plan(CauseLoadAccess, first_fault, 0, second_fault_addr + second_fault, 1);
      add_mask_case(index++, second_fault_addr, second_vl, 1);
      plan(CauseLoadAccess, second_fault, 0, base + WinSize, 1);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction
  endclass

  // vs4r.v and vs8r.v faulting past the largest element index, resumed from the byte vstart
  class sph_test_whole_store_vstart extends sph_mem_fault_test;
    localparam int DrainLimit = 4000;
    localparam longint unsigned StoreArea = 64'hA_0000;

    longint unsigned group_addr[$];
    longint unsigned group_size[$];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // A byte past the first fault_regs registers, on a word boundary but not a line boundary
    static function longint unsigned fault_byte(int fault_regs);
      longint unsigned reg_bytes = group_bytes(1);
      longint unsigned offset;
      do
      offset = 4 * longint'($urandom_range(int'(reg_bytes / 4) - 1, 1));
      while (offset % LineBytes == 0);
      return fault_regs * reg_bytes + offset;
    endfunction

    // Store a group that faults, read vstart back and issue the store again from it
    function void add_store(int count, int vreg, longint unsigned addr, longint unsigned fault,
                            longint unsigned next_bound);
      sph_tb_log::info(
          $sformatf(
          "vs%0dr.v v%0d of %0d bytes faulting at byte %0d", count, vreg, group_bytes(count), fault
          ));
      preload_bytes(addr, group_bytes(count));
      group_addr.push_back(addr);
      group_size.push_back(group_bytes(count));
      add(0, rvv::vsr(count, vreg, 11), addr);
      plan(CauseStoreAccess, fault, 0, next_bound, 0);
      add(0, rvv::csrr(6, CsrVstart));
      add(0, rvv::vsr(count, vreg, 11), addr);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned first = base + StoreArea;
      longint unsigned second = first + 64'h2000;
      longint unsigned third = first + 64'h4000;
      longint unsigned fault4 = fault_byte(2);
      longint unsigned fault8 = fault_byte(5);
      longint unsigned fault8_low = fault_byte(3);
      use_ctx(0, base, first + fault4);
      set_latency(40, 160, 60, 300);
      cores[0].max_shadow = 4;
      cores[0].min_shadow = 2;
      add_register_init(0);
      add(0, rvv::vsetvli(5, 10, 64, 1), 7);

      add_store(4, 4, first, fault4, second + fault8);
      add(0, rvv::vadd_vv(12, 4, 4));
      add_store(8, 8, second, fault8, third + fault8_low);
      add(0, rvv::vadd_vv(20, 8, 12));
      add_store(8, 16, third, fault8_low, base + WinSize);
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    function longint unsigned unwritten(longint unsigned addr, longint unsigned fault);
      longint unsigned count = 0;
      for (longint unsigned b = 0; b < fault; b++)
      if (mem.read(addr + b) != model.mem_read(addr + b)) count++;
      return count;
    endfunction

    // Wait for the bytes below the fault, then check that nothing from it on was written
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      longint unsigned addr;
      longint unsigned size;
      int waited = 0;
      int above = 0;
      if (group_addr.size() == 0) sph_tb_log::fail($sformatf("unplanned trap of #%0d", index));
      addr = group_addr.pop_front();
      size = group_size.pop_front();
      if (!dry()) begin
        while (unwritten(
            addr, res.vstart
        ) != 0) begin
          @(posedge vif.clk);
          waited++;
          if (waited > DrainLimit)
            sph_tb_log::fail($sformatf(
                             "%0d bytes below byte %0d at 0x%0h not written %0d cycles after the trap",
                             unwritten(
                                 addr, res.vstart
                             ),
                             res.vstart,
                             addr,
                             DrainLimit
                             ));
        end
        wait_quiet();
        for (longint unsigned b = res.vstart; b < size; b++)
        if (mem.writes_of(addr + b) != 0) above++;
        if (above != 0)
          sph_tb_log::fail($sformatf(
                           "%0d bytes at or above byte %0d of the group at 0x%0h written before the resume",
                           above,
                           res.vstart,
                           addr
                           ));
        sph_tb_log::info(
            $sformatf(
            "group at 0x%0h: %0d bytes below the fault written, none above", addr, res.vstart));
      end
      super.on_trap(ctx, index, res, resume);
    endtask
  endclass

  // Stores that passed their check drain whole after the window shrinks
  class sph_test_store_window_lowered extends sph_mem_fault_test;
    localparam int CommitLimit = 20000;
    localparam longint unsigned BoundArea = 64'hB_8000;

    longint unsigned new_bound;
    longint unsigned later_fault;
    longint unsigned later_offsets[$];
    longint unsigned index_base;
    int last_checked;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    static function void shuffle(ref longint unsigned values[$]);
      for (int i = values.size() - 1; i > 0; i--) begin
        int j = $urandom_range(i, 0);
        longint unsigned swap = values[i];
        values[i] = values[j];
        values[j] = swap;
      end
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned reg_bytes = group_bytes(1);
      longint unsigned count = vlmax(64, 1);
      longint unsigned stride = reg_bytes + 64;
      longint unsigned strided_start;
      longint unsigned below_start;
      longint unsigned above_start;
      longint unsigned below[$];
      longint unsigned above[$];
      longint unsigned offsets[$];
      longint unsigned rest[$];

      // The new bound cuts every store. The unit-stride store sits in a gap of the strided one,
      // and the indexed stores use the gaps beside it, so no byte is stored twice.
      new_bound = base + BoundArea + 8 * longint'($urandom_range(31, 1));
      strided_start = new_bound - reg_bytes / 2 - 32 - (count / 2) * stride;
      below_start = new_bound - reg_bytes / 2 - 32 - stride + 8;
      above_start = new_bound + reg_bytes / 2 + 40;
      index_base = new_bound - 2 * reg_bytes - 256;
      for (longint unsigned i = 0; i < (stride - 8) / 8; i++) begin
        below.push_back(below_start + 8 * i);
        above.push_back(above_start + 8 * i);
      end
      shuffle(below);
      shuffle(above);

      use_ctx(0, base, base + 64'hC_0000);
      set_latency(40, 120, 150, 300);
      cores[0].max_shadow = 3;
      cores[0].min_shadow = 1;
      preload_bytes(strided_start - 64, count * stride + 128);
      add_register_init(0);

      // Indices of the first indexed store, half on each side of the new bound
      for (longint unsigned i = 0; i < count / 2; i++) begin
        offsets.push_back(below.pop_front() - index_base);
        offsets.push_back(above.pop_front() - index_base);
      end
      shuffle(offsets);
      add_index_load(0, IndexReg, 64, offsets);

      // Indices of the later one, below the bound up to the fault, then past it, then mixed
      later_fault = longint'($urandom_range(int'(count / 2) - 1, 1));
      for (longint unsigned i = 0; i < later_fault; i++)
      later_offsets.push_back(below.pop_front() - index_base);
      later_offsets.push_back(above.pop_front() - index_base);
      foreach (below[i]) rest.push_back(below[i]);
      foreach (above[i]) rest.push_back(above[i]);
      shuffle(rest);
      while (later_offsets.size() < count) later_offsets.push_back(rest.pop_front() - index_base);
      add_index_load(0, IndexReg + 2, 64, later_offsets);

      sph_tb_log::info($sformatf(
                       "vsuxei64, vsse64 (stride %0d) and vse64 at VLMAX %0d around 0x%0h",
                       stride,
                       count,
                       new_bound
                       ));
      add(0, rvv::vsetvli(5, 10, 64, 1), count);
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), index_base);
      add(0, rvv::vsse(64, StoreReg + 1, 11, 12), strided_start, stride);
      add(0, rvv::vse(64, StoreReg + 2, 11), new_bound - reg_bytes / 2);
      last_checked = cores[0].prog.size() - 1;
    endfunction

    function bit aw_waiting();
      foreach (ports[p]) if (vif.vpu_mem_aw_valid[p] === 1'b1) return 1;
      return 0;
    endfunction

    virtual task body();
      int waited = 0;

      // Hold AW from the start so that no store drains before the window moves
      foreach (ports[p]) ports[p].aw_blocked = 1;
      start_cores();
      while (!cores[0].resp_cycle.exists(
          last_checked
      )) begin
        @(posedge vif.clk);
        waited++;
        if (waited > CommitLimit)
          sph_tb_log::fail($sformatf(
                           "the three stores did not commit within %0d cycles with AW held: %s",
                           CommitLimit,
                           outstanding()
                           ));
      end
      sph_tb_log::info("the three stores have committed and none has drained");
      if (total_writes() != 0) sph_tb_log::fail("a write burst was accepted while AW was held");
      waited = 0;
      while (!aw_waiting()) begin
        @(posedge vif.clk);
        waited++;
        if (waited > CommitLimit) sph_tb_log::fail("no committed store offers a burst on AW");
      end

      // Lower the bound under part of every store, then let them drain
      set_window(0, win_base[0], new_bound);
      sph_tb_log::info($sformatf("window bound lowered to 0x%0h, AW released", new_bound));
      foreach (ports[p]) ports[p].aw_blocked = 0;

      // A store issued now is checked against the new bound
      sph_tb_log::info(
          $sformatf("vsuxei64 issued after the window write, fault at element %0d", later_fault));
      add(0, rvv::vsuxei(64, StoreReg + 3, 11, IndexReg + 2), index_base);
      plan(CauseStoreAccess, later_fault, 0, win_base[0] + WinSize, 1);
      add_dump(0, win_base[0] + WinSize - dump_bytes());
      wait_cores();
    endtask

    virtual task final_checks();
      super.final_checks();
      if (vif.vpu_core_error[0] !== 1'b0) sph_tb_log::fail("imprecise store error raised");
      apb.check(ctx_reg(0, 12'h40), 32'h0, 32'h1);
      sph_tb_log::info("no imprecise store error");
    endtask
  endclass

  // A read error on a line of a lower row that returns after the lines of the higher rows
  class sph_test_load_error_rows extends sph_mem_fault_test;
    localparam int HoldLimit = 20000;

    longint unsigned load_start[2];
    longint unsigned load_bytes[2];
    longint unsigned error_line[2];
    bit served[2];

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
      arith_extended_legal = 1;
    endfunction

    static function longint unsigned line_of(longint unsigned addr);
      return addr & ~64'(LineBytes - 1);
    endfunction

    static function int port_of(longint unsigned addr);
      return int'((addr / InterleaveBytes) % NumPorts);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned src = base + TableArea;
      longint unsigned reg_bytes = group_bytes(1);
      use_ctx(0, base, base + WinSize);
      set_latency(40, 120);
      cores[0].max_shadow = 3;
      cores[0].min_shadow = 3;
      preload_fp(src, 64, (64'h2000 + 256 + group_bytes(8)) / 8);
      add_register_init(0);

      // The error line is the last line of its chunk, so it is the last beat of its burst
      foreach (load_start[i]) begin
        int lmul = i == 0 ? 1 : 8;
        longint unsigned middle = i == 0 ? reg_bytes / 2 : 3 * reg_bytes + reg_bytes / 2;
        longint unsigned fault;
        load_start[i] = src + i * 64'h2000 + 160;
        load_bytes[i] = group_bytes(lmul);
        error_line[i] = ((load_start[i] + middle) & ~64'(InterleaveBytes - 1)) + InterleaveBytes -
            LineBytes;
        fault = (error_line[i] - load_start[i]) / 8;
        sph_tb_log::info($sformatf(
                         "vle64.v at LMUL %0d from 0x%0h, SLVERR on line 0x%0h at element %0d",
                         lmul,
                         load_start[i],
                         error_line[i],
                         fault
                         ));
        add_read_error(error_line[i], AxiRespSlverr);
        add(0, rvv::vsetvli(5, 10, 64, lmul), vlmax(64, lmul));
        add(0, rvv::vle(64, DataReg, 11), load_start[i]);
        add(0, rvv::vfmacc_vv(StoreReg, DataReg, IndexReg), 0, 0, 0, $urandom_range(4, 0));
        plan(CauseLoadAccess, fault, error_line[i], 0, 0);

        // Both groups from element 0, so the old values above the fault are compared
        add(0, rvv::csrw(CsrVstart, 0));
        add(0, rvv::vse(64, DataReg, 11), take_out(0, load_bytes[i]));
        add(0, rvv::vse(64, StoreReg, 11), take_out(0, load_bytes[i]));
      end
      add_dump(0, base + WinSize - dump_bytes());
    endfunction

    function bit line_pending(longint unsigned line);
      sph_tb_axi_port port = ports[port_of(line)];
      if (port.rd_cur != null && sph_tb_axi_port::covers(port.rd_cur.addr, port.rd_cur.beats, line))
        return 1;
      foreach (port.rd_wait[i])
      if (sph_tb_axi_port::covers(port.rd_wait[i].addr, port.rd_wait[i].beats, line)) return 1;
      return 0;
    endfunction

    task release_and_wait(longint unsigned line);
      ports[port_of(line)].release_line(line, 0);
      while (line_pending(line)) @(posedge vif.clk);
    endtask

    // Hold every line of a load until all are requested, then return them from the top down
    task serve_load(int which);
      longint unsigned lines[$];
      longint unsigned error_chunk = error_line[which] & ~64'(InterleaveBytes - 1);
      bit all_held = 0;
      int waited = 0;
      for (
          longint unsigned line = line_of(load_start[which]);
          line < load_start[which] + load_bytes[which];
          line += LineBytes
      )
        lines.push_back(line);
      while (!all_held) begin
        @(posedge vif.clk);
        all_held = 1;
        foreach (lines[i]) if (ports[port_of(lines[i])].held_count(lines[i], 0) == 0) all_held = 0;
        waited++;
        if (waited > HoldLimit)
          sph_tb_log::fail($sformatf(
                           "load at 0x%0h: not every line requested while the others were held",
                           load_start[which]
                           ));
      end
      foreach (lines[i]) ports[port_of(lines[i])].cancel_hold(lines[i], 0);
      sph_tb_log::info($sformatf(
                       "load at 0x%0h: all %0d lines held, returning them from the top",
                       load_start[which],
                       lines.size()
                       ));

      // Leave the chunk of the error line for last
      for (int i = lines.size() - 1; i >= 0; i--) begin
        if ((lines[i] & ~64'(InterleaveBytes - 1)) == error_chunk) continue;
        if (line_pending(lines[i])) release_and_wait(lines[i]);
      end
      release_and_wait(error_line[which]);
      foreach (lines[i]) if (line_pending(lines[i])) release_and_wait(lines[i]);
      sph_tb_log::info(
          $sformatf(
          "load at 0x%0h: line 0x%0h returned SLVERR last", load_start[which], error_line[which]));
      served[which] = 1;
    endtask

    virtual task body();
      foreach (load_start[i])
        for (
            longint unsigned line = line_of(load_start[i]);
            line < load_start[i] + load_bytes[i];
            line += LineBytes
        )
          ports[port_of(line)].hold_line(line, 0);
      start_cores();
      fork
        begin
          serve_load(0);
          serve_load(1);
        end
      join_none
      wait_cores();
    endtask

    // Skip the FMA as well, so that its destination must still hold the old values
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      super.on_trap(ctx, index, res, resume);
      resume = index + 2;
    endtask

    virtual task final_checks();
      super.final_checks();
      foreach (served[i])
        if (!served[i])
          sph_tb_log::fail($sformatf("load at 0x%0h was never served", load_start[i]));
    endtask
  endclass

  // Whole-register stores faulting at bytes past the largest SEW 32 element index, resumed
  class sph_test_whole_store_far_fault extends sph_mem_fault_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned first = take_out(0, group_bytes(8));
      longint unsigned second = take_out(0, group_bytes(4));
      longint unsigned first_fault = group_bytes(8) * 3 / 4 - 72;
      longint unsigned second_fault = group_bytes(4) * 3 / 4 + 4;
      use_ctx(0, base, first + first_fault);
      set_latency(40, 160, 60, 300);
      cores[0].max_shadow = 6;
      cores[0].min_shadow = 3;
      preload_bytes(first, group_bytes(8));
      preload_bytes(second, group_bytes(4));
      add_register_init(0);

      // Fault in the top register of v8, then resume once the bound covers it
      sph_tb_log::info($sformatf(
                       "vs8r.v v8 faulting at byte %0d of %0d, vs4r.v v20 at byte %0d of %0d",
                       first_fault,
                       group_bytes(
                           8
                       ),
                       second_fault,
                       group_bytes(
                           4
                       )
                       ));
      add(0, rvv::vsetvli(5, 10, 32, 1), 3);
      add(0, rvv::vsr(8, 8, 11), first);
      plan(CauseStoreAccess, first_fault, 0, second + second_fault, 1);

      // Younger work decoded before the trap, run again after the resume
      add(0, rvv::vadd_vv(16, 8, 8), 0);
      add(0, rvv::vsr(4, 20, 11), second);
      plan(CauseStoreAccess, second_fault, 0, base + WinSize, 1);
      add(0, rvv::vsr(1, 16, 11), take_out(0, group_bytes(1)));
      add_dump(0, base + WinSize - dump_bytes() - 64'h1000);
    endfunction
  endclass

  // Stores that passed the window check and drain after an APB write lowered the bound
  class sph_test_store_window_after_check extends sph_mem_test;
    localparam int StallLimit = 20000;
    localparam longint unsigned DumpArea = 64'h2_0000;
    localparam longint unsigned BlockArea = 64'h4_0000;
    localparam longint unsigned LowBound = 64'h8_0000;
    localparam longint unsigned Step = 1024;

    int last_load;
    int last_store;
    longint unsigned above = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Count the elements of a store that fall at or past the lowered bound
    function void note(string form, longint unsigned addrs[$]);
      longint unsigned count = 0;
      foreach (addrs[i]) if (addrs[i] >= ctx_base(0) + LowBound) count++;
      above += count;
      sph_tb_log::info(
          $sformatf(
          "%s: %0d elements, %0d of them past the lowered bound", form, addrs.size(), count));
    endfunction

    virtual function void build();
      longint unsigned base = ctx_base(0);
      longint unsigned bound = base + LowBound;
      longint unsigned count = vlmax(64, 1);
      longint unsigned half = count / 2;
      longint unsigned dest = bound - half * Step;
      longint unsigned offsets[$];
      longint unsigned addrs[$];
      longint unsigned slots[$];
      use_ctx(0, base, base + WinSize);
      set_latency(40, 120);
      add_register_init(0);

      // Indexed elements on one residue of the step, strided on another and the unit-stride
      // store across the bound, so that no two stores share a byte
      for (longint unsigned i = 0; i < count; i++) slots.push_back(i);
      for (int i = int'(count) - 1; i > 0; i--) begin
        int j = $urandom_range(i, 0);
        longint unsigned swap = slots[i];
        slots[i] = slots[j];
        slots[j] = swap;
      end
      foreach (slots[i]) offsets.push_back(slots[i] * Step + 392);
      add_index_load(0, IndexReg, 64, offsets);
      last_load = cores[0].prog.size() - 1;

      // Blocker whose elements are one burst each, which keeps the drain busy while memory stalls
      add(0, rvv::vsetvli(5, 10, 64, 1), count);
      add(0, rvv::vsse(64, DataReg, 11, 12), base + BlockArea, 512);

      foreach (offsets[i]) addrs.push_back(dest + offsets[i]);
      note("vsuxei64", addrs);
      add(0, rvv::vsuxei(64, StoreReg, 11, IndexReg), dest);

      addrs.delete();
      for (longint unsigned i = 0; i < count; i++) addrs.push_back(dest + i * Step + 520);
      note("vsse64", addrs);
      add(0, rvv::vsse(64, StoreReg + 1, 11, 12), dest + 520, Step);

      addrs.delete();
      for (longint unsigned i = 0; i < count; i++) addrs.push_back(bound - half * 8 + i * 8);
      note("vse64", addrs);
      add(0, rvv::vse(64, StoreReg + 2, 11), bound - half * 8);
      last_store = cores[0].prog.size() - 1;
      add_dump(0, base + DumpArea);
    endfunction

    task wait_response(int index, string what);
      int waited = 0;
      while (!cores[0].resp_cycle.exists(
          index
      )) begin
        @(posedge vif.clk);
        waited++;
        if (waited > StallLimit)
          sph_tb_log::fail(
              $sformatf("no response to %s within %0d cycles: %s", what, StallLimit, outstanding()
              ));
      end
    endtask

    virtual task body();
      int ready[$];
      bit [31:0] status;
      start_cores();

      // Stop every channel once the loads are in, so the stores commit and wait for the drain
      wait_response(last_load, "the index load");
      foreach (ports[p]) begin
        ready.push_back(ports[p].ready_pct);
        ports[p].ready_pct = 0;
      end
      sph_tb_log::info("memory stalled after the index load");
      wait_response(last_store, "the last store");
      sph_tb_log::info("every store has committed");

      // Lower the bound below the committed stores, then let memory run
      set_window(0, win_base[0], ctx_base(0) + LowBound);
      sph_tb_log::info(
          $sformatf("bound lowered to 0x%0h, %0d elements past it", ctx_base(0) + LowBound, above));
      foreach (ports[p]) ports[p].ready_pct = ready[p];
      wait_cores();
      wait_quiet();

      // Check that the drain raised no store error
      apb.read(ctx_reg(0, 12'h40), status);
      if (status != 0) sph_tb_log::fail($sformatf("ERR_STATUS is 0x%0h after the drain", status));
      sph_tb_log::info("ERR_STATUS clear");
    endtask
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_whole_store_far_fault whole_store_far_fault;
    sph_test_store_window_after_check store_window_after_check;
    sph_test_store_window store_window;
    sph_test_load_error_late load_error_late;
    sph_test_mask_offsets mask_offsets;
    sph_test_whole_store_vstart whole_store_vstart;
    sph_test_store_window_lowered store_window_lowered;
    sph_test_load_error_rows load_error_rows;
    case (name)
      "mem_whole_store_far_fault": begin
        whole_store_far_fault = new(name, vif);
        return whole_store_far_fault;
      end
      "mem_store_window_after_check": begin
        store_window_after_check = new(name, vif);
        return store_window_after_check;
      end
      "mem_store_window": begin
        store_window = new(name, vif);
        return store_window;
      end
      "mem_load_error_late": begin
        load_error_late = new(name, vif);
        return load_error_late;
      end
      "mem_mask_offsets": begin
        mask_offsets = new(name, vif);
        return mask_offsets;
      end
      "mem_whole_store_vstart": begin
        whole_store_vstart = new(name, vif);
        return whole_store_vstart;
      end
      "mem_store_window_lowered": begin
        store_window_lowered = new(name, vif);
        return store_window_lowered;
      end
      "mem_load_error_rows": begin
        load_error_rows = new(name, vif);
        return load_error_rows;
      end
      default: return null;
    endcase
  endfunction

endpackage
