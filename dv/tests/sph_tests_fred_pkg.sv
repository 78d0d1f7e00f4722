// Unordered FP reduction tests

package sph_tests_fred_pkg;
  import sph_pkg::*;
  import sph_ref_pkg::*;
  import sph_tb_pkg::*;
  import sph_tests_review_pkg::*;

  typedef sph_ref_progs rvv;

  // Data of one round: the source group, a mask register and a scalar register
  class sph_fred_test extends sph_review_test;
    localparam int SourceReg = 8;
    localparam int ScalarReg = 16;
    localparam int DestReg = 24;
    localparam longint unsigned DataArea = 64'h4_0000;
    localparam longint unsigned DataEnd = 64'h8_0000;

    longint unsigned data_next;
    int reductions = 0;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    static function int man_bits(int sew);
      return (sew == 64) ? 52 : 23;
    endfunction

    static function longint unsigned pack_fp(int sew, bit sign, longint unsigned exponent,
                                             longint unsigned mantissa);
      int width = man_bits(sew);
      return (longint'(sign) << (sew - 1)) | (exponent << width) |
          (mantissa & ((64'd1 << width) - 1));
    endfunction

    static function longint unsigned bias(int sew);
      return (sew == 64) ? 1023 : 127;
    endfunction

    static function longint unsigned exp_ones(int sew);
      return (sew == 64) ? 11'h7FF : 8'hFF;
    endfunction

    // Element values whose sum depends on the grouping
    function longint unsigned order_value(int sew, int pattern);
      bit sign = $urandom_range(1, 0);
      longint unsigned mantissa = {$urandom(), $urandom()};
      int pick = $urandom_range(99, 0);
      int width = man_bits(sew);
      case (pattern)
        // Powers of two just past the precision, which absorb or cancel small values
        0: begin
          if (pick < 45) return pack_fp(sew, sign, bias(sew) + width + 1, 0);
          return pack_fp(sew, sign, bias(sew) + $urandom_range(1, 0), mantissa);
        end

        // Ones beside a large power of two, so that sums land on ties
        1: begin
          if (pick < 40) return pack_fp(sew, sign, bias(sew) + width, 0);
          return pack_fp(sew, sign, bias(sew), 0);
        end

        // Values and their negations, so that partial sums are exact zeros of either sign
        2: begin
          if (pick < 20) return pack_fp(sew, sign, 0, 0);
          return pack_fp(sew, sign, bias(sew) + $urandom_range(3, 0), mantissa & ~64'hFF);
        end

        // Specials and overflow
        3: begin
          if (pick < 50) return kind_fp(sew, 2);
          return pack_fp(sew, sign, exp_ones(sew) - 1, mantissa | (64'd1 << (width - 1)));
        end

        // Subnormals and the smallest normals
        default: return kind_fp(sew, 3);
      endcase
    endfunction

    // Scalars, NaNs with payloads and signed zeros among them
    function longint unsigned order_scalar(int sew, int pattern);
      longint unsigned mantissa = {$urandom(), $urandom()};
      int width = man_bits(sew);
      case ($urandom_range(
          7, 0
      ))
        0: return pack_fp(sew, 1, 0, 0);
        1: return pack_fp(sew, 0, 0, 0);
        2: return pack_fp(sew, $urandom_range(1, 0), exp_ones(sew), mantissa | 64'd1);
        3:
        return pack_fp(sew, $urandom_range(1, 0), exp_ones(sew), mantissa | (64'd1 << (width - 1)));
        default: return order_value(sew, pattern);
      endcase
    endfunction

    // vl at VLMAX, one short of it, at and beside row boundaries, a few elements, or 0
    function longint unsigned order_avl(int sew, int lmul);
      longint unsigned row = (sew == 64) ? NumLanes : 2 * NumLanes;
      longint unsigned max = vlmax(sew, lmul);
      longint unsigned rows = max / row;
      case ($urandom_range(
          9, 0
      ))
        0, 1: return max;
        2: return max - 1;
        3: return row * longint'($urandom_range(int'(rows), 1));
        4: return row * longint'($urandom_range(int'(rows), 1)) - 1;
        5: return row * longint'($urandom_range(int'(rows) - 1, 0)) + 1;
        6: return longint'($urandom_range(3, 1));
        7: return 0;
        default: return longint'($urandom_range(int'(max), 1));
      endcase
    endfunction

    // Mask bits: all set, all clear, random, one element a row, or the rows of one partial value
    function void order_mask(longint unsigned addr, int sew, int density);
      longint unsigned row = (sew == 64) ? NumLanes : 2 * NumLanes;
      int partial = $urandom_range(7, 0);
      byte unsigned bits[] = new[group_bytes(1)];
      foreach (bits[b]) bits[b] = 8'h00;
      for (longint unsigned i = 0; i < group_bytes(1) * 8; i++) begin
        bit set;
        case (density)
          0: set = 1;
          1: set = 0;
          2: set = $urandom_range(1, 0);
          3: set = (i % row) == longint'($urandom_range(int'(row) - 1, 0));
          default: set = int'((i / row) % 8) == partial;
        endcase
        if (set) bits[i/8] |= byte'(1 << (i % 8));
      end
      foreach (bits[b]) preload8(addr + b, bits[b]);
    endfunction

    // Load a round's sources into v8 to v15, its mask into v0 and its scalar into v16
    function void add_round_loads(int ctx, longint unsigned data);
      add(ctx, rvv::vsetvli(5, 10, 64, 8), vlmax(64, 8));
      add(ctx, rvv::vle(64, SourceReg, 11), data);
      add(ctx, rvv::vsetvli(5, 10, 64, 1), vlmax(64, 1));
      add(ctx, rvv::vle(64, 0, 11), data + group_bytes(8));
      add(ctx, rvv::vle(64, ScalarReg, 11), data + group_bytes(9));
    endfunction

    function longint unsigned take_data(int ctx);
      longint unsigned data = data_next;
      data_next += group_bytes(10);
      if (data_next > ctx_base(ctx) + DataEnd) sph_tb_log::fail("reduction data area full");
      return data;
    endfunction

    function void add_round_data(int ctx, int sew, int pattern, int density);
      longint unsigned data = take_data(ctx);
      longint unsigned scalar = data + group_bytes(9);
      for (longint unsigned i = 0; i < vlmax(sew, 8); i++)
      preload_elem(data + i * (sew / 8), sew, order_value(sew, pattern));
      order_mask(data + group_bytes(8), sew, density);
      preload_elem(scalar, sew, order_scalar(sew, pattern));
      for (longint unsigned i = 1; i < vlmax(sew, 1); i++)
      preload_elem(scalar + i * (sew / 8), sew, order_value(sew, pattern));
      add_round_loads(ctx, data);
    endfunction

    // One reduction read back by vfmv.f.s, so that a response carries its result
    function void add_reduction(int ctx, bit [5:0] funct6, bit vm, int frm);
      add(ctx, rvv::opv(funct6, Opfvv, DestReg, SourceReg, ScalarReg, vm), 0, 0, 0, frm);
      add(ctx, rvv::vfmv_f_s(6, DestReg));
      reductions++;
    endfunction
  endclass

  // Random reductions over data, vl and masks that expose the association order
  class sph_test_fred_order extends sph_fred_test;
    localparam int Rounds = 32;

    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    virtual function void build();
      int lmuls[4] = '{1, 2, 4, 8};
      watchdog.limit = 1_000_000;
      use_ctx(0, ctx_base(0), ctx_base(0) + WinSize);
      add_register_init(0);
      data_next = ctx_base(0) + DataArea;

      // Cover every SEW, LMUL and data pattern, with four or five reductions a round
      for (int round = 0; round < Rounds; round++) begin
        int sew = (round % 2) ? 32 : 64;
        int lmul = lmuls[(round/2)%4];
        int pattern = (round / 8 + round) % 5;
        int density = $urandom_range(4, 0);
        bit vm = density == 0;
        int frm = $urandom_range(4, 0);
        add_round_data(0, sew, pattern, density);
        add(0, rvv::vsetvli(5, 10, sew, lmul), order_avl(sew, lmul));
        add_reduction(0, F6Fredusum, vm, frm);
        add_reduction(0, F6Fredusum, vm, (frm + $urandom_range(4, 1)) % 5);
        add_reduction(0, F6Fredmin, vm, frm);
        add_reduction(0, F6Fredmax, vm, frm);
        if (round % 4 == 3) add_reduction(0, F6Fredosum, vm, frm);
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      sph_tb_log::info($sformatf("%0d reductions in %0d rounds", reductions, Rounds));
    endfunction
  endclass

  // Corner cases in every rounding mode: no active element, signed zeros, NaNs and flags
  class sph_test_fred_corners extends sph_fred_test;
    function new(string name, virtual sph_tb_if vif);
      super.new(name, vif);
    endfunction

    // Fill a round from a list of element values repeated over the group, and a mask pattern
    function void add_listed(int ctx, int sew, longint unsigned values[$], longint unsigned scalar,
                             longint unsigned mask_bits);
      longint unsigned data = take_data(ctx);
      for (longint unsigned i = 0; i < vlmax(sew, 8); i++)
      preload_elem(data + i * (sew / 8), sew, values[i%values.size()]);
      for (longint unsigned b = 0; b < group_bytes(1); b++)
      preload8(data + group_bytes(8) + b, mask_bits[8*(b%8)+:8]);
      for (longint unsigned i = 0; i < vlmax(sew, 1); i++)
      preload_elem(data + group_bytes(9) + i * (sew / 8), sew, scalar);
      add_round_loads(ctx, data);
    endfunction

    // Every unordered reduction, masked and not, vfredusum in every rounding mode
    function void add_all_forms(int ctx, int sew, int lmul, longint unsigned avl);
      add(ctx, rvv::vsetvli(5, 10, sew, lmul), avl);
      for (int frm = 0; frm < 5; frm++) begin
        add_reduction(ctx, F6Fredusum, 1'b1, frm);
        add_reduction(ctx, F6Fredusum, 1'b0, frm);
      end
      add_reduction(ctx, F6Fredmin, 1'b1, 0);
      add_reduction(ctx, F6Fredmin, 1'b0, 2);
      add_reduction(ctx, F6Fredmax, 1'b1, 0);
      add_reduction(ctx, F6Fredmax, 1'b0, 2);
    endfunction

    virtual function void build();
      int sews[2] = '{64, 32};
      watchdog.limit = 1_000_000;
      use_ctx(0, ctx_base(0), ctx_base(0) + WinSize);
      add_register_init(0);
      data_next = ctx_base(0) + DataArea;

      foreach (sews[s]) begin
        int sew = sews[s];
        int width = man_bits(sew);
        longint unsigned row = (sew == 64) ? NumLanes : 2 * NumLanes;
        longint unsigned plus_zero = 0;
        longint unsigned minus_zero = pack_fp(sew, 1, 0, 0);
        longint unsigned quiet_payload = pack_fp(sew, 1, exp_ones(sew), (64'd1 << (width - 1)) | 5);
        longint unsigned signaling = pack_fp(sew, 0, exp_ones(sew), 3);
        longint unsigned one = pack_fp(sew, 0, bias(sew), 0);
        longint unsigned minus_one = pack_fp(sew, 1, bias(sew), 0);
        longint unsigned plus_inf = pack_fp(sew, 0, exp_ones(sew), 0);
        longint unsigned minus_inf = pack_fp(sew, 1, exp_ones(sew), 0);
        longint unsigned largest = pack_fp(sew, 0, exp_ones(sew) - 1, '1);
        longint unsigned big = pack_fp(sew, 0, bias(sew) + width + 1, 0);

        // No active element, so NaN payloads, a signaling NaN and -0 come back unchanged
        add_listed(0, sew, '{signaling, one}, quiet_payload, 64'h0);
        add_all_forms(0, sew, 8, vlmax(sew, 8));
        add_listed(0, sew, '{signaling}, signaling, 64'h0);
        add_all_forms(0, sew, 2, vlmax(sew, 2));
        add_listed(0, sew, '{one, minus_one}, minus_zero, 64'h0);
        add_all_forms(0, sew, 1, 5);
        add(0, rvv::vsetvli(5, 10, sew, 4), 0);
        add_reduction(0, F6Fredusum, 1'b1, 0);

        // Exact zeros whose sign depends on the rounding mode and the grouping
        add_listed(0, sew, '{one, minus_one, minus_zero, plus_zero}, plus_zero, '1);
        add_all_forms(0, sew, 4, vlmax(sew, 4));
        add_listed(0, sew, '{minus_zero}, plus_zero, 64'h5555_5555_5555_5555);
        add_all_forms(0, sew, 1, vlmax(sew, 1));

        // Signaling NaNs in the tail or masked off raise nothing, and active ones raise invalid
        add_listed(0, sew, '{one, one, one, signaling}, one, 64'h7777_7777_7777_7777);
        add_all_forms(0, sew, 1, vlmax(sew, 1));
        add_all_forms(0, sew, 8, row * 2 + 3);
        add(0, rvv::vsetvli(5, 10, sew, 8), 3);
        add_reduction(0, F6Fredusum, 1'b1, 0);

        // Infinities of both signs, overflow, and ties against a large power of two
        add_listed(0, sew, '{plus_inf, one, minus_inf, largest}, one, 64'h3333_3333_3333_3333);
        add_all_forms(0, sew, 2, vlmax(sew, 2));
        add_listed(0, sew, '{largest, largest, minus_one}, largest, 64'hDB6D_B6DB_6DB6_DB6D);
        add_all_forms(0, sew, 8, vlmax(sew, 8) - 1);
        add_listed(0, sew, '{big, one, one, one, minus_one}, big, '1);
        add_all_forms(0, sew, 8, vlmax(sew, 8));
      end
      add_dump(0, ctx_base(0) + WinSize - dump_bytes());
      sph_tb_log::info($sformatf("%0d reductions", reductions));
    endfunction
  endclass

  // Test names
  function automatic sph_tb_test sph_tests_create(string name, virtual sph_tb_if vif);
    sph_test_fred_order   fred_order;
    sph_test_fred_corners fred_corners;
    case (name)
      "fred_order": begin
        fred_order = new(name, vif);
        return fred_order;
      end
      "fred_corners": begin
        fred_corners = new(name, vif);
        return fred_corners;
      end
      default: return null;
    endcase
  endfunction

endpackage
