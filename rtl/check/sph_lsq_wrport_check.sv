// Write port checker

module sph_lsq_wrport_check
  import sph_pkg::*;
  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      [NumCtx-1:0] offer_valid_i,
    input st_offer_t [NumCtx-1:0] offer_i,
    input logic      [NumCtx-1:0] taken_o,

    input logic    aw_valid_o,
    input axi_aw_t aw_o,
    input logic    w_valid_o,
    input logic    b_valid_i,
    input axi_b_t  b_i,

    input logic                                                   take,
    input wr_trk_t                                                take_trk,
    input logic                                                   copy_active_q,
    input logic                                                   copy_last,
    input logic         [        2*BurstLines-1:0]                beat_aw_q,
    input logic         [$clog2(2*BurstLines)-1:0]                w_head_q,
    input logic         [            NumWrTrk-1:0]                trk_valid_q,
    input ctx_t         [            NumWrTrk-1:0]                trk_ctx_q,
    input addr_t        [            NumWrTrk-1:0]                trk_addr_q,
    input chunk_words_t [            NumWrTrk-1:0]                trk_words_q,
    input logic         [           WrTrkCntW-1:0]                free_count_q,
    input logic         [              NumCtx-1:0][WrTrkCntW-1:0] held_q
);

  localparam int ChunkLog = $clog2(InterleaveBytes);

  // Two open writes of one context never share a byte
  function automatic logic overlap_free(logic [NumWrTrk-1:0] valid, ctx_t [NumWrTrk-1:0] ctx,
                                        addr_t [NumWrTrk-1:0] addr,
                                        chunk_words_t [NumWrTrk-1:0] words);
    logic ok = 1'b1;
    for (int a = 0; a < NumWrTrk; a++) begin
      for (int b = a + 1; b < NumWrTrk; b++) begin
        if (valid[a] && valid[b] && (ctx[a] == ctx[b])
            && (addr[a][AddrW-1:ChunkLog] == addr[b][AddrW-1:ChunkLog]) && |(words[a] & words[b])) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic int held_sum(logic [NumCtx-1:0][WrTrkCntW-1:0] held);
    int sum = 0;
    for (int c = 0; c < NumCtx; c++) sum += int'(held[c]);
    return sum;
  endfunction

  a_overlap_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overlap_free(
      trk_valid_q, trk_ctx_q, trk_addr_q, trk_words_q
  ))
  else $error("two open writes of one context share a byte");

  // Grant only an offered burst, one at a time
  a_grant_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (taken_o & ~offer_valid_i) == '0);
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(taken_o));

  // Take a free tracker for every burst
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !trk_valid_q[take_trk]);
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (int'(free_count_q) + $countones(
      trk_valid_q
  ) == NumWrTrk) && (held_sum(
      held_q
  ) == $countones(
      trk_valid_q
  )));

  // Answer only open writes
  a_b_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> trk_valid_q[b_i.id]);
  a_aw_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o |-> trk_valid_q[aw_o.id]);

  // Send W only after its AW, and take a burst only once the last copy is on its final beat
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> beat_aw_q[w_head_q]);
  a_take_copy_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !copy_active_q || copy_last);

  // Keep an offer until it is granted
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    a_offer_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_valid_i[c] && !taken_o[c] |=> offer_valid_i[c] && $stable(
        offer_i[c]
    ));
  end

  // Offers held behind an open write of their own context on the same bytes
  logic write_held;
  always_comb begin
    write_held = 1'b0;
    for (int t = 0; t < NumWrTrk; t++) begin
      if (trk_valid_q[t] && offer_valid_i[trk_ctx_q[t]] &&
          (trk_addr_q[t][AddrW-1:ChunkLog] == offer_i[trk_ctx_q[t]].addr[AddrW-1:ChunkLog]) &&
          |(trk_words_q[t] & offer_i[trk_ctx_q[t]].words)) begin
        write_held = 1'b1;
      end
    end
  end

  c_write_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_held);

endmodule

bind sph_lsq_wrport sph_lsq_wrport_check u_wrport_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .offer_valid_i(offer_valid_i),
    .offer_i      (offer_i),
    .taken_o      (taken_o),
    .aw_valid_o   (aw_valid_o),
    .aw_o         (aw_o),
    .w_valid_o    (w_valid_o),
    .b_valid_i    (b_valid_i),
    .b_i          (b_i),
    .take         (take),
    .take_trk     (take_trk),
    .copy_active_q(copy_active_q),
    .copy_last    (copy_last),
    .beat_aw_q    (beat_aw_q),
    .w_head_q     (w_head_q),
    .trk_valid_q  (trk_valid_q),
    .trk_ctx_q    (trk_ctx_q),
    .trk_addr_q   (trk_addr_q),
    .trk_words_q  (trk_words_q),
    .free_count_q (free_count_q),
    .held_q       (held_q)
);
