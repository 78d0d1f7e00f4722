// Cross-lane write queue

module sph_xlu_wq
  import sph_pkg::*;
  import sph_xlu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   [NumCtx-1:0] flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input  logic                     push_i,
    input  wq_entry_t                entry_i,
    output logic      [WqCountW-1:0] count_o,

    output vrf_wr_t [NumLg-1:0] xlu_lg_wr_o,
    input  logic    [NumLg-1:0] lg_xlu_wr_ready_i,

    output logic [NumCtx-1:0] stale_o
);

  // Queue the copy writes
  logic [WqCountW-1:0] count_q;
  wq_entry_t [WqDepth-1:0] wq_q;
  logic [WqPtrW-1:0] wq_wr_ptr_q;
  logic [WqPtrW-1:0] wq_rd_ptr_q;
  wq_entry_t wq_head;
  logic wq_pop;
  logic wq_live;

  assign wq_head = wq_q[wq_rd_ptr_q];
  assign wq_live = (count_q != '0) && !flush_i[wq_head.ctx] &&
      (wq_head.epoch == ctu_all_epoch_i[wq_head.ctx]);
  assign wq_pop = (count_q != '0) && (!wq_live || (&lg_xlu_wr_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wr_ptr_q <= '0;
      wq_rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) wq_wr_ptr_q <= wq_wr_ptr_q + 1'b1;
      if (wq_pop) wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      if (push_i != wq_pop) begin
        count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) wq_q[wq_wr_ptr_q] <= entry_i;
  end

  for (genvar g = 0; g < NumLg; g++) begin : gen_wr
    always_comb begin
      xlu_lg_wr_o[g].valid = wq_live && (&lg_xlu_wr_ready_i);
      xlu_lg_wr_o[g].ctx = wq_head.ctx;
      xlu_lg_wr_o[g].epoch = wq_head.epoch;
      xlu_lg_wr_o[g].preg = wq_head.preg;
      xlu_lg_wr_o[g].row = wq_head.row;
      xlu_lg_wr_o[g].data = wq_head.data[g*LgRowW+:LgRowW];
      xlu_lg_wr_o[g].half_en = '1;
      xlu_lg_wr_o[g].keep_bytes = '0;
    end
  end

  always_comb begin
    stale_o = '0;
    for (int w = 0; w < WqDepth; w++) begin
      if ((WqCountW'(w) < count_q) &&
          (wq_q[WqPtrW'(wq_rd_ptr_q + WqPtrW'(w))].epoch !=
           ctu_all_epoch_i[wq_q[WqPtrW'(wq_rd_ptr_q + WqPtrW'(w))].ctx])) begin
        stale_o[wq_q[WqPtrW'(wq_rd_ptr_q+WqPtrW'(w))].ctx] = 1'b1;
      end
    end
  end

  assign count_o = count_q;

endmodule
