// Operand collector checker

module sph_lg_collector_check
  import sph_pkg::*;
  import sph_lg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       step_valid,
    input logic       step_ready,
    input logic [2:0] count,
    input logic       head_live,
    input logic       head_go,
    input logic       d_valid,
    input logic       alloc,
    input logic       head_retire
);

  localparam int NumSlots = 4;
  localparam int MaxWaitCycles = 64;

  // Refuse steps only while every slot is taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count == 3'(NumSlots)) == !step_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= 3'(NumSlots));

  // Never take a step into a full collector or retire from an empty one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc |-> step_valid && (count != 3'(NumSlots)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_retire |-> count != '0);

  // Hand every issued head to the read data stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_go |=> d_valid);

  // Bound the time a live head waits
  logic [$clog2(MaxWaitCycles+1)-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!head_live || head_go) wait_q <= '0;
    else if (wait_q != MaxWaitCycles[$bits(wait_q)-1:0]) wait_q <= wait_q + 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q != MaxWaitCycles[$bits(
      wait_q
  )-1:0]);

endmodule

bind sph_lg_collector sph_lg_collector_check u_lg_collector_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .step_valid (step_i.valid),
    .step_ready (step_ready_o),
    .count      (count_q),
    .head_live  (head_live),
    .head_go    (head_go),
    .d_valid    (d_q.valid),
    .alloc      (alloc),
    .head_retire(head_retire)
);
