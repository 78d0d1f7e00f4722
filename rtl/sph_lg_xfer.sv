// Lane group transfer rows

module sph_lg_xfer
  import sph_pkg::*;
  import sph_lg_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_valid_i,
    input ctx_t                flush_ctx_i,
    input epoch_t [NumCtx-1:0] epochs_i,

    // Transfer rows from the RS bank
    input  lg_xfer_t step_i,
    output logic     step_ready_o,

    // Register file reads
    input  logic                        hold_valid_i,
    input  preg_t                       hold_preg_i,
    input  row_t                        hold_row_i,
    input  logic         [NumBanks-1:0] rd_busy_i,
    input  logic         [NumBanks-1:0] rd_taken_i,
    output logic         [NumBanks-1:0] rd_first_o,
    output logic                        rd_en_o,
    output bank_t                       rd_bank_o,
    output bank_addr_t                  rd_addr_o,
    input  lg_row_data_t [NumBanks-1:0] rd_data_i,

    // Row data to the load-store queue
    output xfer_data_t              xfer_o,
    output logic       [NumCtx-1:0] stale_o
);

  // Cycles a transfer row yields banks to the collector before it takes one
  localparam int WaitLimit = 8;
  localparam int WaitW = $clog2(WaitLimit + 1);

  lg_xfer_t skid_q;
  lg_xfer_t skid_d;
  logic skid_en;
  logic accept;
  logic in_live;
  logic skid_live;
  lg_xfer_t step_q;
  lg_xfer_t step_d;
  logic live;
  logic take;
  logic held;
  logic req;
  logic pri_go;
  logic go;
  logic first;
  logic [WaitW-1:0] wait_q;
  lg_xfer_t data_q;
  lg_xfer_t data_d;
  xfer_data_t xfer_q;
  xfer_data_t xfer_d;

  assign step_ready_o = !skid_q.valid;
  assign accept = step_i.valid && step_ready_o;
  assign in_live = is_live(step_i.ctx, step_i.epoch, flush_valid_i, flush_ctx_i, epochs_i);
  assign skid_live = skid_q.valid && is_live(
      skid_q.ctx, skid_q.epoch, flush_valid_i, flush_ctx_i, epochs_i
  );
  assign live = step_q.valid && is_live(
      step_q.ctx, step_q.epoch, flush_valid_i, flush_ctx_i, epochs_i
  );
  assign take = !step_q.valid || !live || go;

  // Hold a transfer row while the one ahead of it waits for its bank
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
    if (skid_live) begin
      step_d = skid_q;
    end else if (accept) begin
      step_d = step_i;
      step_d.valid = in_live;
    end else begin
      step_d.valid = 1'b0;
    end
  end

  // Read the row from a bank that the collector leaves idle, so that a store
  // row never costs an arithmetic row. After WaitLimit cycles of waiting the
  // row goes ahead of the collector once, to bound its wait. The read skips
  // the flush check, and the data stage drops a flushed row.
  assign held = hold_valid_i && (hold_preg_i == step_q.src) && (hold_row_i == step_q.row);
  assign req = step_q.valid && !held;
  assign rd_bank_o = bank_of(step_q.src, step_q.row);
  assign rd_addr_o = addr_of(step_q.src);
  assign pri_go = req && !rd_busy_i[rd_bank_o];
  assign first = (wait_q == WaitW'(WaitLimit));
  assign go = first ? pri_go : (pri_go && !rd_taken_i[rd_bank_o]);
  assign rd_en_o = go;

  always_comb begin
    rd_first_o = '0;
    rd_first_o[rd_bank_o] = first && pri_go;
  end

  // Send the data the cycle after the read
  always_comb begin
    data_d = step_q;
    data_d.valid = go;
  end

  always_comb begin
    xfer_d.valid = data_q.valid &&
        is_live(data_q.ctx, data_q.epoch, flush_valid_i, flush_ctx_i, epochs_i);
    xfer_d.ctx = data_q.ctx;
    xfer_d.epoch = data_q.epoch;
    xfer_d.rob = data_q.rob;
    xfer_d.kind = data_q.kind;
    xfer_d.row = data_q.row;
    xfer_d.last = data_q.last;
    xfer_d.data = rd_data_i[bank_of(data_q.src, data_q.row)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q <= '0;
      step_q <= '0;
      data_q <= '0;
      xfer_q <= '0;
      wait_q <= '0;
    end else begin
      if (skid_en) skid_q <= skid_d;
      if (take) step_q <= step_d;
      data_q <= data_d;
      if (!req || go) wait_q <= '0;
      else if (!first) wait_q <= wait_q + WaitW'(1);
      if (xfer_d.valid || xfer_q.valid) xfer_q <= xfer_d;
    end
  end

  always_comb begin
    xfer_o = xfer_q;
    xfer_o.valid = xfer_q.valid &&
        is_live(xfer_q.ctx, xfer_q.epoch, flush_valid_i, flush_ctx_i, epochs_i);
  end

  // Rows of an older epoch still held
  always_comb begin
    stale_o = stale_of(skid_q.valid, skid_q.ctx, skid_q.epoch, epochs_i);
    stale_o |= stale_of(step_q.valid, step_q.ctx, step_q.epoch, epochs_i);
    stale_o |= stale_of(data_q.valid, data_q.ctx, data_q.epoch, epochs_i);
    stale_o |= stale_of(xfer_q.valid, xfer_q.ctx, xfer_q.epoch, epochs_i);
  end

endmodule
