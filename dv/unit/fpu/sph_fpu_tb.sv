// FP unit testbench

module sph_fpu_tb;
  import sph_pkg::*;
  import sph_lg_pkg::*;

  localparam int NumUnits = 2;
  localparam int UnitFma = 0;
  localparam int UnitFmisc = 1;
  localparam int LatencyFma = 6;
  localparam int LatencyFmisc = 2;
  localparam int ActivePercent = 75;
  localparam int IdlePercent = 10;
  localparam int ProgressRows = 250;
  localparam int TimeoutCycles = 100_000;

  typedef struct {
    op_e op;
    logic sew64;
    logic [2:0] rm;
    logic [63:0] op1;
    logic [63:0] vs2;
    logic [63:0] vs3;
    logic [63:0] result;
    fflags_t flags;
  } vector_t;

  typedef struct {
    int cycle;
    op_e op;
    logic sew64;
    logic [2:0] rm;
    int index[LgHalves];
  } step_t;

  logic clk;
  logic rst_n;

  logic in_valid[NumUnits];
  op_e op[NumUnits];
  logic sew64[NumUnits];
  logic [2:0] rm[NumUnits];
  lg_halves_t active[NumUnits];
  lg_row_data_t op1[NumUnits];
  lg_row_data_t vs2[NumUnits];
  lg_row_data_t vs3[NumUnits];
  lg_row_data_t result[NumUnits];
  fflags_t flags[NumUnits];

  vector_t vectors[NumUnits][$];
  op_e op_by_name[string];
  int checked_by_op[string];
  string unit_name[NumUnits] = '{"fma", "fmisc"};
  int errors;
  int reports;
  int max_reports;
  bit single_active;

  // Map the operation as the lane group does a stage ahead
  fma_in_t fma_in;

  assign fma_in = fma_map(op[UnitFma], sew64[UnitFma], op1[UnitFma], vs2[UnitFma], vs3[UnitFma]);

  // Units under test
  sph_lg_fpu u_fpu (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_valid_i(in_valid[UnitFma]),
      .sew64_i   (sew64[UnitFma]),
      .rm_i      (rm[UnitFma]),
      .active_i  (active[UnitFma]),
      .fma_i     (fma_in),
      .result_o  (result[UnitFma]),
      .flags_o   (flags[UnitFma])
  );

  sph_lg_fmisc u_fmisc (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_valid_i(in_valid[UnitFmisc]),
      .op_i      (op[UnitFmisc]),
      .sew64_i   (sew64[UnitFmisc]),
      .rm_i      (rm[UnitFmisc]),
      .active_i  (active[UnitFmisc]),
      .op1_i     (op1[UnitFmisc]),
      .vs2_i     (vs2[UnitFmisc]),
      .result_o  (result[UnitFmisc]),
      .flags_o   (flags[UnitFmisc])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic int latency(int unit);
    return (unit == UnitFma) ? LatencyFma : LatencyFmisc;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Map operation names to the package's encoding
  function automatic void build_op_names();
    op_e value;
    value = value.first();
    forever begin
      op_by_name[value.name()] = value;
      if (value == value.last()) break;
      value = value.next();
    end
  endfunction

  task automatic load_vectors(int unit, string path);
    int fd;
    int fields;
    string text;
    string name;
    vector_t vector;
    logic [63:0] sew_field;
    logic [63:0] rm_field;
    logic [63:0] flag_field;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: fpu: cannot open %s", path);
      $fatal(1);
    end

    forever begin
      if ($fgets(text, fd) == 0) break;
      if (text.len() < 2 || text[0] == "#") continue;
      fields = $sscanf(
          text,
          "%s %h %h %h %h %h %h %h",
          name,
          sew_field,
          rm_field,
          vector.op1,
          vector.vs2,
          vector.vs3,
          vector.result,
          flag_field
      );
      if (fields != 8 || !op_by_name.exists(name)) begin
        $display("TEST FAILED: fpu: bad line in %s: %s", path, text);
        $fatal(1);
      end
      vector.op = op_by_name[name];
      vector.sew64 = sew_field[0];
      vector.rm = rm_field[2:0];
      vector.flags = flag_field[FflagsW-1:0];
      vectors[unit].push_back(vector);
    end
    $fclose(fd);
    $display("[fpu] %s: %0d vectors from %s", unit_name[unit], vectors[unit].size(), path);
  endtask

  task automatic drive_idle(int unit);
    in_valid[unit] = 1'b0;
    op[unit] = OpNop;
    sew64[unit] = 1'($urandom());
    rm[unit] = 3'($urandom());
    active[unit] = lg_halves_t'($urandom());
    for (int w = 0; w < LanesPerLg; w++) begin
      op1[unit][WordW*w+:WordW] = random_word();
      vs2[unit][WordW*w+:WordW] = random_word();
      vs3[unit][WordW*w+:WordW] = random_word();
    end
  endtask

  // Fill one row from the next vectors of one operation, width and mode
  task automatic drive_step(int unit, inout int next, output step_t step);
    vector_t first;
    int elements;
    int taken;

    first = vectors[unit][next];
    step.op = first.op;
    step.sew64 = first.sew64;
    step.rm = first.rm;
    elements = first.sew64 ? LanesPerLg : LgHalves;
    taken = 0;

    drive_idle(unit);
    in_valid[unit] = 1'b1;
    op[unit] = first.op;
    sew64[unit] = first.sew64;
    rm[unit] = first.rm;
    active[unit] = '0;

    for (int e = 0; e < LgHalves; e++) step.index[e] = -1;
    for (int e = 0; e < elements; e++) begin
      vector_t vector;
      bit take;
      take = next < vectors[unit].size() && $urandom_range(99) < ActivePercent;
      if (take) begin
        vector = vectors[unit][next];
        take = vector.op == first.op && vector.sew64 == first.sew64 && vector.rm == first.rm &&
            !(single_active && taken > 0);
      end
      if (!take) continue;

      step.index[e] = next;
      next++;
      taken++;
      if (first.sew64) begin
        active[unit][2*e+:2] = 2'b11;
        op1[unit][64*e+:64]  = vector.op1;
        vs2[unit][64*e+:64]  = vector.vs2;
        vs3[unit][64*e+:64]  = vector.vs3;
      end else begin
        active[unit][e] = 1'b1;
        op1[unit][32*e+:32] = vector.op1[31:0];
        vs2[unit][32*e+:32] = vector.vs2[31:0];
        vs3[unit][32*e+:32] = vector.vs3[31:0];
      end
    end
  endtask

  function automatic string hex_of(logic wide, logic [63:0] value);
    return wide ? $sformatf("%h", value) : $sformatf("%h", value[31:0]);
  endfunction

  function automatic string describe(vector_t vector);
    string width;
    string operands;
    width = vector.sew64 ? "e64" : "e32";
    operands = {
      "op1 ",
      hex_of(vector.sew64, vector.op1),
      " vs2 ",
      hex_of(vector.sew64, vector.vs2),
      " vs3 ",
      hex_of(vector.sew64, vector.vs3)
    };
    return $sformatf("%s %s rm %0d %s", vector.op.name(), width, vector.rm, operands);
  endfunction

  function automatic void report(string text);
    errors++;
    if (reports < max_reports) $display("[fpu] MISMATCH %s", text);
    reports++;
  endfunction

  // Compare every active element and the flags of one row
  function automatic void check_step(int unit, step_t step);
    fflags_t want_flags;
    string   elements;
    want_flags = '0;
    elements   = "";

    for (int e = 0; e < LgHalves; e++) begin
      vector_t vector;
      logic [63:0] seen;
      logic [63:0] want;
      if (step.index[e] < 0) continue;
      vector = vectors[unit][step.index[e]];
      want_flags |= vector.flags;
      elements = {
        elements, $sformatf("\n    element %0d: %s flags %b", e, describe(vector), vector.flags)
      };
      if (step.sew64) begin
        seen = result[unit][64*e+:64];
        want = vector.result;
      end else begin
        seen = 64'(result[unit][32*e+:32]);
        want = 64'(vector.result[31:0]);
      end
      checked_by_op[vector.op.name()]++;
      if (seen !== want) begin
        report({
               describe(vector),
               ": expected ",
               hex_of(step.sew64, want),
               ", seen ",
               hex_of(step.sew64, seen)
               });
      end
    end

    if (flags[unit] !== want_flags) begin
      report($sformatf(
             "%s flags of %s rm %0d: expected %b, seen %b, active elements:%s",
             unit_name[unit],
             step.op.name(),
             step.rm,
             want_flags,
             flags[unit],
             elements
             ));
    end
  endfunction

  // Stream every vector of one unit, one row per cycle with random bubbles
  task automatic run_unit(int unit);
    step_t pending[$];
    int next;
    int cycle;
    int rows;

    next  = 0;
    cycle = 0;
    rows  = 0;
    while (next < vectors[unit].size() || pending.size() > 0) begin
      if (pending.size() > 0 && pending[0].cycle + latency(unit) == cycle) begin
        check_step(unit, pending.pop_front());
      end

      if (next < vectors[unit].size() && $urandom_range(99) >= IdlePercent) begin
        step_t step;
        drive_step(unit, next, step);
        step.cycle = cycle;
        pending.push_back(step);
        rows++;
        if (rows % ProgressRows == 0) begin
          $display("[fpu] %s: %0d rows, %0d of %0d vectors, %0d mismatches in all",
                   unit_name[unit], rows, next, vectors[unit].size(), errors);
        end
      end else begin
        drive_idle(unit);
      end

      @(negedge clk);
      cycle++;
    end
    $display("[fpu] %s: done after %0d rows", unit_name[unit], rows);
  endtask

  // Reset both units while they take rows, then release it on a clock edge
  task automatic reset_in_traffic();
    rst_n = 1'b0;
    repeat (3) begin
      for (int unit = 0; unit < NumUnits; unit++) begin
        step_t step;
        int index;
        index = $urandom_range(vectors[unit].size() - 1);
        drive_step(unit, index, step);
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
  endtask

  initial begin
    string directory;
    int seed;

    if (!$value$plusargs("vectors=%s", directory)) directory = "dv/tests/cases/fpu";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("max_reports=%d", max_reports)) max_reports = 20;

    // Hold both units in reset with idle inputs
    rst_n = 1'b0;
    for (int unit = 0; unit < NumUnits; unit++) drive_idle(unit);
    build_op_names();
    load_vectors(UnitFma, {directory, "/fma.vec"});
    load_vectors(UnitFmisc, {directory, "/fmisc.vec"});
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run both units side by side, first on full rows and then on one element a row
    for (int pass = 0; pass < 2; pass++) begin
      single_active = pass == 1;
      if (pass > 0) reset_in_traffic();
      if (single_active) $display("[fpu] pass %0d, one active element a row", pass);
      else $display("[fpu] pass %0d, random active masks", pass);
      fork
        run_unit(UnitFma);
        run_unit(UnitFmisc);
      join
    end

    foreach (checked_by_op[name]) begin
      $display("[fpu] %s: %0d elements checked", name, checked_by_op[name]);
    end
    if (errors != 0) begin
      $display("TEST FAILED: fpu: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED: fpu");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("TEST FAILED: fpu: time-out after %0d cycles", TimeoutCycles);
    $fatal(1);
  end

endmodule
