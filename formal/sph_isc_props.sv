// Sorter end-to-end properties

// The checker keeps a copy of every group in flight and uses the reset both to clear its model
// and to disable its properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sph_isc_props
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t              ctu_all_flush_i,
    input epoch_t [NumCtx-1:0] ctu_all_epoch_i,

    input logic    lsq_isc_valid_i,
    input isc_in_t lsq_isc_i,
    input logic    isc_lsq_ready_o,

    input logic     isc_lsq_valid_o,
    input isc_out_t isc_lsq_o
);

  localparam int SortLevels = $clog2(SorterWidth);
  localparam int Stages = SortLevels * (SortLevels + 1) / 2 + 3;
  localparam int LineOffsetW = $clog2(LineBytes);

  logic [Stages-1:0] valid_q;
  isc_in_t [Stages-1:0] group_q;
  logic [NumCtx-1:0] flushed;
  logic accept;
  logic last_live;
  isc_in_t last_group;

  // Check that the slots hold exactly the group's valid elements
  function automatic logic same_elements(isc_in_t group, isc_slot_t [SorterWidth-1:0] slots);
    logic ok = 1'b1;
    for (int i = 0; i < SorterWidth; i++) begin
      int in_count = 0;
      int out_count = 0;
      for (int j = 0; j < SorterWidth; j++) begin
        in_count += int'(group.elems[j].valid && (group.elems[j].addr == group.elems[i].addr) &&
                         (group.elems[j].elem == group.elems[i].elem));
        out_count += int'(slots[j].valid && (slots[j].addr == group.elems[i].addr) &&
                          (slots[j].elem == group.elems[i].elem));
      end
      if (group.elems[i].valid) ok &= (in_count == out_count);
      in_count  = 0;
      out_count = 0;
      for (int j = 0; j < SorterWidth; j++) begin
        in_count += int'(slots[j].valid && (slots[j].addr == slots[i].addr) &&
                         (slots[j].elem == slots[i].elem));
        out_count += int'(group.elems[j].valid && (group.elems[j].addr == slots[i].addr) &&
                          (group.elems[j].elem == slots[i].elem));
      end
      if (slots[i].valid) ok &= (in_count == out_count);
    end
    return ok;
  endfunction

  // Check that line_head marks exactly the first slot of every line
  function automatic logic heads_exact(isc_slot_t [SorterWidth-1:0] slots);
    logic ok = 1'b1;
    for (int i = 0; i < SorterWidth; i++) begin
      if (i == 0) begin
        ok &= (slots[i].line_head == slots[i].valid);
      end else begin
        ok &= (slots[i].line_head == (slots[i].valid && (!slots[i-1].valid ||
            (slots[i].addr[AddrW-1:LineOffsetW] != slots[i-1].addr[AddrW-1:LineOffsetW]))));
      end
    end
    return ok;
  endfunction

  always_comb begin
    flushed = '0;
    flushed[ctu_all_flush_i.ctx] = ctu_all_flush_i.valid;
  end

  // Store groups belong to committed stores and outlive a flush of their context
  assign accept = lsq_isc_valid_i && isc_lsq_ready_o &&
      !(flushed[lsq_isc_i.ctx] && !lsq_isc_i.store);
  assign last_group = group_q[Stages-1];
  assign last_live = valid_q[Stages-1] &&
      (last_group.store || (last_group.epoch == ctu_all_epoch_i[last_group.ctx]));

  // Follow every group through the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (isc_lsq_ready_o) begin
      valid_q[0] <= accept;
      for (int s = 1; s < Stages; s++) begin
        valid_q[s] <= valid_q[s-1] && !(flushed[group_q[s-1].ctx] && !group_q[s-1].store);
      end
    end else begin
      for (int s = 0; s < Stages; s++) begin
        valid_q[s] <= valid_q[s] && !(flushed[group_q[s].ctx] && !group_q[s].store);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (isc_lsq_ready_o) begin
      group_q[0] <= lsq_isc_i;
      for (int s = 1; s < Stages; s++) group_q[s] <= group_q[s-1];
    end
  end

  a_group_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) isc_lsq_valid_o == last_live);
  a_group_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      isc_lsq_valid_o |-> (isc_lsq_o.ctx == last_group.ctx) &&
      (isc_lsq_o.epoch == last_group.epoch) && (isc_lsq_o.store == last_group.store) &&
      (isc_lsq_o.tag == last_group.tag) && (isc_lsq_o.eew64 == last_group.eew64));
  a_group_elements :
  assert property (@(posedge clk_i) disable iff (!rst_ni) isc_lsq_valid_o |-> same_elements(
      last_group, isc_lsq_o.slots
  ));
  a_line_head_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) isc_lsq_valid_o |-> heads_exact(
      isc_lsq_o.slots
  ));

endmodule

bind sph_isc sph_isc_props u_isc_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctu_all_flush_i(ctu_all_flush_i),
    .ctu_all_epoch_i(ctu_all_epoch_i),
    .lsq_isc_valid_i(lsq_isc_valid_i),
    .lsq_isc_i      (lsq_isc_i),
    .isc_lsq_ready_o(isc_lsq_ready_o),
    .isc_lsq_valid_o(isc_lsq_valid_o),
    .isc_lsq_o      (isc_lsq_o)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
