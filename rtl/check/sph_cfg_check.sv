// Configuration unit checker

// The checker watches whole structs and uses the reset both to clear its models and to
// disable its properties, so these two warnings say nothing about the design.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sph_cfg_check
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input apb_req_t apb_cfg_req_i,
    input apb_rsp_t cfg_apb_rsp_o,

    input ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_o,

    input logic [NumCtx-1:0] lsq_cfg_mem_busy_i,

    input logic [NumCtx-1:0] cfg_core_error_o,
    input logic              cfg_irq_o
);

  localparam int SumW = 12;

  logic [SumW-1:0] rs_sum;
  logic [SumW-1:0] rdtrk_sum;
  logic [SumW-1:0] wrtrk_sum;
  logic [SumW-1:0] sdb_sum;
  logic floors_met;
  logic weights_set;
  logic [NumCtx-1:0] irq_expected;
  logic [NumCtx-1:0] bound_hi_write;
  logic [NumCtx-1:0] status_read;
  logic transfer;

  // Completed transfers to each context block
  assign transfer = apb_cfg_req_i.psel && apb_cfg_req_i.penable && cfg_apb_rsp_o.pready;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic hit;
      hit = transfer && (apb_cfg_req_i.paddr[11:7] == 5'(c + 2));
      bound_hi_write[c] = hit && apb_cfg_req_i.pwrite && (apb_cfg_req_i.paddr[6:2] == 5'h05);
      status_read[c] = hit && !apb_cfg_req_i.pwrite && (apb_cfg_req_i.paddr[6:2] == 5'h13);
    end
  end

  always_comb begin
    rs_sum = '0;
    rdtrk_sum = '0;
    wrtrk_sum = '0;
    sdb_sum = '0;
    floors_met = 1'b1;
    weights_set = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      if (cfg_all_ctx_o[c].enable) begin
        rs_sum = rs_sum + SumW'(cfg_all_ctx_o[c].rs_min);
        rdtrk_sum = rdtrk_sum + SumW'(cfg_all_ctx_o[c].rdtrk_min);
        wrtrk_sum = wrtrk_sum + SumW'(cfg_all_ctx_o[c].wrtrk_min);
        sdb_sum = sdb_sum + SumW'(cfg_all_ctx_o[c].sdb_min);
        if ((cfg_all_ctx_o[c].rdtrk_min < 8'd8) || (cfg_all_ctx_o[c].sdb_min < 5'd3)) begin
          floors_met = 1'b0;
        end
      end
      if (cfg_all_ctx_o[c].weight == '0) begin
        weights_set = 1'b0;
      end
      irq_expected[c] = cfg_core_error_o[c] && cfg_all_ctx_o[c].irq_en;
    end
  end

  // APB phases
  a_enable_follows_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_cfg_req_i.psel && !apb_cfg_req_i.penable |=> apb_cfg_req_i.psel &&
      apb_cfg_req_i.penable);
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_cfg_req_i.penable |-> apb_cfg_req_i.psel);
  a_setup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_cfg_req_i.psel && !apb_cfg_req_i.penable |=> $stable(
      {apb_cfg_req_i.pwrite, apb_cfg_req_i.paddr, apb_cfg_req_i.pwdata, apb_cfg_req_i.pstrb}
  ));
  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_cfg_req_i.psel && apb_cfg_req_i.penable && !cfg_apb_rsp_o.pready |=>
      cfg_apb_rsp_o.pready);
  a_ready_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_apb_rsp_o.pready |-> apb_cfg_req_i.psel && apb_cfg_req_i.penable);
  a_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_apb_rsp_o.pslverr |-> apb_cfg_req_i.psel && apb_cfg_req_i.penable);

  // Configuration invariants
  a_minimums_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rs_sum <= SumW'(RsEntries)) && (rdtrk_sum <= SumW'(NumRdTrk)) &&
      (wrtrk_sum <= SumW'(NumWrTrk)) && (sdb_sum <= SumW'(NumSdbSlots)));
  a_floors_met :
  assert property (@(posedge clk_i) disable iff (!rst_ni) floors_met);
  a_weights_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) weights_set);
  a_irq_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_irq_o == (|irq_expected));

  // Windows and status per context
  // STATUS data is registered in the first access cycle from a flop of the busy input, so a
  // read returns the input of two cycles before its last cycle.
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    a_window_moves_on_bound_hi :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bound_hi_write[c] |=> $stable(
        {cfg_all_ctx_o[c].win_base, cfg_all_ctx_o[c].win_bound}
    ));
    a_status_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) status_read[c] && $past(
        rst_ni, 2
    ) |-> cfg_apb_rsp_o.prdata == {31'b0, $past(
        lsq_cfg_mem_busy_i[c], 2
    )});
  end

endmodule

bind sph_cfg sph_cfg_check u_cfg_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_cfg_req_i     (apb_cfg_req_i),
    .cfg_apb_rsp_o     (cfg_apb_rsp_o),
    .cfg_all_ctx_o     (cfg_all_ctx_o),
    .lsq_cfg_mem_busy_i(lsq_cfg_mem_busy_i),
    .cfg_core_error_o  (cfg_core_error_o),
    .cfg_irq_o         (cfg_irq_o)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
