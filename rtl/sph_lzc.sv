// Leading-zero counter tree

module sph_lzc #(
    parameter  int Width  = 32,
    localparam int CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] bits_i,
    output logic [CountW-1:0] count_o
);

  localparam int Levels = CountW;
  localparam int PadW = 2 ** Levels;

  // Append a one below the input, so an all-zero input counts Width
  logic [PadW-1:0] padded;

  assign padded = PadW'({bits_i, 1'b1}) << (PadW - Width - 1);

  // Merge pairs of nodes, the upper one first
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int Nodes = PadW >> l;
    logic [Nodes-1:0] found;
    logic [Nodes-1:0][Levels-1:0] count;

    if (l == 0) begin : g_leaf
      assign found = padded;
      assign count = '0;
    end else begin : g_merge
      for (genvar n = 0; n < Nodes; n++) begin : g_node
        logic upper_found;
        logic [Levels-1:0] upper_count;
        logic [Levels-1:0] lower_count;

        assign upper_found = g_level[l-1].found[2*n+1];
        assign upper_count = g_level[l-1].count[2*n+1];
        assign lower_count = g_level[l-1].count[2*n];
        assign found[n] = upper_found || g_level[l-1].found[2*n];
        assign count[n] = upper_found ? upper_count : (lower_count | (Levels'(1) << (l - 1)));
      end
    end
  end

  assign count_o = g_level[Levels].count[0];

  // The appended one is always found
  logic unused_found;

  assign unused_found = g_level[Levels].found[0];

endmodule
