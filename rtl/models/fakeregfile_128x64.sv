// Register file macro model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int Words = 128;

  logic [63:0] mem[Words];

  // Write masked bits on the write clock
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read on the read clock, hold the output otherwise
  // A read of the word written on the same edge returns unknown data, as the
  // macro gives no ordering between its two ports.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) rdata_out <= 'x;
      else rdata_out <= mem[raddr_in];
    end
  end

endmodule
