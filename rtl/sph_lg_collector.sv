// Lane group operand collector

module sph_lg_collector
  import sph_pkg::*;
  import sph_lg_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flush_valid_i,
    input ctx_t                flush_ctx_i,
    input epoch_t [NumCtx-1:0] epochs_i,

    // Arithmetic steps from the RS bank
    input  lg_op_t step_i,
    output logic   step_ready_o,

    // Register file reads
    input  logic         [NumBanks-1:0] bank_busy_i,
    input  logic                        hold_valid_i,
    input  preg_t                       hold_preg_i,
    input  row_t                        hold_row_i,
    output logic         [NumBanks-1:0] rd_en_o,
    output bank_addr_t   [NumBanks-1:0] rd_addr_o,
    input  lg_row_data_t [NumBanks-1:0] rd_data_i,

    // Steps leaving with their operands
    output lg_op_t                      step_o,
    output lg_row_data_t [NumOpnds-1:0] opnd_o,
    output logic         [  NumCtx-1:0] stale_o
);

  localparam int NumSlots = 4;
  localparam int SlotW = $clog2(NumSlots);
  localparam int CountW = $clog2(NumSlots + 1);
  localparam int NumReqs = NumSlots * NumOpnds;

  typedef logic [SlotW-1:0] slot_t;

  // Slots, kept in arrival order from the head
  lg_op_t [NumSlots-1:0] slot_q;
  lg_op_t [NumSlots-1:0] slot_d;
  logic [NumSlots-1:0] slot_en;
  logic [NumSlots-1:0][NumOpnds-1:0] need_q;
  logic [NumSlots-1:0][NumOpnds-1:0] need_d;
  logic [NumSlots-1:0][NumOpnds-1:0] fresh_q;
  logic [NumSlots-1:0][NumOpnds-1:0] fresh_d;
  lg_row_data_t [NumSlots-1:0][NumOpnds-1:0] opnd_q;
  slot_t head_q;
  slot_t tail_q;
  logic [CountW-1:0] count_q;
  logic [NumSlots-1:0] live;
  preg_t [NumSlots-1:0][NumOpnds-1:0] preg;
  bank_t [NumSlots-1:0][NumOpnds-1:0] bank;
  bank_addr_t [NumSlots-1:0][NumOpnds-1:0] addr;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign live[s] = slot_q[s].valid && is_live(
        slot_q[s].ctx, slot_q[s].epoch, flush_valid_i, flush_ctx_i, epochs_i
    );
    assign preg[s][OpndVs1] = slot_q[s].vs1;
    assign preg[s][OpndVs2] = slot_q[s].vs2;
    assign preg[s][OpndVs3] = slot_q[s].vs3;

    for (genvar k = 0; k < NumOpnds; k++) begin : g_opnd
      assign bank[s][k] = bank_of(preg[s][k], slot_q[s].row);
      assign addr[s][k] = addr_of(preg[s][k]);
    end
  end

  // Flatten the requests oldest first
  logic [NumReqs-1:0] req;
  logic [NumReqs-1:0] grant;
  slot_t [NumReqs-1:0] req_slot;
  logic [NumReqs-1:0][1:0] req_opnd;
  bank_t [NumReqs-1:0] req_bank;
  bank_addr_t [NumReqs-1:0] req_addr;
  logic [NumSlots-1:0][NumOpnds-1:0] served;

  always_comb begin
    for (int a = 0; a < NumSlots; a++) begin
      for (int k = 0; k < NumOpnds; k++) begin
        slot_t s;
        int n;
        s = head_q + slot_t'(a);
        n = a * NumOpnds + k;
        req_slot[n] = s;
        req_opnd[n] = 2'(k);
        req_bank[n] = bank[s][k];
        req_addr[n] = addr[s][k];

        // A load write still held in the intake register must land before its
        // word is read. Requests skip the flush check to keep it off the read
        // ports, and a flushed slot only wastes reads until it retires.
        req[n] = slot_q[s].valid && need_q[s][k] && !(hold_valid_i
            && (hold_preg_i == preg[s][k]) && (hold_row_i == slot_q[s].row));
      end
    end
  end

  // Grant each bank to its oldest request. Later operands of the same slot
  // that name the same register share the read, and any other later request
  // of the bank waits.
  always_comb begin
    for (int n = 0; n < NumReqs; n++) begin
      logic blocked;
      blocked = bank_busy_i[req_bank[n]];
      for (int m = 0; m < n; m++) begin
        if (req[m] && (req_bank[m] == req_bank[n])
            && !((req_slot[m] == req_slot[n]) && (req_addr[m] == req_addr[n]))) begin
          blocked = 1'b1;
        end
      end
      grant[n] = req[n] && !blocked;
    end
  end

  always_comb begin
    served = '0;
    rd_en_o = '0;
    rd_addr_o = '0;
    for (int n = 0; n < NumReqs; n++) begin
      if (grant[n]) begin
        served[req_slot[n]][req_opnd[n]] = 1'b1;
        rd_en_o[req_bank[n]] = 1'b1;
        rd_addr_o[req_bank[n]] = req_addr[n];
      end
    end
  end

  // Claim the write-back cycle of the head's unit. The head waits while
  // another unit holds that cycle, because the VRF takes one arithmetic row
  // per cycle.
  logic [WbLatFma:1] wb_slot_q;
  logic [WbLatFma:1] wb_slot_d;
  logic [WbLatFma:1] head_slot;
  lg_op_t head;
  logic head_live;
  logic head_go;
  logic head_retire;

  assign head = slot_q[head_q];
  assign head_live = live[head_q];

  always_comb begin
    head_slot = '0;
    case (head.fu)
      FuFma: head_slot[WbLatFma] = 1'b1;
      FuMul, FuFmisc: head_slot[WbLatMid] = 1'b1;
      default: head_slot[WbLatAlu] = 1'b1;
    endcase
  end

  assign head_go = head_live && ((need_q[head_q] & ~served[head_q]) == '0)
      && ((head_slot & wb_slot_q) == '0);
  assign head_retire = head_go || (head.valid && !head_live);
  assign wb_slot_d = {1'b0, wb_slot_q[WbLatFma:2]} |
      ({1'b0, head_slot[WbLatFma:2]} & {WbLatFma{head_go}});

  // Take a new step into the tail slot
  logic accept;
  logic alloc;

  assign step_ready_o = (count_q != CountW'(NumSlots));
  assign accept = step_i.valid && step_ready_o;
  assign alloc = accept && is_live(step_i.ctx, step_i.epoch, flush_valid_i, flush_ctx_i, epochs_i);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_d[s]  = slot_q[s];
      need_d[s]  = need_q[s] & ~served[s];
      fresh_d[s] = served[s];
      slot_en[s] = 1'b0;
      if (head_retire && (head_q == slot_t'(s))) begin
        slot_d[s].valid = 1'b0;
        slot_en[s] = 1'b1;
      end
      if (alloc && (tail_q == slot_t'(s))) begin
        slot_d[s] = step_i;
        need_d[s][OpndVs1] = step_i.rd_vs1;
        need_d[s][OpndVs2] = step_i.rd_vs2;
        need_d[s][OpndVs3] = step_i.rd_vs3;
        fresh_d[s] = '0;
        slot_en[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_slot_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      need_q <= '0;
      fresh_q <= '0;
    end else begin
      wb_slot_q <= wb_slot_d;
      need_q <= need_d;
      fresh_q <= fresh_d;
      if (head_retire) head_q <= head_q + slot_t'(1);
      if (alloc) tail_q <= tail_q + slot_t'(1);
      if (alloc != head_retire) count_q <= alloc ? count_q + CountW'(1) : count_q - CountW'(1);
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_q
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) slot_q[s] <= '0;
      else if (slot_en[s]) slot_q[s] <= slot_d[s];
    end

    // Capture operands that return while the slot waits
    for (genvar k = 0; k < NumOpnds; k++) begin : g_capture
      always_ff @(posedge clk_i) begin
        if (fresh_q[s][k]) opnd_q[s][k] <= rd_data_i[bank[s][k]];
      end
    end
  end

  // Read data stage
  lg_op_t d_q;
  lg_op_t d_d;
  logic [NumOpnds-1:0] d_fresh_q;
  lg_row_data_t [NumOpnds-1:0] d_opnd_q;
  bank_t [NumOpnds-1:0] d_bank;

  always_comb begin
    d_d = head;
    d_d.valid = head_go;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q <= '0;
      d_fresh_q <= '0;
    end else begin
      d_q <= d_d;
      if (head_go) d_fresh_q <= served[head_q];
    end
  end

  for (genvar k = 0; k < NumOpnds; k++) begin : g_d_opnd
    always_ff @(posedge clk_i) begin
      if (head_go) begin
        d_opnd_q[k] <= fresh_q[head_q][k] ? rd_data_i[bank[head_q][k]] : opnd_q[head_q][k];
      end
    end
  end

  assign d_bank[OpndVs1] = bank_of(d_q.vs1, d_q.row);
  assign d_bank[OpndVs2] = bank_of(d_q.vs2, d_q.row);
  assign d_bank[OpndVs3] = bank_of(d_q.vs3, d_q.row);

  for (genvar k = 0; k < NumOpnds; k++) begin : g_d_sel
    assign opnd_o[k] = d_fresh_q[k] ? rd_data_i[d_bank[k]] : d_opnd_q[k];
  end

  always_comb begin
    step_o = d_q;
    step_o.valid = d_q.valid && is_live(d_q.ctx, d_q.epoch, flush_valid_i, flush_ctx_i, epochs_i);
  end

  // Steps of an older epoch still held
  always_comb begin
    stale_o = stale_of(d_q.valid, d_q.ctx, d_q.epoch, epochs_i);
    for (int s = 0; s < NumSlots; s++) begin
      stale_o = stale_o | stale_of(slot_q[s].valid, slot_q[s].ctx, slot_q[s].epoch, epochs_i);
    end
  end

endmodule
