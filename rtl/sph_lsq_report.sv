// Load-store queue reports

module sph_lsq_report
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumCtx-1:0] flush_i,

    // Reports of the memory-order queues
    input  logic      [NumCtx-1:0]            rpt_valid_i,
    input  logic      [NumCtx-1:0]            rpt_post_i,
    input  logic      [NumCtx-1:0]            rpt_done_i,
    input  lsq_done_t [NumCtx-1:0]            rpt_done_data_i,
    input  row_post_t [NumCtx-1:0][NumLg-1:0] rpt_post_data_i,
    output logic      [NumCtx-1:0]            rpt_grant_o,

    // Store errors and fault-only-first results
    input store_err_t [NumPorts-1:0] wr_err_i,
    input logic       [  NumCtx-1:0] fof_valid_i,
    input logic       [  NumCtx-1:0] fof_trap_i,
    input vl_t        [  NumCtx-1:0] fof_vl_i,

    output lsq_done_t                 done_o,
    output row_post_t  [   NumLg-1:0] post_o,
    output store_err_t [NumPorts-1:0] store_err_o,
    output fof_done_t                 fof_o
);

  localparam int CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // Grant one context report per cycle, round robin
  logic [CtxIdxW-1:0] rpt_last_q;
  lsq_done_t done_q;
  row_post_t [NumLg-1:0] post_q;
  store_err_t [NumPorts-1:0] store_err_q;

  always_comb begin
    logic found;
    rpt_grant_o = '0;
    found = 1'b0;
    for (int k = 1; k <= NumCtx; k++) begin
      logic [CtxIdxW-1:0] c;
      c = rpt_last_q + CtxIdxW'(k);
      if (!found && rpt_valid_i[c]) begin
        rpt_grant_o[c] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_last_q <= CtxIdxW'(NumCtx - 1);
      done_q <= '0;
      post_q <= '0;
      store_err_q <= '0;
    end else begin
      done_q <= '0;
      post_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (rpt_grant_o[c]) begin
          rpt_last_q <= CtxIdxW'(c);
          if (rpt_done_i[c]) begin
            done_q <= rpt_done_data_i[c];
            done_q.ctx <= ctx_t'(c);
          end
          if (rpt_post_i[c]) begin
            for (int g = 0; g < NumLg; g++) begin
              post_q[g] <= rpt_post_data_i[c][g];
              post_q[g].ctx <= ctx_t'(c);
            end
          end
        end
      end
      store_err_q <= wr_err_i;
    end
  end

  assign done_o = done_q;
  assign post_o = post_q;
  assign store_err_o = store_err_q;

  // Hold each context's fault-only-first result until it goes to decode
  // Decode holds a context behind its fault-only-first load, so a context has at most one result.
  logic [NumCtx-1:0] fof_pend_q;
  logic [NumCtx-1:0] fof_trap_q;
  vl_t [NumCtx-1:0] fof_vl_q;
  logic [NumCtx-1:0] fof_send;
  fof_done_t fof_q;

  always_comb begin
    logic found;
    found = 1'b0;
    fof_send = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (!found && fof_pend_q[c] && !flush_i[c]) begin
        fof_send[c] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fof_pend_q <= '0;
      fof_trap_q <= '0;
      fof_vl_q   <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (flush_i[c] || fof_send[c]) begin
          fof_pend_q[c] <= 1'b0;
        end else if (fof_valid_i[c]) begin
          fof_pend_q[c] <= 1'b1;
          fof_trap_q[c] <= fof_trap_i[c];
          fof_vl_q[c]   <= fof_vl_i[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fof_q <= '0;
    end else begin
      fof_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (fof_send[c]) begin
          fof_q.valid <= 1'b1;
          fof_q.ctx <= ctx_t'(c);
          fof_q.trap <= fof_trap_q[c];
          fof_q.vl <= fof_vl_q[c];
        end
      end
    end
  end

  assign fof_o = fof_q;

endmodule
