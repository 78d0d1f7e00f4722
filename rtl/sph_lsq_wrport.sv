// Write staging and write trackers of one AXI port

module sph_lsq_wrport
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_i,

    // Bursts from the drain
    input  logic      open_valid_i,
    input  wr_burst_t open_i,
    output logic      open_ready_o,
    input  logic      line_valid_i,
    input  wr_line_t  line_i,

    // AXI4 write
    output logic    aw_valid_o,
    output axi_aw_t aw_o,
    input  logic    aw_ready_i,
    output logic    w_valid_o,
    output axi_w_t  w_o,
    input  logic    w_ready_i,
    input  logic    b_valid_i,
    input  axi_b_t  b_i,
    output logic    b_ready_o,

    // Responses
    output wr_done_t   done_o,
    output store_err_t err_o
);

  localparam int T = NumWrTrk;
  localparam int ChunkW = AddrW - $clog2(InterleaveBytes);

  // Trackers
  wr_trk_t [T-1:0] free_q;
  logic [AwIdW-1:0] free_rd_q;
  logic [AwIdW-1:0] free_wr_q;
  logic [WrTrkCntW-1:0] free_count_q;
  logic [NumCtx-1:0][WrTrkCntW-1:0] held_q;
  logic [T-1:0] trk_valid_q;
  ctx_t [T-1:0] trk_ctx_q;
  moq_idx_t [T-1:0] trk_moq_q;
  addr_t [T-1:0] trk_addr_q;

  // Staging buffers
  logic [1:0] buf_busy_q;
  logic [1:0] buf_full_q;
  logic [1:0] buf_aw_q;
  wr_burst_t [1:0] buf_hdr_q;
  logic [1:0] fill_count_q;
  logic fill_q;
  logic fill_active_q;
  logic aw_ptr_q;
  logic w_ptr_q;
  logic [1:0] w_beat_q;
  logic w_data_q;
  logic [AxiDataW+AxiStrbW-1:0] ram_rdata;

  // Check shares and byte holds of the new burst
  logic hold;
  logic fit;
  always_comb begin
    logic [WrTrkCntW+2:0] unused_total;
    logic [WrTrkCntW+2:0] own_unused;
    logic [WrTrkCntW+2:0] limit;
    unused_total = '0;
    own_unused   = '0;
    for (int c = 0; c < NumCtx; c++) begin
      logic [WrTrkCntW+2:0] unused;
      unused = '0;
      if (cfg_i[c].enable && ((WrTrkCntW + 3)'(cfg_i[c].wrtrk_min) > (WrTrkCntW + 3)'(held_q[c]))) begin
        unused = (WrTrkCntW + 3)'(cfg_i[c].wrtrk_min) - (WrTrkCntW + 3)'(held_q[c]);
      end
      unused_total = unused_total + unused;
      if (ctx_t'(c) == open_i.ctx) own_unused = unused;
    end
    limit = (WrTrkCntW + 3)'(cfg_i[open_i.ctx].wrtrk_min) + (WrTrkCntW + 3)'(cfg_i[open_i.ctx].wrtrk_cap);
    fit = ((WrTrkCntW + 3)'(free_count_q) >= unused_total - own_unused + 1'b1)
        && ((WrTrkCntW + 3)'(held_q[open_i.ctx]) + 1'b1 <= limit);
    hold = 1'b0;
    for (int t = 0; t < T; t++) begin
      if (trk_valid_q[t] && (trk_ctx_q[t] == open_i.ctx)
          && (trk_addr_q[t][AddrW-1-:ChunkW] == open_i.addr[AddrW-1-:ChunkW])) begin
        hold = 1'b1;
      end
    end
  end

  assign open_ready_o = rst_ni && fit && !hold && !fill_active_q && !buf_busy_q[fill_q];

  logic open;
  wr_trk_t open_trk;
  assign open = open_valid_i && open_ready_o;
  assign open_trk = free_q[free_rd_q];

  // Address channel
  assign aw_valid_o = buf_full_q[aw_ptr_q] && !buf_aw_q[aw_ptr_q];
  always_comb begin
    aw_o = '0;
    aw_o.id = buf_hdr_q[aw_ptr_q].trk;
    aw_o.addr = buf_hdr_q[aw_ptr_q].addr;
    aw_o.len = 8'(buf_hdr_q[aw_ptr_q].beats_m1);
    aw_o.size = 3'd6;
    aw_o.burst = AxiBurstIncr;
    aw_o.cache = 4'b0011;
    aw_o.prot = 3'b010;
  end

  // Data channel reads the staging array one beat ahead
  logic w_next;
  logic w_last;
  logic w_fire;
  assign w_last = (w_beat_q == buf_hdr_q[w_ptr_q].beats_m1);
  assign w_valid_o = w_data_q;
  assign w_fire = w_valid_o && w_ready_i;
  assign w_next = buf_aw_q[w_ptr_q] && (!w_data_q || (w_fire && !w_last));
  always_comb begin
    w_o.data = ram_rdata[AxiDataW-1:0];
    w_o.strb = ram_rdata[AxiDataW+:AxiStrbW];
    w_o.last = w_last;
  end

  logic [1:0] rd_beat;
  assign rd_beat = w_data_q ? w_beat_q + 1'b1 : w_beat_q;

  sph_lsq_ram #(
      .Depth(8),
      .Width(AxiDataW + AxiStrbW)
  ) u_stage_ram (
      .clk_i    (clk_i),
      .wr_en_i  (line_valid_i),
      .wr_addr_i({fill_q, fill_count_q}),
      .wr_data_i({line_i.strb, line_i.data}),
      .rd_en_i  (w_next),
      .rd_addr_i({w_ptr_q, rd_beat}),
      .rd_data_o(ram_rdata)
  );

  // Responses
  assign b_ready_o = rst_ni;
  always_comb begin
    done_o = '0;
    done_o.valid = b_valid_i && b_ready_o;
    done_o.ctx = trk_ctx_q[b_i.id];
    done_o.moq = trk_moq_q[b_i.id];
    done_o.trk = b_i.id;
    err_o = '0;
    err_o.valid = done_o.valid && b_i.resp[1];
    err_o.ctx = trk_ctx_q[b_i.id];
    err_o.addr = trk_addr_q[b_i.id];
  end

  // Trackers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < T; t++) free_q[t] <= wr_trk_t'(t);
      free_rd_q <= '0;
      free_wr_q <= '0;
      free_count_q <= WrTrkCntW'(T);
      held_q <= '0;
      trk_valid_q <= '0;
      trk_ctx_q <= '0;
      trk_moq_q <= '0;
      trk_addr_q <= '0;
    end else begin
      logic [WrTrkCntW-1:0] count;
      count = free_count_q;
      if (open) begin
        free_rd_q <= free_rd_q + 1'b1;
        count = count - 1'b1;
        trk_valid_q[open_trk] <= 1'b1;
        trk_ctx_q[open_trk]   <= open_i.ctx;
        trk_moq_q[open_trk]   <= open_i.moq;
        trk_addr_q[open_trk]  <= open_i.addr;
      end
      if (done_o.valid) begin
        free_q[free_wr_q] <= b_i.id;
        free_wr_q <= free_wr_q + 1'b1;
        count = count + 1'b1;
        trk_valid_q[b_i.id] <= 1'b0;
      end
      free_count_q <= count;
      for (int c = 0; c < NumCtx; c++) begin
        logic [WrTrkCntW-1:0] held;
        held = held_q[c];
        if (open && open_i.ctx == ctx_t'(c)) held = held + 1'b1;
        if (done_o.valid && done_o.ctx == ctx_t'(c)) held = held - 1'b1;
        held_q[c] <= held;
      end
    end
  end

  // Staging buffers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_busy_q <= '0;
      buf_full_q <= '0;
      buf_aw_q <= '0;
      buf_hdr_q <= '0;
      fill_count_q <= '0;
      fill_q <= 1'b0;
      fill_active_q <= 1'b0;
      aw_ptr_q <= 1'b0;
      w_ptr_q <= 1'b0;
      w_beat_q <= '0;
      w_data_q <= 1'b0;
    end else begin
      if (open) begin
        buf_busy_q[fill_q] <= 1'b1;
        buf_hdr_q[fill_q] <= open_i;
        buf_hdr_q[fill_q].trk <= open_trk;
        fill_active_q <= 1'b1;
        fill_count_q <= '0;
      end
      if (line_valid_i) begin
        fill_count_q <= fill_count_q + 1'b1;
        if (fill_count_q == buf_hdr_q[fill_q].beats_m1) begin
          buf_full_q[fill_q] <= 1'b1;
          fill_active_q <= 1'b0;
          fill_q <= !fill_q;
        end
      end
      if (aw_valid_o && aw_ready_i) begin
        buf_aw_q[aw_ptr_q] <= 1'b1;
        aw_ptr_q <= !aw_ptr_q;
      end
      if (w_next) w_data_q <= 1'b1;
      else if (w_fire) w_data_q <= 1'b0;
      if (w_fire) begin
        if (w_last) begin
          w_beat_q <= '0;
          buf_busy_q[w_ptr_q] <= 1'b0;
          buf_full_q[w_ptr_q] <= 1'b0;
          buf_aw_q[w_ptr_q] <= 1'b0;
          w_ptr_q <= !w_ptr_q;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

endmodule
