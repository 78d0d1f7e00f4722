// FP reduction cases of the reference model

module sph_ref_fred_tb;
  import sph_pkg::*;
  import sph_ref_pkg::*;

  typedef sph_ref_progs rvv;

  localparam int Cases = 4000;
  localparam int Ctx = 0;
  localparam int SourceReg = 8;
  localparam int ScalarReg = 16;
  localparam int DestReg = 24;

  sph_ref_model model;
  int fd;
  int seed = 1;
  string out_path = "fred_cases.txt";

  // Values that make the grouping matter
  function automatic longint unsigned pick_value(int sew, int kind);
    int exp_bits = (sew == 64) ? 11 : 8;
    int man_bits = sew - 1 - exp_bits;
    int bias = (1 << (exp_bits - 1)) - 1;
    longint unsigned man = {$urandom(), $urandom()};
    longint unsigned sign = longint'($urandom_range(1, 0));
    longint unsigned exponent;
    int pick = $urandom_range(99, 0);
    man &= (64'd1 << man_bits) - 1;

    case (kind)
      // Moderate
      0: exponent = longint'(bias + $urandom_range(8, 0) - 4);

      // Large values that cancel, beside small ones they absorb
      1: begin
        exponent = longint'(bias + ((pick < 50) ? man_bits + 1 : $urandom_range(2, 0)));
        if (pick < 50) man = 0;
      end

      // Specials
      2: begin
        exponent = longint'(bias + $urandom_range(4, 0));
        case (pick % 10)
          0: begin
            exponent = 0;
            man = 0;
          end
          1: begin
            exponent = (1 << exp_bits) - 1;
            man = 0;
          end
          2: begin
            exponent = (1 << exp_bits) - 1;
            man |= 64'd1 << (man_bits - 1);
          end
          3: begin
            exponent = (1 << exp_bits) - 1;
            man &= ~(64'd1 << (man_bits - 1));
            man |= 64'd1;
          end
          4: exponent = (1 << exp_bits) - 2;
          default: ;
        endcase
      end

      // Subnormal, tiny normal and zero
      default: begin
        exponent = (pick < 60) ? 0 : longint'($urandom_range(2, 1));
        if (pick >= 90) man = 0;
      end
    endcase
    return (sign << (sew - 1)) | (exponent << man_bits) | man;
  endfunction

  task automatic write_elem(int vreg, int index, int sew, longint unsigned value);
    for (int b = 0; b < sew / 8; b++)
      model.vreg_write_byte(Ctx, vreg, index * (sew / 8) + b, value[8*b+:8]);
  endtask

  function automatic longint unsigned read_elem(int vreg, int index, int sew);
    longint unsigned value = 0;
    for (int b = 0; b < sew / 8; b++)
    value[8*b+:8] = model.vreg_byte(Ctx, vreg, index * (sew / 8) + b);
    return value;
  endfunction

  function automatic longint unsigned pick_avl(longint unsigned vlmax);
    case ($urandom_range(
        9, 0
    ))
      0, 1: return vlmax;
      2: return longint'($urandom_range(3, 1));
      3: return 0;
      4: return vlmax + 7;
      default: return longint'($urandom_range(int'(vlmax), 1));
    endcase
  endfunction

  // Run one reduction and log its operands and result
  task automatic run_case(int number);
    bit [5:0] forms[4] = '{F6Fredusum, F6Fredosum, F6Fredmin, F6Fredmax};
    int sews[2] = '{32, 64};
    int lmuls[4] = '{1, 2, 4, 8};
    bit [5:0] funct6 = forms[$urandom_range(3, 0)];
    int sew = sews[$urandom_range(1, 0)];
    int lmul = lmuls[$urandom_range(3, 0)];
    int kind = $urandom_range(3, 0);
    bit [2:0] frm = 3'($urandom_range(4, 0));
    bit vm = $urandom_range(1, 0);
    int density = $urandom_range(3, 0);
    longint unsigned vlmax = longint'(lmul * Vlen / sew);
    core_issue_t req = '0;
    sph_ref_result_t res;
    longint unsigned vl;
    longint unsigned scalar;
    longint unsigned result;
    string line;

    // Set vtype and vl
    req.insn = rvv::vsetvli(5, 10, sew, lmul);
    req.rs1 = pick_avl(vlmax);
    res = model.execute(Ctx, req);
    vl = res.vl;

    // Fill the sources, the scalar and the mask
    for (int i = 0; i < int'(vlmax); i++) write_elem(SourceReg, i, sew, pick_value(sew, kind));
    write_elem(ScalarReg, 0, sew, pick_value(sew, (kind + $urandom_range(1, 0)) % 4));
    for (int b = 0; b < VlenBytes; b++) begin
      byte unsigned bits;
      case (density)
        0: bits = 8'hFF;
        1: bits = 8'h00;
        2: bits = byte'($urandom());
        default: bits = byte'($urandom()) & byte'($urandom()) & byte'($urandom());
      endcase
      model.vreg_write_byte(Ctx, 0, b, bits);
    end
    write_elem(DestReg, 0, sew, 64'h5A5A_5A5A_5A5A_5A5A);

    // Reduce
    req = '0;
    req.insn = rvv::vfred_vs(funct6, DestReg, SourceReg, ScalarReg, vm);
    req.frm = frm;
    res = model.execute(Ctx, req);
    if (res.trap) $fatal(1, "case %0d: the model traps on 0x%08h", number, req.insn);

    // Log the case
    scalar = read_elem(ScalarReg, 0, sew);
    result = read_elem(DestReg, 0, sew);
    line = $sformatf(
        "case %0d %0d %0d %0d %0d %0d %0h %0h %0h %0d",
        funct6,
        sew,
        lmul,
        frm,
        vm,
        vl,
        scalar,
        result,
        res.fflags,
        res.fflags_known
    );
    $fdisplay(fd, "%s", line);
    line = "elems";
    for (int i = 0; i < int'(vlmax); i++) begin
      bit active_bit = model.vreg_byte(Ctx, 0, i / 8) >> (i % 8);
      line = {line, $sformatf(" %0d:%0h", active_bit, read_elem(SourceReg, i, sew))};
    end
    $fdisplay(fd, "%s", line);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out=%s", out_path));
    void'($urandom(seed));
    model = new();
    model.xlu_extended_legal = 1;
    fd = $fopen(out_path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", out_path);

    // Write the build's row size, then the cases
    $fdisplay(fd, "lanes %0d vlen %0d", NumLanes, Vlen);
    for (int n = 0; n < Cases; n++) begin
      run_case(n);
      if (n % 1000 == 999) $display("model cases: %0d of %0d written", n + 1, Cases);
    end
    $fclose(fd);
    $display("model cases: %0d written to %s", Cases, out_path);
    $finish;
  end

endmodule
