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

  // FMA operands, with the operation mapped onto a x b + c
  typedef struct packed {
    logic neg_product;
    logic neg_addend;
    logic mul_only;
    lg_row_data_t a;
    lg_row_data_t b;
    lg_row_data_t c;
  } fma_in_t;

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

  // Map an FP operation onto the FMA's a x b + c. The FMA's first stage
  // multiplies straight from its input register, so this runs a stage ahead.
  function automatic fma_in_t fma_map(op_e op, logic sew64, lg_row_data_t op1, lg_row_data_t vs2,
                                      lg_row_data_t vs3);
    localparam logic [WordW-1:0] One64 = 64'h3ff0_0000_0000_0000;
    localparam logic [WordW/2-1:0] One32 = 32'h3f80_0000;
    fma_in_t fma;
    lg_row_data_t one;
    for (int l = 0; l < LanesPerLg; l++) begin
      one[l*WordW+:WordW] = sew64 ? One64 : {One32, One32};
    end
    fma.neg_product = 1'b0;
    fma.neg_addend = 1'b0;
    fma.mul_only = 1'b0;
    fma.a = op1;
    fma.b = vs2;
    fma.c = vs3;
    case (op)
      OpFadd, OpFsub, OpFrsub: begin
        fma.a = vs2;
        fma.b = one;
        fma.c = op1;
        fma.neg_product = (op == OpFrsub);
        fma.neg_addend = (op == OpFsub);
      end
      OpFmul: begin
        fma.a = vs2;
        fma.b = op1;
        fma.mul_only = 1'b1;
      end
      OpFnmacc: begin
        fma.neg_product = 1'b1;
        fma.neg_addend  = 1'b1;
      end
      OpFmsac:  fma.neg_addend = 1'b1;
      OpFnmsac: fma.neg_product = 1'b1;
      OpFmadd, OpFnmadd, OpFmsub, OpFnmsub: begin
        fma.b = vs3;
        fma.c = vs2;
        fma.neg_product = (op == OpFnmadd) || (op == OpFnmsub);
        fma.neg_addend = (op == OpFnmadd) || (op == OpFmsub);
      end
      default:  ;
    endcase
    return fma;
  endfunction

endpackage
