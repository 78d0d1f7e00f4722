// Store drain into per-port write staging

module sph_lsq_drain
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed slots
    input  logic     slot_valid_i,
    input  sdb_idx_t slot_i,
    input  ctx_t     slot_ctx_i,
    input  moq_idx_t slot_moq_i,
    input  uop_idx_t slot_uop_i,
    output logic     slot_take_o,
    input  st_info_t info_i,

    // Store data reads
    output logic         [NumLg-1:0] rd_en_o,
    output sdb_idx_t                 rd_slot_o,
    output row_t         [NumLg-1:0] rd_row_o,
    input  lg_row_data_t [NumLg-1:0] rd_data_i,

    // Progress
    output logic     slot_free_o,
    output sdb_idx_t slot_free_idx_o,
    output logic     uop_done_o,
    output ctx_t     uop_done_ctx_o,
    output moq_idx_t uop_done_moq_o,

    // Write staging
    output logic      [NumPorts-1:0] open_valid_o,
    output wr_burst_t                open_o,
    input  logic      [NumPorts-1:0] open_ready_i,
    output logic      [NumPorts-1:0] line_valid_o,
    output wr_line_t                 line_o
);

  localparam int RegLog = $clog2(RegBytes);
  localparam int RowLog = $clog2(RowHalvesLsq);
  localparam int LgLog = $clog2(LgHalves);

  typedef enum logic [1:0] {
    DrIdle,
    DrSetup,
    DrOpen,
    DrLines
  } dr_state_e;

  dr_state_e state_q;
  sdb_idx_t slot_q;
  ctx_t ctx_q;
  moq_idx_t moq_q;
  uop_idx_t uop_q;
  st_info_t info_q;
  addr_t cur_q;
  logic [15:6] last_q;
  logic [1:0] beats_m1_q;
  logic [1:0] beat_q;
  logic burst_last_q;
  logic [PortW-1:0] port_q;
  row_t row_q;
  logic started_q;

  // Merge stage
  logic m_valid_q;
  ofs_t m_ofs_q;
  row_t m_row_q;
  logic m_first_q;
  logic m_last_row_q;
  logic m_last_slot_q;
  logic [PortW-1:0] m_port_q;
  sdb_idx_t m_slot_q;
  ctx_t m_ctx_q;
  moq_idx_t m_moq_q;
  uop_idx_t m_uop_q;
  logic m_eew64_q;
  vl_t m_lo_q;
  vl_t m_hi_q;
  logic [LineW-1:0] asm_data_q;
  logic [AxiStrbW-1:0] asm_strb_q;

  int shift;
  assign shift = info_q.eew64 ? 3 : 2;

  // Bound the byte range of the micro-op
  logic [GroupByteW-1:0] uop_lo;
  logic [GroupByteW-1:0] uop_hi;
  always_comb begin
    logic [GroupByteW-1:0] reg_lo;
    logic [GroupByteW-1:0] reg_hi;
    logic [GroupByteW-1:0] body_lo_b;
    logic [GroupByteW-1:0] body_hi_b;
    reg_lo = GroupByteW'(uop_q) << RegLog;
    reg_hi = (GroupByteW'(uop_q) + 1'b1) << RegLog;
    body_lo_b = GroupByteW'(info_q.elem_lo) << shift;
    body_hi_b = GroupByteW'(info_q.elem_hi) << shift;
    uop_lo = (body_lo_b > reg_lo) ? body_lo_b : reg_lo;
    uop_hi = (body_hi_b < reg_hi) ? body_hi_b : reg_hi;
  end

  // Cut the next burst inside one chunk
  logic [1:0] burst_beats_m1;
  logic burst_last;
  logic [PortW-1:0] burst_port;
  always_comb begin
    logic [9:0] lines_left;
    logic [1:0] room;
    lines_left = last_q - cur_q[15:6];
    room = 2'd3 - cur_q[7:6];
    burst_beats_m1 = (lines_left < 10'(room)) ? lines_left[1:0] : room;
    burst_last = (lines_left == 10'(burst_beats_m1));
    burst_port = (NumPorts > 1) ? PortW'(cur_q[8]) : '0;
  end

  // Rows of the current line
  ofs_t line_ofs;
  row_t row_first;
  row_t row_last;
  row_t row_cur;
  always_comb begin
    logic [GroupByteW+1:0] diff;
    logic signed [OfsW:0] lo_half;
    logic signed [OfsW:0] hi_half;
    diff = (GroupByteW + 2)'(cur_q[GroupByteW-1:0]) - (GroupByteW + 2)'(info_q.base[GroupByteW-1:0])
        - ((GroupByteW + 2)'(uop_q) << RegLog);
    line_ofs = ofs_t'($signed(diff) >>> 2);
    lo_half = (line_ofs < 0) ? '0 : (OfsW + 1)'(line_ofs);
    hi_half = (OfsW + 1)'(line_ofs) + (OfsW + 1)'(LineWords - 1);
    if (hi_half > (OfsW + 1)'(RegHalves - 1)) hi_half = (OfsW + 1)'(RegHalves - 1);
    row_first = row_t'(lo_half >>> RowLog);
    row_last  = row_t'(hi_half >>> RowLog);
    row_cur   = started_q ? row_q : row_first;
  end

  logic opened;
  logic issue;
  logic issue_last_row;
  assign opened = (state_q == DrOpen) && open_ready_i[burst_port];
  assign issue = (state_q == DrLines);
  assign issue_last_row = (row_cur == row_last);

  always_comb begin
    open_valid_o = '0;
    if (state_q == DrOpen) open_valid_o[burst_port] = 1'b1;
    open_o.ctx = ctx_q;
    open_o.moq = moq_q;
    open_o.trk = '0;
    open_o.addr = cur_q;
    open_o.beats_m1 = burst_beats_m1;
  end

  assign slot_take_o = (state_q == DrIdle) && slot_valid_i;
  assign rd_en_o = {NumLg{issue}};
  assign rd_slot_o = slot_q;
  assign rd_row_o = {NumLg{row_cur}};

  // Merge the row into the line
  logic [LineW-1:0] merge_data;
  logic [AxiStrbW-1:0] merge_strb;
  always_comb begin
    merge_data = m_first_q ? '0 : asm_data_q;
    merge_strb = m_first_q ? '0 : asm_strb_q;
    for (int w = 0; w < LineWords; w++) begin
      logic signed [OfsW+1:0] half;
      logic [VlW+1:0] elem;
      int lg;
      int h;
      half = (OfsW + 2)'(m_ofs_q) + (OfsW + 2)'(w);
      lg = (int'(half) >> LgLog) % NumLg;
      h = int'(half) % LgHalves;
      elem = ((VlW + 2)'(m_uop_q) << (RegLog - (m_eew64_q ? 3 : 2)))
          + ((VlW + 2)'(half) >> (m_eew64_q ? 1 : 0));
      if ((half >= 0) && (half < (OfsW + 2)'(RegHalves)) && (row_t'(half >>> RowLog) == m_row_q)) begin
        merge_data[32*w+:32] = rd_data_i[lg][32*h+:32];
        if ((elem >= (VlW + 2)'(m_lo_q)) && (elem < (VlW + 2)'(m_hi_q))) begin
          merge_strb[4*w+:4] = 4'hf;
        end
      end
    end
  end

  always_comb begin
    line_valid_o = '0;
    if (m_valid_q && m_last_row_q) line_valid_o[m_port_q] = 1'b1;
    line_o.data = merge_data;
    line_o.strb = merge_strb;
  end

  // Free the slot after its last line, or at once when nothing is written
  logic merge_free;
  logic empty_free;
  assign merge_free = m_valid_q && m_last_row_q && m_last_slot_q;
  assign empty_free = (state_q == DrSetup) && (uop_lo >= uop_hi) && !merge_free;
  assign slot_free_o = merge_free || empty_free;
  assign slot_free_idx_o = merge_free ? m_slot_q : slot_q;
  assign uop_done_o = slot_free_o;
  assign uop_done_ctx_o = merge_free ? m_ctx_q : ctx_q;
  assign uop_done_moq_o = merge_free ? m_moq_q : moq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DrIdle;
      slot_q <= '0;
      ctx_q <= '0;
      moq_q <= '0;
      uop_q <= '0;
      info_q <= '0;
      cur_q <= '0;
      last_q <= '0;
      beats_m1_q <= '0;
      beat_q <= '0;
      burst_last_q <= 1'b0;
      port_q <= '0;
      row_q <= '0;
      started_q <= 1'b0;
    end else begin
      unique case (state_q)
        DrIdle: begin
          if (slot_valid_i) begin
            slot_q  <= slot_i;
            ctx_q   <= slot_ctx_i;
            moq_q   <= slot_moq_i;
            uop_q   <= slot_uop_i;
            info_q  <= info_i;
            state_q <= DrSetup;
          end
        end

        DrSetup: begin
          if (uop_lo >= uop_hi) begin
            if (!merge_free) state_q <= DrIdle;
          end else begin
            cur_q   <= (info_q.base + addr_t'(uop_lo)) & ~(addr_t'(LineBytes) - 1'b1);
            last_q  <= 10'((info_q.base + addr_t'(uop_hi) - 1'b1) >> 6);
            state_q <= DrOpen;
          end
        end

        DrOpen: begin
          if (opened) begin
            beats_m1_q <= burst_beats_m1;
            burst_last_q <= burst_last;
            port_q <= burst_port;
            beat_q <= '0;
            started_q <= 1'b0;
            state_q <= DrLines;
          end
        end

        DrLines: begin
          if (issue_last_row) begin
            started_q <= 1'b0;
            cur_q <= cur_q + addr_t'(LineBytes);
            beat_q <= beat_q + 1'b1;
            if (beat_q == beats_m1_q) begin
              state_q <= burst_last_q ? DrIdle : DrOpen;
            end
          end else begin
            started_q <= 1'b1;
            row_q <= row_cur + 1'b1;
          end
        end

        default: state_q <= DrIdle;
      endcase
    end
  end

  // Merge stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_ofs_q <= '0;
      m_row_q <= '0;
      m_first_q <= 1'b0;
      m_last_row_q <= 1'b0;
      m_last_slot_q <= 1'b0;
      m_port_q <= '0;
      m_slot_q <= '0;
      m_ctx_q <= '0;
      m_moq_q <= '0;
      m_uop_q <= '0;
      m_eew64_q <= 1'b0;
      m_lo_q <= '0;
      m_hi_q <= '0;
      asm_data_q <= '0;
      asm_strb_q <= '0;
    end else begin
      m_valid_q <= issue;
      if (issue) begin
        m_ofs_q <= line_ofs;
        m_row_q <= row_cur;
        m_first_q <= !started_q;
        m_last_row_q <= issue_last_row;
        m_last_slot_q <= issue_last_row && (beat_q == beats_m1_q) && burst_last_q;
        m_port_q <= port_q;
        m_slot_q <= slot_q;
        m_ctx_q <= ctx_q;
        m_moq_q <= moq_q;
        m_uop_q <= uop_q;
        m_eew64_q <= info_q.eew64;
        m_lo_q <= info_q.elem_lo;
        m_hi_q <= info_q.elem_hi;
      end
      if (m_valid_q) begin
        asm_data_q <= merge_data;
        asm_strb_q <= merge_strb;
      end
    end
  end

endmodule
