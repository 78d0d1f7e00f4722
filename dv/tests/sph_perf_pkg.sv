// Stage counters of the throughput loop

package sph_perf_pkg;

  // Counting runs only inside the measured window
  bit on = 0;
  longint unsigned cycles = 0;
  longint unsigned counts[string];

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
    cycles = 0;
  endfunction

  // Print every counter as a rate per cycle of the window
  function automatic void report(string label);
    $display("budget: %s, %0d cycles in the window", label, cycles);
    if (cycles == 0) return;
    foreach (counts[key]) begin
      $display("budget: %-44s %10.3f per cycle (%0d)", key, real'(counts[key]) / real'(cycles),
               counts[key]);
    end
  endfunction

endpackage
