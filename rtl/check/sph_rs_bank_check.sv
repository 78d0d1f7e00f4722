// Reservation station bank checks

module sph_rs_bank_check
  import sph_pkg::*;
  import sph_rs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input logic                  flush_valid,
    input ctx_t                  flush_ctx,

    input logic              issue_rs_valid_i,
    input ctx_t              issue_ctx,
    input logic [NumCtx-1:0] rs_issue_ready_o,

    input logic [NumPregs-1:0][RowsPerReg-1:0] lg_rs_ready_i,

    input lg_op_t   rs_lg_op_o,
    input logic     lg_rs_op_ready_i,
    input lg_xfer_t rs_lg_xfer_o,
    input logic     lg_rs_xfer_ready_i,

    // Internal state
    input logic                                   dispatch,
    input logic     [RsEntries-1:0]               entry_alloc,
    input logic     [RsEntries-1:0]               entry_valid,
    input logic     [RsEntries-1:0]               entry_issue,
    input row_t     [RsEntries-1:0]               entry_row,
    input rs_info_t [RsEntries-1:0]               entry_info,
    input logic     [   NumCtx-1:0][RsCountW-1:0] entry_count,
    input logic     [   NumCtx-1:0][RsCountW-1:0] load_free
);

  localparam int LimitW = 6;

  logic [RsEntries-1:0][RowsPerReg-1:0] issued_q;
  logic [NumCtx-1:0][RsCountW-1:0] held;
  logic op_flush;
  logic xfer_flush;

  // Track the rows each entry has issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      for (int i = 0; i < RsEntries; i++) begin
        if (entry_alloc[i]) begin
          issued_q[i] <= '0;
        end else if (entry_issue[i]) begin
          issued_q[i][entry_row[i]] <= 1'b1;
        end
      end
    end
  end

  // Count valid entries per context
  always_comb begin
    held = '0;
    for (int i = 0; i < RsEntries; i++) begin
      if (entry_valid[i]) begin
        held[entry_info[i].ctx] = held[entry_info[i].ctx] + RsCountW'(1);
      end
    end
  end

  assign op_flush   = flush_valid && (flush_ctx == rs_lg_op_o.ctx);
  assign xfer_flush = flush_valid && (flush_ctx == rs_lg_xfer_o.ctx);

  // Dispatch only into a context that was ready when rename granted it, one cycle earlier
  logic [NumCtx-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= '0;
    else ready_q <= rs_issue_ready_o;
  end

  a_dispatch_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_rs_valid_i |-> ready_q[issue_ctx])
  else $error("micro-op dispatched while the bank was not ready for its context");

  a_dispatch_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_rs_valid_i |-> !(&entry_valid))
  else $error("micro-op dispatched with no free entry");

  a_alloc_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_alloc))
  else $error("more than one entry allocated");

  // Keep every context within its minimum plus cap
  // Rename grants a dispatch one cycle ahead under that cycle's limits, so a limit written by APB
  // may still be the old one for the dispatch that follows the write.
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    logic [LimitW-1:0] limit_now;
    logic [LimitW-1:0] limit_q;

    assign limit_now = LimitW'(cfg_all_ctx_i[c].rs_min) + LimitW'(cfg_all_ctx_i[c].rs_cap);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) limit_q <= '0;
      else limit_q <= limit_now;
    end

    a_count_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_count[c] == held[c] + load_free[c])
    else
      $error(
          "entry count of context %0d is %0d, %0d entries held, %0d load frees pending",
          c,
          entry_count[c],
          held[c],
          load_free[c]
      );

    a_count_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch && (issue_ctx == ctx_t'(c))
      |-> (LimitW'(entry_count[c]) < limit_now) || (LimitW'(entry_count[c]) < limit_q))
    else $error("context %0d dispatched past its minimum plus cap", c);
  end

  // Issue each row once, in order
  for (genvar i = 0; i < RsEntries; i++) begin : gen_entry
    a_issue_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_issue[i] |-> entry_valid[i])
    else $error("entry %0d issued while free", i);

    a_issue_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_issue[i] |-> (issued_q[i] == RowsPerReg'((1 << entry_row[i]) - 1)))
    else $error("entry %0d issued row %0d out of order or twice", i, entry_row[i]);

    a_flush_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid && entry_valid[i] && (entry_info[i].ctx == flush_ctx)
      |=> !entry_valid[i])
    else $error("entry %0d survived a flush of its context", i);
  end

  // Issue steps only on ready rows
  a_op_sources_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_lg_op_o.valid
    |-> (!rs_lg_op_o.rd_vs1 || lg_rs_ready_i[rs_lg_op_o.vs1][rs_lg_op_o.row])
        && (!rs_lg_op_o.rd_vs2 || (rs_lg_op_o.op == OpCopy)
            || lg_rs_ready_i[rs_lg_op_o.vs2][rs_lg_op_o.row])
        && (!rs_lg_op_o.rd_vs3 || lg_rs_ready_i[rs_lg_op_o.vs3][rs_lg_op_o.row]))
  else
    $error(
        "step of rob %0d row %0d issued before its sources were ready",
        rs_lg_op_o.rob,
        rs_lg_op_o.row
    );

  a_xfer_source_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_lg_xfer_o.valid |-> lg_rs_ready_i[rs_lg_xfer_o.src][rs_lg_xfer_o.row])
  else
    $error(
        "transfer of rob %0d row %0d issued before its source was ready",
        rs_lg_xfer_o.rob,
        rs_lg_xfer_o.row
    );

  // Read the old destination wherever a half keeps it
  a_op_partial_reads_vs3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_lg_op_o.valid && (rs_lg_op_o.active != '1) |-> rs_lg_op_o.rd_vs3)
  else
    $error(
        "step of rob %0d row %0d is partial without an old destination",
        rs_lg_op_o.rob,
        rs_lg_op_o.row
    );

  a_op_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_lg_op_o.valid |-> (rs_lg_op_o.last == (rs_lg_op_o.row == row_t'(RowsPerReg - 1))))
  else $error("step last flag does not match its row");

  // Hold a step until it is taken or flushed
  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_lg_op_o.valid && !lg_rs_op_ready_i && !op_flush |=> $stable(
      rs_lg_op_o
  ))
  else $error("arithmetic step changed before it was taken");

  a_xfer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_lg_xfer_o.valid && !lg_rs_xfer_ready_i && !xfer_flush |=> $stable(
      rs_lg_xfer_o
  ))
  else $error("transfer step changed before it was taken");

  // Drop the flushed context from the outputs
  a_op_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid |=> !(rs_lg_op_o.valid && (rs_lg_op_o.ctx == $past(
      flush_ctx
  ))))
  else $error("arithmetic step of a flushed context still offered");

  a_xfer_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_valid
    |=> !(rs_lg_xfer_o.valid && (rs_lg_xfer_o.ctx == $past(
      flush_ctx
  ))))
  else $error("transfer step of a flushed context still offered");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rs_lg_op_o.valid, rs_lg_xfer_o.valid, rs_issue_ready_o}
  ))
  else $error("bank control output is unknown");

endmodule

bind sph_rs_bank sph_rs_bank_check u_rs_bank_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_all_ctx_i     (cfg_all_ctx_i),
    .flush_valid       (ctu_all_flush_i.valid),
    .flush_ctx         (ctu_all_flush_i.ctx),
    .issue_rs_valid_i  (issue_rs_valid_i),
    .issue_ctx         (issue_all_uop_i.ctx),
    .rs_issue_ready_o  (rs_issue_ready_o),
    .lg_rs_ready_i     (lg_rs_ready_i),
    .rs_lg_op_o        (rs_lg_op_o),
    .lg_rs_op_ready_i  (lg_rs_op_ready_i),
    .rs_lg_xfer_o      (rs_lg_xfer_o),
    .lg_rs_xfer_ready_i(lg_rs_xfer_ready_i),
    .dispatch          (dispatch),
    .entry_alloc       (entry_alloc),
    .entry_valid       (entry_valid),
    .entry_issue       (entry_issue),
    .entry_row         (entry_row),
    .entry_info        (entry_info),
    .entry_count       (u_quota.count_q),
    .load_free         (load_free_q)
);
