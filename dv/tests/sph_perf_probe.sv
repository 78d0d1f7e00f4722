// Stage probes of the throughput loop

// Rename of context 0, and the window clock
module sph_perf_rename_probe
  import sph_pkg::*;
(
    input logic                      clk_i,
    input logic                      candidate_i,
    input logic                      take_i,
    input logic                      rob_full_i,
    input logic                      own_ok_i,
    input logic                      preg_ok_i,
    input logic                      rs_ok_i,
    input logic                      sdb_ok_i,
    input logic                      outranked_i,
    input op_e                       op_i,
    input logic [PrivRegsPerCtx-1:0] priv_free_i,
    input logic [               5:0] shared_count_i
);

  // Close each cycle once every probe has sampled it
  always @(negedge clk_i) sph_perf_pkg::close_cycle();

  always @(posedge clk_i) begin
    sph_perf_pkg::tick();
    sph_perf_pkg::add("rename: private registers free", $countones(priv_free_i));
    sph_perf_pkg::add("rename: shared registers held", shared_count_i);

    // Sort each cycle by what the head micro-op waits on
    if (!candidate_i) begin
      sph_perf_pkg::add("rename: no micro-op from decode");
    end else if (take_i) begin
      if (op_i == OpLoad) sph_perf_pkg::add("rename: load dispatched");
      else if (op_i == OpStore) sph_perf_pkg::add("rename: store dispatched");
      else sph_perf_pkg::add("rename: arithmetic dispatched");
    end else begin
      sph_perf_pkg::add("rename stall: any cause");
      if (rob_full_i) sph_perf_pkg::add("rename stall: ROB full");
      if (!own_ok_i && !rob_full_i) sph_perf_pkg::add("rename stall: cross-lane job");
      if (!preg_ok_i) sph_perf_pkg::add("rename stall: physical register");
      if (!rs_ok_i) sph_perf_pkg::add("rename stall: RS entry");
      if (!sdb_ok_i) sph_perf_pkg::add("rename stall: store data slot");
      if (outranked_i) sph_perf_pkg::add("rename stall: outranked on a shared pool");
      if (!rs_ok_i && (op_i == OpLoad)) sph_perf_pkg::add("rename stall: RS entry, load at head");
      if (!rs_ok_i && (op_i == OpStore)) sph_perf_pkg::add("rename stall: RS entry, store at head");
      if (!rs_ok_i && (op_i != OpLoad) && (op_i != OpStore)) begin
        sph_perf_pkg::add("rename stall: RS entry, arithmetic at head");
      end
    end
  end

endmodule

// Decode and instruction queue of context 0
module sph_perf_decode_probe
  import sph_pkg::*;
(
    input logic       clk_i,
    input int         ctx_i,
    input logic       core_valid_i,
    input logic       core_ready_i,
    input logic       iq_room_i,
    input logic       mem_opcode_i,
    input logic       desc_ready_i,
    input logic [4:0] iq_count_i
);

  always @(posedge clk_i) begin
    if (ctx_i == 0) begin
      sph_perf_pkg::budget("instruction queue", iq_count_i, IqEntries, !iq_room_i);
      sph_perf_pkg::add("decode: instruction queue entries", iq_count_i);
      if (!core_valid_i) sph_perf_pkg::add("decode: nothing offered by the core");
      if (core_valid_i && !core_ready_i) begin
        if (!iq_room_i) sph_perf_pkg::add("decode stall: instruction queue full");
        else if (mem_opcode_i && !desc_ready_i)
          sph_perf_pkg::add("decode stall: memory-order queue full");
        else sph_perf_pkg::add("decode stall: other");
      end
    end
  end

endmodule

// Reorder buffer of context 0
module sph_perf_rob_probe
  import sph_pkg::*;
(
    input logic       clk_i,
    input ctx_t       ctx_i,
    input logic [5:0] count_i
);

  always @(posedge clk_i) begin
    if (ctx_i == '0) begin
      sph_perf_pkg::budget("ROB", count_i, RobEntries, count_i == 6'(RobEntries));
      sph_perf_pkg::add("ROB: entries held", count_i);
    end
  end

endmodule

// Memory-order queues
module sph_perf_moq_probe
  import sph_pkg::*;
(
    input logic                  clk_i,
    input logic [MoqEntries-1:0] valid_i
);

  // Only context 0 runs, so every queue is counted
  always @(posedge clk_i) begin
    sph_perf_pkg::budget("memory-order queue", $countones(valid_i), MoqEntries, $countones(valid_i
                         ) == MoqEntries);
    sph_perf_pkg::add("memory-order queue: entries held", $countones(valid_i));
  end

endmodule

// Selects of one RS bank
module sph_perf_rs_probe
  import sph_pkg::*;
  import sph_rs_pkg::*;
(
    input logic                     clk_i,
    input lg_id_t                   lg_id_i,
    input logic     [RsEntries-1:0] valid_i,
    input rs_info_t [RsEntries-1:0] info_i,
    input logic                     op_valid_i,
    input logic                     op_ready_i,
    input logic                     xfer_valid_i,
    input logic                     xfer_ready_i,
    input logic                     load_valid_i,
    input logic                     load_ready_i,
    input ctx_cfg_t                 cfg_i,
    input logic                     issue_ready_i
);

  always @(posedge clk_i) begin
    int arith;
    int loads;
    int stores;
    int own;
    int limit;
    arith  = 0;
    loads  = 0;
    stores = 0;
    own    = 0;
    for (int i = 0; i < RsEntries; i++) begin
      if (valid_i[i] && (info_i[i].ctx == '0)) own++;
      if (valid_i[i] && (info_i[i].kind == KindArith)) arith++;
      if (valid_i[i] && (info_i[i].kind == KindLoad)) loads++;
      if (valid_i[i] && (info_i[i].kind == KindStore)) stores++;
    end

    // Count context 0 per bank, and every bank's FMA pipe
    limit = int'(cfg_i.rs_min) + int'(cfg_i.rs_cap);
    sph_perf_pkg::budget("RS entries", own, limit, !issue_ready_i, 1.0 / NumLg);
    sph_perf_pkg::fma_pipe(op_valid_i && op_ready_i);

    // Sum over the banks, so divide by the bank count
    sph_perf_pkg::add("RS, all banks: arithmetic entries", arith);
    sph_perf_pkg::add("RS, all banks: load entries", loads);
    sph_perf_pkg::add("RS, all banks: store entries", stores);
    if (op_valid_i && op_ready_i) sph_perf_pkg::add("RS, all banks: arithmetic rows issued");
    if (op_valid_i && !op_ready_i)
      sph_perf_pkg::add("RS, all banks: arithmetic row held by the lanes");
    if (!op_valid_i && (arith > 0))
      sph_perf_pkg::add("RS, all banks: select idle, entries wait on operands");
    if (!op_valid_i && (arith == 0))
      sph_perf_pkg::add("RS, all banks: select idle, no arithmetic entry");
    if (xfer_valid_i && xfer_ready_i) sph_perf_pkg::add("RS, all banks: store rows issued");
    if (xfer_valid_i && !xfer_ready_i)
      sph_perf_pkg::add("RS, all banks: store row held by the lanes");
    if (load_valid_i && load_ready_i) sph_perf_pkg::add("RS, all banks: load rows issued");
  end

endmodule

// Read trackers and return path of one port
module sph_perf_rdport_probe
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic                     clk_i,
    input logic     [RdTrkCntW-1:0] held_i,
    input logic                     rq_valid_i,
    input logic                     ar_wait_i,
    input logic                     rq_early_i,
    input logic                     ar_fire_i,
    input logic                     r_fire_i,
    input logic                     line_waits_i,
    input logic                     xb_take_i,
    input vrf_wr_t  [    NumLg-1:0] wr_i,
    input logic     [    NumLg-1:0] wr_ready_i,
    input ctx_cfg_t                 cfg_i
);

  always @(posedge clk_i) begin
    logic held;
    int   limit;
    held = 1'b0;
    for (int g = 0; g < NumLg; g++) if (wr_i[g].valid && !wr_ready_i[g]) held = 1'b1;
    // Count the early-load limit as full, the last 8 of the minimum being for dispatched loads
    limit = int'(cfg_i.rdtrk_min) + int'(cfg_i.rdtrk_cap);
    sph_perf_pkg::budget("read trackers", held_i, limit, int'(held_i) + 9 > limit, 1.0 / NumPorts);
    sph_perf_pkg::add("read ports: trackers held", held_i);
    sph_perf_pkg::add("read ports: AR", ar_fire_i);
    sph_perf_pkg::add("read ports: R beats", r_fire_i);
    if (!rq_valid_i) sph_perf_pkg::add("read ports: no request queued");
    if (ar_wait_i && rq_early_i) sph_perf_pkg::add("read ports: early request waits for a tracker");
    if (ar_wait_i && !rq_early_i)
      sph_perf_pkg::add("read ports: dispatched request waits for a tracker");
    if (line_waits_i) sph_perf_pkg::add("read ports: returned line waits for dispatch");
    sph_perf_pkg::add("read ports: lines to the crossbar", xb_take_i);
    if (held) sph_perf_pkg::add("read ports: row slice held by a lane group");
  end

endmodule

// Write trackers and staging of one port
module sph_perf_wrport_probe
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic                     clk_i,
    input logic     [WrTrkCntW-1:0] held_i,
    input logic                     offer_i,
    input logic                     grant_i,
    input logic                     hold_i,
    input logic                     can_take_i,
    input logic                     aw_fire_i,
    input logic                     w_fire_i,
    input logic                     b_fire_i,
    input ctx_cfg_t                 cfg_i
);

  always @(posedge clk_i) begin
    int limit;
    limit = int'(cfg_i.wrtrk_min) + int'(cfg_i.wrtrk_cap);
    sph_perf_pkg::budget("write trackers", held_i, limit, int'(held_i) >= limit, 1.0 / NumPorts);
    sph_perf_pkg::add("write ports: trackers held", held_i);
    sph_perf_pkg::add("write ports: AW", aw_fire_i);
    sph_perf_pkg::add("write ports: W beats", w_fire_i);
    sph_perf_pkg::add("write ports: B", b_fire_i);
    if (offer_i && grant_i) sph_perf_pkg::add("write ports: burst taken");
    if (!offer_i) sph_perf_pkg::add("write ports: no burst offered");
    if (offer_i && !grant_i && hold_i) sph_perf_pkg::add("write ports: offer held by an overlap");
    if (offer_i && !grant_i && !can_take_i)
      sph_perf_pkg::add("write ports: offer waits for staging");
  end

endmodule

// Store data buffer of context 0
module sph_perf_sdb_probe
  import sph_pkg::*;
(
    input logic                       clk_i,
    input logic     [NumSdbSlots-1:0] valid_i,
    input ctx_t     [NumSdbSlots-1:0] ctx_i,
    input logic     [            2:0] credit_i,
    input ctx_cfg_t                   cfg_i
);

  always @(posedge clk_i) begin
    int held;
    int limit;
    held  = 0;
    limit = int'(cfg_i.sdb_min) + int'(cfg_i.sdb_cap);
    for (int s = 0; s < NumSdbSlots; s++) if (valid_i[s] && (ctx_i[s] == '0)) held++;
    sph_perf_pkg::budget("store data buffer", held, limit, credit_i == '0);
  end

endmodule

// Store drain of context 0
module sph_perf_drain_probe
  import sph_pkg::*;
(
    input logic clk_i,
    input ctx_t ctx_i,
    input int   state_i,
    input logic rd_req_i,
    input logic rd_gnt_i,
    input logic asm_wait_i
);

  string names[] = '{
      "idle",
      "empty",
      "unit read",
      "unit last",
      "strided init",
      "strided base",
      "strided step",
      "groups"
  };

  always @(posedge clk_i) begin
    if (ctx_i == '0) begin
      if (state_i < names.size()) sph_perf_pkg::add({"store drain: ", names[state_i]});
      if (rd_req_i && !rd_gnt_i) sph_perf_pkg::add("store drain: buffer read refused");
      if (asm_wait_i) sph_perf_pkg::add("store drain: burst waits for its offer queue");
    end
  end

endmodule

bind sph_issue_rename sph_perf_rename_probe u_perf_rename_probe (
    .clk_i         (clk_i),
    .candidate_i   (candidate[0]),
    .take_i        (crack_take_o[0]),
    .rob_full_i    (ctu_issue_rob_full_i[0]),
    .own_ok_i      (own_ok[0]),
    .preg_ok_i     (preg_ok[0]),
    .rs_ok_i       (rs_ok[0]),
    .sdb_ok_i      (sdb_ok[0]),
    .outranked_i   (outranked[0]),
    .op_i          (crack_i[0].op),
    .priv_free_i   (priv_free_q[0]),
    .shared_count_i(6'(shared_count_q[0]))
);

bind sph_issue_ctx sph_perf_decode_probe u_perf_decode_probe (
    .clk_i       (clk_i),
    .ctx_i       (Ctx),
    .core_valid_i(core_issue_valid_i),
    .core_ready_i(issue_core_ready_o),
    .iq_room_i   (iq_room),
    .mem_opcode_i(dec_mem_opcode),
    .desc_ready_i(desc_ready_i),
    .iq_count_i  (5'(iq_count_q))
);

bind sph_ctu_rob sph_perf_rob_probe u_perf_rob_probe (
    .clk_i  (clk_i),
    .ctx_i  (ctx_i),
    .count_i(6'(count_q))
);

bind sph_lsq_moq sph_perf_moq_probe u_perf_moq_probe (
    .clk_i  (clk_i),
    .valid_i(valid_q)
);

bind sph_rs_bank sph_perf_rs_probe u_perf_rs_probe (
    .clk_i        (clk_i),
    .lg_id_i      (lg_id_i),
    .valid_i      (entry_valid),
    .info_i       (entry_info),
    .op_valid_i   (rs_lg_op_o.valid),
    .op_ready_i   (lg_rs_op_ready_i),
    .xfer_valid_i (rs_lg_xfer_o.valid),
    .xfer_ready_i (lg_rs_xfer_ready_i),
    .load_valid_i (rs_lg_load_o.valid),
    .load_ready_i (lg_rs_load_ready_i),
    .cfg_i        (cfg_all_ctx_i[0]),
    .issue_ready_i(rs_issue_ready_o[0])
);

bind sph_lsq_rdport sph_perf_rdport_probe u_perf_rdport_probe (
    .clk_i       (clk_i),
    .held_i      (held_q[0]),
    .rq_valid_i  (rq_valid[0]),
    .ar_wait_i   (ar_wait[0]),
    .rq_early_i  (rq_early[0]),
    .ar_fire_i   (ar_valid_o && ar_ready_i),
    .r_fire_i    (r_valid_i && r_ready_o),
    .line_waits_i(cur_valid[0] && !cur_stale[0] && !look_info_i[0].disp),
    .xb_take_i   (xb_take),
    .wr_i        (wr_o),
    .wr_ready_i  (wr_ready_i),
    .cfg_i       (cfg_i[0])
);

bind sph_lsq_wrport sph_perf_wrport_probe u_perf_wrport_probe (
    .clk_i     (clk_i),
    .held_i    (held_q[0]),
    .offer_i   (offer_valid_i[0]),
    .grant_i   (arb_grant[0]),
    .hold_i    (hold[0]),
    .can_take_i(can_take),
    .aw_fire_i (aw_valid_o && aw_ready_i),
    .w_fire_i  (w_valid_o && w_ready_i),
    .b_fire_i  (b_valid_i && b_ready_o),
    .cfg_i     (cfg_i[0])
);

bind sph_lsq_drain sph_perf_drain_probe u_perf_drain_probe (
    .clk_i     (clk_i),
    .ctx_i     (ctx_i),
    .state_i   (int'(state_q)),
    .rd_req_i  (rd_req_o),
    .rd_gnt_i  (rd_gnt_i),
    .asm_wait_i(asm_blocked)
);

bind sph_lsq_sdb sph_perf_sdb_probe u_perf_sdb_probe (
    .clk_i   (clk_i),
    .valid_i (valid_q),
    .ctx_i   (ctx_q),
    .credit_i(credit_o[0]),
    .cfg_i   (cfg_i[0])
);
