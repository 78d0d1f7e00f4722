// Load-store queue buffer array

module sph_lsq_ram #(
    parameter int Depth = 64,
    parameter int Width = 512
) (
    input logic clk_i,

    input logic                     wr_en_i,
    input logic [$clog2(Depth)-1:0] wr_addr_i,
    input logic [        Width-1:0] wr_data_i,

    input  logic                     rd_en_i,
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o
);

  logic [Depth-1:0][Width-1:0] mem_q;
  logic [Width-1:0] rd_data_q;

  // Write port
  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
  end

  // Synchronous read port
  always_ff @(posedge clk_i) begin
    if (rd_en_i) rd_data_q <= mem_q[rd_addr_i];
  end

  assign rd_data_o = rd_data_q;

endmodule
