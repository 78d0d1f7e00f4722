// Stage counters of the throughput loop

package sph_perf_pkg;

  // Counting runs only inside the measured window
  bit on = 0;
  longint unsigned cycles = 0;
  longint unsigned counts[string];

  // Budget rows, in the order of the table
  string budget_names[$] = '{
      "instruction queue",
      "memory-order queue",
      "ROB",
      "store data buffer",
      "RS entries",
      "read trackers",
      "write trackers"
  };
  real budget_held[string];
  real budget_limit[string];
  longint unsigned budget_full[string];
  longint unsigned budget_idle[string];
  bit full_now[string];
  int fma_rows_now = 0;
  int fma_pipes = 0;
  int lane_groups = 1;
  longint unsigned fma_idle = 0;

  function automatic void add(string key, longint unsigned amount = 1);
    if (!on) return;
    if (counts.exists(key)) counts[key] += amount;
    else counts[key] = amount;
  endfunction

  function automatic void tick();
    if (on) cycles++;
  endfunction

  function automatic void clear();
    counts.delete();
    budget_held.delete();
    budget_limit.delete();
    budget_full.delete();
    budget_idle.delete();
    fma_idle = 0;
    cycles   = 0;
  endfunction

  // Add one unit of a budget row in this cycle, a bank or a port counted as share of the row
  function automatic void budget(string name, real held, real limit, bit full, real share = 1.0);
    if (!budget_held.exists(name)) begin
      budget_held[name]  = 0.0;
      budget_limit[name] = 0.0;
      budget_full[name]  = 0;
      budget_idle[name]  = 0;
    end
    if (!full_now.exists(name)) full_now[name] = 0;
    if (full) full_now[name] = 1;
    if (!on) return;
    budget_held[name] += held * share;
    budget_limit[name] = limit;
  endfunction

  // Count one lane group's FMA pipe in this cycle
  function automatic void fma_pipe(bit row_issued);
    fma_pipes++;
    if (row_issued) fma_rows_now++;
  endfunction

  // Close a cycle after every probe has sampled it
  function automatic void close_cycle();
    int idle;
    idle = fma_pipes - fma_rows_now;
    if (fma_pipes > 0) lane_groups = fma_pipes;
    if (on) begin
      fma_idle += idle;
      foreach (full_now[name]) begin
        if (full_now[name]) begin
          budget_full[name]++;
          budget_idle[name] += idle;
        end
      end
    end
    foreach (full_now[name]) full_now[name] = 0;
    fma_rows_now = 0;
    fma_pipes = 0;
  endfunction

  // Print every counter as a rate per cycle of the window
  function automatic void report(string label);
    $display("stage: %s, %0d cycles in the window", label, cycles);
    if (cycles == 0) return;
    foreach (counts[key]) begin
      $display("stage: %-44s %10.3f per cycle (%0d)", key, real'(counts[key]) / real'(cycles),
               counts[key]);
    end

    // One line per budget row, the idle FMA pipes counted in whole-unit cycles
    $display("BUDGET window|%0d|%0.1f", cycles, real'(fma_idle) / real'(lane_groups));
    foreach (budget_names[i]) begin
      string name = budget_names[i];
      if (!budget_held.exists(name)) begin
        $display("BUDGET %s|missing", name);
        continue;
      end
      $display("BUDGET %s|%0.2f|%0.0f|%0d|%0.1f", name, budget_held[name] / real'(cycles),
               budget_limit[name], budget_full[name],
               real'(budget_idle[name]) / real'(lane_groups));
    end
  endfunction

endpackage
