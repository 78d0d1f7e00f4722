// Issue unit assertions

module sph_issue_check
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Core issue channels
    input logic        [NumCtx-1:0] core_issue_valid_i,
    input core_issue_t [NumCtx-1:0] core_issue_i,
    input logic        [NumCtx-1:0] issue_core_ready_i,
    input logic        [NumCtx-1:0] issue_desc_valid_i,
    input logic        [NumCtx-1:0] desc_ready_i,
    input flush_t                   flush_i,
    input logic        [NumCtx-1:0] trap_ack_i,

    // Dispatch
    input logic                                 alloc_valid_i,
    input ctx_t                                 alloc_ctx_i,
    input logic                                 alloc_wait_lsq_i,
    input logic                                 alloc_wait_lg_i,
    input ctx_t                                 uop_ctx_i,
    input uop_t                                 uop_i,
    input logic                                 uop_store_i,
    input logic                                 rs_valid_i,
    input logic                                 lsq_valid_i,
    input logic                                 xlu_valid_i,
    input preg_alloc_t                          lg_alloc_i,
    input logic        [ NumLg-1:0][NumCtx-1:0] rs_ready_i,
    input logic        [NumCtx-1:0]             rob_full_i,
    input logic        [NumCtx-1:0]             xlu_ready_i,
    input logic        [NumCtx-1:0][       2:0] sdb_credit_i,

    // Grant at rename, one cycle ahead of the receivers
    input logic  grant_valid_i,
    input ctx_t  grant_ctx_i,
    input logic  grant_rs_i,
    input logic  grant_xlu_i,
    input logic  grant_store_i,
    input logic  grant_alloc_i,
    input preg_t grant_preg_i,

    // Copy micro-ops
    input logic [NumCtx-1:0] copy_ready_i,
    input logic [NumCtx-1:0] copy_grant_i,
    input logic [NumCtx-1:0] copy_enable_i,

    // Rename state
    input logic [NumCtx-1:0] take_i,
    input preg_t [NumCtx-1:0][NumArchRegs-1:0] rat_i,
    input logic [NumCtx-1:0][PrivRegsPerCtx-1:0] priv_free_i,
    input logic [NumSharedRegs-1:0] shared_free_i,
    input logic [NumCtx-1:0][NumSharedRegs-1:0] own_shared_i
);

  // Expand the free lists over every register
  logic [NumPregs-1:0] free_all;

  always_comb begin
    free_all = '0;
    for (int c = 0; c < NumCtx; c++) begin
      free_all[c*PrivRegsPerCtx+:PrivRegsPerCtx] = priv_free_i[c];
    end
    free_all[SharedBase+:NumSharedRegs] = shared_free_i;
  end

  // Find free registers that a map still names
  logic mapped_free;
  logic alloc_mapped;
  logic shared_overlap;
  logic shared_orphan;
  logic foreign_map;
  logic [NumSharedRegs-1:0] shared_owned;

  always_comb begin
    mapped_free = 1'b0;
    alloc_mapped = 1'b0;
    shared_overlap = 1'b0;
    foreign_map = 1'b0;
    shared_owned = shared_free_i;
    for (int c = 0; c < NumCtx; c++) begin
      for (int v = 0; v < NumArchRegs; v++) begin
        mapped_free  = mapped_free || free_all[rat_i[c][v]];
        alloc_mapped = alloc_mapped || (rat_i[c][v] == grant_preg_i);

        // A map names only its own private registers and shared ones it owns
        if (rat_i[c][v] >= preg_t'(SharedBase)) begin
          foreign_map = foreign_map || !own_shared_i[c][rat_i[c][v]-preg_t'(SharedBase)];
        end else begin
          foreign_map = foreign_map || (rat_i[c][v] < preg_t'(c * PrivRegsPerCtx)) ||
              (rat_i[c][v] >= preg_t'((c + 1) * PrivRegsPerCtx));
        end
      end
      shared_overlap = shared_overlap || |(own_shared_i[c] & shared_free_i);
      shared_owned   = shared_owned | own_shared_i[c];
      for (int d = c + 1; d < NumCtx; d++) begin
        shared_overlap = shared_overlap || |(own_shared_i[c] & own_shared_i[d]);
      end
    end
    shared_orphan = !(&shared_owned);
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // One dispatch per cycle
  assert property ($onehot0(take_i))
  else $error("more than one context dispatched");

  assert property ((rs_valid_i || lsq_valid_i || xlu_valid_i || lg_alloc_i.valid) |-> alloc_valid_i)
  else $error("receiver valid without a ROB allocation");

  assert property (alloc_valid_i |-> (uop_ctx_i == alloc_ctx_i))
  else $error("dispatch stage holds two contexts");

  // Grant only into ready receivers, whose readiness already counts the staged micro-op
  assert property (grant_valid_i |-> !rob_full_i[grant_ctx_i])
  else $error("grant into a full ROB");

  for (genvar g = 0; g < NumLg; g++) begin : gen_rs
    assert property ((grant_valid_i && grant_rs_i) |-> rs_ready_i[g][grant_ctx_i])
    else $error("grant into a full RS bank");
  end

  assert property ((grant_valid_i && grant_xlu_i) |-> xlu_ready_i[grant_ctx_i])
  else $error("grant into a busy XLU");

  assert property ((grant_valid_i && grant_store_i) |-> (sdb_credit_i[grant_ctx_i] != '0))
  else $error("store granted without a store data slot");

  // The stage passes on exactly what was granted
  assert property (grant_valid_i |=> alloc_valid_i && (alloc_ctx_i == $past(grant_ctx_i)))
  else $error("granted micro-op lost on the dispatch stage");

  assert property (!grant_valid_i |=> !alloc_valid_i)
  else $error("dispatch stage valid without a grant");

  assert property (grant_valid_i && grant_store_i |=> lsq_valid_i && uop_store_i)
  else $error("granted store not passed to the load-store queue");

  // Operand roles of the arithmetic classes
  logic uop_accumulate;
  logic uop_unary;

  assign uop_accumulate = uop_i.op inside {OpMacc, OpNmsac, OpMadd, OpNmsub, OpFmacc, OpFnmacc,
                                           OpFmsac, OpFnmsac, OpFmadd, OpFnmadd, OpFmsub, OpFnmsub};
  assign uop_unary = uop_i.op inside {OpFclass, OpFcvtXuF, OpFcvtXF, OpFcvtRtzXuF, OpFcvtRtzXF,
                                      OpFcvtFXu, OpFcvtFX};

  assert property ((rs_valid_i && uop_accumulate) |-> (uop_i.vs3_valid && (uop_i.vs3 == uop_i.old_vd)))
  else $error("multiply-add dispatched without its accumulator");

  assert property ((rs_valid_i && (uop_i.op inside {OpMv, OpId})) |-> !uop_i.vs2_valid)
  else $error("move or index dispatched with a vs2 source");

  assert property ((rs_valid_i && (uop_i.op == OpMv)) |-> !uop_i.masked)
  else $error("masked move dispatched");

  assert property ((rs_valid_i && (uop_i.op == OpId)) |-> !uop_i.vs1_valid)
  else $error("index dispatched with a vs1 source");

  assert property ((rs_valid_i && uop_unary) |-> (uop_i.vs2_valid && !uop_i.vs1_valid))
  else $error("unary FP operation dispatched with the wrong sources");

  assert property ((rs_valid_i && (uop_i.fu inside {FuFma, FuFmisc})) |-> (uop_i.frm <= 3'd4))
  else $error("FP operation dispatched with a reserved rounding mode");

  // Allocate only free registers, and only once
  assert property (grant_alloc_i |-> free_all[grant_preg_i] && !alloc_mapped)
  else $error("allocated register was not free");

  assert property (grant_alloc_i |=> !free_all[$past(grant_preg_i)])
  else $error("allocated register still free");

  assert property (grant_alloc_i |=> lg_alloc_i.valid && (lg_alloc_i.preg == $past(grant_preg_i)))
  else $error("allocated register not sent to the lane groups");

  // Every physical register has exactly one owner
  assert property (!mapped_free)
  else $error("free list holds a mapped register");

  assert property (!shared_overlap)
  else $error("shared register has two owners");

  assert property (!shared_orphan)
  else $error("shared register neither free nor owned");

  assert property (!foreign_map)
  else $error("map names a register that its context does not own");

  // Copies come from enabled contexts only
  assert property ((copy_grant_i & ~copy_enable_i) == '0)
  else $error("copy micro-op sent by a disabled context");

  // Serve a ready copy within one copy slot per context
  localparam int CopyWaitMax = 8 * NumCtx;

  logic [NumCtx-1:0][$clog2(CopyWaitMax+1)-1:0] copy_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_wait_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (copy_ready_i[c] && !copy_grant_i[c]) copy_wait_q[c] <= copy_wait_q[c] + 1'b1;
        else copy_wait_q[c] <= '0;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_copy
    assert property (int'(copy_wait_q[c]) < CopyWaitMax)
    else $error("ready copy micro-op passed over for too many cycles");
  end

  // Core issue channel protocol
  // Between a trap and its acknowledge the core may withdraw an offer, so the hold rule is off there.
  logic [NumCtx-1:0] trap_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trap_wait_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (flush_i.valid && (flush_i.ctx == ctx_t'(c))) trap_wait_q[c] <= 1'b1;
        else if (trap_ack_i[c]) trap_wait_q[c] <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_core
    assert property ((core_issue_valid_i[c] && !issue_core_ready_i[c] && !trap_wait_q[c] &&
                      !(flush_i.valid && (flush_i.ctx == ctx_t'(c)))) |=>
                     (core_issue_valid_i[c] && $stable(
        core_issue_i[c]
    )))
    else $error("issue payload changed before acceptance");

    assert property (issue_desc_valid_i[c] |->
                     (desc_ready_i[c] && core_issue_valid_i[c] && issue_core_ready_i[c]))
    else $error("descriptor sent outside an acceptance");
  end

  // Commit waits for every unit that reports a dispatched micro-op
  a_lsq_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lsq_valid_i && (uop_i.op != sph_pkg::OpFence)) |-> alloc_valid_i && alloc_wait_lsq_i)
  else $error("memory micro-op allocated without waiting for the load-store queue");

  a_lg_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rs_valid_i && (uop_i.op != sph_pkg::OpStore)) |-> alloc_valid_i && alloc_wait_lg_i)
  else $error("lane-group micro-op allocated without waiting for the lane groups");

endmodule

bind sph_issue sph_issue_check u_issue_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .core_issue_valid_i(core_issue_valid_i),
    .core_issue_i      (core_issue_i),
    .issue_core_ready_i(issue_core_ready_o),
    .issue_desc_valid_i(issue_lsq_desc_valid_o),
    .desc_ready_i      (lsq_issue_desc_ready_i),
    .flush_i           (ctu_all_flush_i),
    .trap_ack_i        (core_issue_trap_ack_i),
    .alloc_valid_i     (issue_ctu_alloc_o.valid),
    .alloc_ctx_i       (issue_ctu_alloc_o.ctx),
    .alloc_wait_lsq_i  (issue_ctu_alloc_o.wait_lsq),
    .alloc_wait_lg_i   (issue_ctu_alloc_o.wait_lg),
    .uop_ctx_i         (issue_all_uop_o.ctx),
    .uop_i             (issue_all_uop_o),
    .uop_store_i       (issue_all_uop_o.op == sph_pkg::OpStore),
    .rs_valid_i        (issue_rs_valid_o),
    .lsq_valid_i       (issue_lsq_valid_o),
    .xlu_valid_i       (issue_xlu_valid_o),
    .lg_alloc_i        (issue_lg_alloc_o),
    .rs_ready_i        (rs_issue_ready_i),
    .rob_full_i        (ctu_issue_rob_full_i),
    .xlu_ready_i       (xlu_issue_ready_i),
    .sdb_credit_i      (lsq_issue_sdb_credit_i),
    .grant_valid_i     (u_rename.dispatch_live || u_rename.copy_live),
    .grant_ctx_i       (u_rename.copy_live ? u_rename.copy_ctx : u_rename.sel_ctx),
    .grant_rs_i        (u_rename.copy_live || u_rename.sel.to_rs),
    .grant_xlu_i       (!u_rename.copy_live && u_rename.sel.to_xlu),
    .grant_store_i     (!u_rename.copy_live && u_rename.sel.store),
    .grant_alloc_i     (u_rename.copy_live || (u_rename.dispatch_live && u_rename.sel.vd_valid)),
    .grant_preg_i      (u_rename.copy_live ? u_rename.new_vd[u_rename.copy_ctx] : u_rename.sel_vd),
    .copy_ready_i      (u_rename.copy_req),
    .copy_grant_i      (u_rename.copy_grant),
    .copy_enable_i     (u_rename.enable_q),
    .take_i            (crack_take),
    .rat_i             (u_rename.rat_q),
    .priv_free_i       (u_rename.priv_free_q),
    .shared_free_i     (u_rename.shared_free_q),
    .own_shared_i      (u_rename.own_shared_q)
);
