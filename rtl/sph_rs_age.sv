// Reservation station age matrix

module sph_rs_age
  import sph_pkg::*;
#(
    parameter int NumReq = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic [RsEntries-1:0] alloc_i,
    input ctx_t                 alloc_ctx_i,
    input logic [RsEntries-1:0] valid_i,
    input ctx_t [RsEntries-1:0] ctx_i,

    // Oldest request of each context
    input  logic [NumReq-1:0][RsEntries-1:0] req_i,
    output logic [NumReq-1:0][RsEntries-1:0] oldest_o
);

  // Bit j of row i is set when entry j is older than entry i in the same context
  logic [RsEntries-1:0][RsEntries-1:0] older_q;
  logic [RsEntries-1:0][RsEntries-1:0] older_d;
  logic older_en;

  // Record the new entry behind its context
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < RsEntries; i++) begin
      for (int j = 0; j < RsEntries; j++) begin
        if (alloc_i[j]) begin
          older_d[i][j] = 1'b0;
        end
        if (alloc_i[i]) begin
          older_d[i][j] = valid_i[j] && (ctx_i[j] == alloc_ctx_i);
        end
      end
    end
  end

  assign older_en = |alloc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      if (older_en) older_q <= older_d;
    end
  end

  // Keep requests with no older request of their context
  always_comb begin
    for (int k = 0; k < NumReq; k++) begin
      for (int i = 0; i < RsEntries; i++) begin
        oldest_o[k][i] = req_i[k][i] && !(|(older_q[i] & req_i[k]));
      end
    end
  end

endmodule
