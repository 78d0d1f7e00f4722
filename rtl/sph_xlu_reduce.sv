// Cross-lane integer reduction tree

module sph_xlu_reduce
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    // Accumulator start value, vs1[0]
    input logic  init_valid_i,
    input ctx_t  init_ctx_i,
    input op_e   init_op_i,
    input logic  init_sew64_i,
    input xlen_t init_value_i,

    // One source row
    input logic                   row_valid_i,
    input ctx_t                   row_ctx_i,
    input epoch_t                 row_epoch_i,
    input op_e                    row_op_i,
    input logic                   row_sew64_i,
    input logic   [RowHalves-1:0] row_active_i,
    input logic   [     RowW-1:0] row_data_i,

    output xlen_t [NumCtx-1:0] acc_o,
    output logic  [NumCtx-1:0] busy_o,
    output logic  [NumCtx-1:0] stale_o
);

  localparam int Leaves = RowHalves;
  localparam int Levels = $clog2(Leaves);
  localparam int HalfW = 32;

  typedef struct packed {
    logic   valid;
    ctx_t   ctx;
    epoch_t epoch;
    op_e    op;
    logic   sew64;
  } stage_t;

  // Only the identity fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_live(stage_t stage, flush_t flush, epoch_t [NumCtx-1:0] epochs);
    return stage.valid && (stage.epoch == epochs[stage.ctx]) &&
        !(flush.valid && (flush.ctx == stage.ctx));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Widen an element so that 64-bit operations order it as its SEW does
  function automatic xlen_t widen(op_e op, logic sew64, logic [WordW-1:0] word);
    xlen_t value;
    if (sew64) begin
      value = word;
    end else if ((op == OpRedminu) || (op == OpRedmaxu)) begin
      value = {{HalfW{1'b0}}, word[HalfW-1:0]};
    end else begin
      value = {{HalfW{word[HalfW-1]}}, word[HalfW-1:0]};
    end
    return value;
  endfunction

  // Value that leaves the result unchanged
  function automatic xlen_t identity(op_e op, logic sew64);
    xlen_t value;
    case (op)
      OpRedand: value = '1;
      OpRedminu: value = sew64 ? '1 : {{HalfW{1'b0}}, {HalfW{1'b1}}};
      OpRedmin:
      value = sew64 ? {1'b0, {(XlenW - 1) {1'b1}}} : {{(HalfW + 1) {1'b0}}, {(HalfW - 1) {1'b1}}};
      OpRedmax:
      value = sew64 ? {1'b1, {(XlenW - 1) {1'b0}}} : {{(HalfW + 1) {1'b1}}, {(HalfW - 1) {1'b0}}};
      default: value = '0;
    endcase
    return value;
  endfunction

  // Form the carries with a parallel prefix of generate and propagate bits. Synthesis
  // builds a ripple adder from the + operator, and merges carry-select halves back into one.
  function automatic logic [XlenW:0] carries(xlen_t a, xlen_t b, logic carry_in);
    xlen_t generate_bits;
    xlen_t propagate_bits;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < XlenW; span = span * 2) begin
      xlen_t generate_next;
      xlen_t propagate_next;
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int i = span; i < XlenW; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-span];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return {generate_bits, carry_in};
  endfunction

  // The carry out of the top bit is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xlen_t add(xlen_t a, xlen_t b);
    logic [XlenW:0] carry;
    carry = carries(a, b, 1'b0);
    return a ^ b ^ carry[XlenW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the borrow of a - b, with the sign bits flipped for a signed order
  function automatic logic less(xlen_t a, xlen_t b, logic signed_order);
    xlen_t a_biased;
    xlen_t b_biased;
    logic [XlenW:0] carry;
    a_biased = {a[XlenW-1] ^ signed_order, a[XlenW-2:0]};
    b_biased = {b[XlenW-1] ^ signed_order, b[XlenW-2:0]};
    carry = carries(a_biased, ~b_biased, 1'b1);
    return !carry[XlenW];
  endfunction

  function automatic xlen_t combine(op_e op, xlen_t a, xlen_t b);
    xlen_t value;
    logic  a_less;
    a_less = less(a, b, (op == OpRedmin) || (op == OpRedmax));
    case (op)
      OpRedand: value = a & b;
      OpRedor: value = a | b;
      OpRedxor: value = a ^ b;
      OpRedminu, OpRedmin: value = a_less ? a : b;
      OpRedmaxu, OpRedmax: value = a_less ? b : a;
      default: value = add(a, b);
    endcase
    return value;
  endfunction

  // Form the leaves, one per 32-bit half, inactive ones at the identity
  stage_t leaf_stage;
  xlen_t [Leaves-1:0] leaf;

  always_comb begin
    leaf_stage.valid = row_valid_i;
    leaf_stage.ctx = row_ctx_i;
    leaf_stage.epoch = row_epoch_i;
    leaf_stage.op = row_op_i;
    leaf_stage.sew64 = row_sew64_i;
    for (int i = 0; i < Leaves; i++) begin
      leaf[i] = identity(row_op_i, row_sew64_i);
      if (row_sew64_i) begin
        if (((i % 2) == 0) && row_active_i[i]) begin
          leaf[i] = widen(row_op_i, 1'b1, row_data_i[i*HalfW+:WordW]);
        end
      end else if (row_active_i[i]) begin
        leaf[i] = widen(row_op_i, 1'b0, {{HalfW{1'b0}}, row_data_i[i*HalfW+:HalfW]});
      end
    end
  end

  // Reduce pairwise, one level per stage
  stage_t [Levels:0] stage_q;
  xlen_t [Levels:0][Leaves-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q[0] <= '0;
    end else begin
      stage_q[0] <= leaf_stage;
      stage_q[0].valid <= row_valid_i && is_live(leaf_stage, ctu_all_flush_i, ctu_all_epoch_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_i) value_q[0] <= leaf;
  end

  for (genvar s = 1; s <= Levels; s++) begin : g_level
    localparam int Width = Leaves >> s;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[s] <= '0;
      end else begin
        stage_q[s] <= stage_q[s-1];
        stage_q[s].valid <= is_live(stage_q[s-1], ctu_all_flush_i, ctu_all_epoch_i);
      end
    end

    for (genvar i = 0; i < Leaves; i++) begin : g_node
      if (i < Width) begin : g_used
        always_ff @(posedge clk_i) begin
          if (stage_q[s-1].valid) begin
            value_q[s][i] <= combine(stage_q[s-1].op, value_q[s-1][2*i], value_q[s-1][2*i+1]);
          end
        end
      end else begin : g_unused
        assign value_q[s][i] = '0;
      end
    end
  end

  // Accumulate per context
  stage_t last;
  logic last_live;
  xlen_t [NumCtx-1:0] acc_q;

  assign last = stage_q[Levels];
  assign last_live = is_live(last, ctu_all_flush_i, ctu_all_epoch_i);

  for (genvar c = 0; c < NumCtx; c++) begin : g_acc
    logic init_here;
    logic row_here;

    assign init_here = init_valid_i && (init_ctx_i == ctx_t'(c));
    assign row_here  = last_live && (last.ctx == ctx_t'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q[c] <= '0;
      end else if (init_here) begin
        acc_q[c] <= widen(init_op_i, init_sew64_i, init_value_i);
      end else if (row_here) begin
        acc_q[c] <= combine(last.op, acc_q[c], value_q[Levels][0]);
      end
    end

    // Report rows still in the tree
    always_comb begin
      busy_o[c]  = 1'b0;
      stale_o[c] = 1'b0;
      for (int s = 0; s <= Levels; s++) begin
        if (stage_q[s].valid && (stage_q[s].ctx == ctx_t'(c))) begin
          busy_o[c]  = 1'b1;
          stale_o[c] = stale_o[c] || (stage_q[s].epoch != ctu_all_epoch_i[c]);
        end
      end
    end
  end

  assign acc_o = acc_q;

endmodule
