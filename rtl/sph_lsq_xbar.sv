// Return crossbar between read ports and lane groups

module sph_lsq_xbar
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  vrf_wr_t [NumPorts-1:0][NumLg-1:0] port_wr_i,
    output logic    [NumPorts-1:0][NumLg-1:0] port_ready_o,

    output vrf_wr_t [NumLg-1:0] lg_wr_o,
    input  logic    [NumLg-1:0] lg_ready_i
);

  logic [NumLg-1:0][PortW-1:0] sel_q;
  logic [NumLg-1:0][PortW-1:0] sel;
  logic [NumLg-1:0] hold_q;

  // Pick a port per lane group and hold it until the write is taken
  always_comb begin
    port_ready_o = '0;
    for (int g = 0; g < NumLg; g++) begin
      sel[g] = sel_q[g];
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (!hold_q[g] && port_wr_i[p][g].valid && PortW'(p) <= sel_q[g]) sel[g] = PortW'(p);
      end
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (!hold_q[g] && port_wr_i[p][g].valid && PortW'(p) > sel_q[g]) sel[g] = PortW'(p);
      end
      lg_wr_o[g] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (sel[g] == PortW'(p)) lg_wr_o[g] = port_wr_i[p][g];
      end
      for (int p = 0; p < NumPorts; p++) begin
        port_ready_o[p][g] = lg_ready_i[g] && (sel[g] == PortW'(p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q  <= '0;
      hold_q <= '0;
    end else begin
      for (int g = 0; g < NumLg; g++) begin
        sel_q[g]  <= sel[g];
        hold_q[g] <= lg_wr_o[g].valid && !lg_ready_i[g];
      end
    end
  end

endmodule
