// Lane group register file slice

module sph_lg_vrf
  import sph_pkg::*;
#(
    parameter  int NumBanks  = 8,
    parameter  int BankDepth = NumPregs * RowsPerReg / NumBanks,
    localparam int BankAddrW = $clog2(BankDepth)
) (
    input  logic                                        clk_i,
    input  logic         [NumBanks-1:0]                 rd_en_i,
    input  logic         [NumBanks-1:0][ BankAddrW-1:0] rd_addr_i,
    output lg_row_data_t [NumBanks-1:0]                 rd_data_o,
    input  logic         [NumBanks-1:0][LanesPerLg-1:0] wr_en_i,
    input  logic         [NumBanks-1:0][ BankAddrW-1:0] wr_addr_i,
    input  lg_row_data_t [NumBanks-1:0]                 wr_data_i
);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar l = 0; l < LanesPerLg; l++) begin : g_lane
      sph_ram_1r1w #(
          .Depth(BankDepth),
          .Width(WordW)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (rd_en_i[b]),
          .rd_addr_i(rd_addr_i[b]),
          .rd_data_o(rd_data_o[b][l*WordW+:WordW]),
          .wr_en_i  (wr_en_i[b][l]),
          .wr_addr_i(wr_addr_i[b]),
          .wr_data_i(wr_data_i[b][l*WordW+:WordW])
      );
    end
  end

endmodule
