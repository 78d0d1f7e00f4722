// Store data buffer RAM copy

module sph_lsq_sdb_ram
  import sph_pkg::*;
  import sph_lsq_st_pkg::*;
(
    input logic clk_i,

    // Row writes, one per lane group
    input logic         [NumLg-1:0] wr_en_i,
    input sdb_idx_t     [NumLg-1:0] wr_slot_i,
    input row_t         [NumLg-1:0] wr_row_i,
    input lg_row_data_t [NumLg-1:0] wr_data_i,

    // Span reads of GroupRows rows from an aligned row
    input  logic      rd_en_i,
    input  sdb_idx_t  rd_slot_i,
    input  row_t      rd_row_i,
    output sdb_span_t rd_data_o
);

  localparam int BankDepth = NumSdbSlots * RowsPerReg / GroupRows;
  localparam int BankAddrW = $clog2(BankDepth);

  typedef logic [BankAddrW-1:0] bank_addr_t;

  // Place row r of a slot in bank r mod GroupRows
  function automatic bank_addr_t bank_addr(input sdb_idx_t slot, input row_t row);
    return bank_addr_t'({slot, row} >> GroupRowLog);
  endfunction

  function automatic logic in_bank(input row_t row, input int bank);
    if (GroupRows == 1) return 1'b1;
    return int'(row) % GroupRows == bank;
  endfunction

  for (genvar g = 0; g < NumLg; g++) begin : gen_lg
    for (genvar b = 0; b < GroupRows; b++) begin : gen_bank
      sph_ram_1r1w #(
          .Depth      (BankDepth),
          .Width      (LgRowW),
          .CompareLate(1'b1)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (rd_en_i),
          .rd_addr_i(bank_addr(rd_slot_i, rd_row_i)),
          .rd_data_o(rd_data_o[b][g]),
          .wr_en_i  (wr_en_i[g] && in_bank(wr_row_i[g], b)),
          .wr_addr_i(bank_addr(wr_slot_i[g], wr_row_i[g])),
          .wr_data_i(wr_data_i[g])
      );
    end
  end

endmodule
