// Sorted load groups and their line requests

module sph_lsq_rdsort
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCtx-1:0] flush_i,

    // Groups entering and leaving the sorter
    input  logic     [NumCtx-1:0]               sent_i,
    output logic     [NumCtx-1:0][SortCntW-1:0] held_o,
    input  logic                                srt_valid_i,
    input  isc_out_t                            srt_i,

    // Dispatch and ordering state of each context
    input logic  [NumCtx-1:0][MoqEntries-1:0][UopsPerInsn-1:0] disp_i,
    input logic  [NumCtx-1:0][MoqEntries-1:0][ MoqEntries-1:0] block_i,
    input logic  [NumCtx-1:0][MoqEntries-1:0]                  unfinished_i,
    input logic  [NumCtx-1:0][MoqEntries-1:0]                  known_i,
    input addr_t [NumCtx-1:0][MoqEntries-1:0]                  lo_i,
    input addr_t [NumCtx-1:0][MoqEntries-1:0]                  hi_i,

    // Line requests
    output logic    [NumCtx-1:0][NumPorts-1:0] req_valid_o,
    output rd_req_t [NumCtx-1:0][NumPorts-1:0] req_o,
    input  logic    [NumCtx-1:0][NumPorts-1:0] req_ready_i,

    // Lines added to the pending counts of a micro-op, and the group leaving
    output row_cnt_t [NumCtx-1:0] cnt_rows_o,
    output logic     [NumCtx-1:0] pop_o,
    output row_t     [NumCtx-1:0] pop_row_o,
    output moq_idx_t [NumCtx-1:0] cnt_moq_o,
    output uop_idx_t [NumCtx-1:0] cnt_uop_o
);

  localparam int LineOffsetW = $clog2(LineBytes);
  localparam int BlockW = ElemW - GroupIdxW;
  localparam int PtrW = $clog2(SortBufDepth);
  localparam int RamDepth = NumCtx * SortBufDepth;
  localparam int RamAddrW = $clog2(RamDepth);
  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int PortBit = $clog2(InterleaveBytes);

  typedef logic [AddrW-1:LineOffsetW] line_addr_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [RamAddrW-1:0] ram_addr_t;

  // Pick the first requester after the last one taken, in turn
  function automatic logic [NumCtx-1:0] next_after(logic [NumCtx-1:0] request,
                                                   logic [NumCtx-1:0] after);
    logic [NumCtx-1:0] from;
    from = ((request & after) != '0) ? (request & after) : request;
    return from & ~(from - 1'b1);
  endfunction

  // Sorted group as buffered, lines kept at their sorter slot
  typedef struct packed {
    epoch_t epoch;
    moq_idx_t moq;
    uop_idx_t uop;
    logic eew64;
    logic [BlockW-1:0] block;
    word_map_t words;
    group_mask_t heads;
    group_mask_t pairs;
    group_idx_t [SorterWidth-1:0] follow;
    logic [MoqEntries-1:0] blockers;
    line_addr_t [SorterWidth-1:0] line;
    group_mask_t [SorterWidth-1:0] members;
  } group_rec_t;

  // Register the sorter output
  // The range check and the member maps below take most of a cycle, so the load group is
  // registered as it arrives. A flush drops it here and again at the buffer.
  logic srt_valid_q;
  isc_out_t srt_q;
  addr_t srt_last_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srt_valid_q <= 1'b0;
    end else begin
      srt_valid_q <= srt_valid_i && !srt_i.store && !flush_i[srt_i.ctx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (srt_valid_i && !srt_i.store) begin
      srt_q      <= srt_i;
      srt_last_q <= srt_i.max_addr + (srt_i.eew64 ? addr_t'(7) : addr_t'(3));
    end
  end

  logic srt_take;
  ctx_t srt_ctx;
  assign srt_ctx  = srt_q.ctx;
  assign srt_take = srt_valid_q && !flush_i[srt_ctx];

  // Compare the group's range with the entries of every context
  // The group's context is selected after the compares, to keep its fan-out off the address
  // compare path.
  logic [NumCtx-1:0][MoqEntries-1:0] srt_meets;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int j = 0; j < MoqEntries; j++) begin
        srt_meets[c][j] = !known_i[c][j]
            || ((lo_i[c][j] <= srt_last_q) && (srt_q.min_addr < hi_i[c][j]));
      end
    end
  end

  // Convert the sorter output
  group_rec_t srt_rec;
  group_tag_t srt_tag;
  assign srt_tag = srt_q.tag;
  always_comb begin
    srt_rec.epoch = srt_q.epoch;
    srt_rec.moq   = srt_tag.moq;
    srt_rec.uop   = srt_tag.uop;
    srt_rec.eew64 = srt_q.eew64;
    srt_rec.block = srt_q.slots[0].elem[ElemW-1:GroupIdxW];

    // Keep the older stores and fences that the group's range may meet
    for (int j = 0; j < MoqEntries; j++) begin
      srt_rec.blockers[j] = block_i[srt_ctx][srt_tag.moq][j] && srt_meets[srt_ctx][j];
    end
    srt_rec.heads  = '0;
    srt_rec.pairs  = '0;
    srt_rec.follow = '0;
    for (int s = 0; s < SorterWidth; s++) begin
      srt_rec.line[s]  = srt_q.slots[s].addr[AddrW-1:LineOffsetW];
      srt_rec.heads[s] = srt_q.slots[s].line_head;
    end

    // Map slots to element positions by OR trees, as every element sits in one slot at most
    for (int e = 0; e < SorterWidth; e++) begin
      group_mask_t at;
      group_mask_t valid_at;
      for (int t = 0; t < SorterWidth; t++) begin
        at[t] = (srt_q.slots[t].elem[GroupIdxW-1:0] == group_idx_t'(e));
        valid_at[t] = at[t] && srt_q.slots[t].valid;
      end
      for (int w = 0; w < WordIdxW; w++) begin
        group_mask_t word_bit;
        for (int t = 0; t < SorterWidth; t++) begin
          word_bit[t] = srt_q.slots[t].addr[LineOffsetW-WordIdxW+w];
        end
        srt_rec.words[e][w] = |(valid_at & word_bit);
      end
      for (int s = 0; s < SorterWidth; s++) begin
        srt_rec.members[s][e] = |(srt_q.slots[s].line_members & at);
      end
    end

    // Find the next line of each line, and whether it follows in the same chunk
    // The pair is found here, before the buffer, to keep the address compare off the path from
    // the buffer's read data to its next read.
    for (int s = 0; s < SorterWidth; s++) begin
      logic found;
      found = 1'b0;
      for (int t = s + 1; t < SorterWidth; t++) begin
        if (!found && srt_rec.heads[t]) begin
          srt_rec.follow[s] = group_idx_t'(t);
          found = 1'b1;
        end
      end
      srt_rec.pairs[s] = srt_rec.heads[s] && found
          && (srt_rec.line[srt_rec.follow[s]] == srt_rec.line[s] + 1'b1)
          && (srt_rec.line[s][LineOffsetW+1:LineOffsetW] != 2'b11);
    end
  end


  // Per-context queues in one buffer
  ptr_t [NumCtx-1:0] wr_ptr_q;
  ptr_t [NumCtx-1:0] rd_ptr_q;
  logic [NumCtx-1:0][PtrW:0] stored_q;
  logic [NumCtx-1:0][SortCntW-1:0] held_q;
  group_rec_t [NumCtx-1:0] head_q;
  group_mask_t [NumCtx-1:0] left_q;
  logic [NumCtx-1:0] head_valid_q;
  logic [NumCtx-1:0] fetch_hot_q;
  logic [CtxIdxW-1:0] fetch_last_q;

  group_rec_t ram_rd_data;
  logic ram_rd_en;
  ram_addr_t ram_rd_addr;

  // Take the group just read as the head, or the one waiting
  group_rec_t [NumCtx-1:0] cur;
  group_mask_t [NumCtx-1:0] cur_left;
  logic [NumCtx-1:0] cur_valid;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      if (fetch_hot_q[c]) begin
        cur[c] = ram_rd_data;
        cur_left[c] = ram_rd_data.heads;
        cur_valid[c] = 1'b1;
      end else begin
        cur[c] = head_q[c];
        cur_left[c] = left_q[c];
        cur_valid[c] = head_valid_q[c];
      end
    end
  end

  // Hold a group while an older store or fence that its range may meet is unfinished
  // The blocker set is narrowed by the entry's own live set, which loses entries as they free.
  logic [NumCtx-1:0] clear;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      clear[c] = ((cur[c].blockers & block_i[c][cur[c].moq] & unfinished_i[c]) == '0);
    end
  end

  // Send the lowest waiting line of each port
  group_mask_t [NumCtx-1:0] sent_lines;
  logic [NumCtx-1:0] pop;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      sent_lines[c] = '0;
      cnt_rows_o[c] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        group_mask_t waiting;
        group_mask_t members;
        group_idx_t sel;
        group_idx_t lo;
        group_idx_t hi;
        group_idx_t next;
        group_mask_t next_members;
        group_idx_t next_lo;
        group_idx_t next_hi;
        logic pair;
        logic any;
        waiting = '0;
        for (int s = 0; s < SorterWidth; s++) begin
          waiting[s] = cur_left[c][s] && ((NumPorts == 1) || (int'(cur[c].line[s][PortBit]) == p));
        end
        any = cur_valid[c] && (waiting != '0) && !flush_i[c] && clear[c];
        sel = first_member(waiting);
        members = cur[c].members[sel];
        lo = first_member(members);
        hi = last_member(members);
        // Pair the next line when it follows in the same chunk, as a two-beat burst
        // Lines of one port leave in address order, so the next line is still waiting.
        next = cur[c].follow[sel];
        pair = cur[c].pairs[sel];
        next_members = cur[c].members[next];
        next_lo = first_member(next_members);
        next_hi = last_member(next_members);

        req_valid_o[c][p] = any;
        req_o[c][p] = '0;
        req_o[c][p].epoch = cur[c].epoch;
        req_o[c][p].moq = cur[c].moq;
        req_o[c][p].uop = cur[c].uop;
        req_o[c][p].addr = {cur[c].line[sel], LineOffsetW'(0)};
        req_o[c][p].beats_m1 = pair ? 2'd1 : 2'd0;
        req_o[c][p].early = !disp_i[c][cur[c].moq][cur[c].uop];
        req_o[c][p].mapped = 1'b1;
        req_o[c][p].elem = vl_t'({cur[c].block, lo});
        req_o[c][p].count_m1 = hi - lo;
        req_o[c][p].members = members;
        req_o[c][p].second_elem = vl_t'({cur[c].block, next_lo});
        req_o[c][p].second_count_m1 = next_hi - next_lo;
        req_o[c][p].second_members = pair ? next_members : '0;
        req_o[c][p].words = cur[c].words;
        req_o[c][p].rows[0] = elem_row(req_o[c][p].elem, cur[c].eew64);
        req_o[c][p].rows[1] = elem_row(req_o[c][p].second_elem, cur[c].eew64);
        if (any && req_ready_i[c][p]) begin
          sent_lines[c][sel] = 1'b1;
          cnt_rows_o[c][req_o[c][p].rows[0]] += 3'd1;
          if (pair) begin
            sent_lines[c][next] = 1'b1;
            cnt_rows_o[c][req_o[c][p].rows[1]] += 3'd1;
          end
        end
      end
      pop[c] = cur_valid[c] && !flush_i[c] && ((cur_left[c] & ~sent_lines[c]) == '0);
      pop_o[c] = pop[c];
      pop_row_o[c] = group_row(vl_t'({cur[c].block, GroupIdxW'(0)}), cur[c].eew64);
      cnt_moq_o[c] = cur[c].moq;
      cnt_uop_o[c] = cur[c].uop;
    end
  end

  // Read the next group of one context
  // The buffer is read for a context chosen from registered state, and the read is taken only
  // if the context's head leaves in this cycle or is empty. A group whose lines all go out at
  // once then frees its place without a gap, and the late decision to leave ends at the
  // pointers instead of the buffer's read address. A flush likewise only stops the take.
  // Empty heads are read first.
  logic [NumCtx-1:0] fetch_any;
  logic [NumCtx-1:0] fetch_empty;
  logic [NumCtx-1:0] fetch_pick;
  logic fetch_try;
  logic fetch;
  logic [CtxIdxW-1:0] fetch_ctx;
  always_comb begin
    logic [NumCtx-1:0] after;
    for (int c = 0; c < NumCtx; c++) begin
      fetch_any[c]   = (stored_q[c] != '0);
      fetch_empty[c] = fetch_any[c] && !cur_valid[c];
      after[c]       = (CtxIdxW'(c) > fetch_last_q);
    end
    fetch_try = (fetch_any != '0);
    fetch_pick = (fetch_empty != '0) ? next_after(fetch_empty, after) :
        next_after(fetch_any, after);
    fetch_ctx = '0;
    ram_rd_addr = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (fetch_pick[c]) begin
        fetch_ctx   = CtxIdxW'(c);
        ram_rd_addr = ram_addr_t'({CtxIdxW'(c), rd_ptr_q[c]});
      end
    end
    fetch = fetch_try && ((fetch_pick & ~flush_i & (~cur_valid | pop)) != '0);
  end

  assign ram_rd_en = fetch_try;

  sph_ram_1r1w #(
      .Depth      (RamDepth),
      .Width      ($bits(group_rec_t)),
      .CompareLate(1'b1)
  ) u_group_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (srt_take),
      .wr_addr_i(ram_addr_t'({srt_ctx, wr_ptr_q[srt_ctx]})),
      .wr_data_i(srt_rec)
  );

  // Queue pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      held_q <= '0;
      fetch_hot_q <= '0;
      fetch_last_q <= CtxIdxW'(NumCtx - 1);
    end else begin
      fetch_hot_q <= fetch ? fetch_pick : '0;
      if (fetch_try) fetch_last_q <= fetch_ctx;
      for (int c = 0; c < NumCtx; c++) begin
        logic push;
        logic take;
        push = srt_take && (srt_ctx == ctx_t'(c));
        take = fetch && (fetch_ctx == CtxIdxW'(c));
        if (flush_i[c]) begin
          wr_ptr_q[c] <= '0;
          rd_ptr_q[c] <= '0;
          stored_q[c] <= '0;
          held_q[c]   <= '0;
        end else begin
          if (push) wr_ptr_q[c] <= wr_ptr_q[c] + 1'b1;
          if (take) rd_ptr_q[c] <= rd_ptr_q[c] + 1'b1;
          stored_q[c] <= stored_q[c] + (PtrW + 1)'(push) - (PtrW + 1)'(take);
          held_q[c]   <= held_q[c] + SortCntW'(sent_i[c]) - SortCntW'(pop[c]);
        end
      end
    end
  end

  // Head of each context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      left_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (flush_i[c]) begin
          head_valid_q[c] <= 1'b0;
        end else begin
          head_valid_q[c] <= cur_valid[c] && !pop[c];
          left_q[c] <= cur_left[c] & ~sent_lines[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (fetch_hot_q[c]) head_q[c] <= ram_rd_data;
    end
  end

  assign held_o = held_q;

  // Sorter fields not used by loads
  logic unused_fields;
  assign unused_fields = ^{srt_q};

endmodule
