// Cross-lane register gather

module sph_xlu_gather
  import sph_pkg::*;
#(
    localparam int RankOffsetW = $clog2(8 * MaxElemsPerReg + 1) + 3
) (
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
    input  logic  [NumPregs-1:0][ RowsPerReg-1:0] all_ready_i,
    output logic  [  NumCtx-1:0]                  want_o,
    output logic  [  NumCtx-1:0]                  ready_o,
    output preg_t [  NumCtx-1:0]                  preg_o,
    output row_t  [  NumCtx-1:0]                  row_o,
    output logic  [  NumCtx-1:0][            1:0] use_o,
    output logic  [  NumCtx-1:0][            4:0] src_o,
    output logic  [  NumCtx-1:0][  RowHalves-1:0] halves_o,
    output logic  [  NumCtx-1:0][RankOffsetW-1:0] offset_o,
    input  logic  [  NumCtx-1:0]                  grant_i,
    input  logic  [  NumCtx-1:0]                  reads_held_i,
    output logic  [  NumCtx-1:0]                  done_o,

    // Returned rows, as they arrive and a cycle later with their tags
    input  logic                   in_valid_i,
    input  logic [  RowHalves-1:0] in_halves_i,
    input  logic                   ret_valid_i,
    input  ctx_t                   ret_ctx_i,
    input  logic [            1:0] ret_use_i,
    input  logic [            4:0] ret_src_i,
    input  logic                   ret_sew64_i,
    input  logic                   ret_compress_i,
    input  logic [  RowHalves-1:0] ret_halves_i,
    input  logic [RankOffsetW-1:0] ret_offset_i,
    input  logic [       RowW-1:0] ret_data_i,
    output logic [       RowW-1:0] merged_o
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
    index.valid = (regs[XlenW-1:4] == '0) && (regs[3:0] < count);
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

  // Find the lowest set bit by a tree of pairs, not a priority chain
  function automatic logic [SrcW-1:0] lowest_set(logic [Sources-1:0] bits);
    logic [Sources-1:0] found;
    logic [Sources-1:0][SrcW-1:0] index;
    found = bits;
    for (int s = 0; s < Sources; s++) index[s] = SrcW'(s);
    for (int width = Sources / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] | found[2*i+1];
      end
    end
    return index[0];
  endfunction

  function automatic logic [CountW-1:0] popcount(logic [RowHalves-1:0] bits);
    logic [CountW-1:0] total;
    total = '0;
    for (int q = 0; q < RowHalves; q++) total = total + CountW'(bits[q]);
    return total;
  endfunction

  // Ready bits of every register number
  // A number past the last register reads as not ready, where an index past the
  // port's width would give an undefined bit.
  logic [2**PregW-1:0][RowsPerReg-1:0] ready_all;
  assign ready_all = ($bits(ready_all))'(all_ready_i);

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
  logic [NumCtx-1:0][RankOffsetW-1:0] walk_offset_q;

  // Decode a returned index row once, for the context that asked for it
  logic ret_sew64;
  logic ret_compress;
  index_t [RowHalves-1:0] ret_indices;
  logic [Sources-1:0] ret_needed;

  assign ret_sew64 = ret_sew64_i;
  assign ret_compress = ret_compress_i;
  // Take the active halves as the row returns, because v0 may still be on its way when
  // the index read is granted
  assign ret_indices = decode(
      ret_data_i, 1'b0, '0, ret_sew64, count_i[ret_ctx_i], active_i[ret_ctx_i][row_q[ret_ctx_i]]
  );
  assign ret_needed = rows_needed(ret_indices);

  // Route a returned source row once, one 32-bit half at a time. At SEW 64 both halves of
  // an element move together, so vcompress ranks halves with each kept element counted twice.
  logic [RowHalves-1:0] place_en;
  logic [RowHalves-1:0][HalfW-1:0] place_data;
  logic [RowHalves-1:0] kept_halves;
  index_t [RowHalves-1:0] sel_index;

  assign sel_index = index_q[ret_ctx_i];

  // The read carries its kept halves and their rank offset, noted as it was granted. Count
  // the kept halves ahead of each half as the row arrives, a cycle before it is placed.
  logic [RowHalves-1:0][CountW-1:0] kept_before_q;
  logic [RowHalves-1:0][RankOffsetW-1:0] dest_rank;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int h = 0; h < RowHalves; h++) begin
        kept_before_q[h] <= popcount(in_halves_i & ((RowHalves'(1) << h) - 1'b1));
      end
    end
  end

  always_comb begin
    kept_halves = ret_halves_i;
    for (int p = 0; p < RowHalves; p++) begin
      dest_rank[p] = RankOffsetW'(p) - ret_offset_i;
    end
  end

  // Pick each destination half with a one-hot row and OR trees, for vcompress by rank and
  // for vrgather by the index position. Synthesis builds a long chain from a loop of writes.
  logic [RowHalves-1:0][RowHalves-1:0] place_sel;
  logic [HalfW-1:0][RowHalves-1:0] data_bits;

  function automatic logic any_set(logic [RowHalves-1:0] bits);
    logic [RowHalves-1:0] level;
    level = bits;
    for (int width = RowHalves / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) level[i] = level[2*i] | level[2*i+1];
    end
    return level[0];
  endfunction

  always_comb begin
    for (int h = 0; h < RowHalves; h++) begin
      for (int b = 0; b < HalfW; b++) data_bits[b][h] = ret_data_i[h*HalfW+b];
    end
    for (int p = 0; p < RowHalves; p++) begin
      logic [PosW-1:0] from;
      index_t index;
      index = ret_sew64 ? sel_index[p-(p%2)] : sel_index[p];
      from  = ret_sew64 ? {index.pos[ElemShift64-1:0], 1'(p % 2)} : index.pos;
      for (int h = 0; h < RowHalves; h++) begin
        if (ret_compress) begin
          place_sel[p][h] = kept_halves[h] && (RankOffsetW'(kept_before_q[h]) == dest_rank[p]);
        end else begin
          place_sel[p][h] = index.valid && (index.src == ret_src_i) && (from == PosW'(h));
        end
      end
      place_en[p] = any_set(place_sel[p]);
      for (int b = 0; b < HalfW; b++) place_data[p][b] = any_set(place_sel[p] & data_bits[b]);
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [SrcW-1:0] next_src;
    index_t [RowHalves-1:0] scalar_indices;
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

    assign here = (ret_ctx_i == ctx_t'(c));

    // The previous row's old copy must return before the indices are replaced
    assign scalar_load = (phase_q[c] == PhaseIndex) && start_i[c] && by_scalar_i[c] &&
        !compress_i[c] && !reads_held_i[c];
    assign compress_load = (phase_q[c] == PhaseIndex) && start_i[c] && compress_i[c] &&
        !reads_held_i[c];

    // Walk the source rows of vcompress in order, reading those whose kept elements
    // land in the destination row. A row that spills into the next destination row is
    // read again for it.
    logic walk_fresh_q;
    logic [CountW-1:0] walk_count;
    logic [RowHalves-1:0] kept_here;
    logic [RowHalves-1:0] kept_ahead;

    assign row_elems = sew64_i[c] ? RankW'(NumLanes) : RankW'(RowHalves);
    assign walk_next = walk_base_q[c] + RankW'(walk_count);
    assign dest_end = dest_base_q[c] + row_elems;
    assign walk_stop = (walk_row_q[c] == WalkW'(32'(count_i[c]) * RowsPerReg)) ||
        (walk_base_q[c] >= dest_end);
    assign walk_skip = (walk_next <= dest_base_q[c]);
    assign walk_spill = (walk_next > dest_end);
    assign walk_step = compress_i[c] && (phase_q[c] == PhaseSource) && walk_fresh_q &&
        !walk_stop && (walk_skip || (grant_i[c] && !walk_spill));

    // Find the kept elements of the row under the walk and of the next row a cycle ahead,
    // and pick one by whether the walk stepped, so that no mask lookup or count sits behind
    // the arbiter. The mask and the job stay fixed while the walk runs, and the first cycle
    // of each destination row only loads these registers.
    logic walk_stepped_q;
    logic [RowHalves-1:0] here_kept_q;
    logic [RowHalves-1:0] ahead_kept_q;
    logic [CountW-1:0] here_count_q;
    logic [CountW-1:0] ahead_count_q;

    assign kept_here  = kept(mask_i[c], walk_row_q[c][SrcW-1:0], sew64_i[c], scalar_i[c]);
    assign kept_ahead = kept(mask_i[c], walk_row_q[c][SrcW-1:0] + 1'b1, sew64_i[c], scalar_i[c]);
    assign walk_kept  = walk_stepped_q ? ahead_kept_q : here_kept_q;
    assign walk_count = walk_stepped_q ? ahead_count_q : here_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_fresh_q   <= 1'b0;
        walk_stepped_q <= 1'b0;
      end else begin
        walk_fresh_q   <= (phase_q[c] == PhaseSource) && !flush_i[c] && !clear_i[c];
        walk_stepped_q <= walk_step;
      end
    end

    always_ff @(posedge clk_i) begin
      if (phase_q[c] == PhaseSource) begin
        here_kept_q   <= kept_here;
        here_count_q  <= popcount(kept_here);
        ahead_kept_q  <= kept_ahead;
        ahead_count_q <= popcount(kept_ahead);
      end
    end

    assign next_src = lowest_set(needed_q[c]);

    assign scalar_indices = decode(
        '0, 1'b1, scalar_i[c], sew64_i[c], count_i[c], active_i[c][row_q[c]]
    );

    // Look up whether each candidate row is ready before the phase picks one, so that the
    // phase and the register mux do not sit in front of the wide ready lookup
    logic ready_index;
    logic ready_walk;
    logic ready_next;
    logic ready_old;

    assign ready_index = ready_all[vs1_i[c]][row_q[c]];
    assign ready_walk  = ready_all[table_i[c][walk_row_q[c][SrcW-1:2]]][walk_row_q[c][1:0]];
    assign ready_next  = ready_all[table_i[c][next_src[SrcW-1:2]]][next_src[1:0]];
    assign ready_old   = ready_all[old_i[c]][row_q[c]];

    // Ask for the next read of the phase
    always_comb begin
      want_o[c]  = 1'b0;
      preg_o[c]  = vs1_i[c];
      row_o[c]   = row_q[c];
      ready_o[c] = ready_index;
      use_o[c]   = UseIndex;
      src_o[c]   = next_src;
      unique case (phase_q[c])
        PhaseIndex: want_o[c] = start_i[c] && !by_scalar_i[c] && !compress_i[c];
        PhaseSource: begin
          if (compress_i[c]) begin
            want_o[c]  = walk_fresh_q && !walk_stop && !walk_skip;
            preg_o[c]  = table_i[c][walk_row_q[c][SrcW-1:2]];
            row_o[c]   = walk_row_q[c][1:0];
            ready_o[c] = ready_walk;
            src_o[c]   = walk_row_q[c][SrcW-1:0];
          end else begin
            want_o[c]  = (needed_q[c] != '0);
            preg_o[c]  = table_i[c][next_src[SrcW-1:2]];
            row_o[c]   = next_src[1:0];
            ready_o[c] = ready_next;
          end
          use_o[c] = UseSource;
        end
        PhaseOld: begin
          want_o[c]  = 1'b1;
          preg_o[c]  = old_i[c];
          ready_o[c] = ready_old;
          use_o[c]   = UseOld;
        end
        default: ;
      endcase
    end

    assign done_o[c] = (phase_q[c] == PhaseDone);

    // Note with each read the kept halves of a vcompress source row and the rank of its
    // first kept half in the destination row
    logic [  RowHalves-1:0] walk_halves;
    logic [RankOffsetW-1:0] walk_offset;

    always_comb begin
      for (int h = 0; h < RowHalves; h++) begin
        walk_halves[h] = sew64_i[c] ? walk_kept[h/2] : walk_kept[h];
      end
    end

    assign walk_offset = walk_offset_q[c];
    assign halves_o[c] = walk_halves;
    assign offset_o[c] = sew64_i[c] ? (walk_offset << 1) : walk_offset;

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
              needed_q[c] <= ret_needed;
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

    // Advance the compress walk, which runs on across the micro-ops of one instruction. The
    // rank offset of the walk is kept beside its bases because synthesis would otherwise
    // subtract after the grant mux.
    logic [RankW-1:0] dest_base_new;

    assign dest_base_new = sew64_i[c] ? RankW'({uop_idx_i[c], row_q[c]}) << ElemShift64 :
        RankW'({uop_idx_i[c], row_q[c]}) << ElemShift32;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_row_q[c]    <= '0;
        walk_base_q[c]   <= '0;
        dest_base_q[c]   <= '0;
        walk_offset_q[c] <= '0;
      end else if (flush_i[c] || (clear_i[c] && last_i[c])) begin
        walk_row_q[c]    <= '0;
        walk_base_q[c]   <= '0;
        dest_base_q[c]   <= '0;
        walk_offset_q[c] <= '0;
      end else begin
        if (walk_step) begin
          walk_row_q[c]    <= walk_row_q[c] + 1'b1;
          walk_base_q[c]   <= walk_next;
          walk_offset_q[c] <= RankOffsetW'(walk_next) - RankOffsetW'(dest_base_q[c]);
        end
        if (compress_load) begin
          dest_base_q[c]   <= dest_base_new;
          walk_offset_q[c] <= RankOffsetW'(walk_base_q[c]) - RankOffsetW'(dest_base_new);
        end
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
        index_q[c] <= ret_indices;
        acc_q[c]   <= '0;
      end else if (ret_source && here) begin
        for (int p = 0; p < RowHalves; p++) begin
          if (place_en[p]) begin
            acc_q[c][p*HalfW+:HalfW] <= place_data[p];
            if (compress_i[c]) index_q[c][p].valid <= 1'b1;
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
  assign merge_sew64  = ret_sew64;
  assign merge_active = active_i[ret_ctx_i][row_q[ret_ctx_i]-1'b1];

  always_comb begin
    merged_o = ret_data_i;
    for (int p = 0; p < RowHalves; p++) begin
      logic in_range;
      in_range = merge_sew64 ? merge_index[p-(p%2)].valid : merge_index[p].valid;
      if (ret_compress) begin
        if (merge_index[p].valid) merged_o[p*HalfW+:HalfW] = acc_q[ret_ctx_i][p*HalfW+:HalfW];
      end else if (merge_active[p]) begin
        merged_o[p*HalfW+:HalfW] = in_range ? acc_q[ret_ctx_i][p*HalfW+:HalfW] : '0;
      end
    end
  end

endmodule
