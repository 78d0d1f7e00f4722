// Lane group row scoreboard

module sph_lg_scoreboard
  import sph_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  preg_alloc_t                                alloc_i,
    input  row_evt_t    [         1:0]                 evt_i,
    output logic        [NumPregs-1:0][RowsPerReg-1:0] ready_o
);

  logic [NumPregs-1:0][RowsPerReg-1:0] ready_q;
  logic [NumPregs-1:0][RowsPerReg-1:0] ready_d;
  logic [NumPregs-1:0] preg_en;

  // Set rows on events, then clear every row of a new destination
  always_comb begin
    ready_d = ready_q;
    preg_en = '0;
    for (int e = 0; e < 2; e++) begin
      if (evt_i[e].valid) begin
        ready_d[evt_i[e].preg][evt_i[e].row] = 1'b1;
        preg_en[evt_i[e].preg] = 1'b1;
      end
    end
    if (alloc_i.valid) begin
      ready_d[alloc_i.preg] = '0;
      preg_en[alloc_i.preg] = 1'b1;
    end
  end

  for (genvar p = 0; p < NumPregs; p++) begin : g_preg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ready_q[p] <= '1;
      else if (preg_en[p]) ready_q[p] <= ready_d[p];
    end
  end

  assign ready_o = ready_q;

endmodule
