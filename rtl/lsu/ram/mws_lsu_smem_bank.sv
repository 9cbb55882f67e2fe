// =============================================================================
// mws_lsu_smem_bank.sv
// One shared-memory bank of two RAM macros
// =============================================================================

module mws_lsu_smem_bank
  import mws_lsu_pkg::*;
(
    input logic clk,

    input  logic              en,
    input  logic              we,
    input  logic [ ROW_W-1:0] row,
    input  logic [LANE_W-1:0] wdata,
    output logic [LANE_W-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  localparam int unsigned MACROS = SMEM_ROWS / SMEM_MACRO_ROWS;

  if (MACROS != 2 || ROW_W != SMEM_MACRO_ADDR_W + 1 || LANE_W != 32) begin : g_bad_tiling
    $error("mws_lsu_smem_bank is tiled from two 256 x 32 macros");
  end

  logic                    half;
  logic                    half_q;
  logic [MACROS-1:0]       macro_ce;
  logic [MACROS-1:0][31:0] macro_rdata;

  assign half        = row[ROW_W-1];
  assign macro_ce[0] = en && !half;
  assign macro_ce[1] = en && half;

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (macro_ce[macro]),
        .we_in  (we),
        .addr_in(row[SMEM_MACRO_ADDR_W-1:0]),
        .wd_in  (wdata),
        .rd_out (macro_rdata[macro])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  // The select moves only on a read, like the macro outputs, so rdata holds
  // the last word read until the next read of the bank.
  always_ff @(posedge clk) begin
    if (en && !we) half_q <= half;
  end

  assign rdata = macro_rdata[half_q];

endmodule
