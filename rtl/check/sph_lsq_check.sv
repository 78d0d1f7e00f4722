// Load-store queue checker

module sph_lsq_check
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                 ctu_all_flush_i,
    input epoch_t    [NumCtx-1:0] ctu_all_epoch_i,
    input logic                   issue_lsq_valid_i,
    input uop_t                   issue_all_uop_i,
    input lsq_done_t              lsq_ctu_done_o,
    input row_post_t [ NumLg-1:0] lsq_rs_post_o,
    input vrf_wr_t   [ NumLg-1:0] lsq_lg_wr_o,
    input logic      [ NumLg-1:0] lg_lsq_wr_ready_i,

    input logic    lsq_isc_valid_o,
    input isc_in_t lsq_isc_o,
    input logic    isc_lsq_ready_i,
    input logic    isc_lsq_valid_i,
    input logic    lsq_isc_ready_o,

    input logic    [NumPorts-1:0] lsq_mem_ar_valid_o,
    input axi_ar_t [NumPorts-1:0] lsq_mem_ar_o,
    input logic    [NumPorts-1:0] mem_lsq_ar_ready_i,
    input logic    [NumPorts-1:0] mem_lsq_r_valid_i,
    input axi_r_t  [NumPorts-1:0] mem_lsq_r_i,
    input logic    [NumPorts-1:0] lsq_mem_aw_valid_o,
    input axi_aw_t [NumPorts-1:0] lsq_mem_aw_o,
    input logic    [NumPorts-1:0] mem_lsq_aw_ready_i,
    input logic    [NumPorts-1:0] lsq_mem_w_valid_o,
    input axi_w_t  [NumPorts-1:0] lsq_mem_w_o,
    input logic    [NumPorts-1:0] mem_lsq_w_ready_i,
    input logic    [NumPorts-1:0] mem_lsq_b_valid_i,
    input axi_b_t  [NumPorts-1:0] mem_lsq_b_i,

    input logic [NumCtx-1:0] rpt_valid,
    input logic [NumCtx-1:0] rpt_post,
    input logic [NumCtx-1:0] rpt_done,

    input rd_line_done_t [NumPorts-1:0][NumCtx-1:0] port_line_done
);

  // Track IDs in flight
  logic [NumPorts-1:0][NumRdTrk-1:0] rd_busy_q;
  logic [NumPorts-1:0][NumWrTrk-1:0] wr_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      wr_busy_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (mem_lsq_r_valid_i[p] && mem_lsq_r_i[p].last) rd_busy_q[p][mem_lsq_r_i[p].id] <= 1'b0;
        if (lsq_mem_ar_valid_o[p] && mem_lsq_ar_ready_i[p])
          rd_busy_q[p][lsq_mem_ar_o[p].id] <= 1'b1;
        if (mem_lsq_b_valid_i[p]) wr_busy_q[p][mem_lsq_b_i[p].id] <= 1'b0;
        if (lsq_mem_aw_valid_o[p] && mem_lsq_aw_ready_i[p])
          wr_busy_q[p][lsq_mem_aw_o[p].id] <= 1'b1;
      end
    end
  end

  // Record posts per load micro-op, row and lane group
  logic [NumCtx-1:0][RobEntries-1:0] is_load_q;
  logic [NumCtx-1:0][RobEntries-1:0][RowsPerReg-1:0][NumLg-1:0] posted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_load_q <= '0;
      posted_q  <= '0;
    end else begin
      for (int g = 0; g < NumLg; g++) begin
        if (lsq_rs_post_o[g].valid) begin
          posted_q[lsq_rs_post_o[g].ctx][lsq_rs_post_o[g].rob][lsq_rs_post_o[g].row][g] <= 1'b1;
        end
      end
      if (issue_lsq_valid_i) begin
        is_load_q[issue_all_uop_i.ctx][issue_all_uop_i.rob] <= (issue_all_uop_i.op == OpLoad);
        posted_q[issue_all_uop_i.ctx][issue_all_uop_i.rob]  <= '0;
      end
    end
  end

  // Map each load micro-op to its ROB entry and destination
  rob_idx_t [NumCtx-1:0][MoqEntries-1:0][UopsPerInsn-1:0] uop_rob_q;
  preg_t [NumCtx-1:0][RobEntries-1:0] rob_vd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_rob_q <= '0;
      rob_vd_q  <= '0;
    end else if (issue_lsq_valid_i) begin
      uop_rob_q[issue_all_uop_i.ctx][issue_all_uop_i.moq][issue_all_uop_i.uop_idx] <=
          issue_all_uop_i.rob;
      rob_vd_q[issue_all_uop_i.ctx][issue_all_uop_i.rob] <= issue_all_uop_i.vd;
    end
  end

  // Record posted row slices by destination register
  // A load dispatched to a register clears its slices, so a register freed and taken again
  // starts clean.
  logic [NumPregs-1:0][RowsPerReg-1:0][NumLg-1:0] vd_posted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vd_posted_q <= '0;
    end else begin
      for (int g = 0; g < NumLg; g++) begin
        if (lsq_rs_post_o[g].valid
            && (lsq_rs_post_o[g].epoch == ctu_all_epoch_i[lsq_rs_post_o[g].ctx])) begin
          vd_posted_q[rob_vd_q[lsq_rs_post_o[g].ctx][lsq_rs_post_o[g].rob]][lsq_rs_post_o[g].row][g]
              <= 1'b1;
        end
      end
      if (issue_lsq_valid_i && (issue_all_uop_i.op == OpLoad)) begin
        vd_posted_q[issue_all_uop_i.vd] <= '0;
      end
    end
  end

  // Check that rows below a posted row were posted first
  function automatic logic rows_below_posted(input logic [RowsPerReg-1:0][NumLg-1:0] posted,
                                             input row_t row, input int g);
    logic ok = 1'b1;
    for (int r = 0; r < RowsPerReg; r++) begin
      if (row_t'(r) < row) ok &= posted[r][g];
    end
    return ok;
  endfunction

  localparam int GroupIdxW = $clog2(SorterWidth);

  // Check that a sorter group holds one aligned block of elements
  function automatic logic one_block(isc_elem_t [SorterWidth-1:0] elems);
    logic ok = 1'b1;
    logic seen = 1'b0;
    logic [ElemW-GroupIdxW-1:0] block = '0;
    for (int i = 0; i < SorterWidth; i++) begin
      if (elems[i].valid) begin
        ok &= (elems[i].elem[GroupIdxW-1:0] == GroupIdxW'(i));
        ok &= !seen || (elems[i].elem[ElemW-1:GroupIdxW] == block);
        block = elems[i].elem[ElemW-1:GroupIdxW];
        seen  = 1'b1;
      end
    end
    return ok && seen;
  endfunction

  // Never stall the sorter in either direction
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsq_isc_valid_o |-> isc_lsq_ready_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) isc_lsq_valid_i |-> lsq_isc_ready_o);

  // Send groups of one block
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsq_isc_valid_o |-> one_block(
      lsq_isc_o.elems
  ));

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    // Hold AXI requests until they are taken
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_ar_valid_o[p] && !mem_lsq_ar_ready_i[p] |=>
        lsq_mem_ar_valid_o[p] && $stable(
        lsq_mem_ar_o[p]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_aw_valid_o[p] && !mem_lsq_aw_ready_i[p] |=>
        lsq_mem_aw_valid_o[p] && $stable(
        lsq_mem_aw_o[p]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_w_valid_o[p] && !mem_lsq_w_ready_i[p] |=>
        lsq_mem_w_valid_o[p] && $stable(
        lsq_mem_w_o[p]
    ));

    // Keep IDs unique while in flight
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_ar_valid_o[p] && mem_lsq_ar_ready_i[p] |-> !rd_busy_q[p][lsq_mem_ar_o[p].id]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_aw_valid_o[p] && mem_lsq_aw_ready_i[p] |-> !wr_busy_q[p][lsq_mem_aw_o[p].id]);

    // Stay inside one chunk with full-line beats
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_ar_valid_o[p] |-> (lsq_mem_ar_o[p].addr[5:0] == '0) && (lsq_mem_ar_o[p].size == 3'd6)
        && ({1'b0, lsq_mem_ar_o[p].addr[7:6]} + lsq_mem_ar_o[p].len[2:0] <= 3'd3)
        && (lsq_mem_ar_o[p].len[7:3] == '0));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_mem_aw_valid_o[p] |-> (lsq_mem_aw_o[p].addr[5:0] == '0) && (lsq_mem_aw_o[p].size == 3'd6)
        && ({1'b0, lsq_mem_aw_o[p].addr[7:6]} + lsq_mem_aw_o[p].len[2:0] <= 3'd3)
        && (lsq_mem_aw_o[p].len[7:3] == '0));
    if (NumPorts > 1) begin : gen_interleave
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lsq_mem_ar_valid_o[p] |-> lsq_mem_ar_o[p].addr[8] == p[0]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          lsq_mem_aw_valid_o[p] |-> lsq_mem_aw_o[p].addr[8] == p[0]);
    end
  end

  for (genvar g = 0; g < NumLg; g++) begin : gen_lg
    // Hold row writes until they are taken
    // A write of a context that is being flushed, or of an older epoch, may be withdrawn.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_lg_wr_o[g].valid && !lg_lsq_wr_ready_i[g] |=>
        (lsq_lg_wr_o[g].valid && $stable(
        lsq_lg_wr_o[g]
    )) || (ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == $past(
        lsq_lg_wr_o[g].ctx
    ))) || ($past(
        lsq_lg_wr_o[g].epoch
    ) != ctu_all_epoch_i[$past(
        lsq_lg_wr_o[g].ctx
    )]));

    // Post each row of a load once
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_rs_post_o[g].valid && (lsq_rs_post_o[g].epoch == ctu_all_epoch_i[lsq_rs_post_o[g].ctx]) |->
        !posted_q[lsq_rs_post_o[g].ctx][lsq_rs_post_o[g].rob][lsq_rs_post_o[g].row][g]);

    // Post the rows of a micro-op in order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_rs_post_o[g].valid && (lsq_rs_post_o[g].epoch == ctu_all_epoch_i[lsq_rs_post_o[g].ctx]) |->
        rows_below_posted(
        posted_q[lsq_rs_post_o[g].ctx][lsq_rs_post_o[g].rob], lsq_rs_post_o[g].row, g
    ))
    else $error("load row posted before a lower row of its micro-op");

    // Write nothing to a load row slice after its post
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_lg_wr_o[g].valid && lg_lsq_wr_ready_i[g]
        && (lsq_lg_wr_o[g].epoch == ctu_all_epoch_i[lsq_lg_wr_o[g].ctx]) |->
        !vd_posted_q[lsq_lg_wr_o[g].preg][lsq_lg_wr_o[g].row][g])
    else $error("load write to a row slice that was already posted");

    // Post every row before the load is reported
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsq_ctu_done_o.valid && is_load_q[lsq_ctu_done_o.ctx][lsq_ctu_done_o.rob]
        && (lsq_ctu_done_o.epoch == ctu_all_epoch_i[lsq_ctu_done_o.ctx]) |->
        lsq_rs_post_o[g].valid && (lsq_rs_post_o[g].row == row_t'(RowsPerReg - 1))
        && (&posted_q[lsq_ctu_done_o.ctx][lsq_ctu_done_o.rob][RowsPerReg-2:0]));
  end

  // Return no line after the row it is counted under was posted
  // A line counted under a row above one that it writes is caught by the write check.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_line
    for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
      a_line_before_post :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          port_line_done[p][c].valid && (port_line_done[p][c].epoch == ctu_all_epoch_i[c])
          && !(ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c))) |->
          (posted_q[c][uop_rob_q[c][port_line_done[p][c].moq][port_line_done[p][c].uop]]
          [port_line_done[p][c].row] == '0))
      else $error("line of a load returned after its row was posted");
    end
  end

  // A report of the order queue carries a post or a completion
  for (genvar c = 0; c < NumCtx; c++) begin : gen_rpt
    a_rpt_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rpt_valid[c] |-> rpt_post[c] || rpt_done[c])
    else $error("empty report from the memory-order queue");
  end

endmodule

bind sph_lsq sph_lsq_check u_sph_lsq_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctu_all_flush_i   (ctu_all_flush_i),
    .ctu_all_epoch_i   (ctu_all_epoch_i),
    .issue_lsq_valid_i (issue_lsq_valid_i),
    .issue_all_uop_i   (issue_all_uop_i),
    .lsq_ctu_done_o    (lsq_ctu_done_o),
    .lsq_rs_post_o     (lsq_rs_post_o),
    .lsq_lg_wr_o       (lsq_lg_wr_o),
    .lg_lsq_wr_ready_i (lg_lsq_wr_ready_i),
    .lsq_isc_valid_o   (lsq_isc_valid_o),
    .lsq_isc_o         (lsq_isc_o),
    .isc_lsq_ready_i   (isc_lsq_ready_i),
    .isc_lsq_valid_i   (isc_lsq_valid_i),
    .lsq_isc_ready_o   (lsq_isc_ready_o),
    .lsq_mem_ar_valid_o(lsq_mem_ar_valid_o),
    .lsq_mem_ar_o      (lsq_mem_ar_o),
    .mem_lsq_ar_ready_i(mem_lsq_ar_ready_i),
    .mem_lsq_r_valid_i (mem_lsq_r_valid_i),
    .mem_lsq_r_i       (mem_lsq_r_i),
    .lsq_mem_aw_valid_o(lsq_mem_aw_valid_o),
    .lsq_mem_aw_o      (lsq_mem_aw_o),
    .mem_lsq_aw_ready_i(mem_lsq_aw_ready_i),
    .lsq_mem_w_valid_o (lsq_mem_w_valid_o),
    .lsq_mem_w_o       (lsq_mem_w_o),
    .mem_lsq_w_ready_i (mem_lsq_w_ready_i),
    .mem_lsq_b_valid_i (mem_lsq_b_valid_i),
    .mem_lsq_b_i       (mem_lsq_b_i),
    .rpt_valid         (rpt_valid),
    .rpt_post          (rpt_post),
    .rpt_done          (rpt_done),
    .port_line_done    (port_line_done)
);
