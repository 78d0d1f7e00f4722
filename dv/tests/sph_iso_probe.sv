// Rename and commit probes

module sph_iso_rename_probe
  import sph_pkg::*;
(
    input logic                                   clk_i,
    input logic                      [NumCtx-1:0] candidate_i,
    input logic                      [NumCtx-1:0] take_i,
    input logic                      [NumCtx-1:0] rob_full_i,
    input logic                      [NumCtx-1:0] xlu_ready_i,
    input sph_issue_pkg::crack_uop_t [NumCtx-1:0] crack_i,
    input logic                      [NumCtx-1:0] rs_ok_i,
    input logic                      [NumCtx-1:0] preg_ok_i,
    input logic                      [NumCtx-1:0] sdb_ok_i,
    input logic                      [NumCtx-1:0] outranked_i,
    input logic                      [NumCtx-1:0] wait_i
);

  // Sort each context's cycle by the first thing that holds its head
  always @(posedge clk_i)
    if (sph_tests_iso_pkg::probe_counting) begin
      for (int c = 0; c < NumCtx; c++) begin
        sph_tests_iso_pkg::probe_e cause;
        if (take_i[c]) cause = sph_tests_iso_pkg::ProbeDispatch;
        else if (!candidate_i[c]) cause = sph_tests_iso_pkg::ProbeEmpty;
        else if (rob_full_i[c]) cause = sph_tests_iso_pkg::ProbeRob;
        else if (crack_i[c].to_xlu && !xlu_ready_i[c]) cause = sph_tests_iso_pkg::ProbeXlu;
        else if (!rs_ok_i[c])
          cause = wait_i[c] ? sph_tests_iso_pkg::ProbeRsShared : sph_tests_iso_pkg::ProbeRs;
        else if (!preg_ok_i[c])
          cause = wait_i[c] ? sph_tests_iso_pkg::ProbePregShared : sph_tests_iso_pkg::ProbePreg;
        else if (!sdb_ok_i[c])
          cause = wait_i[c] ? sph_tests_iso_pkg::ProbeSdbShared : sph_tests_iso_pkg::ProbeSdb;
        else if (outranked_i[c]) cause = sph_tests_iso_pkg::ProbeOutranked;
        else cause = sph_tests_iso_pkg::ProbeLost;
        sph_tests_iso_pkg::probe_rename(c, cause);
      end
    end

endmodule

module sph_iso_issue_probe
  import sph_pkg::*;
(
    input logic clk_i,
    input int   ctx_i,
    input logic core_valid_i,
    input logic core_ready_i,
    input logic iq_room_i,
    input logic desc_ready_i,
    input logic mem_opcode_i
);

  // Count cycles in which the core offers and decode refuses
  always @(posedge clk_i)
    if (sph_tests_iso_pkg::probe_counting) begin
      if (core_valid_i && !core_ready_i) begin
        if (!iq_room_i) sph_tests_iso_pkg::probe_issue(ctx_i, sph_tests_iso_pkg::ProbeIqFull);
        else if (mem_opcode_i && !desc_ready_i)
          sph_tests_iso_pkg::probe_issue(ctx_i, sph_tests_iso_pkg::ProbeMoqFull);
        else sph_tests_iso_pkg::probe_issue(ctx_i, sph_tests_iso_pkg::ProbeOtherRefuse);
      end else if (!core_valid_i) begin
        sph_tests_iso_pkg::probe_issue(ctx_i, sph_tests_iso_pkg::ProbeNoOffer);
      end
    end

endmodule

module sph_iso_rob_probe
  import sph_pkg::*;
(
    input logic          clk_i,
    input ctx_t          ctx_i,
    input logic [RobW:0] count_i,
    input logic          head_valid_i,
    input logic          commit_i,
    input logic          lg_pending_i,
    input logic          lsq_pending_i,
    input logic          xlu_pending_i,
    input logic          store_i,
    input logic          mem_i
);

  // Sort what the head waits for
  always @(posedge clk_i)
    if (sph_tests_iso_pkg::probe_counting) begin
      sph_tests_iso_pkg::probe_rob_count(int'(ctx_i), int'(count_i));
      if (!commit_i && head_valid_i) begin
        if (lsq_pending_i && store_i)
          sph_tests_iso_pkg::probe_rob(int'(ctx_i), sph_tests_iso_pkg::ProbeHeadStore);
        else if (lsq_pending_i && mem_i)
          sph_tests_iso_pkg::probe_rob(int'(ctx_i), sph_tests_iso_pkg::ProbeHeadLoad);
        else if (xlu_pending_i)
          sph_tests_iso_pkg::probe_rob(int'(ctx_i), sph_tests_iso_pkg::ProbeHeadXlu);
        else if (lg_pending_i)
          sph_tests_iso_pkg::probe_rob(int'(ctx_i), sph_tests_iso_pkg::ProbeHeadLg);
        else sph_tests_iso_pkg::probe_rob(int'(ctx_i), sph_tests_iso_pkg::ProbeHeadOther);
      end
    end

endmodule

// Shared physical registers held per context, in flight and committed
module sph_iso_shared_probe
  import sph_pkg::*;
#(
    parameter int CountW = 6
) (
    input logic                          clk_i,
    input logic [NumCtx-1:0][CountW-1:0] held_i,
    input logic [NumCtx-1:0][CountW-1:0] committed_i
);

  always @(posedge clk_i)
    for (int c = 0; c < NumCtx; c++) begin
      sph_tests_iso_pkg::probe_shared_held[c] = int'(held_i[c]);
      sph_tests_iso_pkg::probe_shared_committed[c] = int'(committed_i[c]);
      if (int'(held_i[c]) > sph_tests_iso_pkg::probe_shared_peak[c])
        sph_tests_iso_pkg::probe_shared_peak[c] = int'(held_i[c]);
    end

endmodule

bind sph_issue_rename sph_iso_rename_probe u_iso_rename_probe (
    .clk_i      (clk_i),
    .candidate_i(candidate),
    .take_i     (crack_take_o),
    .rob_full_i (ctu_issue_rob_full_i),
    .xlu_ready_i(xlu_issue_ready_i),
    .crack_i    (crack_i),
    .rs_ok_i    (rs_ok),
    .preg_ok_i  (preg_ok),
    .sdb_ok_i   (sdb_ok),
    .outranked_i(outranked),
    .wait_i     (arb_wait & ~arb_req)
);

bind sph_issue_ctx sph_iso_issue_probe u_iso_issue_probe (
    .clk_i       (clk_i),
    .ctx_i       (Ctx),
    .core_valid_i(core_issue_valid_i),
    .core_ready_i(issue_core_ready_o),
    .iq_room_i   (iq_room),
    .desc_ready_i(desc_ready_i),
    .mem_opcode_i(dec_mem_opcode)
);

bind sph_ctu_rob sph_iso_rob_probe u_iso_rob_probe (
    .clk_i        (clk_i),
    .ctx_i        (ctx_i),
    .count_i      (count_q),
    .head_valid_i (head_valid),
    .commit_i     (rob_all_commit_o.valid),
    .lg_pending_i (head_state.lg_pending != '0),
    .lsq_pending_i(head_state.lsq_pending),
    .xlu_pending_i(head_state.xlu_pending),
    .store_i      (head_info.store),
    .mem_i        (head_info.mem)
);

module sph_iso_store_probe
  import sph_pkg::*;
(
    input logic                   clk_i,
    input logic [NumSdbSlots-1:0] valid_i,
    input logic [NumSdbSlots-1:0] committed_i,
    input ctx_t [NumSdbSlots-1:0] ctx_i
);

  // Count held and committed store data slots per context
  always @(posedge clk_i)
    if (sph_tests_iso_pkg::probe_counting) begin
      int held[NumCtx];
      int done[NumCtx];
      foreach (held[c]) begin
        held[c] = 0;
        done[c] = 0;
      end
      for (int s = 0; s < NumSdbSlots; s++) begin
        if (valid_i[s]) held[int'(ctx_i[s])]++;
        if (valid_i[s] && committed_i[s]) done[int'(ctx_i[s])]++;
      end
      foreach (held[c]) sph_tests_iso_pkg::probe_slots(c, held[c], done[c]);
    end

endmodule

module sph_iso_drain_probe
  import sph_pkg::*;
(
    input logic       clk_i,
    input ctx_t       ctx_i,
    input logic [4:0] state_i
);

  // Count the drain's cycles in each state
  always @(posedge clk_i)
    if (sph_tests_iso_pkg::probe_counting)
      sph_tests_iso_pkg::probe_drain(int'(ctx_i), int'(state_i));

endmodule

bind sph_lsq_sdb sph_iso_store_probe u_iso_store_probe (
    .clk_i      (clk_i),
    .valid_i    (valid_q),
    .committed_i(committed_q),
    .ctx_i      (ctx_q)
);

bind sph_lsq_drain sph_iso_drain_probe u_iso_drain_probe (
    .clk_i  (clk_i),
    .ctx_i  (ctx_i),
    .state_i(5'(state_q))
);

module sph_iso_tracker_probe
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic                             clk_i,
    input logic [NumCtx-1:0][RdTrkCntW-1:0] held_i,
    input logic [NumCtx-1:0]                req_i,
    input logic [NumCtx-1:0]                wait_i
);

  // Count read trackers held and cycles spent waiting for one, per context
  always @(posedge clk_i)
    if (sph_tests_iso_pkg::probe_counting) begin
      for (int c = 0; c < NumCtx; c++)
      sph_tests_iso_pkg::probe_trackers(c, int'(held_i[c]), wait_i[c]);
    end

endmodule

bind sph_lsq_rdport sph_iso_tracker_probe u_iso_tracker_probe (
    .clk_i (clk_i),
    .held_i(held_q),
    .req_i (ar_req),
    .wait_i(ar_wait)
);

module sph_iso_xlu_probe
  import sph_pkg::*;
(
    input logic              clk_i,
    input logic [NumCtx-1:0] stale_i
);

  // Count cycles with flushed work held in the cross-lane unit
  always @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) if (stale_i[c]) sph_tests_iso_pkg::probe_xlu_stale(c);
  end

endmodule

bind sph_xlu sph_iso_xlu_probe u_iso_xlu_probe (
    .clk_i  (clk_i),
    .stale_i(xlu_ctu_stale_o)
);

bind sph_issue_rename sph_iso_shared_probe #(
    .CountW(SharedCntW)
) u_iso_shared_probe (
    .clk_i      (clk_i),
    .held_i     (shared_count_q),
    .committed_i(commit_shared_count_q)
);
