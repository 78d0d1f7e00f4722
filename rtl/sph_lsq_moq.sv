// Memory-order queue of one context

module sph_lsq_moq
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t cfg_i,
    input logic     flush_i,
    input commit_t  commit_i,

    // Descriptors
    input  logic      desc_valid_i,
    input  mem_desc_t desc_i,
    output logic      desc_ready_o,
    output moq_idx_t  moq_tail_o,

    // Dispatch
    input logic disp_valid_i,
    input uop_t disp_uop_i,

    // Entry state for address generation
    output moq_ptr_t                                    head_o,
    output moq_ptr_t                                    tail_o,
    output moq_ptr_t                                    commit_o,
    output moq_ptr_t                                    flush_tail_o,
    output vl_t       [MoqEntries-1:0]                  ent_wf_o,
    output mem_desc_t [MoqEntries-1:0]                  ent_desc_o,
    output logic      [MoqEntries-1:0]                  ent_ready_o,
    output logic      [MoqEntries-1:0]                  ent_blocked_o,
    output logic      [MoqEntries-1:0][UopsPerInsn-1:0] ent_disp_o,
    output rob_idx_t  [MoqEntries-1:0][UopsPerInsn-1:0] ent_rob_o,
    output logic      [MoqEntries-1:0][ MoqEntries-1:0] ent_block_o,
    output logic      [MoqEntries-1:0]                  ent_unfinished_o,
    output logic      [MoqEntries-1:0]                  ent_known_o,
    output addr_t     [MoqEntries-1:0]                  ent_lo_o,
    output addr_t     [MoqEntries-1:0]                  ent_hi_o,
    input  moq_ptr_t                                    ag_ptr_i,
    input  logic                                        ag_busy_i,
    input  uop_idx_t                                    ag_uop_i,
    input  logic                                        ag_fault_i,
    input  vl_t                                         ag_fault_elem_i,
    input  logic                                        ag_fault_mis_i,
    input  logic                                        ag_cnt_valid_i,
    input  uop_idx_t                                    ag_cnt_uop_i,
    input  row_cnt_t                                    ag_cnt_rows_i,
    input  row_cnt_t                                    srt_rows_i,
    input  logic                                        srt_pop_i,
    input  row_t                                        srt_pop_row_i,
    input  moq_idx_t                                    srt_cnt_moq_i,
    input  uop_idx_t                                    srt_cnt_uop_i,
    input  logic                                        idx_sent_i,
    input  moq_idx_t                                    idx_sent_moq_i,
    input  uop_idx_t                                    idx_sent_uop_i,
    input  row_t                                        idx_sent_row_i,
    input  logic                                        idx_fault_i,
    input  moq_idx_t                                    idx_fault_moq_i,
    input  vl_t                                         idx_fault_elem_i,
    input  logic                                        idx_fault_mis_i,
    input  logic                                        st_fault_i,
    input  moq_idx_t                                    st_fault_moq_i,
    input  vl_t                                         st_fault_elem_i,
    input  logic                                        st_fault_mis_i,

    // Return crossbar
    input  moq_idx_t      [NumPorts-1:0] look_moq_i,
    input  uop_idx_t      [NumPorts-1:0] look_uop_i,
    output rd_info_t      [NumPorts-1:0] look_info_o,
    input  rd_line_done_t [NumPorts-1:0] line_done_i,

    // Store side
    output moq_idx_t                sdb_look_moq_o,
    output uop_idx_t                sdb_look_uop_o,
    input  logic                    sdb_look_ready_i,
    input  moq_idx_t                drain_look_moq_i,
    output st_desc_t                drain_info_o,
    input  logic                    drain_uop_done_i,
    input  moq_idx_t                drain_uop_moq_i,
    input  logic     [NumPorts-1:0] burst_inc_i,
    input  moq_idx_t [NumPorts-1:0] burst_inc_moq_i,
    input  logic     [NumPorts-1:0] burst_dec_i,
    input  moq_idx_t [NumPorts-1:0] burst_dec_moq_i,

    // Mask of the micro-op being reported
    output rob_idx_t                      wk_rob_o,
    input  logic                          wk_mask_ready_i,
    input  logic     [MaxElemsPerReg-1:0] wk_mask_i,

    // Reports
    output logic                  rpt_valid_o,
    output logic                  rpt_post_o,
    output logic                  rpt_done_o,
    output lsq_done_t             rpt_done_data_o,
    output row_post_t [NumLg-1:0] rpt_post_data_o,
    input  logic                  rpt_grant_i,

    // Fault-only-first result
    output logic fof_valid_o,
    output logic fof_trap_o,
    output vl_t  fof_vl_o
);

  localparam int N = MoqEntries;

  // Entry arrays
  logic [N-1:0] valid_q;
  logic [N-1:0] ready_q;
  logic [N-1:0] committed_q;
  logic [N-1:0] keep_q;
  mem_desc_t [N-1:0] desc_q;
  addr_t [N-1:0] lo_q;
  addr_t [N-1:0] hi_q;
  vl_t [N-1:0] wf_q;
  logic [N-1:0] wf_mis_q;
  logic [N-1:0][1:0] wf_byte_q;
  vl_t [N-1:0] bus_fault_q;
  logic [N-1:0][N-1:0] block_q;
  logic [N-1:0][3:0] cuops_q;
  logic [N-1:0][3:0] duops_q;
  logic [N-1:0][3:0] nlive_q;
  logic [N-1:0][BurstCntW-1:0] bursts_q;
  logic [N-1:0][UopsPerInsn-1:0] disp_q;
  rob_idx_t [N-1:0][UopsPerInsn-1:0] rob_q;
  preg_t [N-1:0][UopsPerInsn-1:0] vd_q;
  logic [N-1:0][UopsPerInsn-1:0][RowsPerReg-1:0][RowCntW-1:0] cnt_q;

  // Pointers
  moq_ptr_t head_q;
  moq_ptr_t tail_q;
  moq_ptr_t commit_q;

  // Descriptor pipeline
  logic b_valid_q;
  moq_idx_t b_idx_q;
  logic c_valid_q;
  moq_idx_t c_idx_q;
  addr_t c_lo_q;
  addr_t c_hi_q;
  logic [AddrW:0] c_room_q;
  addr_t c_win_base_q;
  logic [3:0] c_nlive_q;

  logic alloc;
  moq_idx_t tail_idx;
  moq_idx_t head_idx;
  moq_idx_t commit_idx;
  logic [N-1:0] free_vec;
  logic head_free;
  logic [N-1:0] finished;
  logic [N-1:0] unfinished_store;
  logic keep_commit;
  moq_ptr_t flush_tail;
  logic [N-1:0] drop_vec;

  function automatic logic word_run(input mem_mode_e mode);
    return mode == MemWhole;
  endfunction

  function automatic logic [MoqPtrW-1:0] ring_dist(input moq_ptr_t ptr, input moq_ptr_t base);
    return ptr - base;
  endfunction

  function automatic int epr_log(input logic eew64);
    return $clog2(RegBytes) - (eew64 ? 3 : 2);
  endfunction

  // Ranges known from the descriptor
  function automatic logic ranged(input mem_mode_e mode);
    return mode inside {MemUnit, MemWhole, MemMask};
  endfunction

  // Mask loads and stores count bytes, a whole-register store counts words
  function automatic int unit_log(input mem_mode_e mode, input logic eew64);
    return (mode == MemMask) ? 0 : (eew64 ? 3 : 2);
  endfunction

  // Indexed accesses size their data by SEW, every other access by EEW
  function automatic logic data64(input mem_mode_e mode, input logic sew64, input logic eew64);
    return (mode inside {MemIdxOrd, MemIdxUnord}) ? sew64 : eew64;
  endfunction

  assign tail_idx = tail_q[MoqW-1:0];
  assign head_idx = head_q[MoqW-1:0];
  assign commit_idx = commit_q[MoqW-1:0];

  // Accept descriptors while there is room
  assign desc_ready_o = (ring_dist(tail_q, head_q) < MoqPtrW'(N)) && !flush_i && rst_ni;
  assign alloc = desc_valid_i && desc_ready_o;
  assign moq_tail_o = tail_idx;

  // Classify entries
  always_comb begin
    for (int j = 0; j < N; j++) begin
      logic done_all;
      done_all = committed_q[j] ? (duops_q[j] == nlive_q[j]) : (keep_q[j] && (duops_q[j] == cuops_q[j]));
      finished[j] = desc_q[j].store && done_all && (bursts_q[j] == '0);
      unfinished_store[j] = valid_q[j] && ready_q[j]
          && ((desc_q[j].mode == MemFence) || (desc_q[j].store && !finished[j]));
    end
  end

  // Free the head entry once it is done
  assign head_free = (head_q != tail_q) && valid_q[head_idx]
      && ((committed_q[head_idx] && (!desc_q[head_idx].store || finished[head_idx]))
          || (keep_q[head_idx] && finished[head_idx]));

  always_comb begin
    free_vec = '0;
    if (head_free) free_vec[head_idx] = 1'b1;
  end

  // Work out what a flush keeps
  assign keep_commit = (commit_q != tail_q) && valid_q[commit_idx] && desc_q[commit_idx].store
      && (cuops_q[commit_idx] != '0) && !committed_q[commit_idx];
  assign flush_tail = keep_commit ? commit_q + 1'b1 : commit_q;

  always_comb begin
    moq_ptr_t count;
    count = tail_q - flush_tail;
    for (int j = 0; j < N; j++) begin
      moq_idx_t rel;
      rel = MoqW'(j) - flush_tail[MoqW-1:0];
      drop_vec[j] = ({1'b0, rel} < count);
    end
  end

  assign head_o = head_q;
  assign tail_o = tail_q;
  assign commit_o = commit_q;
  assign flush_tail_o = flush_tail;
  assign ent_wf_o = wf_q;
  assign ent_desc_o = desc_q;
  assign ent_ready_o = ready_q & valid_q;
  assign ent_disp_o = disp_q;
  assign ent_rob_o = rob_q;
  assign ent_block_o = block_q;
  assign ent_unfinished_o = unfinished_store;
  assign ent_lo_o = lo_q;
  assign ent_hi_o = hi_q;

  // Only a store without groups has its range before its groups are sorted
  always_comb begin
    for (int j = 0; j < N; j++) ent_known_o[j] = desc_q[j].store && ranged(desc_q[j].mode);
  end

  always_comb begin
    for (int j = 0; j < N; j++) begin
      ent_blocked_o[j] = |(block_q[j] & unfinished_store);
    end
  end

  // Compute addresses of the new descriptor
  addr_t b_lo;
  addr_t b_hi;
  logic [AddrW:0] b_room;
  logic [3:0] b_nlive;
  mem_desc_t b_desc;
  assign b_desc = desc_q[b_idx_q];
  always_comb begin
    int shift;
    logic [VlW:0] vl_up;
    shift = unit_log(b_desc.mode, b_desc.eew64);
    b_lo  = b_desc.base + (addr_t'(b_desc.vstart) << shift);
    if (word_run(b_desc.mode)) b_lo = b_desc.base + addr_t'(b_desc.stride[VstartW-1:0]);
    b_hi = b_desc.base + (addr_t'(b_desc.vl) << shift);
    b_room = {1'b0, cfg_i.win_bound} - {1'b0, b_desc.base};
    vl_up = {1'b0, b_desc.vl} +
        (VlW + 1)'((1 << epr_log(data64(b_desc.mode, b_desc.sew64, b_desc.eew64))) - 1);
    if (b_desc.vl > b_desc.vstart) begin
      b_nlive = 4'
          ((vl_up >> epr_log(data64(b_desc.mode, b_desc.sew64, b_desc.eew64))) -
           ((VlW + 1)'(b_desc.vstart) >> epr_log(data64(b_desc.mode, b_desc.sew64, b_desc.eew64))));
    end else begin
      b_nlive = '0;
    end
  end

  // Check the window and ordering of the new descriptor
  vl_t c_wf;
  logic [1:0] c_wf_byte;
  logic c_mis;
  logic [N-1:0] c_block;
  mem_desc_t c_desc;
  assign c_desc = desc_q[c_idx_q];
  always_comb begin
    int shift;
    logic [AddrW:0] limit;
    logic [AddrW:0] first_byte;
    logic [AddrW:0] fault_byte;
    first_byte = '0;
    fault_byte = '0;
    shift = unit_log(c_desc.mode, c_desc.eew64);
    c_mis = c_desc.eew64 ? (c_desc.base[2:0] != '0) : (c_desc.base[1:0] != '0);
    limit = c_room_q[AddrW] ? '0 : (c_room_q >> shift);
    c_wf = c_desc.vl;
    c_wf_byte = '0;

    // Byte elements are never misaligned
    if (c_desc.mode inside {MemWhole, MemMask}) c_mis = 1'b0;
    if (ranged(c_desc.mode) && c_desc.vl > c_desc.vstart) begin
      if (c_mis || (c_lo_q < c_win_base_q)) begin
        c_wf = c_desc.vstart;
      end else if (limit < (AddrW + 1)'(c_desc.vl)) begin
        c_wf = (limit > (AddrW + 1)'(c_desc.vstart)) ? vl_t'(limit) : c_desc.vstart;
      end

      // Check a word run to the byte, faulting at the first byte past the bound
      if (word_run(c_desc.mode)) begin
        first_byte = (AddrW + 1)'(c_desc.stride[VstartW-1:0]);
        fault_byte = (c_room_q[AddrW] || (c_room_q < first_byte)) ? first_byte : c_room_q;
        if (c_lo_q < c_win_base_q) begin
          c_wf = c_desc.vstart;
          c_wf_byte = first_byte[1:0];
        end else if (fault_byte < ((AddrW + 1)'(c_desc.vl) << 2)) begin
          c_wf = vl_t'(fault_byte >> 2);
          c_wf_byte = fault_byte[1:0];
        end
      end
    end
    c_block = '0;
    for (int j = 0; j < N; j++) begin
      if (valid_q[j] && ready_q[j] && !free_vec[j] && (MoqW'(j) != c_idx_q)) begin
        if (desc_q[j].mode == MemFence) begin
          c_block[j] = 1'b1;
        end else if (desc_q[j].store) begin
          if (!ranged(c_desc.mode) || !ranged(desc_q[j].mode)) begin
            c_block[j] = 1'b1;
          end else if ((c_lo_q < hi_q[j]) && (lo_q[j] < c_hi_q)) begin
            c_block[j] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_idx_q <= '0;
      c_valid_q <= 1'b0;
      c_idx_q <= '0;
      c_lo_q <= '0;
      c_hi_q <= '0;
      c_room_q <= '0;
      c_win_base_q <= '0;
      c_nlive_q <= '0;
    end else begin
      b_valid_q <= alloc;
      if (alloc) b_idx_q <= tail_idx;
      c_valid_q <= b_valid_q && !flush_i;
      if (b_valid_q) begin
        c_idx_q <= b_idx_q;
        c_lo_q <= b_lo;
        c_hi_q <= b_hi;
        c_room_q <= b_room;
        c_win_base_q <= cfg_i.win_base;
        c_nlive_q <= b_nlive;
      end
      if (flush_i) b_valid_q <= 1'b0;
    end
  end

  // Walk loads and fences apart from stores
  // A load is posted while an older store still waits for its data, because the store's data
  // comes from work that waits for the load.
  logic load_valid;
  logic load_post;
  logic load_done;
  lsq_done_t load_done_data;
  row_post_t [NumLg-1:0] load_post_data;
  logic load_grant;
  logic store_valid;
  logic store_post;
  logic store_done;
  lsq_done_t store_done_data;
  row_post_t [NumLg-1:0] store_post_data;
  logic store_grant;
  moq_idx_t load_idx;
  uop_idx_t load_uop;
  moq_idx_t store_idx;
  uop_idx_t store_uop;
  rob_idx_t store_rob;
  logic store_fof_valid;
  logic store_fof_trap;
  vl_t store_fof_vl;

  sph_lsq_moq_walk #(
      .Stores(1'b0)
  ) u_load_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .head_i          (head_q),
      .tail_i          (tail_q),
      .commit_i        (commit_q),
      .flush_tail_i    (flush_tail),
      .valid_i         (valid_q),
      .ready_i         (ready_q),
      .desc_i          (desc_q),
      .wf_i            (wf_q),
      .wf_mis_i        (wf_mis_q),
      .wf_byte_i       (wf_byte_q),
      .bus_fault_i     (bus_fault_q),
      .disp_i          (disp_q),
      .rob_i           (rob_q),
      .cnt_i           (cnt_q),
      .ag_ptr_i        (ag_ptr_i),
      .ag_busy_i       (ag_busy_i),
      .ag_uop_i        (ag_uop_i),
      .wk_idx_o        (load_idx),
      .wk_uop_o        (load_uop),
      .wk_rob_o        (wk_rob_o),
      .sdb_look_ready_i(1'b0),
      .wk_mask_ready_i (wk_mask_ready_i),
      .wk_mask_i       (wk_mask_i),
      .rpt_valid_o     (load_valid),
      .rpt_post_o      (load_post),
      .rpt_done_o      (load_done),
      .rpt_done_data_o (load_done_data),
      .rpt_post_data_o (load_post_data),
      .rpt_grant_i     (load_grant),
      .fof_valid_o     (fof_valid_o),
      .fof_trap_o      (fof_trap_o),
      .fof_vl_o        (fof_vl_o)
  );

  sph_lsq_moq_walk #(
      .Stores(1'b1)
  ) u_store_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .head_i          (head_q),
      .tail_i          (tail_q),
      .commit_i        (commit_q),
      .flush_tail_i    (flush_tail),
      .valid_i         (valid_q),
      .ready_i         (ready_q),
      .desc_i          (desc_q),
      .wf_i            (wf_q),
      .wf_mis_i        (wf_mis_q),
      .wf_byte_i       (wf_byte_q),
      .bus_fault_i     (bus_fault_q),
      .disp_i          (disp_q),
      .rob_i           (rob_q),
      .cnt_i           (cnt_q),
      .ag_ptr_i        (ag_ptr_i),
      .ag_busy_i       (ag_busy_i),
      .ag_uop_i        (ag_uop_i),
      .wk_idx_o        (store_idx),
      .wk_uop_o        (store_uop),
      .wk_rob_o        (store_rob),
      .sdb_look_ready_i(sdb_look_ready_i),
      .wk_mask_ready_i (1'b1),
      .wk_mask_i       ('0),
      .rpt_valid_o     (store_valid),
      .rpt_post_o      (store_post),
      .rpt_done_o      (store_done),
      .rpt_done_data_o (store_done_data),
      .rpt_post_data_o (store_post_data),
      .rpt_grant_i     (store_grant),
      .fof_valid_o     (store_fof_valid),
      .fof_trap_o      (store_fof_trap),
      .fof_vl_o        (store_fof_vl)
  );

  assign sdb_look_moq_o = store_idx;
  assign sdb_look_uop_o = store_uop;

  // Send a store completion beside a load post that completes nothing
  assign load_grant = rpt_grant_i && load_valid;
  assign store_grant = rpt_grant_i && store_valid && !(load_valid && load_done);
  assign rpt_valid_o = load_valid || store_valid;
  assign rpt_post_o = load_valid && load_post;
  assign rpt_done_o = (load_valid && load_done) || store_valid;
  assign rpt_done_data_o = (load_valid && load_done) ? load_done_data : store_done_data;
  assign rpt_post_data_o = load_post_data;

  // Look up load state for the return crossbar
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      moq_idx_t m;
      m = look_moq_i[p];
      look_info_o[p].disp = valid_q[m] && disp_q[m][look_uop_i[p]];
      look_info_o[p].epoch = desc_q[m].epoch;
      look_info_o[p].vd = vd_q[m][look_uop_i[p]];
      look_info_o[p].eew64 = desc_q[m].eew64;
      look_info_o[p].elem_lo = desc_q[m].vstart;
      look_info_o[p].elem_hi = (wf_q[m] < desc_q[m].vl) ? wf_q[m] : desc_q[m].vl;
      look_info_o[p].bytes = (desc_q[m].mode == MemMask);
      look_info_o[p].rot = 2'(-desc_q[m].base[1:0]);
    end
  end

  // Look up store state for the drain
  mem_desc_t drain_desc;
  assign drain_desc = desc_q[drain_look_moq_i];

  always_comb begin
    drain_info_o.mode = drain_desc.mode;
    drain_info_o.size_log = (drain_desc.mode == MemMask) ?
        2'd0 : (data64(drain_desc.mode, drain_desc.sew64, drain_desc.eew64) ? 2'd3 : 2'd2);
    drain_info_o.idx64 = drain_desc.idx64;
    drain_info_o.base = drain_desc.base;
    drain_info_o.stride = drain_desc.stride;
    drain_info_o.elem_lo = drain_desc.vstart;
    drain_info_o.lo_byte = (drain_desc.mode == MemWhole) ? drain_desc.stride[1:0] : '0;
    drain_info_o.elem_hi = (wf_q[drain_look_moq_i] < drain_desc.vl) ? wf_q[drain_look_moq_i] : drain_desc.vl;
    drain_info_o.hi_byte = (wf_q[drain_look_moq_i] < drain_desc.vl) ? wf_byte_q[drain_look_moq_i] : '0;
  end

  // Update entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      committed_q <= '0;
      keep_q <= '0;
      desc_q <= '0;
      lo_q <= '0;
      hi_q <= '0;
      wf_q <= '0;
      wf_mis_q <= '0;
      wf_byte_q <= '0;
      bus_fault_q <= '0;
      block_q <= '0;
      cuops_q <= '0;
      duops_q <= '0;
      nlive_q <= '0;
      bursts_q <= '0;
      disp_q <= '0;
      rob_q <= '0;
      vd_q <= '0;
      cnt_q <= '0;
    end else begin
      // Allocate
      if (alloc) begin
        valid_q[tail_idx] <= 1'b1;
        ready_q[tail_idx] <= 1'b0;
        committed_q[tail_idx] <= 1'b0;
        keep_q[tail_idx] <= 1'b0;
        desc_q[tail_idx] <= desc_i;
        wf_mis_q[tail_idx] <= 1'b0;
        bus_fault_q[tail_idx] <= '1;
        block_q[tail_idx] <= '0;
        cuops_q[tail_idx] <= '0;
        duops_q[tail_idx] <= '0;
        bursts_q[tail_idx] <= '0;
        disp_q[tail_idx] <= '0;
        cnt_q[tail_idx] <= '0;
      end

      // Finish the window and ordering checks
      if (c_valid_q) begin
        ready_q[c_idx_q] <= 1'b1;
        lo_q[c_idx_q] <= c_lo_q;
        hi_q[c_idx_q] <= c_hi_q;
        wf_q[c_idx_q] <= c_wf;
        wf_byte_q[c_idx_q] <= c_wf_byte;
        wf_mis_q[c_idx_q] <= c_mis;
        block_q[c_idx_q] <= c_block;
        nlive_q[c_idx_q] <= c_nlive_q;
      end

      // Record faults found during address generation
      if (ag_fault_i && ag_fault_elem_i < wf_q[ag_ptr_i[MoqW-1:0]]) begin
        wf_q[ag_ptr_i[MoqW-1:0]] <= ag_fault_elem_i;
        wf_mis_q[ag_ptr_i[MoqW-1:0]] <= ag_fault_mis_i;
      end

      if (idx_fault_i && idx_fault_elem_i < wf_q[idx_fault_moq_i]) begin
        wf_q[idx_fault_moq_i] <= idx_fault_elem_i;
        wf_mis_q[idx_fault_moq_i] <= idx_fault_mis_i;
      end

      if (st_fault_i && st_fault_elem_i < wf_q[st_fault_moq_i]) begin
        wf_q[st_fault_moq_i] <= st_fault_elem_i;
        wf_mis_q[st_fault_moq_i] <= st_fault_mis_i;
      end

      // Record dispatch
      if (disp_valid_i) begin
        disp_q[disp_uop_i.moq][disp_uop_i.uop_idx] <= 1'b1;
        rob_q[disp_uop_i.moq][disp_uop_i.uop_idx]  <= disp_uop_i.rob;
        vd_q[disp_uop_i.moq][disp_uop_i.uop_idx]   <= disp_uop_i.vd;
      end

      // Count pending lines per micro-op by the lowest row they write
      // Six bits hold the 32 lines and two sorter groups that one row can wait for.
      for (int j = 0; j < N; j++) begin
        for (int u = 0; u < UopsPerInsn; u++) begin
          logic ag_hit;
          logic srt_hit;
          logic idx_hit;
          ag_hit  = ag_cnt_valid_i && ag_ptr_i[MoqW-1:0] == MoqW'(j) && ag_cnt_uop_i == UopW'(u);
          srt_hit = srt_cnt_moq_i == MoqW'(j) && srt_cnt_uop_i == UopW'(u);
          idx_hit = idx_sent_i && idx_sent_moq_i == MoqW'(j) && idx_sent_uop_i == UopW'(u);
          for (int r = 0; r < RowsPerReg; r++) begin
            logic [RowCntW-1:0] count;
            count = cnt_q[j][u][r];
            if (ag_hit) count = count + RowCntW'(ag_cnt_rows_i[r]);
            if (srt_hit) count = count + RowCntW'(srt_rows_i[r]);
            if (srt_hit && srt_pop_i && srt_pop_row_i == row_t'(r)) count = count - 1'b1;
            if (idx_hit && idx_sent_row_i == row_t'(r)) count = count + 1'b1;
            for (int p = 0; p < NumPorts; p++) begin
              if (line_done_i[p].valid && line_done_i[p].moq == MoqW'(j)
                  && line_done_i[p].uop == UopW'(u) && line_done_i[p].row == row_t'(r)
                  && line_done_i[p].epoch == desc_q[j].epoch) begin
                count = count - 1'b1;
              end
            end
            if (!(alloc && tail_idx == MoqW'(j))) cnt_q[j][u][r] <= count;
          end
        end
      end

      // Keep the lowest bus fault
      for (int p = 0; p < NumPorts; p++) begin
        if (line_done_i[p].valid && line_done_i[p].err
            && line_done_i[p].epoch == desc_q[line_done_i[p].moq].epoch
            && line_done_i[p].err_elem < bus_fault_q[line_done_i[p].moq]) begin
          bus_fault_q[line_done_i[p].moq] <= line_done_i[p].err_elem;
        end
      end

      // Count store progress
      for (int j = 0; j < N; j++) begin
        logic [BurstCntW-1:0] bursts;
        bursts = bursts_q[j];
        for (int p = 0; p < NumPorts; p++) begin
          if (burst_inc_i[p] && burst_inc_moq_i[p] == MoqW'(j)) bursts = bursts + 1'b1;
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (burst_dec_i[p] && burst_dec_moq_i[p] == MoqW'(j)) bursts = bursts - 1'b1;
        end
        bursts_q[j] <= bursts;
        if (drain_uop_done_i && drain_uop_moq_i == MoqW'(j)) duops_q[j] <= duops_q[j] + 1'b1;
      end

      // Note commits in program order
      if (commit_i.valid && commit_i.mem && (commit_q != tail_q)) begin
        if (commit_i.store) cuops_q[commit_idx] <= cuops_q[commit_idx] + 1'b1;
        if (commit_i.last) committed_q[commit_idx] <= 1'b1;
      end

      // Release the head
      if (head_free) begin
        valid_q[head_idx] <= 1'b0;
        for (int j = 0; j < N; j++) block_q[j][head_idx] <= 1'b0;
      end

      // Drop uncommitted entries
      if (flush_i) begin
        for (int j = 0; j < N; j++) begin
          if (drop_vec[j]) begin
            valid_q[j] <= 1'b0;
            ready_q[j] <= 1'b0;
          end
        end
        if (keep_commit) keep_q[commit_idx] <= 1'b1;
      end
    end
  end

  // Advance the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      commit_q <= '0;
    end else begin
      if (head_free) head_q <= head_q + 1'b1;
      if (flush_i) begin
        tail_q   <= flush_tail;
        commit_q <= flush_tail;
      end else begin
        if (alloc) tail_q <= tail_q + 1'b1;
        if (commit_i.valid && commit_i.mem && commit_i.last && (commit_q != tail_q)) begin
          commit_q <= commit_q + 1'b1;
        end
      end
    end
  end

  // Fields that the queue does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, commit_i, disp_uop_i, b_desc, c_desc, drain_desc, load_idx, load_uop,
                           store_rob, store_post, store_done, store_post_data, store_fof_valid,
                           store_fof_trap, store_fof_vl};

endmodule
