// Store path testbench

module sph_store_tb;
  timeunit 1ns; timeprecision 10ps;
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;

  localparam int NumStores = 60;
  localparam int NumScatters = 16;
  localparam int LoadWeight = 8;
  localparam int TimeoutCycles = 200_000;
  localparam longint unsigned WinBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned WinSize = 64'h0000_0000_0020_0000;
  localparam longint unsigned Region = 64'h0000_0000_0000_4000;
  localparam int LgBytes = LgRowW / 8;

  // One store instruction as the testbench builds it
  typedef struct {
    mem_mode_e mode;
    int sew;
    int ieew;
    int lmul;
    int vl;
    int vstart;
    bit masked;
    longint unsigned base;
    longint signed stride;
  } store_t;

  logic clk;
  logic rst_n;
  ctx_cfg_t [NumCtx-1:0] cfg;
  flush_t flush;
  epoch_t [NumCtx-1:0] epoch;
  commit_t [NumCtx-1:0] commit;
  logic disp_valid;
  uop_t disp_uop;
  logic [NumCtx-1:0][2:0] credit;
  logic [NumCtx-1:0] sdb_shared;
  logic [NumCtx-1:0] sdb_wait;
  xfer_data_t [NumLg-1:0] xfer;
  mask_dist_t mask;
  moq_idx_t [NumCtx-1:0] look_moq;
  uop_idx_t [NumCtx-1:0] look_uop;
  logic [NumCtx-1:0] look_ready;
  mem_desc_t [NumCtx-1:0][MoqEntries-1:0] mem_descs;
  logic [NumCtx-1:0] win_fault;
  moq_idx_t win_fault_moq;
  vl_t win_fault_elem;
  logic win_fault_mis;
  logic [NumCtx-1:0] head_valid;
  st_slot_t [NumCtx-1:0] head;
  logic [NumCtx-1:0] take;
  logic [NumCtx-1:0] free;
  sdb_idx_t [NumCtx-1:0] free_slot;
  logic uop_done;
  moq_idx_t uop_done_moq;
  logic [NumCtx-1:0] rd_req;
  sdb_idx_t [NumCtx-1:0] rd_slot;
  row_t [NumCtx-1:0] rd_row;
  sdb_idx_t [NumCtx-1:0] rd_idx_slot;
  row_t [NumCtx-1:0] rd_idx_row;
  logic [NumCtx-1:0] rd_gnt;
  sdb_span_t rd_data;
  sdb_span_t rd_idx_data;
  moq_idx_t drain_moq;
  st_desc_t desc;
  logic drain_hold;
  logic grp_valid;
  isc_in_t grp;
  logic grp_ready;
  logic srt_valid;
  logic srt_out_valid;
  isc_out_t srt;
  logic [NumCtx-1:0] ld_valid;
  isc_in_t [NumCtx-1:0] ld;
  logic [NumCtx-1:0] ld_ready;
  logic [NumCtx-1:0] st_valid;
  isc_in_t [NumCtx-1:0] st_grp;
  logic [NumCtx-1:0] st_ready;
  logic isc_valid;
  isc_in_t isc_in;
  logic isc_ready;
  logic idx_ready;
  logic [NumPorts-1:0] offer_valid;
  st_offer_t [NumPorts-1:0] offer;
  st_lines_t [NumPorts-1:0] lines;
  logic [NumPorts-1:0] next_valid;
  st_offer_t [NumPorts-1:0] next_offer;
  logic [NumPorts-1:0][NumCtx-1:0] taken;
  logic [NumPorts-1:0] drain_taken;
  logic [NumPorts-1:0] post;
  moq_idx_t [NumPorts-1:0] post_moq;
  logic [NumPorts-1:0] aw_valid;
  axi_aw_t [NumPorts-1:0] aw;
  logic [NumPorts-1:0] aw_ready;
  logic [NumPorts-1:0] w_valid;
  axi_w_t [NumPorts-1:0] w;
  logic [NumPorts-1:0] w_ready;
  logic [NumPorts-1:0] b_valid;
  axi_b_t [NumPorts-1:0] b;
  logic [NumPorts-1:0] b_ready;
  st_done_t [NumPorts-1:0] done;
  store_err_t [NumPorts-1:0] err;

  // Memory, as the design leaves it and as the stores should leave it
  byte unsigned mem[longint unsigned];
  byte unsigned expected[longint unsigned];
  st_desc_t descs[MoqEntries];
  int errors = 0;
  int writes = 0;
  int bursts_open = 0;
  bit quiet_region[longint unsigned];
  int moq_busy[MoqEntries];

  // Count micro-ops per order queue index until they drain
  always @(posedge clk) begin
    if (disp_valid) moq_busy[disp_uop.moq]++;
    if (uop_done) moq_busy[uop_done_moq]--;
  end

  // Design under test: context 0 of the store path
  sph_lsq_sdb u_sdb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .flush_i      (flush),
      .epoch_i      (epoch),
      .commit_i     (commit),
      .desc_i       (mem_descs),
      .disp_valid_i (disp_valid),
      .disp_uop_i   (disp_uop),
      .credit_o     (credit),
      .shared_o     (sdb_shared),
      .wait_o       (sdb_wait),
      .xfer_i       (xfer),
      .mask_i       (mask),
      .look_moq_i   (look_moq),
      .look_uop_i   (look_uop),
      .look_ready_o (look_ready),
      .fault_o      (win_fault),
      .fault_moq_o  (win_fault_moq),
      .fault_elem_o (win_fault_elem),
      .fault_mis_o  (win_fault_mis),
      .head_valid_o (head_valid),
      .head_o       (head),
      .take_i       (take),
      .free_i       (free),
      .free_slot_i  (free_slot),
      .rd_req_i     (rd_req),
      .rd_slot_i    (rd_slot),
      .rd_row_i     (rd_row),
      .rd_idx_slot_i(rd_idx_slot),
      .rd_idx_row_i (rd_idx_row),
      .rd_gnt_o     (rd_gnt),
      .rd_data_o    (rd_data),
      .rd_idx_data_o(rd_idx_data)
  );

  sph_lsq_drain u_drain (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ctx_i         ('0),
      .epoch_i       (epoch[0]),
      .slot_valid_i  (head_valid[0] && !drain_hold),
      .slot_i        (head[0]),
      .slot_take_o   (take[0]),
      .look_moq_o    (drain_moq),
      .desc_i        (desc),
      .rd_req_o      (rd_req[0]),
      .rd_slot_o     (rd_slot[0]),
      .rd_row_o      (rd_row[0]),
      .rd_idx_slot_o (rd_idx_slot[0]),
      .rd_idx_row_o  (rd_idx_row[0]),
      .rd_gnt_i      (rd_gnt[0]),
      .rd_data_i     (rd_data),
      .rd_idx_data_i (rd_idx_data),
      .free_o        (free[0]),
      .free_slot_o   (free_slot[0]),
      .uop_done_o    (uop_done),
      .uop_done_moq_o(uop_done_moq),
      .grp_valid_o   (grp_valid),
      .grp_o         (grp),
      .grp_ready_i   (grp_ready),
      .srt_valid_i   (srt_valid),
      .srt_i         (srt),
      .offer_valid_o (offer_valid),
      .offer_o       (offer),
      .lines_o       (lines),
      .next_valid_o  (next_valid),
      .next_offer_o  (next_offer),
      .taken_i       (drain_taken),
      .post_o        (post),
      .post_moq_o    (post_moq)
  );

  // Sorter intake, shared with strided load groups of the other contexts
  always_comb begin
    st_valid = '0;
    st_valid[0] = grp_valid;
    st_grp = '0;
    st_grp[0] = grp;
  end
  assign grp_ready = st_ready[0];

  sph_lsq_intake u_intake (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .ld_valid_i (ld_valid),
      .ld_i       (ld),
      .ld_ready_o (ld_ready),
      .idx_valid_i(1'b0),
      .idx_i      ('0),
      .idx_ready_o(idx_ready),
      .st_valid_i (st_valid),
      .st_i       (st_grp),
      .st_ready_o (st_ready),
      .isc_valid_o(isc_valid),
      .isc_o      (isc_in),
      .isc_ready_i(isc_ready)
  );

  sph_isc u_isc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctu_all_flush_i(flush),
      .ctu_all_epoch_i(epoch),
      .lsq_isc_valid_i(isc_valid),
      .lsq_isc_i      (isc_in),
      .isc_lsq_ready_o(isc_ready),
      .isc_lsq_valid_o(srt_out_valid),
      .isc_lsq_o      (srt),
      .lsq_isc_ready_i(1'b1)
  );

  // Hand only store groups back to the drain
  assign srt_valid = srt_out_valid && srt.store;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [NumCtx-1:0] port_offer;
    st_offer_t [NumCtx-1:0] port_offers;
    st_lines_t [NumCtx-1:0] port_lines;
    logic [NumCtx-1:0] port_next;
    st_offer_t [NumCtx-1:0] port_next_offers;
    always_comb begin
      port_offer = '0;
      port_offer[0] = offer_valid[p];
      port_offers = '0;
      port_offers[0] = offer[p];
      port_lines = '0;
      port_lines[0] = lines[p];
      port_next = '0;
      port_next[0] = next_valid[p];
      port_next_offers = '0;
      port_next_offers[0] = next_offer[p];
    end

    assign drain_taken[p] = taken[p][0];

    sph_lsq_wrport u_wrport (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .cfg_i        (cfg),
        .offer_valid_i(port_offer),
        .offer_i      (port_offers),
        .lines_i      (port_lines),
        .next_valid_i (port_next),
        .next_offer_i (port_next_offers),
        .taken_o      (taken[p]),
        .aw_valid_o   (aw_valid[p]),
        .aw_o         (aw[p]),
        .aw_ready_i   (aw_ready[p]),
        .w_valid_o    (w_valid[p]),
        .w_o          (w[p]),
        .w_ready_i    (w_ready[p]),
        .b_valid_i    (b_valid[p]),
        .b_i          (b[p]),
        .b_ready_o    (b_ready[p]),
        .done_o       (done[p]),
        .err_o        (err[p])
    );
  end

  assign desc = descs[drain_moq];
  assign rd_req[NumCtx-1:1] = '0;
  assign take[NumCtx-1:1] = '0;
  assign free[NumCtx-1:1] = '0;
  assign rd_slot[NumCtx-1:1] = '0;
  assign rd_row[NumCtx-1:1] = '0;
  assign rd_idx_slot[NumCtx-1:1] = '0;
  assign rd_idx_row[NumCtx-1:1] = '0;
  assign free_slot[NumCtx-1:1] = '0;

  always #1 clk = !clk;

  // Strided load groups of every other context, while the load traffic is on
  bit load_on = 0;
  int intake_store = 0;
  int intake_load = 0;
  int queue_full = 0;
  int flushes = 0;

  function automatic isc_in_t load_group(int c);
    isc_in_t group;
    group = '0;
    group.ctx = ctx_t'(c);
    group.eew64 = 1'b1;
    for (int j = 0; j < SorterWidth; j++) begin
      group.elems[j].valid = 1'b1;
      group.elems[j].addr  = WinBase + 8 * $urandom_range(int'(WinSize / 8) - 1, 0);
      group.elems[j].elem  = elem_t'(j);
    end
    return group;
  endfunction

  always @(posedge clk) begin
    if (rst_n && load_on) begin
      if (st_ready[0]) intake_store++;
      if (ld_ready != '0) intake_load++;
      if (!u_drain.u_grp.room_o) queue_full++;
    end
  end

  always @(posedge clk) begin
    logic [NumCtx-1:0] took;
    took = ld_valid & ld_ready;
    #0.1;
    for (int c = 1; c < NumCtx; c++) begin
      if (!load_on) begin
        ld_valid[c] = 1'b0;
      end else if (!ld_valid[c] || took[c]) begin
        ld_valid[c] = 1'b1;
        ld[c] = load_group(c);
      end
    end
  end

  // Give up on a hang
  always @(posedge clk) begin
    if (cycle > TimeoutCycles) begin
      $display("TEST FAILED: store path: time-out after %0d cycles", TimeoutCycles);
      $fatal(1);
    end
  end



  function automatic void fail(string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    errors++;
  endfunction

  // Every element lies inside the window, so the index check must pass
  always @(posedge clk) begin
    if (rst_n && win_fault != '0)
      fail($sformatf("window fault at element %0d of order entry %0d", win_fault_elem, win_fault_moq
           ));
  end

  // AXI write slave with B responses in random order, memory written at B
  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int got;
    int due;
    longint unsigned bytes_addr[$];
    byte unsigned bytes_data[$];
  } burst_t;

  burst_t aw_wait[NumPorts][$];
  burst_t b_wait[NumPorts][$];
  int cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int p = 0; p < NumPorts; p++) begin
        if (aw_valid[p] && aw_ready[p]) begin
          burst_t burst;
          burst.id = int'(aw[p].id);
          burst.addr = aw[p].addr;
          burst.beats = int'(aw[p].len) + 1;
          burst.got = 0;
          burst.due = 0;
          if (aw[p].addr % LineBytes != 0) fail("AW not line aligned");
          if ((aw[p].addr % InterleaveBytes) + burst.beats * LineBytes > InterleaveBytes)
            fail("AW crosses a chunk");
          if ((aw[p].addr / InterleaveBytes) % NumPorts != p) fail("AW on the wrong port");
          if (quiet_region.exists(aw[p].addr / Region))
            fail($sformatf("AW at 0x%0h from an all-masked store", aw[p].addr));
          aw_wait[p].push_back(burst);
          bursts_open++;
          writes++;
        end
        if (w_valid[p] && w_ready[p]) begin
          if (aw_wait[p].size() == 0) begin
            fail("W before its AW");
          end else begin
            longint unsigned line;
            line = aw_wait[p][0].addr + aw_wait[p][0].got * LineBytes;
            for (int i = 0; i < LineBytes; i++) begin
              if (w[p].strb[i]) begin
                aw_wait[p][0].bytes_addr.push_back(line + i);
                aw_wait[p][0].bytes_data.push_back(w[p].data[8*i+:8]);
              end
            end
            aw_wait[p][0].got++;
            if (w[p].last != (aw_wait[p][0].got == aw_wait[p][0].beats))
              fail($sformatf(
                   "WLAST %0d on beat %0d of %0d at 0x%0h",
                   w[p].last,
                   aw_wait[p][0].got,
                   aw_wait[p][0].beats,
                   aw_wait[p][0].addr
                   ));
            if (aw_wait[p][0].got == aw_wait[p][0].beats) begin
              burst_t burst;
              burst = aw_wait[p].pop_front();
              burst.due = cycle + $urandom_range(60, 5);
              b_wait[p].push_back(burst);
            end
          end
        end
        if (b_valid[p] && b_ready[p]) begin
          foreach (b_wait[p][i]) begin
            if (b_wait[p][i].id == int'(b[p].id)) begin
              foreach (b_wait[p][i].bytes_addr[k]) begin
                mem[b_wait[p][i].bytes_addr[k]] = b_wait[p][i].bytes_data[k];
              end
              b_wait[p].delete(i);
              bursts_open--;
              break;
            end
          end
        end
      end
    end
  end

  // Drive the slave side after each edge
  always @(posedge clk) begin
    #0.1;
    for (int p = 0; p < NumPorts; p++) begin
      aw_ready[p] = ($urandom_range(99, 0) < 70);
      w_ready[p]  = ($urandom_range(99, 0) < 70);
      if (!(b_valid[p] && !b_ready[p])) begin
        int pick[$];
        pick.delete();
        foreach (b_wait[p][i]) if (b_wait[p][i].due <= cycle) pick.push_back(i);
        b_valid[p] = 1'b0;
        if (pick.size() > 0) begin
          b_valid[p] = 1'b1;
          b[p].id = AwIdW'(b_wait[p][pick[$urandom_range(pick.size()-1, 0)]].id);
          b[p].resp = AxiRespOkay;
        end
      end
    end
  end

  // Register images
  byte unsigned data_reg[];
  byte unsigned index_reg[];
  bit mask_bits[];

  function automatic lg_row_data_t slice(ref byte unsigned image[], input int reg_index, int row,
                                         int g);
    lg_row_data_t value;
    for (int k = 0; k < LgBytes; k++) begin
      value[8*k+:8] = image[reg_index*RegBytes+row*RowBytes+g*LgBytes+k];
    end
    return value;
  endfunction

  // Reference: elements in ascending order, the later one wins
  function automatic void reference(store_t st, longint unsigned addr[], bit active[]);
    int size = st.sew / 8;
    for (int i = st.vstart; i < st.vl; i++) begin
      if (!active[i]) continue;
      for (int k = 0; k < size; k++) expected[addr[i]+k] = data_reg[i*size+k];
    end
  endfunction

  task automatic run_store(int number, moq_idx_t moq, bit scatter, inout rob_idx_t rob);
    store_t st;
    int size;
    int isize;
    int epr;
    int nuops;
    int region;
    longint unsigned addr[];
    bit active[];
    longint unsigned index[];
    int any = 0;

    // Choose the form
    st.sew  = $urandom_range(1, 0) ? 64 : 32;
    st.ieew = $urandom_range(1, 0) ? 64 : 32;
    case ($urandom_range(
        3, 0
    ))
      0: st.mode = MemUnit;
      1: st.mode = MemStrided;
      default: st.mode = $urandom_range(1, 0) ? MemIdxOrd : MemIdxUnord;
    endcase
    st.lmul = 1 << $urandom_range(1, 0);
    if (st.mode inside {MemIdxOrd, MemIdxUnord} && st.sew == 32 && st.ieew == 64) st.lmul = 1;
    if (scatter) begin
      st.mode = $urandom_range(1, 0) ? MemIdxOrd : MemIdxUnord;
      st.sew  = 32;
      st.ieew = 32;
      st.lmul = Small ? 4 : 2;
    end
    size = st.sew / 8;
    isize = st.ieew / 8;
    epr = RegBytes / size;
    st.vl = scatter ? epr * st.lmul : $urandom_range(epr * st.lmul, 1);
    st.vstart = ($urandom_range(4, 0) == 0) ? $urandom_range(st.vl - 1, 0) : 0;
    st.masked = ($urandom_range(2, 0) == 0);
    if (scatter) begin
      st.vstart = 0;
      st.masked = 1'b0;
    end
    region  = number + 1;
    st.base = WinBase + Region * region;

    // Keep strided elements inside the store's own region
    begin
      int most = int'(Region / 2) / (st.vl * size);
      if (most > 12) most = 12;
      st.stride = size * $urandom_range(most, 0);
      if ($urandom_range(3, 0) == 0) begin
        st.stride = -st.stride;
        st.base += Region / 2;
      end
    end

    // Fill the registers, the mask and the element addresses
    data_reg = new[RegBytes * st.lmul];
    index_reg = new[RegBytes * 2 * st.lmul];
    mask_bits = new[epr * st.lmul];
    addr = new[epr * st.lmul];
    active = new[epr * st.lmul];
    index = new[epr * st.lmul];
    foreach (data_reg[i]) data_reg[i] = byte'($urandom());
    foreach (mask_bits[i]) mask_bits[i] = st.masked ? ($urandom_range(3, 0) != 0) : 1'b1;
    if (st.masked && $urandom_range(5, 0) == 0) begin
      foreach (mask_bits[i]) mask_bits[i] = 1'b0;
    end
    foreach (addr[i]) begin
      if ((i > 0) && ($urandom_range(5, 0) == 0)) index[i] = index[$urandom_range(i-1, 0)];
      else index[i] = size * $urandom_range(int'(Region / 2 / size) - 1, 0);
      for (int k = 0; k < isize; k++) index_reg[i*isize+k] = index[i][8*k+:8];
      case (st.mode)
        MemUnit: addr[i] = st.base + i * size;
        MemStrided: addr[i] = st.base + i * st.stride;
        default: addr[i] = st.base + index[i];
      endcase
      active[i] = mask_bits[i] && (i >= st.vstart) && (i < st.vl);
      any += active[i];
    end
    if (st.masked && any == 0) quiet_region[st.base/Region] = 1'b1;
    reference(st, addr, active);
    $display(
        "[%0t] store %0d: %s SEW %0d index EEW %0d LMUL %0d vl %0d vstart %0d masked %0d stride %0d, %0d active",
        $time, number, st.mode.name(), st.sew, st.ieew, st.lmul, st.vl, st.vstart, st.masked,
        st.stride, any);

    // Descriptor
    descs[moq].mode = st.mode;
    descs[moq].size_log = (st.sew == 64) ? 2'd3 : 2'd2;
    descs[moq].idx64 = (st.ieew == 64);
    descs[moq].base = st.base;
    descs[moq].stride = st.stride;
    descs[moq].elem_lo = vl_t'(st.vstart);
    descs[moq].lo_byte = '0;
    descs[moq].elem_hi = vl_t'(st.vl);
    descs[moq].hi_byte = '0;
    mem_descs[0][moq] = '0;
    mem_descs[0][moq].store = 1'b1;
    mem_descs[0][moq].mode = st.mode;
    mem_descs[0][moq].idx64 = (st.ieew == 64);
    mem_descs[0][moq].sew64 = (st.sew == 64);
    mem_descs[0][moq].base = st.base;
    mem_descs[0][moq].vl = vl_t'(st.vl);
    mem_descs[0][moq].vstart = vl_t'(st.vstart);
    mem_descs[0][moq].masked = st.masked;

    // Dispatch, send rows and commit every live micro-op
    nuops = (st.vl + epr - 1) / epr;
    for (int u = st.vstart / epr; u < nuops; u++) begin
      int need = 1;
      int index_rows = 0;
      if (st.mode inside {MemIdxOrd, MemIdxUnord}) begin
        index_rows = epr * isize / RowBytes;
        need = (index_rows > RowsPerReg) ? 3 : 2;
      end
      while (credit[0] < 3'(need)) begin
        @(posedge clk);
        #0.2;
      end
      disp_uop = '0;
      disp_uop.ctx = '0;
      disp_uop.epoch = epoch[0];
      disp_uop.rob = rob;
      disp_uop.op = OpStore;
      disp_uop.fu = FuStore;
      disp_uop.masked = st.masked;
      disp_uop.uop_idx = 3'(u);
      disp_uop.moq = moq;
      disp_uop.idx_valid = (index_rows > 0);
      disp_uop.idx_rows = 4'(index_rows);
      disp_valid = 1'b1;
      @(posedge clk);
      #0.2;
      disp_valid = 1'b0;

      // Data rows, then index rows in order, every lane group at once
      for (int r = 0; r < RowsPerReg + index_rows; r++) begin
        for (int g = 0; g < NumLg; g++) begin
          xfer[g] = '0;
          xfer[g].valid = 1'b1;
          xfer[g].rob = rob;
          xfer[g].epoch = epoch[0];
          if (r < RowsPerReg) begin
            xfer[g].kind = XferStore;
            xfer[g].row  = row_t'(r);
            xfer[g].data = slice(data_reg, u, r, g);
          end else begin
            int span = u * epr * isize + (r - RowsPerReg) * RowBytes;
            xfer[g].kind = XferIndex;
            xfer[g].row  = row_t'(span / RowBytes);
            xfer[g].data = slice(index_reg, span / RegBytes, (span % RegBytes) / RowBytes, g);
          end
        end
        @(posedge clk);
        #0.2;
      end
      for (int g = 0; g < NumLg; g++) xfer[g] = '0;
      if (st.masked) begin
        mask = '0;
        mask.valid = 1'b1;
        mask.rob = rob;
        for (int i = 0; i < epr; i++) mask.bits[i] = mask_bits[u*epr+i];
        @(posedge clk);
        #0.2;
        mask = '0;
      end

      // Commit once the buffer reports the micro-op complete
      look_moq[0] = moq;
      look_uop[0] = uop_idx_t'(u);
      #0.1;
      while (!look_ready[0]) begin
        @(posedge clk);
        #0.2;
      end
      commit = '0;
      commit[0].valid = 1'b1;
      commit[0].rob = rob;
      commit[0].store = 1'b1;
      commit[0].mem = 1'b1;
      @(posedge clk);
      #0.2;
      commit = '0;
      rob = rob + 1'b1;
    end
  endtask

  initial begin
    rob_idx_t rob = '0;
    int seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    clk   = 1'b0;
    rst_n = 1'b0;
    cfg   = '0;
    for (int c = 0; c < NumCtx; c++) begin
      cfg[c].enable = (c == 0);
      cfg[c].win_base = WinBase;
      cfg[c].win_bound = WinBase + WinSize;
      cfg[c].weight = (c == 0) ? 4'd1 : 4'(LoadWeight);
      cfg[c].burst_credit = 8'd32;
      cfg[c].wrtrk_min = 7'd4;
      cfg[c].wrtrk_cap = 7'(NumWrTrk - 4 * NumCtx);
      cfg[c].sdb_min = 5'd3;
      cfg[c].sdb_cap = 5'(NumSdbSlots - 3 * NumCtx);
    end
    flush = '0;
    epoch = '0;
    commit = '0;
    disp_valid = 1'b0;
    disp_uop = '0;
    xfer = '0;
    mask = '0;
    look_moq = '0;
    mem_descs = '0;
    look_uop = '0;
    ld_valid = '0;
    ld = '0;
    drain_hold = 1'b0;
    aw_ready = '0;
    w_ready = '0;
    b_valid = '0;
    b = '0;
    repeat (5) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    $display("store path testbench, seed %0d, VLEN %0d, %0d ports", seed, Vlen, NumPorts);
    $fflush();

    for (int n = 0; n < NumStores; n++) begin
      // Reuse an order queue index only once its last store has drained
      while (moq_busy[n%MoqEntries] != 0) begin
        @(posedge clk);
        #0.2;
      end
      run_store(n, moq_idx_t'(n), 1'b0, rob);
      if (n % 10 == 9) begin
        $display("[%0t] %0d stores committed, %0d writes", $time, n + 1, writes);
        $fflush();
      end
    end

    // Scatter of the weight-1 context beside load groups of every other context at weight 8
    $display("[%0t] %0d scatters beside strided load groups of %0d contexts", $time, NumScatters,
             NumCtx - 1);
    $fflush();
    // Commit each scatter whole before the drain sees it, so that its groups wait at once
    while (u_sdb.valid_q != '0) @(posedge clk);
    #0.2;
    load_on = 1'b1;
    cfg[0].sdb_cap = 5'(NumSdbSlots - 3);
    cfg[0].burst_credit = 8'd1;
    for (int n = NumStores; n < NumStores + NumScatters; n++) begin
      while (moq_busy[n%MoqEntries] != 0) begin
        @(posedge clk);
        #0.2;
      end
      drain_hold = 1'b1;
      run_store(n, moq_idx_t'(n), 1'b1, rob);
      drain_hold = 1'b0;

      // Flush the context once a group of every other scatter has entered the sorter
      if (n % 2 == 0) begin
        do @(posedge clk); while (!(st_valid[0] && st_ready[0]));
        #0.2;
        flush = '0;
        flush.valid = 1'b1;
        flush.ctx = '0;
        epoch[0] = epoch[0] + 1'b1;
        @(posedge clk);
        #0.2;
        flush = '0;
        flushes++;
      end
      do begin
        @(posedge clk);
        #0.2;
      end while (head_valid[0]);
    end
    while (u_sdb.valid_q != '0) @(posedge clk);
    load_on = 1'b0;
    $display(
        "[%0t] intake gave %0d groups to the drain and %0d to loads, sorter queue full in %0d cycles, %0d flushes",
        $time, intake_store, intake_load, queue_full, flushes);
    if (queue_full == 0) fail("the drain never filled its sorter queue, so no read was withheld");
    if (intake_load < 4 * intake_store)
      fail("the load groups did not crowd out the drain at the intake");

    $display("[%0t] every store committed", $time);
    $fflush();

    // Wait until every slot has drained and every write has its B
    while ((u_sdb.valid_q != '0) || (bursts_open != 0)) @(posedge clk);

    // Compare memory
    begin
      int checked = 0;
      foreach (expected[a]) begin
        checked++;
        if (!mem.exists(a)) fail($sformatf("byte 0x%0h never written", a));
        else if (mem[a] != expected[a])
          fail($sformatf("byte 0x%0h is 0x%02h, expected 0x%02h", a, mem[a], expected[a]));
        if (errors > 10) break;
      end
      foreach (mem[a]) begin
        if (!expected.exists(a)) fail($sformatf("byte 0x%0h written by no element", a));
        if (errors > 10) break;
      end
      $display("compared %0d bytes, %0d writes", checked, writes);
    end
    if (errors != 0) begin
      $display("TEST FAILED: store path, %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED: store path");
    $finish;
  end

endmodule
