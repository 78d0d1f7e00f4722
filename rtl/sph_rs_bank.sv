// Reservation station bank

module sph_rs_bank
  import sph_pkg::*;
  import sph_rs_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input lg_id_t lg_id_i,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_i,
    input flush_t                ctu_all_flush_i,
    input epoch_t   [NumCtx-1:0] ctu_all_epoch_i,

    // Dispatch
    input  logic              issue_rs_valid_i,
    input  uop_t              issue_all_uop_i,
    output logic [NumCtx-1:0] rs_issue_ready_o,
    output logic [NumCtx-1:0] rs_issue_shared_o,
    output logic [NumCtx-1:0] rs_issue_wait_o,

    // Wake-up
    input logic       [NumPregs-1:0][RowsPerReg-1:0] lg_rs_ready_i,
    input row_evt_t   [         1:0]                 lg_rs_evt_i,
    input row_post_t                                 lsq_rs_post_i,
    input logic       [  NumCtx-1:0]                 lsq_rs_idx_free_i,
    input mask_dist_t                                xlu_all_mask_i,

    // Row steps
    output lg_op_t   rs_lg_op_o,
    input  logic     lg_rs_op_ready_i,
    output lg_xfer_t rs_lg_xfer_o,
    input  logic     lg_rs_xfer_ready_i,
    output lg_op_t   rs_lg_load_o,
    input  logic     lg_rs_load_ready_i
);

  localparam int GroupHalves = 2 * LanesPerLg;
  localparam int PathOp = 0;
  localparam int PathXfer = 1;
  localparam int PathLoad = 2;
  localparam int NumPaths = 3;

  // Ready bits of every register number
  // A number past the last register reads as not ready, where an index past the
  // port's width would give an undefined bit.
  logic [2**PregW-1:0][RowsPerReg-1:0] ready_all;
  assign ready_all = ($bits(ready_all))'(lg_rs_ready_i);

  // Broadcasts
  row_post_t post;
  rs_mask_t mask;

  // Dispatch
  logic dispatch;
  rs_kind_e dispatch_kind;
  rs_slot_t dispatch_slot;
  lg_halves_t [RowsPerReg-1:0] dispatch_body;
  logic [RsEntries-1:0] entry_alloc;
  logic [RsEntries-1:0] entry_free;

  // Entries
  logic [RsEntries-1:0] entry_valid;
  logic [RsEntries-1:0] entry_eligible;
  logic [RsEntries-1:0] entry_issue;
  rs_info_t [RsEntries-1:0] entry_info;
  ctx_t [RsEntries-1:0] entry_ctx;
  row_t [RsEntries-1:0] entry_row;
  lg_halves_t [RsEntries-1:0] entry_active;

  // Select
  logic [NumPaths-1:0][RsEntries-1:0] path_req;
  logic [NumPaths-1:0][RsEntries-1:0] path_oldest;
  logic [NumPaths-1:0][RsEntries-1:0] path_pick;
  logic [NumPaths-1:0] path_pick_valid;
  logic [NumPaths-1:0] path_advance;
  logic [NumPaths-1:0] path_free;
  ctx_t [NumPaths-1:0] path_free_ctx;
  rs_info_t [NumPaths-1:0] pick_info;
  row_t [NumPaths-1:0] pick_row;
  lg_halves_t [NumPaths-1:0] pick_active;

  // Output registers
  logic op_valid_q;
  logic op_valid_d;
  lg_op_t op_q;
  lg_op_t op_d;
  logic op_flush;
  logic xfer_valid_q;
  logic xfer_valid_d;
  lg_xfer_t xfer_q;
  lg_xfer_t xfer_d;
  logic xfer_flush;
  logic load_valid_q;
  logic load_valid_d;
  lg_op_t load_q;
  lg_op_t load_d;
  logic load_flush;

  // Index walk of indexed loads
  localparam int IdxSeqW = $clog2(RsEntries) + 1;
  localparam int IdxCreditW = $clog2(IdxJobSlots + 1);
  typedef logic [IdxSeqW-1:0] idx_seq_t;

  logic [RsEntries-1:0] idx_pend_q;
  logic [RsEntries-1:0] idx_load_q;
  idx_seq_t [RsEntries-1:0] idx_seq_q;
  logic [RsEntries-1:0][2:0] idx_step_q;
  logic [RsEntries-1:0][3:0] idx_rows_q;
  row_t [RsEntries-1:0] idx_first_q;
  preg_t [RsEntries-1:0][1:0] idx_src_q;
  logic [RsEntries-1:0][1:0][RowsPerReg-1:0] idx_ready_q;
  idx_seq_t [NumCtx-1:0] idx_disp_seq_q;
  idx_seq_t [NumCtx-1:0] idx_walk_seq_q;
  logic [NumCtx-1:0][IdxCreditW-1:0] idx_credit_q;
  logic [RsEntries-1:0] idx_eligible;
  logic [RsEntries-1:0] idx_pick;
  logic [RsEntries-1:0][2:0] idx_pos;
  logic idx_take;
  preg_t idx_pick_src;
  row_t idx_pick_row;
  logic idx_pick_last;
  logic idx_pick_first;
  logic idx_pick_load;

  // Fields read by other receivers of the micro-op and the flush
  logic unused_inputs;
  assign unused_inputs = ^{
    issue_all_uop_i.uop_last,
    issue_all_uop_i.vd_valid,
    issue_all_uop_i.v0,
    issue_all_uop_i.moq,
    ctu_all_flush_i.vtype,
    ctu_all_flush_i.vill,
    ctu_all_flush_i.vl,
    ctu_all_flush_i.vstart
  };

  // Ignore posts of an older epoch
  always_comb begin
    post = lsq_rs_post_i;
    post.valid = lsq_rs_post_i.valid && (lsq_rs_post_i.epoch == ctu_all_epoch_i[lsq_rs_post_i.ctx]);
  end

  // Slice the mask bits for this lane group
  always_comb begin
    logic [2*NumLanes-1:0] row32_bits;
    logic [NumLanes-1:0] row64_bits;
    logic [GroupHalves-1:0] group32_bits;
    logic [LanesPerLg-1:0] group64_bits;
    mask.valid = xlu_all_mask_i.valid;
    mask.ctx   = xlu_all_mask_i.ctx;
    mask.rob   = xlu_all_mask_i.rob;
    for (int r = 0; r < RowsPerReg; r++) begin
      row32_bits   = xlu_all_mask_i.bits[r*2*NumLanes+:2*NumLanes];
      row64_bits   = xlu_all_mask_i.bits[r*NumLanes+:NumLanes];
      group32_bits = row32_bits[lg_id_i*GroupHalves+:GroupHalves];
      group64_bits = row64_bits[lg_id_i*LanesPerLg+:LanesPerLg];
      for (int h = 0; h < LgHalves; h++) begin
        mask.sew32_bits[r][h] = group32_bits[h];
        mask.sew64_bits[r][h] = group64_bits[h/2];
      end
    end
  end

  // Mark the halves inside the body
  always_comb begin
    reg_elem_t element;
    for (int r = 0; r < RowsPerReg; r++) begin
      for (int h = 0; h < LgHalves; h++) begin
        if (issue_all_uop_i.sew64) begin
          element = reg_elem_t'(r * NumLanes + h / 2)
              + reg_elem_t'(lg_id_i) * reg_elem_t'(LanesPerLg);
        end else begin
          element = reg_elem_t'(r * 2 * NumLanes + h)
              + reg_elem_t'(lg_id_i) * reg_elem_t'(GroupHalves);
        end
        dispatch_body[r][h] = (element >= issue_all_uop_i.body_start)
            && (element < issue_all_uop_i.body_end);
      end
    end
  end

  // Build the entry of a dispatched micro-op
  always_comb begin
    if (issue_all_uop_i.op == OpLoad) begin
      dispatch_kind = KindLoad;
    end else if (issue_all_uop_i.op == OpStore) begin
      dispatch_kind = KindStore;
    end else begin
      dispatch_kind = KindArith;
    end

    dispatch_slot.info.kind = dispatch_kind;
    dispatch_slot.info.ctx = issue_all_uop_i.ctx;
    dispatch_slot.info.epoch = issue_all_uop_i.epoch;
    dispatch_slot.info.rob = issue_all_uop_i.rob;
    dispatch_slot.info.op = issue_all_uop_i.op;
    dispatch_slot.info.fu = issue_all_uop_i.fu;
    dispatch_slot.info.sew64 = issue_all_uop_i.sew64;
    dispatch_slot.info.frm = issue_all_uop_i.frm;
    dispatch_slot.info.masked = issue_all_uop_i.masked;
    dispatch_slot.info.uop_idx = issue_all_uop_i.uop_idx;
    dispatch_slot.info.vd = issue_all_uop_i.vd;
    dispatch_slot.info.scalar = issue_all_uop_i.scalar;
    dispatch_slot.info.src[SrcVs1] = issue_all_uop_i.vs1;
    dispatch_slot.info.src[SrcVs2] = issue_all_uop_i.vs2;
    dispatch_slot.info.src[SrcVs3] = issue_all_uop_i.vs3;
    dispatch_slot.info.src_valid[SrcVs1] = issue_all_uop_i.vs1_valid;
    dispatch_slot.info.src_valid[SrcVs2] = issue_all_uop_i.vs2_valid;
    dispatch_slot.info.src_valid[SrcVs3] = issue_all_uop_i.vs3_valid;

    // Loads read only the old destination, stores only the data register
    if (dispatch_kind == KindLoad) begin
      dispatch_slot.info.src[SrcVs3] = issue_all_uop_i.old_vd;
      dispatch_slot.info.src_valid = '0;
      dispatch_slot.info.src_valid[SrcVs3] = issue_all_uop_i.old_valid;
    end else if (dispatch_kind == KindStore) begin
      dispatch_slot.info.src_valid[SrcVs1] = 1'b0;
      dispatch_slot.info.src_valid[SrcVs2] = 1'b0;
    end

    // Take the scoreboard and the events of this cycle
    for (int s = 0; s < NumSrc; s++) begin
      for (int r = 0; r < RowsPerReg; r++) begin
        dispatch_slot.src_ready[s][r] = ready_all[dispatch_slot.info.src[s]][r];
        for (int e = 0; e < 2; e++) begin
          if (lg_rs_evt_i[e].valid && (lg_rs_evt_i[e].preg == dispatch_slot.info.src[s])
              && (lg_rs_evt_i[e].row == row_t'(r))) begin
            dispatch_slot.src_ready[s][r] = 1'b1;
          end
        end
      end
    end

    // Take a mask or post that arrives with the micro-op
    dispatch_slot.mask_seen = mask.valid && issue_all_uop_i.masked
        && (mask.ctx == issue_all_uop_i.ctx) && (mask.rob == issue_all_uop_i.rob);
    dispatch_slot.post_seen = '0;
    dispatch_slot.active = dispatch_body;
    if (dispatch_slot.mask_seen) begin
      for (int r = 0; r < RowsPerReg; r++) begin
        dispatch_slot.active[r] = dispatch_body[r]
            & (issue_all_uop_i.sew64 ? mask.sew64_bits[r] : mask.sew32_bits[r]);
      end
    end
    if (dispatch_kind == KindLoad) begin
      dispatch_slot.active = '0;
      if (post.valid && (post.ctx == issue_all_uop_i.ctx)
          && (post.rob == issue_all_uop_i.rob)) begin
        dispatch_slot.post_seen[post.row] = 1'b1;
        dispatch_slot.active[post.row] = post.delivered;
        if (post.end_byte != '0) dispatch_slot.info.scalar[15:0] = post.end_byte;
      end
    end
  end

  // Drop a micro-op of a context flushed in the same cycle
  assign dispatch = issue_rs_valid_i
      && !(ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == issue_all_uop_i.ctx));

  // Allocate the lowest free entry
  always_comb begin
    entry_free  = ~entry_valid;
    entry_alloc = '0;
    for (int i = RsEntries - 1; i >= 0; i--) begin
      if (entry_free[i]) begin
        entry_alloc = '0;
        entry_alloc[i] = dispatch;
      end
    end
  end

  // Entry array
  for (genvar i = 0; i < RsEntries; i++) begin : gen_entry
    sph_rs_entry u_entry (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .alloc_i      (entry_alloc[i]),
        .alloc_slot_i (dispatch_slot),
        .lg_rs_evt_i  (lg_rs_evt_i),
        .mask_i       (mask),
        .post_i       (post),
        .flush_valid_i(ctu_all_flush_i.valid),
        .flush_ctx_i  (ctu_all_flush_i.ctx),
        .issue_i      (entry_issue[i]),
        .valid_o      (entry_valid[i]),
        .eligible_o   (entry_eligible[i]),
        .info_o       (entry_info[i]),
        .row_o        (entry_row[i]),
        .active_o     (entry_active[i])
    );

    assign entry_ctx[i] = entry_info[i].ctx;
    assign path_req[PathOp][i] = entry_eligible[i] && (entry_info[i].kind == KindArith);
    assign path_req[PathXfer][i] = idx_pend_q[i] ? idx_eligible[i]
        : (entry_eligible[i] && (entry_info[i].kind == KindStore));
    assign path_req[PathLoad][i] = entry_eligible[i] && !idx_pend_q[i]
        && (entry_info[i].kind == KindLoad);
    assign entry_issue[i] = (path_pick[PathOp][i] && path_advance[PathOp])
        || (path_pick[PathXfer][i] && path_advance[PathXfer] && !idx_pend_q[i])
        || (path_pick[PathLoad][i] && path_advance[PathLoad]);
  end

  // Check the index row that the next step reads
  // Index steps of a load go out in dispatch order per context, and a load starts its rows only
  // on a free slot of the load-store queue, because the queue buffers few jobs per context. A
  // store sends its index rows first, then its data rows, into its own store data slots.
  always_comb begin
    for (int i = 0; i < RsEntries; i++) begin
      logic [3:0] pos;
      logic second;
      logic credit_ok;
      pos = 4'(idx_first_q[i]) + 4'(idx_step_q[i]);
      second = (pos >= 4'(RowsPerReg));
      idx_pos[i] = 3'(pos);
      credit_ok = (idx_step_q[i] != '0) || (idx_credit_q[entry_ctx[i]] != '0);
      idx_eligible[i] = entry_valid[i] && idx_pend_q[i] && idx_ready_q[i][second][row_t'(pos)]
          && (!idx_load_q[i] || ((idx_seq_q[i] == idx_walk_seq_q[entry_ctx[i]]) && credit_ok));
      idx_pick[i] = path_pick[PathXfer][i] && idx_pend_q[i];
    end
  end

  assign idx_take = |idx_pick && path_advance[PathXfer];

  always_comb begin
    idx_pick_src   = '0;
    idx_pick_row   = '0;
    idx_pick_last  = 1'b0;
    idx_pick_first = 1'b0;
    idx_pick_load  = 1'b0;
    for (int i = 0; i < RsEntries; i++) begin
      if (idx_pick[i]) begin
        idx_pick_load  = idx_load_q[i];
        idx_pick_first = (idx_step_q[i] == '0);
        idx_pick_src   = idx_src_q[i][idx_pos[i]>=3'(RowsPerReg)];
        idx_pick_row   = row_t'(idx_pos[i]);
        idx_pick_last  = ({1'b0, idx_step_q[i]} + 4'd1 == idx_rows_q[i]);
      end
    end
  end

  // Index walk state per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_pend_q  <= '0;
      idx_load_q  <= '0;
      idx_seq_q   <= '0;
      idx_step_q  <= '0;
      idx_rows_q  <= '0;
      idx_first_q <= '0;
      idx_src_q   <= '0;
      idx_ready_q <= '0;
    end else begin
      for (int i = 0; i < RsEntries; i++) begin
        if (entry_alloc[i]) begin
          idx_pend_q[i] <= issue_all_uop_i.idx_valid;
          idx_load_q[i] <= (issue_all_uop_i.op == OpLoad);
          idx_seq_q[i] <= idx_disp_seq_q[issue_all_uop_i.ctx];
          idx_step_q[i] <= '0;
          idx_rows_q[i] <= issue_all_uop_i.idx_rows;
          idx_first_q[i] <= issue_all_uop_i.idx_first_row;
          idx_src_q[i][0] <= issue_all_uop_i.idx0;
          idx_src_q[i][1] <= issue_all_uop_i.idx1;
          for (int k = 0; k < 2; k++) begin
            preg_t src;
            src = (k == 1) ? issue_all_uop_i.idx1 : issue_all_uop_i.idx0;
            for (int r = 0; r < RowsPerReg; r++) begin
              idx_ready_q[i][k][r] <= ready_all[src][r];
              for (int e = 0; e < 2; e++) begin
                if (lg_rs_evt_i[e].valid && (lg_rs_evt_i[e].preg == src)
                    && (lg_rs_evt_i[e].row == row_t'(r))) begin
                  idx_ready_q[i][k][r] <= 1'b1;
                end
              end
            end
          end
        end else if (idx_pend_q[i]) begin
          for (int k = 0; k < 2; k++) begin
            for (int e = 0; e < 2; e++) begin
              if (lg_rs_evt_i[e].valid && (lg_rs_evt_i[e].preg == idx_src_q[i][k])) begin
                idx_ready_q[i][k][lg_rs_evt_i[e].row] <= 1'b1;
              end
            end
          end
          if (idx_pick[i] && path_advance[PathXfer]) begin
            idx_step_q[i] <= idx_step_q[i] + 3'd1;
            if (idx_pick_last) idx_pend_q[i] <= 1'b0;
          end
          if (!entry_valid[i]) idx_pend_q[i] <= 1'b0;
        end
      end
    end
  end

  // Index job order and slot credit per context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_disp_seq_q <= '0;
      idx_walk_seq_q <= '0;
      for (int c = 0; c < NumCtx; c++) idx_credit_q[c] <= IdxCreditW'(IdxJobSlots);
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [IdxCreditW-1:0] credit;
        credit = idx_credit_q[c];
        if (lsq_rs_idx_free_i[c]) credit = credit + 1'b1;
        if (idx_take && idx_pick_load && idx_pick_first && (pick_info[PathXfer].ctx == ctx_t'(c)))
        begin
          credit = credit - 1'b1;
        end
        idx_credit_q[c] <= credit;
        if (dispatch && issue_all_uop_i.idx_valid && (issue_all_uop_i.op == OpLoad)
            && (issue_all_uop_i.ctx == ctx_t'(c))) begin
          idx_disp_seq_q[c] <= idx_disp_seq_q[c] + 1'b1;
        end
        if (idx_take && idx_pick_load && idx_pick_last && (pick_info[PathXfer].ctx == ctx_t'(c)))
        begin
          idx_walk_seq_q[c] <= idx_walk_seq_q[c] + 1'b1;
        end
        if (ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c))) begin
          idx_disp_seq_q[c] <= '0;
          idx_walk_seq_q[c] <= '0;
          idx_credit_q[c]   <= IdxCreditW'(IdxJobSlots);
        end
      end
    end
  end

  sph_rs_age #(
      .NumReq(NumPaths)
  ) u_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (entry_alloc),
      .alloc_ctx_i(issue_all_uop_i.ctx),
      .valid_i    (entry_valid),
      .ctx_i      (entry_ctx),
      .req_i      (path_req),
      .oldest_o   (path_oldest)
  );

  // One select per path
  for (genvar p = 0; p < NumPaths; p++) begin : gen_path
    sph_rs_select u_select (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_all_ctx_i(cfg_all_ctx_i),
        .flush_valid_i(ctu_all_flush_i.valid),
        .flush_ctx_i  (ctu_all_flush_i.ctx),
        .oldest_i     (path_oldest[p]),
        .ctx_i        (entry_ctx),
        .pick_o       (path_pick[p]),
        .pick_valid_o (path_pick_valid[p]),
        .advance_i    (path_advance[p])
    );

    // Read the picked entry
    always_comb begin
      pick_info[p]   = '0;
      pick_row[p]    = '0;
      pick_active[p] = '0;
      for (int i = 0; i < RsEntries; i++) begin
        if (path_pick[p][i]) begin
          pick_info[p]   = pick_info[p] | entry_info[i];
          pick_row[p]    = pick_row[p] | entry_row[i];
          pick_active[p] = pick_active[p] | entry_active[i];
        end
      end
    end

    assign path_free[p] = path_pick_valid[p] && path_advance[p]
        && (pick_row[p] == row_t'(RowsPerReg - 1)) && ((p != PathXfer) || !(|idx_pick));
    assign path_free_ctx[p] = pick_info[p].ctx;
  end

  // Pass load frees to the quota in cycles without an arithmetic free
  logic [NumCtx-1:0][RsCountW-1:0] load_free_q;
  logic [NumCtx-1:0][RsCountW-1:0] load_free_d;
  logic load_release;
  ctx_t load_release_ctx;
  logic quota_free_op;
  ctx_t quota_free_op_ctx;

  always_comb begin
    load_release = 1'b0;
    load_release_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (load_free_q[c] != '0) begin
        load_release = !path_free[PathOp];
        load_release_ctx = ctx_t'(c);
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      load_free_d[c] = load_free_q[c];
      if (path_free[PathLoad] && (path_free_ctx[PathLoad] == ctx_t'(c))) begin
        load_free_d[c] = load_free_d[c] + RsCountW'(1);
      end
      if (load_release && (load_release_ctx == ctx_t'(c))) begin
        load_free_d[c] = load_free_d[c] - RsCountW'(1);
      end
      if (ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c))) begin
        load_free_d[c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) load_free_q <= '0;
    else load_free_q <= load_free_d;
  end

  assign quota_free_op = path_free[PathOp] || load_release;
  assign quota_free_op_ctx = path_free[PathOp] ? path_free_ctx[PathOp] : load_release_ctx;

  // Entry shares and dispatch readiness
  sph_rs_quota u_quota (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_all_ctx_i    (cfg_all_ctx_i),
      .flush_valid_i    (ctu_all_flush_i.valid),
      .flush_ctx_i      (ctu_all_flush_i.ctx),
      .alloc_i          (dispatch),
      .alloc_ctx_i      (issue_all_uop_i.ctx),
      .free_op_i        (quota_free_op),
      .free_op_ctx_i    (quota_free_op_ctx),
      .free_xfer_i      (path_free[PathXfer]),
      .free_xfer_ctx_i  (path_free_ctx[PathXfer]),
      .in_flight_i      (issue_rs_valid_i),
      .in_flight_ctx_i  (issue_all_uop_i.ctx),
      .rs_issue_ready_o (rs_issue_ready_o),
      .rs_issue_shared_o(rs_issue_shared_o),
      .rs_issue_wait_o  (rs_issue_wait_o)
  );

  // Form the arithmetic step
  always_comb begin
    op_d.valid = 1'b1;
    op_d.ctx = pick_info[PathOp].ctx;
    op_d.epoch = pick_info[PathOp].epoch;
    op_d.rob = pick_info[PathOp].rob;
    op_d.op = pick_info[PathOp].op;
    op_d.fu = pick_info[PathOp].fu;
    op_d.sew64 = pick_info[PathOp].sew64;
    op_d.frm = pick_info[PathOp].frm;
    op_d.row = pick_row[PathOp];
    op_d.last = (pick_row[PathOp] == row_t'(RowsPerReg - 1));
    op_d.vd = pick_info[PathOp].vd;
    op_d.rd_vs1 = pick_info[PathOp].src_valid[SrcVs1];
    op_d.vs1 = pick_info[PathOp].src[SrcVs1];
    op_d.rd_vs2 = pick_info[PathOp].src_valid[SrcVs2];
    op_d.vs2 = pick_info[PathOp].src[SrcVs2];
    op_d.rd_vs3 = pick_info[PathOp].src_valid[SrcVs3];
    op_d.vs3 = pick_info[PathOp].src[SrcVs3];
    op_d.scalar = pick_info[PathOp].scalar;
    op_d.uop_idx = pick_info[PathOp].uop_idx;
    op_d.active = pick_active[PathOp];
  end

  // Take the delivered halves byte by byte, inside the byte bounds of a mask load
  // Every context offers the select at most its oldest entry, so the bounds are compared for
  // each context's candidate beside the arbitration, and the pick only chooses a finished mask.
  localparam int LgBytes = LgRowW / 8;
  localparam int RowBytes = RowW / 8;
  logic [LgBytes-1:0] load_bytes;
  logic load_partial;
  logic [NumCtx-1:0][LgBytes-1:0] cand_bytes;
  logic [NumCtx-1:0] cand_partial;
  logic [NumCtx-1:0] load_granted;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [31:0] scalar;
      row_t row;
      lg_halves_t active;
      logic old_valid;
      logic [15:0] first_byte;
      logic [15:0] end_byte;
      logic [15:0] position;
      scalar = '0;
      row = '0;
      active = '0;
      old_valid = 1'b0;
      for (int i = 0; i < RsEntries; i++) begin
        if (path_oldest[PathLoad][i] && (entry_ctx[i] == ctx_t'(c))) begin
          scalar = scalar | entry_info[i].scalar[31:0];
          row = row | entry_row[i];
          active = active | entry_active[i];
          old_valid = old_valid | entry_info[i].src_valid[SrcVs3];
        end
      end
      first_byte = scalar[31:16];
      end_byte   = scalar[15:0];
      for (int b = 0; b < LgBytes; b++) begin
        position = 16'(int'(row) * RowBytes + b) + 16'(lg_id_i) * 16'(LgBytes);
        cand_bytes[c][b] = active[b/4]
            && ((end_byte == '0) || ((position >= first_byte) && (position < end_byte)));
      end
      cand_partial[c] = old_valid && (cand_bytes[c] != '1);
    end
  end

  // Choose the mask of the granted context
  always_comb begin
    load_bytes   = '0;
    load_partial = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      load_granted[c] = 1'b0;
      for (int i = 0; i < RsEntries; i++) begin
        if (path_pick[PathLoad][i] && (entry_ctx[i] == ctx_t'(c))) load_granted[c] = 1'b1;
      end
      if (load_granted[c]) begin
        load_bytes   = load_bytes | cand_bytes[c];
        load_partial = load_partial | cand_partial[c];
      end
    end
  end

  // Form the load row step, which reads the old destination only for a partial row
  // The row's byte enables travel in scalar.
  always_comb begin
    load_d = '0;
    load_d.valid = 1'b1;
    load_d.ctx = pick_info[PathLoad].ctx;
    load_d.epoch = pick_info[PathLoad].epoch;
    load_d.rob = pick_info[PathLoad].rob;
    load_d.op = OpCopy;
    load_d.fu = FuAlu;
    load_d.sew64 = pick_info[PathLoad].sew64;
    load_d.row = pick_row[PathLoad];
    load_d.last = (pick_row[PathLoad] == row_t'(RowsPerReg - 1));
    load_d.vd = pick_info[PathLoad].vd;
    load_d.vs2 = pick_info[PathLoad].vd;
    load_d.rd_vs3 = load_partial;
    load_d.scalar = XlenW'(load_bytes);
    load_d.vs3 = pick_info[PathLoad].src[SrcVs3];
    load_d.uop_idx = pick_info[PathLoad].uop_idx;
    load_d.active = pick_active[PathLoad];
  end

  // Form the store or index transfer step
  always_comb begin
    xfer_d.valid = 1'b1;
    xfer_d.ctx   = pick_info[PathXfer].ctx;
    xfer_d.epoch = pick_info[PathXfer].epoch;
    xfer_d.rob   = pick_info[PathXfer].rob;
    xfer_d.kind  = XferStore;
    xfer_d.src   = pick_info[PathXfer].src[SrcVs3];
    xfer_d.row   = pick_row[PathXfer];
    xfer_d.last  = (pick_row[PathXfer] == row_t'(RowsPerReg - 1));
    if (|idx_pick) begin
      xfer_d.kind = XferIndex;
      xfer_d.src  = idx_pick_src;
      xfer_d.row  = idx_pick_row;
      xfer_d.last = idx_pick_last;
    end
  end

  // Refill each output register when it empties, is taken or is flushed
  assign op_flush = op_valid_q && ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == op_q.ctx);
  assign xfer_flush = xfer_valid_q && ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == xfer_q.ctx);
  assign path_advance[PathOp] = !op_valid_q || lg_rs_op_ready_i || op_flush;
  assign path_advance[PathXfer] = !xfer_valid_q || lg_rs_xfer_ready_i || xfer_flush;
  assign load_flush = load_valid_q && ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == load_q.ctx);
  assign path_advance[PathLoad] = !load_valid_q || lg_rs_load_ready_i || load_flush;
  assign op_valid_d = path_pick_valid[PathOp];
  assign xfer_valid_d = path_pick_valid[PathXfer];
  assign load_valid_d = path_pick_valid[PathLoad];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q   <= 1'b0;
      xfer_valid_q <= 1'b0;
      load_valid_q <= 1'b0;
    end else begin
      if (path_advance[PathOp]) op_valid_q <= op_valid_d;
      if (path_advance[PathXfer]) xfer_valid_q <= xfer_valid_d;
      if (path_advance[PathLoad]) load_valid_q <= load_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (path_advance[PathOp] && path_pick_valid[PathOp]) op_q <= op_d;
    if (path_advance[PathXfer] && path_pick_valid[PathXfer]) xfer_q <= xfer_d;
    if (path_advance[PathLoad] && path_pick_valid[PathLoad]) load_q <= load_d;
  end

  always_comb begin
    rs_lg_op_o = op_q;
    rs_lg_op_o.valid = op_valid_q;
    rs_lg_xfer_o = xfer_q;
    rs_lg_xfer_o.valid = xfer_valid_q;
    rs_lg_load_o = load_q;
    rs_lg_load_o.valid = load_valid_q;
  end

endmodule
