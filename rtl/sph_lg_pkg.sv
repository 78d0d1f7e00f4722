// Lane group types

package sph_lg_pkg;
  import sph_pkg::*;

  // Register file banks
  localparam int NumBanks = 8;
  localparam int BankW = $clog2(NumBanks);
  localparam int BankDepth = NumPregs * RowsPerReg / NumBanks;
  localparam int BankAddrW = $clog2(BankDepth);

  // Operand slots of a step
  localparam int NumOpnds = 3;
  localparam int OpndVs1 = 0;
  localparam int OpndVs2 = 1;
  localparam int OpndVs3 = 2;

  // Pipe depths, and cycles from leaving the collector to write-back
  localparam int FmaStages = 6;
  localparam int MidStages = 2;
  localparam int WbLatAlu = 3;
  localparam int WbLatMid = WbLatAlu + MidStages;
  localparam int WbLatFma = WbLatAlu + FmaStages;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

  // Row r of register p sits in bank {p[0], r} at word p / 2
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(preg_t preg, row_t row);
    return {preg[0], row};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bank_addr_t addr_of(preg_t preg);
    return bank_addr_t'(preg >> 1);
  endfunction

  function automatic logic is_live(ctx_t ctx, epoch_t epoch, logic flush_valid, ctx_t flush_ctx,
                                   epoch_t [NumCtx-1:0] epochs);
    return (epoch == epochs[ctx]) && !(flush_valid && (flush_ctx == ctx));
  endfunction

  function automatic logic [NumCtx-1:0] stale_of(logic valid, ctx_t ctx, epoch_t epoch,
                                                 epoch_t [NumCtx-1:0] epochs);
    logic [NumCtx-1:0] stale;
    stale = '0;
    stale[ctx] = valid && (epoch != epochs[ctx]);
    return stale;
  endfunction

endpackage
