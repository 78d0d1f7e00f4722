// Mask-register body of one lane word

module sph_lg_alu_body
  import sph_pkg::*;
#(
    parameter int BitBase = 0
) (
    input  lg_id_t             lg_id_i,
    input  row_t               row_i,
    input  vl_t                vstart_i,
    input  vl_t                vl_i,
    output logic   [WordW-1:0] body_o
);

  localparam int IndexW = $clog2(RowsPerReg * RowW);
  localparam int WordBitW = $clog2(WordW);

  typedef logic [IndexW:0] index_t;

  index_t base;
  logic [WordW-1:0] below_start;
  logic [WordW-1:0] below_end;

  // Number the first bit of the word in the register
  assign base = index_t'(row_i) * index_t'(RowW) + index_t'(lg_id_i) * index_t'(LgRowW) +
      index_t'(BitBase);

  // Build thermometer masks at vstart and vl
  function automatic logic [WordW-1:0] below(index_t limit, index_t first);
    logic [WordW-1:0] ones;
    index_t span;
    span = limit - first;
    if (limit <= first) begin
      ones = '0;
    end else if (span >= index_t'(WordW)) begin
      ones = '1;
    end else begin
      ones = (WordW'(1) << span[WordBitW-1:0]) - WordW'(1);
    end
    return ones;
  endfunction

  assign below_start = below(index_t'(vstart_i), base);
  assign below_end = below(index_t'(vl_i), base);
  assign body_o = below_end & ~below_start;

endmodule
