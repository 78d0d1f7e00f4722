// Per-context decode checker

module sph_issue_ctx_check
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic accept,
    input logic flush_i,
    input logic iq_room,
    input logic fof_valid_i,
    input logic fof_trap_i,
    input vl_t  fof_vl_i,
    input vl_t  vl_q,
    input logic fof_wait_q,
    input logic fof_end
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Accept nothing behind a fault-only-first load
  a_fof_hold :
  assert property (fof_wait_q |-> !accept)
  else $error("instruction accepted behind a fault-only-first load");

  // Results come only for a load that decode waits on
  a_fof_expected :
  assert property (fof_valid_i && !flush_i |-> fof_wait_q)
  else $error("fault-only-first result without a waiting load");

  // A result never grows vl, and a trap leaves it alone
  a_fof_vl :
  assert property (fof_valid_i && fof_wait_q && !flush_i |-> (fof_vl_i <= vl_q) &&
      (!fof_trap_i || (fof_vl_i == '0)))
  else $error("fault-only-first result of vl %0d against vl %0d", fof_vl_i, vl_q);

  // The closing vset entry always finds room in the queue
  a_fof_room :
  assert property (fof_end |-> iq_room)
  else $error("no queue entry for the closing vset of a fault-only-first load");

  // Fault-only-first results that trim vl and that trap
  c_fof_trim :
  cover property (fof_valid_i && fof_wait_q && !flush_i && !fof_trap_i && (fof_vl_i < vl_q));

  c_fof_trap :
  cover property (fof_valid_i && fof_wait_q && !flush_i && fof_trap_i);

endmodule

bind sph_issue_ctx sph_issue_ctx_check u_issue_ctx_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .accept     (accept),
    .flush_i    (flush_i),
    .iq_room    (iq_room),
    .fof_valid_i(fof_valid_i),
    .fof_trap_i (fof_trap_i),
    .fof_vl_i   (fof_vl_i),
    .vl_q       (vl_q),
    .fof_wait_q (fof_wait_q),
    .fof_end    (fof_end)
);
