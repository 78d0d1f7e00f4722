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

    // Committed micro-ops
    input  logic     slot_valid_i,
    input  st_slot_t slot_i,
    output logic     slot_take_o,
    output moq_idx_t look_moq_o,
    input  st_desc_t desc_i,

    // Store data reads, data and indices together
    output logic      rd_req_o,
    output sdb_idx_t  rd_slot_o,
    output row_t      rd_row_o,
    output sdb_idx_t  rd_idx_slot_o,
    output row_t      rd_idx_row_o,
    input  logic      rd_gnt_i,
    input  sdb_span_t rd_data_i,
    input  sdb_span_t rd_idx_data_i,

    // Progress
    output logic     free_o,
    output sdb_idx_t free_slot_o,
    output logic     uop_done_o,
    output moq_idx_t uop_done_moq_o,

    // Sorter
    output logic     grp_valid_o,
    output isc_in_t  grp_o,
    input  logic     grp_ready_i,
    input  logic     srt_valid_i,
    input  isc_out_t srt_i,

    // Offer queues, head and next per port
    output logic      [NumPorts-1:0] offer_valid_o,
    output st_offer_t [NumPorts-1:0] offer_o,
    output st_lines_t [NumPorts-1:0] lines_o,
    output logic      [NumPorts-1:0] next_valid_o,
    output st_offer_t [NumPorts-1:0] next_offer_o,
    input  logic      [NumPorts-1:0] taken_i,

    // Bursts placed in an offer queue
    output logic     [NumPorts-1:0] post_o,
    output moq_idx_t [NumPorts-1:0] post_moq_o
);

  localparam int RegLog = $clog2(RegBytes);
  localparam int RowLog = $clog2(RowBytes);
  localparam int RegByteW = RegLog + 1;
  localparam int GroupW = $clog2(SorterWidth);
  localparam int LineOffsetW = $clog2(LineBytes);
  localparam int MaskIdxW = $clog2(MaxElemsPerReg);
  localparam int ResW = $clog2(StGroupDepth + 1);

  typedef logic [RegByteW-1:0] reg_byte_t;
  typedef logic signed [RegLog+1:0] line_ofs_t;
  typedef logic [$clog2(IdxRowsMax)-1:0] span_row_t;

  typedef enum logic [2:0] {
    DrIdle,
    DrEmpty,
    DrUnitRead,
    DrUnitLast,
    DrStrInit,
    DrStrBase,
    DrStrStep,
    DrGroups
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
  logic cap_first_q;
  logic cap_last_q;
  row_t cap_row_q;
  line_ofs_t cap_ofs_q;

  // Burst under construction, kept until its offer queue has room
  st_lines_t lines_q;
  logic asm_pend_q;
  addr_t asm_addr_q;
  logic [1:0] asm_beats_m1_q;

  // Strided element addresses
  logic str_valid_q;
  moq_idx_t str_moq_q;
  vl_t str_elem_q;
  addr_t [SorterWidth-1:0] str_addr_q;
  addr_t [SorterWidth-1:0] str_mult_q;

  // Next group and the groups that hold a place behind the sorter
  vl_t gi_q;
  logic [ResW-1:0] res_q;

  // Row of the cutter's capture
  logic [RowW-1:0] row_data;
  always_comb begin
    row_data = rd_data_i[0];
    for (int b = 0; b < GroupRows; b++) begin
      if ((GroupRows == 1) || (int'(cap_row_q) % GroupRows == b)) row_data = rd_data_i[b];
    end
  end

  // Element geometry
  logic [1:0] size_log;
  logic [1:0] idx_log;
  int epr_log;
  logic indexed;
  logic strided;
  vl_t uop_elem;
  vl_t live_lo;
  vl_t live_hi;
  assign size_log = desc_q.size_log;
  assign idx_log  = desc_q.idx64 ? 2'd3 : 2'd2;
  assign epr_log  = RegLog - int'(size_log);
  assign indexed  = (desc_q.mode == MemIdxOrd) || (desc_q.mode == MemIdxUnord);
  assign strided  = (desc_q.mode == MemStrided);
  assign uop_elem = vl_t'(slot_q.uop) << epr_log;
  assign live_lo  = vl_t'(reg_lo_q) >> size_log;
  assign live_hi  = vl_t'(reg_hi_q) >> size_log;

  // Bound the bytes of the micro-op inside its register
  // In the states that can take a micro-op this works on the incoming one, so that the next
  // micro-op starts in the cycle after the last one is taken.
  logic slot_look;
  logic slot_open;
  uop_idx_t su_uop;
  mem_mode_e su_mode;
  logic [1:0] su_size_log;
  addr_t su_base;
  vl_t su_elem_lo;
  vl_t su_elem_hi;
  logic [1:0] su_lo_byte;
  logic [1:0] su_hi_byte;
  reg_byte_t setup_lo;
  reg_byte_t setup_hi;
  logic setup_empty;
  logic setup_unit;
  vl_t setup_gi;
  addr_t setup_cur;
  logic [15:6] setup_last;
  logic grp_last;

  assign grp_last = (gi_q + vl_t'(SorterWidth) >= live_hi);
  assign slot_look = (state_q == DrIdle) || (state_q == DrEmpty) || (state_q == DrUnitLast)
      || ((state_q == DrGroups) && grp_last);
  assign su_uop = slot_look ? slot_i.uop : slot_q.uop;
  assign su_mode = slot_look ? desc_i.mode : desc_q.mode;
  assign su_size_log = slot_look ? desc_i.size_log : desc_q.size_log;
  assign su_base = slot_look ? desc_i.base : desc_q.base;
  assign su_elem_lo = slot_look ? desc_i.elem_lo : desc_q.elem_lo;
  assign su_elem_hi = slot_look ? desc_i.elem_hi : desc_q.elem_hi;
  assign su_lo_byte = slot_look ? desc_i.lo_byte : desc_q.lo_byte;
  assign su_hi_byte = slot_look ? desc_i.hi_byte : desc_q.hi_byte;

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
    body_hi = (GroupByteW'(su_elem_hi) << su_size_log) + GroupByteW'(su_hi_byte);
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
            && (row_t'(local_byte >> RowLog) == cap_row_q)) begin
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

  // Hand finished bursts to their offer queues
  // A burst's last row merges in the cycle after its read. The burst goes straight to its
  // queue then, or waits in the assembly buffer, which holds the next burst's reads.
  logic cut_valid;
  logic cut_ready;
  st_burst_t cut_burst;
  logic cap_done;
  logic post_cap;
  logic post_pend;
  logic asm_stall;
  logic asm_blocked;

  assign cap_done = cap_valid_q && cap_last_q;
  assign cut_valid = (cap_done && !cap_empty) || asm_pend_q;
  assign post_cap = cap_done && !cap_empty && !asm_pend_q && cut_ready;
  assign post_pend = asm_pend_q && cut_ready;
  assign asm_stall = cap_done && !cap_empty && !post_cap;

  // Hold a burst's first read while the assembly buffer may stay taken
  // A finished capture is taken as not empty here, which keeps the strobe merge off the read
  // request and costs a cycle only after an empty burst that meets a busy cutter.
  assign asm_blocked = ((asm_pend_q || cap_done) && !cut_ready) || (asm_pend_q && cap_done);

  always_comb begin
    cut_burst.lines = asm_pend_q ? lines_q : merge_lines;
    cut_burst.offer.moq = slot_q.moq;
    cut_burst.offer.addr = asm_addr_q;
    cut_burst.offer.beats_m1 = asm_beats_m1_q;
    cut_burst.offer.words = burst_words(asm_addr_q[7:6], asm_beats_m1_q, cut_burst.lines);
  end

  // Groups go through the address pipeline and the sorter, the cutter waits for them
  logic grp_room;
  logic grp_busy;
  logic post_idle;
  logic end_room;
  logic grp_drop;
  logic grp_load;
  logic grp_data_wr;
  st_group_data_t grp_data;
  logic grp_end;
  moq_idx_t grp_end_moq;
  logic post_done;
  moq_idx_t post_done_moq;
  logic groups_clear;
  logic issue_ok;

  assign groups_clear = post_idle && !grp_busy;
  assign issue_ok = grp_room && end_room && (res_q < ResW'(StGroupDepth));

  // Read requests
  logic [RegByteW:0] data_lo;
  logic [RegByteW:0] index_lo;
  span_row_t index_row;
  assign data_lo   = (RegByteW + 1)'(gi_q) << size_log;
  assign index_lo  = (RegByteW + 1)'(gi_q) << idx_log;
  assign index_row = span_row_t'(index_lo >> RowLog);

  always_comb begin
    rd_req_o = 1'b0;
    rd_slot_o = slot_q.slot;
    rd_row_o = row_cur;
    rd_idx_slot_o = slot_q.idx_slot[index_row>=span_row_t'(RowsPerReg)];
    rd_idx_row_o = row_t'(index_row);
    if (state_q == DrUnitRead) begin
      rd_req_o = groups_clear && (started_q || !asm_blocked);
    end else if (state_q == DrGroups) begin
      rd_req_o = issue_ok;
      rd_row_o = row_t'(data_lo >> RowLog);
    end
  end

  logic rd_take;
  logic grp_issue;
  logic marker_issue;
  assign rd_take = rd_req_o && rd_gnt_i;
  assign grp_issue = rd_take && (state_q == DrGroups);
  assign marker_issue = (state_q == DrEmpty) && issue_ok;

  st_group_issue_t issue_info;
  always_comb begin
    issue_info.marker = marker_issue;
    issue_info.last = marker_issue || grp_last;
    issue_info.moq = slot_q.moq;
    issue_info.uop = slot_q.uop;
    issue_info.first = gi_q;
    issue_info.size_log = size_log;
    issue_info.idx64 = desc_q.idx64;
    issue_info.indexed = indexed;
    issue_info.base = desc_q.base;
    issue_info.live_lo = live_lo;
    issue_info.live_hi = live_hi;
    issue_info.masked = slot_q.masked;
    issue_info.mask = slot_q.mask;
  end

  sph_lsq_drain_grp u_grp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_i        (ctx_i),
      .epoch_i      (epoch_i),
      .issue_i      (grp_issue || marker_issue),
      .issue_info_i (issue_info),
      .issue_addr_i (str_addr_q),
      .room_o       (grp_room),
      .busy_o       (grp_busy),
      .rd_data_i    (rd_data_i),
      .rd_idx_data_i(rd_idx_data_i),
      .grp_valid_o  (grp_valid_o),
      .grp_o        (grp_o),
      .grp_ready_i  (grp_ready_i),
      .data_wr_o    (grp_data_wr),
      .data_o       (grp_data),
      .drop_o       (grp_drop),
      .end_o        (grp_end),
      .end_moq_o    (grp_end_moq)
  );

  sph_lsq_drain_post u_post (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .data_wr_i     (grp_data_wr),
      .data_i        (grp_data),
      .srt_valid_i   (srt_valid_i),
      .srt_i         (srt_i),
      .end_i         (grp_end),
      .end_moq_i     (grp_end_moq),
      .end_room_o    (end_room),
      .load_o        (grp_load),
      .idle_o        (post_idle),
      .uop_done_o    (post_done),
      .uop_done_moq_o(post_done_moq),
      .cut_valid_i   (cut_valid),
      .cut_port_i    (line_port(asm_addr_q)),
      .cut_burst_i   (cut_burst),
      .cut_ready_o   (cut_ready),
      .offer_valid_o (offer_valid_o),
      .offer_o       (offer_o),
      .lines_o       (lines_o),
      .next_valid_o  (next_valid_o),
      .next_offer_o  (next_offer_o),
      .taken_i       (taken_i),
      .post_o        (post_o),
      .post_moq_o    (post_moq_o)
  );

  // Take the next micro-op in the cycle that finishes the last one
  // As for the first read of a burst, a finished capture counts as not empty here.
  logic unit_done;
  assign unit_done = (state_q == DrUnitLast) && (!cap_done || (!asm_pend_q && cut_ready))
      && (!asm_pend_q || post_pend);
  assign slot_open = (state_q == DrIdle) || unit_done || marker_issue || (grp_issue && grp_last);
  assign slot_take_o = slot_open && slot_valid_i;
  assign look_moq_o = slot_look ? slot_i.moq : slot_q.moq;
  assign free_o = unit_done || marker_issue || (grp_issue && grp_last);
  assign free_slot_o = slot_q.slot;
  assign uop_done_o = unit_done || post_done;
  assign uop_done_moq_o = unit_done ? slot_q.moq : post_done_moq;

  // Decide how the incoming micro-op starts
  // A strided store keeps its addresses from one micro-op to the next, so only its first
  // micro-op, or one that starts behind them, works them out afresh.
  logic in_strided;
  logic in_first;
  vl_t in_target;
  vl_t str_elem_next;
  logic str_step;
  dr_state_e in_state;
  assign in_strided = (desc_i.mode == MemStrided);
  assign in_first = (slot_i.uop == uop_idx_t'(desc_i.elem_lo >> (RegLog - int'(desc_i.size_log))));
  assign in_target = (vl_t'(slot_i.uop) << (RegLog - int'(desc_i.size_log))) + setup_gi;
  assign str_step = (grp_issue && strided) || ((state_q == DrStrStep) && (str_elem_q != uop_elem + gi_q));
  assign str_elem_next = str_step ? str_elem_q + vl_t'(SorterWidth) : str_elem_q;

  always_comb begin
    if (setup_empty) begin
      in_state = DrEmpty;
    end else if (setup_unit) begin
      in_state = DrUnitRead;
    end else if (in_strided) begin
      if (!str_valid_q || (str_moq_q != slot_i.moq) || in_first || (str_elem_next > in_target)) begin
        in_state = DrStrInit;
      end else if (str_elem_next == in_target) begin
        in_state = DrGroups;
      end else begin
        in_state = DrStrStep;
      end
    end else begin
      in_state = DrGroups;
    end
  end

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
      res_q <= '0;
    end else begin
      res_q <= res_q + ResW'(grp_issue || marker_issue) - ResW'(grp_drop) - ResW'(grp_load);

      if (grp_issue) gi_q <= gi_q + vl_t'(SorterWidth);

      unique case (state_q)
        DrIdle, DrEmpty, DrUnitLast, DrGroups: ;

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

        DrStrInit: state_q <= DrStrBase;

        DrStrBase: state_q <= DrStrStep;

        DrStrStep: begin
          if (str_elem_q == uop_elem + gi_q) state_q <= DrGroups;
        end

        default: state_q <= DrIdle;
      endcase

      // Finish the micro-op, and start the next one at once
      if (slot_open) begin
        if (slot_valid_i) begin
          slot_q <= slot_i;
          desc_q <= desc_i;
          reg_lo_q <= setup_lo;
          reg_hi_q <= setup_hi;
          gi_q <= setup_gi;
          cur_q <= setup_cur;
          last_q <= setup_last;
          started_q <= 1'b0;
          state_q <= in_state;
        end else begin
          state_q <= DrIdle;
        end
      end
    end
  end

  // Burst lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q <= '0;
      cap_valid_q <= 1'b0;
      cap_first_q <= 1'b0;
      cap_last_q <= 1'b0;
      cap_row_q <= '0;
      cap_ofs_q <= '0;
      asm_pend_q <= 1'b0;
      asm_addr_q <= '0;
      asm_beats_m1_q <= '0;
    end else begin
      cap_valid_q <= rd_take && (state_q == DrUnitRead);
      if (rd_take && (state_q == DrUnitRead)) begin
        cap_first_q <= !started_q;
        cap_last_q  <= (row_cur == row_last);
        cap_row_q   <= row_cur;
        cap_ofs_q   <= line_ofs;
      end
      if (rd_take && (state_q == DrUnitRead) && !started_q) begin
        asm_addr_q <= cur_q;
        asm_beats_m1_q <= burst_beats_m1;
      end
      if (cap_valid_q) lines_q <= merge_lines;
      if (asm_stall) asm_pend_q <= 1'b1;
      else if (post_pend) asm_pend_q <= 1'b0;
    end
  end

  // Strided addresses, one group ahead of the reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      str_valid_q <= 1'b0;
      str_moq_q   <= '0;
      str_elem_q  <= '0;
      str_addr_q  <= '0;
      str_mult_q  <= '0;
    end else begin
      if (state_q == DrStrInit) begin
        for (int j = 0; j < SorterWidth; j++) begin
          str_mult_q[j] <= addr_t'(desc_q.stride) * addr_t'(j);
        end
      end
      if (state_q == DrStrBase) begin
        str_valid_q <= 1'b1;
        str_moq_q   <= slot_q.moq;
        str_elem_q  <= '0;
        for (int j = 0; j < SorterWidth; j++) str_addr_q[j] <= desc_q.base + str_mult_q[j];
      end else if (str_step) begin
        for (int j = 0; j < SorterWidth; j++) begin
          str_addr_q[j] <= str_addr_q[j] + (addr_t'(desc_q.stride) << GroupW);
        end
        str_elem_q <= str_elem_next;
      end
    end
  end

  // Fields that the drain does not read
  logic unused_fields;
  assign unused_fields = ^{desc_i, slot_i, slot_q.indexed};

endmodule
