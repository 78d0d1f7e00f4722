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

endmodule
