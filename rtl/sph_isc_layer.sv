// Sorter compare-exchange layer

module sph_isc_layer
  import sph_pkg::*;
#(
    parameter int Block = 2,
    parameter int Span  = 1
) (
    input  isc_elem_t [SorterWidth-1:0] stage_layer_elems_i,
    output isc_elem_t [SorterWidth-1:0] layer_stage_elems_o
);

  localparam int KeyW = 1 + AddrW + ElemW;

  typedef logic [KeyW-1:0] key_t;

  // Order invalid elements last, then by address, then by element number
  function automatic key_t sort_key(isc_elem_t elem);
    return {!elem.valid, elem.addr, elem.elem};
  endfunction

  for (genvar i = 0; i < SorterWidth; i++) begin : gen_pair
    if ((i & Span) == 0) begin : gen_exchange
      localparam int Partner = i + Span;
      localparam bit Ascending = ((i & Block) == 0);

      logic swap;

      // Compare once, direction fixed by the block
      if (Ascending) begin : gen_up
        assign swap = sort_key(stage_layer_elems_i[i]) > sort_key(stage_layer_elems_i[Partner]);
      end else begin : gen_down
        assign swap = sort_key(stage_layer_elems_i[Partner]) > sort_key(stage_layer_elems_i[i]);
      end

      assign layer_stage_elems_o[i] = swap ? stage_layer_elems_i[Partner] : stage_layer_elems_i[i];
      assign layer_stage_elems_o[Partner] = swap ? stage_layer_elems_i[i]
                                                 : stage_layer_elems_i[Partner];
    end
  end

endmodule
