// Load address generation of one context

module sph_lsq_agen
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t cfg_i,
    input logic     flush_i,

    // Memory-order queue
    input moq_ptr_t                                    head_i,
    input moq_ptr_t                                    tail_i,
    input moq_ptr_t                                    commit_i,
    input moq_ptr_t                                    flush_tail_i,
    input mem_desc_t [MoqEntries-1:0]                  ent_desc_i,
    input logic      [MoqEntries-1:0]                  ent_ready_i,
    input logic      [MoqEntries-1:0]                  ent_blocked_i,
    input logic      [MoqEntries-1:0][UopsPerInsn-1:0] ent_disp_i,
    input vl_t       [MoqEntries-1:0]                  ent_wf_i,

    // Progress
    output moq_ptr_t       ag_ptr_o,
    output logic           ag_busy_o,
    output uop_idx_t       ag_uop_o,
    output logic           ag_fault_o,
    output vl_t            ag_fault_elem_o,
    output logic           ag_fault_mis_o,
    output logic           ag_cnt_valid_o,
    output uop_idx_t       ag_cnt_uop_o,
    output logic     [2:0] ag_cnt_beats_o,

    // Read requests
    output logic    [NumPorts-1:0] req_valid_o,
    output rd_req_t                req_o,
    input  logic    [NumPorts-1:0] req_ready_i
);

  localparam int RegLog = $clog2(RegBytes);

  typedef enum logic [2:0] {
    AgIdle,
    AgSetup,
    AgBurst,
    AgScale,
    AgStart,
    AgElem
  } ag_state_e;

  ag_state_e state_q;
  moq_ptr_t ptr_q;
  uop_idx_t uop_q;
  addr_t cur_q;
  addr_t last_q;
  addr_t acc_q;
  addr_t bound_q;
  vl_t elem_q;
  logic [$clog2(VlW + 1)-1:0] bit_q;

  moq_idx_t idx;
  mem_desc_t desc;
  logic is_load;
  int elem_log;
  int shift;
  logic emit;
  logic [PortW-1:0] port;
  vl_t body_hi;

  assign idx = ptr_q[MoqW-1:0];
  assign desc = ent_desc_i[idx];
  assign is_load = !desc.store && (desc.mode != MemFence);
  assign shift = desc.eew64 ? 3 : 2;
  assign elem_log = RegLog - shift;
  assign body_hi = (ent_wf_i[idx] < desc.vl) ? ent_wf_i[idx] : desc.vl;

  // Bound the byte range of the current micro-op
  logic [GroupByteW-1:0] uop_lo;
  logic [GroupByteW-1:0] uop_hi;
  always_comb begin
    logic [GroupByteW-1:0] reg_lo;
    logic [GroupByteW-1:0] reg_hi;
    logic [GroupByteW-1:0] body_lo_b;
    logic [GroupByteW-1:0] body_hi_b;
    reg_lo = GroupByteW'(uop_q) << RegLog;
    reg_hi = (GroupByteW'(uop_q) + 1'b1) << RegLog;
    body_lo_b = GroupByteW'(desc.vstart) << shift;
    body_hi_b = GroupByteW'(body_hi) << shift;
    uop_lo = (body_lo_b > reg_lo) ? body_lo_b : reg_lo;
    uop_hi = (body_hi_b < reg_hi) ? body_hi_b : reg_hi;
  end

  // Cut the next burst inside one chunk
  logic [1:0] burst_beats_m1;
  logic burst_last;
  logic [9:0] lines_left;
  always_comb begin
    logic [1:0] room;
    lines_left = last_q[15:6] - cur_q[15:6];
    room = 2'd3 - cur_q[7:6];
    burst_beats_m1 = (lines_left < 10'(room)) ? lines_left[1:0] : room;
    burst_last = (lines_left == 10'(burst_beats_m1));
  end

  // Check one strided element
  logic elem_mis;
  logic elem_out;
  logic elem_end;
  uop_idx_t elem_uop;
  always_comb begin
    elem_mis = desc.eew64 ? (cur_q[2:0] != '0) : (cur_q[1:0] != '0);
    elem_out = (cur_q < cfg_i.win_base) || (cur_q > bound_q);
    elem_end = (elem_q >= desc.vl);
    elem_uop = uop_idx_t'(elem_q >> elem_log);
  end

  // Form the request
  always_comb begin
    logic [GroupByteW+1:0] diff;
    logic [OfsW-1:0] half;
    diff = '0;
    half = '0;
    port = '0;
    req_o = '0;
    req_o.epoch = desc.epoch;
    req_o.moq = idx;
    req_o.early = 1'b1;
    if (state_q == AgElem) begin
      half = OfsW'(elem_q - (vl_t'(elem_uop) << elem_log)) << (desc.eew64 ? 1 : 0);
      req_o.uop = elem_uop;
      req_o.addr = {cur_q[AddrW-1:6], 6'b0};
      req_o.beats_m1 = '0;
      req_o.ofs = ofs_t'(half - OfsW'(cur_q[5:2]));
      req_o.single = 1'b1;
      req_o.elem = elem_q;
      req_o.early = !ent_disp_i[idx][elem_uop];
      port = (NumPorts > 1) ? PortW'(cur_q[8]) : '0;
    end else begin
      diff = (GroupByteW + 2)'(cur_q[GroupByteW-1:0]) - (GroupByteW + 2)'(desc.base[GroupByteW-1:0])
          - ((GroupByteW + 2)'(uop_q) << RegLog);
      req_o.uop = uop_q;
      req_o.addr = cur_q;
      req_o.beats_m1 = burst_beats_m1;
      req_o.ofs = ofs_t'($signed(diff) >>> 2);
      req_o.early = !ent_disp_i[idx][uop_q];
      port = (NumPorts > 1) ? PortW'(cur_q[8]) : '0;
    end
  end

  always_comb begin
    req_valid_o = '0;
    if (state_q == AgBurst || (state_q == AgElem && !elem_end && !elem_mis && !elem_out)) begin
      req_valid_o[port] = 1'b1;
    end
  end

  assign emit = |(req_valid_o & req_ready_i);

  assign ag_ptr_o = ptr_q;
  assign ag_busy_o = (state_q != AgIdle);
  assign ag_uop_o = (state_q == AgElem) ? elem_uop : uop_q;
  assign ag_fault_o = (state_q == AgElem) && !elem_end && (elem_mis || elem_out);
  assign ag_fault_elem_o = elem_q;
  assign ag_fault_mis_o = elem_mis;
  assign ag_cnt_valid_o = emit;
  assign ag_cnt_uop_o = req_o.uop;
  assign ag_cnt_beats_o = {1'b0, req_o.beats_m1} + 3'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AgIdle;
      ptr_q   <= '0;
      uop_q   <= '0;
      cur_q   <= '0;
      last_q  <= '0;
      acc_q   <= '0;
      bound_q <= '0;
      elem_q  <= '0;
      bit_q   <= '0;
    end else if (flush_i && ((ptr_q - head_i) >= (commit_i - head_i))) begin
      state_q <= AgIdle;
      ptr_q   <= flush_tail_i;
    end else begin
      unique case (state_q)
        AgIdle: begin
          if (ptr_q != tail_i && ent_ready_i[idx]) begin
            if (!is_load) begin
              ptr_q <= ptr_q + 1'b1;
            end else if (!ent_blocked_i[idx]) begin
              uop_q <= '0;
              if (desc.mode == MemUnit) begin
                state_q <= AgSetup;
              end else begin
                bound_q <= cfg_i.win_bound - (desc.eew64 ? addr_t'(8) : addr_t'(4));
                elem_q  <= desc.vstart;
                acc_q   <= '0;
                bit_q   <= VlW[$clog2(VlW+1)-1:0];
                state_q <= AgScale;
              end
            end
          end
        end

        AgSetup: begin
          if (uop_lo >= uop_hi) begin
            if ({1'b0, uop_q} + 1'b1 >= desc.nregs) begin
              ptr_q   <= ptr_q + 1'b1;
              state_q <= AgIdle;
            end else begin
              uop_q <= uop_q + 1'b1;
            end
          end else begin
            cur_q   <= (desc.base + addr_t'(uop_lo)) & ~(addr_t'(LineBytes) - 1'b1);
            last_q  <= (desc.base + addr_t'(uop_hi) - 1'b1) & ~(addr_t'(LineBytes) - 1'b1);
            state_q <= AgBurst;
          end
        end

        AgBurst: begin
          if (emit) begin
            cur_q <= cur_q + (addr_t'(burst_beats_m1) + 1'b1) * addr_t'(LineBytes);
            if (burst_last) begin
              if ({1'b0, uop_q} + 1'b1 >= desc.nregs) begin
                ptr_q   <= ptr_q + 1'b1;
                state_q <= AgIdle;
              end else begin
                uop_q   <= uop_q + 1'b1;
                state_q <= AgSetup;
              end
            end
          end
        end

        // Multiply vstart by the stride one bit per cycle
        AgScale: begin
          if (bit_q == '0) begin
            state_q <= AgStart;
          end else begin
            acc_q <= (acc_q << 1) + (desc.vstart[bit_q-1] ? desc.stride[AddrW-1:0] : '0);
            bit_q <= bit_q - 1'b1;
          end
        end

        AgStart: begin
          cur_q   <= desc.base + acc_q;
          state_q <= AgElem;
        end

        AgElem: begin
          if (elem_end || elem_mis || elem_out) begin
            ptr_q   <= ptr_q + 1'b1;
            state_q <= AgIdle;
          end else if (emit) begin
            elem_q <= elem_q + 1'b1;
            cur_q  <= cur_q + desc.stride[AddrW-1:0];
          end
        end

        default: state_q <= AgIdle;
      endcase
    end
  end

endmodule
