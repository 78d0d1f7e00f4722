// Index sort and coalesce network

module sph_isc
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input  logic    lsq_isc_valid_i,
    input  isc_in_t lsq_isc_i,
    output logic    isc_lsq_ready_o,

    output logic     isc_lsq_valid_o,
    output isc_out_t isc_lsq_o,
    input  logic     lsq_isc_ready_i
);

  localparam int SortLevels = $clog2(SorterWidth);
  localparam int Layers = SortLevels * (SortLevels + 1) / 2;
  localparam int LineOffsetW = $clog2(LineBytes);

  typedef logic [SorterWidth-1:0] slot_mask_t;

  typedef struct packed {
    isc_in_t    group;
    slot_mask_t line_head;
    slot_mask_t same_line;
    slot_mask_t dup_drop;
    addr_t      max_addr;
  } merge_t;

  logic advance;

  isc_in_t [Layers:0] sort_d;
  isc_in_t [Layers:0] sort_q;
  logic [Layers:0] sort_valid_d;
  logic [Layers:0] sort_valid_q;

  merge_t merge_d;
  merge_t merge_q;
  logic merge_valid_d;
  logic merge_valid_q;

  isc_out_t out_d;
  isc_out_t out_q;
  logic out_valid_d;
  logic out_valid_q;
  logic out_live;

  logic [NumCtx-1:0] flushed;
  logic run_q;

  // Hold the input closed until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (!run_q) begin
      run_q <= 1'b1;
    end
  end

  // Advance every stage together when the output is free
  // Store groups belong to committed stores, so they outlive any flush of their context.
  assign out_live = out_valid_q && (out_q.store || (out_q.epoch == ctu_all_epoch_i[out_q.ctx]));
  assign advance  = run_q && (!out_live || lsq_isc_ready_i);

  // Drop a flushed context's load groups in place, even while stalled
  always_comb begin
    flushed = '0;
    flushed[ctu_all_flush_i.ctx] = ctu_all_flush_i.valid;
  end

  function automatic logic dropped(input logic [NumCtx-1:0] flush, input ctx_t ctx,
                                   input logic store);
    return flush[ctx] && !store;
  endfunction

  assign isc_lsq_ready_o = advance;
  assign isc_lsq_valid_o = out_live;
  assign isc_lsq_o = out_q;

  // Sort layers
  assign sort_d[0] = lsq_isc_i;
  assign sort_valid_d[0] = advance ? (lsq_isc_valid_i && !dropped(
      flushed, lsq_isc_i.ctx, lsq_isc_i.store
  )) : (sort_valid_q[0] && !dropped(
      flushed, sort_q[0].ctx, sort_q[0].store
  ));

  for (genvar level = 1; level <= SortLevels; level++) begin : gen_level
    for (genvar step = 0; step < level; step++) begin : gen_step
      localparam int Layer = level * (level - 1) / 2 + step;

      sph_isc_layer #(
          .Block(1 << level),
          .Span (1 << (level - 1 - step))
      ) u_layer (
          .stage_layer_elems_i(sort_q[Layer].elems),
          .layer_stage_elems_o(sort_d[Layer+1].elems)
      );

      assign sort_d[Layer+1].ctx = sort_q[Layer].ctx;
      assign sort_d[Layer+1].epoch = sort_q[Layer].epoch;
      assign sort_d[Layer+1].store = sort_q[Layer].store;
      assign sort_d[Layer+1].tag = sort_q[Layer].tag;
      assign sort_d[Layer+1].eew64 = sort_q[Layer].eew64;
      assign sort_valid_d[Layer+1] = advance ? (sort_valid_q[Layer] && !dropped(
          flushed, sort_q[Layer].ctx, sort_q[Layer].store
      )) : (sort_valid_q[Layer+1] && !dropped(
          flushed, sort_q[Layer+1].ctx, sort_q[Layer+1].store
      ));
    end
  end

  // Mark line heads and duplicate addresses of the sorted group
  always_comb begin
    isc_elem_t [SorterWidth-1:0] sorted;
    slot_mask_t last_valid;

    sorted = sort_q[Layers].elems;
    merge_d.group = sort_q[Layers];
    merge_d.max_addr = '0;

    for (int i = 0; i < SorterWidth; i++) begin
      if (i == 0) begin
        merge_d.same_line[i] = 1'b0;
      end else begin
        merge_d.same_line[i] = sorted[i].valid && sorted[i-1].valid &&
            (sorted[i].addr[AddrW-1:LineOffsetW] == sorted[i-1].addr[AddrW-1:LineOffsetW]);
      end
      merge_d.line_head[i] = sorted[i].valid && !merge_d.same_line[i];

      if (i == SorterWidth - 1) begin
        merge_d.dup_drop[i] = 1'b0;
        last_valid[i] = sorted[i].valid;
      end else begin
        merge_d.dup_drop[i] = sort_q[Layers].store && sorted[i].valid && sorted[i+1].valid &&
            (sorted[i].addr == sorted[i+1].addr);
        last_valid[i] = sorted[i].valid && !sorted[i+1].valid;
      end

      merge_d.max_addr |= last_valid[i] ? sorted[i].addr : '0;
    end
  end

  assign merge_valid_d = advance ? (sort_valid_q[Layers] && !dropped(
      flushed, sort_q[Layers].ctx, sort_q[Layers].store
  )) : (merge_valid_q && !dropped(
      flushed, merge_q.group.ctx, merge_q.group.store
  ));

  // Collect the members of every line
  always_comb begin
    slot_mask_t [SorterWidth-1:0] run;

    out_d.ctx = merge_q.group.ctx;
    out_d.epoch = merge_q.group.epoch;
    out_d.store = merge_q.group.store;
    out_d.tag = merge_q.group.tag;
    out_d.eew64 = merge_q.group.eew64;
    out_d.any_valid = merge_q.group.elems[0].valid;
    out_d.min_addr = out_d.any_valid ? merge_q.group.elems[0].addr : '0;
    out_d.max_addr = merge_q.max_addr;

    for (int i = 0; i < SorterWidth; i++) begin
      for (int j = 0; j < SorterWidth; j++) begin
        if (j < i) begin
          run[i][j] = 1'b0;
        end else if (j == i) begin
          run[i][j] = merge_q.line_head[i];
        end else begin
          run[i][j] = run[i][j-1] && merge_q.same_line[j];
        end
      end

      out_d.slots[i].valid = merge_q.group.elems[i].valid;
      out_d.slots[i].addr = merge_q.group.elems[i].addr;
      out_d.slots[i].elem = merge_q.group.elems[i].elem;
      out_d.slots[i].line_head = merge_q.line_head[i];
      out_d.slots[i].dup_drop = merge_q.dup_drop[i];
      out_d.slots[i].line_members = run[i] & ~merge_q.dup_drop;
    end
  end

  assign out_valid_d = advance ? (merge_valid_q && !dropped(
      flushed, merge_q.group.ctx, merge_q.group.store
  )) : (out_valid_q && !(flushed[out_q.ctx] && !out_q.store));

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_valid_q  <= '0;
      merge_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      sort_valid_q  <= sort_valid_d;
      merge_valid_q <= merge_valid_d;
      out_valid_q   <= out_valid_d;
    end
  end

  // Payload, frozen while stalled
  always_ff @(posedge clk_i) begin
    if (advance) sort_q <= sort_d;
    if (advance) merge_q <= merge_d;
    if (advance) out_q <= out_d;
  end

  // Flush fields other than the context are not needed here
  logic unused_flush;
  assign unused_flush = ^{ctu_all_flush_i.vtype, ctu_all_flush_i.vill, ctu_all_flush_i.vl,
                          ctu_all_flush_i.vstart};

endmodule
