// =============================================================================
// mws_rf_bank.sv
// One register file bank tiled from macros
// =============================================================================

module mws_rf_bank
  import mws_pkg::*;
#(
    parameter int unsigned ROW_W = 9
) (
    input logic clk,

    input  logic             rd_en,
    input  logic [ROW_W-1:0] rd_row,
    output logic [VEC_W-1:0] rd_data,

    input logic                 wr_en,
    input logic [    ROW_W-1:0] wr_row,
    input logic [NUM_LANES-1:0] wr_mask,
    input logic [    VEC_W-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = $clog2(MACRO_ROWS);
  localparam int unsigned GROUP_W = ROW_W - ADDR_W;
  localparam int unsigned DEPTH = 1 << GROUP_W;
  localparam int unsigned WIDTH = VEC_W / MACRO_BITS;

  if (ROW_W <= ADDR_W || WIDTH * MACRO_BITS != VEC_W) begin : g_bad_tiling
    $error("bank must span more than one macro row group and whole macro columns");
  end

  // ---------------------------------------------------------------------------
  // Lane mask to bit mask
  // ---------------------------------------------------------------------------
  logic [VEC_W-1:0] bit_mask;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      bit_mask[lane*LANE_W+:LANE_W] = {LANE_W{wr_mask[lane]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Row group enables
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] group_rd_en;
  logic [DEPTH-1:0] group_wr_en;

  always_comb begin
    for (int unsigned group = 0; group < DEPTH; group++) begin
      group_rd_en[group] = rd_en && rd_row[ROW_W-1:ADDR_W] == GROUP_W'(group);
      group_wr_en[group] = wr_en && wr_row[ROW_W-1:ADDR_W] == GROUP_W'(group);
    end
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0][VEC_W-1:0] group_data;

  for (genvar group = 0; group < DEPTH; group++) begin : g_group
    for (genvar column = 0; column < WIDTH; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (group_rd_en[group]),
          .raddr_in (rd_row[ADDR_W-1:0]),
          .rdata_out(group_data[group][column*MACRO_BITS+:MACRO_BITS]),
          .wclk     (clk),
          .wen_in   (group_wr_en[group]),
          .waddr_in (wr_row[ADDR_W-1:0]),
          .wdata_in (wr_data[column*MACRO_BITS+:MACRO_BITS]),
          .wmask_in (bit_mask[column*MACRO_BITS+:MACRO_BITS])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  logic [GROUP_W-1:0] rd_group_q;

  always_ff @(posedge clk) begin
    if (rd_en) rd_group_q <= rd_row[ROW_W-1:ADDR_W];
  end

  assign rd_data = group_data[rd_group_q];

endmodule
