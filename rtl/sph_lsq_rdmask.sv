// Mask bits of the load micro-ops of one context

module sph_lsq_rdmask
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dispatch and mask distribution for this context
    input logic                          disp_valid_i,
    input rob_idx_t                      disp_rob_i,
    input logic                          disp_masked_i,
    input logic                          mask_valid_i,
    input rob_idx_t                      mask_rob_i,
    input logic     [MaxElemsPerReg-1:0] mask_bits_i,

    // Lookups by ROB entry
    input  rob_idx_t                      agen_rob_i,
    output logic                          agen_ready_o,
    output logic     [MaxElemsPerReg-1:0] agen_bits_o,
    input  rob_idx_t                      idx_rob_i,
    output logic                          idx_ready_o,
    output logic     [MaxElemsPerReg-1:0] idx_bits_o,
    input  rob_idx_t                      walk_rob_i,
    output logic                          walk_ready_o,
    output logic     [MaxElemsPerReg-1:0] walk_bits_o
);

  typedef logic [MaxElemsPerReg-1:0] mask_bits_t;

  // Record the bits of each ROB entry, all ones for an unmasked micro-op
  logic [RobEntries-1:0] ready_q;
  mask_bits_t [RobEntries-1:0] bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      bits_q  <= '0;
    end else begin
      if (disp_valid_i) begin
        ready_q[disp_rob_i] <= !disp_masked_i;
        bits_q[disp_rob_i]  <= '1;
      end
      if (mask_valid_i) begin
        ready_q[mask_rob_i] <= 1'b1;
        bits_q[mask_rob_i]  <= mask_bits_i;
      end
    end
  end

  assign agen_ready_o = ready_q[agen_rob_i];
  assign agen_bits_o  = bits_q[agen_rob_i];
  assign idx_ready_o  = ready_q[idx_rob_i];
  assign idx_bits_o   = bits_q[idx_rob_i];
  assign walk_ready_o = ready_q[walk_rob_i];
  assign walk_bits_o  = bits_q[walk_rob_i];

endmodule
