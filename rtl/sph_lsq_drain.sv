// Store drain of one context

module sph_lsq_drain
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_t   ctx_i,
    input epoch_t epoch_i,
    input logic   flush_i,

    // Committed micro-ops
    input  logic     slot_valid_i,
    input  st_slot_t slot_i,
    output logic     slot_take_o,
    output moq_idx_t look_moq_o,
    input  st_desc_t desc_i,

    // Store data reads
    output logic                     rd_req_o,
    output sdb_idx_t                 rd_slot_o,
    output row_t                     rd_row_o,
    input  logic                     rd_gnt_i,
    input  lg_row_data_t [NumLg-1:0] rd_data_i,

    // Progress
    output logic     free_o,
    output sdb_idx_t free_slot_o,
    output moq_idx_t free_moq_o,

    // Sorter
    output logic     grp_valid_o,
    output isc_in_t  grp_o,
    input  logic     grp_ready_i,
    input  logic     srt_valid_i,
    input  isc_out_t srt_i,

    // Write bursts, one buffer per port
    output logic      [NumPorts-1:0] offer_valid_o,
    output st_offer_t [NumPorts-1:0] offer_o,
    output st_lines_t [NumPorts-1:0] lines_o,
    input  logic      [NumPorts-1:0] grant_i,
    input  logic      [NumPorts-1:0] taken_i,

    // Bursts placed in a port buffer
    output logic     post_o,
    output moq_idx_t post_moq_o
);

  localparam int RegLog = $clog2(RegBytes);
  localparam int RowLog = $clog2(RowBytes);
  localparam int RegByteW = RegLog + 1;
  localparam int GroupW = $clog2(SorterWidth);
  localparam int LineOffsetW = $clog2(LineBytes);
  localparam int MaskIdxW = $clog2(MaxElemsPerReg);

  typedef logic [RegByteW-1:0] reg_byte_t;
  typedef logic signed [RegLog+1:0] line_ofs_t;
  typedef logic [$clog2(IdxRowsMax)-1:0] span_row_t;

  typedef enum logic [4:0] {
    DrIdle,
    DrSetup,
    DrUnitRead,
    DrUnitLast,
    DrStrInit,
    DrStrStep,
    DrGrpRead,
    DrGrpLast,
    DrGrpAddr,
    DrGrpCheck,
    DrGrpSend,
    DrGrpWait,
    DrLine,
    DrFinish
  } dr_state_e;

  dr_state_e state_q;
  st_slot_t slot_q;
  st_desc_t desc_q;
  reg_byte_t reg_lo_q;
  reg_byte_t reg_hi_q;

  // Unit-stride line cutter
  addr_t cur_q;
  logic [15:6] last_q;
  row_t row_q;
  logic started_q;

  // Row capture, one cycle after the read grant
  logic cap_valid_q;
  logic [1:0] cap_kind_q;
  logic cap_first_q;
  logic cap_last_q;
  span_row_t cap_row_q;
  line_ofs_t cap_ofs_q;

  // Burst under construction, kept until its port buffer is free
  st_lines_t lines_q;
  logic asm_pend_q;
  addr_t asm_addr_q;
  logic [1:0] asm_beats_m1_q;

  // Port buffers
  logic [NumPorts-1:0] port_busy_q;
  logic [NumPorts-1:0] port_granted_q;
  st_lines_t [NumPorts-1:0] port_lines_q;
  addr_t [NumPorts-1:0] port_addr_q;
  logic [NumPorts-1:0][1:0] port_beats_m1_q;
  moq_idx_t [NumPorts-1:0] port_moq_q;

  // Strided element addresses
  logic str_valid_q;
  moq_idx_t str_moq_q;
  vl_t str_elem_q;
  addr_t [SorterWidth-1:0] str_addr_q;
  logic [GroupW-1:0] init_cnt_q;

  // Group of 16 elements
  vl_t gi_q;
  logic phase_q;
  span_row_t grp_row_q;
  logic [SorterWidth-1:0][WordW-1:0] data_q;
  logic [SorterWidth-1:0][WordW-1:0] index_q;
  addr_t [SorterWidth-1:0] addr_q;
  logic [SorterWidth-1:0] pre_valid_q;
  isc_elem_t [SorterWidth-1:0] elems_q;
  epoch_t sent_epoch_q;

  // Sorted group
  addr_t [SorterWidth-1:0] s_addr_q;
  logic [SorterWidth-1:0][WordW-1:0] s_data_q;
  logic [SorterWidth-1:0][SorterWidth-1:0] s_members_q;
  logic [SorterWidth-1:0] heads_q;

  localparam logic [1:0] CapUnit = 2'd0;
  localparam logic [1:0] CapData = 2'd1;
  localparam logic [1:0] CapIndex = 2'd2;

  logic [RowW-1:0] row_data;
  assign row_data = rd_data_i;

  // Row as 32-bit words, for elements and indices, which are word aligned
  logic [RowW/32-1:0][31:0] row_words;
  assign row_words = rd_data_i;

  // Element geometry
  logic [1:0] size_log;
  logic [1:0] idx_log;
  int epr_log;
  logic indexed;
  logic strided;
  vl_t uop_elem;
  assign size_log = desc_q.size_log;
  assign idx_log  = desc_q.idx64 ? 2'd3 : 2'd2;
  assign epr_log  = RegLog - int'(size_log);
  assign indexed  = (desc_q.mode == MemIdxOrd) || (desc_q.mode == MemIdxUnord);
  assign strided  = (desc_q.mode == MemStrided);
  assign uop_elem = vl_t'(slot_q.uop) << epr_log;

  // Bound the bytes of the micro-op inside its register
  // In the states that can take a micro-op this works on the incoming one, so that a
  // unit-stride store starts its reads in the cycle after it is taken.
  logic slot_look;
  logic slot_open;
  uop_idx_t su_uop;
  mem_mode_e su_mode;
  logic [1:0] su_size_log;
  addr_t su_base;
  vl_t su_elem_lo;
  vl_t su_elem_hi;
  logic [1:0] su_lo_byte;
  reg_byte_t setup_lo;
  reg_byte_t setup_hi;
  logic setup_empty;
  logic setup_init;
  logic setup_unit;
  vl_t setup_gi;
  addr_t setup_cur;
  logic [15:6] setup_last;

  assign slot_look = (state_q == DrIdle) || (state_q == DrFinish) || (state_q == DrUnitLast);
  assign su_uop = slot_look ? slot_i.uop : slot_q.uop;
  assign su_mode = slot_look ? desc_i.mode : desc_q.mode;
  assign su_size_log = slot_look ? desc_i.size_log : desc_q.size_log;
  assign su_base = slot_look ? desc_i.base : desc_q.base;
  assign su_elem_lo = slot_look ? desc_i.elem_lo : desc_q.elem_lo;
  assign su_elem_hi = slot_look ? desc_i.elem_hi : desc_q.elem_hi;
  assign su_lo_byte = slot_look ? desc_i.lo_byte : desc_q.lo_byte;

  always_comb begin
    logic [GroupByteW-1:0] reg_base;
    logic [GroupByteW-1:0] reg_end;
    logic [GroupByteW-1:0] body_lo;
    logic [GroupByteW-1:0] body_hi;
    logic [GroupByteW-1:0] lo;
    logic [GroupByteW-1:0] hi;
    addr_t reg_addr;
    reg_base = GroupByteW'(su_uop) << RegLog;
    reg_end = (GroupByteW'(su_uop) + 1'b1) << RegLog;
    body_lo = (GroupByteW'(su_elem_lo) << su_size_log) + GroupByteW'(su_lo_byte);
    body_hi = GroupByteW'(su_elem_hi) << su_size_log;
    lo = (body_lo > reg_base) ? body_lo : reg_base;
    hi = (body_hi < reg_end) ? body_hi : reg_end;
    setup_empty = (lo >= hi);
    setup_lo = reg_byte_t'(lo - reg_base);
    setup_hi = setup_empty ? '0 : reg_byte_t'(hi - reg_base);
    setup_gi = (vl_t'(setup_lo) >> su_size_log) & ~vl_t'(SorterWidth - 1);
    setup_unit = (su_mode inside {MemUnit, MemWhole, MemMask}) && !setup_empty;
    reg_addr = su_base + (addr_t'(su_uop) << RegLog);
    setup_cur = (reg_addr + addr_t'(setup_lo)) & ~(addr_t'(LineBytes) - 1'b1);
    setup_last = 10'((reg_addr + addr_t'(setup_hi) - 1'b1) >> LineOffsetW);
    setup_init = !str_valid_q || (str_moq_q != slot_q.moq)
        || (slot_q.uop == uop_idx_t'(desc_q.elem_lo >> epr_log)) || (str_elem_q > uop_elem + setup_gi);
  end

  // Cut the next burst inside one chunk
  logic [1:0] burst_beats_m1;
  logic burst_last;
  always_comb begin
    logic [9:0] lines_left;
    logic [1:0] room;
    lines_left = last_q - cur_q[15:6];
    room = 2'd3 - cur_q[7:6];
    burst_beats_m1 = (lines_left < 10'(room)) ? lines_left[1:0] : room;
    burst_last = (lines_left == 10'(burst_beats_m1));
  end

  // Rows of the burst being read
  line_ofs_t line_ofs;
  row_t row_first;
  row_t row_last;
  row_t row_cur;
  always_comb begin
    line_ofs_t lo;
    line_ofs_t hi;
    // Work modulo four registers, which covers every line that touches the register
    line_ofs = line_ofs_t'(cur_q[RegLog+1:0] - desc_q.base[RegLog+1:0]
        - ((RegLog + 2)'(slot_q.uop) << RegLog));
    lo = (line_ofs < 0) ? '0 : line_ofs;
    hi = line_ofs + (line_ofs_t'(burst_beats_m1) << LineOffsetW) + line_ofs_t'(LineBytes - 1);
    if (hi > line_ofs_t'(RegBytes - 1)) hi = line_ofs_t'(RegBytes - 1);
    row_first = row_t'(lo >>> RowLog);
    row_last  = row_t'(hi >>> RowLog);
    row_cur   = started_q ? row_q : row_first;
  end

  // Rows of the group's data and indices
  row_t data_first;
  row_t data_last;
  span_row_t index_first;
  span_row_t index_last;
  span_row_t grp_row_cur;
  always_comb begin
    logic [RegByteW:0] data_lo;
    logic [RegByteW:0] index_lo;
    data_lo = (RegByteW + 1)'(gi_q) << size_log;
    index_lo = (RegByteW + 1)'(gi_q) << idx_log;
    data_first = row_t'(data_lo >> RowLog);
    data_last = row_t'((data_lo + ((RegByteW + 1)'(SorterWidth) << size_log) - 1'b1) >> RowLog);
    index_first = span_row_t'(index_lo >> RowLog);
    index_last = span_row_t'((index_lo + ((RegByteW + 1)'(SorterWidth) << idx_log) - 1'b1) >> RowLog);
    if (started_q) grp_row_cur = grp_row_q;
    else grp_row_cur = phase_q ? index_first : span_row_t'(data_first);
  end

  // Place a returned row into every line of the burst that it covers
  st_lines_t merge_lines;
  always_comb begin
    merge_lines = lines_q;
    if (cap_first_q) begin
      for (int k = 0; k < BurstLines; k++) merge_lines[k].strb = '0;
    end
    for (int k = 0; k < BurstLines; k++) begin
      for (int b = 0; b < LineBytes; b++) begin
        line_ofs_t rb;
        logic [RegLog-1:0] local_byte;
        rb = cap_ofs_q + line_ofs_t'(k * LineBytes + b);
        local_byte = rb[RegLog-1:0];
        if ((k <= int'(asm_beats_m1_q)) && (rb >= 0) && (rb < line_ofs_t'(RegBytes))
            && (row_t'(local_byte >> RowLog) == row_t'(cap_row_q))) begin
          merge_lines[k].data[8*b+:8] = row_data[8*local_byte[RowLog-1:0]+:8];
          if ((reg_byte_t'(local_byte) >= reg_lo_q) && (reg_byte_t'(local_byte) < reg_hi_q)
              && (!slot_q.masked || slot_q.mask[MaskIdxW'(local_byte >> size_log)])) begin
            merge_lines[k].strb[b] = 1'b1;
          end
        end
      end
    end
  end

  // Drop a burst without any strobe
  logic cap_empty;
  always_comb begin
    cap_empty = 1'b1;
    for (int k = 0; k < BurstLines; k++) begin
      if ((k <= int'(asm_beats_m1_q)) && (merge_lines[k].strb != '0)) cap_empty = 1'b0;
    end
  end

  // Pick out the group's elements and indices from a returned row
  logic [SorterWidth-1:0][WordW-1:0] cap_data;
  logic [SorterWidth-1:0][WordW-1:0] cap_index;
  always_comb begin
    cap_data  = data_q;
    cap_index = index_q;
    for (int j = 0; j < SorterWidth; j++) begin
      logic [RegByteW:0] data_byte;
      logic [RegByteW:0] index_byte;
      logic [RowLog-3:0] data_word;
      logic [RowLog-3:0] index_word;
      data_byte  = ((RegByteW + 1)'(gi_q) + (RegByteW + 1)'(j)) << size_log;
      index_byte = ((RegByteW + 1)'(gi_q) + (RegByteW + 1)'(j)) << idx_log;
      data_word  = data_byte[RowLog-1:2];
      index_word = index_byte[RowLog-1:2];
      if ((cap_kind_q == CapData) && (span_row_t'(data_byte >> RowLog) == cap_row_q)) begin
        cap_data[j][31:0] = row_words[data_word];
        if (size_log == 2'd3) cap_data[j][63:32] = row_words[{data_word[RowLog-3:1], 1'b1}];
      end
      if ((cap_kind_q == CapIndex) && (span_row_t'(index_byte >> RowLog) == cap_row_q)) begin
        cap_index[j][31:0]  = row_words[index_word];
        cap_index[j][63:32] = desc_q.idx64 ? row_words[{index_word[RowLog-3:1], 1'b1}] : 32'b0;
      end
    end
  end

  // Element addresses and the elements the store writes
  addr_t [SorterWidth-1:0] elem_addr;
  logic  [SorterWidth-1:0] elem_live;
  always_comb begin
    for (int j = 0; j < SorterWidth; j++) begin
      vl_t local_elem;
      local_elem = gi_q + vl_t'(j);
      elem_addr[j] = indexed ? desc_q.base + addr_t'(index_q[j]) : str_addr_q[j];
      elem_live[j] = (local_elem >= (vl_t'(reg_lo_q) >> size_log))
          && (local_elem < (vl_t'(reg_hi_q) >> size_log))
          && (!slot_q.masked || slot_q.mask[local_elem[MaskIdxW-1:0]]);
    end
  end

  // Keep aligned elements
  // Every live element passed the window check before commit, so the window is not read
  // here. A bound lowered between the check and the drain must not drop elements.
  logic [SorterWidth-1:0] elem_ok;
  always_comb begin
    for (int j = 0; j < SorterWidth; j++) begin
      logic aligned;
      aligned = (size_log == 2'd3) ? (addr_q[j][2:0] == '0) : (addr_q[j][1:0] == '0);
      elem_ok[j] = pre_valid_q[j] && aligned;
    end
  end

  // Pick the lowest line head left and gather its members into one beat
  logic [GroupW-1:0] head;
  logic head_any;
  st_line_t head_line;
  always_comb begin
    head = '0;
    head_any = |heads_q;
    for (int i = SorterWidth - 1; i >= 0; i--) begin
      if (heads_q[i]) head = GroupW'(i);
    end
    head_line = '0;
    for (int m = 0; m < SorterWidth; m++) begin
      logic [2:0] dword;
      dword = s_addr_q[m][5:3];
      if (s_members_q[head][m]) begin
        if (size_log == 2'd3) begin
          head_line.data[64*dword+:64] = s_data_q[m];
          head_line.strb[8*dword+:8]   = 8'hff;
        end else if (s_addr_q[m][2]) begin
          head_line.data[64*dword+32+:32] = s_data_q[m][31:0];
          head_line.strb[8*dword+4+:4] = 4'hf;
        end else begin
          head_line.data[64*dword+:32] = s_data_q[m][31:0];
          head_line.strb[8*dword+:4]   = 4'hf;
        end
      end
    end
  end

  // Hand finished bursts to their port buffers
  // A burst's last row merges in the cycle after its read. The burst goes straight to its
  // port buffer then, or waits in the assembly buffer, which holds the next burst's reads.
  logic [PortW-1:0] asm_port;
  logic [PortW-1:0] line_port;
  logic [NumPorts-1:0] port_free;
  logic cap_done;
  logic post_cap;
  logic post_pend;
  logic post_line;
  logic asm_stall;
  logic asm_blocked;

  assign asm_port = (NumPorts > 1) ? PortW'(asm_addr_q[8]) : '0;
  assign line_port = (NumPorts > 1) ? PortW'(s_addr_q[head][8]) : '0;
  assign port_free = ~port_busy_q;
  assign cap_done = cap_valid_q && (cap_kind_q == CapUnit) && cap_last_q;
  assign post_cap = cap_done && !cap_empty && port_free[asm_port];
  assign post_pend = asm_pend_q && port_free[asm_port];
  assign post_line = (state_q == DrLine) && head_any && port_free[line_port];
  assign asm_stall = cap_done && !cap_empty && !port_free[asm_port];
  assign asm_blocked = (asm_pend_q && !post_pend) || asm_stall;

  // Read requests
  always_comb begin
    rd_req_o  = 1'b0;
    rd_slot_o = slot_q.slot;
    rd_row_o  = row_cur;
    if (state_q == DrUnitRead) begin
      rd_req_o = started_q || !asm_blocked;
    end else if (state_q == DrGrpRead) begin
      rd_req_o = 1'b1;
      rd_row_o = row_t'(grp_row_cur);
      if (phase_q) begin
        rd_slot_o = slot_q.idx_slot[grp_row_cur>=span_row_t'(RowsPerReg)];
      end
    end
  end

  logic rd_take;
  assign rd_take = rd_req_o && rd_gnt_i;

  // Offer each port buffer until its port grants it
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      offer_valid_o[p] = port_busy_q[p] && !port_granted_q[p];
      offer_o[p].moq = port_moq_q[p];
      offer_o[p].addr = port_addr_q[p];
      offer_o[p].beats_m1 = port_beats_m1_q[p];
      offer_o[p].words = '0;
      for (int k = 0; k < BurstLines; k++) begin
        logic [1:0] line;
        line = port_addr_q[p][7:6] + 2'(k);
        if (k <= int'(port_beats_m1_q[p])) begin
          for (int w = 0; w < LineWordsSt; w++) begin
            offer_o[p].words[LineWordsSt*line+w] = |port_lines_q[p][k].strb[4*w+:4];
          end
        end
      end
    end
  end

  assign lines_o = port_lines_q;
  assign post_o = post_cap || post_pend || post_line;
  assign post_moq_o = slot_q.moq;

  // Sorter group
  logic elems_any;
  always_comb begin
    elems_any = 1'b0;
    for (int j = 0; j < SorterWidth; j++) elems_any |= elems_q[j].valid;
  end

  always_comb begin
    grp_valid_o = (state_q == DrGrpSend) && elems_any;
    grp_o = '0;
    grp_o.ctx = ctx_i;
    grp_o.epoch = epoch_i;
    grp_o.store = 1'b1;
    grp_o.tag = 8'(slot_q.moq);
    grp_o.eew64 = (size_log == 2'd3);
    grp_o.elems = elems_q;
  end

  logic grp_sent;
  logic srt_take;

  assign grp_sent = grp_valid_o && grp_ready_i;
  assign srt_take = (state_q == DrGrpWait) && srt_valid_i && (srt_i.epoch == sent_epoch_q);

  // Take the next micro-op in the cycle that finishes the last one
  logic unit_done;
  assign unit_done = (state_q == DrUnitLast) && (!cap_done || cap_empty || post_cap)
      && (!asm_pend_q || post_pend);
  assign slot_open = (state_q == DrIdle) || (state_q == DrFinish) || unit_done;
  assign slot_take_o = slot_open && slot_valid_i;
  assign look_moq_o = slot_look ? slot_i.moq : slot_q.moq;
  assign free_o = (state_q == DrFinish) || unit_done;
  assign free_slot_o = slot_q.slot;
  assign free_moq_o = slot_q.moq;

  // Next group of the micro-op
  logic group_next_done;
  vl_t  group_next;
  assign group_next = gi_q + vl_t'(SorterWidth);
  assign group_next_done = (group_next >= (vl_t'(reg_hi_q) >> size_log));

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DrIdle;
      slot_q <= '0;
      desc_q <= '0;
      reg_lo_q <= '0;
      reg_hi_q <= '0;
      cur_q <= '0;
      last_q <= '0;
      row_q <= '0;
      started_q <= 1'b0;
      gi_q <= '0;
      phase_q <= 1'b0;
      grp_row_q <= '0;
      sent_epoch_q <= '0;
      heads_q <= '0;
    end else begin
      // Start a unit-stride store at once, anything else through the setup step
      if (slot_take_o) begin
        slot_q <= slot_i;
        desc_q <= desc_i;
        if (setup_unit) begin
          reg_lo_q  <= setup_lo;
          reg_hi_q  <= setup_hi;
          cur_q     <= setup_cur;
          last_q    <= setup_last;
          started_q <= 1'b0;
          phase_q   <= 1'b0;
        end
      end

      unique case (state_q)
        DrIdle: begin
          if (slot_valid_i) state_q <= setup_unit ? DrUnitRead : DrSetup;
        end

        DrSetup: begin
          reg_lo_q <= setup_lo;
          reg_hi_q <= setup_hi;
          gi_q <= setup_gi;
          cur_q <= setup_cur;
          last_q <= setup_last;
          if (setup_empty) begin
            state_q <= DrFinish;
          end else if (desc_q.mode inside {MemUnit, MemWhole, MemMask}) begin
            state_q <= DrUnitRead;
          end else if (strided) begin
            state_q <= setup_init ? DrStrInit : DrStrStep;
          end else begin
            state_q <= DrGrpRead;
          end
          started_q <= 1'b0;
          phase_q   <= 1'b0;
        end

        // Read the rows of one burst after another
        DrUnitRead: begin
          if (rd_take) begin
            if (row_cur == row_last) begin
              started_q <= 1'b0;
              if (burst_last) begin
                state_q <= DrUnitLast;
              end else begin
                cur_q <= cur_q + ((addr_t'(burst_beats_m1) + 1'b1) << LineOffsetW);
              end
            end else begin
              started_q <= 1'b1;
              row_q <= row_cur + 1'b1;
            end
          end
        end

        // Finish once the last burst has its port buffer
        DrUnitLast: begin
          if (unit_done) begin
            if (slot_valid_i) state_q <= setup_unit ? DrUnitRead : DrSetup;
            else state_q <= DrIdle;
          end
        end

        DrStrInit: begin
          if (init_cnt_q == GroupW'(SorterWidth - 2)) state_q <= DrStrStep;
        end

        DrStrStep: begin
          if (str_elem_q == uop_elem + gi_q) state_q <= DrGrpRead;
        end

        DrGrpRead: begin
          if (rd_take) begin
            if (!phase_q && (row_t'(grp_row_cur) == data_last)) begin
              started_q <= 1'b0;
              if (indexed) phase_q <= 1'b1;
              else state_q <= DrGrpLast;
            end else if (phase_q && (grp_row_cur == index_last)) begin
              started_q <= 1'b0;
              phase_q   <= 1'b0;
              state_q   <= DrGrpLast;
            end else begin
              started_q <= 1'b1;
              grp_row_q <= grp_row_cur + 1'b1;
            end
          end
        end

        DrGrpLast: state_q <= DrGrpAddr;

        DrGrpAddr: state_q <= DrGrpCheck;

        DrGrpCheck: state_q <= DrGrpSend;

        DrGrpSend: begin
          sent_epoch_q <= epoch_i;
          if (!elems_any) begin
            heads_q <= '0;
            state_q <= DrLine;
          end else if (grp_sent && !flush_i) begin
            state_q <= DrGrpWait;
          end
        end

        DrGrpWait: begin
          if (srt_take) begin
            heads_q <= '0;
            for (int m = 0; m < SorterWidth; m++) begin
              heads_q[m] <= srt_i.slots[m].valid && srt_i.slots[m].line_head;
            end
            state_q <= DrLine;
          end else if (flush_i) begin
            state_q <= DrGrpSend;
          end
        end

        DrLine: begin
          if (head_any) begin
            if (post_line) heads_q[head] <= 1'b0;
          end else if (group_next_done) begin
            state_q <= DrFinish;
          end else begin
            gi_q <= group_next;
            state_q <= strided ? DrStrStep : DrGrpRead;
          end
        end

        DrFinish: begin
          if (slot_valid_i) state_q <= setup_unit ? DrUnitRead : DrSetup;
          else state_q <= DrIdle;
        end

        default: state_q <= DrIdle;
      endcase
    end
  end

  // Burst lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
      cap_valid_q <= 1'b0;
      cap_kind_q <= CapUnit;
      cap_first_q <= 1'b0;
      cap_last_q <= 1'b0;
      cap_row_q <= '0;
      cap_ofs_q <= '0;
      asm_pend_q <= 1'b0;
      asm_addr_q <= '0;
      asm_beats_m1_q <= '0;
    end else begin
      cap_valid_q <= rd_take;
      if (rd_take) begin
        cap_kind_q  <= (state_q == DrUnitRead) ? CapUnit : (phase_q ? CapIndex : CapData);
        cap_first_q <= !started_q;
        cap_last_q  <= (row_cur == row_last);
        cap_row_q   <= (state_q == DrUnitRead) ? span_row_t'(row_cur) : grp_row_cur;
        cap_ofs_q   <= line_ofs;
      end
      if (rd_take && (state_q == DrUnitRead) && !started_q) begin
        asm_addr_q <= cur_q;
        asm_beats_m1_q <= burst_beats_m1;
      end
      if (cap_valid_q && (cap_kind_q == CapUnit)) lines_q <= merge_lines;
      if (asm_stall) asm_pend_q <= 1'b1;
      else if (post_pend) asm_pend_q <= 1'b0;
    end
  end

  // Port buffers, each held from its post until its port has copied it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_busy_q <= '0;
      port_granted_q <= '0;
      port_lines_q <= '0;
      port_addr_q <= '0;
      port_beats_m1_q <= '0;
      port_moq_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (taken_i[p]) begin
          port_busy_q[p] <= 1'b0;
          port_granted_q[p] <= 1'b0;
        end else if (grant_i[p]) begin
          port_granted_q[p] <= 1'b1;
        end
        if ((post_cap || post_pend) && (asm_port == PortW'(p))) begin
          port_busy_q[p] <= 1'b1;
          port_granted_q[p] <= 1'b0;
          port_lines_q[p] <= post_cap ? merge_lines : lines_q;
          port_addr_q[p] <= asm_addr_q;
          port_beats_m1_q[p] <= asm_beats_m1_q;
          port_moq_q[p] <= slot_q.moq;
        end
        if (post_line && (line_port == PortW'(p))) begin
          port_busy_q[p] <= 1'b1;
          port_granted_q[p] <= 1'b0;
          port_lines_q[p][0] <= head_line;
          port_addr_q[p] <= s_addr_q[head] & ~(addr_t'(LineBytes) - 1'b1);
          port_beats_m1_q[p] <= '0;
          port_moq_q[p] <= slot_q.moq;
        end
      end
    end
  end

  // Strided addresses, stepped by one group at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      str_valid_q <= 1'b0;
      str_moq_q   <= '0;
      str_elem_q  <= '0;
      str_addr_q  <= '0;
      init_cnt_q  <= '0;
    end else begin
      if ((state_q == DrSetup) && strided && setup_init && !setup_empty) begin
        str_valid_q <= 1'b1;
        str_moq_q <= slot_q.moq;
        str_elem_q <= '0;
        str_addr_q[0] <= desc_q.base;
        init_cnt_q <= '0;
      end else if (state_q == DrStrInit) begin
        str_addr_q[init_cnt_q+1'b1] <= str_addr_q[init_cnt_q] + addr_t'(desc_q.stride);
        init_cnt_q <= init_cnt_q + 1'b1;
      end else if ((state_q == DrStrStep) && (str_elem_q != uop_elem + gi_q)) begin
        for (int j = 0; j < SorterWidth; j++) begin
          str_addr_q[j] <= str_addr_q[j] + (addr_t'(desc_q.stride) << GroupW);
        end
        str_elem_q <= str_elem_q + vl_t'(SorterWidth);
      end
    end
  end

  // Group data, addresses and sorted lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
      index_q <= '0;
      addr_q <= '0;
      pre_valid_q <= '0;
      elems_q <= '0;
      s_addr_q <= '0;
      s_data_q <= '0;
      s_members_q <= '0;
    end else begin
      if (cap_valid_q && (cap_kind_q != CapUnit)) begin
        data_q  <= cap_data;
        index_q <= cap_index;
      end
      if (state_q == DrGrpAddr) begin
        addr_q <= elem_addr;
        pre_valid_q <= elem_live;
      end
      if (state_q == DrGrpCheck) begin
        for (int j = 0; j < SorterWidth; j++) begin
          elems_q[j].valid <= elem_ok[j];
          elems_q[j].addr  <= addr_q[j];
          elems_q[j].elem  <= elem_t'(uop_elem + gi_q + vl_t'(j));
        end
      end
      if (srt_take) begin
        for (int m = 0; m < SorterWidth; m++) begin
          s_addr_q[m] <= srt_i.slots[m].addr;
          s_data_q[m] <= data_q[srt_i.slots[m].elem[GroupW-1:0]];
          s_members_q[m] <= srt_i.slots[m].line_members;
        end
      end
    end
  end

  // Fields that the drain does not read
  logic unused_fields;
  assign unused_fields = ^{srt_i, desc_i, slot_i, slot_q.indexed};

endmodule
