// Load-store queue

module sph_lsq
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input flush_t                ctu_all_flush_i,
    input epoch_t   [NumCtx-1:0] ctu_all_epoch_i,
    input commit_t  [NumCtx-1:0] ctu_all_commit_i,

    // Descriptors and dispatch
    input  logic      [NumCtx-1:0]      issue_lsq_desc_valid_i,
    input  mem_desc_t [NumCtx-1:0]      issue_lsq_desc_i,
    output logic      [NumCtx-1:0]      lsq_issue_desc_ready_o,
    output moq_idx_t  [NumCtx-1:0]      lsq_issue_moq_tail_o,
    input  logic                        issue_lsq_valid_i,
    input  uop_t                        issue_all_uop_i,
    output logic      [NumCtx-1:0][2:0] lsq_issue_sdb_credit_o,
    output logic      [NumCtx-1:0]      lsq_issue_sdb_shared_o,
    output logic      [NumCtx-1:0]      lsq_issue_sdb_wait_o,
    output fof_done_t                   lsq_issue_fof_o,

    output lsq_done_t lsq_ctu_done_o,
    output store_err_t [NumPorts-1:0] lsq_all_store_err_o,

    // Lane groups
    input  xfer_data_t [ NumLg-1:0] lg_lsq_xfer_i,
    output vrf_wr_t    [ NumLg-1:0] lsq_lg_wr_o,
    input  logic       [ NumLg-1:0] lg_lsq_wr_ready_i,
    output row_post_t  [ NumLg-1:0] lsq_rs_post_o,
    output logic       [NumCtx-1:0] lsq_rs_idx_free_o,
    input  mask_dist_t              xlu_all_mask_i,

    // Sorter
    output logic     lsq_isc_valid_o,
    output isc_in_t  lsq_isc_o,
    input  logic     isc_lsq_ready_i,
    input  logic     isc_lsq_valid_i,
    input  isc_out_t isc_lsq_i,
    output logic     lsq_isc_ready_o,

    // AXI4 read
    output logic    [NumPorts-1:0] lsq_mem_ar_valid_o,
    output axi_ar_t [NumPorts-1:0] lsq_mem_ar_o,
    input  logic    [NumPorts-1:0] mem_lsq_ar_ready_i,
    input  logic    [NumPorts-1:0] mem_lsq_r_valid_i,
    input  axi_r_t  [NumPorts-1:0] mem_lsq_r_i,
    output logic    [NumPorts-1:0] lsq_mem_r_ready_o,

    // AXI4 write
    output logic    [NumPorts-1:0] lsq_mem_aw_valid_o,
    output axi_aw_t [NumPorts-1:0] lsq_mem_aw_o,
    input  logic    [NumPorts-1:0] mem_lsq_aw_ready_i,
    output logic    [NumPorts-1:0] lsq_mem_w_valid_o,
    output axi_w_t  [NumPorts-1:0] lsq_mem_w_o,
    input  logic    [NumPorts-1:0] mem_lsq_w_ready_i,
    input  logic    [NumPorts-1:0] mem_lsq_b_valid_i,
    input  axi_b_t  [NumPorts-1:0] mem_lsq_b_i,
    output logic    [NumPorts-1:0] lsq_mem_b_ready_o,

    output logic [NumCtx-1:0] lsq_cfg_mem_stall_o,
    output logic [NumCtx-1:0] lsq_cfg_mem_busy_o,
    output logic [NumCtx-1:0] lsq_ctu_stale_o
);

  import sph_lsq_pkg::*;
  import sph_lsq_st_pkg::*;

  // Per-context queues
  logic [NumCtx-1:0] ctx_flush;
  logic [NumCtx-1:0] ctx_disp;
  moq_ptr_t [NumCtx-1:0] moq_head;
  moq_ptr_t [NumCtx-1:0] moq_tail;
  moq_ptr_t [NumCtx-1:0] moq_commit;
  moq_ptr_t [NumCtx-1:0] moq_flush_tail;
  mem_desc_t [NumCtx-1:0][MoqEntries-1:0] moq_desc;
  logic [NumCtx-1:0][MoqEntries-1:0] moq_ready;
  logic [NumCtx-1:0][MoqEntries-1:0] moq_blocked;
  logic [NumCtx-1:0][MoqEntries-1:0][UopsPerInsn-1:0] moq_disp;
  vl_t [NumCtx-1:0][MoqEntries-1:0] moq_wf;
  moq_ptr_t [NumCtx-1:0] ag_ptr;
  logic [NumCtx-1:0] ag_busy;
  uop_idx_t [NumCtx-1:0] ag_uop;
  logic [NumCtx-1:0] ag_fault;
  vl_t [NumCtx-1:0] ag_fault_elem;
  logic [NumCtx-1:0] ag_fault_mis;
  logic [NumCtx-1:0] ag_cnt_valid;
  uop_idx_t [NumCtx-1:0] ag_cnt_uop;
  row_cnt_t [NumCtx-1:0] ag_cnt_rows;
  logic [NumCtx-1:0][NumPorts-1:0] req_valid;
  rd_req_t [NumCtx-1:0] req;
  logic [NumCtx-1:0][NumPorts-1:0] req_ready;

  // Strided groups through the sorter
  logic [NumCtx-1:0] grp_valid;
  isc_in_t [NumCtx-1:0] grp;
  logic [NumCtx-1:0] grp_ready;
  logic [NumCtx-1:0] sort_sent;
  logic [NumCtx-1:0][SortCntW-1:0] sort_held;
  row_cnt_t [NumCtx-1:0] srt_rows;
  logic [NumCtx-1:0] srt_pop;
  row_t [NumCtx-1:0] srt_pop_row;
  moq_idx_t [NumCtx-1:0] srt_cnt_moq;
  uop_idx_t [NumCtx-1:0] srt_cnt_uop;
  logic [NumCtx-1:0][NumPorts-1:0] line_req_valid;
  rd_req_t [NumCtx-1:0][NumPorts-1:0] line_req;
  logic [NumCtx-1:0][NumPorts-1:0] line_req_ready;

  // Ordering state per context
  logic [NumCtx-1:0][MoqEntries-1:0][MoqEntries-1:0] moq_block;
  logic [NumCtx-1:0][MoqEntries-1:0] moq_unfinished;
  logic [NumCtx-1:0][MoqEntries-1:0] moq_known;
  addr_t [NumCtx-1:0][MoqEntries-1:0] moq_lo;
  addr_t [NumCtx-1:0][MoqEntries-1:0] moq_hi;

  // Mask bits per context
  rob_idx_t [NumCtx-1:0][MoqEntries-1:0][UopsPerInsn-1:0] moq_rob;
  rob_idx_t [NumCtx-1:0] agen_mask_rob;
  logic [NumCtx-1:0] agen_mask_ready;
  logic [NumCtx-1:0][MaxElemsPerReg-1:0] agen_mask_bits;
  rob_idx_t [NumCtx-1:0] idx_mask_rob;
  logic [NumCtx-1:0] idx_mask_ready;
  logic [NumCtx-1:0][MaxElemsPerReg-1:0] idx_mask_bits;
  rob_idx_t [NumCtx-1:0] walk_rob;
  logic [NumCtx-1:0] walk_mask_ready;
  logic [NumCtx-1:0][MaxElemsPerReg-1:0] walk_mask;

  // Indexed groups
  logic [NumCtx-1:0] idx_start;
  moq_idx_t [NumCtx-1:0] idx_start_moq;
  mem_desc_t [NumCtx-1:0] idx_start_desc;
  uop_idx_t [NumCtx-1:0] idx_uop;
  logic [NumCtx-1:0] idx_done;
  logic idx_grp_valid;
  isc_in_t idx_grp;
  logic idx_grp_ready;
  logic [NumCtx-1:0] idx_sent;
  moq_idx_t idx_sent_moq;
  uop_idx_t idx_sent_uop;
  row_t idx_sent_row;
  logic [NumCtx-1:0] idx_fault;
  moq_idx_t idx_fault_moq;
  vl_t idx_fault_elem;
  logic idx_fault_mis;

  // Read ports
  logic [NumPorts-1:0][NumCtx-1:0] port_req_valid;
  rd_req_t [NumPorts-1:0][NumCtx-1:0] port_req;
  logic [NumPorts-1:0][NumCtx-1:0] port_req_ready;
  logic [NumPorts-1:0][NumCtx-1:0] port_stall;
  logic [NumPorts-1:0][NumCtx-1:0] port_busy;
  moq_idx_t [NumPorts-1:0][NumCtx-1:0] port_look_moq;
  uop_idx_t [NumPorts-1:0][NumCtx-1:0] port_look_uop;
  rd_info_t [NumPorts-1:0][NumCtx-1:0] port_look_info;
  rd_line_done_t [NumPorts-1:0][NumCtx-1:0] port_line_done;
  vrf_wr_t [NumPorts-1:0][NumLg-1:0] port_wr;
  logic [NumPorts-1:0][NumLg-1:0] port_wr_ready;
  moq_idx_t [NumCtx-1:0][NumPorts-1:0] ctx_look_moq;
  uop_idx_t [NumCtx-1:0][NumPorts-1:0] ctx_look_uop;
  rd_info_t [NumCtx-1:0][NumPorts-1:0] ctx_look_info;
  rd_line_done_t [NumCtx-1:0][NumPorts-1:0] ctx_line_done;

  // Store side
  moq_idx_t [NumCtx-1:0] sdb_look_moq;
  uop_idx_t [NumCtx-1:0] sdb_look_uop;
  logic [NumCtx-1:0] sdb_look_ready;
  logic [NumCtx-1:0] st_fault;
  moq_idx_t st_fault_moq;
  vl_t st_fault_elem;
  logic st_fault_mis;
  logic [NumCtx-1:0] st_head_valid;
  st_slot_t [NumCtx-1:0] st_head;
  logic [NumCtx-1:0] st_take;
  moq_idx_t [NumCtx-1:0] st_look_moq;
  st_desc_t [NumCtx-1:0] st_desc;
  logic [NumCtx-1:0] st_rd_req;
  sdb_idx_t [NumCtx-1:0] st_rd_slot;
  row_t [NumCtx-1:0] st_rd_row;
  sdb_idx_t [NumCtx-1:0] st_rd_idx_slot;
  row_t [NumCtx-1:0] st_rd_idx_row;
  logic [NumCtx-1:0] st_rd_gnt;
  sdb_span_t st_rd_data;
  sdb_span_t st_rd_idx_data;
  logic [NumCtx-1:0] st_free;
  sdb_idx_t [NumCtx-1:0] st_free_slot;
  logic [NumCtx-1:0] st_uop_done;
  moq_idx_t [NumCtx-1:0] st_uop_done_moq;
  logic [NumCtx-1:0] st_grp_valid;
  isc_in_t [NumCtx-1:0] st_grp;
  logic [NumCtx-1:0] st_grp_ready;
  logic [NumCtx-1:0] st_srt_valid;
  logic [NumCtx-1:0][NumPorts-1:0] st_offer_valid;
  st_offer_t [NumCtx-1:0][NumPorts-1:0] st_offer;
  st_lines_t [NumCtx-1:0][NumPorts-1:0] st_lines;
  logic [NumCtx-1:0][NumPorts-1:0] st_next_valid;
  st_offer_t [NumCtx-1:0][NumPorts-1:0] st_next_offer;
  logic [NumCtx-1:0][NumPorts-1:0] st_taken;
  logic [NumCtx-1:0][NumPorts-1:0] st_post;
  moq_idx_t [NumCtx-1:0][NumPorts-1:0] st_post_moq;
  logic [NumPorts-1:0][NumCtx-1:0] port_offer_valid;
  st_offer_t [NumPorts-1:0][NumCtx-1:0] port_offer;
  st_lines_t [NumPorts-1:0][NumCtx-1:0] port_lines;
  logic [NumPorts-1:0][NumCtx-1:0] port_next_valid;
  st_offer_t [NumPorts-1:0][NumCtx-1:0] port_next_offer;
  logic [NumPorts-1:0][NumCtx-1:0] port_taken;
  st_done_t [NumPorts-1:0] wr_done;
  store_err_t [NumPorts-1:0] wr_err;

  // Reports
  logic [NumCtx-1:0] rpt_valid;
  logic [NumCtx-1:0] rpt_post;
  logic [NumCtx-1:0] rpt_done;
  lsq_done_t [NumCtx-1:0] rpt_done_data;
  row_post_t [NumCtx-1:0][NumLg-1:0] rpt_post_data;
  logic [NumCtx-1:0] rpt_grant;

  // Fault-only-first results
  logic [NumCtx-1:0] fof_valid;
  logic [NumCtx-1:0] fof_trap;
  vl_t [NumCtx-1:0] fof_vl;

  logic [NumCtx-1:0][NumPorts-1:0] burst_dec;
  moq_idx_t [NumPorts-1:0] burst_dec_moq;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    assign ctx_flush[c] = ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c));
    assign ctx_disp[c]  = issue_lsq_valid_i && (issue_all_uop_i.ctx == ctx_t'(c)) && !ctx_flush[c];

    sph_lsq_moq u_moq (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_i           (cfg_all_ctx_i[c]),
        .flush_i         (ctx_flush[c]),
        .commit_i        (ctu_all_commit_i[c]),
        .desc_valid_i    (issue_lsq_desc_valid_i[c]),
        .desc_i          (issue_lsq_desc_i[c]),
        .desc_ready_o    (lsq_issue_desc_ready_o[c]),
        .moq_tail_o      (lsq_issue_moq_tail_o[c]),
        .disp_valid_i    (ctx_disp[c]),
        .disp_uop_i      (issue_all_uop_i),
        .head_o          (moq_head[c]),
        .tail_o          (moq_tail[c]),
        .commit_o        (moq_commit[c]),
        .flush_tail_o    (moq_flush_tail[c]),
        .ent_wf_o        (moq_wf[c]),
        .ent_desc_o      (moq_desc[c]),
        .ent_ready_o     (moq_ready[c]),
        .ent_blocked_o   (moq_blocked[c]),
        .ent_disp_o      (moq_disp[c]),
        .ent_rob_o       (moq_rob[c]),
        .ent_block_o     (moq_block[c]),
        .ent_unfinished_o(moq_unfinished[c]),
        .ent_known_o     (moq_known[c]),
        .ent_lo_o        (moq_lo[c]),
        .ent_hi_o        (moq_hi[c]),
        .ag_ptr_i        (ag_ptr[c]),
        .ag_busy_i       (ag_busy[c]),
        .ag_uop_i        (ag_uop[c]),
        .ag_fault_i      (ag_fault[c]),
        .ag_fault_elem_i (ag_fault_elem[c]),
        .ag_fault_mis_i  (ag_fault_mis[c]),
        .ag_cnt_valid_i  (ag_cnt_valid[c]),
        .ag_cnt_uop_i    (ag_cnt_uop[c]),
        .ag_cnt_rows_i   (ag_cnt_rows[c]),
        .srt_rows_i      (srt_rows[c]),
        .srt_pop_i       (srt_pop[c]),
        .srt_pop_row_i   (srt_pop_row[c]),
        .srt_cnt_moq_i   (srt_cnt_moq[c]),
        .srt_cnt_uop_i   (srt_cnt_uop[c]),
        .idx_sent_i      (idx_sent[c]),
        .idx_sent_moq_i  (idx_sent_moq),
        .idx_sent_uop_i  (idx_sent_uop),
        .idx_sent_row_i  (idx_sent_row),
        .idx_fault_i     (idx_fault[c]),
        .idx_fault_moq_i (idx_fault_moq),
        .idx_fault_elem_i(idx_fault_elem),
        .idx_fault_mis_i (idx_fault_mis),
        .st_fault_i      (st_fault[c]),
        .st_fault_moq_i  (st_fault_moq),
        .st_fault_elem_i (st_fault_elem),
        .st_fault_mis_i  (st_fault_mis),
        .look_moq_i      (ctx_look_moq[c]),
        .look_uop_i      (ctx_look_uop[c]),
        .look_info_o     (ctx_look_info[c]),
        .line_done_i     (ctx_line_done[c]),
        .sdb_look_moq_o  (sdb_look_moq[c]),
        .sdb_look_uop_o  (sdb_look_uop[c]),
        .sdb_look_ready_i(sdb_look_ready[c]),
        .drain_look_moq_i(st_look_moq[c]),
        .drain_info_o    (st_desc[c]),
        .drain_uop_done_i(st_uop_done[c]),
        .drain_uop_moq_i (st_uop_done_moq[c]),
        .burst_inc_i     (st_post[c]),
        .burst_inc_moq_i (st_post_moq[c]),
        .burst_dec_i     (burst_dec[c]),
        .burst_dec_moq_i (burst_dec_moq),
        .wk_rob_o        (walk_rob[c]),
        .wk_mask_ready_i (walk_mask_ready[c]),
        .wk_mask_i       (walk_mask[c]),
        .rpt_valid_o     (rpt_valid[c]),
        .rpt_post_o      (rpt_post[c]),
        .rpt_done_o      (rpt_done[c]),
        .rpt_done_data_o (rpt_done_data[c]),
        .rpt_post_data_o (rpt_post_data[c]),
        .rpt_grant_i     (rpt_grant[c]),
        .fof_valid_o     (fof_valid[c]),
        .fof_trap_o      (fof_trap[c]),
        .fof_vl_o        (fof_vl[c])
    );

    sph_lsq_rdmask u_rdmask (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .disp_valid_i (ctx_disp[c]),
        .disp_rob_i   (issue_all_uop_i.rob),
        .disp_masked_i(issue_all_uop_i.masked),
        .mask_valid_i (xlu_all_mask_i.valid && (xlu_all_mask_i.ctx == ctx_t'(c))),
        .mask_rob_i   (xlu_all_mask_i.rob),
        .mask_bits_i  (xlu_all_mask_i.bits),
        .agen_rob_i   (agen_mask_rob[c]),
        .agen_ready_o (agen_mask_ready[c]),
        .agen_bits_o  (agen_mask_bits[c]),
        .idx_rob_i    (idx_mask_rob[c]),
        .idx_ready_o  (idx_mask_ready[c]),
        .idx_bits_o   (idx_mask_bits[c]),
        .walk_rob_i   (walk_rob[c]),
        .walk_ready_o (walk_mask_ready[c]),
        .walk_bits_o  (walk_mask[c])
    );

    sph_lsq_agen u_agen (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg_all_ctx_i[c]),
        .flush_i        (ctx_flush[c]),
        .head_i         (moq_head[c]),
        .tail_i         (moq_tail[c]),
        .commit_i       (moq_commit[c]),
        .flush_tail_i   (moq_flush_tail[c]),
        .ent_desc_i     (moq_desc[c]),
        .ent_ready_i    (moq_ready[c]),
        .ent_blocked_i  (moq_blocked[c]),
        .ent_disp_i     (moq_disp[c]),
        .ent_wf_i       (moq_wf[c]),
        .ent_rob_i      (moq_rob[c]),
        .mask_rob_o     (agen_mask_rob[c]),
        .mask_ready_i   (agen_mask_ready[c]),
        .mask_bits_i    (agen_mask_bits[c]),
        .ag_ptr_o       (ag_ptr[c]),
        .ag_busy_o      (ag_busy[c]),
        .ag_uop_o       (ag_uop[c]),
        .ag_fault_o     (ag_fault[c]),
        .ag_fault_elem_o(ag_fault_elem[c]),
        .ag_fault_mis_o (ag_fault_mis[c]),
        .ag_cnt_valid_o (ag_cnt_valid[c]),
        .ag_cnt_uop_o   (ag_cnt_uop[c]),
        .ag_cnt_rows_o  (ag_cnt_rows[c]),
        .grp_valid_o    (grp_valid[c]),
        .grp_o          (grp[c]),
        .grp_ready_i    (grp_ready[c]),
        .held_i         (sort_held[c]),
        .idx_start_o    (idx_start[c]),
        .idx_uop_i      (idx_uop[c]),
        .idx_done_i     (idx_done[c]),
        .req_valid_o    (req_valid[c]),
        .req_o          (req[c]),
        .req_ready_i    (req_ready[c])
    );

    assign st_srt_valid[c] = isc_lsq_valid_i && isc_lsq_i.store && (isc_lsq_i.ctx == ctx_t'(c));
    assign idx_start_moq[c] = ag_ptr[c][MoqW-1:0];
    assign idx_start_desc[c] = moq_desc[c][ag_ptr[c][MoqW-1:0]];
    assign sort_sent[c] = (grp_valid[c] && grp_ready[c]) || idx_sent[c];

    sph_lsq_drain u_drain (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ctx_i         (ctx_t'(c)),
        .epoch_i       (ctu_all_epoch_i[c]),
        .slot_valid_i  (st_head_valid[c]),
        .slot_i        (st_head[c]),
        .slot_take_o   (st_take[c]),
        .look_moq_o    (st_look_moq[c]),
        .desc_i        (st_desc[c]),
        .rd_req_o      (st_rd_req[c]),
        .rd_slot_o     (st_rd_slot[c]),
        .rd_row_o      (st_rd_row[c]),
        .rd_idx_slot_o (st_rd_idx_slot[c]),
        .rd_idx_row_o  (st_rd_idx_row[c]),
        .rd_gnt_i      (st_rd_gnt[c]),
        .rd_data_i     (st_rd_data),
        .rd_idx_data_i (st_rd_idx_data),
        .free_o        (st_free[c]),
        .free_slot_o   (st_free_slot[c]),
        .uop_done_o    (st_uop_done[c]),
        .uop_done_moq_o(st_uop_done_moq[c]),
        .grp_valid_o   (st_grp_valid[c]),
        .grp_o         (st_grp[c]),
        .grp_ready_i   (st_grp_ready[c]),
        .srt_valid_i   (st_srt_valid[c]),
        .srt_i         (isc_lsq_i),
        .offer_valid_o (st_offer_valid[c]),
        .offer_o       (st_offer[c]),
        .lines_o       (st_lines[c]),
        .next_valid_o  (st_next_valid[c]),
        .next_offer_o  (st_next_offer[c]),
        .taken_i       (st_taken[c]),
        .post_o        (st_post[c]),
        .post_moq_o    (st_post_moq[c])
    );

    // Sorted lines go ahead of bursts, which start only when no group is held
    for (genvar p = 0; p < NumPorts; p++) begin : gen_link
      assign port_req_valid[p][c] = req_valid[c][p] || line_req_valid[c][p];
      assign port_req[p][c] = line_req_valid[c][p] ? line_req[c][p] : req[c];
      assign req_ready[c][p] = port_req_ready[p][c] && !line_req_valid[c][p];
      assign line_req_ready[c][p] = port_req_ready[p][c];
      assign ctx_look_moq[c][p] = port_look_moq[p][c];
      assign ctx_look_uop[c][p] = port_look_uop[p][c];
      assign port_look_info[p][c] = ctx_look_info[c][p];
      assign ctx_line_done[c][p] = port_line_done[p][c];
      assign port_offer_valid[p][c] = st_offer_valid[c][p];
      assign port_offer[p][c] = st_offer[c][p];
      assign port_lines[p][c] = st_lines[c][p];
      assign port_next_valid[p][c] = st_next_valid[c][p];
      assign port_next_offer[p][c] = st_next_offer[c][p];
      assign st_taken[c][p] = port_taken[p][c];
    end
  end

  // Write responses per context
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      burst_dec_moq[p] = wr_done[p].moq;
      for (int c = 0; c < NumCtx; c++) begin
        burst_dec[c][p] = wr_done[p].valid && (wr_done[p].ctx == ctx_t'(c));
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    sph_lsq_rdport u_rdport (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cfg_i      (cfg_all_ctx_i),
        .epoch_i    (ctu_all_epoch_i),
        .flush_i    (ctx_flush),
        .disp_i     (moq_disp),
        .req_valid_i(port_req_valid[p]),
        .req_i      (port_req[p]),
        .req_ready_o(port_req_ready[p]),
        .stall_o    (port_stall[p]),
        .busy_o     (port_busy[p]),
        .ar_valid_o (lsq_mem_ar_valid_o[p]),
        .ar_o       (lsq_mem_ar_o[p]),
        .ar_ready_i (mem_lsq_ar_ready_i[p]),
        .r_valid_i  (mem_lsq_r_valid_i[p]),
        .r_i        (mem_lsq_r_i[p]),
        .r_ready_o  (lsq_mem_r_ready_o[p]),
        .look_moq_o (port_look_moq[p]),
        .look_uop_o (port_look_uop[p]),
        .look_info_i(port_look_info[p]),
        .line_done_o(port_line_done[p]),
        .wr_o       (port_wr[p]),
        .wr_ready_i (port_wr_ready[p])
    );

    sph_lsq_wrport u_wrport (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (cfg_all_ctx_i),
        .offer_valid_i(port_offer_valid[p]),
        .offer_i      (port_offer[p]),
        .lines_i      (port_lines[p]),
        .next_valid_i (port_next_valid[p]),
        .next_offer_i (port_next_offer[p]),
        .taken_o      (port_taken[p]),
        .aw_valid_o   (lsq_mem_aw_valid_o[p]),
        .aw_o         (lsq_mem_aw_o[p]),
        .aw_ready_i   (mem_lsq_aw_ready_i[p]),
        .w_valid_o    (lsq_mem_w_valid_o[p]),
        .w_o          (lsq_mem_w_o[p]),
        .w_ready_i    (mem_lsq_w_ready_i[p]),
        .b_valid_i    (mem_lsq_b_valid_i[p]),
        .b_i          (mem_lsq_b_i[p]),
        .b_ready_o    (lsq_mem_b_ready_o[p]),
        .done_o       (wr_done[p]),
        .err_o        (wr_err[p])
    );
  end

  sph_lsq_rdidx u_rdidx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_all_ctx_i),
      .epoch_i     (ctu_all_epoch_i),
      .flush_i     (ctx_flush),
      .disp_valid_i(issue_lsq_valid_i),
      .disp_uop_i  (issue_all_uop_i),
      .xfer_i      (lg_lsq_xfer_i),
      .idx_free_o  (lsq_rs_idx_free_o),
      .start_i     (idx_start),
      .start_moq_i (idx_start_moq),
      .start_desc_i(idx_start_desc),
      .held_i      (sort_held),
      .uop_o       (idx_uop),
      .done_o      (idx_done),
      .ent_rob_i   (moq_rob),
      .mask_rob_o  (idx_mask_rob),
      .mask_ready_i(idx_mask_ready),
      .mask_bits_i (idx_mask_bits),
      .grp_valid_o (idx_grp_valid),
      .grp_o       (idx_grp),
      .grp_ready_i (idx_grp_ready),
      .sent_o      (idx_sent),
      .sent_moq_o  (idx_sent_moq),
      .sent_uop_o  (idx_sent_uop),
      .sent_row_o  (idx_sent_row),
      .fault_o     (idx_fault),
      .fault_moq_o (idx_fault_moq),
      .fault_elem_o(idx_fault_elem),
      .fault_mis_o (idx_fault_mis)
  );

  sph_lsq_rdsort u_rdsort (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ctx_flush),
      .sent_i      (sort_sent),
      .held_o      (sort_held),
      .srt_valid_i (isc_lsq_valid_i),
      .srt_i       (isc_lsq_i),
      .disp_i      (moq_disp),
      .block_i     (moq_block),
      .unfinished_i(moq_unfinished),
      .known_i     (moq_known),
      .lo_i        (moq_lo),
      .hi_i        (moq_hi),
      .req_valid_o (line_req_valid),
      .req_o       (line_req),
      .req_ready_i (line_req_ready),
      .cnt_rows_o  (srt_rows),
      .pop_o       (srt_pop),
      .pop_row_o   (srt_pop_row),
      .cnt_moq_o   (srt_cnt_moq),
      .cnt_uop_o   (srt_cnt_uop)
  );

  sph_lsq_xbar u_xbar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .port_wr_i   (port_wr),
      .port_ready_o(port_wr_ready),
      .lg_wr_o     (lsq_lg_wr_o),
      .lg_ready_i  (lg_lsq_wr_ready_i)
  );

  sph_lsq_sdb u_sdb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_all_ctx_i),
      .flush_i      (ctu_all_flush_i),
      .epoch_i      (ctu_all_epoch_i),
      .commit_i     (ctu_all_commit_i),
      .desc_i       (moq_desc),
      .disp_valid_i (issue_lsq_valid_i),
      .disp_uop_i   (issue_all_uop_i),
      .credit_o     (lsq_issue_sdb_credit_o),
      .shared_o     (lsq_issue_sdb_shared_o),
      .wait_o       (lsq_issue_sdb_wait_o),
      .xfer_i       (lg_lsq_xfer_i),
      .mask_i       (xlu_all_mask_i),
      .look_moq_i   (sdb_look_moq),
      .look_uop_i   (sdb_look_uop),
      .look_ready_o (sdb_look_ready),
      .fault_o      (st_fault),
      .fault_moq_o  (st_fault_moq),
      .fault_elem_o (st_fault_elem),
      .fault_mis_o  (st_fault_mis),
      .head_valid_o (st_head_valid),
      .head_o       (st_head),
      .take_i       (st_take),
      .free_i       (st_free),
      .free_slot_i  (st_free_slot),
      .rd_req_i     (st_rd_req),
      .rd_slot_i    (st_rd_slot),
      .rd_row_i     (st_rd_row),
      .rd_idx_slot_i(st_rd_idx_slot),
      .rd_idx_row_i (st_rd_idx_row),
      .rd_gnt_o     (st_rd_gnt),
      .rd_data_o    (st_rd_data),
      .rd_idx_data_o(st_rd_idx_data)
  );

  // Reports, store errors and fault-only-first results
  sph_lsq_report u_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (ctx_flush),
      .rpt_valid_i    (rpt_valid),
      .rpt_post_i     (rpt_post),
      .rpt_done_i     (rpt_done),
      .rpt_done_data_i(rpt_done_data),
      .rpt_post_data_i(rpt_post_data),
      .rpt_grant_o    (rpt_grant),
      .wr_err_i       (wr_err),
      .fof_valid_i    (fof_valid),
      .fof_trap_i     (fof_trap),
      .fof_vl_i       (fof_vl),
      .done_o         (lsq_ctu_done_o),
      .post_o         (lsq_rs_post_o),
      .store_err_o    (lsq_all_store_err_o),
      .fof_o          (lsq_issue_fof_o)
  );

  // Memory stall per context
  always_comb begin
    lsq_cfg_mem_stall_o = '0;
    for (int p = 0; p < NumPorts; p++) lsq_cfg_mem_stall_o |= port_stall[p];
  end

  // Sorter intake, by weighted deficit over the contexts
  sph_lsq_intake u_intake (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_all_ctx_i),
      .ld_valid_i (grp_valid),
      .ld_i       (grp),
      .ld_ready_o (grp_ready),
      .idx_valid_i(idx_grp_valid),
      .idx_i      (idx_grp),
      .idx_ready_o(idx_grp_ready),
      .st_valid_i (st_grp_valid),
      .st_i       (st_grp),
      .st_ready_o (st_grp_ready),
      .isc_valid_o(lsq_isc_valid_o),
      .isc_o      (lsq_isc_o),
      .isc_ready_i(isc_lsq_ready_i)
  );

  // The buffers behind the sorter always have room, so sorted groups never wait
  assign lsq_isc_ready_o = 1'b1;

  // Flag memory work in flight
  // A flushed context's reads still on AXI hold their trackers after the queue drops them.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      lsq_cfg_mem_busy_o[c] = (moq_head[c] != moq_tail[c]);
      for (int p = 0; p < NumPorts; p++) begin
        if (port_busy[p][c]) lsq_cfg_mem_busy_o[c] = 1'b1;
      end
    end
  end

  // Work of an older epoch held for the context
  // A flush drops every uncommitted load and store of the context at once, and dropped reads
  // still on AXI are matched by tracker, never by epoch, so nothing here outlives a flush.
  assign lsq_ctu_stale_o = '0;

endmodule
