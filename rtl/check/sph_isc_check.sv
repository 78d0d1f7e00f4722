// Sorter checker

module sph_isc_check
  import sph_pkg::*;
#(
    parameter int Layers = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input logic flush_valid,
    input ctx_t flush_ctx,

    input logic    lsq_isc_valid_i,
    input isc_in_t lsq_isc_i,
    input logic    isc_lsq_ready_o,

    input logic     isc_lsq_valid_o,
    input isc_out_t isc_lsq_o,
    input logic     lsq_isc_ready_i,

    input logic                        advance,
    input isc_in_t   [       Layers:0] sort_q,
    input logic      [       Layers:0] sort_valid_q,
    input isc_in_t                     merge_group_q,
    input logic                        merge_valid_q,
    input isc_slot_t [SorterWidth-1:0] out_slots_q,
    input ctx_t                        out_ctx_q,
    input logic                        out_valid_q
);

  localparam int CountW = $clog2(SorterWidth + 1);

  typedef logic [CountW-1:0] count_t;

  function automatic count_t group_count(isc_elem_t [SorterWidth-1:0] elems);
    count_t count = '0;
    for (int i = 0; i < SorterWidth; i++) count += count_t'(elems[i].valid);
    return count;
  endfunction

  function automatic count_t out_count(isc_slot_t [SorterWidth-1:0] slots);
    count_t count = '0;
    for (int i = 0; i < SorterWidth; i++) count += count_t'(slots[i].valid);
    return count;
  endfunction

  // Check the sorted order of the output slots
  function automatic logic out_sorted(isc_slot_t [SorterWidth-1:0] slots);
    logic ok = 1'b1;
    for (int i = 0; i + 1 < SorterWidth; i++) begin
      if (slots[i+1].valid) begin
        ok &= slots[i].valid;
        ok &= (slots[i].addr < slots[i+1].addr) ||
            ((slots[i].addr == slots[i+1].addr) &&
             (slots[i].elem < slots[i+1].elem));
      end
    end
    return ok;
  endfunction

  // Check that every kept slot is in exactly one line
  function automatic logic out_members_exact(logic store, isc_slot_t [SorterWidth-1:0] slots);
    logic [SorterWidth-1:0] seen = '0;
    logic [SorterWidth-1:0] kept = '0;
    logic ok = 1'b1;
    for (int i = 0; i < SorterWidth; i++) begin
      kept[i] = slots[i].valid && !slots[i].dup_drop;
      if (slots[i].line_head) begin
        ok &= slots[i].valid;
        ok &= ((seen & slots[i].line_members) == '0);
        seen |= slots[i].line_members;
      end else begin
        ok &= (slots[i].line_members == '0);
      end
      ok &= !slots[i].dup_drop || (store && slots[i].valid);
    end
    return ok && (seen == kept);
  endfunction


  // Input stage takes the group whole
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsq_isc_valid_i && isc_lsq_ready_o |=>
      !sort_valid_q[0] || (sort_q[0] == $past(
      lsq_isc_i
  )));

  // Sort layers keep the element count and the context
  for (genvar k = 0; k < Layers; k++) begin : gen_layer
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance && sort_valid_q[k] |=>
        !sort_valid_q[k+1] || (group_count(
        sort_q[k+1].elems
    ) == $past(
        group_count(sort_q[k].elems)
    )));

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        advance && sort_valid_q[k] |=> !sort_valid_q[k+1] || (sort_q[k+1].ctx == $past(
        sort_q[k].ctx
    )));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && sort_valid_q[Layers] |=> !merge_valid_q || (merge_group_q == $past(
      sort_q[Layers]
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && merge_valid_q |=>
      !out_valid_q || ((out_count(
      out_slots_q
  ) == $past(
      group_count(merge_group_q.elems)
  )) && (out_ctx_q == $past(
      merge_group_q.ctx
  ))));

  // Output ordering and line membership
  assert property (@(posedge clk_i) disable iff (!rst_ni) isc_lsq_valid_o |-> out_sorted(
      isc_lsq_o.slots
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) isc_lsq_valid_o |-> out_members_exact(
      isc_lsq_o.store, isc_lsq_o.slots
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      isc_lsq_valid_o && isc_lsq_o.any_valid |->
      (isc_lsq_o.min_addr == isc_lsq_o.slots[0].addr) &&
      (isc_lsq_o.min_addr <= isc_lsq_o.max_addr));

  // Output holds until taken unless its context is flushed
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      isc_lsq_valid_o && !lsq_isc_ready_i && !(flush_valid && (flush_ctx == isc_lsq_o.ctx)) |=>
      isc_lsq_valid_o && $stable(
      isc_lsq_o
  ));

  // A stall freezes the input
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      isc_lsq_valid_o && !lsq_isc_ready_i |-> !isc_lsq_ready_o);

endmodule

bind sph_isc sph_isc_check #(
    .Layers(Layers)
) u_sph_isc_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_valid    (ctu_all_flush_i.valid),
    .flush_ctx      (ctu_all_flush_i.ctx),
    .lsq_isc_valid_i(lsq_isc_valid_i),
    .lsq_isc_i      (lsq_isc_i),
    .isc_lsq_ready_o(isc_lsq_ready_o),
    .isc_lsq_valid_o(isc_lsq_valid_o),
    .isc_lsq_o      (isc_lsq_o),
    .lsq_isc_ready_i(lsq_isc_ready_i),
    .advance        (advance),
    .sort_q         (sort_q),
    .sort_valid_q   (sort_valid_q),
    .merge_group_q  (merge_q.group),
    .merge_valid_q  (merge_valid_q),
    .out_slots_q    (out_q.slots),
    .out_ctx_q      (out_q.ctx),
    .out_valid_q    (out_valid_q)
);
