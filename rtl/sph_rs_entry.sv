// Reservation station entry

module sph_rs_entry
  import sph_pkg::*;
  import sph_rs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic     alloc_i,
    input rs_slot_t alloc_slot_i,

    // Wake-up
    input row_evt_t  [1:0] lg_rs_evt_i,
    input rs_mask_t        mask_i,
    input row_post_t       post_i,
    input logic            flush_valid_i,
    input ctx_t            flush_ctx_i,

    // Select
    input  logic       issue_i,
    output logic       valid_o,
    output logic       eligible_o,
    output rs_info_t   info_o,
    output row_t       row_o,
    output lg_halves_t active_o
);

  logic valid_q;
  logic valid_d;
  logic valid_en;
  rs_info_t info_q;
  row_t row_q;
  row_t row_d;
  logic row_en;
  logic [NumSrc-1:0][RowsPerReg-1:0] src_ready_q;
  logic [NumSrc-1:0][RowsPerReg-1:0] src_ready_d;
  logic mask_seen_q;
  logic mask_seen_d;
  logic [RowsPerReg-1:0] post_seen_q;
  logic [RowsPerReg-1:0] post_seen_d;
  lg_halves_t [RowsPerReg-1:0] active_q;
  lg_halves_t [RowsPerReg-1:0] active_d;
  logic wake_en;

  logic flush_hit;
  logic mask_hit;
  logic post_hit;
  logic sources_ready;
  logic gate_ready;

  // Match broadcasts against this entry
  assign flush_hit = valid_q && flush_valid_i && (flush_ctx_i == info_q.ctx);
  assign mask_hit = valid_q && mask_i.valid && info_q.masked && (mask_i.ctx == info_q.ctx)
      && (mask_i.rob == info_q.rob);
  assign post_hit = valid_q && post_i.valid && (info_q.kind == KindLoad)
      && (post_i.ctx == info_q.ctx) && (post_i.rob == info_q.rob) && (post_i.epoch == info_q.epoch);

  // Update readiness, mask and delivered halves
  always_comb begin
    src_ready_d = src_ready_q;
    mask_seen_d = mask_seen_q;
    post_seen_d = post_seen_q;
    active_d = active_q;

    for (int s = 0; s < NumSrc; s++) begin
      for (int e = 0; e < 2; e++) begin
        if (lg_rs_evt_i[e].valid && (lg_rs_evt_i[e].preg == info_q.src[s])) begin
          src_ready_d[s][lg_rs_evt_i[e].row] = 1'b1;
        end
      end
    end

    if (mask_hit) begin
      mask_seen_d = 1'b1;
      if (info_q.kind != KindLoad) begin
        for (int r = 0; r < RowsPerReg; r++) begin
          active_d[r] = active_q[r] & (info_q.sew64 ? mask_i.sew64_bits[r] : mask_i.sew32_bits[r]);
        end
      end
    end

    if (post_hit) begin
      post_seen_d[post_i.row] = 1'b1;
      active_d[post_i.row] = post_i.delivered;
    end

    if (alloc_i) begin
      src_ready_d = alloc_slot_i.src_ready;
      mask_seen_d = alloc_slot_i.mask_seen;
      post_seen_d = alloc_slot_i.post_seen;
      active_d = alloc_slot_i.active;
    end
  end

  assign wake_en = alloc_i || valid_q;

  // Advance the row and free after the fourth
  always_comb begin
    valid_d = valid_q;
    row_d   = row_q;
    if (alloc_i) begin
      valid_d = 1'b1;
      row_d   = '0;
    end else if (flush_hit) begin
      valid_d = 1'b0;
    end else if (issue_i) begin
      row_d = row_q + row_t'(1);
      if (row_q == row_t'(RowsPerReg - 1)) begin
        valid_d = 1'b0;
      end
    end
  end

  assign valid_en = alloc_i || flush_hit || issue_i;
  assign row_en   = alloc_i || issue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      row_q <= '0;
      src_ready_q <= '0;
      mask_seen_q <= 1'b0;
      post_seen_q <= '0;
    end else begin
      if (valid_en) valid_q <= valid_d;
      if (row_en) row_q <= row_d;
      if (wake_en) src_ready_q <= src_ready_d;
      if (wake_en) mask_seen_q <= mask_seen_d;
      if (wake_en) post_seen_q <= post_seen_d;
    end
  end

  // Cut the byte bounds of a mask load at its fault
  always_ff @(posedge clk_i) begin
    if (alloc_i) info_q <= alloc_slot_i.info;
    else if (post_hit && (post_i.end_byte != '0)) info_q.scalar[15:0] <= post_i.end_byte;
    if (wake_en) active_q <= active_d;
  end

  // Check the rows the next step reads. A load row that was delivered whole
  // does not read its old destination, so it does not wait for it, unless byte
  // bounds in scalar cut it.
  always_comb begin
    sources_ready = 1'b1;
    for (int s = 0; s < NumSrc; s++) begin
      if (info_q.src_valid[s] && !src_ready_q[s][row_q]) begin
        sources_ready = 1'b0;
      end
    end
    if ((info_q.kind == KindLoad) && (active_q[row_q] == '1) && (info_q.scalar[15:0] == '0)) begin
      sources_ready = 1'b1;
    end
  end

  assign gate_ready = (!info_q.masked || mask_seen_q)
      && ((info_q.kind != KindLoad) || post_seen_q[row_q]);

  assign valid_o = valid_q;
  assign eligible_o = valid_q && sources_ready && gate_ready;
  assign info_o = info_q;
  assign row_o = row_q;
  assign active_o = active_q[row_q];

endmodule
