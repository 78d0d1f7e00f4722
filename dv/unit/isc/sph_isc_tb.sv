// Sorter testbench

module sph_isc_tb;
  timeunit 1ns; timeprecision 10ps;
  import sph_pkg::*;

  localparam int TimeoutCycles = 100_000;
  localparam int RandomGroups = 3000;
  localparam int RateGroups = 400;
  localparam longint unsigned AddrMask = (64'd1 << AddrW) - 1;

  // One group as sent, with the cycle it was accepted
  typedef struct packed {
    isc_in_t group;
    int unsigned cycle;
  } sent_t;

  logic clk = 1'b0;
  logic rst_n;
  flush_t flush;
  epoch_t [NumCtx-1:0] epoch;
  logic in_valid;
  isc_in_t in_group;
  logic in_ready;
  logic out_valid;
  isc_out_t out_group;
  logic out_ready;

  sph_isc u_isc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctu_all_flush_i(flush),
      .ctu_all_epoch_i(epoch),
      .lsq_isc_valid_i(in_valid),
      .lsq_isc_i      (in_group),
      .isc_lsq_ready_o(in_ready),
      .isc_lsq_valid_o(out_valid),
      .isc_lsq_o      (out_group),
      .lsq_isc_ready_i(out_ready)
  );

  always #1 clk = !clk;

  string test_name = "isc_groups";
  int unsigned cycle = 0;
  int errors = 0;
  int checked = 0;
  int dropped = 0;
  int backpressure = 0;
  int accepted = 0;
  int ready_in_reset = 0;
  int unsigned flush_cycle[NumCtx];
  sent_t sent_q[$];

  function automatic void fail(string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: %s, too many errors", test_name);
      $fatal(1);
    end
  endfunction


  // Give up on a hang
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TimeoutCycles) begin
      $display("TEST FAILED: %s: time-out after %0d cycles", test_name, TimeoutCycles);
      $fatal(1);
    end
  end

  // Reference: sorted order, duplicates, lines and bounds of one group
  function automatic void check_group(isc_in_t group, isc_out_t result);
    int size = group.eew64 ? 8 : 4;
    int count = 0;
    longint unsigned lo = AddrMask;
    longint unsigned hi = 0;
    int unsigned used[SorterWidth];
    int unsigned head_seen[longint unsigned];
    string where = $sformatf("group ctx %0d tag %0d store %0d", group.ctx, group.tag, group.store);

    // Compare the fields carried through
    if (result.ctx != group.ctx || result.epoch != group.epoch || result.store != group.store ||
        result.tag != group.tag || result.eew64 != group.eew64)
      fail($sformatf(
           "%s: header came back as ctx %0d epoch %0d store %0d tag %0d eew64 %0d",
           where,
           result.ctx,
           result.epoch,
           result.store,
           result.tag,
           result.eew64
           ));

    // Count the valid inputs and their bounds
    for (int i = 0; i < SorterWidth; i++) begin
      used[i] = 0;
      if (group.elems[i].valid) begin
        count++;
        if (group.elems[i].addr < lo) lo = group.elems[i].addr;
        if (group.elems[i].addr > hi) hi = group.elems[i].addr;
      end
    end
    if (result.any_valid != (count > 0))
      fail($sformatf("%s: any_valid %0d with %0d elements", where, result.any_valid, count));
    if (count > 0 && (result.min_addr != lo || result.max_addr != hi))
      fail($sformatf(
           "%s: bounds 0x%0h..0x%0h, expected 0x%0h..0x%0h",
           where,
           result.min_addr,
           result.max_addr,
           lo,
           hi
           ));

    // Slots hold the valid elements in ascending address order
    for (int s = 0; s < SorterWidth; s++) begin
      if (result.slots[s].valid != (s < count)) begin
        fail($sformatf(
             "%s: slot %0d valid %0d with %0d elements", where, s, result.slots[s].valid, count));
        return;
      end
    end
    for (int s = 1; s < count; s++) begin
      if (result.slots[s].addr < result.slots[s-1].addr)
        fail($sformatf(
             "%s: slot %0d at 0x%0h below slot %0d at 0x%0h",
             where,
             s,
             result.slots[s].addr,
             s - 1,
             result.slots[s-1].addr
             ));
    end

    // Match every slot to exactly one input element
    for (int s = 0; s < count; s++) begin
      bit found = 1'b0;
      for (int i = 0; i < SorterWidth && !found; i++) begin
        if (group.elems[i].valid && used[i] == 0 && group.elems[i].addr == result.slots[s].addr &&
            group.elems[i].elem == result.slots[s].elem) begin
          used[i] = 1;
          found   = 1'b1;
        end
      end
      if (!found)
        fail($sformatf(
             "%s: slot %0d (0x%0h, element %0d) matches no input",
             where,
             s,
             result.slots[s].addr,
             result.slots[s].elem
             ));
    end

    // Duplicates: a store keeps only the highest element of an address
    for (int s = 0; s < count; s++) begin
      bit keep = 1'b1;
      if (group.store) begin
        for (int t = 0; t < count; t++) begin
          if (t != s && result.slots[t].addr == result.slots[s].addr &&
              result.slots[t].elem > result.slots[s].elem)
            keep = 1'b0;
        end
      end
      if (result.slots[s].dup_drop == keep)
        fail($sformatf(
             "%s: slot %0d (0x%0h, element %0d) dup_drop %0d",
             where,
             s,
             result.slots[s].addr,
             result.slots[s].elem,
             result.slots[s].dup_drop
             ));
    end

    // Lines: one head on the first slot, members are the kept slots of the line
    for (int s = 0; s < count; s++) begin
      longint unsigned line = result.slots[s].addr / LineBytes;
      bit first = (s == 0) || (result.slots[s-1].addr / LineBytes != line);
      if (result.slots[s].line_head != first)
        fail($sformatf(
             "%s: slot %0d line_head %0d, first of its line %0d",
             where,
             s,
             result.slots[s].line_head,
             first
             ));
      if (first) begin
        logic [SorterWidth-1:0] members = '0;
        logic [  LineBytes-1:0] strobe = '0;
        logic [  LineBytes-1:0] expected_strobe = '0;
        for (int t = s; t < count && result.slots[t].addr / LineBytes == line; t++) begin
          if (!result.slots[t].dup_drop) members[t] = 1'b1;
        end
        if (result.slots[s].line_members != members)
          fail($sformatf(
               "%s: line 0x%0h members %b, expected %b",
               where,
               line * LineBytes,
               result.slots[s].line_members,
               members
               ));

        // Strobes of the beat that the members give
        for (int t = 0; t < SorterWidth; t++) begin
          if (result.slots[s].line_members[t]) begin
            for (int b = 0; b < size; b++) strobe[(result.slots[t].addr%LineBytes)+b] = 1'b1;
          end
        end
        for (int i = 0; i < SorterWidth; i++) begin
          if (group.elems[i].valid && group.elems[i].addr / LineBytes == line) begin
            for (int b = 0; b < size; b++)
            expected_strobe[(group.elems[i].addr%LineBytes)+b] = 1'b1;
          end
        end
        if (strobe != expected_strobe)
          fail($sformatf(
               "%s: line 0x%0h strobes %h, expected %h",
               where,
               line * LineBytes,
               strobe,
               expected_strobe
               ));
      end
    end
    checked++;
  endfunction

  // Check each group that leaves, in order, allowing drops of flushed groups
  always @(posedge clk) begin
    if (!rst_n) begin
      if (out_valid) fail("sorter output valid during reset");
      if (in_ready) ready_in_reset++;
    end else begin
      if (in_valid && in_ready) begin
        sent_t entry;
        entry.group = in_group;
        entry.cycle = cycle;
        sent_q.push_back(entry);
        accepted++;
      end
      if (out_valid && !out_ready) backpressure++;
      if (out_valid && out_ready) begin
        automatic bit matched;
        matched = 1'b0;
        while (!matched && sent_q.size() > 0) begin
          automatic sent_t entry;
          entry = sent_q.pop_front();
          if (entry.group.ctx == out_group.ctx && entry.group.tag == out_group.tag &&
              entry.group.epoch == out_group.epoch) begin
            matched = 1'b1;
            check_group(entry.group, out_group);
          end else if (!entry.group.store && entry.group.epoch != epoch[entry.group.ctx]) begin
            dropped++;
          end else begin
            fail($sformatf(
                 "group ctx %0d tag %0d lost, next out is ctx %0d tag %0d",
                 entry.group.ctx,
                 entry.group.tag,
                 out_group.ctx,
                 out_group.tag
                 ));
          end
        end
        if (!matched)
          fail($sformatf("group ctx %0d tag %0d out of nowhere", out_group.ctx, out_group.tag));
        if (!out_group.store && out_group.epoch != epoch[out_group.ctx] &&
            cycle > flush_cycle[out_group.ctx] + 2)
          fail($sformatf(
               "load group ctx %0d tag %0d of a flushed epoch left the sorter",
               out_group.ctx,
               out_group.tag
               ));
      end
    end
  end

  // Hold the output steady while it waits
  isc_out_t held;
  logic held_valid = 1'b0;
  always @(posedge clk) begin
    if (rst_n && held_valid && !out_valid &&
        (held.store || held.epoch == epoch[held.ctx]) && cycle > flush_cycle[held.ctx] + 2)
      fail("output valid withdrawn before it was taken");
    if (rst_n && held_valid && out_valid && out_group != held &&
        (held.store || held.epoch == epoch[held.ctx]) && cycle > flush_cycle[held.ctx] + 2)
      fail("output changed while it waited");
    held_valid <= rst_n && out_valid && !out_ready;
    held <= out_group;
  end

  // Random group of one of several address patterns
  int unsigned tag_count = 0;
  function automatic isc_in_t make_group(int pattern);
    isc_in_t group = '0;
    int size;
    longint unsigned base;
    longint unsigned anchor;
    int first_elem;
    longint stride;
    group.ctx   = ctx_t'($urandom_range(NumCtx - 1, 0));
    group.epoch = epoch[group.ctx];
    group.store = $urandom_range(1, 0);
    group.eew64 = $urandom_range(1, 0);
    group.tag   = 8'(tag_count);
    tag_count++;
    size = group.eew64 ? 8 : 4;
    base = ({$urandom(), $urandom()} & AddrMask) & ~longint'(LineBytes * 64 - 1);
    if (base > AddrMask - 64'h10000) base = base - 64'h10000;
    anchor = base + size * $urandom_range(LineBytes * 2 / size, 0);
    stride = longint'(size) * ($urandom_range(1, 0) ? 3 : -5);
    first_elem = SorterWidth * $urandom_range(VlMax / SorterWidth - 1, 0);
    for (int i = 0; i < SorterWidth; i++) begin
      longint unsigned addr;
      case (pattern)
        // a few lines, many shared
        0: addr = base + size * $urandom_range(LineBytes * 3 / size - 1, 0);
        // duplicates of a few addresses
        1: addr = anchor + size * $urandom_range(3, 0);
        // every element on one address
        2: addr = anchor;
        // constant stride, sometimes negative
        3: addr = anchor + 64'h4000 + longint'(i) * stride;
        // spread over the whole address space
        4: addr = ({$urandom(), $urandom()} & AddrMask) & ~longint'(size - 1);
        // ascending, a line every few elements
        default: addr = base + i * size * 2;
      endcase
      group.elems[i].addr  = addr_t'(addr & AddrMask);
      group.elems[i].elem  = elem_t'(first_elem + i);
      group.elems[i].valid = ($urandom_range(9, 0) != 0);
    end
    if ($urandom_range(19, 0) == 0) begin
      for (int i = 0; i < SorterWidth; i++) group.elems[i].valid = 1'b0;
    end
    return group;
  endfunction

  // Send one group, waiting for ready
  task automatic send(isc_in_t group);
    int count;
    count = accepted;
    in_group = group;
    in_valid = 1'b1;
    while (accepted == count) begin
      @(posedge clk);
      #0.2;
    end
    in_valid = 1'b0;
    in_group = '0;
  endtask

  task automatic drain();
    int unsigned limit = cycle + 200;
    while (sent_q.size() > 0 && cycle < limit) @(posedge clk);
    if (sent_q.size() > 0) fail($sformatf("%0d groups never came out", sent_q.size()));
    #0.2;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2;
    sent_q.delete();
    rst_n = 1'b1;
  endtask

  // Random downstream ready
  int ready_percent = 100;
  always @(posedge clk) begin
    #0.1;
    out_ready = ($urandom_range(99, 0) < ready_percent);
  end

  initial begin
    automatic int seed = 1;
    int taken;
    int offered;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    rst_n = 1'b0;
    flush = '0;
    epoch = '0;
    in_valid = 1'b0;
    in_group = '0;
    out_ready = 1'b1;
    foreach (flush_cycle[c]) flush_cycle[c] = 0;
    repeat (5) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    $display("sorter testbench, seed %0d, %0d contexts", seed, NumCtx);
    $fflush();

    // Offer a group in the first cycle after reset, which the sorter may refuse
    in_valid = 1'b1;
    in_group = make_group(0);
    @(posedge clk);
    #0.2;
    if (accepted != 0) begin
      $display("[%0t] first cycle after reset: group taken", $time);
      in_group = make_group(1);
    end else begin
      $display("[%0t] first cycle after reset: group refused", $time);
    end

    // A group a cycle with the output always taken
    taken = 0;
    offered = 0;
    ready_percent = 100;
    in_valid = 1'b1;
    in_group = make_group(0);
    while (taken < RateGroups) begin
      int count;
      count = accepted;
      @(posedge clk);
      #0.2;
      offered++;
      if (accepted != count) begin
        taken++;
        in_group = make_group(taken % 6);
      end
    end
    in_valid = 1'b0;
    drain();
    $display("[%0t] rate: %0d groups taken in %0d cycles", $time, taken, offered);
    if (taken != offered)
      fail($sformatf("sorter refused %0d groups with the output free", offered - taken));

    // Corner groups: 16 equal addresses, all masked, every context alike
    for (int c = 0; c < NumCtx; c++) begin
      automatic isc_in_t group;
      group = make_group(2);
      group.ctx = ctx_t'(c);
      group.epoch = epoch[c];
      group.store = 1'b1;
      for (int i = 0; i < SorterWidth; i++) group.elems[i].valid = 1'b1;
      send(group);
      group.store = 1'b0;
      group.tag++;
      send(group);
      for (int i = 0; i < SorterWidth; i++) group.elems[i].valid = 1'b0;
      group.tag++;
      send(group);
    end
    drain();
    $display("[%0t] corner groups checked, %0d groups so far", $time, checked);
    $fflush();

    // Random groups with backpressure and flushes
    ready_percent = 60;
    for (int n = 0; n < RandomGroups; n++) begin
      if ($urandom_range(99, 0) == 0) begin
        automatic int c;
        c = $urandom_range(NumCtx - 1, 0);
        flush = '0;
        flush.valid = 1'b1;
        flush.ctx = ctx_t'(c);
        epoch[c] = epoch[c] + 1'b1;
        flush_cycle[c] = cycle;
        @(posedge clk);
        #0.2;
        flush = '0;
      end
      if ($urandom_range(3, 0) == 0) begin
        @(posedge clk);
        #0.2;
      end
      send(make_group($urandom_range(5, 0)));
      if (n % 1000 == 999) begin
        $display("[%0t] %0d random groups sent, %0d checked, %0d dropped by flushes", $time, n + 1,
                 checked, dropped);
        $fflush();
      end
    end
    drain();

    // Reset in mid-traffic, then a group in the first cycle after it
    ready_percent = 50;
    for (int n = 0; n < 30; n++) begin
      if (n == 12) begin
        #0.1;
        rst_n = 1'b0;
        sent_q.delete();
      end
      if (n == 15) begin
        rst_n = 1'b1;
        ready_percent = 100;
      end
      in_group = make_group($urandom_range(5, 0));
      in_valid = 1'b1;
      @(posedge clk);
      #0.2;
    end
    in_valid = 1'b0;
    drain();
    $display("[%0t] reset in mid-traffic passed", $time);

    $display("checked %0d groups, %0d dropped by flushes, %0d cycles of backpressure", checked,
             dropped, backpressure);
    $display("input ready high in %0d cycles of reset", ready_in_reset);
    if (errors != 0) begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
