// Registers and counters of one context

module sph_cfg_ctx
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ctx_t ctx_i,

    // Register access
    input  logic            bus_ctx_wr_en_i,
    input  logic            bus_ctx_rd_en_i,
    input  logic     [ 4:0] bus_ctx_index_i,
    input  logic     [31:0] bus_ctx_wdata_i,
    input  logic     [ 3:0] bus_ctx_wstrb_i,
    output logic     [31:0] ctx_bus_rdata_o,
    output logic            ctx_bus_mapped_o,
    output ctx_cfg_t        ctx_bus_proposed_o,

    output ctx_cfg_t ctx_all_cfg_o,

    // Monitoring
    input logic       [ElemOpsW-1:0] ctu_ctx_elem_ops_i,
    input logic                      issue_ctx_stall_i,
    input logic                      lsq_ctx_mem_stall_i,
    input store_err_t [NumPorts-1:0] lsq_ctx_store_err_i,
    input logic                      lsq_ctx_mem_busy_i,

    output logic ctx_core_error_o,
    output logic ctx_irq_o
);

  // Register indices, offset divided by 4
  localparam logic [4:0] RegCtrl = 5'h00;
  localparam logic [4:0] RegArb = 5'h01;
  localparam logic [4:0] RegWinBaseLo = 5'h02;
  localparam logic [4:0] RegWinBaseHi = 5'h03;
  localparam logic [4:0] RegWinBoundLo = 5'h04;
  localparam logic [4:0] RegWinBoundHi = 5'h05;
  localparam logic [4:0] RegPreg = 5'h06;
  localparam logic [4:0] RegRs = 5'h07;
  localparam logic [4:0] RegRdTrk = 5'h08;
  localparam logic [4:0] RegWrTrk = 5'h09;
  localparam logic [4:0] RegSdb = 5'h0A;
  localparam logic [4:0] RegElemOpsLo = 5'h0C;
  localparam logic [4:0] RegElemOpsHi = 5'h0D;
  localparam logic [4:0] RegDstall = 5'h0E;
  localparam logic [4:0] RegMstall = 5'h0F;
  localparam logic [4:0] RegErrStatus = 5'h10;
  localparam logic [4:0] RegErrAddrLo = 5'h11;
  localparam logic [4:0] RegErrAddrHi = 5'h12;
  localparam logic [4:0] RegStatus = 5'h13;

  localparam int HalfW = 32;
  localparam int StallCountW = 32;
  localparam int AddrHiW = AddrW - 32;

  // Reset values of both builds
  localparam ctx_cfg_t CfgReset = '{
      enable: 1'b0,
      win_base: '0,
      win_bound: '0,
      weight: weight_t'(1),
      burst_credit: CreditW'(32),
      preg_shared_cap: Small ? 6'd32 : 6'd16,
      rs_min: 5'd2,
      rs_cap: Small ? 5'd12 : 5'd8,
      rdtrk_min: 8'd8,
      rdtrk_cap: Small ? 8'd48 : 8'd96,
      wrtrk_min: 7'd4,
      wrtrk_cap: Small ? 7'd24 : 7'd48,
      sdb_min: 5'd3,
      sdb_cap: Small ? 5'd5 : 5'd29,
      irq_en: 1'b0
  };

  ctx_cfg_t cfg_q;
  ctx_cfg_t cfg_d;
  logic cfg_en;
  logic cfg_reg;
  logic [31:0] cfg_rdata;
  logic [31:0] strb_mask;
  logic [31:0] merged;
  addr_t win_base_shadow_q;
  addr_t win_bound_shadow_q;
  addr_t win_base_shadow_d;
  addr_t win_bound_shadow_d;
  logic win_shadow_en;

  logic [ElemOpsW-1:0] elem_ops_s1;
  logic stall_s1;
  logic mem_stall_s1;
  logic monitor_en;
  logic [HalfW-1:0] elem_low_q;
  logic [HalfW:0] elem_low_sum;
  logic elem_low_en;
  logic elem_carry_q;
  logic [HalfW-1:0] elem_top_q;
  logic elem_sat_q;
  logic [31:0] elem_high_q;
  logic elem_high_en;
  logic [StallCountW-1:0] dstall_q;
  logic dstall_en;
  logic [StallCountW-1:0] mstall_q;
  logic mstall_en;

  logic err_hit;
  addr_t err_addr_new;
  logic err_clear;
  logic err_status_q;
  logic err_status_en;
  addr_t err_addr_q;
  logic err_addr_en;
  logic mem_busy_q;
  logic mem_busy_en;

  // Read configuration registers
  always_comb begin
    cfg_rdata = '0;
    cfg_reg   = 1'b1;
    unique case (bus_ctx_index_i)
      RegCtrl: cfg_rdata = {30'b0, cfg_q.irq_en, cfg_q.enable};
      RegArb: cfg_rdata = {16'b0, cfg_q.burst_credit, 4'b0, cfg_q.weight};
      RegWinBaseLo: cfg_rdata = win_base_shadow_q[31:0];
      RegWinBaseHi: cfg_rdata = {16'b0, win_base_shadow_q[AddrW-1:32]};
      RegWinBoundLo: cfg_rdata = win_bound_shadow_q[31:0];
      RegWinBoundHi: cfg_rdata = {16'b0, win_bound_shadow_q[AddrW-1:32]};
      RegPreg: cfg_rdata = {26'b0, cfg_q.preg_shared_cap};
      RegRs: cfg_rdata = {19'b0, cfg_q.rs_cap, 3'b0, cfg_q.rs_min};
      RegRdTrk: cfg_rdata = {16'b0, cfg_q.rdtrk_cap, cfg_q.rdtrk_min};
      RegWrTrk: cfg_rdata = {17'b0, cfg_q.wrtrk_cap, 1'b0, cfg_q.wrtrk_min};
      RegSdb: cfg_rdata = {19'b0, cfg_q.sdb_cap, 3'b0, cfg_q.sdb_min};
      default: cfg_reg = 1'b0;
    endcase
  end

  // Merge the write under its byte strobes
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strb_mask[8*b+:8] = {8{bus_ctx_wstrb_i[b]}};
    end
  end

  assign merged = (cfg_rdata & ~strb_mask) | (bus_ctx_wdata_i & strb_mask);

  // Stage the window words
  always_comb begin
    win_base_shadow_d  = win_base_shadow_q;
    win_bound_shadow_d = win_bound_shadow_q;
    unique case (bus_ctx_index_i)
      RegWinBaseLo: win_base_shadow_d[31:0] = merged;
      RegWinBaseHi: win_base_shadow_d[AddrW-1:32] = merged[AddrHiW-1:0];
      RegWinBoundLo: win_bound_shadow_d[31:0] = merged;
      RegWinBoundHi: win_bound_shadow_d[AddrW-1:32] = merged[AddrHiW-1:0];
      default: ;
    endcase
  end

  assign win_shadow_en = bus_ctx_wr_en_i &&
      (bus_ctx_index_i inside {RegWinBaseLo, RegWinBaseHi, RegWinBoundLo, RegWinBoundHi});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_base_shadow_q  <= '0;
      win_bound_shadow_q <= '0;
    end else if (win_shadow_en) begin
      win_base_shadow_q  <= win_base_shadow_d;
      win_bound_shadow_q <= win_bound_shadow_d;
    end
  end

  // Form the configuration after the write
  // A written weight of 0 is stored as 1, so every reader sees a usable weight. The window
  // moves as a whole on the WIN_BOUND_HI write, so no check ever sees half of a new window.
  always_comb begin
    cfg_d = cfg_q;
    unique case (bus_ctx_index_i)
      RegCtrl: begin
        cfg_d.enable = merged[0];
        cfg_d.irq_en = merged[1];
      end
      RegArb: begin
        cfg_d.weight = (merged[3:0] == '0) ? weight_t'(1) : merged[3:0];
        cfg_d.burst_credit = merged[15:8];
      end
      RegWinBoundHi: begin
        cfg_d.win_base  = win_base_shadow_q;
        cfg_d.win_bound = win_bound_shadow_d;
      end
      RegPreg: cfg_d.preg_shared_cap = merged[5:0];
      RegRs: begin
        cfg_d.rs_min = merged[4:0];
        cfg_d.rs_cap = merged[12:8];
      end
      RegRdTrk: begin
        cfg_d.rdtrk_min = merged[7:0];
        cfg_d.rdtrk_cap = merged[15:8];
      end
      RegWrTrk: begin
        cfg_d.wrtrk_min = merged[6:0];
        cfg_d.wrtrk_cap = merged[14:8];
      end
      RegSdb: begin
        cfg_d.sdb_min = merged[4:0];
        cfg_d.sdb_cap = merged[12:8];
      end
      default: ;
    endcase
  end

  assign cfg_en = bus_ctx_wr_en_i && cfg_reg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else if (cfg_en) begin
      cfg_q <= cfg_d;
    end
  end

  // Register monitoring inputs
  assign monitor_en = (ctu_ctx_elem_ops_i != '0) || (elem_ops_s1 != '0) || issue_ctx_stall_i ||
      stall_s1 || lsq_ctx_mem_stall_i || mem_stall_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_ops_s1  <= '0;
      stall_s1     <= 1'b0;
      mem_stall_s1 <= 1'b0;
    end else if (monitor_en) begin
      elem_ops_s1  <= ctu_ctx_elem_ops_i;
      stall_s1     <= issue_ctx_stall_i;
      mem_stall_s1 <= lsq_ctx_mem_stall_i;
    end
  end

  // Count element-operations in two halves, saturating
  // The carry out of the low half reaches the high half one cycle later, so the count is
  // the high half plus the pending carry, then the low half.
  assign elem_low_sum = {1'b0, elem_low_q} + (HalfW + 1)'(elem_ops_s1);
  assign elem_low_en  = (elem_ops_s1 != '0) && !elem_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_low_q <= '0;
    end else if (elem_low_en) begin
      elem_low_q <= elem_low_sum[HalfW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_carry_q <= 1'b0;
    end else if (elem_low_en || elem_carry_q) begin
      elem_carry_q <= elem_low_en && elem_low_sum[HalfW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_top_q <= '0;
    end else if (elem_carry_q) begin
      elem_top_q <= elem_top_q + HalfW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_sat_q <= 1'b0;
    end else if (elem_carry_q && (elem_top_q == '1)) begin
      elem_sat_q <= 1'b1;
    end
  end

  // Latch the high half when the low half is read
  assign elem_high_en = bus_ctx_rd_en_i && (bus_ctx_index_i == RegElemOpsLo);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_high_q <= '0;
    end else if (elem_high_en) begin
      elem_high_q <= elem_sat_q ? '1 : elem_top_q + HalfW'(elem_carry_q);
    end
  end

  // Count stall cycles, saturating
  assign dstall_en = stall_s1 && (dstall_q != '1);
  assign mstall_en = mem_stall_s1 && (mstall_q != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dstall_q <= '0;
    end else if (dstall_en) begin
      dstall_q <= dstall_q + StallCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstall_q <= '0;
    end else if (mstall_en) begin
      mstall_q <= mstall_q + StallCountW'(1);
    end
  end

  // Record imprecise store errors
  // A new error wins over a clear in the same cycle and records its own address. When several
  // ports fail for this context in one cycle, the lowest port gives the address.
  always_comb begin
    err_hit = 1'b0;
    err_addr_new = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (lsq_ctx_store_err_i[p].valid && (lsq_ctx_store_err_i[p].ctx == ctx_i)) begin
        err_hit = 1'b1;
        err_addr_new = lsq_ctx_store_err_i[p].addr;
      end
    end
  end

  assign err_clear = bus_ctx_wr_en_i && (bus_ctx_index_i == RegErrStatus) &&
      bus_ctx_wstrb_i[0] && bus_ctx_wdata_i[0];
  assign err_status_en = err_hit || err_clear;
  assign err_addr_en = err_hit && (!err_status_q || err_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= 1'b0;
    end else if (err_status_en) begin
      err_status_q <= err_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_addr_q <= '0;
    end else if (err_addr_en) begin
      err_addr_q <= err_addr_new;
    end
  end

  // Register the memory busy status
  assign mem_busy_en = lsq_ctx_mem_busy_i != mem_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_busy_q <= 1'b0;
    end else if (mem_busy_en) begin
      mem_busy_q <= lsq_ctx_mem_busy_i;
    end
  end

  // Read every register
  always_comb begin
    ctx_bus_rdata_o  = cfg_rdata;
    ctx_bus_mapped_o = cfg_reg;
    unique case (bus_ctx_index_i)
      RegElemOpsLo: ctx_bus_rdata_o = elem_sat_q ? '1 : elem_low_q;
      RegElemOpsHi: ctx_bus_rdata_o = elem_high_q;
      RegDstall: ctx_bus_rdata_o = dstall_q;
      RegMstall: ctx_bus_rdata_o = mstall_q;
      RegErrStatus: ctx_bus_rdata_o = {31'b0, err_status_q};
      RegErrAddrLo: ctx_bus_rdata_o = err_addr_q[31:0];
      RegErrAddrHi: ctx_bus_rdata_o = {16'b0, err_addr_q[AddrW-1:32]};
      RegStatus: ctx_bus_rdata_o = {31'b0, mem_busy_q};
      default: ;
    endcase
    unique case (bus_ctx_index_i)
      RegElemOpsLo, RegElemOpsHi, RegDstall, RegMstall, RegErrStatus, RegErrAddrLo, RegErrAddrHi,
          RegStatus:
      ctx_bus_mapped_o = 1'b1;
      default: ;
    endcase
  end

  // Drive outputs
  assign ctx_bus_proposed_o = cfg_d;
  assign ctx_all_cfg_o = cfg_q;
  assign ctx_core_error_o = err_status_q;
  assign ctx_irq_o = err_status_q && cfg_q.irq_en;

endmodule
