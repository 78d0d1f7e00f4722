// Cross-lane register gather

module sph_xlu_gather
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCtx-1:0] flush_i,

    // Job at the head of each context
    input logic  [NumCtx-1:0]                          start_i,
    input logic  [NumCtx-1:0]                          clear_i,
    input logic  [NumCtx-1:0]                          sew64_i,
    input logic  [NumCtx-1:0]                          by_scalar_i,
    input logic  [NumCtx-1:0]                          compress_i,
    input logic  [NumCtx-1:0]                          last_i,
    input logic  [NumCtx-1:0][     2:0]                uop_idx_i,
    input logic  [NumCtx-1:0][RowW-1:0]                mask_i,
    input xlen_t [NumCtx-1:0]                          scalar_i,
    input logic  [NumCtx-1:0][     3:0]                count_i,
    input preg_t [NumCtx-1:0]                          vs1_i,
    input preg_t [NumCtx-1:0]                          old_i,
    input preg_t [NumCtx-1:0][     7:0]                table_i,
    input logic  [NumCtx-1:0][     3:0][RowHalves-1:0] active_i,

    // Reads, granted by the unit's arbiter
    output logic  [NumCtx-1:0]      want_o,
    output preg_t [NumCtx-1:0]      preg_o,
    output row_t  [NumCtx-1:0]      row_o,
    output logic  [NumCtx-1:0][1:0] use_o,
    output logic  [NumCtx-1:0][4:0] src_o,
    input  logic  [NumCtx-1:0]      grant_i,
    input  logic  [NumCtx-1:0]      reads_held_i,
    output logic  [NumCtx-1:0]      done_o,

    // Returned rows
    input  logic            ret_valid_i,
    input  ctx_t            ret_ctx_i,
    input  logic [     1:0] ret_use_i,
    input  logic [     4:0] ret_src_i,
    input  logic [RowW-1:0] ret_data_i,
    output logic [RowW-1:0] merged_o
);

  localparam int HalfW = 32;
  localparam int SrcW = 5;
  localparam int PosW = $clog2(RowHalves);
  localparam int Sources = 8 * RowsPerReg;
  localparam int ElemShift32 = $clog2(RowHalves);
  localparam int ElemShift64 = $clog2(NumLanes);
  localparam int RegShift32 = $clog2(MaxElemsPerReg);
  localparam logic [1:0] UseIndex = 2'd0;
  localparam logic [1:0] UseSource = 2'd1;
  localparam logic [1:0] UseOld = 2'd2;
  localparam int WalkW = SrcW + 1;
  localparam int RankW = $clog2(8 * MaxElemsPerReg + 1);
  localparam int CountW = $clog2(RowHalves + 1);

  typedef enum logic [2:0] {
    PhaseIndex,
    PhaseWait,
    PhaseSource,
    PhaseOld,
    PhaseDone
  } phase_e;

  typedef struct packed {
    logic valid;
    logic [SrcW-1:0] src;
    logic [PosW-1:0] pos;
  } index_t;

  // Place one index: in range, source row and position in that row
  function automatic index_t place(xlen_t value, logic sew64, logic [3:0] count);
    index_t index;
    xlen_t  regs;
    if (sew64) begin
      regs = value >> (RegShift32 - 1);
      index.src = SrcW'(value >> ElemShift64);
      index.pos = PosW'(value[ElemShift64-1:0]);
    end else begin
      regs = value >> RegShift32;
      index.src = SrcW'(value >> ElemShift32);
      index.pos = PosW'(value[ElemShift32-1:0]);
    end
    index.valid = (regs < XlenW'(count));
    return index;
  endfunction

  // Decode a row of indices, or the one scalar index, for active elements
  function automatic index_t [RowHalves-1:0] decode(logic [RowW-1:0] data, logic by_scalar,
                                                    xlen_t scalar, logic sew64, logic [3:0] count,
                                                    logic [RowHalves-1:0] active);
    index_t [RowHalves-1:0] indices;
    for (int p = 0; p < RowHalves; p++) begin
      xlen_t value;
      if (by_scalar) value = scalar;
      else if (sew64) value = data[(p/2)*WordW+:WordW];
      else value = XlenW'(data[p*HalfW+:HalfW]);
      indices[p] = place(value, sew64, count);
      indices[p].valid = indices[p].valid && active[p] && (!sew64 || ((p % 2) == 0));
    end
    return indices;
  endfunction

  function automatic logic [Sources-1:0] rows_needed(index_t [RowHalves-1:0] indices);
    logic [Sources-1:0] rows;
    rows = '0;
    for (int p = 0; p < RowHalves; p++) begin
      if (indices[p].valid) rows[indices[p].src] = 1'b1;
    end
    return rows;
  endfunction

  // Elements of one source row that vcompress keeps, in the low bits
  function automatic logic [RowHalves-1:0] kept(logic [RowW-1:0] mask, logic [SrcW-1:0] src,
                                                logic sew64, xlen_t vl);
    logic [RowHalves-1:0] bits;
    for (int q = 0; q < RowHalves; q++) begin
      logic [RankW:0] elem;
      if (sew64) begin
        elem = (RankW + 1)'(src) * (RankW + 1)'(NumLanes) + (RankW + 1)'(q);
        bits[q] = (q < NumLanes) && mask[src*NumLanes+(q%NumLanes)] && (XlenW'(elem) < vl);
      end else begin
        elem = (RankW + 1)'(src) * (RankW + 1)'(RowHalves) + (RankW + 1)'(q);
        bits[q] = mask[src*RowHalves+q] && (XlenW'(elem) < vl);
      end
    end
    return bits;
  endfunction

  function automatic logic [CountW-1:0] popcount(logic [RowHalves-1:0] bits);
    logic [CountW-1:0] total;
    total = '0;
    for (int q = 0; q < RowHalves; q++) total = total + CountW'(bits[q]);
    return total;
  endfunction

  logic ret_index;
  logic ret_source;

  assign ret_index  = ret_valid_i && (ret_use_i == UseIndex);
  assign ret_source = ret_valid_i && (ret_use_i == UseSource);

  phase_e [NumCtx-1:0] phase_q;
  row_t [NumCtx-1:0] row_q;
  logic [NumCtx-1:0][Sources-1:0] needed_q;
  index_t [NumCtx-1:0][RowHalves-1:0] index_q;
  logic [NumCtx-1:0][RowW-1:0] acc_q;
  logic [NumCtx-1:0][WalkW-1:0] walk_row_q;
  logic [NumCtx-1:0][RankW-1:0] walk_base_q;
  logic [NumCtx-1:0][RankW-1:0] dest_base_q;
  logic [NumCtx-1:0][Sources-1:0][RankW-1:0] src_base_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [SrcW-1:0] next_src;
    index_t [RowHalves-1:0] scalar_indices;
    index_t [RowHalves-1:0] row_indices;
    logic here;
    logic scalar_load;
    logic compress_load;
    logic [RowHalves-1:0] walk_kept;
    logic [RankW-1:0] walk_next;
    logic [RankW-1:0] dest_end;
    logic [RankW-1:0] row_elems;
    logic walk_stop;
    logic walk_skip;
    logic walk_spill;
    logic walk_step;
    logic [RowHalves-1:0] ret_kept;
    logic [RowHalves-1:0][RankW:0] ret_rank;
    logic [RowHalves-1:0] ret_place;

    assign here = (ret_ctx_i == ctx_t'(c));

    // The previous row's old copy must return before the indices are replaced
    assign scalar_load = (phase_q[c] == PhaseIndex) && start_i[c] && by_scalar_i[c] &&
        !compress_i[c] && !reads_held_i[c];
    assign compress_load = (phase_q[c] == PhaseIndex) && start_i[c] && compress_i[c] &&
        !reads_held_i[c];

    // Walk the source rows of vcompress in order, reading those whose kept elements
    // land in the destination row. A row that spills into the next destination row is
    // read again for it.
    assign row_elems = sew64_i[c] ? RankW'(NumLanes) : RankW'(RowHalves);
    assign walk_kept = kept(mask_i[c], walk_row_q[c][SrcW-1:0], sew64_i[c], scalar_i[c]);
    assign walk_next = walk_base_q[c] + RankW'(popcount(walk_kept));
    assign dest_end = dest_base_q[c] + row_elems;
    assign walk_stop = (walk_row_q[c] == WalkW'(32'(count_i[c]) * RowsPerReg)) ||
        (walk_base_q[c] >= dest_end);
    assign walk_skip = (walk_next <= dest_base_q[c]);
    assign walk_spill = (walk_next > dest_end);
    assign walk_step = compress_i[c] && (phase_q[c] == PhaseSource) && !walk_stop &&
        (walk_skip || (grant_i[c] && !walk_spill));

    always_comb begin
      next_src = '0;
      for (int s = Sources - 1; s >= 0; s--) begin
        if (needed_q[c][s]) next_src = SrcW'(s);
      end
    end

    assign scalar_indices = decode(
        '0, 1'b1, scalar_i[c], sew64_i[c], count_i[c], active_i[c][row_q[c]]
    );
    assign row_indices = decode(
        ret_data_i, 1'b0, '0, sew64_i[c], count_i[c], active_i[c][row_q[c]]
    );

    // Ask for the next read of the phase
    always_comb begin
      want_o[c] = 1'b0;
      preg_o[c] = vs1_i[c];
      row_o[c]  = row_q[c];
      use_o[c]  = UseIndex;
      src_o[c]  = next_src;
      unique case (phase_q[c])
        PhaseIndex: want_o[c] = start_i[c] && !by_scalar_i[c] && !compress_i[c];
        PhaseSource: begin
          if (compress_i[c]) begin
            want_o[c] = !walk_stop && !walk_skip;
            preg_o[c] = table_i[c][walk_row_q[c][SrcW-1:2]];
            row_o[c]  = walk_row_q[c][1:0];
            src_o[c]  = walk_row_q[c][SrcW-1:0];
          end else begin
            want_o[c] = (needed_q[c] != '0);
            preg_o[c] = table_i[c][next_src[SrcW-1:2]];
            row_o[c]  = next_src[1:0];
          end
          use_o[c] = UseSource;
        end
        PhaseOld: begin
          want_o[c] = 1'b1;
          preg_o[c] = old_i[c];
          use_o[c]  = UseOld;
        end
        default: ;
      endcase
    end

    assign done_o[c] = (phase_q[c] == PhaseDone);

    // Step through the four destination rows
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[c]  <= PhaseIndex;
        row_q[c]    <= '0;
        needed_q[c] <= '0;
      end else if (flush_i[c] || clear_i[c]) begin
        phase_q[c]  <= PhaseIndex;
        row_q[c]    <= '0;
        needed_q[c] <= '0;
      end else begin
        unique case (phase_q[c])
          PhaseIndex: begin
            if (compress_load) begin
              phase_q[c] <= PhaseSource;
            end else if (scalar_load) begin
              phase_q[c]  <= PhaseSource;
              needed_q[c] <= rows_needed(scalar_indices);
            end else if (grant_i[c]) begin
              phase_q[c] <= PhaseWait;
            end
          end
          PhaseWait: begin
            if (ret_index && here) begin
              needed_q[c] <= rows_needed(row_indices);
            end else if (!reads_held_i[c]) begin
              phase_q[c] <= PhaseSource;
            end
          end
          PhaseSource: begin
            if (compress_i[c]) begin
              if (walk_stop || (grant_i[c] && walk_spill)) phase_q[c] <= PhaseOld;
            end else if (needed_q[c] == '0) begin
              phase_q[c] <= PhaseOld;
            end else if (grant_i[c]) begin
              needed_q[c][next_src] <= 1'b0;
            end
          end
          PhaseOld: begin
            if (grant_i[c]) begin
              phase_q[c] <= (row_q[c] == row_t'(RowsPerReg - 1)) ? PhaseDone : PhaseIndex;
              row_q[c]   <= row_q[c] + 1'b1;
            end
          end
          default: ;
        endcase
      end
    end

    // Advance the compress walk, which runs on across the micro-ops of one instruction
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_row_q[c]  <= '0;
        walk_base_q[c] <= '0;
        dest_base_q[c] <= '0;
      end else if (flush_i[c] || (clear_i[c] && last_i[c])) begin
        walk_row_q[c]  <= '0;
        walk_base_q[c] <= '0;
        dest_base_q[c] <= '0;
      end else begin
        if (walk_step) begin
          walk_row_q[c]  <= walk_row_q[c] + 1'b1;
          walk_base_q[c] <= walk_next;
        end
        if (compress_load) begin
          dest_base_q[c] <= sew64_i[c] ? RankW'({uop_idx_i[c], row_q[c]}) << ElemShift64 :
              RankW'({uop_idx_i[c], row_q[c]}) << ElemShift32;
        end
      end
    end

    // Note the rank of each source row's first kept element as it is read
    always_ff @(posedge clk_i) begin
      if (compress_i[c] && (phase_q[c] == PhaseSource) && grant_i[c]) begin
        src_base_q[c][walk_row_q[c][SrcW-1:0]] <= walk_base_q[c];
      end
    end

    // Place each kept element of a returned row at its rank less the destination base
    always_comb begin
      logic [CountW-1:0] earlier;
      ret_kept = kept(mask_i[c], ret_src_i, sew64_i[c], scalar_i[c]);
      earlier  = '0;
      for (int q = 0; q < RowHalves; q++) begin
        ret_rank[q] = {1'b0, src_base_q[c][ret_src_i]} + (RankW + 1)'(earlier) -
            {1'b0, dest_base_q[c]};
        ret_place[q] = ret_kept[q] && (ret_rank[q] < (RankW + 1)'(row_elems));
        earlier = earlier + CountW'(ret_kept[q]);
      end
    end

    // Keep the indices of the row and collect its elements
    always_ff @(posedge clk_i) begin
      if (compress_load) begin
        index_q[c] <= '0;
        acc_q[c]   <= '0;
      end else if (scalar_load) begin
        index_q[c] <= scalar_indices;
        acc_q[c]   <= '0;
      end else if (ret_index && here) begin
        index_q[c] <= row_indices;
        acc_q[c]   <= '0;
      end else if (ret_source && here && compress_i[c]) begin
        for (int q = 0; q < RowHalves; q++) begin
          if (ret_place[q]) begin
            if (sew64_i[c]) begin
              acc_q[c][ret_rank[q][PosW-2:0]*WordW+:WordW] <= ret_data_i[(q%NumLanes)*WordW+:WordW];
              index_q[c][{ret_rank[q][PosW-2:0], 1'b0}].valid <= 1'b1;
              index_q[c][{ret_rank[q][PosW-2:0], 1'b1}].valid <= 1'b1;
            end else begin
              acc_q[c][ret_rank[q][PosW-1:0]*HalfW+:HalfW] <= ret_data_i[q*HalfW+:HalfW];
              index_q[c][ret_rank[q][PosW-1:0]].valid <= 1'b1;
            end
          end
        end
      end else if (ret_source && here) begin
        for (int p = 0; p < RowHalves; p++) begin
          if (index_q[c][p].valid && (index_q[c][p].src == ret_src_i)) begin
            if (sew64_i[c]) begin
              acc_q[c][(p/2)*WordW+:WordW] <= ret_data_i[index_q[c][p].pos[ElemShift64-1:0]*WordW+:WordW];
            end else begin
              acc_q[c][p*HalfW+:HalfW] <= ret_data_i[index_q[c][p].pos*HalfW+:HalfW];
            end
          end
        end
      end
    end
  end

  // Active elements take the gathered value or 0 past VLMAX, the rest keep vd. For
  // vcompress the placed elements are taken and the tail keeps vd.
  logic [RowHalves-1:0] merge_active;
  index_t [RowHalves-1:0] merge_index;
  logic merge_sew64;

  assign merge_index  = index_q[ret_ctx_i];
  assign merge_sew64  = sew64_i[ret_ctx_i];
  assign merge_active = active_i[ret_ctx_i][row_q[ret_ctx_i]-1'b1];

  always_comb begin
    merged_o = ret_data_i;
    for (int p = 0; p < RowHalves; p++) begin
      logic in_range;
      in_range = merge_sew64 ? merge_index[p-(p%2)].valid : merge_index[p].valid;
      if (compress_i[ret_ctx_i]) begin
        if (merge_index[p].valid) merged_o[p*HalfW+:HalfW] = acc_q[ret_ctx_i][p*HalfW+:HalfW];
      end else if (merge_active[p]) begin
        merged_o[p*HalfW+:HalfW] = in_range ? acc_q[ret_ctx_i][p*HalfW+:HalfW] : '0;
      end
    end
  end

endmodule
