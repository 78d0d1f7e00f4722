// Reorder buffer of one context

module sph_ctu_rob
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ctx_t ctx_i,

    // Allocation
    input  rob_alloc_t issue_rob_alloc_i,
    output rob_idx_t   rob_issue_tail_o,
    output logic       rob_issue_full_o,

    // Completion reports
    input lg_done_t   [   NumLg-1:0] lg_rob_done_i,
    input lsq_done_t                 lsq_rob_done_i,
    input xlu_done_t                 xlu_rob_done_i,
    input store_err_t [NumPorts-1:0] lsq_rob_store_err_i,

    // Trap and flush
    output logic   rob_ctu_trap_req_o,
    output flush_t rob_ctu_flush_o,
    input  logic   ctu_rob_flush_grant_i,
    output epoch_t rob_all_epoch_o,

    // Commit
    output commit_t                rob_all_commit_o,
    output logic    [ElemOpsW-1:0] rob_cfg_elem_ops_o,

    // Completion channel
    output logic       rob_core_cmpl_valid_o,
    output core_cmpl_t rob_core_cmpl_o,
    input  logic       core_rob_cmpl_ready_i
);

  localparam int LgCntW = $clog2(NumLg + 1);
  localparam int CountW = RobW + 1;
  localparam int RespSlots = 2;

  // Written at allocation only
  typedef struct packed {
    logic last;
    logic [CoreTagW-1:0] tag;
    logic vd_valid;
    areg_t arch_vd;
    preg_t vd;
    preg_t old_vd;
    logic store;
    logic mem;
    logic vset;
    logic fof;
    vtype_t vtype;
    logic vill;
    vl_t vl;
    logic vstart_write;
    vstart_t vstart_next;
    logic has_scalar;
    logic [ElemOpsW-1:0] elem_ops;
  } rob_info_t;

  // Updated by completion reports
  typedef struct packed {
    logic [LgCntW-1:0] lg_pending;
    logic lsq_pending;
    logic xlu_pending;
    fflags_t fflags;
    logic trap;
    logic mem_fault;
    cause_t cause;
    vstart_t vstart;
    xlen_t scalar;
  } rob_state_t;

  rob_info_t [RobEntries-1:0] info_q;
  rob_state_t [RobEntries-1:0] state_q;
  rob_state_t [RobEntries-1:0] state_d;
  logic [RobEntries-1:0] info_en;
  logic [RobEntries-1:0] state_en;

  rob_idx_t head_q;
  rob_idx_t head_d;
  rob_idx_t tail_q;
  rob_idx_t tail_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic full_q;
  logic almost_full_q;
  logic in_flight;
  logic ptr_en;
  epoch_t epoch_q;

  rob_info_t info_new;
  rob_state_t state_new;
  rob_info_t head_info;
  rob_state_t head_state;
  logic alloc_en;
  logic head_valid;
  logic head_complete;
  logic resp_space;
  logic trap_req;
  logic flush_en;
  logic commit_en;
  logic fault_commit;

  // Trap held for one cycle after the faulting micro-op commits
  logic trap_pend_q;
  logic [CoreTagW-1:0] trap_tag_q;
  cause_t trap_cause_q;
  vstart_t trap_vstart_q;

  // Committed configuration
  vtype_t vtype_q;
  logic vill_q;
  vl_t vl_q;
  logic vset_en;
  vstart_t vstart_q;
  logic vstart_en;
  vstart_t flush_vstart;

  // Response accrual
  fflags_t fflags_acc_q;
  fflags_t fflags_acc_d;
  logic fflags_acc_en;
  logic store_err_q;
  logic store_err_d;
  logic store_err_hit;

  // Response queue
  core_cmpl_t resp_new;
  logic resp_push;
  logic resp_pop;
  core_cmpl_t [RespSlots-1:0] resp_q;
  core_cmpl_t [RespSlots-1:0] resp_d;
  logic [RespSlots-1:0] resp_en;
  logic [1:0] resp_count_q;
  logic [1:0] resp_count_d;

  // Accept allocations
  assign in_flight = issue_rob_alloc_i.valid && (issue_rob_alloc_i.ctx == ctx_i);
  assign alloc_en  = in_flight && !flush_en && (issue_rob_alloc_i.epoch == epoch_q);

  always_comb begin
    info_new = '{
        last: issue_rob_alloc_i.last,
        tag: issue_rob_alloc_i.tag,
        vd_valid: issue_rob_alloc_i.vd_valid,
        arch_vd: issue_rob_alloc_i.arch_vd,
        vd: issue_rob_alloc_i.vd,
        old_vd: issue_rob_alloc_i.old_vd,
        store: issue_rob_alloc_i.store,
        mem: issue_rob_alloc_i.mem,
        vset: issue_rob_alloc_i.vset,
        fof: issue_rob_alloc_i.fof,
        vtype: issue_rob_alloc_i.vtype,
        vill: issue_rob_alloc_i.vill,
        vl: issue_rob_alloc_i.vl,
        vstart_write: issue_rob_alloc_i.vstart_write,
        vstart_next: issue_rob_alloc_i.vstart_next,
        has_scalar: issue_rob_alloc_i.has_scalar,
        elem_ops: issue_rob_alloc_i.elem_ops
    };
    state_new = '{
        lg_pending: issue_rob_alloc_i.wait_lg ? LgCntW'(NumLg) : '0,
        lsq_pending: issue_rob_alloc_i.wait_lsq,
        xlu_pending: issue_rob_alloc_i.wait_xlu,
        fflags: '0,
        trap: issue_rob_alloc_i.trap,
        mem_fault: 1'b0,
        cause: issue_rob_alloc_i.cause,
        vstart: '0,
        scalar: issue_rob_alloc_i.has_scalar ? issue_rob_alloc_i.scalar : '0
    };
  end

  // Apply completion reports
  always_comb begin
    for (int e = 0; e < RobEntries; e++) begin
      logic [LgCntW-1:0] lg_hits;
      fflags_t lg_fflags;
      logic lsq_hit;
      logic xlu_hit;

      lg_hits   = '0;
      lg_fflags = '0;
      for (int g = 0; g < NumLg; g++) begin
        if (lg_rob_done_i[g].valid && (lg_rob_done_i[g].ctx == ctx_i) &&
            (lg_rob_done_i[g].epoch == epoch_q) && (lg_rob_done_i[g].rob == rob_idx_t'(e))) begin
          lg_hits   = lg_hits + LgCntW'(1);
          lg_fflags = lg_fflags | lg_rob_done_i[g].fflags;
        end
      end
      lsq_hit = lsq_rob_done_i.valid && (lsq_rob_done_i.ctx == ctx_i) &&
          (lsq_rob_done_i.epoch == epoch_q) && (lsq_rob_done_i.rob == rob_idx_t'(e));
      xlu_hit = xlu_rob_done_i.valid && (xlu_rob_done_i.ctx == ctx_i) &&
          (xlu_rob_done_i.epoch == epoch_q) && (xlu_rob_done_i.rob == rob_idx_t'(e));

      state_d[e] = state_q[e];
      state_d[e].lg_pending = state_q[e].lg_pending - lg_hits;
      state_d[e].fflags = state_q[e].fflags | lg_fflags;
      if (lsq_hit) begin
        state_d[e].lsq_pending = 1'b0;
        if (lsq_rob_done_i.fault) begin
          state_d[e].trap = 1'b1;
          state_d[e].mem_fault = 1'b1;
          state_d[e].cause = lsq_rob_done_i.cause;
          state_d[e].vstart = lsq_rob_done_i.fault_elem;
        end
      end
      // Take the scalar only from a report the entry waits for, because mask jobs may report too
      if (xlu_hit && state_q[e].xlu_pending) begin
        state_d[e].xlu_pending = 1'b0;
        state_d[e].fflags = state_d[e].fflags | xlu_rob_done_i.fflags;
        if (!info_q[e].has_scalar) begin
          state_d[e].scalar = xlu_rob_done_i.scalar;
        end
      end

      info_en[e]  = alloc_en && (tail_q == rob_idx_t'(e));
      state_en[e] = info_en[e] || (lg_hits != '0) || lsq_hit || xlu_hit;
      if (info_en[e]) begin
        state_d[e] = state_new;
      end
    end
  end

  // Store entries
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < RobEntries; e++) begin
      if (info_en[e]) info_q[e] <= info_new;
      if (state_en[e]) state_q[e] <= state_d[e];
    end
  end

  // Examine the head
  assign head_info = info_q[head_q];
  assign head_state = state_q[head_q];
  assign head_valid = (count_q != '0);
  assign head_complete = head_valid && (head_state.lg_pending == '0) &&
      !head_state.lsq_pending && !head_state.xlu_pending;
  assign resp_space = (resp_count_q != 2'(RespSlots));

  // Trap or commit the head
  // A memory fault first commits its micro-op, whose elements below the fault are written and
  // the rest copied from the old destination, and traps in the next cycle.
  assign fault_commit = head_complete && head_state.mem_fault && !trap_pend_q && resp_space;
  assign trap_req = resp_space &&
      (trap_pend_q || (head_complete && head_state.trap && !head_state.mem_fault));
  assign flush_en = trap_req && ctu_rob_flush_grant_i;
  assign commit_en = fault_commit ||
      (head_complete && !head_state.trap && !trap_pend_q && (!head_info.last || resp_space));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trap_pend_q <= 1'b0;
    end else if (fault_commit || flush_en) begin
      trap_pend_q <= fault_commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_commit) begin
      trap_tag_q    <= head_info.tag;
      trap_cause_q  <= head_state.cause;
      trap_vstart_q <= head_state.vstart;
    end
  end

  // Advance pointers
  always_comb begin
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    if (flush_en) begin
      head_d  = tail_q;
      count_d = '0;
    end else begin
      head_d  = head_q + rob_idx_t'(commit_en);
      tail_d  = tail_q + rob_idx_t'(alloc_en);
      count_d = count_q + CountW'(alloc_en) - CountW'(commit_en);
    end
  end

  assign ptr_en = flush_en || alloc_en || commit_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
      almost_full_q <= 1'b0;
    end else if (ptr_en) begin
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      full_q <= (count_d == CountW'(RobEntries));
      almost_full_q <= (count_d == CountW'(RobEntries - 1));
    end
  end

  // Advance the epoch on a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (flush_en) begin
      epoch_q <= epoch_q + epoch_t'(1);
    end
  end

  // Track committed configuration
  assign vset_en   = commit_en && head_info.vset;
  assign vstart_en = (commit_en && head_info.vstart_write) || flush_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtype_q <= '0;
      vill_q  <= 1'b1;
      vl_q    <= '0;
    end else if (vset_en) begin
      vtype_q <= head_info.vtype;
      vill_q  <= head_info.vill;
      vl_q    <= head_info.vl;
    end
  end

  // An illegal instruction leaves vstart as the last CSR write or trap set it
  assign flush_vstart = trap_pend_q ? trap_vstart_q : vstart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vstart_q <= '0;
    end else if (vstart_en) begin
      vstart_q <= flush_en ? flush_vstart : head_info.vstart_next;
    end
  end

  // Accrue flags and store errors between responses
  // The micro-ops of a fault-only-first load send no response. The vset entry that decode
  // appends once the load's lines are in sends it, with the new vl when the load cut vl.
  logic resp_held;
  logic fof_trim;

  assign resp_held = head_info.fof && !head_info.vset;
  assign fof_trim  = head_info.fof && head_info.vset && (head_info.vl != vl_q);
  assign resp_push = (commit_en && head_info.last && !fault_commit && !resp_held) || flush_en;
  always_comb begin
    store_err_hit = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (lsq_rob_store_err_i[p].valid && (lsq_rob_store_err_i[p].ctx == ctx_i)) begin
        store_err_hit = 1'b1;
      end
    end
  end
  assign fflags_acc_en = resp_push || commit_en;
  assign fflags_acc_d  = resp_push ? '0 : (fflags_acc_q | head_state.fflags);
  assign store_err_d   = !resp_push && (store_err_q || store_err_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fflags_acc_q <= '0;
    end else if (fflags_acc_en) begin
      fflags_acc_q <= fflags_acc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_err_q <= 1'b0;
    end else if (resp_push || store_err_hit) begin
      store_err_q <= store_err_d;
    end
  end

  // Build the response
  always_comb begin
    resp_new = '0;
    resp_new.tag = head_info.tag;
    resp_new.store_err = store_err_q || store_err_hit;
    if (trap_pend_q) begin
      resp_new.tag    = trap_tag_q;
      resp_new.trap   = 1'b1;
      resp_new.cause  = trap_cause_q;
      resp_new.vstart = trap_vstart_q;
      resp_new.fflags = fflags_acc_q;
    end else if (head_state.trap) begin
      resp_new.trap   = 1'b1;
      resp_new.cause  = head_state.cause;
      resp_new.vstart = head_state.vstart;
      resp_new.fflags = fflags_acc_q;
    end else begin
      resp_new.scalar = head_state.scalar;
      resp_new.fflags = fflags_acc_q | head_state.fflags;
      resp_new.vl_valid = fof_trim;
      resp_new.vl = fof_trim ? head_info.vl : '0;
    end
  end

  // Queue responses
  // Two slots let a response be pushed while the previous one waits, so the commit decision
  // depends on flops only and never on the core's ready.
  assign resp_pop = (resp_count_q != '0) && core_rob_cmpl_ready_i;

  always_comb begin
    resp_d = resp_q;
    resp_en = '0;
    resp_count_d = resp_count_q + 2'(resp_push) - 2'(resp_pop);
    if (resp_pop) begin
      resp_d[0]  = resp_q[1];
      resp_en[0] = (resp_count_q == 2'd2);
    end
    if (resp_push) begin
      if (resp_count_d == 2'd1) begin
        resp_d[0]  = resp_new;
        resp_en[0] = 1'b1;
      end else begin
        resp_d[1]  = resp_new;
        resp_en[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < RespSlots; s++) begin
      if (resp_en[s]) resp_q[s] <= resp_d[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_count_q <= '0;
    end else if (resp_push || resp_pop) begin
      resp_count_q <= resp_count_d;
    end
  end

  // Count the micro-op on the dispatch stage as allocated
  assign rob_issue_tail_o = tail_q + rob_idx_t'(in_flight);
  assign rob_issue_full_o = full_q || (almost_full_q && in_flight);

  // Drive outputs
  assign rob_all_epoch_o = epoch_q;
  assign rob_ctu_trap_req_o = trap_req;

  always_comb begin
    rob_ctu_flush_o = '{
        valid: trap_req,
        ctx: ctx_i,
        vtype: vtype_q,
        vill: vill_q,
        vl: vl_q,
        vstart: flush_vstart
    };
  end

  always_comb begin
    rob_all_commit_o = '{
        valid: commit_en,
        rob: head_q,
        vd_valid: head_info.vd_valid,
        arch_vd: head_info.arch_vd,
        vd: head_info.vd,
        old_vd: head_info.old_vd,
        store: head_info.store,
        mem: head_info.mem,
        last: head_info.last
    };
  end

  assign rob_cfg_elem_ops_o = commit_en ? head_info.elem_ops : '0;
  assign rob_core_cmpl_valid_o = (resp_count_q != '0);
  assign rob_core_cmpl_o = resp_q[0];

  // Ignore fields that matter to other units
  logic unused_fields;
  logic unused_err_addr;
  always_comb begin
    unused_err_addr = 1'b0;
    for (int p = 0; p < NumPorts; p++) unused_err_addr ^= ^lsq_rob_store_err_i[p].addr;
  end
  assign unused_fields = ^{issue_rob_alloc_i.first, unused_err_addr, head_info.has_scalar};

endmodule
