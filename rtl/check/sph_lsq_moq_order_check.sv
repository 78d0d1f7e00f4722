// Memory-order queue ordering checker

module sph_lsq_moq_order_check
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     desc_valid_i,
    input logic     desc_ready_o,
    input moq_idx_t moq_tail_o,

    input moq_ptr_t                                   head_o,
    input moq_ptr_t                                   tail_o,
    input mem_desc_t [MoqEntries-1:0]                 ent_desc_o,
    input logic      [MoqEntries-1:0]                 ent_ready_o,
    input logic      [MoqEntries-1:0]                 ent_blocked_o,
    input logic      [MoqEntries-1:0][MoqEntries-1:0] ent_block_o,
    input logic      [MoqEntries-1:0]                 ent_unfinished_o,
    input addr_t     [MoqEntries-1:0]                 ent_lo_o,
    input addr_t     [MoqEntries-1:0]                 ent_hi_o,

    input logic     [NumPorts-1:0] burst_inc_i,
    input moq_idx_t [NumPorts-1:0] burst_inc_moq_i,
    input logic     [NumPorts-1:0] burst_dec_i,
    input moq_idx_t [NumPorts-1:0] burst_dec_moq_i,

    input logic     load_grant,
    input logic     load_done,
    input moq_idx_t load_idx
);

  localparam int N = MoqEntries;
  localparam int OpenW = BurstCntW + 1;

  moq_idx_t head_idx;
  moq_ptr_t occupancy;
  moq_idx_t [N-1:0] rel;
  logic [N-1:0] in_queue;
  logic [N-1:0] is_load;
  logic [N-1:0] is_store;
  logic [N-1:0] is_fence;
  logic [N-1:0] ranged;

  // Place every entry relative to the head
  assign head_idx  = head_o[MoqW-1:0];
  assign occupancy = tail_o - head_o;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      rel[i] = moq_idx_t'(i) - head_idx;
      in_queue[i] = moq_ptr_t'(rel[i]) < occupancy;
      is_fence[i] = ent_desc_o[i].mode == MemFence;
      is_store[i] = ent_desc_o[i].store && !is_fence[i];
      is_load[i] = !ent_desc_o[i].store && !is_fence[i];
      ranged[i] = ent_desc_o[i].mode inside {MemUnit, MemWhole, MemMask};
    end
  end

  // Count the bursts of every entry that wait for their B
  logic [N-1:0][OpenW-1:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        logic [OpenW-1:0] count;

        count = open_q[i];
        for (int p = 0; p < NumPorts; p++) begin
          if (burst_inc_i[p] && (burst_inc_moq_i[p] == moq_idx_t'(i))) count = count + 1'b1;
          if (burst_dec_i[p] && (burst_dec_moq_i[p] == moq_idx_t'(i))) count = count - 1'b1;
        end
        if (desc_valid_i && desc_ready_o && (moq_tail_o == moq_idx_t'(i))) count = '0;
        open_q[i] <= count;
      end
    end
  end

  // Find loads that miss an older conflicting store or fence
  logic [N-1:0] block_missing;
  logic [N-1:0] held_missing;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      block_missing[j] = 1'b0;
      held_missing[j]  = 1'b0;
      for (int i = 0; i < N; i++) begin
        logic meets;

        meets = in_queue[j] && ent_ready_o[j] && is_load[j] && in_queue[i] && ent_ready_o[i] &&
            (rel[i] < rel[j]) && (is_fence[i] || (is_store[i] && (!ranged[i] || !ranged[j] ||
            ((ent_lo_o[j] < ent_hi_o[i]) && (ent_lo_o[i] < ent_hi_o[j])))));
        if (meets && !ent_block_o[j][i]) block_missing[j] = 1'b1;
        if (meets && (is_fence[i] || ent_unfinished_o[i] || (open_q[i] != '0))
            && !(ent_unfinished_o[i] && ent_blocked_o[j])) begin
          held_missing[j] = 1'b1;
        end
      end
    end
  end

  // Find bursts of entries that have left and fences that complete early
  logic [N-1:0] left_open;
  logic fence_early;

  always_comb begin
    fence_early = 1'b0;
    for (int i = 0; i < N; i++) begin
      left_open[i] = !in_queue[i] && (open_q[i] != '0);
      if (load_grant && load_done && in_queue[load_idx] && ent_ready_o[load_idx]
          && is_fence[load_idx] && in_queue[i] && (rel[i] < rel[load_idx])
          && ((open_q[i] != '0) || (is_store[i] && ent_unfinished_o[i]))) begin
        fence_early = 1'b1;
      end
    end
  end

  a_load_block_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_missing == '0)
  else $error("a ready load's block row misses an older store or fence: %h", block_missing);

  a_load_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_missing == '0)
  else $error("a ready load is not held by an unfinished older store or fence: %h", held_missing);

  a_burst_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) left_open == '0)
  else $error("an entry outside the queue waits for a B: %h", left_open);

  a_fence_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_early)
  else $error("a fence completes before an older store's B");

endmodule

bind sph_lsq_moq sph_lsq_moq_order_check u_sph_lsq_moq_order_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .desc_valid_i    (desc_valid_i),
    .desc_ready_o    (desc_ready_o),
    .moq_tail_o      (moq_tail_o),
    .head_o          (head_o),
    .tail_o          (tail_o),
    .ent_desc_o      (ent_desc_o),
    .ent_ready_o     (ent_ready_o),
    .ent_blocked_o   (ent_blocked_o),
    .ent_block_o     (ent_block_o),
    .ent_unfinished_o(ent_unfinished_o),
    .ent_lo_o        (ent_lo_o),
    .ent_hi_o        (ent_hi_o),
    .burst_inc_i     (burst_inc_i),
    .burst_inc_moq_i (burst_inc_moq_i),
    .burst_dec_i     (burst_dec_i),
    .burst_dec_moq_i (burst_dec_moq_i),
    .load_grant      (load_grant),
    .load_done       (load_done),
    .load_idx        (load_idx)
);
