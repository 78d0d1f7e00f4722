// Store group pipeline checker

module sph_lsq_drain_grp_check
  import sph_pkg::*;
  import sph_lsq_st_pkg::*;
#(
    parameter int QueuePtrW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 issue_i,
    input logic                 s1_valid_q,
    input logic                 s2_valid_q,
    input logic                 push,
    input logic                 pop,
    input logic [QueuePtrW-1:0] queue_count
);

  localparam int SumW = QueuePtrW + 2;

  logic [SumW-1:0] held;
  assign held = SumW'(queue_count) + SumW'(s1_valid_q) + SumW'(s2_valid_q);

  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> SumW'(queue_count) < SumW'(StQueueDepth))
  else $error("a store group is pushed into a full sorter queue");

  a_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) SumW'(queue_count) <= SumW'(StQueueDepth))
  else $error("the sorter queue holds %0d groups, above %0d", queue_count, StQueueDepth);

  a_read_withheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> held < SumW'(StQueueDepth))
  else $error("a group is read with %0d groups already in stages 1 and 2 and the queue", held);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> queue_count != '0)
  else $error("the sorter takes a group from an empty queue");

endmodule

bind sph_lsq_drain_grp sph_lsq_drain_grp_check #(
    .QueuePtrW(QueuePtrW)
) u_drain_grp_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .issue_i    (issue_i),
    .s1_valid_q (s1_valid_q),
    .s2_valid_q (s2_valid_q),
    .push       (push),
    .pop        (pop),
    .queue_count(queue_count)
);
