// Load address generation of one context

module sph_lsq_agen
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t cfg_i,
    input logic     flush_i,

    // Memory-order queue
    input moq_ptr_t                                    head_i,
    input moq_ptr_t                                    tail_i,
    input moq_ptr_t                                    commit_i,
    input moq_ptr_t                                    flush_tail_i,
    input mem_desc_t [MoqEntries-1:0]                  ent_desc_i,
    input logic      [MoqEntries-1:0]                  ent_ready_i,
    input logic      [MoqEntries-1:0]                  ent_blocked_i,
    input logic      [MoqEntries-1:0][UopsPerInsn-1:0] ent_disp_i,
    input vl_t       [MoqEntries-1:0]                  ent_wf_i,

    // Progress
    output moq_ptr_t       ag_ptr_o,
    output logic           ag_busy_o,
    output uop_idx_t       ag_uop_o,
    output logic           ag_fault_o,
    output vl_t            ag_fault_elem_o,
    output logic           ag_fault_mis_o,
    output logic           ag_cnt_valid_o,
    output uop_idx_t       ag_cnt_uop_o,
    output logic     [2:0] ag_cnt_beats_o,

    // Strided groups to the sorter and back
    output logic     grp_valid_o,
    output isc_in_t  grp_o,
    input  logic     grp_ready_i,
    input  logic     srt_valid_i,
    input  isc_out_t srt_i,
    output logic     srt_cnt_valid_o,
    output moq_idx_t srt_cnt_moq_o,
    output uop_idx_t srt_cnt_uop_o,

    // Indexed entries
    output logic                    idx_start_o,
    output logic     [SortCntW-1:0] idx_held_o,
    input  logic                    idx_busy_i,
    input  uop_idx_t                idx_uop_i,
    input  logic                    idx_done_i,
    input  logic                    idx_sent_i,

    // Read requests
    output logic    [NumPorts-1:0] req_valid_o,
    output rd_req_t                req_o,
    input  logic    [NumPorts-1:0] req_ready_i
);

  localparam int RegLog = $clog2(RegBytes);

  typedef enum logic [2:0] {
    AgIdle,
    AgSetup,
    AgBurst,
    AgScale,
    AgStart,
    AgElem,
    AgSend,
    AgIndex
  } ag_state_e;

  localparam int LineOffsetW = $clog2(LineBytes);
  localparam int BlockW = ElemW - GroupIdxW;
  localparam int BufPtrW = $clog2(SortBufDepth);

  typedef logic [AddrW-1:LineOffsetW] line_addr_t;

  // Sorted group waiting for its line requests
  typedef struct packed {
    epoch_t epoch;
    moq_idx_t moq;
    uop_idx_t uop;
    logic [BlockW-1:0] block;
    word_map_t words;
    group_mask_t heads;
    line_addr_t [SorterWidth-1:0] line;
    group_mask_t [SorterWidth-1:0] members;
  } sorted_t;

  ag_state_e state_q;
  moq_ptr_t ptr_q;
  uop_idx_t uop_q;
  addr_t cur_q;
  logic [15:6] last_q;
  addr_t acc_q;
  addr_t bound_q;
  vl_t elem_q;
  logic [$clog2(VlW + 1)-1:0] bit_q;
  isc_elem_t [SorterWidth-1:0] grp_q;
  uop_idx_t grp_uop_q;
  logic grp_last_q;
  sorted_t [SortBufDepth-1:0] buf_q;
  logic [BufPtrW:0] buf_count_q;
  logic [SortCntW-1:0] held_q;
  logic [BufPtrW-1:0] buf_rd_q;
  logic [BufPtrW-1:0] buf_wr_q;

  moq_idx_t idx;
  mem_desc_t desc;
  logic is_load;
  logic is_indexed;
  int elem_log;
  int shift;
  logic emit;
  logic [PortW-1:0] port;
  logic line_emit;
  logic grp_emit;
  vl_t body_hi;

  assign idx = ptr_q[MoqW-1:0];
  assign desc = ent_desc_i[idx];
  assign is_load = !desc.store && (desc.mode != MemFence);
  assign is_indexed = (desc.mode == MemIdxOrd) || (desc.mode == MemIdxUnord);

  // Hand an indexed entry to the index reader
  assign idx_start_o = (state_q == AgIdle) && (ptr_q != tail_i) && ent_ready_i[idx] && is_load
      && !ent_blocked_i[idx] && is_indexed && !flush_i;
  assign idx_held_o = held_q;
  assign shift = desc.eew64 ? 3 : 2;
  assign elem_log = RegLog - shift;
  assign body_hi = (ent_wf_i[idx] < desc.vl) ? ent_wf_i[idx] : desc.vl;

  // Bound the byte range of the current micro-op
  logic [GroupByteW-1:0] uop_lo;
  logic [GroupByteW-1:0] uop_hi;
  always_comb begin
    logic [GroupByteW-1:0] reg_lo;
    logic [GroupByteW-1:0] reg_hi;
    logic [GroupByteW-1:0] body_lo_b;
    logic [GroupByteW-1:0] body_hi_b;
    reg_lo = GroupByteW'(uop_q) << RegLog;
    reg_hi = (GroupByteW'(uop_q) + 1'b1) << RegLog;
    body_lo_b = GroupByteW'(desc.vstart) << shift;
    body_hi_b = GroupByteW'(body_hi) << shift;
    uop_lo = (body_lo_b > reg_lo) ? body_lo_b : reg_lo;
    uop_hi = (body_hi_b < reg_hi) ? body_hi_b : reg_hi;
  end

  // Cut the next burst inside one chunk
  logic [1:0] burst_beats_m1;
  logic burst_last;
  logic [9:0] lines_left;
  always_comb begin
    logic [1:0] room;
    lines_left = last_q - cur_q[15:6];
    room = 2'd3 - cur_q[7:6];
    burst_beats_m1 = (lines_left < 10'(room)) ? lines_left[1:0] : room;
    burst_last = (lines_left == 10'(burst_beats_m1));
  end

  // Pick the vstart bit for the next scaling step
  logic scale_bit;
  assign scale_bit = |(desc.vstart & (vl_t'(1) << (bit_q - 1'b1)));

  // Check one strided element
  logic elem_mis;
  logic elem_out;
  logic elem_end;
  uop_idx_t elem_uop;
  always_comb begin
    elem_mis = desc.eew64 ? (cur_q[2:0] != '0) : (cur_q[1:0] != '0);
    elem_out = (cur_q < cfg_i.win_base) || (cur_q > bound_q);
    elem_end = (elem_q >= desc.vl);
    elem_uop = uop_idx_t'(elem_q >> elem_log);
  end

  // Offer the collected group to the sorter
  always_comb begin
    group_tag_t tag;
    tag = '{spare: 1'b0, uop: grp_uop_q, moq: idx};
    grp_o = '0;
    grp_o.ctx = '0;
    grp_o.epoch = desc.epoch;
    grp_o.store = 1'b0;
    grp_o.tag = tag;
    grp_o.eew64 = desc.eew64;
    grp_o.elems = grp_q;
  end

  logic grp_any;
  always_comb begin
    grp_any = 1'b0;
    for (int i = 0; i < SorterWidth; i++) grp_any |= grp_q[i].valid;
  end

  assign grp_valid_o = (state_q == AgSend) && (int'(held_q) < SortBufDepth);
  assign grp_emit = grp_valid_o && grp_ready_i;

  // Take the next line of the oldest sorted group
  sorted_t buf_head;
  logic buf_any;
  group_idx_t line_sel;
  group_mask_t line_kmask;
  group_idx_t line_lo;
  group_idx_t line_hi;
  logic line_last;
  logic srt_pop;
  always_comb begin
    buf_head = buf_q[buf_rd_q];
    buf_any  = (buf_count_q != '0);
    line_sel = '0;
    for (int s = SorterWidth - 1; s >= 0; s--) begin
      if (buf_head.heads[s]) line_sel = group_idx_t'(s);
    end
    line_kmask = buf_head.members[line_sel];
    line_lo = '0;
    line_hi = '0;
    for (int k = SorterWidth - 1; k >= 0; k--) begin
      if (line_kmask[k]) line_lo = group_idx_t'(k);
    end
    for (int k = 0; k < SorterWidth; k++) begin
      if (line_kmask[k]) line_hi = group_idx_t'(k);
    end
    line_last = ((buf_head.heads & ~(group_mask_t'(1) << line_sel)) == '0);
  end

  // Form the request
  always_comb begin
    logic [GroupByteW+1:0] diff;
    diff  = '0;
    port  = '0;
    req_o = '0;
    if (buf_any) begin
      req_o.epoch = buf_head.epoch;
      req_o.moq = buf_head.moq;
      req_o.uop = buf_head.uop;
      req_o.addr = {buf_head.line[line_sel], LineOffsetW'(0)};
      req_o.beats_m1 = '0;
      req_o.early = !ent_disp_i[buf_head.moq][buf_head.uop];
      req_o.mapped = 1'b1;
      req_o.elem = vl_t'({buf_head.block, line_lo});
      req_o.count_m1 = line_hi - line_lo;
      req_o.members = line_kmask;
      req_o.words = buf_head.words;
      port = (NumPorts > 1) ? PortW'(buf_head.line[line_sel][8]) : '0;
    end else begin
      diff = (GroupByteW + 2)'(cur_q[GroupByteW-1:0]) - (GroupByteW + 2)'(desc.base[GroupByteW-1:0])
          - ((GroupByteW + 2)'(uop_q) << RegLog);
      req_o.epoch = desc.epoch;
      req_o.moq = idx;
      req_o.uop = uop_q;
      req_o.addr = cur_q;
      req_o.beats_m1 = burst_beats_m1;
      req_o.ofs = ofs_t'($signed(diff) >>> 2);
      req_o.early = !ent_disp_i[idx][uop_q];
      port = (NumPorts > 1) ? PortW'(cur_q[8]) : '0;
    end
  end

  always_comb begin
    req_valid_o = '0;
    if (buf_any || state_q == AgBurst) req_valid_o[port] = 1'b1;
  end

  assign emit = |(req_valid_o & req_ready_i);
  assign line_emit = emit && buf_any;

  assign ag_ptr_o = ptr_q;
  assign ag_busy_o = (state_q != AgIdle);
  always_comb begin
    unique case (state_q)
      AgElem:  ag_uop_o = elem_uop;
      AgSend:  ag_uop_o = grp_uop_q;
      AgIndex: ag_uop_o = idx_uop_i;
      default: ag_uop_o = uop_q;
    endcase
  end
  assign ag_fault_o = (state_q == AgElem) && !elem_end && (elem_mis || elem_out);
  assign ag_fault_elem_o = elem_q;
  assign ag_fault_mis_o = elem_mis;

  // Count one pending line per burst beat and per sorter group
  // The last line of a sorted group takes over the count of its group, so a micro-op's count
  // stays above zero from the sorter entry until its last line is written.
  assign ag_cnt_valid_o = (emit && !buf_any) || grp_emit;
  assign ag_cnt_uop_o = grp_emit ? grp_uop_q : uop_q;
  assign ag_cnt_beats_o = grp_emit ? 3'd1 : {1'b0, burst_beats_m1} + 3'd1;
  assign srt_cnt_valid_o = line_emit && !line_last;
  assign srt_cnt_moq_o = buf_head.moq;
  assign srt_cnt_uop_o = buf_head.uop;
  assign srt_pop = line_emit && line_last;

  // Convert a sorted group for the line requests
  sorted_t srt_new;
  group_tag_t srt_tag;
  assign srt_tag = srt_i.tag;
  always_comb begin
    srt_new.epoch = srt_i.epoch;
    srt_new.moq = srt_tag.moq;
    srt_new.uop = srt_tag.uop;
    srt_new.block = srt_i.slots[0].elem[ElemW-1:GroupIdxW];
    srt_new.words = '0;
    srt_new.heads = '0;
    srt_new.members = '0;
    for (int s = 0; s < SorterWidth; s++) begin
      srt_new.line[s]  = srt_i.slots[s].addr[AddrW-1:LineOffsetW];
      srt_new.heads[s] = srt_i.slots[s].line_head;
      if (srt_i.slots[s].valid) begin
        srt_new.words[srt_i.slots[s].elem[GroupIdxW-1:0]] =
            srt_i.slots[s].addr[LineOffsetW-1:LineOffsetW-WordIdxW];
      end
      for (int t = 0; t < SorterWidth; t++) begin
        if (srt_i.slots[s].line_members[t]) begin
          srt_new.members[s][srt_i.slots[t].elem[GroupIdxW-1:0]] = 1'b1;
        end
      end
    end
  end

  // Count groups in the sorter and the buffer
  // A unit-stride load starts only when none is left, so that each context's reads go out in
  // program order and its delivery queue never waits on a younger load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + SortCntW'(grp_emit) + SortCntW'(idx_sent_i) - SortCntW'(srt_pop);
    end
  end

  // Sorted group buffer
  // Groups enter the sorter only while this buffer has room for them, so a push never meets a
  // full buffer and the head entry, whose line heads are cleared as they go out, is never written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q <= '0;
      buf_count_q <= '0;
      buf_rd_q <= '0;
      buf_wr_q <= '0;
    end else if (flush_i) begin
      buf_count_q <= '0;
      buf_rd_q <= '0;
      buf_wr_q <= '0;
    end else begin
      if (srt_valid_i) begin
        buf_q[buf_wr_q] <= srt_new;
        buf_wr_q <= buf_wr_q + 1'b1;
      end
      if (line_emit) buf_q[buf_rd_q].heads[line_sel] <= 1'b0;
      if (srt_pop) buf_rd_q <= buf_rd_q + 1'b1;
      buf_count_q <= buf_count_q + (BufPtrW + 1)'(srt_valid_i) - (BufPtrW + 1)'(srt_pop);
    end
  end

  // Walk the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AgIdle;
      ptr_q <= '0;
      uop_q <= '0;
      cur_q <= '0;
      last_q <= '0;
      acc_q <= '0;
      bound_q <= '0;
      elem_q <= '0;
      bit_q <= '0;
      grp_q <= '0;
      grp_uop_q <= '0;
      grp_last_q <= 1'b0;
    end else if (flush_i && ((ptr_q - head_i) >= (commit_i - head_i))) begin
      state_q <= AgIdle;
      ptr_q   <= flush_tail_i;
      grp_q   <= '0;
    end else begin
      unique case (state_q)
        AgIdle: begin
          if (ptr_q != tail_i && ent_ready_i[idx]) begin
            if (!is_load) begin
              ptr_q <= ptr_q + 1'b1;
            end else if (!ent_blocked_i[idx]) begin
              uop_q <= '0;
              if (desc.mode == MemUnit) begin
                if (held_q == '0) state_q <= AgSetup;
              end else if (is_indexed) begin
                state_q <= AgIndex;
              end else begin
                bound_q <= cfg_i.win_bound - (desc.eew64 ? addr_t'(8) : addr_t'(4));
                elem_q  <= desc.vstart;
                acc_q   <= '0;
                bit_q   <= VlW[$clog2(VlW+1)-1:0];
                state_q <= AgScale;
              end
            end
          end
        end

        AgSetup: begin
          if (uop_lo >= uop_hi) begin
            if ({1'b0, uop_q} + 1'b1 >= desc.nregs) begin
              ptr_q   <= ptr_q + 1'b1;
              state_q <= AgIdle;
            end else begin
              uop_q <= uop_q + 1'b1;
            end
          end else begin
            cur_q   <= (desc.base + addr_t'(uop_lo)) & ~(addr_t'(LineBytes) - 1'b1);
            last_q  <= 10'((desc.base + addr_t'(uop_hi) - 1'b1) >> 6);
            state_q <= AgBurst;
          end
        end

        AgBurst: begin
          if (emit && !buf_any) begin
            cur_q <= cur_q + (addr_t'(burst_beats_m1) + 1'b1) * addr_t'(LineBytes);
            if (burst_last) begin
              if ({1'b0, uop_q} + 1'b1 >= desc.nregs) begin
                ptr_q   <= ptr_q + 1'b1;
                state_q <= AgIdle;
              end else begin
                uop_q   <= uop_q + 1'b1;
                state_q <= AgSetup;
              end
            end
          end
        end

        // Multiply vstart by the stride one bit per cycle
        AgScale: begin
          if (bit_q == '0) begin
            state_q <= AgStart;
          end else begin
            acc_q <= (acc_q << 1) + (scale_bit ? desc.stride[AddrW-1:0] : '0);
            bit_q <= bit_q - 1'b1;
          end
        end

        AgStart: begin
          cur_q   <= desc.base + acc_q;
          state_q <= AgElem;
        end

        // Collect one element per cycle into its aligned group
        AgElem: begin
          if (elem_end || elem_mis || elem_out) begin
            grp_last_q <= 1'b1;
            if (!grp_any) begin
              ptr_q   <= ptr_q + 1'b1;
              state_q <= AgIdle;
            end else begin
              state_q <= AgSend;
            end
          end else begin
            grp_q[elem_q[GroupIdxW-1:0]] <= '{valid: 1'b1, addr: cur_q, elem: elem_t'(elem_q)};
            grp_uop_q <= elem_uop;
            grp_last_q <= 1'b0;
            elem_q <= elem_q + 1'b1;
            cur_q <= cur_q + desc.stride[AddrW-1:0];
            if (elem_q[GroupIdxW-1:0] == '1) state_q <= AgSend;
          end
        end

        AgSend: begin
          if (grp_emit) begin
            grp_q <= '0;
            if (grp_last_q) begin
              ptr_q   <= ptr_q + 1'b1;
              state_q <= AgIdle;
            end else begin
              state_q <= AgElem;
            end
          end
        end

        // Indexed groups come from the index reader
        AgIndex: begin
          if (idx_done_i) begin
            ptr_q   <= ptr_q + 1'b1;
            state_q <= AgIdle;
          end
        end

        default: state_q <= AgIdle;
      endcase
    end
  end

  // Fields that address generation does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, desc, srt_i, srt_tag.spare, idx_busy_i};

endmodule
