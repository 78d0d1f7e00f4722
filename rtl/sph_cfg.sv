// Configuration and monitoring

module sph_cfg
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_cfg_req_i,
    output apb_rsp_t cfg_apb_rsp_o,

    output ctx_cfg_t [NumCtx-1:0] cfg_all_ctx_o,

    // Monitoring
    input logic       [  NumCtx-1:0][ElemOpsW-1:0] ctu_cfg_elem_ops_i,
    input logic       [  NumCtx-1:0]               issue_cfg_stall_i,
    input logic       [  NumCtx-1:0]               lsq_cfg_mem_stall_i,
    input store_err_t [NumPorts-1:0]               lsq_all_store_err_i,
    input logic       [  NumCtx-1:0]               lsq_cfg_mem_busy_i,

    output logic [NumCtx-1:0] cfg_core_error_o,
    output logic              cfg_irq_o
);

  // Global register indices, offset divided by 4
  localparam logic [5:0] RegId = 6'h00;
  localparam logic [5:0] RegBuild = 6'h01;
  localparam logic [5:0] RegIrqStatus = 6'h02;

  localparam logic [31:0] IdValue = 32'h5350_4856;
  localparam logic [31:0] BuildValue = {
    16'(Vlen), 4'(NumPorts), 4'(LanesPerLg), 4'(NumLg), 4'(NumCtx)
  };

  // Context blocks start at 0x100 and are 0x80 apart
  localparam int BlockW = 5;
  localparam logic [BlockW-1:0] FirstBlock = 5'd2;

  // Minimum sums are checked against these resources
  localparam int RsSumW = 8;
  localparam int RdTrkSumW = 11;
  localparam int WrTrkSumW = 10;
  localparam int SdbSumW = 8;
  localparam int RdTrkFloor = 8;
  localparam int SdbFloor = 3;

  logic active_q;
  logic wait_q;
  logic first;
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic refused_q;
  logic access;
  logic write_access;
  logic read_access;
  logic [BlockW-1:0] block;
  logic [BlockW-1:0] block_offset;
  logic global_sel;
  logic [NumCtx-1:0] ctx_sel;
  logic [4:0] ctx_index;
  logic [5:0] global_index;

  logic [NumCtx-1:0] bus_ctx_wr_en;
  logic [NumCtx-1:0] bus_ctx_rd_en;
  logic [NumCtx-1:0][31:0] ctx_bus_rdata;
  logic [NumCtx-1:0] ctx_bus_mapped;
  ctx_cfg_t [NumCtx-1:0] ctx_bus_proposed;
  ctx_cfg_t [NumCtx-1:0] candidate;
  logic [NumCtx-1:0] ctx_irq;

  logic [31:0] global_rdata;
  logic global_mapped;
  logic [31:0] rdata;
  logic mapped;
  logic refused;
  logic [NumCtx-1:0] ctx_refused;
  logic stored_over;
  logic [NumCtx-1:0][RsSumW-1:0] rs_others;
  logic [NumCtx-1:0][RdTrkSumW-1:0] rdtrk_others;
  logic [NumCtx-1:0][WrTrkSumW-1:0] wrtrk_others;
  logic [NumCtx-1:0][SdbSumW-1:0] sdb_others;
  logic [NumCtx-1:0] rs_over;
  logic [NumCtx-1:0] rdtrk_over;
  logic [NumCtx-1:0] wrtrk_over;
  logic [NumCtx-1:0] sdb_over;
  logic [NumCtx-1:0][RsSumW-1:0] rs_room;
  logic [NumCtx-1:0][RdTrkSumW-1:0] rdtrk_room;
  logic [NumCtx-1:0][WrTrkSumW-1:0] wrtrk_room;
  logic [NumCtx-1:0][SdbSumW-1:0] sdb_room;

  // Hold ready low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= 1'b1;
    end
  end

  // Decode the access, check a write in the first cycle and perform it in the second
  assign access = active_q && apb_cfg_req_i.psel && apb_cfg_req_i.penable;
  assign first = access && !wait_q;
  assign write_access = wait_q && apb_cfg_req_i.pwrite;
  assign read_access = first && !apb_cfg_req_i.pwrite;
  assign block = apb_cfg_req_i.paddr[11:7];
  assign block_offset = block - FirstBlock;
  assign global_sel = (apb_cfg_req_i.paddr[11:8] == 4'h0);
  assign ctx_index = apb_cfg_req_i.paddr[6:2];
  assign global_index = apb_cfg_req_i.paddr[7:2];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_sel[c] = (block >= FirstBlock) && (block_offset == BlockW'(c));
    end
  end

  // Read global registers
  always_comb begin
    global_rdata  = '0;
    global_mapped = 1'b1;
    unique case (global_index)
      RegId: global_rdata = IdValue;
      RegBuild: global_rdata = BuildValue;
      RegIrqStatus: global_rdata = 32'(ctx_irq);
      default: global_mapped = 1'b0;
    endcase
  end

  // Select read data
  always_comb begin
    rdata  = '0;
    mapped = global_sel && global_mapped;
    if (mapped) begin
      rdata = global_rdata;
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_sel[c] && ctx_bus_mapped[c]) begin
        mapped = 1'b1;
        rdata  = ctx_bus_rdata[c];
      end
    end
  end

  // Check minimums of the configuration after the write
  // Only the written context can break a floor, because every accepted write keeps them. The
  // headroom left by the other contexts comes from the stored settings alone, so the request
  // meets only one compare per resource on its way to the error flag.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rs_others[c] = '0;
      rdtrk_others[c] = '0;
      wrtrk_others[c] = '0;
      sdb_others[c] = '0;
      for (int d = 0; d < NumCtx; d++) begin
        if ((d != c) && cfg_all_ctx_o[d].enable) begin
          rs_others[c] = rs_others[c] + RsSumW'(cfg_all_ctx_o[d].rs_min);
          rdtrk_others[c] = rdtrk_others[c] + RdTrkSumW'(cfg_all_ctx_o[d].rdtrk_min);
          wrtrk_others[c] = wrtrk_others[c] + WrTrkSumW'(cfg_all_ctx_o[d].wrtrk_min);
          sdb_others[c] = sdb_others[c] + SdbSumW'(cfg_all_ctx_o[d].sdb_min);
        end
      end
    end
  end

  // Work out the room left to each context
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rs_over[c] = rs_others[c] > RsSumW'(RsEntries);
      rdtrk_over[c] = rdtrk_others[c] > RdTrkSumW'(NumRdTrk);
      wrtrk_over[c] = wrtrk_others[c] > WrTrkSumW'(NumWrTrk);
      sdb_over[c] = sdb_others[c] > SdbSumW'(NumSdbSlots);
      rs_room[c] = RsSumW'(RsEntries) - rs_others[c];
      rdtrk_room[c] = RdTrkSumW'(NumRdTrk) - rdtrk_others[c];
      wrtrk_room[c] = WrTrkSumW'(NumWrTrk) - wrtrk_others[c];
      sdb_room[c] = SdbSumW'(NumSdbSlots) - sdb_others[c];
    end
  end

  // Check the stored settings for an access to no context block
  assign stored_over = rs_over[0] || rdtrk_over[0] || wrtrk_over[0] || sdb_over[0] ||
      (cfg_all_ctx_o[0].enable && (
      (RsSumW'(cfg_all_ctx_o[0].rs_min) > rs_room[0]) ||
      (RdTrkSumW'(cfg_all_ctx_o[0].rdtrk_min) > rdtrk_room[0]) ||
      (WrTrkSumW'(cfg_all_ctx_o[0].wrtrk_min) > wrtrk_room[0]) ||
      (SdbSumW'(cfg_all_ctx_o[0].sdb_min) > sdb_room[0])));

  // Check the proposed settings of each context against its room
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      candidate[c]   = ctx_bus_proposed[c];
      ctx_refused[c] = rs_over[c] || rdtrk_over[c] || wrtrk_over[c] || sdb_over[c];
      if (candidate[c].enable) begin
        if ((RsSumW'(candidate[c].rs_min) > rs_room[c]) ||
            (RdTrkSumW'(candidate[c].rdtrk_min) > rdtrk_room[c]) ||
            (WrTrkSumW'(candidate[c].wrtrk_min) > wrtrk_room[c]) ||
            (SdbSumW'(candidate[c].sdb_min) > sdb_room[c]) ||
            (candidate[c].rdtrk_min < 8'(RdTrkFloor)) || (candidate[c].sdb_min < 5'(SdbFloor)))
        begin
          ctx_refused[c] = 1'b1;
        end
      end
    end
  end

  // Pick the written context, or the stored settings for any other address
  always_comb begin
    refused = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_sel[c] && ctx_refused[c]) refused = 1'b1;
    end
    if (ctx_sel == '0) refused = stored_over;
  end

  // Steer the access to one context block
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      bus_ctx_wr_en[c] = write_access && ctx_sel[c] && !refused_q;
      bus_ctx_rd_en[c] = read_access && ctx_sel[c];
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    sph_cfg_ctx u_ctx (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ctx_i              (ctx_t'(c)),
        .bus_ctx_wr_en_i    (bus_ctx_wr_en[c]),
        .bus_ctx_rd_en_i    (bus_ctx_rd_en[c]),
        .bus_ctx_index_i    (ctx_index),
        .bus_ctx_wdata_i    (apb_cfg_req_i.pwdata),
        .bus_ctx_wstrb_i    (apb_cfg_req_i.pstrb),
        .ctx_bus_rdata_o    (ctx_bus_rdata[c]),
        .ctx_bus_mapped_o   (ctx_bus_mapped[c]),
        .ctx_bus_proposed_o (ctx_bus_proposed[c]),
        .ctx_all_cfg_o      (cfg_all_ctx_o[c]),
        .ctu_ctx_elem_ops_i (ctu_cfg_elem_ops_i[c]),
        .issue_ctx_stall_i  (issue_cfg_stall_i[c]),
        .lsq_ctx_mem_stall_i(lsq_cfg_mem_stall_i[c]),
        .lsq_ctx_store_err_i(lsq_all_store_err_i),
        .lsq_ctx_mem_busy_i (lsq_cfg_mem_busy_i[c]),
        .ctx_core_error_o   (cfg_core_error_o[c]),
        .ctx_irq_o          (ctx_irq[c])
    );
  end

  // Answer after one wait state
  // Read data and the error are registered in the first access cycle, so no path runs from
  // the request to the response. The request is held through the wait state, so the second
  // cycle writes it with the check already registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      refused_q <= 1'b0;
    end else if (first) begin
      prdata_q  <= (read_access && mapped) ? rdata : '0;
      pslverr_q <= !mapped || (apb_cfg_req_i.pwrite && refused);
      refused_q <= refused;
    end
  end

  assign cfg_apb_rsp_o = '{
          pready: wait_q,
          prdata: wait_q ? prdata_q : '0,
          pslverr: wait_q && pslverr_q
      };

  assign cfg_irq_o = |ctx_irq;

  // Ignore protection and the byte offset within a word
  logic unused_bus;
  assign unused_bus = ^{apb_cfg_req_i.pprot, apb_cfg_req_i.paddr[1:0]};

endmodule
