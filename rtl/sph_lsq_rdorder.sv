// Delivery order of the read lines of each context

module sph_lsq_rdorder
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Burst issued on AR
    input logic     [NumCtx-1:0] push_i,
    input rd_trk_t  [       3:0] new_trk_i,
    input logic     [       1:0] push_beats_m1_i,
    input moq_idx_t              push_moq_i,
    input uop_idx_t              push_uop_i,

    // Tracker state
    input rd_trk_t  [NumRdTrk-1:0][3:0] id_map_i,
    input moq_idx_t [NumRdTrk-1:0]      trk_moq_i,
    input uop_idx_t [NumRdTrk-1:0]      trk_uop_i,

    // Head line taken by the crossbar
    input logic [NumCtx-1:0] take_i,

    // Next head of each context
    output logic     [NumCtx-1:0]      cand_valid_o,
    output rd_trk_t  [NumCtx-1:0]      cand_trk_o,
    output rd_trk_t  [NumCtx-1:0]      cand_id_o,
    output logic     [NumCtx-1:0][1:0] cand_beat_o,
    output moq_idx_t [NumCtx-1:0]      cand_moq_o,
    output uop_idx_t [NumCtx-1:0]      cand_uop_o
);

  localparam int T = NumRdTrk;
  localparam int QPtrW = ArIdW + 1;

  typedef struct packed {
    rd_trk_t id;
    logic [1:0] beats_m1;
  } dq_entry_t;

  // The next head is formed from the pointers as they will be after this cycle, so that the
  // crossbar pick and the line buffer read start from registers.
  logic [NumCtx-1:0] cand_valid_q;
  rd_trk_t [NumCtx-1:0] cand_trk_q;
  rd_trk_t [NumCtx-1:0] cand_id_q;
  logic [NumCtx-1:0][1:0] cand_beat_q;
  logic [NumCtx-1:0][1:0] cand_beats_m1_q;
  moq_idx_t [NumCtx-1:0] cand_moq_q;
  uop_idx_t [NumCtx-1:0] cand_uop_q;

  dq_entry_t [NumCtx-1:0][T-1:0] dq_q;
  logic [NumCtx-1:0][QPtrW-1:0] dq_rd_q;
  logic [NumCtx-1:0][QPtrW-1:0] dq_wr_q;
  logic [NumCtx-1:0][1:0] dq_beat_q;

  // Step the read and write pointers
  logic [NumCtx-1:0][QPtrW-1:0] dq_rd_d;
  logic [NumCtx-1:0][QPtrW-1:0] dq_wr_d;
  logic [NumCtx-1:0][1:0] dq_beat_d;
  logic [NumCtx-1:0] dq_push;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      dq_push[c]   = push_i[c];
      dq_rd_d[c]   = dq_rd_q[c];
      dq_beat_d[c] = dq_beat_q[c];
      dq_wr_d[c]   = dq_wr_q[c] + QPtrW'(dq_push[c]);
      if (take_i[c]) begin
        if (dq_beat_q[c] == cand_beats_m1_q[c]) begin
          dq_beat_d[c] = '0;
          dq_rd_d[c]   = dq_rd_q[c] + 1'b1;
        end else begin
          dq_beat_d[c] = dq_beat_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_q <= '0;
      dq_rd_q <= '0;
      dq_wr_q <= '0;
      dq_beat_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (dq_push[c]) begin
          dq_q[c][dq_wr_q[c][ArIdW-1:0]] <= '{
              id: new_trk_i[push_beats_m1_i],
              beats_m1: push_beats_m1_i
          };
        end
        dq_rd_q[c]   <= dq_rd_d[c];
        dq_wr_q[c]   <= dq_wr_d[c];
        dq_beat_q[c] <= dq_beat_d[c];
      end
    end
  end

  // Look up the head that follows the current one
  // Both candidates come from registers, so the crossbar's late take only selects between the
  // current head and this one. The trackers of a burst share its micro-op, so the burst's ID
  // gives the micro-op of its first beat without a beat map lookup.
  logic [NumCtx-1:0][QPtrW-1:0] next_rd;
  logic [NumCtx-1:0] next_push;
  logic [NumCtx-1:0] stay_push;
  logic [NumCtx-1:0] same_entry;
  dq_entry_t [NumCtx-1:0] next_entry;
  rd_trk_t [NumCtx-1:0] beat_trk;
  rd_trk_t [NumCtx-1:0] next_trk;
  moq_idx_t [NumCtx-1:0] next_moq;
  uop_idx_t [NumCtx-1:0] next_uop;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      next_rd[c] = dq_rd_q[c] + 1'b1;
      same_entry[c] = (dq_beat_q[c] != cand_beats_m1_q[c]);
      next_push[c] = dq_push[c] && (next_rd[c] == dq_wr_q[c]);
      stay_push[c] = dq_push[c] && (dq_rd_q[c] == dq_wr_q[c]);
      next_entry[c] = dq_q[c][next_rd[c][ArIdW-1:0]];
      beat_trk[c] = id_map_i[cand_id_q[c]][dq_beat_q[c]+1'b1];
      next_trk[c] = id_map_i[next_entry[c].id][0];
      next_moq[c] = trk_moq_i[next_entry[c].id];
      next_uop[c] = trk_uop_i[next_entry[c].id];
    end
  end

  // Next head of each delivery order, taking a burst pushed in this cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cand_trk_q <= '0;
      cand_id_q <= '0;
      cand_beat_q <= '0;
      cand_beats_m1_q <= '0;
      cand_moq_q <= '0;
      cand_uop_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        cand_valid_q[c] <= (dq_rd_d[c] != dq_wr_d[c]);
        cand_beat_q[c]  <= dq_beat_d[c];
        if (take_i[c] && same_entry[c]) begin
          cand_trk_q[c] <= beat_trk[c];
        end else if (take_i[c] ? next_push[c] : stay_push[c]) begin
          cand_id_q[c] <= new_trk_i[push_beats_m1_i];
          cand_trk_q[c] <= new_trk_i[0];
          cand_beats_m1_q[c] <= push_beats_m1_i;
          cand_moq_q[c] <= push_moq_i;
          cand_uop_q[c] <= push_uop_i;
        end else if (take_i[c]) begin
          cand_id_q[c] <= next_entry[c].id;
          cand_trk_q[c] <= next_trk[c];
          cand_beats_m1_q[c] <= next_entry[c].beats_m1;
          cand_moq_q[c] <= next_moq[c];
          cand_uop_q[c] <= next_uop[c];
        end
      end
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_trk_o = cand_trk_q;
  assign cand_id_o = cand_id_q;
  assign cand_beat_o = cand_beat_q;
  assign cand_moq_o = cand_moq_q;
  assign cand_uop_o = cand_uop_q;

endmodule
