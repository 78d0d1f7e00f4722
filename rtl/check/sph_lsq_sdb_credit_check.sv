// Store data credit checker

// The checker watches whole structs and reads the reset to disable its properties, so these
// two warnings say nothing about the design.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module sph_lsq_sdb_credit_check
  import sph_pkg::*;
  import sph_lsq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input flush_t                        flush_i,
    input logic                          disp_valid_i,
    input uop_t                          disp_uop_i,
    input logic   [     NumCtx-1:0][2:0] credit_o,
    input logic                          take,
    input logic   [      SdbCntW:0]      in_flight_slots,
    input logic   [NumSdbSlots-1:0]      valid_q,
    input ctx_t   [NumSdbSlots-1:0]      ctx_q
);

  localparam int CountW = $clog2(NumSdbSlots + 1);

  logic [CountW-1:0] free_slots;
  logic in_flight;
  logic flushed;

  always_comb begin
    free_slots = '0;
    for (int s = 0; s < NumSdbSlots; s++) free_slots = free_slots + CountW'(!valid_q[s]);
  end

  assign in_flight = disp_valid_i && (disp_uop_i.op == OpStore);
  assign flushed   = flush_i.valid && (flush_i.ctx == disp_uop_i.ctx);

  // A store always finds a slot
  a_take_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> (free_slots >= CountW'(in_flight_slots)))
  else $error("store dispatched with no free store data slot");

  // A store of a context flushed in the same cycle takes nothing
  a_flushed_store_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_flight && flushed) |-> !take)
  else $error("store of a flushed context took a slot");

  // Credit never promises more than the free slots left after the staged store
  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    a_credit_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        CountW'(credit_o[c]) + CountW'(in_flight_slots) <= free_slots)
    else $error("context %0d: store data credit %0d exceeds the free slots", c, credit_o[c]);
  end

  c_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_slots == '0);

endmodule

bind sph_lsq_sdb sph_lsq_sdb_credit_check u_sdb_credit_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .disp_valid_i   (disp_valid_i),
    .disp_uop_i     (disp_uop_i),
    .credit_o       (credit_o),
    .take           (take),
    .in_flight_slots(in_flight_slots),
    .valid_q        (valid_q),
    .ctx_q          (ctx_q)
);

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
