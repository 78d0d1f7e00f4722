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
    input rob_idx_t  [MoqEntries-1:0][UopsPerInsn-1:0] ent_rob_i,

    // Mask bits of the micro-op of the next group
    output rob_idx_t                      mask_rob_o,
    input  logic                          mask_ready_i,
    input  logic     [MaxElemsPerReg-1:0] mask_bits_i,

    // Progress
    output moq_ptr_t ag_ptr_o,
    output logic     ag_busy_o,
    output uop_idx_t ag_uop_o,
    output logic     ag_fault_o,
    output vl_t      ag_fault_elem_o,
    output logic     ag_fault_mis_o,
    output logic     ag_cnt_valid_o,
    output uop_idx_t ag_cnt_uop_o,
    output row_cnt_t ag_cnt_rows_o,

    // Strided groups to the sorter
    output logic                   grp_valid_o,
    output isc_in_t                grp_o,
    input  logic                   grp_ready_i,
    input  logic    [SortCntW-1:0] held_i,

    // Indexed entries
    output logic     idx_start_o,
    input  uop_idx_t idx_uop_i,
    input  logic     idx_done_i,

    // Burst requests
    output logic    [NumPorts-1:0] req_valid_o,
    output rd_req_t                req_o,
    input  logic    [NumPorts-1:0] req_ready_i
);

  localparam int RegLog = $clog2(RegBytes);
  localparam int GroupLog = $clog2(SorterWidth);
  localparam int CountW = $clog2(SorterWidth + 1);
  localparam int PipeCntW = 2;

  typedef enum logic [2:0] {
    AgIdle,
    AgSetup,
    AgBurst,
    AgScale,
    AgStride,
    AgIndex
  } ag_state_e;

  // Strided group after the address adds
  typedef struct packed {
    uop_idx_t uop;
    vl_t elem0;
    logic [SorterWidth-1:0] mask;
    addr_t [SorterWidth-1:0] addr;
  } stride_grp_t;

  ag_state_e state_q;
  moq_ptr_t ptr_q;
  uop_idx_t uop_q;
  addr_t cur_q;
  logic [15:6] last_q;
  addr_t acc_q;
  addr_t bound_q;
  addr_t win_base_q;
  logic empty_q;
  vl_t elem_q;
  logic [$clog2(VlW + 1)-1:0] bit_q;
  addr_t [SorterWidth-1:0] mult_q;
  logic [CountW-1:0] mult_cnt_q;
  logic cut_q;

  // Strided pipeline
  logic s1_valid_q;
  stride_grp_t s1_q;
  logic s2_valid_q;
  logic s2_any_q;
  uop_idx_t s2_uop_q;
  isc_elem_t [SorterWidth-1:0] s2_elems_q;

  moq_idx_t idx;
  mem_desc_t desc;
  logic is_load;
  logic is_indexed;
  logic is_walked;
  int shift;
  int elem_log;
  logic emit;
  logic [PortW-1:0] port;
  vl_t body_hi;

  assign idx = ptr_q[MoqW-1:0];
  assign desc = ent_desc_i[idx];
  assign is_load = !desc.store && (desc.mode != MemFence);
  assign is_indexed = (desc.mode == MemIdxOrd) || (desc.mode == MemIdxUnord);

  // Walk strided stores for their window check alone, before they commit
  assign is_walked = is_load || (desc.store && (desc.mode == MemStrided));
  assign shift = (desc.mode == MemMask) ? 0 : (desc.eew64 ? 3 : 2);
  assign elem_log = RegLog - shift;
  assign body_hi = (ent_wf_i[idx] < desc.vl) ? ent_wf_i[idx] : desc.vl;

  // Hand an indexed entry to the index reader
  assign idx_start_o = (state_q == AgIdle) && (ptr_q != tail_i) && ent_ready_i[idx] && is_load
      && is_indexed && !flush_i;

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

  // Scale the first group by the stride one bit per cycle
  // Groups are aligned to the sorter width, so the first one starts below vstart.
  vl_t  start_elem;
  logic scale_bit;
  assign start_elem = desc.vstart & ~vl_t'(SorterWidth - 1);
  assign scale_bit  = |(start_elem & (vl_t'(1) << (bit_q - 1'b1)));

  // Form the addresses of the next strided group
  logic s1_room;
  logic s_advance;
  logic s_issue;
  logic s_more;
  logic [PipeCntW-1:0] s_in_pipe;
  stride_grp_t s1_d;
  uop_idx_t s_uop;
  logic s_mask_ok;
  assign s_uop = uop_idx_t'(elem_q >> elem_log);
  assign mask_rob_o = ent_rob_i[idx][s_uop];
  assign s_mask_ok = !desc.masked || (ent_disp_i[idx][s_uop] && mask_ready_i);

  always_comb begin
    s1_d.uop = s_uop;
    s1_d.elem0 = elem_q;
    // An early load may not have its ROB entry yet, so only a masked load reads the bits
    s1_d.mask = desc.masked ? SorterWidth'(mask_bits_i >> (elem_q & vl_t'((1 << elem_log) - 1)))
                            : '1;
    for (int k = 0; k < SorterWidth; k++) s1_d.addr[k] = cur_q + mult_q[k];
  end

  assign s_in_pipe = PipeCntW'(s1_valid_q) + PipeCntW'(s2_valid_q && s2_any_q);
  assign s1_room = desc.store || (((SortCntW + 1)'(held_i) + (SortCntW + 1)'(s_in_pipe))
      < (SortCntW + 1)'(SortBufDepth));
  assign s_more = (elem_q < desc.vl) && !cut_q;
  assign s_advance = !s2_valid_q || !s2_any_q || grp_ready_i;
  assign s_issue = (state_q == AgStride) && s_more && s1_room && s_advance && s_mask_ok && !flush_i;

  // Check the window and alignment of every element
  isc_elem_t [SorterWidth-1:0] s2_elems_d;
  logic s2_any_d;
  logic s2_fault;
  vl_t s2_fault_elem;
  logic s2_fault_mis;
  always_comb begin
    logic cut;
    cut = cut_q;
    s2_any_d = 1'b0;
    s2_fault = 1'b0;
    s2_fault_elem = '0;
    s2_fault_mis = 1'b0;
    for (int k = 0; k < SorterWidth; k++) begin
      vl_t  elem;
      logic body;
      logic mis;
      logic out;
      elem = s1_q.elem0 + vl_t'(k);
      body = (elem >= desc.vstart) && (elem < desc.vl) && s1_q.mask[k];
      mis  = desc.eew64 ? (s1_q.addr[k][2:0] != '0) : (s1_q.addr[k][1:0] != '0);
      out  = empty_q || (s1_q.addr[k] < win_base_q) || (s1_q.addr[k] > bound_q);
      if (body && !cut && (mis || out)) begin
        cut = 1'b1;
        s2_fault = 1'b1;
        s2_fault_elem = elem;
        s2_fault_mis = mis;
      end
      s2_elems_d[k].valid = body && !cut;
      s2_elems_d[k].addr  = s1_q.addr[k];
      s2_elems_d[k].elem  = elem_t'(elem);
      s2_any_d |= s2_elems_d[k].valid;
    end
  end

  // Offer the checked group to the sorter
  always_comb begin
    group_tag_t tag;
    tag = '{uop: s2_uop_q, moq: idx};
    grp_o = '0;
    grp_o.ctx = '0;
    grp_o.epoch = desc.epoch;
    grp_o.store = 1'b0;
    grp_o.tag = tag;
    grp_o.eew64 = desc.eew64;
    grp_o.elems = s2_elems_q;
  end

  assign grp_valid_o = s2_valid_q && s2_any_q && !flush_i;

  // Form the burst request
  always_comb begin
    logic [GroupByteW+1:0] diff;
    diff = (GroupByteW + 2)'(cur_q[GroupByteW-1:0]) - (GroupByteW + 2)'(desc.base[GroupByteW-1:0])
        - ((GroupByteW + 2)'(uop_q) << RegLog);
    req_o = '0;
    req_o.epoch = desc.epoch;
    req_o.moq = idx;
    req_o.uop = uop_q;
    req_o.addr = cur_q;
    req_o.beats_m1 = burst_beats_m1;
    req_o.ofs = ofs_t'($signed(diff) >>> 2);
    req_o.early = !ent_disp_i[idx][uop_q];
    for (int i = 0; i < 4; i++) req_o.rows[i] = ofs_row(req_o.ofs + ofs_t'(i * LineWords));
    port = (NumPorts > 1) ? PortW'(cur_q[8]) : '0;
  end

  always_comb begin
    req_valid_o = '0;
    if (state_q == AgBurst) req_valid_o[port] = 1'b1;
  end

  assign emit = |(req_valid_o & req_ready_i);

  assign ag_ptr_o = ptr_q;
  assign ag_busy_o = (state_q != AgIdle);

  // Report the oldest micro-op still being generated
  always_comb begin
    unique case (state_q)
      AgStride: begin
        if (s2_valid_q && s2_any_q) ag_uop_o = s2_uop_q;
        else if (s1_valid_q) ag_uop_o = s1_q.uop;
        else ag_uop_o = s_more ? uop_idx_t'(elem_q >> elem_log) : uop_idx_t'(UopsPerInsn - 1);
      end
      AgIndex: ag_uop_o = idx_uop_i;
      default: ag_uop_o = uop_q;
    endcase
  end

  assign ag_fault_o = s2_fault && s1_valid_q && s_advance;
  assign ag_fault_elem_o = s2_fault_elem;
  assign ag_fault_mis_o = s2_fault_mis;

  // Count one pending line per burst beat and per sorter group, by row
  // A sorted group stays counted under the row of its first element until its last line is
  // sent, so no row at or above it is posted while its lines are still unknown.
  assign ag_cnt_valid_o = emit || (grp_valid_o && grp_ready_i);
  assign ag_cnt_uop_o = (state_q == AgStride) ? s2_uop_q : uop_q;

  always_comb begin
    ag_cnt_rows_o = '0;
    if (state_q == AgStride) begin
      ag_cnt_rows_o[group_row(vl_t'(s2_elems_q[0].elem), desc.eew64)] = 3'd1;
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (2'(i) <= burst_beats_m1) ag_cnt_rows_o[req_o.rows[i]] += 3'd1;
      end
    end
  end

  // Strided pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q <= '0;
      s2_valid_q <= 1'b0;
      s2_any_q <= 1'b0;
      s2_uop_q <= '0;
      s2_elems_q <= '0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (s_advance) begin
      s1_valid_q <= s_issue;
      if (s_issue) s1_q <= s1_d;
      s2_valid_q <= s1_valid_q && !desc.store;
      if (s1_valid_q) begin
        s2_any_q   <= s2_any_d;
        s2_uop_q   <= s1_q.uop;
        s2_elems_q <= s2_elems_d;
      end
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
      win_base_q <= '0;
      empty_q <= 1'b0;
      elem_q <= '0;
      bit_q <= '0;
      mult_q <= '0;
      mult_cnt_q <= '0;
      cut_q <= 1'b0;
    end else if (flush_i && ((ptr_q - head_i) >= (commit_i - head_i))) begin
      state_q <= AgIdle;
      ptr_q   <= flush_tail_i;
    end else begin
      unique case (state_q)
        AgIdle: begin
          if (ptr_q != tail_i && ent_ready_i[idx]) begin
            if (!is_walked) begin
              ptr_q <= ptr_q + 1'b1;
            end else if (!ent_blocked_i[idx] || !(desc.mode inside {MemUnit, MemMask})) begin
              logic [AddrW:0] last;
              last = {1'b0, cfg_i.win_bound} - (desc.eew64 ? (AddrW + 1)'(8) : (AddrW + 1)'(4));
              uop_q <= '0;
              if (desc.mode inside {MemUnit, MemMask}) begin
                if (held_i == '0) state_q <= AgSetup;
              end else if (is_indexed) begin
                state_q <= AgIndex;
              end else begin
                bound_q <= last[AddrW-1:0];
                win_base_q <= cfg_i.win_base;
                empty_q <= last[AddrW];
                elem_q <= start_elem;
                acc_q <= '0;
                bit_q <= VlW[$clog2(VlW+1)-1:0];
                mult_q <= '0;
                mult_cnt_q <= CountW'(1);
                cut_q <= 1'b0;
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
          if (emit) begin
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

        // Build the stride multiples and the first group's offset, one add each per cycle
        AgScale: begin
          if (bit_q != '0) begin
            acc_q <= (acc_q << 1) + (scale_bit ? desc.stride[AddrW-1:0] : '0);
            bit_q <= bit_q - 1'b1;
          end
          if (int'(mult_cnt_q) < SorterWidth) begin
            mult_q[mult_cnt_q[GroupLog-1:0]] <= mult_q[mult_cnt_q[GroupLog-1:0]-1'b1]
                + desc.stride[AddrW-1:0];
            mult_cnt_q <= mult_cnt_q + 1'b1;
          end
          if (bit_q == '0 && int'(mult_cnt_q) >= SorterWidth) begin
            cur_q   <= desc.base + acc_q;
            state_q <= AgStride;
          end
        end

        // Send one aligned group of elements per cycle
        AgStride: begin
          if (s_issue) begin
            elem_q <= elem_q + vl_t'(SorterWidth);
            cur_q  <= cur_q + (desc.stride[AddrW-1:0] << GroupLog);
          end
          if (ag_fault_o) cut_q <= 1'b1;
          if (!s_more && !s1_valid_q && !(s2_valid_q && s2_any_q)) begin
            ptr_q   <= ptr_q + 1'b1;
            state_q <= AgIdle;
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
  assign unused_fields = ^{cfg_i, desc};

endmodule
