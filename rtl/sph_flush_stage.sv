// Flush and epoch boundary register

module sph_flush_stage
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  flush_t              ctu_flush_i,
    input  epoch_t [NumCtx-1:0] ctu_epoch_i,
    output flush_t              unit_flush_o,
    output epoch_t [NumCtx-1:0] unit_epoch_o
);

  flush_t flush_q;
  epoch_t [NumCtx-1:0] epoch_q;

  // Register the flush and the epochs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
      epoch_q <= '0;
    end else begin
      flush_q <= ctu_flush_i;
      epoch_q <= ctu_epoch_i;
    end
  end

  assign unit_flush_o = flush_q;
  assign unit_epoch_o = epoch_q;

endmodule
