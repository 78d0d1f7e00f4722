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

  always_comb begin
    mapped_free = 1'b0;
    alloc_mapped = 1'b0;
    shared_overlap = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      for (int v = 0; v < NumArchRegs; v++) begin
        mapped_free  = mapped_free || free_all[rat_i[c][v]];
        alloc_mapped = alloc_mapped || (rat_i[c][v] == lg_alloc_i.preg);
      end
      shared_overlap = shared_overlap || |(own_shared_i[c] & shared_free_i);
      for (int d = c + 1; d < NumCtx; d++) begin
        shared_overlap = shared_overlap || |(own_shared_i[c] & own_shared_i[d]);
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // One dispatch per cycle
  assert property ($onehot0(take_i))
  else $error("more than one context dispatched");

  assert property ((rs_valid_i || lsq_valid_i || xlu_valid_i || lg_alloc_i.valid) |-> alloc_valid_i)
  else $error("receiver valid without a ROB allocation");

  // Dispatch only into ready receivers
  assert property (alloc_valid_i |-> !rob_full_i[alloc_ctx_i])
  else $error("dispatch into a full ROB");

  for (genvar g = 0; g < NumLg; g++) begin : gen_rs
    assert property (rs_valid_i |-> rs_ready_i[g][uop_ctx_i])
    else $error("dispatch into a full RS bank");
  end

  assert property (xlu_valid_i |-> xlu_ready_i[uop_ctx_i])
  else $error("dispatch into a busy XLU");

  assert property ((lsq_valid_i && uop_store_i) |-> (sdb_credit_i[uop_ctx_i] != '0))
  else $error("store dispatched without a store data slot");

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
  assert property (lg_alloc_i.valid |-> free_all[lg_alloc_i.preg] && !alloc_mapped)
  else $error("allocated register was not free");

  assert property (lg_alloc_i.valid |=> !free_all[$past(lg_alloc_i.preg)])
  else $error("allocated register still free");

  assert property (!mapped_free)
  else $error("free list holds a mapped register");

  assert property (!shared_overlap)
  else $error("shared register has two owners");

  // Core issue channel protocol
  for (genvar c = 0; c < NumCtx; c++) begin : gen_core
    assert property ((core_issue_valid_i[c] && !issue_core_ready_i[c]) |=>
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
    .take_i            (crack_take),
    .rat_i             (u_rename.rat_q),
    .priv_free_i       (u_rename.priv_free_q),
    .shared_free_i     (u_rename.shared_free_q),
    .own_shared_i      (u_rename.own_shared_q)
);
