// Load-store queue load path testbench

module sph_lsq_load_tb;
  timeunit 1ns; timeprecision 10ps;
  import sph_pkg::*;

  localparam int TimeoutCycles = 100_000;
  localparam longint unsigned WinBase = 64'h0000_0100_0000_0000;
  localparam longint unsigned WinSpan = 64'h0000_0000_1000_0000;
  localparam longint unsigned WinSize = 64'h0000_0000_0100_0000;
  localparam longint unsigned Region = 64'h0000_0000_0001_0000;
  localparam int RegBytes = Vlen / 8;
  localparam int RowBytes = RegBytes / RowsPerReg;
  localparam int LgBytes = LgRowW / 8;
  localparam int RdMin = Small ? 12 : 16;
  localparam int RdCap = Small ? 20 : 32;
  localparam int EarlyReserve = 8;
  localparam int MaxInFlight = 6;
  localparam int StaleGrace = 3;

  typedef class uop_c;

  // One load instruction and what the testbench expects of it
  class load_c;
    int number;
    int ctx;
    mem_mode_e mode;
    int sew;
    int ieew;
    int lmul;
    int vl;
    int vstart;
    bit masked;
    bit early;
    longint unsigned base;
    longint signed stride;
    longint unsigned region;
    longint unsigned addr[];
    bit active[];
    bit mask_bits[];
    byte unsigned index_image[];
    int window_fault;
    cause_t window_cause;
    int bus_fault;
    int fault;
    int gen;
    int epoch;
    int moq;
    int next_uop;
    int dispatch_after;
    bit aborted;
    int written[];
    int unsigned accepted_at;
    bit requested[longint unsigned];
    bit returned[longint unsigned];
    uop_c ops[int];

    function int size();
      return sew / 8;
    endfunction

    function int per_reg();
      return RegBytes / size();
    endfunction

    function int uops();
      return (vl + per_reg() - 1) / per_reg();
    endfunction

    // Lowest element that can be requested past
    function int request_limit();
      return (window_fault < 0) ? vl : window_fault;
    endfunction

    // Row of an element within its register
    function int row_of(int elem);
      return (elem % per_reg()) * size() / RowBytes;
    endfunction
  endclass

  // One dispatched micro-op
  class uop_c;
    load_c insn;
    int u;
    int rob;
    int vd;
    int epoch;
    bit done;
    bit fault;
    int fault_elem;
    cause_t cause;
    int posts;
    int unsigned dispatched_at;
    int post_seen[RowsPerReg][NumLg];
    lg_halves_t post_mask[RowsPerReg][NumLg];
    lg_halves_t write_mask[RowsPerReg][NumLg];

    function new();
      done = 1'b0;
      fault = 1'b0;
      fault_elem = 0;
      cause = '0;
      posts = 0;
      dispatched_at = 0;
      for (int row = 0; row < RowsPerReg; row++) begin
        for (int g = 0; g < NumLg; g++) begin
          post_seen[row][g]  = 0;
          post_mask[row][g]  = '0;
          write_mask[row][g] = '0;
        end
      end
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  ctx_cfg_t [NumCtx-1:0] cfg;
  flush_t flush;
  epoch_t [NumCtx-1:0] epoch;
  commit_t [NumCtx-1:0] commit;
  logic [NumCtx-1:0] desc_valid;
  mem_desc_t [NumCtx-1:0] desc;
  logic [NumCtx-1:0] desc_ready;
  moq_idx_t [NumCtx-1:0] moq_tail;
  logic disp_valid;
  uop_t disp_uop;
  logic [NumCtx-1:0][2:0] sdb_credit;
  logic [NumCtx-1:0] sdb_shared;
  logic [NumCtx-1:0] sdb_wait;
  fof_done_t fof;
  lsq_done_t done;
  store_err_t [NumPorts-1:0] store_err;
  xfer_data_t [NumLg-1:0] xfer;
  vrf_wr_t [NumLg-1:0] wr;
  logic [NumLg-1:0] wr_ready;
  row_post_t [NumLg-1:0] post;
  logic [NumCtx-1:0] idx_free;
  mask_dist_t mask;
  logic isc_in_valid;
  isc_in_t isc_in;
  logic isc_in_ready;
  logic isc_out_valid;
  isc_out_t isc_out;
  logic isc_out_ready;
  logic [NumPorts-1:0] ar_valid;
  axi_ar_t [NumPorts-1:0] ar;
  logic [NumPorts-1:0] ar_ready;
  logic [NumPorts-1:0] r_valid;
  axi_r_t [NumPorts-1:0] r;
  logic [NumPorts-1:0] r_ready;
  logic [NumPorts-1:0] aw_valid;
  axi_aw_t [NumPorts-1:0] aw;
  logic [NumPorts-1:0] w_valid;
  axi_w_t [NumPorts-1:0] w;
  logic [NumCtx-1:0] mem_stall;
  logic [NumCtx-1:0] stale;

  sph_lsq u_lsq (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_all_ctx_i         (cfg),
      .ctu_all_flush_i       (flush),
      .ctu_all_epoch_i       (epoch),
      .ctu_all_commit_i      (commit),
      .issue_lsq_desc_valid_i(desc_valid),
      .issue_lsq_desc_i      (desc),
      .lsq_issue_desc_ready_o(desc_ready),
      .lsq_issue_moq_tail_o  (moq_tail),
      .issue_lsq_valid_i     (disp_valid),
      .issue_all_uop_i       (disp_uop),
      .lsq_issue_sdb_credit_o(sdb_credit),
      .lsq_issue_sdb_shared_o(sdb_shared),
      .lsq_issue_sdb_wait_o  (sdb_wait),
      .lsq_issue_fof_o       (fof),
      .lsq_ctu_done_o        (done),
      .lsq_all_store_err_o   (store_err),
      .lg_lsq_xfer_i         (xfer),
      .lsq_lg_wr_o           (wr),
      .lg_lsq_wr_ready_i     (wr_ready),
      .lsq_rs_post_o         (post),
      .lsq_rs_idx_free_o     (idx_free),
      .xlu_all_mask_i        (mask),
      .lsq_isc_valid_o       (isc_in_valid),
      .lsq_isc_o             (isc_in),
      .isc_lsq_ready_i       (isc_in_ready),
      .isc_lsq_valid_i       (isc_out_valid),
      .isc_lsq_i             (isc_out),
      .lsq_isc_ready_o       (isc_out_ready),
      .lsq_mem_ar_valid_o    (ar_valid),
      .lsq_mem_ar_o          (ar),
      .mem_lsq_ar_ready_i    (ar_ready),
      .mem_lsq_r_valid_i     (r_valid),
      .mem_lsq_r_i           (r),
      .lsq_mem_r_ready_o     (r_ready),
      .lsq_mem_aw_valid_o    (aw_valid),
      .lsq_mem_aw_o          (aw),
      .mem_lsq_aw_ready_i    ('0),
      .lsq_mem_w_valid_o     (w_valid),
      .lsq_mem_w_o           (w),
      .mem_lsq_w_ready_i     ('0),
      .mem_lsq_b_valid_i     ('0),
      .mem_lsq_b_i           ('0),
      .lsq_mem_b_ready_o     (),
      .lsq_cfg_mem_stall_o   (mem_stall),
      .lsq_cfg_mem_busy_o    (),
      .lsq_ctu_stale_o       (stale)
  );

  sph_isc u_isc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctu_all_flush_i(flush),
      .ctu_all_epoch_i(epoch),
      .lsq_isc_valid_i(isc_in_valid),
      .lsq_isc_i      (isc_in),
      .isc_lsq_ready_o(isc_in_ready),
      .isc_lsq_valid_o(isc_out_valid),
      .isc_lsq_o      (isc_out),
      .lsq_isc_ready_i(isc_out_ready)
  );

  always #1 clk = !clk;

  string test_name = "lsq_load_forms";
  bit verbose = 1'b0;
  int mask_percent = 0;
  int unsigned cycle = 0;
  int errors = 0;
  int unsigned flush_cycle[NumCtx];
  int idx_credit[NumCtx];

  function automatic void fail(string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    errors++;
    if (errors > 30) begin
      $display("TEST FAILED: %s, too many errors", test_name);
      $fatal(1);
    end
  endfunction

  // Give up on a hang
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TimeoutCycles) begin
      dump_state();
      $display("TEST FAILED: %s: time-out after %0d cycles", test_name, TimeoutCycles);
      $fatal(1);
    end
  end

  // Memory contents: a 32-bit value per word, changed by a context's flush
  int gen[NumCtx];

  function automatic logic [31:0] word_value(longint unsigned addr, int generation);
    logic [63:0] x = addr ^ (64'(generation) << 52);
    x = x * 64'h9E37_79B9_7F4A_7C15;
    return x[58:27] ^ x[31:0];
  endfunction

  function automatic int ctx_of(longint unsigned addr);
    if (addr < WinBase) return -1;
    if ((addr - WinBase) % WinSpan >= WinSize) return -1;
    if ((addr - WinBase) / WinSpan >= NumCtx) return -1;
    return int'((addr - WinBase) / WinSpan);
  endfunction

  // Instructions by region, micro-ops by ROB entry and by register
  load_c by_region[longint unsigned][$];
  uop_c by_rob[NumCtx][RobEntries];
  uop_c by_preg[NumPregs];
  bit bad_line[longint unsigned];

  // AXI read slave: latency, out-of-order R, backpressure and SLVERR
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int sent;
    int ctx;
    int gen;
    int epoch;
    int unsigned due;
    int unsigned issued;
  } read_t;

  read_t reads[NumPorts][$];
  bit r_busy[NumPorts];
  int lat_min = 40;
  int lat_max = 300;
  int ar_ready_percent = 70;
  int beats_out[NumPorts][NumCtx];
  int beats_total[NumPorts][NumCtx];
  int beats_peak[NumPorts][NumCtx];
  int stale_reads[NumCtx];
  int stale_low_cycles = 0;
  int ar_count = 0;
  int ready_in_reset = 0;
  int masked_writes = 0;
  int stale_low_writes = 0;
  bit stale_strict = 1'b0;

  // Check every line of an AR against the instruction that owns its region
  function automatic void check_ar(int p, axi_ar_t req);
    int c = ctx_of(req.addr);
    int beats = int'(req.len) + 1;
    longint unsigned last = req.addr + beats * LineBytes - 1;
    if (req.addr % LineBytes != 0) fail($sformatf("AR at 0x%0h not line aligned", req.addr));
    if (req.size != 3'd6 || req.burst != AxiBurstIncr || req.len > 3)
      fail($sformatf(
           "AR at 0x%0h with size %0d burst %0d len %0d", req.addr, req.size, req.burst, req.len));
    if (req.cache != 4'b0011 || req.prot != 3'b010)
      fail($sformatf("AR at 0x%0h with cache %b prot %b", req.addr, req.cache, req.prot));
    if (req.addr / InterleaveBytes != last / InterleaveBytes)
      fail($sformatf("AR at 0x%0h of %0d beats crosses a chunk", req.addr, beats));
    if ((req.addr / InterleaveBytes) % NumPorts != p)
      fail($sformatf("AR at 0x%0h on port %0d", req.addr, p));
    if (c < 0 || ctx_of(last) != c) begin
      fail($sformatf("AR at 0x%0h of %0d beats outside every window", req.addr, beats));
      return;
    end
    if (req.addr < cfg[c].win_base || last >= cfg[c].win_bound)
      fail($sformatf("AR at 0x%0h outside context %0d's window", req.addr, c));
    for (int b = 0; b < beats; b++) begin
      longint unsigned line = req.addr + b * LineBytes;
      longint unsigned key = (line - WinBase) / Region;
      bit wanted = 1'b0;
      if (!by_region.exists(key)) begin
        fail($sformatf("AR line 0x%0h in no instruction's region", line));
        continue;
      end
      foreach (by_region[key][n]) begin
        load_c insn = by_region[key][n];
        bit serves = 1'b0;
        for (int i = 0; i < insn.request_limit() && !serves; i++) begin
          if (insn.active[i] && insn.addr[i] / LineBytes == line / LineBytes) serves = 1'b1;
        end
        if (serves) insn.requested[line] = 1'b1;
        wanted = wanted || serves;
      end
      if (!wanted)
        fail($sformatf("AR line 0x%0h serves no element below the fault of any load there", line));
    end
  endfunction

  // Accept AR, count trackers, return R beats
  always @(posedge clk) begin
    if (!rst_n) begin
      if (ar_valid != '0 && cycle > 2) fail("AR valid during reset");
      if ((r_ready != '0 || desc_ready != '0) && cycle > 2) ready_in_reset++;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ar_valid[p] && ar_ready[p]) begin
          read_t rd;
          rd.id = int'(ar[p].id);
          rd.addr = ar[p].addr;
          rd.beats = int'(ar[p].len) + 1;
          rd.sent = 0;
          rd.ctx = ctx_of(ar[p].addr);
          rd.gen = (rd.ctx >= 0) ? gen[rd.ctx] : 0;
          rd.epoch = (rd.ctx >= 0) ? int'(epoch[rd.ctx]) : 0;
          rd.due = cycle + $urandom_range(lat_max, lat_min);
          rd.issued = cycle;
          foreach (reads[p][i]) begin
            if (reads[p][i].id == rd.id)
              fail($sformatf("ARID %0d on port %0d reused while in flight", rd.id, p));
          end
          check_ar(p, ar[p]);
          reads[p].push_back(rd);
          ar_count++;
          if (rd.ctx >= 0) begin
            beats_out[p][rd.ctx] += rd.beats;
            beats_total[p][rd.ctx] += rd.beats;
            if (beats_out[p][rd.ctx] > beats_peak[p][rd.ctx])
              beats_peak[p][rd.ctx] = beats_out[p][rd.ctx];
          end
        end
        if (r_valid[p] && r_ready[p]) begin
          r_busy[p] = 1'b0;
          foreach (reads[p][i]) begin
            if (reads[p][i].id == int'(r[p].id)) begin
              mark_returned(reads[p][i].addr + reads[p][i].sent * LineBytes, reads[p][i].issued);
              reads[p][i].sent++;
              if (reads[p][i].ctx >= 0) beats_out[p][reads[p][i].ctx]--;
              if (reads[p][i].sent == reads[p][i].beats) reads[p].delete(i);
              break;
            end
          end
        end
        check_trackers(p);
      end
    end
  end

  // A returned line counts for every load there that was accepted before its AR
  function automatic void mark_returned(longint unsigned line, int unsigned issued);
    longint unsigned key = (line - WinBase) / Region;
    if (!by_region.exists(key)) return;
    foreach (by_region[key][n]) begin
      load_c insn = by_region[key][n];
      if (insn.accepted_at <= issued) insn.returned[line] = 1'b1;
    end
  endfunction

  // Trackers in use are at least the beats still on AXI
  function automatic void check_trackers(int p);
    int total = 0;
    int shared = 0;
    int shared_pool = NumRdTrk;
    for (int c = 0; c < NumCtx; c++) begin
      int limit = int'(cfg[c].rdtrk_min) + int'(cfg[c].rdtrk_cap);
      total += beats_out[p][c];
      shared_pool -= int'(cfg[c].rdtrk_min);
      if (beats_out[p][c] > int'(cfg[c].rdtrk_min)) shared += beats_out[p][c] - cfg[c].rdtrk_min;
      if (beats_out[p][c] > limit)
        fail($sformatf(
             "context %0d has %0d reads on port %0d, above its minimum plus cap %0d",
             c,
             beats_out[p][c],
             p,
             limit
             ));
    end
    if (total > NumRdTrk)
      fail($sformatf("%0d reads on port %0d, above %0d trackers", total, p, NumRdTrk));
    if (shared > shared_pool)
      fail($sformatf(
           "%0d reads past the minimums on port %0d, above the shared %0d", shared, p, shared_pool
           ));
  endfunction

  // Drive R after each edge
  always @(posedge clk) begin
    #0.1;
    for (int p = 0; p < NumPorts; p++) begin
      ar_ready[p] = rst_n && ($urandom_range(99, 0) < ar_ready_percent);
      if (!r_busy[p]) begin
        int pick[$];
        pick.delete();
        r_valid[p] = 1'b0;
        foreach (reads[p][i]) if (reads[p][i].due <= cycle) pick.push_back(i);
        if (rst_n && pick.size() > 0 && $urandom_range(9, 0) != 0) begin
          automatic int i;
          automatic longint unsigned line;
          i = pick[$urandom_range(pick.size()-1, 0)];
          line = reads[p][i].addr + reads[p][i].sent * LineBytes;
          r_valid[p] = 1'b1;
          r_busy[p] = 1'b1;
          r[p].id = ArIdW'(reads[p][i].id);
          r[p].last = (reads[p][i].sent + 1 == reads[p][i].beats);
          r[p].resp = bad_line.exists(line / LineBytes) ? AxiRespSlverr : AxiRespOkay;
          for (int k = 0; k < LineBytes / 4; k++)
          r[p].data[32*k+:32] = word_value(line + 4 * k, reads[p][i].gen);
        end
      end
    end
  end

  // Count flushed reads still on AXI, and cycles in which stale is low beside them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        automatic int old;
        old = 0;
        for (int p = 0; p < NumPorts; p++) begin
          foreach (reads[p][i]) if (reads[p][i].ctx == c && reads[p][i].epoch != epoch[c]) old++;
        end
        stale_reads[c] = old;
        if (old > 0 && !stale[c] && cycle > flush_cycle[c] + StaleGrace) stale_low_cycles++;
      end
    end
  end

  // Elements past a bus error may be delivered before the error returns
  function automatic bit lenient(uop_c op);
    return op.insn.bus_fault >= 0 && op.u >= op.insn.bus_fault / op.insn.per_reg();
  endfunction

  // Map a half of a lane group row slice to the element and its byte
  function automatic void half_place(load_c insn, int u, int row, int g, int h, output int elem,
                                     output int offset);
    int byte_in_reg = row * RowBytes + g * LgBytes + h * 4;
    elem   = u * insn.per_reg() + byte_in_reg / insn.size();
    offset = byte_in_reg % insn.size();
  endfunction

  // Halves of one row slice that the micro-op must deliver
  function automatic lg_halves_t expected_halves(uop_c op, int row, int g);
    lg_halves_t halves = '0;
    for (int h = 0; h < LgHalves; h++) begin
      int elem;
      int offset;
      half_place(op.insn, op.u, row, g, h, elem, offset);
      if (elem < op.insn.vl && elem < op.insn.fault && op.insn.active[elem]) halves[h] = 1'b1;
    end
    return halves;
  endfunction

  // Return crossbar writes and row posts
  int writes = 0;
  int posts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NumLg; g++) begin
        if (wr[g].valid && wr_ready[g]) check_write(g, wr[g]);
        if (post[g].valid) check_post(g, post[g]);
      end
    end
  end

  function automatic void check_write(int g, vrf_wr_t write);
    uop_c op = by_preg[write.preg];
    writes++;
    if (verbose)
      $display(
          "[%0t] write group %0d p%0d row %0d halves %b context %0d epoch %0d",
          $time,
          g,
          write.preg,
          write.row,
          write.half_en,
          write.ctx,
          write.epoch
      );
    if (write.epoch != epoch[write.ctx]) begin
      if (cycle > flush_cycle[write.ctx] + StaleGrace && !stale[write.ctx]) stale_low_writes++;
      if (cycle > flush_cycle[write.ctx] + StaleGrace && !stale[write.ctx] && stale_strict)
        fail($sformatf(
             "write to p%0d of flushed context %0d epoch %0d with stale low",
             write.preg,
             write.ctx,
             write.epoch
             ));
      return;
    end
    if (op == null || op.insn.ctx != int'(write.ctx) || op.epoch != int'(write.epoch)) begin
      fail($sformatf(
           "write to p%0d row %0d of context %0d, which no load of it owns",
           write.preg,
           write.row,
           write.ctx
           ));
      return;
    end
    if (op.post_seen[write.row][g] != 0)
      fail($sformatf(
           "load %0d micro-op %0d row %0d group %0d written after its post",
           op.insn.number,
           op.u,
           write.row,
           g
           ));
    for (int h = 0; h < LgHalves; h++) begin
      int elem;
      int offset;
      if (!write.half_en[h]) continue;
      half_place(op.insn, op.u, int'(write.row), g, h, elem, offset);
      if (elem >= op.insn.vstart && elem < op.insn.vl && !op.insn.mask_bits[elem]) begin
        if (masked_writes == 0)
          $display(
              "[%0t] note: load %0d element %0d is masked off and written, outside the delivered set (micro-op %0d row %0d group %0d half %0d)",
              $time,
              op.insn.number,
              elem,
              op.u,
              write.row,
              g,
              h
          );
        masked_writes++;
        continue;
      end
      if (elem >= op.insn.vl || !op.insn.active[elem]) begin
        fail($sformatf(
             "load %0d element %0d written but not active (micro-op %0d row %0d group %0d half %0d)",
             op.insn.number,
             elem,
             op.u,
             write.row,
             g,
             h
             ));
        continue;
      end
      if (elem >= op.insn.request_limit()) begin
        fail($sformatf(
             "load %0d element %0d written at or past the fault at %0d",
             op.insn.number,
             elem,
             op.insn.request_limit()
             ));
        continue;
      end
      if (elem >= op.insn.fault) continue;
      op.write_mask[write.row][g][h] = 1'b1;
      op.insn.written[2*elem+offset/4]++;
      if (op.insn.written[2*elem+offset/4] > 1)
        fail($sformatf("load %0d element %0d delivered twice", op.insn.number, elem));
      if (write.data[32*h+:32] != word_value(op.insn.addr[elem] + offset, op.insn.gen))
        fail($sformatf(
             "load %0d element %0d half %0d is 0x%08h, expected 0x%08h from 0x%0h",
             op.insn.number,
             elem,
             offset / 4,
             write.data[32*h+:32],
             word_value(
                 op.insn.addr[elem] + offset, op.insn.gen
             ),
             op.insn.addr[elem] + offset
             ));
    end
  endfunction

  function automatic void check_post(int g, row_post_t row_post);
    uop_c op = by_rob[row_post.ctx][row_post.rob];
    posts++;
    if (row_post.epoch != epoch[row_post.ctx]) begin
      if (cycle > flush_cycle[row_post.ctx] + StaleGrace && !stale[row_post.ctx])
        fail($sformatf("post of flushed context %0d epoch %0d", row_post.ctx, row_post.epoch));
      return;
    end
    if (op == null || op.epoch != int'(row_post.epoch)) begin
      fail($sformatf(
           "post for ROB entry %0d of context %0d, which holds no load", row_post.rob, row_post.ctx
           ));
      return;
    end
    op.posts++;
    op.post_seen[row_post.row][g]++;
    op.post_mask[row_post.row][g] = row_post.delivered;
    check_post_order(g, op, int'(row_post.row));
    if (op.post_seen[row_post.row][g] > 1)
      fail($sformatf(
           "load %0d micro-op %0d row %0d group %0d posted twice",
           op.insn.number,
           op.u,
           row_post.row,
           g
           ));
    if (row_post.delivered != op.write_mask[row_post.row][g])
      fail($sformatf(
           "load %0d micro-op %0d row %0d group %0d posts %b but wrote %b",
           op.insn.number,
           op.u,
           row_post.row,
           g,
           row_post.delivered,
           op.write_mask[row_post.row][g]
           ));
    if (row_post.delivered != expected_halves(op, int'(row_post.row), g))
      fail($sformatf(
           "load %0d micro-op %0d row %0d group %0d posts %b, expected %b",
           op.insn.number,
           op.u,
           row_post.row,
           g,
           row_post.delivered,
           expected_halves(
               op, int'(row_post.row), g
           )
           ));
  endfunction

  // A row is posted after the rows below it and the earlier micro-ops, and only once every line
  // of the micro-op was requested and every line of rows 0 to this one has returned
  function automatic void check_post_order(int g, uop_c op, int row);
    load_c insn = op.insn;
    int epr = insn.per_reg();
    for (int below = 0; below < row; below++) begin
      if (op.post_seen[below][g] == 0)
        fail($sformatf(
             "load %0d micro-op %0d group %0d posts row %0d before row %0d",
             insn.number,
             op.u,
             g,
             row,
             below
             ));
    end
    for (int u = insn.vstart / epr; u < op.u; u++) begin
      bit complete = insn.ops.exists(u);
      for (int r = 0; r < RowsPerReg && complete; r++)
      if (insn.ops[u].post_seen[r][g] == 0) complete = 1'b0;
      if (!complete)
        fail($sformatf(
             "load %0d micro-op %0d group %0d posts row %0d before micro-op %0d is posted",
             insn.number,
             op.u,
             g,
             row,
             u
             ));
    end
    for (int e = op.u * epr; e < (op.u + 1) * epr && e < insn.request_limit(); e++) begin
      longint unsigned line;
      if (!insn.active[e]) continue;
      line = insn.addr[e] / LineBytes * LineBytes;

      // Address generation must have passed the micro-op, but a sorter group of higher rows
      // may still be on its way to AR, so only the rows up to this one must be requested
      if (insn.row_of(e) <= row && !insn.requested.exists(line)) begin
        fail($sformatf(
             "load %0d micro-op %0d row %0d group %0d posted before element %0d was requested",
             insn.number,
             op.u,
             row,
             g,
             e
             ));
        break;
      end
      if (insn.row_of(e) <= row && !insn.returned.exists(line)) begin
        fail($sformatf(
             "load %0d micro-op %0d row %0d group %0d posted before the line of element %0d returned",
             insn.number,
             op.u,
             row,
             g,
             e
             ));
        break;
      end
    end
  endfunction

  // Completion reports
  int reports = 0;

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      automatic uop_c op;
      op = by_rob[done.ctx][done.rob];
      reports++;
      if (done.epoch != epoch[done.ctx]) begin
        if (cycle > flush_cycle[done.ctx] + StaleGrace && !stale[done.ctx])
          fail($sformatf("report of flushed context %0d epoch %0d", done.ctx, done.epoch));
      end else if (op == null || op.epoch != int'(done.epoch)) begin
        fail($sformatf(
             "report for ROB entry %0d of context %0d, which holds no load", done.rob, done.ctx));
      end else begin
        if (op.done) fail($sformatf("load %0d micro-op %0d reported twice", op.insn.number, op.u));
        op.done = 1'b1;
        op.fault = done.fault;
        op.fault_elem = int'(done.fault_elem);
        op.cause = done.cause;
      end
    end
  end

  // Build one load: kind 0 random, 1 window fault, 2 bus error, 3 long early load, 4 masked
  // unit-stride load with every element masked off
  int regions_used[NumCtx];

  function automatic load_c make_load(int c, int number, int kind);
    load_c insn = new();
    int size;
    int epr;
    int total;
    longint unsigned window_base = WinBase + c * WinSpan;
    longint unsigned window_bound = window_base + WinSize;
    insn.number = number;
    insn.ctx = c;
    insn.sew = $urandom_range(1, 0) ? 64 : 32;
    insn.ieew = $urandom_range(1, 0) ? 64 : 32;
    case ($urandom_range(
        19, 0
    )) inside
      [0 : 5]:   insn.mode = MemUnit;
      [6 : 10]:  insn.mode = MemStrided;
      [11 : 15]: insn.mode = MemIdxUnord;
      default:   insn.mode = MemIdxOrd;
    endcase
    insn.lmul   = 1 << $urandom_range(2, 0);
    insn.masked = ($urandom_range(99, 0) < mask_percent);
    if (kind == 3) begin
      insn.mode = MemUnit;
      insn.sew = 64;
      insn.lmul = 8;
      insn.masked = 1'b0;
    end
    if (kind == 4) begin
      insn.mode   = MemUnit;
      insn.masked = 1'b1;
    end
    if (insn.mode inside {MemIdxOrd, MemIdxUnord} && insn.sew == 32 && insn.ieew == 64 &&
        insn.lmul > 4)
      insn.lmul = 4;
    size = insn.size();
    epr = insn.per_reg();
    total = epr * insn.lmul;
    insn.vl = (kind == 3 || $urandom_range(3, 0) == 0) ? total : $urandom_range(total, 1);
    insn.vstart = ($urandom_range(4, 0) == 0) ? $urandom_range(insn.vl - 1, 0) : 0;
    if (kind != 0) insn.vstart = 0;
    insn.early  = !insn.masked && (insn.mode inside {MemUnit, MemStrided});
    insn.region = regions_used[c];
    regions_used[c]++;
    insn.base   = window_base + insn.region * Region + size * $urandom_range(32, 0);
    insn.stride = size * $urandom_range(10, 0);
    if (kind != 2 && $urandom_range(3, 0) == 0) begin
      insn.stride = -insn.stride;
      insn.base += Region / 2;
    end
    insn.window_fault = -1;
    insn.bus_fault = -1;
    insn.window_cause = CauseLoadAccess;

    // Mask, indices and addresses
    insn.addr = new[total];
    insn.active = new[total];
    insn.mask_bits = new[total];
    insn.written = new[2 * total];
    foreach (insn.written[i]) insn.written[i] = 0;
    insn.aborted = 1'b0;
    insn.next_uop = 0;
    insn.index_image = new[total * insn.ieew / 8];
    for (int i = 0; i < total; i++) begin
      longint unsigned index;
      insn.mask_bits[i] = insn.masked ? ($urandom_range(3, 0) != 0) : 1'b1;
      if (i > 0 && $urandom_range(5, 0) == 0) index = insn.addr[$urandom_range(i-1, 0)] - insn.base;
      else if ($urandom_range(1, 0) == 0) index = size * $urandom_range(Region / 2 / size - 1, 0);
      else index = size * (i + $urandom_range(7, 0));
      case (insn.mode)
        MemUnit: insn.addr[i] = insn.base + i * size;
        MemStrided: insn.addr[i] = insn.base + longint'(i) * insn.stride;
        default: insn.addr[i] = insn.base + index;
      endcase
    end
    if (insn.masked && ($urandom_range(9, 0) == 0 || kind == 4)) begin
      foreach (insn.mask_bits[i]) insn.mask_bits[i] = 1'b0;
    end

    // Window and alignment fault part way through
    if (kind == 1) begin
      int k = $urandom_range(insn.vl - 1, insn.vl / 3);
      insn.mask_bits[k] = 1'b1;
      if (insn.mode inside {MemIdxOrd, MemIdxUnord}) begin
        if ($urandom_range(2, 0) == 0) begin
          insn.addr[k] += 4 - (size == 8 ? 0 : 2);
          insn.window_cause = CauseLoadMisaligned;
        end else begin
          insn.addr[k] = window_bound + size * $urandom_range(64, 0);
        end
      end else begin
        insn.stride = size * $urandom_range(3, 1);
        insn.base   = window_bound - k * insn.stride;
        insn.region = (insn.base - window_base) / Region;
        for (int i = 0; i < total; i++) insn.addr[i] = insn.base + longint'(i) * insn.stride;
        if (insn.mode == MemUnit) begin
          insn.base = window_bound - k * size;
          for (int i = 0; i < total; i++) insn.addr[i] = insn.base + i * size;
        end
      end
    end

    // Elements that count, and the first window or alignment fault
    for (int i = 0; i < total; i++) begin
      insn.active[i] = insn.mask_bits[i] && i >= insn.vstart && i < insn.vl;
      if (insn.active[i] && insn.window_fault < 0) begin
        if (insn.addr[i] % size != 0) begin
          insn.window_fault = i;
          insn.window_cause = CauseLoadMisaligned;
        end else if (insn.addr[i] < window_base || insn.addr[i] + size > window_bound) begin
          insn.window_fault = i;
          insn.window_cause = CauseLoadAccess;
        end
      end
    end

    // Bus error on the line of one active element below the window fault
    if (kind == 2) begin
      int candidates[$];
      for (int i = 0; i < insn.request_limit(); i++) if (insn.active[i]) candidates.push_back(i);
      if (candidates.size() > 0) begin
        int pick = candidates[$urandom_range(candidates.size()-1, 0)];
        bad_line[insn.addr[pick]/LineBytes] = 1'b1;
        foreach (candidates[j]) begin
          if (bad_line.exists(insn.addr[candidates[j]] / LineBytes)) begin
            insn.bus_fault = candidates[j];
            break;
          end
        end
      end
    end
    insn.fault = insn.vl;
    if (insn.window_fault >= 0) insn.fault = insn.window_fault;
    if (insn.bus_fault >= 0 && insn.bus_fault < insn.fault) insn.fault = insn.bus_fault;

    // Index register image
    for (int i = 0; i < total; i++) begin
      longint unsigned index = insn.addr[i] - insn.base;
      for (int b = 0; b < insn.ieew / 8; b++) insn.index_image[i*insn.ieew/8+b] = index[8*b+:8];
    end
    for (int i = 0; i < total; i++) begin
      longint unsigned key = (insn.addr[i] - WinBase) / Region;
      if (ctx_of(insn.addr[i]) != c) continue;
      if (by_region.exists(key) && by_region[key][$] == insn) continue;
      by_region[key].push_back(insn);
    end
    return insn;
  endfunction

  // Testbench state per context
  load_c trapped;
  load_c queued[NumCtx][$];
  load_c pending[NumCtx][$];
  uop_c rob_q[NumCtx][$];
  int rob_next[NumCtx];
  bit hold_dispatch[NumCtx];
  int completed = 0;
  int aborted = 0;
  int faults_seen = 0;
  int preg_free[$];
  int dispatch_delay_max = 300;

  // Index row jobs and mask deliveries
  uop_c index_q[NumCtx][$];
  uop_c mask_q[$];
  uop_c index_job;
  int index_step;
  int unsigned index_started[NumCtx];
  int offer[NumCtx];

  function automatic int index_rows(load_c insn);
    return insn.per_reg() * insn.ieew / 8 / RowBytes;
  endfunction

  // Accepted descriptors take their order queue entry
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (desc_valid[c] && desc_ready[c] && offer[c] >= 0) begin
          automatic load_c insn;
          insn = queued[c][offer[c]];
          insn.moq = int'(moq_tail[c]);
          insn.accepted_at = cycle;
          insn.gen = gen[c];
          insn.epoch = int'(epoch[c]);
          insn.next_uop = insn.vstart / insn.per_reg();
          insn.dispatch_after = cycle +
              (insn.early ? $urandom_range(dispatch_delay_max, 0) : $urandom_range(20, 1));
          pending[c].push_back(insn);
          $display(
              "[%0t] load %0d: context %0d %s SEW %0d index EEW %0d LMUL %0d vl %0d vstart %0d masked %0d early %0d base 0x%0h stride %0d, fault at %0d",
              $time, insn.number, c, insn.mode.name(), insn.sew, insn.ieew, insn.lmul, insn.vl,
              insn.vstart, insn.masked, insn.early, insn.base, insn.stride, insn.fault);
          queued[c].delete(offer[c]);
          offer[c] = -1;
        end
      end
    end
  end

  function automatic mem_desc_t make_desc(load_c insn);
    mem_desc_t d = '0;
    d.ctx = ctx_t'(insn.ctx);
    d.epoch = epoch[insn.ctx];
    d.store = 1'b0;
    d.mode = insn.mode;
    d.eew64 = (insn.sew == 64);
    d.idx64 = (insn.ieew == 64);
    d.sew64 = (insn.sew == 64);
    d.base = addr_t'(insn.base);
    d.stride = xlen_t'(insn.stride);
    d.vl = vl_t'(insn.vl);
    d.vstart = vl_t'(insn.vstart);
    d.nregs = 4'(insn.lmul);
    d.masked = insn.masked;
    d.fof = 1'b0;
    d.early = insn.early;

    // Send a masked unit-stride load as decode does, walked as a strided one
    if (insn.mode == MemUnit && insn.masked) begin
      d.mode   = MemStrided;
      d.stride = xlen_t'(insn.size());
    end
    return d;
  endfunction

  function automatic uop_t make_uop(uop_c op);
    uop_t uop = '0;
    load_c insn = op.insn;
    int epr = insn.per_reg();
    int first = op.u * epr;
    int start = insn.vstart - first;
    int stop = insn.vl - first;
    uop.ctx = ctx_t'(insn.ctx);
    uop.epoch = epoch_t'(op.epoch);
    uop.rob = rob_idx_t'(op.rob);
    uop.op = OpLoad;
    uop.fu = FuLoad;
    uop.sew64 = (insn.sew == 64);
    uop.masked = insn.masked;
    uop.uop_idx = 3'(op.u);
    uop.uop_last = (op.u == insn.uops() - 1);
    uop.vd_valid = 1'b1;
    uop.vd = preg_t'(op.vd);
    uop.old_valid = 1'b1;
    uop.old_vd = preg_t'((op.vd + 1) % NumPregs);
    uop.vs3_valid = 1'b1;
    uop.vs3 = uop.old_vd;
    uop.body_start = reg_elem_t'((start < 0) ? 0 : start);
    uop.body_end = reg_elem_t'((stop > epr) ? epr : stop);
    uop.moq = moq_idx_t'(insn.moq);
    if (insn.mode inside {MemIdxOrd, MemIdxUnord}) begin
      int span = op.u * epr * insn.ieew / 8;
      uop.idx_valid = 1'b1;
      uop.idx0 = preg_t'((op.vd + 2) % NumPregs);
      uop.idx1 = preg_t'((op.vd + 3) % NumPregs);
      uop.idx_first_row = row_t'((span % RegBytes) / RowBytes);
      uop.idx_rows = 4'(index_rows(insn));
    end
    return uop;
  endfunction

  // Lane group slice of an index row
  function automatic lg_row_data_t index_slice(load_c insn, int span, int g);
    lg_row_data_t value;
    for (int k = 0; k < LgBytes; k++) begin
      int at = span + g * LgBytes + k;
      value[8*k+:8] = (at < insn.index_image.size()) ? insn.index_image[at] : 8'h0;
    end
    return value;
  endfunction

  // Final checks of a micro-op at commit or trap
  function automatic void check_uop(uop_c op);
    load_c insn = op.insn;
    int epr = insn.per_reg();
    for (int j = 0; j < epr && !lenient(op); j++) begin
      int elem = op.u * epr + j;
      int want = (elem < insn.vl && elem < insn.fault && insn.active[elem]) ? 1 : 0;
      for (int half = 0; half < insn.size() / 4; half++) begin
        if (insn.written[2*elem+half] != want)
          fail($sformatf(
               "load %0d element %0d half %0d delivered %0d times, expected %0d",
               insn.number,
               elem,
               half,
               insn.written[2*elem+half],
               want
               ));
      end
    end
    for (int row = 0; row < RowsPerReg; row++) begin
      for (int g = 0; g < NumLg; g++) begin
        if (op.post_seen[row][g] != 1)
          fail($sformatf(
               "load %0d micro-op %0d row %0d group %0d posted %0d times",
               insn.number,
               op.u,
               row,
               g,
               op.post_seen[row][g]
               ));
      end
    end
  endfunction

  // Drop a context's uncommitted loads after a flush, and send the younger ones again
  bit requeue_younger = 1'b1;

  function automatic void abort_context(int c);
    load_c again[$];
    while (rob_q[c].size() > 0) begin
      uop_c op = rob_q[c].pop_back();
      by_rob[c][op.rob] = null;
      by_preg[op.vd] = null;
      preg_free.push_back(op.vd);
    end
    while (pending[c].size() > 0) begin
      load_c insn = pending[c].pop_front();
      if (requeue_younger && insn != trapped) begin
        foreach (insn.written[i]) insn.written[i] = 0;
        insn.requested.delete();
        insn.returned.delete();
        insn.ops.delete();
        again.push_back(insn);
      end else begin
        insn.aborted = 1'b1;
        aborted++;
      end
    end
    while (again.size() > 0) queued[c].push_front(again.pop_back());
    if (offer[c] >= 0) offer[c] = -1;
    index_q[c].delete();
    for (int i = mask_q.size() - 1; i >= 0; i--) if (mask_q[i].insn.ctx == c) mask_q.delete(i);
    if (index_job != null && index_job.insn.ctx == c) index_job = null;
  endfunction

  // Commit in order per context, or trap at a reported fault
  bit flush_request[NumCtx];
  int wr_ready_percent = 80;


  function automatic void flush_context(int c, int vstart);
    flush = '0;
    flush.valid = 1'b1;
    flush.ctx = ctx_t'(c);
    flush.vstart = vl_t'(vstart);
    epoch[c] = epoch[c] + 1'b1;
    flush_cycle[c] = cycle;
    idx_credit[c] = IdxJobSlots;
    abort_context(c);
  endfunction

  function automatic void commit_or_trap(int c, ref bit flushed);
    uop_c op;
    load_c insn;
    int epr;
    if (flush_request[c] && !flushed && !stale[c]) begin
      trapped = null;
      flush_context(c, 0);
      flush_request[c] = 1'b0;
      flushed = 1'b1;
      return;
    end
    if (rob_q[c].size() == 0) return;
    op   = rob_q[c][0];
    insn = op.insn;
    epr  = insn.per_reg();
    if (!op.done || op.posts < RowsPerReg * NumLg) return;
    if (!op.fault) begin
      if (insn.fault < insn.vl && insn.fault / epr == op.u)
        fail($sformatf(
             "load %0d micro-op %0d completed without its fault at element %0d",
             insn.number,
             op.u,
             insn.fault
             ));
      check_uop(op);
      commit[c] = '0;
      commit[c].valid = 1'b1;
      commit[c].rob = rob_idx_t'(op.rob);
      commit[c].vd_valid = 1'b1;
      commit[c].vd = preg_t'(op.vd);
      commit[c].old_vd = preg_t'((op.vd + 1) % NumPregs);
      commit[c].mem = 1'b1;
      commit[c].last = (op.u == insn.uops() - 1);
      void'(rob_q[c].pop_front());
      by_rob[c][op.rob] = null;
      by_preg[op.vd] = null;
      preg_free.push_back(op.vd);
      if (commit[c].last) begin
        void'(pending[c].pop_front());
        completed++;
      end
    end else if (!flushed && !stale[c]) begin
      faults_seen++;
      if (insn.fault >= insn.vl)
        fail($sformatf(
             "load %0d micro-op %0d faults at element %0d, none expected",
             insn.number,
             op.u,
             op.fault_elem
             ));
      else if (op.fault_elem != insn.fault)
        fail($sformatf(
             "load %0d faults at element %0d, expected %0d", insn.number, op.fault_elem, insn.fault
             ));
      else if (op.cause != ((insn.fault == insn.window_fault) ? insn.window_cause : CauseLoadAccess))
        fail($sformatf(
             "load %0d faults at element %0d with cause %0d", insn.number, op.fault_elem, op.cause
             ));
      else
        $display(
            "[%0t] load %0d (%s, SEW %0d) traps at element %0d as expected",
            $time,
            insn.number,
            insn.mode.name(),
            insn.sew,
            op.fault_elem
        );
      check_uop(op);
      trapped = insn;
      flush_context(c, op.fault_elem);
      flushed = 1'b1;
    end
  endfunction

  // Rename: one micro-op a cycle across contexts, in order within each
  int dispatch_turn = 0;

  function automatic void dispatch(int flushed_ctx);
    for (int n = 0; n < NumCtx; n++) begin
      int c = (dispatch_turn + n) % NumCtx;
      load_c insn = null;
      uop_c op;
      if (hold_dispatch[c] || c == flushed_ctx || rob_q[c].size() >= RobEntries - 4) continue;
      if (preg_free.size() == 0) return;
      foreach (pending[c][i]) begin
        if (pending[c][i].next_uop < pending[c][i].uops()) begin
          insn = pending[c][i];
          break;
        end
      end
      if (insn == null || insn.dispatch_after > cycle) continue;
      op = new();
      op.insn = insn;
      op.u = insn.next_uop;
      op.rob = rob_next[c];
      op.vd = preg_free.pop_front();
      op.epoch = int'(epoch[c]);
      insn.next_uop++;
      insn.ops[op.u] = op;
      rob_next[c] = (rob_next[c] + 1) % RobEntries;
      by_rob[c][op.rob] = op;
      by_preg[op.vd] = op;
      rob_q[c].push_back(op);
      op.dispatched_at = cycle;
      if (insn.mode inside {MemIdxOrd, MemIdxUnord}) index_q[c].push_back(op);
      if (insn.masked) mask_q.push_back(op);
      disp_valid = 1'b1;
      disp_uop = make_uop(op);
      dispatch_turn = c + 1;
      return;
    end
  endfunction

  // Cross-lane unit: mask bits of a masked micro-op, a cycle or more after dispatch
  function automatic void send_mask();
    uop_c op;
    int   epr;
    if (mask_q.size() == 0 || $urandom_range(2, 0) == 0) return;
    op = mask_q[0];
    if (op.dispatched_at + 1 >= cycle) return;
    void'(mask_q.pop_front());
    epr = op.insn.per_reg();
    mask = '0;
    mask.valid = 1'b1;
    mask.ctx = ctx_t'(op.insn.ctx);
    mask.rob = rob_idx_t'(op.rob);
    for (int j = 0; j < epr; j++) mask.bits[j] = op.insn.mask_bits[op.u*epr+j];
  endfunction

  // Reservation stations: index rows of one micro-op at a time, all lane groups together
  int index_turn = 0;

  // Count index slots freed by the queue
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) if (idx_free[c]) idx_credit[c]++;
    end
  end

  function automatic void send_index_row();
    int rows;
    int span;
    if (index_job == null) begin
      for (int n = 0; n < NumCtx && index_job == null; n++) begin
        int c = (index_turn + n) % NumCtx;
        if (index_q[c].size() == 0 || index_started[c] + 3 > cycle) continue;
        if (idx_credit[c] == 0) continue;
        if (index_q[c][0].dispatched_at + 1 >= cycle) continue;
        index_job  = index_q[c].pop_front();
        index_step = 0;
        idx_credit[c]--;
        if (verbose)
          $display(
              "[%0t] index rows of load %0d micro-op %0d, ROB entry %0d",
              $time,
              index_job.insn.number,
              index_job.u,
              index_job.rob
          );
        index_started[c] = cycle;
        index_turn = c + 1;
      end
    end
    if (index_job == null) return;
    rows = index_rows(index_job.insn);
    span = index_job.u * index_job.insn.per_reg() * index_job.insn.ieew / 8 + index_step * RowBytes;
    for (int g = 0; g < NumLg; g++) begin
      xfer[g] = '0;
      xfer[g].valid = 1'b1;
      xfer[g].ctx = ctx_t'(index_job.insn.ctx);
      xfer[g].epoch = epoch_t'(index_job.epoch);
      xfer[g].rob = rob_idx_t'(index_job.rob);
      xfer[g].kind = XferIndex;
      xfer[g].row = row_t'((span % RegBytes) / RowBytes);
      xfer[g].last = (index_step == rows - 1);
      xfer[g].data = index_slice(index_job.insn, span, g);
    end
    index_step++;
    if (index_step == rows) index_job = null;
  endfunction

  // Drive every input after each edge
  always @(posedge clk) begin
    #0.2;
    if (rst_n) begin
      automatic bit flushed;
      automatic int flushed_ctx;
      flushed = 1'b0;
      flushed_ctx = -1;
      commit = '0;
      flush = '0;
      mask = '0;
      xfer = '0;
      disp_valid = 1'b0;
      disp_uop = '0;
      for (int c = 0; c < NumCtx; c++) begin
        automatic bit was_flushed;
        was_flushed = flushed;
        commit_or_trap(c, flushed);
        if (flushed && !was_flushed) flushed_ctx = c;
      end
      for (int c = 0; c < NumCtx; c++) begin
        desc_valid[c] = 1'b0;
        if (c == flushed_ctx) continue;
        if (offer[c] < 0 && queued[c].size() > 0 && pending[c].size() < MaxInFlight) offer[c] = 0;
        if (offer[c] >= 0) begin
          desc_valid[c] = 1'b1;
          desc[c] = make_desc(queued[c][offer[c]]);
        end
      end
      send_mask();
      send_index_row();
      dispatch(flushed_ctx);
      for (int g = 0; g < NumLg; g++) wr_ready[g] = ($urandom_range(99, 0) < wr_ready_percent);
    end
  end

  function automatic void dump_state();
    for (int c = 0; c < NumCtx; c++)
    $display(
        "context %0d: %0d to send, %0d pending, %0d in the ROB, %0d index jobs, %0d index credits, stale %0d",
        c,
        queued[c].size(),
        pending[c].size(),
        rob_q[c].size(),
        index_q[c].size(),
        idx_credit[c],
        stale[c]
    );
  endfunction

  // Wait until every program has finished and memory is quiet
  task automatic wait_idle(int limit);
    int unsigned start = cycle;
    forever begin
      bit busy = 1'b0;
      for (int c = 0; c < NumCtx; c++) begin
        if (queued[c].size() > 0 || pending[c].size() > 0 || rob_q[c].size() > 0) busy = 1'b1;
      end
      for (int p = 0; p < NumPorts; p++) if (reads[p].size() > 0) busy = 1'b1;
      if (!busy) break;
      if (cycle > start + limit) begin
        fail($sformatf("not idle after %0d cycles", limit));
        for (int c = 0; c < NumCtx; c++) begin
          $display("context %0d: %0d to send, %0d pending, %0d in the ROB, stale %0d", c,
                   queued[c].size(), pending[c].size(), rob_q[c].size(), stale[c]);
          if (rob_q[c].size() > 0)
            $display(
                "  head: load %0d micro-op %0d done %0d posts %0d",
                rob_q[c][0].insn.number,
                rob_q[c][0].u,
                rob_q[c][0].done,
                rob_q[c][0].posts
            );
        end
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic report_progress(string phase);
    if (verbose) begin
      for (int c = 0; c < NumCtx; c++)
      $display(
          "context %0d: index free %0d, %0d index jobs waiting, stale %0d, %0d pending",
          c,
          idx_free[c],
          index_q[c].size(),
          stale[c],
          pending[c].size()
      );
    end
    $display(
        "[%0t] %s: %0d loads completed, %0d aborted, %0d traps, %0d ARs, %0d writes, %0d posts",
        $time, phase, completed, aborted, faults_seen, ar_count, writes, posts);
    $fflush();
  endtask

  // Random loads of every form on every context
  bit all_masked_unit = 1'b0;

  task automatic run_forms(int per_ctx);
    for (int c = 0; c < NumCtx; c++) begin
      for (int n = 0; n < per_ctx; n++)
      queued[c].push_back(make_load(c, c * 1000 + n, (all_masked_unit && n == 1) ? 4 : 0));
    end
    while (completed + aborted < NumCtx * per_ctx) begin
      repeat (2000) @(posedge clk);
      report_progress("forms");
    end
    wait_idle(20_000);
  endtask

  // Window, alignment and bus faults among ordinary loads
  task automatic run_faults(int per_ctx);
    int expected = 0;
    for (int c = 0; c < NumCtx; c++) begin
      for (int n = 0; n < per_ctx; n++) begin
        int kind = (n % 3 == 0) ? 0 : ((n % 3 == 1) ? 1 : 2);
        load_c insn = make_load(c, c * 1000 + n, kind);
        if (insn.fault < insn.vl) expected++;
        queued[c].push_back(insn);
      end
    end
    while (completed + aborted < NumCtx * per_ctx) begin
      repeat (2000) @(posedge clk);
      report_progress("faults");
    end
    wait_idle(20_000);
    if (faults_seen != expected)
      fail($sformatf("%0d traps taken, %0d loads were built to fault", faults_seen, expected));
  endtask

  // Point a copy of a load at the same addresses
  function automatic load_c same_addresses(load_c old, int number);
    load_c insn = make_load(old.ctx, number, 3);
    insn.base = old.base;
    foreach (insn.addr[i]) insn.addr[i] = old.addr[i];
    by_region[(insn.base-WinBase)/Region].push_back(insn);
    return insn;
  endfunction

  // Early reads outstanding at a flush are dropped and their trackers come back
  task automatic run_flush();
    load_c first[$];
    int limit = RdMin + RdCap - EarlyReserve;
    int issued[NumPorts];
    int on_axi = 0;
    bit reached = 1'b0;
    bit reached_again = 1'b0;
    lat_min = 250;
    lat_max = 300;
    requeue_younger = 1'b0;
    hold_dispatch[0] = 1'b1;
    for (int n = 0; n < 12; n++) begin
      load_c insn = make_load(0, n, 3);
      first.push_back(insn);
      queued[0].push_back(insn);
    end

    // Fill the early-load share of both ports while no R has come back
    repeat (200) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      $display("[%0t] port %0d: %0d early beats requested, %0d on AXI, limit %0d", $time, p,
               beats_total[p][0], beats_out[p][0], limit);
      if (beats_total[p][0] > limit)
        fail($sformatf(
             "port %0d: %0d early beats before the flush, above %0d", p, beats_total[p][0], limit));
      if (beats_out[p][0] == 0) fail("no early read on AXI at the flush");
      on_axi += beats_out[p][0];
      reached = reached || (beats_total[p][0] == limit);
    end
    if (!reached) fail($sformatf("no port reached the early-load limit of %0d", limit));

    // Flush with every early read still on AXI, and change memory under them
    #0.1;
    flush_request[0] = 1'b1;
    while (flush_request[0]) @(posedge clk);
    gen[0]++;
    $display("[%0t] context 0 flushed with %0d beats on AXI", $time, on_axi);
    for (int p = 0; p < NumPorts; p++) issued[p] = beats_total[p][0];

    // The same loads again, still held at rename, must get every tracker back
    foreach (first[i]) queued[0].push_back(same_addresses(first[i], 100 + i));
    repeat (1200) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      $display("[%0t] port %0d: %0d early beats requested after the flush, limit %0d", $time, p,
               beats_total[p][0] - issued[p], limit);
      reached_again = reached_again || (beats_total[p][0] - issued[p] == limit);
      if (beats_total[p][0] - issued[p] > limit || beats_total[p][0] - issued[p] <= limit / 2)
        fail($sformatf(
             "port %0d: %0d early beats after the flush, %0d before it",
             p,
             beats_total[p][0] - issued[p],
             issued[p]
             ));
    end
    if (!reached_again) fail("no port reached the early-load limit after the flush");
    hold_dispatch[0] = 1'b0;
    while (completed < 12) begin
      repeat (2000) @(posedge clk);
      report_progress("flush");
    end
    wait_idle(20_000);
    $display("%0d cycles with stale low while flushed reads were on AXI", stale_low_cycles);
    $display("R or descriptor ready high in %0d cycles of reset", ready_in_reset);
  endtask

  initial begin
    automatic int seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    verbose = $test$plusargs("verbose");
    foreach (idx_credit[c]) idx_credit[c] = IdxJobSlots;
    rst_n = 1'b0;
    cfg   = '0;
    for (int c = 0; c < NumCtx; c++) begin
      cfg[c].enable = 1'b1;
      cfg[c].win_base = addr_t'(WinBase + c * WinSpan);
      cfg[c].win_bound = addr_t'(WinBase + c * WinSpan + WinSize);
      cfg[c].weight = 4'd1;
      cfg[c].burst_credit = 8'd32;
      cfg[c].rdtrk_min = 8'(RdMin);
      cfg[c].rdtrk_cap = 8'(RdCap);
      cfg[c].wrtrk_min = 7'd4;
      cfg[c].wrtrk_cap = 7'(NumWrTrk - 4 * NumCtx);
      cfg[c].sdb_min = 5'd3;
      cfg[c].sdb_cap = 5'(NumSdbSlots - 3 * NumCtx);
      offer[c] = -1;
      flush_cycle[c] = 0;
      gen[c] = 0;
      rob_next[c] = 0;
      regions_used[c] = 1;
      index_started[c] = 0;
    end
    for (int i = 0; i < NumPregs; i++) preg_free.push_back(i);
    flush = '0;
    epoch = '0;
    commit = '0;
    desc_valid = '0;
    desc = '0;
    disp_valid = 1'b0;
    disp_uop = '0;
    xfer = '0;
    mask = '0;
    wr_ready = '0;
    ar_ready = '0;
    r_valid = '0;
    r = '0;
    repeat (5) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    $display("load path testbench, %s, seed %0d, VLEN %0d, %0d contexts, %0d ports", test_name,
             seed, Vlen, NumCtx, NumPorts);
    $fflush();

    case (test_name)
      "lsq_load_forms": run_forms(Small ? 16 : 12);
      "lsq_load_masked": begin
        mask_percent = 60;
        all_masked_unit = 1'b1;
        run_forms(Small ? 12 : 8);
      end
      "lsq_load_faults": run_faults(Small ? 12 : 9);
      "lsq_load_flush": run_flush();
      "lsq_load_stale": begin
        stale_strict = 1'b1;
        run_faults(Small ? 12 : 9);
      end
      default: fail($sformatf("no test named %s", test_name));
    endcase

    report_progress("end");
    $display("%0d writes of a flushed epoch with stale low", stale_low_writes);
    $display("%0d halves of masked-off elements written outside the delivered set", masked_writes);
    if (errors != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
