// Reorder buffer properties

// The checker keeps its own copy of every entry and uses the reset both to clear its model and
// to disable its properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sph_ctu_rob_props
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ctx_t ctx_i,

    input rob_alloc_t issue_rob_alloc_i,
    input rob_idx_t   rob_issue_tail_o,
    input logic       rob_issue_full_o,
    input lsq_done_t  lsq_rob_done_i,
    input flush_t     rob_ctu_flush_o,
    input logic       ctu_rob_flush_grant_i,
    input epoch_t     rob_all_epoch_o,
    input commit_t    rob_all_commit_o,

    input logic       rob_core_cmpl_valid_o,
    input core_cmpl_t rob_core_cmpl_o,
    input logic       core_rob_cmpl_ready_i
);

  localparam int CountW = RobW + 1;

  typedef logic [CoreTagW-1:0] tag_t;

  rob_idx_t head_q;
  logic [CountW-1:0] count_q;
  rob_alloc_t [RobEntries-1:0] entry_q;
  logic [RobEntries-1:0] fault_q;
  logic fault_pend_q;
  tag_t trap_tag_q;
  tag_t [1:0] resp_tag_q;
  logic [1:0] resp_trap_q;
  logic [1:0] resp_count_q;

  logic flush_en;
  logic in_flight;
  logic alloc_hit;
  logic fault_hit;
  logic fault_commit;
  logic resp_push;
  logic resp_pop;
  tag_t push_tag;
  rob_alloc_t head_entry;

  assign flush_en = rob_ctu_flush_o.valid && ctu_rob_flush_grant_i;
  assign in_flight = issue_rob_alloc_i.valid && (issue_rob_alloc_i.ctx == ctx_i);
  assign alloc_hit = in_flight && !flush_en && (issue_rob_alloc_i.epoch == rob_all_epoch_o);
  assign fault_hit = lsq_rob_done_i.valid && lsq_rob_done_i.fault &&
      (lsq_rob_done_i.ctx == ctx_i) && (lsq_rob_done_i.epoch == rob_all_epoch_o);
  assign head_entry = entry_q[head_q];
  assign fault_commit = rob_all_commit_o.valid && fault_q[head_q];
  assign resp_push = (rob_all_commit_o.valid && rob_all_commit_o.last && !fault_commit &&
      !(head_entry.fof && !head_entry.vset)) || flush_en;
  assign resp_pop = rob_core_cmpl_valid_o && core_rob_cmpl_ready_i;
  assign push_tag = fault_pend_q ? trap_tag_q : head_entry.tag;

  // Copy entries and follow the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      fault_pend_q <= 1'b0;
    end else begin
      if (flush_en) begin
        head_q  <= head_q + rob_idx_t'(count_q);
        count_q <= '0;
      end else begin
        head_q  <= head_q + rob_idx_t'(rob_all_commit_o.valid);
        count_q <= count_q + CountW'(alloc_hit) - CountW'(rob_all_commit_o.valid);
      end
      fault_pend_q <= fault_commit || (fault_pend_q && !flush_en);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_hit) fault_q[lsq_rob_done_i.rob] <= 1'b1;
    if (alloc_hit) begin
      entry_q[head_q+rob_idx_t'(count_q)] <= issue_rob_alloc_i;
      fault_q[head_q+rob_idx_t'(count_q)] <= 1'b0;
    end
    if (fault_commit) trap_tag_q <= head_entry.tag;
  end

  // Expect responses in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_count_q <= '0;
    end else begin
      resp_count_q <= resp_count_q + 2'(resp_push) - 2'(resp_pop);
      if (resp_pop) begin
        resp_tag_q[0]  <= resp_tag_q[1];
        resp_trap_q[0] <= resp_trap_q[1];
      end
      if (resp_push) begin
        if ((resp_count_q - 2'(resp_pop)) == 2'd0) begin
          resp_tag_q[0]  <= push_tag;
          resp_trap_q[0] <= flush_en;
        end else begin
          resp_tag_q[1]  <= push_tag;
          resp_trap_q[1] <= flush_en;
        end
      end
    end
  end

  a_rob_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q <= CountW'(RobEntries)) &&
      (rob_issue_full_o == ((count_q + CountW'(in_flight)) >= CountW'(RobEntries))));
  a_rob_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_issue_tail_o == head_q + rob_idx_t'(count_q) + rob_idx_t'(in_flight));
  a_commit_allocated_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_all_commit_o.valid |-> (count_q != '0) && (rob_all_commit_o.rob == head_q) &&
      (rob_all_commit_o.vd == head_entry.vd) && (rob_all_commit_o.old_vd == head_entry.old_vd) &&
      (rob_all_commit_o.arch_vd == head_entry.arch_vd) && (rob_all_commit_o.last == head_entry.last));
  a_commit_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_all_commit_o.valid |-> !head_entry.trap);
  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_en |=> (count_q == '0) && (rob_issue_tail_o == head_q + rob_idx_t'(in_flight)));
  a_resp_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (resp_count_q <= 2'd2) && (rob_core_cmpl_valid_o == (resp_count_q != '0)));
  a_resp_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_core_cmpl_valid_o |-> (rob_core_cmpl_o.tag == resp_tag_q[0]) &&
      (rob_core_cmpl_o.trap == resp_trap_q[0]));

endmodule

bind sph_ctu_rob sph_ctu_rob_props u_ctu_rob_props (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ctx_i                (ctx_i),
    .issue_rob_alloc_i    (issue_rob_alloc_i),
    .rob_issue_tail_o     (rob_issue_tail_o),
    .rob_issue_full_o     (rob_issue_full_o),
    .lsq_rob_done_i       (lsq_rob_done_i),
    .rob_ctu_flush_o      (rob_ctu_flush_o),
    .ctu_rob_flush_grant_i(ctu_rob_flush_grant_i),
    .rob_all_epoch_o      (rob_all_epoch_o),
    .rob_all_commit_o     (rob_all_commit_o),
    .rob_core_cmpl_valid_o(rob_core_cmpl_valid_o),
    .rob_core_cmpl_o      (rob_core_cmpl_o),
    .core_rob_cmpl_ready_i(core_rob_cmpl_ready_i)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
