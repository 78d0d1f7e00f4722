// Testbench classes

package sph_tb_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;


  typedef class sph_tb_test;

  // Expected store_err flag of one response
  typedef enum {
    ErrClear,
    ErrSet,
    ErrAny
  } store_err_e;

  // Address range answered with an error response
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit [1:0] resp;
    bit write;
  } err_range_t;

  // Progress and final verdict
  class sph_tb_log;
    static string test_name = "unknown";
    static longint unsigned cycle = 0;
    static bit finished = 0;
    static string misses[$];

    static function void info(string msg);
      $display("[%0d] %s", cycle, msg);
    endfunction

    static function void fail(string msg);
      if (finished) return;
      finished = 1;
      $display("TEST FAILED: %s: %s", test_name, msg);
      $fatal(1);
    endfunction

    // Record a missed rate target and let the test run on, so that its later checks still
    // decide. The test then fails at its end with one line per miss that names the check.
    static function void miss(string check, string msg);
      if (finished) return;
      misses.push_back($sformatf("check %s: %s", check, msg));
    endfunction

    static function void pass();
      if (finished) return;
      finished = 1;
      if (misses.size() != 0) begin
        foreach (misses[i]) $display("TEST FAILED: %s: %s", test_name, misses[i]);
        $fatal(1);
      end
      $display("TEST PASSED: %s", test_name);
      $finish;
    endfunction
  endclass

  // Sparse byte memory behind every AXI port
  class sph_tb_mem;
    byte unsigned data[longint unsigned];
    bit written[longint unsigned];
    err_range_t err_ranges[$];

    // Strobed writes of each byte, counted since the last reset of the reference
    int unsigned write_count[longint unsigned];

    // Every window each context has had, so that bursts already in flight
    // when a window moves are still attributed
    longint unsigned win_lo[$];
    longint unsigned win_hi[$];
    int win_ctx[$];

    function void preload(longint unsigned addr, byte unsigned value);
      data[addr] = value;
    endfunction

    // Fill never-written bytes with a pattern the reference cannot guess
    function byte unsigned read(longint unsigned addr);
      if (data.exists(addr)) return data[addr];
      return byte'(addr[7:0] ^ addr[15:8] ^ 8'hA5);
    endfunction

    function void write(longint unsigned addr, byte unsigned value);
      data[addr]    = value;
      written[addr] = 1;
    endfunction

    function void add_error(longint unsigned lo, longint unsigned hi, bit [1:0] resp, bit write);
      err_range_t range;
      range.lo = lo;
      range.hi = hi;
      range.resp = resp;
      range.write = write;
      err_ranges.push_back(range);
    endfunction

    function bit [1:0] error_resp(longint unsigned lo, longint unsigned hi, bit write);
      foreach (err_ranges[i]) begin
        if (err_ranges[i].write == write && lo < err_ranges[i].hi && err_ranges[i].lo < hi)
          return err_ranges[i].resp;
      end
      return AxiRespOkay;
    endfunction

    function void remove_error(longint unsigned lo, longint unsigned hi, bit write);
      foreach (err_ranges[i]) begin
        if (err_ranges[i].lo == lo && err_ranges[i].hi == hi && err_ranges[i].write == write) begin
          err_ranges.delete(i);
          return;
        end
      end
    endfunction

    function bit in_error_range(longint unsigned addr);
      foreach (err_ranges[i]) begin
        if (addr >= err_ranges[i].lo && addr < err_ranges[i].hi) return 1;
      end
      return 0;
    endfunction

    function void add_window(int ctx, longint unsigned lo, longint unsigned hi);
      if (hi <= lo) return;
      foreach (win_ctx[i]) if (win_ctx[i] == ctx && win_lo[i] == lo && win_hi[i] == hi) return;
      win_ctx.push_back(ctx);
      win_lo.push_back(lo);
      win_hi.push_back(hi);
    endfunction

    // Name the contexts whose windows the bytes fall in, or return an empty
    // string when they are all in the windows of exactly one context. Bytes
    // outside every window are allowed because a line may straddle a bound.
    function string window_owners(ref longint unsigned addrs[$]);
      bit touched[int];
      foreach (win_ctx[w]) begin
        if (touched.exists(win_ctx[w])) continue;
        foreach (addrs[i]) begin
          if (addrs[i] >= win_lo[w] && addrs[i] < win_hi[w]) begin
            touched[win_ctx[w]] = 1;
            break;
          end
        end
      end
      return owner_names(touched);
    endfunction

    function string range_owners(longint unsigned lo, longint unsigned hi);
      bit touched[int];
      foreach (win_ctx[w]) if (lo < win_hi[w] && win_lo[w] < hi) touched[win_ctx[w]] = 1;
      return owner_names(touched);
    endfunction

    static function string owner_names(bit touched[int]);
      string names = "";
      if (touched.size() == 1) return "";
      foreach (touched[c]) names = {names, $sformatf(" %0d", c)};
      return names == "" ? " none" : names;
    endfunction

    function void count_write(longint unsigned addr);
      if (write_count.exists(addr)) write_count[addr]++;
      else write_count[addr] = 1;
    endfunction

    function int unsigned writes_of(longint unsigned addr);
      return write_count.exists(addr) ? write_count[addr] : 0;
    endfunction

    // Each store writes each of its bytes at least once and at most once per element that names it
    function string check_write_counts(sph_ref_model model, output int checked);
      longint unsigned addrs[$];
      bit seen[longint unsigned];
      string first = "";
      int bad = 0;
      checked = 0;
      model.store_touched_addrs(addrs);
      foreach (write_count[a]) addrs.push_back(a);
      foreach (addrs[i]) begin
        longint unsigned a = addrs[i];
        int unsigned least;
        int unsigned most;
        int unsigned seen_writes = writes_of(a);
        if (seen.exists(a)) continue;
        seen[a] = 1;
        if (in_error_range(a)) continue;
        model.store_write_bounds(a, least, most);
        checked++;
        if (seen_writes < least || seen_writes > most) begin
          if (first == "")
            first = $sformatf(
                "byte 0x%0h written %0d times, expected %0d to %0d", a, seen_writes, least, most
            );
          bad++;
        end
      end
      if (bad == 0) return "";
      return $sformatf("%0d bytes with a wrong write count, first %s", bad, first);
    endfunction
  endclass

  // One read burst in the memory model
  class sph_tb_rd_txn;
    int unsigned id = 0;
    longint unsigned addr = 0;
    int beats = 0;
    int sent = 0;
    longint unsigned due = 0;
    bit held = 0;
    logic [AxiDataW-1:0] data[4];
    logic [1:0] resp[4];
  endclass

  // One write burst in the memory model
  class sph_tb_wr_txn;
    int unsigned id = 0;
    longint unsigned addr = 0;
    int beats = 0;
    int got = 0;
    longint unsigned due = 0;
    bit held = 0;
    logic [1:0] resp = AxiRespOkay;
    longint unsigned strobed[$];

    // Bytes of a held burst, written to memory only with its B
    longint unsigned late_addr[$];
    byte unsigned late_data[$];
  endclass

  // AXI4 slave of one port
  class sph_tb_axi_port;
    virtual sph_tb_if vif;
    int port;
    sph_tb_mem mem;
    int lat_min = 40;
    int lat_max = 300;
    int ready_pct = 70;
    int valid_pct = 75;

    // B latency apart from R when b_lat_min is set, and the chance of
    // switching to another read burst between beats
    int b_lat_min = -1;
    int b_lat_max = -1;
    int interleave_pct = 0;

    // AW ready held low while set
    bit aw_blocked = 0;

    sph_tb_rd_txn rd_wait[$];
    sph_tb_rd_txn rd_cur;
    bit rd_busy[int unsigned];
    sph_tb_wr_txn aw_q[$];
    sph_tb_wr_txn b_wait[$];
    sph_tb_wr_txn b_cur;
    bit wr_busy[int unsigned];
    logic [AxiDataW-1:0] w_data[$];
    logic [AxiStrbW-1:0] w_strb[$];
    bit w_last[$];

    bit ar_ready = 0;
    bit aw_ready = 0;
    bit w_ready = 0;
    bit r_valid = 0;
    bit b_valid = 0;
    bit r_fire = 0;
    bit b_fire = 0;
    bit ar_stall = 0;
    bit aw_stall = 0;
    bit w_stall = 0;
    bit dut_busy = 0;
    axi_ar_t ar_held;
    axi_aw_t aw_held;
    axi_w_t w_held;
    longint unsigned reads = 0;
    longint unsigned writes = 0;

    // Lines whose next read or write burst is held until released
    longint unsigned hold_rd_lines[$];
    longint unsigned hold_wr_lines[$];

    // Cycle of the last B of each burst start address
    longint unsigned b_cycle[longint unsigned];

    function new(virtual sph_tb_if vif, int port, sph_tb_mem mem);
      this.vif  = vif;
      this.port = port;
      this.mem  = mem;
      rd_cur    = null;
      b_cur     = null;
    endfunction

    function longint unsigned now();
      return sph_tb_log::cycle;
    endfunction

    function void fail(string msg);
      sph_tb_log::fail($sformatf("AXI port %0d: %s", port, msg));
    endfunction

    function int outstanding();
      return rd_wait.size() + (rd_cur != null) + aw_q.size() + w_data.size() + b_wait.size() +
          (b_cur != null);
    endfunction

    function bit idle();
      return outstanding() == 0 && !dut_busy;
    endfunction

    function string status();
      return $sformatf(
          "port %0d: %0d reads waiting, %0d writes waiting for data, %0d W beats unmatched, %0d B waiting",
          port,
          rd_wait.size() + (rd_cur != null),
          aw_q.size(),
          w_data.size(),
          b_wait.size() + (b_cur != null)
      );
    endfunction

    // Holds set by a test
    static function bit covers(longint unsigned addr, int beats, longint unsigned line);
      return line >= addr && line < addr + beats * LineBytes;
    endfunction

    function void hold_line(longint unsigned line, bit write);
      if (write) hold_wr_lines.push_back(line);
      else hold_rd_lines.push_back(line);
    endfunction

    function void cancel_hold(longint unsigned line, bit write);
      if (write) begin
        foreach (hold_wr_lines[i]) if (hold_wr_lines[i] == line) hold_wr_lines.delete(i);
      end else begin
        foreach (hold_rd_lines[i]) if (hold_rd_lines[i] == line) hold_rd_lines.delete(i);
      end
    endfunction

    static function bit take_hold(ref longint unsigned lines[$], input longint unsigned addr,
                                  input int beats);
      foreach (lines[i]) begin
        if (covers(addr, beats, lines[i])) begin
          lines.delete(i);
          return 1;
        end
      end
      return 0;
    endfunction

    function int held_count(longint unsigned line, bit write);
      int count = 0;
      if (write) begin
        foreach (aw_q[i]) if (aw_q[i].held && covers(aw_q[i].addr, aw_q[i].beats, line)) count++;
        foreach (b_wait[i])
        if (b_wait[i].held && covers(b_wait[i].addr, b_wait[i].beats, line)) count++;
      end else begin
        foreach (rd_wait[i])
        if (rd_wait[i].held && covers(rd_wait[i].addr, rd_wait[i].beats, line)) count++;
      end
      return count;
    endfunction

    // Let every held burst on the line answer from now on
    function void release_line(longint unsigned line, bit write);
      if (write) begin
        foreach (aw_q[i]) if (covers(aw_q[i].addr, aw_q[i].beats, line)) aw_q[i].held = 0;
        foreach (b_wait[i]) begin
          if (b_wait[i].held && covers(b_wait[i].addr, b_wait[i].beats, line)) begin
            b_wait[i].held = 0;
            b_wait[i].due  = now();
          end
        end
      end else begin
        foreach (rd_wait[i]) begin
          if (rd_wait[i].held && covers(rd_wait[i].addr, rd_wait[i].beats, line)) begin
            rd_wait[i].held = 0;
            rd_wait[i].due  = now();
          end
        end
      end
    endfunction

    // Check the address channel rules shared by AR and AW
    function void check_addr(string channel, longint unsigned addr, int len, int size, int burst,
                             int cache, int prot);
      if (burst != AxiBurstIncr) fail($sformatf("%s burst %0d is not INCR", channel, burst));
      if (size != 6) fail($sformatf("%s size %0d is not 6", channel, size));
      if (len > 3) fail($sformatf("%s len %0d exceeds 4 beats", channel, len));
      if (addr % LineBytes != 0)
        fail($sformatf("%s address 0x%0h not line aligned", channel, addr));
      if ((addr % InterleaveBytes) + (len + 1) * LineBytes > InterleaveBytes)
        fail($sformatf("%s burst at 0x%0h len %0d crosses a 256-byte chunk", channel, addr, len));
      if ((addr / InterleaveBytes) % NumPorts != port)
        fail($sformatf("%s address 0x%0h belongs to another port", channel, addr));
      if (cache != 4'b0011) fail($sformatf("%s cache 0x%0h is not 0b0011", channel, cache));
      if (prot != 3'b010) fail($sformatf("%s prot 0x%0h is not 0b010", channel, prot));
    endfunction

    function longint unsigned b_delay();
      if (b_lat_min < 0) return longint'($urandom_range(lat_max, lat_min));
      return longint'($urandom_range(b_lat_max < b_lat_min ? b_lat_min : b_lat_max, b_lat_min));
    endfunction

    function void accept_ar(axi_ar_t ar);
      sph_tb_rd_txn txn = new();
      string owners;
      check_addr("AR", ar.addr, ar.len, ar.size, ar.burst, ar.cache, ar.prot);
      owners = mem.range_owners(ar.addr, ar.addr + (ar.len[1:0] + 1) * LineBytes);
      if (owners != "")
        fail($sformatf(
             "AR at 0x%0h len %0d touches the windows of contexts%s", ar.addr, ar.len, owners));
      if (rd_busy.exists(ar.id)) fail($sformatf("ARID %0d already in flight", ar.id));
      rd_busy[ar.id] = 1;
      txn.id = ar.id;
      txn.addr = ar.addr;
      txn.beats = int'(ar.len[1:0]) + 1;
      txn.due = now() + $urandom_range(lat_max, lat_min);
      txn.held = take_hold(hold_rd_lines, txn.addr, txn.beats);

      // Take the data when the request is accepted
      for (int beat = 0; beat < txn.beats; beat++) begin
        longint unsigned line = txn.addr + beat * LineBytes;
        txn.resp[beat] = mem.error_resp(line, line + LineBytes, 0);
        for (int i = 0; i < LineBytes; i++) txn.data[beat][8*i+:8] = mem.read(line + i);
        if (txn.resp[beat] != AxiRespOkay) txn.data[beat] = {AxiDataW / 32{$urandom()}};
      end
      rd_wait.push_back(txn);
      reads++;
    endfunction

    function void accept_aw(axi_aw_t aw);
      sph_tb_wr_txn txn = new();
      check_addr("AW", aw.addr, aw.len, aw.size, aw.burst, aw.cache, aw.prot);
      if (wr_busy.exists(aw.id)) fail($sformatf("AWID %0d already in flight", aw.id));
      wr_busy[aw.id] = 1;
      txn.id = aw.id;
      txn.addr = aw.addr;
      txn.beats = int'(aw.len[1:0]) + 1;
      txn.held = take_hold(hold_wr_lines, txn.addr, txn.beats);
      aw_q.push_back(txn);
      writes++;
    endfunction

    // Pair W beats with bursts in AW order and write memory
    function void match_writes();
      while (aw_q.size() > 0 && w_data.size() > 0) begin
        sph_tb_wr_txn txn = aw_q[0];
        logic [AxiDataW-1:0] data = w_data.pop_front();
        logic [AxiStrbW-1:0] strb = w_strb.pop_front();
        bit last = w_last.pop_front();
        longint unsigned line = txn.addr + txn.got * LineBytes;
        if (last != (txn.got == txn.beats - 1))
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h",
               last,
               txn.got,
               txn.beats,
               txn.addr
               ));
        for (int i = 0; i < AxiStrbW; i++) begin
          if (strb[i] === 1'b1) begin
            bit [1:0] resp = mem.error_resp(line + i, line + i + 1, 1);
            txn.strobed.push_back(line + i);
            mem.count_write(line + i);
            if (resp != AxiRespOkay) begin
              txn.resp = resp;
            end else if (txn.held) begin
              txn.late_addr.push_back(line + i);
              txn.late_data.push_back(data[8*i+:8]);
            end else begin
              mem.write(line + i, data[8*i+:8]);
            end
          end else if (strb[i] !== 1'b0) begin
            fail($sformatf("WSTRB bit %0d unknown at 0x%0h", i, line));
          end
        end
        txn.got++;
        if (txn.got == txn.beats) begin
          string owners = txn.strobed.size() == 0 ? "" : mem.window_owners(txn.strobed);
          if (owners != "")
            fail($sformatf(
                 "write burst at 0x%0h touches the windows of contexts%s", txn.addr, owners));
          txn.strobed.delete();
          void'(aw_q.pop_front());
          txn.due = now() + b_delay();
          b_wait.push_back(txn);
        end
      end
    endfunction

    // Sample the port just before the rising edge
    function void sample ();
      bit ar_v = vif.vpu_mem_ar_valid[port];
      bit aw_v = vif.vpu_mem_aw_valid[port];
      bit w_v = vif.vpu_mem_w_valid[port];
      axi_ar_t ar = vif.vpu_mem_ar[port];
      axi_aw_t aw = vif.vpu_mem_aw[port];
      axi_w_t w = vif.vpu_mem_w[port];

      if ($isunknown({ar_v, aw_v, w_v, vif.vpu_mem_r_ready[port], vif.vpu_mem_b_ready[port]}))
        fail("valid or ready unknown after reset");

      // Hold rules of the master
      if (ar_stall && (!ar_v || ar !== ar_held)) fail("AR changed or dropped before AR ready");
      if (aw_stall && (!aw_v || aw !== aw_held)) fail("AW changed or dropped before AW ready");
      if (w_stall && (!w_v || w !== w_held)) fail("W changed or dropped before W ready");
      ar_stall = ar_v && !ar_ready;
      aw_stall = aw_v && !aw_ready;
      w_stall  = w_v && !w_ready;
      ar_held  = ar;
      aw_held  = aw;
      w_held   = w;

      // Address and data handshakes
      if (ar_v && ar_ready) accept_ar(ar);
      if (aw_v && aw_ready) accept_aw(aw);
      if (w_v && w_ready) begin
        w_data.push_back(w.data);
        w_strb.push_back(w.strb);
        w_last.push_back(w.last);
      end
      match_writes();

      // W may lead AW, but never by more than the two staging buffers
      if (w_data.size() > 8) fail($sformatf("%0d W beats without an AW", w_data.size()));

      // Response handshakes
      r_fire = r_valid && vif.vpu_mem_r_ready[port];
      if (r_fire) begin
        rd_cur.sent++;
        if (rd_cur.sent == rd_cur.beats) begin
          rd_busy.delete(rd_cur.id);
          rd_cur = null;
        end
      end
      b_fire = b_valid && vif.vpu_mem_b_ready[port];
      if (b_fire) begin
        foreach (b_cur.late_addr[i]) mem.write(b_cur.late_addr[i], b_cur.late_data[i]);
        b_cycle[b_cur.addr] = now();
        wr_busy.delete(b_cur.id);
        b_cur = null;
      end
      dut_busy = ar_v || aw_v || w_v;
    endfunction

    function int pick_due_read();
      int due[$];
      foreach (rd_wait[i]) if (!rd_wait[i].held && rd_wait[i].due <= now()) due.push_back(i);
      if (due.size() == 0) return -1;
      return due[$urandom_range(due.size()-1, 0)];
    endfunction

    function int pick_due_write();
      int due[$];
      foreach (b_wait[i]) if (!b_wait[i].held && b_wait[i].due <= now()) due.push_back(i);
      if (due.size() == 0) return -1;
      return due[$urandom_range(due.size()-1, 0)];
    endfunction

    // Drive the slave side just after the rising edge
    function void drive();
      axi_r_t r;
      axi_b_t b;

      ar_ready = $urandom_range(99, 0) < ready_pct;
      aw_ready = !aw_blocked && $urandom_range(99, 0) < ready_pct;
      w_ready  = $urandom_range(99, 0) < ready_pct;

      // Read data in any order of bursts, switching bursts between beats when asked
      if (!(r_valid && !r_fire)) begin
        r_valid = 0;
        if (rd_cur != null && rd_cur.sent > 0 && $urandom_range(99, 0) < interleave_pct) begin
          rd_wait.push_back(rd_cur);
          rd_cur = null;
        end
        if (rd_cur == null) begin
          int pick = pick_due_read();
          if (pick >= 0) begin
            rd_cur = rd_wait[pick];
            rd_wait.delete(pick);
          end
        end
        if (rd_cur != null && $urandom_range(99, 0) < valid_pct) r_valid = 1;
      end
      r = '0;
      if (rd_cur != null) begin
        r.id   = rd_cur.id;
        r.data = rd_cur.data[rd_cur.sent];
        r.resp = rd_cur.resp[rd_cur.sent];
        r.last = rd_cur.sent == rd_cur.beats - 1;
      end

      // Write responses in any order
      if (!(b_valid && !b_fire)) begin
        b_valid = 0;
        if (b_cur == null) begin
          int pick = pick_due_write();
          if (pick >= 0) begin
            b_cur = b_wait[pick];
            b_wait.delete(pick);
          end
        end
        if (b_cur != null && $urandom_range(99, 0) < valid_pct) b_valid = 1;
      end
      b = '0;
      if (b_cur != null) begin
        b.id   = b_cur.id;
        b.resp = b_cur.resp;
      end

      vif.mem_vpu_ar_ready[port] = ar_ready;
      vif.mem_vpu_aw_ready[port] = aw_ready;
      vif.mem_vpu_w_ready[port]  = w_ready;
      vif.mem_vpu_r_valid[port]  = r_valid;
      vif.mem_vpu_r[port]        = r;
      vif.mem_vpu_b_valid[port]  = b_valid;
      vif.mem_vpu_b[port]        = b;
    endfunction

    // Drop every open transaction, as a slave reset together with the block does
    function void reset();
      rd_wait.delete();
      rd_cur = null;
      rd_busy.delete();
      hold_rd_lines.delete();
      hold_wr_lines.delete();
      aw_q.delete();
      b_wait.delete();
      b_cur = null;
      wr_busy.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      ar_ready = 0;
      aw_ready = 0;
      w_ready = 0;
      r_valid = 0;
      b_valid = 0;
      r_fire = 0;
      b_fire = 0;
      ar_stall = 0;
      aw_stall = 0;
      w_stall = 0;
      dut_busy = 0;
      vif.mem_vpu_ar_ready[port] = 0;
      vif.mem_vpu_aw_ready[port] = 0;
      vif.mem_vpu_w_ready[port] = 0;
      vif.mem_vpu_r_valid[port] = 0;
      vif.mem_vpu_r[port] = '0;
      vif.mem_vpu_b_valid[port] = 0;
      vif.mem_vpu_b[port] = '0;
    endfunction

    // Offer every address and data channel in the first cycle after reset
    function void ready_all();
      ar_ready = 1;
      aw_ready = 1;
      w_ready = 1;
      vif.mem_vpu_ar_ready[port] = 1;
      vif.mem_vpu_aw_ready[port] = 1;
      vif.mem_vpu_w_ready[port] = 1;
    endfunction

    // No address or data may be offered while the block is in reset
    function void check_reset();
      if (vif.vpu_mem_ar_valid[port] !== 1'b0) fail("AR valid not low in reset");
      if (vif.vpu_mem_aw_valid[port] !== 1'b0) fail("AW valid not low in reset");
      if (vif.vpu_mem_w_valid[port] !== 1'b0) fail("W valid not low in reset");
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          check_reset();
          continue;
        end
        sample ();
        @(posedge vif.clk);
        #1;
        if (vif.rst_n === 1'b1) drive();
      end
    endtask
  endclass

  // APB4 host
  class sph_tb_apb;
    virtual sph_tb_if vif;
    static int MaxWaits = 4;

    function new(virtual sph_tb_if vif);
      this.vif = vif;
    endfunction

    // Start the setup phase at once when now is set, else after the next edge
    task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                 output bit [31:0] rdata, output bit err, input bit now = 0);
      apb_req_t req;
      if (!now) begin
        @(posedge vif.clk);
        #1;
      end
      req = '0;
      req.psel = 1;
      req.pwrite = write;
      req.paddr = addr;
      req.pwdata = wdata;
      req.pstrb = write ? strb : 4'b0000;
      vif.apb_vpu_req = req;

      @(posedge vif.clk);
      #1;
      req.penable = 1;
      vif.apb_vpu_req = req;

      // Wait for pready, which may take a few wait states
      @(negedge vif.clk);
      for (int waits = 0; vif.vpu_apb_rsp.pready !== 1'b1; waits++) begin
        if (waits == MaxWaits) begin
          sph_tb_log::fail($sformatf("APB: pready low for %0d cycles at 0x%03h", waits, addr));
          break;
        end
        @(negedge vif.clk);
      end
      rdata = vif.vpu_apb_rsp.prdata;
      err   = vif.vpu_apb_rsp.pslverr;

      @(posedge vif.clk);
      #1;
      vif.apb_vpu_req = '0;
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit err;
      access (1, addr, data, strb, rdata, err);
      if (err !== expect_err)
        sph_tb_log::fail($sformatf(
                         "APB: write of 0x%08h to 0x%03h gave pslverr %0b", data, addr, err));
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0, input bit now = 0);
      bit err;
      access (0, addr, 32'h0, 4'h0, data, err, now);
      if (err !== expect_err)
        sph_tb_log::fail($sformatf("APB: read of 0x%03h gave pslverr %0b", addr, err));
      if ($isunknown(data)) sph_tb_log::fail($sformatf("APB: read of 0x%03h is unknown", addr));
    endtask

    // Read a LO/HI pair, LO first because it latches HI
    task read64(bit [11:0] lo_addr, output longint unsigned value);
      bit [31:0] low;
      bit [31:0] high;
      read(lo_addr, low);
      read(lo_addr + 12'h4, high);
      value = {high, low};
    endtask

    task check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask))
        sph_tb_log::fail(
            $sformatf(
            "APB: 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
    endtask
  endclass

  // Clock generator and reset
  class sph_tb_clock;
    virtual sph_tb_if vif;
    localparam int HalfPeriod = 5;

    function new(virtual sph_tb_if vif);
      this.vif = vif;
    endfunction

    task run();
      vif.clk = 0;
      forever begin
        #(HalfPeriod);
        vif.clk = 1;
        sph_tb_log::cycle++;
        #(HalfPeriod);
        vif.clk = 0;
      end
    endtask

    // Release reset just after an edge so that it is synchronous
    task reset(int cycles);
      vif.rst_n = 0;
      repeat (cycles) @(posedge vif.clk);
      #1;
      vif.rst_n = 1;
    endtask
  endclass

  // One expected completion response
  class sph_tb_expect;
    int index;
    core_issue_t req;
    sph_ref_result_t res;
    store_err_e store_err;
  endclass

  // Scalar core issue model of one context
  class sph_tb_core;
    virtual sph_tb_if vif;
    int ctx;
    sph_ref_model model;
    sph_tb_test test;

    core_issue_t prog[$];
    store_err_e prog_store_err[$];
    sph_tb_expect expected[$];
    int next = 0;
    bit go = 0;

    // Offer and backpressure settings
    int gap_pct = 30;
    int gap_max = 6;
    int cmpl_ready_pct = 70;
    int max_shadow = 0;
    int min_shadow = 0;

    // Channel state
    bit valid = 0;
    core_issue_t offer;
    int gap = 0;
    bit issue_fire = 0;
    bit vl_due = 0;
    bit vl_check = 0;
    longint unsigned vl_expect = 0;
    core_issue_t vl_req;
    bit cmpl_ready = 0;
    bit cmpl_stall = 0;
    core_cmpl_t cmpl_held;

    // Trap state
    bit in_trap = 0;
    int shadow_left = 0;
    bit trap_taken = 0;
    bit hook_busy = 0;
    int trap_index = 0;
    sph_ref_result_t trap_res;

    // Ready must stay low while this is set
    bit expect_disabled = 0;

    // Counters
    int accepted = 0;
    int discarded = 0;
    int responses = 0;
    int traps = 0;

    // Cycle in which the response of each program index was taken
    longint unsigned resp_cycle[int];

    // Cycle in which each program index was accepted
    longint unsigned accept_cycle[int];

    // When set, an unexpected illegal-instruction trap fails with this note
    string unbuilt_note = "";

    function new(virtual sph_tb_if vif, int ctx, sph_ref_model model, sph_tb_test test);
      this.vif = vif;
      this.ctx = ctx;
      this.model = model;
      this.test = test;
      offer = '0;
      vl_req = '0;
      cmpl_held = '0;
    endfunction

    function void add(core_issue_t req, store_err_e store_err = ErrClear);
      prog.push_back(req);
      prog_store_err.push_back(store_err);
    endfunction

    function void fail(string msg);
      sph_tb_log::fail($sformatf("context %0d: %s", ctx, msg));
    endfunction

    function bit done();
      return next >= prog.size() && expected.size() == 0 && !in_trap && !trap_taken &&
          !hook_busy && !valid;
    endfunction

    function string status();
      string s = $sformatf(
          "context %0d: offered %0d of %0d, %0d responses pending",
          ctx,
          next,
          prog.size(),
          expected.size()
      );
      if (expected.size() > 0)
        s = {
          s,
          $sformatf(
              " (oldest #%0d tag %0d insn 0x%08h)",
              expected[0].index,
              expected[0].req.tag,
              expected[0].req.insn
          )
        };
      if (valid) s = {s, $sformatf(", #%0d offered and not yet accepted", next)};
      if (in_trap) s = {s, ", waiting for a trap response"};
      if (hook_busy) s = {s, ", handling a trap"};
      return s;
    endfunction

    function void check_response(core_cmpl_t cmpl);
      sph_tb_expect exp;
      string errors = "";
      if ($isunknown(cmpl)) fail($sformatf("response has unknown bits: %p", cmpl));
      if (expected.size() == 0)
        fail($sformatf("response with tag %0d when none is expected", cmpl.tag));
      exp = expected.pop_front();

      // Name the missing feature rather than the mismatch
      if (unbuilt_note != "" && cmpl.trap && cmpl.cause == CauseIllegal && !exp.res.trap)
        fail($sformatf(
             "%s (#%0d, insn 0x%08h, traps as illegal)", unbuilt_note, exp.index, exp.req.insn));

      if (cmpl.tag != exp.req.tag)
        errors = {errors, $sformatf(" tag %0d expected %0d;", cmpl.tag, exp.req.tag)};
      if (cmpl.trap != exp.res.trap)
        errors = {errors, $sformatf(" trap %0d expected %0d;", cmpl.trap, exp.res.trap)};
      if (exp.res.trap && cmpl.cause != exp.res.cause)
        errors = {errors, $sformatf(" cause %0d expected %0d;", cmpl.cause, exp.res.cause)};
      if (exp.res.trap && cmpl.vstart != exp.res.vstart)
        errors = {errors, $sformatf(" vstart %0d expected %0d;", cmpl.vstart, exp.res.vstart)};
      if (exp.res.scalar_known && cmpl.scalar != exp.res.scalar)
        errors = {errors, $sformatf(" scalar 0x%0h expected 0x%0h;", cmpl.scalar, exp.res.scalar)};
      if (cmpl.vl_valid != exp.res.fof_vl_valid)
        errors = {
          errors, $sformatf(" vl_valid %0d expected %0d;", cmpl.vl_valid, exp.res.fof_vl_valid)
        };
      if (exp.res.fof_vl_valid && cmpl.vl != exp.res.fof_vl)
        errors = {errors, $sformatf(" vl %0d expected %0d;", cmpl.vl, exp.res.fof_vl)};
      if (exp.res.fflags_known && cmpl.fflags != exp.res.fflags)
        errors = {errors, $sformatf(" fflags 0x%0h expected 0x%0h;", cmpl.fflags, exp.res.fflags)};
      if (exp.store_err == ErrClear && cmpl.store_err)
        errors = {errors, " store_err set, expected clear;"};
      if (exp.store_err == ErrSet && !cmpl.store_err)
        errors = {errors, " store_err clear, expected set;"};
      if (errors != "")
        fail($sformatf(
             "response of #%0d (insn 0x%08h tag %0d):%s",
             exp.index,
             exp.req.insn,
             exp.req.tag,
             errors
             ));

      responses++;
      resp_cycle[exp.index] = sph_tb_log::cycle;
      if (cmpl.trap) begin
        trap_taken = 1;
        trap_index = exp.index;
        trap_res   = exp.res;
        traps++;
      end
    endfunction

    // Sample the context's channels just before the rising edge
    function void sample ();
      bit ready = vif.vpu_core_issue_ready[ctx];
      bit vl_valid = vif.vpu_core_vl_valid[ctx];
      bit cmpl_valid = vif.vpu_core_cmpl_valid[ctx];
      core_cmpl_t cmpl = vif.vpu_core_cmpl[ctx];

      if ($isunknown({ready, vl_valid, cmpl_valid, vif.vpu_core_error[ctx]}))
        fail("ready, valid or error output unknown after reset");
      if (expect_disabled && ready) fail("issue ready high while the context is disabled");

      // vl result in exactly the cycle after a vset
      if (vl_due) begin
        if (!vl_valid) fail("no vl result in the cycle after a vset");
        else if (vl_check && vif.vpu_core_vl[ctx] !== vl_expect)
          fail($sformatf(
               "vl result %0d of insn 0x%08h tag %0d, expected %0d",
               vif.vpu_core_vl[ctx],
               vl_req.insn,
               vl_req.tag,
               vl_expect
               ));
      end else if (vl_valid) begin
        fail("vl result without a vset accepted in the previous cycle");
      end
      issue_fire = valid && ready;
      vl_due = issue_fire && sph_ref_progs::is_vset(offer.insn);
      vl_check = 0;

      // Completion responses in program order
      if (cmpl_stall && (!cmpl_valid || cmpl !== cmpl_held))
        fail("response changed or dropped before it was taken");
      cmpl_stall = cmpl_valid && !cmpl_ready;
      cmpl_held  = cmpl;
      if (cmpl_valid && cmpl_ready) check_response(cmpl);
    endfunction

    function void accept();
      sph_tb_expect exp;
      if (in_trap) begin
        // Younger than a trapping instruction, so the design discards it
        shadow_left--;
        discarded++;
        next++;
        return;
      end
      exp = new();
      exp.index = next;
      exp.req = offer;
      accept_cycle[next] = sph_tb_log::cycle;
      exp.res = model.execute(ctx, offer);
      exp.store_err = prog_store_err[next];
      expected.push_back(exp);
      if (vl_due) begin
        vl_check  = 1;
        vl_expect = exp.res.vl;
        vl_req    = offer;
      end
      next++;
      accepted++;
      if (exp.res.trap) begin
        in_trap = 1;
        shadow_left = $urandom_range(max_shadow, min_shadow);
      end
    endfunction

    task handle_trap(int index, sph_ref_result_t res);
      int resume = index + 1;
      test.on_trap(ctx, index, res, resume);
      next = resume;
      in_trap = 0;
      hook_busy = 0;
    endtask

    function bit can_offer();
      return go && !hook_busy && !trap_taken && next < prog.size() && (!in_trap || shadow_left > 0);
    endfunction

    // Drive the context's inputs just after the rising edge
    task drive();
      if (issue_fire) accept();

      // Withdraw an offer from the trap shadow a cycle before the acknowledge, as the core flushes it
      vif.core_vpu_trap_ack[ctx] = 0;
      if (trap_taken && valid && !issue_fire) begin
        valid = 0;
      end else if (trap_taken) begin
        // Acknowledge the trap, then let the test decide where to resume
        int index = trap_index;
        sph_ref_result_t res = trap_res;
        vif.core_vpu_trap_ack[ctx] = 1;
        trap_taken = 0;
        hook_busy = 1;
        fork
          handle_trap(index, res);
        join_none
      end

      // Offer the next instruction after a random gap
      if (!(valid && !issue_fire)) begin
        valid = 0;
        if (can_offer()) begin
          if (gap > 0) begin
            gap--;
          end else begin
            valid = 1;
            offer = prog[next];
            if ($urandom_range(99, 0) < gap_pct) gap = $urandom_range(gap_max, 1);
          end
        end
      end
      vif.core_vpu_issue_valid[ctx] = valid;
      vif.core_vpu_issue[ctx] = offer;

      cmpl_ready = $urandom_range(99, 0) < cmpl_ready_pct;
      vif.core_vpu_cmpl_ready[ctx] = cmpl_ready;
    endtask

    // Forget the program and every pending response, as a core reset with the block does
    function void reset();
      prog.delete();
      prog_store_err.delete();
      expected.delete();
      next = 0;
      go = 0;
      valid = 0;
      offer = '0;
      gap = 0;
      issue_fire = 0;
      vl_due = 0;
      vl_check = 0;
      cmpl_ready = 0;
      cmpl_stall = 0;
      in_trap = 0;
      shadow_left = 0;
      trap_taken = 0;
      accepted = 0;
      discarded = 0;
      responses = 0;
      traps = 0;
      resp_cycle.delete();
      accept_cycle.delete();
      vif.core_vpu_issue_valid[ctx] = 0;
      vif.core_vpu_issue[ctx] = '0;
      vif.core_vpu_cmpl_ready[ctx] = 0;
      vif.core_vpu_trap_ack[ctx] = 0;
    endfunction

    // Offer the first instruction and take responses from this cycle on
    function void offer_now();
      go = 1;
      valid = 1;
      offer = prog[next];
      cmpl_ready = 1;
      vif.core_vpu_issue_valid[ctx] = 1;
      vif.core_vpu_issue[ctx] = offer;
      vif.core_vpu_cmpl_ready[ctx] = 1;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) continue;
        sample ();
        @(posedge vif.clk);
        #1;
        if (vif.rst_n === 1'b1) drive();
      end
    endtask
  endclass

  // Cycle watchdog and progress report
  class sph_tb_watchdog;
    virtual sph_tb_if vif;
    sph_tb_test test;
    longint unsigned limit = 200000;
    int report_every = 5000;

    function new(virtual sph_tb_if vif, sph_tb_test test);
      this.vif  = vif;
      this.test = test;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (sph_tb_log::cycle >= limit)
          sph_tb_log::fail($sformatf(
                           "timeout after %0d cycles, outstanding: %s", limit, test.outstanding()));
        if (sph_tb_log::cycle % report_every == 0) sph_tb_log::info(test.outstanding());
      end
    endtask
  endclass

  // Test base
  class sph_tb_test;
    string name;
    virtual sph_tb_if vif;
    int unsigned seed = 1;

    sph_tb_clock clock;
    sph_tb_watchdog watchdog;
    sph_tb_mem mem;
    sph_tb_axi_port ports[NumPorts];
    sph_tb_core cores[NumCtx];
    sph_tb_apb apb;
    sph_ref_model model;
    sph_ref_progs progs;

    bit ctx_used[NumCtx];
    bit [31:0] ctx_ctrl[NumCtx];
    longint unsigned win_base[NumCtx];
    longint unsigned win_bound[NumCtx];
    int tag_next[NumCtx];
    int quiet_cycles = 400;

    // Run the model and the generator with the extended arithmetic subset
    bit arith_extended_legal = 0;

    // Run the model with the extended load and store forms
    bit mem_extended_legal = 0;

    // Run the model with the cross-lane subset
    bit xlu_extended_legal = 0;

    // Default window layout, one MiB per context
    localparam longint unsigned WinStart = 64'h0000_0012_3400_0000;
    localparam longint unsigned WinStride = 64'h0000_0000_0100_0000;
    localparam longint unsigned WinSize = 64'h0000_0000_0010_0000;

    function new(string name, virtual sph_tb_if vif);
      this.name = name;
      this.vif = vif;
      sph_tb_log::test_name = name;
      foreach (ctx_used[c]) begin
        ctx_used[c]  = 0;
        ctx_ctrl[c]  = 32'h1;
        win_base[c]  = 0;
        win_bound[c] = 0;
        tag_next[c]  = 0;
      end
    endfunction

    // Hooks for the tests
    virtual function void build();
    endfunction

    virtual task body();
      start_cores();
      wait_cores();
    endtask

    virtual task final_checks();
    endtask

    // Skip an instruction that trapped
    virtual task on_trap(int ctx, int index, sph_ref_result_t res, inout int resume);
      sph_tb_log::info($sformatf(
                       "context %0d: #%0d trapped with cause %0d vstart %0d, skipped",
                       ctx,
                       index,
                       res.cause,
                       res.vstart
                       ));
      resume = index + 1;
    endtask

    // Sizes
    static function longint unsigned vlmax(int sew, int lmul);
      return longint'(Vlen / sew * lmul);
    endfunction

    static function longint unsigned ctx_base(int ctx);
      return WinStart + ctx * WinStride;
    endfunction

    static function longint unsigned group_bytes(int lmul);
      return longint'(Vlen / 8 * lmul);
    endfunction

    // Memory preload into the AXI model and the reference alike
    function void preload8(longint unsigned addr, byte unsigned value);
      mem.preload(addr, value);
      model.mem_write(addr, value);
    endfunction

    function void preload_bytes(longint unsigned addr, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++) preload8(addr + i, byte'($urandom()));
    endfunction

    function void preload_elem(longint unsigned addr, int sew, longint unsigned value);
      for (int i = 0; i < sew / 8; i++) preload8(addr + i, value[8*i+:8]);
    endfunction

    // Finite FP values of moderate exponent, with an occasional special one
    function longint unsigned random_fp(int sew);
      longint unsigned value;
      int pick = $urandom_range(99, 0);
      if (sew == 64) begin
        value = {$urandom(), $urandom()};
        value[62:52] = 11'(1023 - 30 + $urandom_range(60, 0));
        if (pick == 0) value[62:0] = 0;
        if (pick == 1) value[62:52] = 11'h7FF;
        if (pick == 2) value[62:52] = 0;
      end else begin
        value = 64'($urandom());
        value[30:23] = 8'(127 - 20 + $urandom_range(40, 0));
        if (pick == 0) value[30:0] = 0;
        if (pick == 1) value[30:23] = 8'hFF;
        if (pick == 2) value[30:23] = 0;
      end
      return value;
    endfunction

    function void preload_fp(longint unsigned addr, int sew, longint unsigned count);
      for (longint unsigned i = 0; i < count; i++)
      preload_elem(addr + i * (sew / 8), sew, random_fp(sew));
    endfunction

    // Program building
    function void use_ctx(int ctx, longint unsigned base, longint unsigned bound);
      ctx_used[ctx]  = 1;
      win_base[ctx]  = base;
      win_bound[ctx] = bound;
      model.set_window(ctx, base, bound);
    endfunction

    function void add(int ctx, bit [31:0] insn, longint unsigned rs1 = 0, longint unsigned rs2 = 0,
                      longint unsigned fscalar = 0, int frm = 0, store_err_e store_err = ErrClear);
      core_issue_t req;
      req.insn = insn;
      req.rs1 = rs1;
      req.rs2 = rs2;
      req.fscalar = fscalar;
      req.frm = 3'(frm);
      req.tag = CoreTagW'(tag_next[ctx]);
      tag_next[ctx]++;
      cores[ctx].add(req, store_err);
    endfunction

    // Store every vector register, four groups of eight
    function void add_dump(int ctx, longint unsigned addr);
      add(ctx, sph_ref_progs::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      for (int group = 0; group < 4; group++)
      add(ctx, sph_ref_progs::vse(64, group * 8, 11), addr + group * group_bytes(8));
    endfunction

    static function longint unsigned dump_bytes();
      return group_bytes(8) * 4;
    endfunction

    // Load two operands, add them as integers and as FP, store both
    function void add_main_path(int ctx, int sew, int lmul, longint unsigned avl,
                                longint unsigned base);
      longint unsigned bytes = group_bytes(lmul);
      longint unsigned a = base;
      longint unsigned b = base + 1 * bytes;
      longint unsigned c = base + 2 * bytes;
      longint unsigned d = base + 3 * bytes;
      preload_fp(a, sew, vlmax(sew, lmul));
      preload_fp(b, sew, vlmax(sew, lmul));
      add(ctx, sph_ref_progs::vsetvli(5, 10, sew, lmul), avl);
      add(ctx, sph_ref_progs::vle(sew, 8, 11), a);
      add(ctx, sph_ref_progs::vle(sew, 16, 12), b);
      add(ctx, sph_ref_progs::vadd_vv(24, 8, 16));
      add(ctx, sph_ref_progs::vfadd_vv(0, 8, 16), 0, 0, 0, $urandom_range(4, 0));
      add(ctx, sph_ref_progs::vse(sew, 24, 13), c);
      add(ctx, sph_ref_progs::vse(sew, 0, 14), d);
    endfunction

    // Running the test
    function void init_inputs();
      vif.rst_n = 0;
      vif.core_vpu_issue_valid = '0;
      vif.core_vpu_issue = '0;
      vif.core_vpu_cmpl_ready = '0;
      vif.core_vpu_trap_ack = '0;
      vif.apb_vpu_req = '0;
      vif.mem_vpu_ar_ready = '0;
      vif.mem_vpu_r_valid = '0;
      vif.mem_vpu_r = '0;
      vif.mem_vpu_aw_ready = '0;
      vif.mem_vpu_w_ready = '0;
      vif.mem_vpu_b_valid = '0;
      vif.mem_vpu_b = '0;
    endfunction

    function void read_plusargs();
      int value;
      if ($value$plusargs("seed=%d", value)) seed = value;
      if ($value$plusargs("timeout=%d", value)) watchdog.limit = value;
      foreach (ports[p]) begin
        if ($value$plusargs("mem_lat_min=%d", value)) ports[p].lat_min = value;
        if ($value$plusargs("mem_lat_max=%d", value)) ports[p].lat_max = value;
        if (ports[p].lat_max < ports[p].lat_min) ports[p].lat_max = ports[p].lat_min;
      end
    endfunction

    task configure_contexts();
      apb.check(12'h000, 32'h5350_4856);
      apb.check(12'h004, {16'(Vlen), 4'(NumPorts), 4'(LanesPerLg), 4'(NumLg), 4'(NumCtx)});
      foreach (ctx_used[c]) begin
        if (!ctx_used[c]) continue;
        set_window(c, win_base[c], win_bound[c]);
        if (ctx_ctrl[c][0]) cores[c].expect_disabled = 0;
        apb.write(ctx_reg(c, 12'h00), ctx_ctrl[c]);
        apb.check(ctx_reg(c, 12'h00), ctx_ctrl[c], 32'h3);
      end
    endtask

    static function bit [11:0] ctx_reg(int ctx, bit [11:0] offset);
      return 12'h100 + 12'(ctx) * 12'h080 + offset;
    endfunction

    // Move a context's window in the design and the reference
    task set_window(int ctx, longint unsigned base, longint unsigned bound);
      win_base[ctx]  = base;
      win_bound[ctx] = bound;
      model.set_window(ctx, base, bound);
      mem.add_window(ctx, base, bound);
      apb.write(ctx_reg(ctx, 12'h08), base[31:0]);
      apb.write(ctx_reg(ctx, 12'h0C), {16'h0, base[47:32]});
      apb.write(ctx_reg(ctx, 12'h10), bound[31:0]);
      apb.write(ctx_reg(ctx, 12'h14), {16'h0, bound[47:32]});
      apb.check(ctx_reg(ctx, 12'h08), base[31:0]);
      apb.check(ctx_reg(ctx, 12'h14), {16'h0, bound[47:32]});
    endtask

    // Read errors on whole lines, in the memory model and the reference alike
    function void add_read_error(longint unsigned line, bit [1:0] resp);
      mem.add_error(line, line + LineBytes, resp, 0);
      model.add_read_error(line, line + LineBytes, resp);
    endfunction

    function void remove_read_error(longint unsigned line);
      mem.remove_error(line, line + LineBytes, 0);
      model.remove_read_error(line, line + LineBytes);
    endfunction

    // Start the reference again from reset, keeping only the windows
    function void fresh_model();
      model = new();
      model.arith_extended_legal = arith_extended_legal;
      model.mem_extended_legal = mem_extended_legal;
      model.xlu_extended_legal = xlu_extended_legal;
      foreach (cores[c]) cores[c].model = model;
      foreach (ctx_used[c]) if (ctx_used[c]) model.set_window(c, win_base[c], win_bound[c]);
      mem.written.delete();
      mem.write_count.delete();
    endfunction

    // Every ready and valid output must be low while rst_ni is low
    function void check_reset_outputs(string when);
      string bad = "";
      if (vif.vpu_core_issue_ready !== '0) bad = {bad, " vpu_core_issue_ready_o"};
      if (vif.vpu_core_vl_valid !== '0) bad = {bad, " vpu_core_vl_valid_o"};
      if (vif.vpu_core_cmpl_valid !== '0) bad = {bad, " vpu_core_cmpl_valid_o"};
      if (vif.vpu_core_error !== '0) bad = {bad, " vpu_core_error_o"};
      if (vif.vpu_irq !== 1'b0) bad = {bad, " vpu_irq_o"};
      if (vif.vpu_apb_rsp.pready !== 1'b0) bad = {bad, " pready"};
      if (vif.vpu_mem_ar_valid !== '0) bad = {bad, " vpu_mem_ar_valid_o"};
      if (vif.vpu_mem_r_ready !== '0) bad = {bad, " vpu_mem_r_ready_o"};
      if (vif.vpu_mem_aw_valid !== '0) bad = {bad, " vpu_mem_aw_valid_o"};
      if (vif.vpu_mem_w_valid !== '0) bad = {bad, " vpu_mem_w_valid_o"};
      if (vif.vpu_mem_b_ready !== '0) bad = {bad, " vpu_mem_b_ready_o"};
      if (bad != "") sph_tb_log::fail($sformatf("%s, not low:%s", when, bad));
    endfunction

    // Reset the block with the cores, memories and APB host, checking the outputs meanwhile
    task reset_block(int cycles);
      foreach (ports[p]) ports[p].reset();
      foreach (cores[c]) cores[c].reset();
      foreach (tag_next[c]) tag_next[c] = 0;
      vif.apb_vpu_req = '0;
      vif.rst_n = 0;
      sph_tb_log::info($sformatf("reset asserted for %0d cycles", cycles));
      #1;
      check_reset_outputs("just after rst_ni fell");
      repeat (cycles) begin
        @(negedge vif.clk);
        check_reset_outputs("in reset");
        @(posedge vif.clk);
      end

      // Release just after an edge so that it is synchronous
      #1;
      vif.rst_n = 1;
      sph_tb_log::info("reset released");
    endtask

    function void start_cores();
      foreach (cores[c]) if (ctx_used[c]) cores[c].go = 1;
    endfunction

    function bit cores_done();
      foreach (cores[c]) if (ctx_used[c] && !cores[c].done()) return 0;
      return 1;
    endfunction

    task wait_cores();
      while (!cores_done()) @(posedge vif.clk);
      sph_tb_log::info("every program has completed");
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    // Wait until no memory transaction has been open for a while
    task wait_quiet();
      int quiet = 0;
      while (quiet < quiet_cycles) begin
        bit idle = 1;
        @(posedge vif.clk);
        foreach (ports[p]) if (!ports[p].idle()) idle = 0;
        quiet = idle ? quiet + 1 : 0;
      end
      sph_tb_log::info("memory is quiet");
    endtask

    function string outstanding();
      string s = "";
      foreach (cores[c]) if (ctx_used[c]) s = {s, cores[c].status(), "; "};
      foreach (ports[p]) s = {s, ports[p].status(), "; "};
      return s;
    endfunction

    // Compare every byte written on either side
    function void compare_memory();
      longint unsigned addrs[$];
      bit seen[longint unsigned];
      int mismatches = 0;
      int checked = 0;
      string first = "";
      model.mem_touched_addrs(addrs);
      foreach (mem.written[a]) addrs.push_back(a);
      foreach (addrs[i]) begin
        longint unsigned a = addrs[i];
        if (seen.exists(a)) continue;
        seen[a] = 1;
        if (mem.in_error_range(a)) continue;
        if (!model.mem_touched(a)) begin
          if (first == "") first = $sformatf("byte 0x%0h written, but never by the reference", a);
          mismatches++;
          continue;
        end
        if (!model.mem_known(a)) continue;
        checked++;
        if (mem.read(a) != model.mem_read(a)) begin
          if (first == "")
            first = $sformatf(
                "byte 0x%0h is 0x%02h, expected 0x%02h", a, mem.read(a), model.mem_read(a)
            );
          mismatches++;
        end
      end
      sph_tb_log::info($sformatf("compared %0d bytes of memory, %0d differ", checked, mismatches));
      if (mismatches > 0)
        sph_tb_log::fail($sformatf("%0d memory bytes differ, first %s", mismatches, first));
    endfunction

    function void compare_write_counts();
      int checked;
      string error = mem.check_write_counts(model, checked);
      sph_tb_log::info($sformatf("checked the write count of %0d stored bytes", checked));
      if (error != "") sph_tb_log::fail(error);
    endfunction

    task run();
      init_inputs();
      clock = new(vif);
      watchdog = new(vif, this);
      mem = new();
      foreach (ports[p]) ports[p] = new(vif, p, mem);
      model = new();
      progs = new();
      model.arith_extended_legal = arith_extended_legal;
      progs.arith_extended_legal = arith_extended_legal;
      foreach (cores[c]) cores[c] = new(vif, c, model, this);
      apb = new(vif);
      read_plusargs();
      void'($urandom(seed));
      sph_tb_log::info(
          $sformatf(
          "test %s, seed %0d, %0d contexts, %0d ports, VLEN %0d", name, seed, NumCtx, NumPorts, Vlen
          ));

      fork
        clock.run();
      join_none
      clock.reset($urandom_range(16, 4));
      sph_tb_log::info("reset released");
      fork
        watchdog.run();
      join_none
      foreach (ports[p]) begin
        automatic int port = p;
        fork
          ports[port].run();
        join_none
      end
      foreach (cores[c]) begin
        automatic int ctx = c;
        fork
          cores[ctx].run();
        join_none
      end

      sph_tb_log::info("phase: build");
      model.reset();
      build();
      model.mem_extended_legal = mem_extended_legal;
      if (xlu_extended_legal) model.xlu_extended_legal = 1;
      sph_tb_log::info("phase: configure");
      configure_contexts();
      sph_tb_log::info("phase: run");
      body();
      sph_tb_log::info("phase: drain");
      wait_quiet();
      sph_tb_log::info("phase: check");
      compare_memory();
      compare_write_counts();
      final_checks();
      foreach (cores[c])
        if (ctx_used[c])
          sph_tb_log::info($sformatf(
                           "context %0d: %0d responses, %0d traps, %0d discarded",
                           c,
                           cores[c].responses,
                           cores[c].traps,
                           cores[c].discarded
                           ));
      sph_tb_log::pass();
    endtask
  endclass

endpackage
