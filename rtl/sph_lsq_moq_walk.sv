// Report walker of a memory-order queue

module sph_lsq_moq_walk
  import sph_pkg::*;
  import sph_lsq_pkg::*;
#(
    parameter bit Stores = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Queue state
    input moq_ptr_t                                                                 head_i,
    input moq_ptr_t                                                                 tail_i,
    input moq_ptr_t                                                                 commit_i,
    input moq_ptr_t                                                                 flush_tail_i,
    input logic      [MoqEntries-1:0]                                               valid_i,
    input logic      [MoqEntries-1:0]                                               ready_i,
    input mem_desc_t [MoqEntries-1:0]                                               desc_i,
    input vl_t       [MoqEntries-1:0]                                               wf_i,
    input logic      [MoqEntries-1:0]                                               wf_mis_i,
    input logic      [MoqEntries-1:0][            1:0]                              wf_byte_i,
    input vl_t       [MoqEntries-1:0]                                               bus_fault_i,
    input logic      [MoqEntries-1:0][UopsPerInsn-1:0]                              disp_i,
    input rob_idx_t  [MoqEntries-1:0][UopsPerInsn-1:0]                              rob_i,
    input logic      [MoqEntries-1:0][UopsPerInsn-1:0][RowsPerReg-1:0][RowCntW-1:0] cnt_i,

    // Address generation
    input moq_ptr_t ag_ptr_i,
    input logic     ag_busy_i,
    input uop_idx_t ag_uop_i,

    // Store data and mask of the micro-op at the walker
    output moq_idx_t                      wk_idx_o,
    output uop_idx_t                      wk_uop_o,
    output rob_idx_t                      wk_rob_o,
    input  logic                          sdb_look_ready_i,
    input  logic                          wk_mask_ready_i,
    input  logic     [MaxElemsPerReg-1:0] wk_mask_i,

    // Reports
    output logic                  rpt_valid_o,
    output logic                  rpt_post_o,
    output logic                  rpt_done_o,
    output lsq_done_t             rpt_done_data_o,
    output row_post_t [NumLg-1:0] rpt_post_data_o,
    input  logic                  rpt_grant_i,

    // Fault-only-first result
    output logic fof_valid_o,
    output logic fof_trap_o,
    output vl_t  fof_vl_o
);

  localparam int MaskIdxW = $clog2(MaxElemsPerReg);

  typedef enum logic [1:0] {
    WkIdle,
    WkUop,
    WkPost
  } wk_state_e;

  moq_ptr_t wk_q;
  uop_idx_t wk_uop_q;
  row_t wk_row_q;
  wk_state_e wk_state_q;

  moq_idx_t wk_idx;
  mem_desc_t wk_desc;
  logic wk_here;
  logic wk_skip;
  logic wk_live;
  logic wk_agen_past;
  logic wk_uop_ready;
  logic wk_fault;
  vl_t wk_fault_elem;
  cause_t wk_cause;
  logic wk_emit;
  logic wk_last_uop;
  int wk_log;

  function automatic logic [MoqPtrW-1:0] ring_dist(input moq_ptr_t ptr, input moq_ptr_t base);
    return ptr - base;
  endfunction

  function automatic int epr_log(input logic eew64);
    return $clog2(RegBytes) - (eew64 ? 3 : 2);
  endfunction

  // Indexed accesses size their data by SEW, every other access by EEW
  function automatic logic data64(input mem_mode_e mode, input logic sew64, input logic eew64);
    return (mode inside {MemIdxOrd, MemIdxUnord}) ? sew64 : eew64;
  endfunction

  assign wk_idx  = wk_q[MoqW-1:0];
  assign wk_desc = desc_i[wk_idx];
  assign wk_log  = epr_log(data64(wk_desc.mode, wk_desc.sew64, wk_desc.eew64));

  // Pass over the entries of the other walker
  // The load walker also reports fences, and the store walker steps over them.
  assign wk_here = (wk_q != tail_i) && valid_i[wk_idx] && ready_i[wk_idx];
  assign wk_skip = Stores ? !wk_desc.store : wk_desc.store;

  always_comb begin
    logic [VlW:0] uop_lo;
    logic [VlW:0] uop_hi;
    vl_t fe;
    uop_lo = (VlW + 1)'(wk_uop_q) << wk_log;
    uop_hi = ((VlW + 1)'(wk_uop_q) + 1'b1) << wk_log;
    wk_live = ((VlW + 1)'(wk_desc.vl) > uop_lo) && ((VlW + 1)'(wk_desc.vstart) < uop_hi);
    wk_last_uop = ({1'b0, wk_uop_q} + 1'b1) >= wk_desc.nregs;
    wk_agen_past = (ring_dist(ag_ptr_i, head_i) > ring_dist(wk_q, head_i)) ||
        ((ag_ptr_i == wk_q) && ag_busy_i && (ag_uop_i > wk_uop_q));
    fe = (bus_fault_i[wk_idx] < wf_i[wk_idx]) ? bus_fault_i[wk_idx] : wf_i[wk_idx];
    wk_fault_elem = fe;
    wk_fault = (fe < wk_desc.vl) && ((VlW + 1)'(fe) >= uop_lo) && ((VlW + 1)'(fe) < uop_hi)
        && !(wk_desc.fof && (fe != '0));
    if (wk_desc.store) begin
      wk_cause = wf_mis_i[wk_idx] ? CauseStoreMisaligned : CauseStoreAccess;
    end else if (bus_fault_i[wk_idx] < wf_i[wk_idx]) begin
      wk_cause = CauseLoadAccess;
    end else begin
      wk_cause = wf_mis_i[wk_idx] ? CauseLoadMisaligned : CauseLoadAccess;
    end
    if (wk_desc.store) begin
      // A strided store has its window checked by address generation
      wk_uop_ready = sdb_look_ready_i && ((wk_desc.mode != MemStrided) || wk_agen_past);
    end else begin
      wk_uop_ready = disp_i[wk_idx][wk_uop_q] && wk_agen_past && wk_mask_ready_i;
    end
  end

  // Post a row once no line counted at or below it is pending
  // Rows below were posted with their counts at zero, and address generation has passed the
  // micro-op, so only the count of this row is read.
  logic wk_row_clear;
  assign wk_row_clear = (cnt_i[wk_idx][wk_uop_q][wk_row_q] == '0);

  assign wk_idx_o = wk_idx;
  assign wk_uop_o = wk_uop_q;
  assign wk_rob_o = rob_i[wk_idx][wk_uop_q];

  // Report a fault of a word-run EEW 8 access at its first byte
  // The first word of the body may start at a byte vstart, which the stride holds.
  vstart_t wk_fault_byte;
  always_comb begin
    wk_fault_byte = vstart_t'(wk_fault_elem);
    if (wk_desc.mode == MemWhole) begin
      wk_fault_byte = (vstart_t'(wk_fault_elem) << 2) + vstart_t'(wf_byte_i[wk_idx]);
    end
  end

  // Build the report of the walker
  // Row 0 of a load is posted from WkUop, so that a micro-op takes one cycle a row.
  always_comb begin
    vl_t body_hi;
    rpt_valid_o = 1'b0;
    rpt_post_o = 1'b0;
    rpt_done_o = 1'b0;
    rpt_done_data_o = '0;
    rpt_done_data_o.valid = 1'b1;
    rpt_done_data_o.epoch = wk_desc.epoch;
    rpt_done_data_o.rob = rob_i[wk_idx][wk_uop_q];
    rpt_done_data_o.fault = wk_fault;
    rpt_done_data_o.cause = wk_fault ? wk_cause : '0;
    rpt_done_data_o.fault_elem = wk_fault ? wk_fault_byte : '0;
    body_hi = (wk_fault_elem < wk_desc.vl) ? wk_fault_elem : wk_desc.vl;
    for (int g = 0; g < NumLg; g++) begin
      rpt_post_data_o[g] = '0;
      rpt_post_data_o[g].valid = 1'b1;
      rpt_post_data_o[g].epoch = wk_desc.epoch;
      rpt_post_data_o[g].rob = rob_i[wk_idx][wk_uop_q];
      rpt_post_data_o[g].row = wk_row_q;
      for (int h = 0; h < LgHalves; h++) begin
        logic [VlW+1:0] elem;
        logic [MaskIdxW-1:0] mask_idx;
        elem = ((VlW + 2)'(wk_uop_q) << wk_log)
            + ((VlW + 2)'((int'(wk_row_q) * RowHalvesLsq + g * LgHalves + h)) >> (wk_desc.eew64 ? 1 : 0));
        mask_idx = MaskIdxW'(elem) & MaskIdxW'((1 << wk_log) - 1);
        rpt_post_data_o[g].delivered[h] = (elem >= (VlW + 2)'(wk_desc.vstart))
            && (elem < (VlW + 2)'(body_hi)) && (!wk_desc.masked || wk_mask_i[mask_idx]);

        // Take every half that holds a body byte of a mask load
        if (wk_desc.mode == MemMask) begin
          elem = (VlW + 2)'((int'(wk_row_q) * RowHalvesLsq + g * LgHalves + h) * 4);
          rpt_post_data_o[g].delivered[h] = (elem + (VlW + 2)'(3) >= (VlW + 2)'(wk_desc.vstart))
              && (elem < (VlW + 2)'(body_hi));
        end
      end
      if (wk_desc.mode == MemMask) rpt_post_data_o[g].end_byte = 16'(body_hi);
    end
    if (wk_state_q == WkIdle && wk_here && !Stores && wk_desc.mode == MemFence) begin
      rpt_valid_o = (wk_q == head_i) && disp_i[wk_idx][0];
      rpt_done_o = 1'b1;
      rpt_done_data_o.rob = rob_i[wk_idx][0];
      rpt_done_data_o.fault = 1'b0;
      rpt_done_data_o.cause = '0;
      rpt_done_data_o.fault_elem = '0;
    end else if (wk_state_q == WkUop && wk_live && wk_desc.store) begin
      rpt_valid_o = wk_uop_ready;
      rpt_done_o  = 1'b1;
    end else if (wk_state_q == WkUop && wk_live) begin
      rpt_valid_o = wk_uop_ready && wk_row_clear;
      rpt_post_o  = 1'b1;
      rpt_done_o  = (wk_row_q == row_t'(RowsPerReg - 1));
    end else if (wk_state_q == WkPost) begin
      rpt_valid_o = wk_row_clear;
      rpt_post_o  = 1'b1;
      rpt_done_o  = (wk_row_q == row_t'(RowsPerReg - 1));
    end
  end

  assign wk_emit = rpt_valid_o && rpt_grant_i;

  // Give decode the new vl as the walker leaves a fault-only-first load
  // The walker reaches the last micro-op only after every line of the earlier ones is in, and
  // leaves it after its own lines, so the lowest fault is final by then.
  logic wk_leave;
  logic wk_row_last;

  assign wk_row_last = (wk_row_q == row_t'(RowsPerReg - 1));
  assign wk_leave = !flush_i && wk_last_uop && (((wk_state_q == WkUop) && !wk_live)
      || (rpt_post_o && wk_emit && wk_row_last));
  assign fof_valid_o = wk_leave && !wk_desc.store && wk_desc.fof;
  assign fof_trap_o = (wk_fault_elem == '0) && (wk_fault_elem < wk_desc.vl);
  assign fof_vl_o = (wk_fault_elem < wk_desc.vl) ? wk_fault_elem : wk_desc.vl;

  // Walk the entries in program order and report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wk_q <= '0;
      wk_uop_q <= '0;
      wk_row_q <= '0;
      wk_state_q <= WkIdle;
    end else if (flush_i && (ring_dist(wk_q, head_i) >= ring_dist(commit_i, head_i))) begin
      wk_q <= flush_tail_i;
      wk_uop_q <= '0;
      wk_row_q <= '0;
      wk_state_q <= WkIdle;
    end else begin
      unique case (wk_state_q)
        WkIdle: begin
          if (wk_here) begin
            if (wk_skip) begin
              wk_q <= wk_q + 1'b1;
            end else if (wk_desc.mode == MemFence) begin
              if (wk_emit) wk_q <= wk_q + 1'b1;
            end else begin
              wk_uop_q   <= '0;
              wk_row_q   <= '0;
              wk_state_q <= WkUop;
            end
          end
        end
        WkUop, WkPost: begin
          if (((wk_state_q == WkUop) && !wk_live) || (wk_desc.store && wk_emit)
              || (rpt_post_o && wk_emit && wk_row_last)) begin
            wk_row_q <= '0;
            if (wk_last_uop) begin
              wk_q <= wk_q + 1'b1;
              wk_state_q <= WkIdle;
            end else begin
              wk_uop_q   <= wk_uop_q + 1'b1;
              wk_state_q <= WkUop;
            end
          end else if (rpt_post_o && wk_emit) begin
            wk_row_q   <= wk_row_q + 1'b1;
            wk_state_q <= WkPost;
          end
        end
        default: wk_state_q <= WkIdle;
      endcase
    end
  end

  // Fields that the walker does not read
  logic unused_fields;
  assign unused_fields = ^{wk_desc};

endmodule
