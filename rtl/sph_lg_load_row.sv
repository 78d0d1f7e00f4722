// Lane group load rows

module sph_lg_load_row
  import sph_pkg::*;
  import sph_lg_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_valid_i,
    input ctx_t                flush_ctx_i,
    input epoch_t [NumCtx-1:0] epochs_i,

    // Load rows from the RS bank
    input  lg_op_t step_i,
    output logic   step_ready_o,

    // Register file reads
    input  logic                        hold_valid_i,
    input  preg_t                       hold_preg_i,
    input  row_t                        hold_row_i,
    input  logic         [NumBanks-1:0] rd_busy_i,
    output logic         [NumBanks-1:0] rd_en_o,
    output bank_addr_t   [NumBanks-1:0] rd_addr_o,
    input  lg_row_data_t [NumBanks-1:0] rd_data_i,

    // Register file write of a merged row
    input  logic         [NumBanks-1:0] wr_busy_i,
    output logic                        wr_want_o,
    output logic                        wr_en_o,
    output bank_t                       wr_bank_o,
    output bank_addr_t                  wr_addr_o,
    output lg_row_data_t                wr_data_o,

    // Row event and report
    input  logic                  evt_free_i,
    input  logic                  done_busy_i,
    output row_evt_t              evt_o,
    output lg_done_t              done_o,
    output logic     [NumCtx-1:0] stale_o
);

  localparam int RowOld = 0;
  localparam int RowNew = 1;

  lg_op_t skid_q;
  lg_op_t skid_d;
  logic skid_en;
  logic accept;
  logic in_live;
  logic skid_live;
  lg_op_t step_q;
  lg_op_t step_d;
  logic live;
  logic take;
  logic finish;
  logic held;
  logic [1:0] need_q;
  logic [1:0] need_d;
  logic [1:0] fresh_q;
  logic [1:0] served;
  bank_t [1:0] rd_bank;
  lg_row_data_t [1:0] data_q;
  lg_done_t done_q;
  lg_done_t done_d;
  logic done_send;
  logic done_free;

  assign step_ready_o = !skid_q.valid;
  assign accept = step_i.valid && step_ready_o;
  assign in_live = is_live(step_i.ctx, step_i.epoch, flush_valid_i, flush_ctx_i, epochs_i);
  assign skid_live = skid_q.valid && is_live(
      skid_q.ctx, skid_q.epoch, flush_valid_i, flush_ctx_i, epochs_i
  );
  assign live = step_q.valid && is_live(
      step_q.ctx, step_q.epoch, flush_valid_i, flush_ctx_i, epochs_i
  );
  assign take = !step_q.valid || !live || finish;

  // Hold a load row while the one ahead of it waits
  always_comb begin
    skid_d  = skid_q;
    skid_en = 1'b0;
    if (skid_q.valid && (take || !skid_live)) begin
      skid_d.valid = 1'b0;
      skid_en = 1'b1;
    end
    if (accept && !take) begin
      skid_d = step_i;
      skid_d.valid = in_live;
      skid_en = 1'b1;
    end
  end

  always_comb begin
    step_d = step_q;
    need_d = need_q & ~served;
    if (take) begin
      if (skid_live) begin
        step_d = skid_q;
      end else if (accept) begin
        step_d = step_i;
        step_d.valid = in_live;
      end else begin
        step_d.valid = 1'b0;
      end
      need_d = {2{step_d.rd_vs3}};
    end
  end

  // Wait for a load write of the row that is still in the intake register
  assign held = hold_valid_i && (hold_preg_i == step_q.vd) && (hold_row_i == step_q.row);

  // Read the old and the new row of a partial row, without the flush check
  assign rd_bank[RowOld] = bank_of(step_q.vs3, step_q.row);
  assign rd_bank[RowNew] = bank_of(step_q.vd, step_q.row);
  assign served[RowOld] = step_q.valid && need_q[RowOld] && !rd_busy_i[rd_bank[RowOld]];
  assign served[RowNew] = step_q.valid && need_q[RowNew] && !held && !rd_busy_i[rd_bank[RowNew]]
      && !(served[RowOld] && (rd_bank[RowOld] == rd_bank[RowNew]));

  always_comb begin
    rd_en_o   = '0;
    rd_addr_o = '0;
    if (served[RowNew]) begin
      rd_en_o[rd_bank[RowNew]]   = 1'b1;
      rd_addr_o[rd_bank[RowNew]] = addr_of(step_q.vd);
    end
    if (served[RowOld]) begin
      rd_en_o[rd_bank[RowOld]]   = 1'b1;
      rd_addr_o[rd_bank[RowOld]] = addr_of(step_q.vs3);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_capture
    always_ff @(posedge clk_i) begin
      if (fresh_q[k]) data_q[k] <= rd_data_i[rd_bank[k]];
    end
  end

  // Merge the delivered bytes over the old row
  always_comb begin
    for (int b = 0; b < LgRowW / 8; b++) begin
      wr_data_o[8*b+:8] = step_q.scalar[b] ? data_q[RowNew][8*b+:8] : data_q[RowOld][8*b+:8];
    end
  end

  assign wr_bank_o = bank_of(step_q.vd, step_q.row);
  assign wr_addr_o = addr_of(step_q.vd);
  assign wr_want_o = live && step_q.rd_vs3 && (need_q == '0) && (fresh_q == '0)
      && !wr_busy_i[wr_bank_o];

  // Finish with the row event and, for the last row, the report
  assign done_send = done_q.valid && !done_busy_i;
  assign done_free = !step_q.last || !done_q.valid || done_send;
  assign finish = evt_free_i && done_free && (step_q.rd_vs3 ? wr_want_o : (live && !held));
  assign wr_en_o = finish && step_q.rd_vs3;

  always_comb begin
    evt_o.valid = finish;
    evt_o.preg  = step_q.vd;
    evt_o.row   = step_q.row;
  end

  always_comb begin
    done_d = done_q;
    if (done_send || !is_live(done_q.ctx, done_q.epoch, flush_valid_i, flush_ctx_i, epochs_i)) begin
      done_d.valid = 1'b0;
    end
    if (finish && step_q.last) begin
      done_d.valid = 1'b1;
      done_d.ctx = step_q.ctx;
      done_d.epoch = step_q.epoch;
      done_d.rob = step_q.rob;
      done_d.fflags = '0;
    end
  end

  always_comb begin
    done_o = done_q;
    done_o.valid = done_send &&
        is_live(done_q.ctx, done_q.epoch, flush_valid_i, flush_ctx_i, epochs_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q  <= '0;
      step_q  <= '0;
      need_q  <= '0;
      fresh_q <= '0;
      done_q  <= '0;
    end else begin
      if (skid_en) skid_q <= skid_d;
      if (take) step_q <= step_d;
      need_q  <= need_d;
      fresh_q <= served;
      done_q  <= done_d;
    end
  end

  // Rows and reports of an older epoch still held
  always_comb begin
    stale_o = stale_of(skid_q.valid, skid_q.ctx, skid_q.epoch, epochs_i);
    stale_o |= stale_of(step_q.valid, step_q.ctx, step_q.epoch, epochs_i);
    stale_o |= stale_of(done_q.valid, done_q.ctx, done_q.epoch, epochs_i);
  end

endmodule
