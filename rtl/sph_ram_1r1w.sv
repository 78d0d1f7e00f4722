// One-read one-write RAM wrapper

module sph_ram_1r1w #(
    parameter int Depth = 96,
    parameter int Width = 64,
    parameter bit CompareLate = 1'b0,
    localparam int AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

  localparam int FlopMaxBits = 4096;
  localparam int MacroDepth = 128;
  localparam int MacroWidth = 64;
  localparam int MacroAddrW = 7;
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;
  localparam int MacroRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int MacroCols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int PadWidth = MacroCols * MacroWidth;
  localparam int RowSelW = (MacroRows > 1) ? $clog2(MacroRows) : 1;

  // Fold an index past the last entry onto the entry that shares its upper bits
  // The read mux then drops the select bits that only such indices use, so that a read past
  // the end is defined and costs no logic.
  function automatic int fold_index(int index, int entries);
    int folded;
    folded = index;
    for (int step = 0; step < 32; step++) begin
      if (folded >= entries) folded &= ~(1 << ($clog2((folded ^ (entries - 1)) + 1) - 1));
    end
    return folded;
  endfunction

  // Same-address bypass
  logic bypass;
  logic [Width-1:0] bypass_data_q;
  logic [Width-1:0] array_data;

  // Capture the write data every cycle. Read data is therefore valid in the
  // cycle after the read and not later.
  always_ff @(posedge clk_i) begin
    bypass_data_q <= wr_data_i;
  end

  // Compare the addresses before or after the clock edge
  // CompareLate registers both ports and compares them in the read cycle, so
  // that enables and addresses that arrive late reach their own flops only,
  // at the cost of the compare on the read data path.
  if (CompareLate) begin : g_compare_late
    logic rd_en_q;
    logic wr_en_q;
    logic [AddrW-1:0] rd_addr_q;
    logic [AddrW-1:0] wr_addr_q;

    always_ff @(posedge clk_i) begin
      rd_en_q   <= rd_en_i;
      wr_en_q   <= wr_en_i;
      rd_addr_q <= rd_addr_i;
      wr_addr_q <= wr_addr_i;
    end

    assign bypass = rd_en_q && wr_en_q && (rd_addr_q == wr_addr_q);
  end else begin : g_compare_early
    logic bypass_q;

    always_ff @(posedge clk_i) begin
      bypass_q <= rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i);
    end

    assign bypass = bypass_q;
  end

  // Write-first: a read of the word written in the same cycle returns the new data
  assign rd_data_o = bypass ? bypass_data_q : array_data;

  if (UseMacro) begin : g_macro
    logic [MacroRows-1:0][PadWidth-1:0] macro_data;
    logic [2**RowSelW-1:0][PadWidth-1:0] row_data;
    logic [PadWidth-1:0] wr_data_pad;
    logic [RowSelW-1:0] rd_row;
    logic [RowSelW-1:0] wr_row;
    logic [RowSelW-1:0] rd_row_q;

    assign wr_data_pad = PadWidth'(wr_data_i);

    if (MacroRows > 1) begin : g_rows
      assign rd_row = RowSelW'(rd_addr_i >> MacroAddrW);
      assign wr_row = RowSelW'(wr_addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_row_q <= rd_row;
    end

    for (genvar r = 0; r < 2 ** RowSelW; r++) begin : g_row_fold
      assign row_data[r] = macro_data[fold_index(r, MacroRows)];
    end

    for (genvar r = 0; r < MacroRows; r++) begin : g_row
      for (genvar c = 0; c < MacroCols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i && (rd_row == RowSelW'(r))),
            .raddr_in (MacroAddrW'(rd_addr_i)),
            .rdata_out(macro_data[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (wr_en_i && (wr_row == RowSelW'(r))),
            .waddr_in (MacroAddrW'(wr_addr_i)),
            .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    assign array_data = row_data[rd_row_q][Width-1:0];
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] mem_read[2**AddrW];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
    end

    for (genvar a = 0; a < 2 ** AddrW; a++) begin : g_fold
      assign mem_read[a] = mem_q[fold_index(a, Depth)];
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) rd_data_q <= mem_read[rd_addr_i];
    end

    assign array_data = rd_data_q;
  end

endmodule
