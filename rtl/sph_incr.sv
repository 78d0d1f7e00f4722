// Sliced incrementer

module sph_incr #(
    parameter int Width  = 64,
    parameter int SliceW = 16
) (
    input  logic [Width-1:0] value_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  localparam int Slices = (Width + SliceW - 1) / SliceW;

  // Give each slice the carry from an AND of the bits below it. Synthesis builds a plain
  // increment as one ripple chain, which takes about 2 ns over 64 bits.
  for (genvar j = 0; j < Slices; j++) begin : g_slice
    localparam int Lo = j * SliceW;
    localparam int W = (Width - Lo < SliceW) ? Width - Lo : SliceW;
    logic carry;

    if (j == 0) begin : g_first
      assign carry = carry_i;
    end else begin : g_next
      assign carry = carry_i && (&value_i[Lo-1:0]);
    end

    assign sum_o[Lo+:W] = value_i[Lo+:W] + W'(carry);
  end

endmodule
