// =============================================================================
// fakeregfile_128x64.sv
// Simulation model of the 1R1W register file macro
// =============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,

    input logic        wclk,
    input logic        wen_in,
    input logic [ 6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  localparam int unsigned ROWS = 128;
  localparam int unsigned BITS = 64;

  logic [BITS-1:0] mem[ROWS];

  // Read and write sample at the same edge, so a read of the row being
  // written returns the old data.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
