// Compare bit collection

module sph_xlu_cmp
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    // Bits from the lane groups
    input cmp_bits_t [NumLg-1:0] lg_xlu_cmp_i,

    // Micro-ops accepted, each owes a row slice from every lane group
    input logic uop_valid_i,
    input ctx_t uop_ctx_i,

    // Start over once the mask register is written
    input logic [NumCtx-1:0] clear_i,

    output logic [NumCtx-1:0] pending_o,

    // Row 0 of the new mask register
    input  ctx_t            pack_ctx_i,
    input  logic            pack_sew64_i,
    input  logic [RowW-1:0] pack_old_i,
    output logic [RowW-1:0] pack_row_o
);

  localparam int Slots = 8 * RowsPerReg;
  localparam int SlotW = $clog2(Slots);
  localparam int Owed = RowsPerReg * NumLg;
  localparam int CountW = $clog2(Slots * NumLg + 1);

  typedef logic [CountW-1:0] count_t;

  lg_halves_t [NumCtx-1:0][NumLg-1:0][Slots-1:0] bits_q;
  lg_halves_t [NumCtx-1:0][NumLg-1:0][Slots-1:0] active_q;
  count_t [NumCtx-1:0] owed_q;
  logic [NumLg-1:0] arrive_live;

  for (genvar g = 0; g < NumLg; g++) begin : g_arrive
    assign arrive_live[g] = lg_xlu_cmp_i[g].valid &&
        (lg_xlu_cmp_i[g].epoch == ctu_all_epoch_i[lg_xlu_cmp_i[g].ctx]) &&
        !(ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == lg_xlu_cmp_i[g].ctx));
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic   flushed;
    logic   add;
    count_t arrived;

    assign flushed = ctu_all_flush_i.valid && (ctu_all_flush_i.ctx == ctx_t'(c));
    assign add = uop_valid_i && (uop_ctx_i == ctx_t'(c));

    always_comb begin
      arrived = '0;
      for (int g = 0; g < NumLg; g++) begin
        if (arrive_live[g] && (lg_xlu_cmp_i[g].ctx == ctx_t'(c))) arrived = arrived + count_t'(1);
      end
    end

    // Count row slices still owed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[c] <= '0;
      end else if (flushed) begin
        owed_q[c] <= '0;
      end else if (add || (arrived != '0)) begin
        owed_q[c] <= owed_q[c] + (add ? count_t'(Owed) : '0) - arrived;
      end
    end

    assign pending_o[c] = (owed_q[c] != '0);

    // Store each slice at its micro-op and row
    for (genvar g = 0; g < NumLg; g++) begin : g_lg
      logic here;
      logic [SlotW-1:0] slot;

      assign here = arrive_live[g] && (lg_xlu_cmp_i[g].ctx == ctx_t'(c));
      assign slot = {lg_xlu_cmp_i[g].uop_idx, lg_xlu_cmp_i[g].row};

      for (genvar k = 0; k < Slots; k++) begin : g_slot
        logic write;

        assign write = here && (slot == SlotW'(k));

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            active_q[c][g][k] <= '0;
          end else if (flushed || clear_i[c]) begin
            active_q[c][g][k] <= '0;
          end else if (write) begin
            active_q[c][g][k] <= lg_xlu_cmp_i[g].active;
          end
        end

        always_ff @(posedge clk_i) begin
          if (write) bits_q[c][g][k] <= lg_xlu_cmp_i[g].bits;
        end
      end
    end
  end

  // Pack in element order, taking the old bit wherever no active element wrote
  lg_halves_t [NumLg-1:0][Slots-1:0] sel_bits;
  lg_halves_t [NumLg-1:0][Slots-1:0] sel_active;
  logic [RowW-1:0] new_bits;
  logic [RowW-1:0] new_active;

  assign sel_bits   = bits_q[pack_ctx_i];
  assign sel_active = active_q[pack_ctx_i];

  always_comb begin
    new_bits   = '0;
    new_active = '0;
    for (int k = 0; k < Slots; k++) begin
      for (int g = 0; g < NumLg; g++) begin
        for (int h = 0; h < LgHalves; h++) begin
          if (!pack_sew64_i) begin
            new_bits[(k*NumLg+g)*LgHalves+h]   = sel_bits[g][k][h];
            new_active[(k*NumLg+g)*LgHalves+h] = sel_active[g][k][h];
          end else if ((h % 2) == 0) begin
            new_bits[(k*NumLg+g)*LanesPerLg+h/2]   = sel_bits[g][k][h];
            new_active[(k*NumLg+g)*LanesPerLg+h/2] = sel_active[g][k][h];
          end
        end
      end
    end
  end

  assign pack_row_o = (new_bits & new_active) | (pack_old_i & ~new_active);

  logic unused_fields;

  always_comb begin
    unused_fields = ^ctu_all_flush_i;
    for (int g = 0; g < NumLg; g++) unused_fields ^= ^lg_xlu_cmp_i[g].rob;
  end

endmodule
