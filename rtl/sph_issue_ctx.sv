// Per-context decode, instruction queue and cracking

module sph_issue_ctx
  import sph_pkg::*;
  import sph_issue_pkg::*;
#(
    parameter int Ctx = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Core issue channel
    input  logic        core_issue_valid_i,
    input  core_issue_t core_issue_i,
    output logic        issue_core_ready_o,
    output logic        issue_core_vl_valid_o,
    output xlen_t       issue_core_vl_o,
    input  logic        core_issue_trap_ack_i,

    input logic   enable_i,
    input epoch_t epoch_i,

    // Flush with the committed state
    input logic   flush_i,
    input vtype_t flush_vtype_i,
    input logic   flush_vill_i,
    input vl_t    flush_vl_i,
    input vstart_t flush_vstart_i,

    // Memory descriptor
    output logic      desc_valid_o,
    output mem_desc_t desc_o,
    input  logic      desc_ready_i,
    input  moq_idx_t  moq_tail_i,

    // Fault-only-first result
    input logic fof_valid_i,
    input logic fof_trap_i,
    input vl_t  fof_vl_i,

    // Cracked micro-op to rename
    output logic       crack_valid_o,
    output crack_uop_t crack_o,
    input  logic       crack_take_i
);

  localparam int IqIdxW = $clog2(IqEntries);
  localparam int IqCntW = $clog2(IqEntries + 1);

  // Speculative vector state
  vtype_t vtype_q;
  logic vill_q;
  vl_t vl_q;
  vstart_t vstart_q;
  logic trap_wait_q;
  logic fof_wait_q;
  logic fof_end;

  // Decode
  iq_entry_t dec_entry;
  logic dec_mem_opcode;
  logic dec_desc_valid;
  mem_desc_t dec_desc;
  logic dec_vset;
  vtype_t dec_vset_vtype;
  logic dec_vset_vill;
  vl_t dec_vset_vl;
  logic dec_vstart_we;
  vstart_t dec_vstart;

  sph_issue_decode u_decode (
      .issue_i     (core_issue_i),
      .vtype_i     (vtype_q),
      .vill_i      (vill_q),
      .vl_i        (vl_q),
      .vstart_i    (vstart_q),
      .moq_i       (moq_tail_i),
      .entry_o     (dec_entry),
      .mem_opcode_o(dec_mem_opcode),
      .desc_valid_o(dec_desc_valid),
      .desc_o      (dec_desc),
      .vset_o      (dec_vset),
      .vset_vtype_o(dec_vset_vtype),
      .vset_vill_o (dec_vset_vill),
      .vset_vl_o   (dec_vset_vl),
      .vstart_we_o (dec_vstart_we),
      .vstart_o    (dec_vstart)
  );

  // Accept from the core
  logic [IqCntW-1:0] iq_count_q;
  logic iq_room;
  logic accept;

  assign iq_room = (iq_count_q != IqCntW'(IqEntries));
  assign issue_core_ready_o = enable_i && iq_room && !trap_wait_q && !fof_wait_q && !flush_i &&
      (!dec_mem_opcode || desc_ready_i);
  assign accept = core_issue_valid_i && issue_core_ready_o;

  // Send the memory descriptor
  assign desc_valid_o = accept && dec_desc_valid;

  always_comb begin
    desc_o = dec_desc;
    desc_o.ctx = ctx_t'(Ctx);
    desc_o.epoch = epoch_i;
  end

  // Update the speculative state
  logic state_en;
  vtype_t vtype_d;
  logic vill_d;
  vl_t vl_d;
  logic vstart_en;
  vstart_t vstart_d;

  always_comb begin
    state_en = flush_i || (accept && dec_vset) || fof_end;
    vtype_d = dec_vset_vtype;
    vill_d = dec_vset_vill;
    vl_d = dec_vset_vl;
    vstart_en = flush_i || (accept && dec_vstart_we);
    vstart_d = dec_vstart;
    if (fof_end) begin
      vtype_d = vtype_q;
      vill_d  = vill_q;
      vl_d    = fof_vl_i;
    end
    if (flush_i) begin
      vtype_d = flush_vtype_i;
      vill_d = flush_vill_i;
      vl_d = flush_vl_i;
      vstart_d = flush_vstart_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtype_q <= '0;
      vill_q <= 1'b1;
      vl_q <= '0;
    end else if (state_en) begin
      vtype_q <= vtype_d;
      vill_q <= vill_d;
      vl_q <= vl_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vstart_q <= '0;
    end else if (vstart_en) begin
      vstart_q <= vstart_d;
    end
  end

  // Hold issue after a trap until the core acknowledges
  logic trap_wait_en;

  assign trap_wait_en = flush_i || core_issue_trap_ack_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trap_wait_q <= 1'b0;
    end else if (trap_wait_en) begin
      trap_wait_q <= flush_i;
    end
  end

  // Hold issue behind a fault-only-first load until every line has returned or been cut
  // An element-0 fault keeps the hold until the trap's flush, so nothing younger is decoded with
  // a vl that the trap will restore.
  logic fof_start;
  logic fof_wait_en;
  logic [CoreTagW-1:0] fof_tag_q;

  assign fof_start = accept && dec_entry.fof;
  assign fof_end = fof_valid_i && fof_wait_q && !fof_trap_i && !flush_i;
  assign fof_wait_en = flush_i || fof_start || fof_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fof_wait_q <= 1'b0;
    end else if (fof_wait_en) begin
      fof_wait_q <= fof_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fof_start) begin
      fof_tag_q <= core_issue_i.tag;
    end
  end

  // Close the load with a vset entry that commits the new vl and sends the response
  iq_entry_t fof_entry;

  always_comb begin
    fof_entry = '0;
    fof_entry.kind = KindSingle;
    fof_entry.op = OpVset;
    fof_entry.fu = FuNone;
    fof_entry.tag = fof_tag_q;
    fof_entry.vset = 1'b1;
    fof_entry.fof = 1'b1;
    fof_entry.vtype = vtype_q;
    fof_entry.vill = vill_q;
    fof_entry.vl = fof_vl_i;
    fof_entry.vstart = vstart_q;
  end

  // Return vl of vset in the next cycle
  logic vl_out_en;
  logic vl_valid_q;
  vl_t  vl_out_q;

  assign vl_out_en = accept && dec_vset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vl_valid_q <= 1'b0;
    end else begin
      vl_valid_q <= vl_out_en;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vl_out_q <= '0;
    end else if (vl_out_en) begin
      vl_out_q <= dec_vset_vl;
    end
  end

  assign issue_core_vl_valid_o = vl_valid_q;
  assign issue_core_vl_o = XlenW'(vl_out_q);

  // Instruction queue
  iq_entry_t [IqEntries-1:0] iq_q;
  logic [IqIdxW-1:0] iq_head_q;
  logic [IqIdxW-1:0] iq_tail_q;
  logic iq_push;
  logic iq_pop;
  logic iq_ptr_en;
  logic [IqCntW-1:0] iq_count_d;

  // The load has left the queue by the time its result comes, so the closing entry has room
  assign iq_push = accept || fof_end;

  always_ff @(posedge clk_i) begin
    if (iq_push) begin
      iq_q[iq_tail_q] <= fof_end ? fof_entry : dec_entry;
    end
  end

  assign iq_ptr_en = flush_i || iq_push || iq_pop;

  always_comb begin
    iq_count_d = iq_count_q + IqCntW'(iq_push) - IqCntW'(iq_pop);
    if (flush_i) begin
      iq_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_head_q  <= '0;
      iq_tail_q  <= '0;
      iq_count_q <= '0;
    end else if (iq_ptr_en) begin
      iq_count_q <= iq_count_d;
      if (flush_i) begin
        iq_head_q <= '0;
        iq_tail_q <= '0;
      end else begin
        iq_head_q <= iq_head_q + IqIdxW'(iq_pop);
        iq_tail_q <= iq_tail_q + IqIdxW'(iq_push);
      end
    end
  end

  // Crack the head instruction one register at a time
  iq_entry_t head;
  logic head_valid;
  logic [2:0] uop_count_q;
  logic [2:0] uop_idx;
  logic uop_last;
  logic crack_valid_q;
  crack_uop_t crack_q;
  crack_uop_t crack_d;
  logic crack_load;
  logic crack_en;
  logic uop_count_en;
  logic phase_q;
  logic reg_done;
  logic merge_swap;

  assign head = iq_q[iq_head_q];
  assign head_valid = (iq_count_q != '0);
  assign uop_idx = head.uop_first + uop_count_q;
  assign uop_last = (uop_idx == head.uop_last);
  assign crack_load = head_valid && (!crack_valid_q || crack_take_i) && !flush_i;
  assign reg_done = (head.kind != KindMerge) || phase_q;
  assign iq_pop = crack_load && uop_last && reg_done;

  // Clamp vstart and vl to this register
  vl_t reg_base;
  vl_t reg_elems;
  reg_elem_t body_start;
  reg_elem_t body_end;

  always_comb begin
    if (head.sew64) begin
      reg_base  = vl_t'(uop_idx) << (ElemShift - 1);
      reg_elems = vl_t'(MaxElemsPerReg / 2);
    end else begin
      reg_base  = vl_t'(uop_idx) << ElemShift;
      reg_elems = vl_t'(MaxElemsPerReg);
    end
    if (head.vstart <= vstart_t'(reg_base)) begin
      body_start = '0;
    end else if ((head.vstart - vstart_t'(reg_base)) >= vstart_t'(reg_elems)) begin
      body_start = reg_elem_t'(reg_elems);
    end else begin
      body_start = reg_elem_t'(head.vstart - vstart_t'(reg_base));
    end
    if (head.vl <= reg_base) begin
      body_end = '0;
    end else if ((head.vl - reg_base) >= reg_elems) begin
      body_end = reg_elem_t'(reg_elems);
    end else begin
      body_end = reg_elem_t'(head.vl - reg_base);
    end
  end

  // Form the micro-op
  logic partial;

  assign partial = (body_start != '0) || (body_end != reg_elem_t'(reg_elems));

  always_comb begin
    crack_d = '0;
    crack_d.op = head.op;
    crack_d.fu = head.fu;
    crack_d.sew64 = head.sew64;
    crack_d.frm = head.frm;
    crack_d.masked = head.masked;
    crack_d.uop_idx = uop_idx;
    crack_d.first = (uop_count_q == '0);
    crack_d.last = uop_last;
    crack_d.vd = head.vd + areg_t'(uop_idx);
    crack_d.vs1_valid = head.vs1_valid;
    crack_d.vs1 = head.vs1 + areg_t'(uop_idx);
    crack_d.vs2_valid = head.vs2_valid;
    crack_d.vs2 = head.vs2 + areg_t'(uop_idx);
    crack_d.scalar = head.scalar;
    crack_d.body_start = body_start;
    crack_d.body_end = body_end;
    crack_d.moq = head.moq;
    crack_d.tag = head.tag;
    crack_d.trap = head.trap;
    crack_d.vset = head.vset;
    crack_d.fof = head.fof;
    crack_d.vtype = head.vtype;
    crack_d.vill = head.vill;
    crack_d.vl = head.vl;
    crack_d.vstart_write = head.vstart_write;
    crack_d.vstart_next = head.vstart_next;
    crack_d.has_scalar = head.has_scalar;
    unique case (head.kind)
      // Multiply-adds read vd as the accumulator whatever the mask and body
      KindArith: begin
        crack_d.to_rs = 1'b1;
        crack_d.to_xlu = head.masked;
        crack_d.wait_lg = 1'b1;
        crack_d.vd_valid = 1'b1;
        crack_d.old_valid = head.masked || partial;
        crack_d.vs3_valid = head.accumulate || head.masked || partial;
      end
      // Loads always read the old destination because a fault can cut any row
      KindLoad: begin
        crack_d.to_rs = 1'b1;
        crack_d.to_lsq = 1'b1;
        crack_d.wait_lg = 1'b1;
        crack_d.wait_lsq = 1'b1;
        crack_d.vd_valid = 1'b1;
        crack_d.old_valid = 1'b1;
        crack_d.vs3_valid = 1'b1;
        crack_d.mem = 1'b1;
        crack_d.to_xlu = head.masked;
      end
      KindStore: begin
        crack_d.to_rs = 1'b1;
        crack_d.to_lsq = 1'b1;
        crack_d.wait_lsq = 1'b1;
        crack_d.vs3_valid = 1'b1;
        crack_d.store = 1'b1;
        crack_d.mem = 1'b1;
        crack_d.to_xlu = head.masked;
      end
      KindFence: begin
        crack_d.to_lsq = 1'b1;
        crack_d.wait_lsq = 1'b1;
        crack_d.mem = 1'b1;
        crack_d.body_start = '0;
        crack_d.body_end = '0;
      end
      KindScalar: begin
        crack_d.to_xlu = 1'b1;
        crack_d.wait_xlu = 1'b1;
        crack_d.vs2 = head.vs2;
        crack_d.body_start = '0;
        crack_d.body_end = reg_elem_t'(1);
      end
      // Compares and reductions rename their one destination at the last
      // micro-op, after every earlier micro-op has read its sources
      KindCompare: begin
        crack_d.to_rs = 1'b1;
        crack_d.to_xlu = 1'b1;
        crack_d.wait_lg = 1'b1;
        crack_d.wait_xlu = uop_last;
        crack_d.vd_valid = uop_last;
        crack_d.vd = head.vd;
        crack_d.old_valid = head.masked || partial;
        crack_d.vs3_valid = head.masked || partial;
      end
      KindReduce: begin
        crack_d.to_xlu = 1'b1;
        crack_d.wait_xlu = 1'b1;
        crack_d.vd_valid = uop_last;
        crack_d.vd = head.vd;
        crack_d.vs1 = head.vs1;
      end
      // A merge first moves vs2 into the body of vd, then moves vs1 or the
      // scalar under the mask. When vs1 is vd the two swap roles and the
      // cross-lane unit inverts the mask, so that no source is read after
      // vd is renamed.
      KindMerge: begin
        crack_d.to_rs = 1'b1;
        crack_d.wait_lg = 1'b1;
        crack_d.vd_valid = 1'b1;
        crack_d.vs2_valid = 1'b0;
        crack_d.vs1_valid = 1'b1;
        crack_d.first = (uop_count_q == '0) && !phase_q;
        crack_d.last = uop_last && phase_q;
        if (!phase_q) begin
          crack_d.op = OpMv;
          crack_d.masked = 1'b0;
          crack_d.vs1 = (merge_swap ? head.vs1 : head.vs2) + areg_t'(uop_idx);
          crack_d.old_valid = partial;
          crack_d.vs3_valid = partial;
        end else begin
          crack_d.op = merge_swap ? OpMergeInv : OpMerge;
          crack_d.to_xlu = 1'b1;
          crack_d.vs1_valid = head.vs1_valid;
          crack_d.vs1 = (merge_swap ? head.vs2 : head.vs1) + areg_t'(uop_idx);
          crack_d.old_valid = 1'b1;
          crack_d.vs3_valid = 1'b1;
        end
      end
      // Every register of a gather is written, because any index can reach
      // any source register
      KindGather: begin
        crack_d.to_xlu = 1'b1;
        crack_d.wait_xlu = 1'b1;
        crack_d.vd_valid = 1'b1;
        crack_d.old_valid = 1'b1;
        if (head.op == OpCompress) crack_d.vs1 = head.vs1;
      end
      KindMaskLogic: begin
        crack_d.to_rs = 1'b1;
        crack_d.wait_lg = 1'b1;
        crack_d.vd_valid = 1'b1;
        crack_d.old_valid = 1'b1;
        crack_d.vs3_valid = 1'b1;
        crack_d.body_start = '0;
        crack_d.body_end = reg_elem_t'(reg_elems);
      end
      default: begin
        crack_d.body_start = '0;
        crack_d.body_end   = '0;
      end
    endcase

    // Name the index rows of an indexed load or store micro-op
    // Index EEW 64 at SEW 32 reads two registers, index EEW 32 at SEW 64 half of one.
    if (head.idx_valid && (head.kind inside {KindLoad, KindStore})) begin
      crack_d.idx_valid = 1'b1;
      crack_d.idx_rows  = 4'(RowsPerReg);
      if (head.idx64 && !head.sew64) begin
        crack_d.vs2 = head.vs2 + areg_t'({uop_idx, 1'b0});
        crack_d.vs1 = head.vs2 + areg_t'({uop_idx, 1'b1});
        crack_d.idx_rows = 4'(2 * RowsPerReg);
      end else if (!head.idx64 && head.sew64) begin
        crack_d.vs2 = head.vs2 + areg_t'(uop_idx[2:1]);
        crack_d.vs1 = crack_d.vs2;
        crack_d.idx_first_row = uop_idx[0] ? row_t'(RowsPerReg / 2) : '0;
        crack_d.idx_rows = 4'(RowsPerReg / 2);
      end else begin
        crack_d.vs1 = crack_d.vs2;
      end
    end
  end

  assign crack_en = crack_load || crack_take_i || flush_i;
  assign uop_count_en = (crack_load && reg_done) || flush_i;
  assign merge_swap = head.vs1_valid && (head.vs1 == head.vd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else if (flush_i) begin
      phase_q <= 1'b0;
    end else if (crack_load && (head.kind == KindMerge)) begin
      phase_q <= !phase_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crack_valid_q <= 1'b0;
    end else if (crack_en) begin
      crack_valid_q <= crack_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crack_load) begin
      crack_q <= crack_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_count_q <= '0;
    end else if (uop_count_en) begin
      uop_count_q <= (flush_i || uop_last) ? '0 : uop_count_q + 3'd1;
    end
  end

  assign crack_valid_o = crack_valid_q;
  assign crack_o = crack_q;

endmodule
