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
    input logic rst_n,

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

  if (ROW_W <= ADDR_W || WIDTH * MACRO_BITS != VEC_W || MACRO_BITS % LANE_W != 0) begin : g_bad_tiling
    $error("bank must span more than one macro row group and whole macro columns");
  end

  // ---------------------------------------------------------------------------
  // Read enables
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] group_rd_en;

  always_comb begin
    for (int unsigned group = 0; group < DEPTH; group++) begin
      group_rd_en[group] = rd_en && rd_row[ROW_W-1:ADDR_W] == GROUP_W'(group);
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // The write port is registered here and reaches the macros one cycle after
  // the request. The scoreboard releases a register only with its write, so a
  // dependent read reaches the macro two cycles after the request at the
  // earliest and still finds the new data.
  logic [DEPTH-1:0]             write_en_q;
  logic [DEPTH-1:0][ADDR_W-1:0] write_row_q;
  logic [VEC_W-1:0]             write_data_q;

  always_ff @(posedge clk) begin
    for (int unsigned group = 0; group < DEPTH; group++) begin
      if (!rst_n) begin
        write_en_q[group] <= 1'b0;
      end else begin
        write_en_q[group] <= wr_en && wr_row[ROW_W-1:ADDR_W] == GROUP_W'(group);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int unsigned group = 0; group < DEPTH; group++) begin
        write_row_q[group] <= wr_row[ADDR_W-1:0];
      end
      write_data_q <= wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  localparam int unsigned COLUMN_LANES = MACRO_BITS / LANE_W;

  logic [DEPTH-1:0][VEC_W-1:0] group_data;

  for (genvar group = 0; group < DEPTH; group++) begin : g_group
    for (genvar column = 0; column < WIDTH; column++) begin : g_column
      // Each macro has its own copy of its lanes' mask bits, so no mask net
      // spans more than one macro. The copies must stay apart in synthesis.
      logic [COLUMN_LANES-1:0] lane_mask_q;
      logic [  MACRO_BITS-1:0] bit_mask;

      (* keep = "true" *)
      always_ff @(posedge clk) begin
        if (wr_en) lane_mask_q <= wr_mask[column*COLUMN_LANES+:COLUMN_LANES];
      end

      always_comb begin
        for (int unsigned lane = 0; lane < COLUMN_LANES; lane++) begin
          bit_mask[lane*LANE_W+:LANE_W] = {LANE_W{lane_mask_q[lane]}};
        end
      end

      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (group_rd_en[group]),
          .raddr_in (rd_row[ADDR_W-1:0]),
          .rdata_out(group_data[group][column*MACRO_BITS+:MACRO_BITS]),
          .wclk     (clk),
          .wen_in   (write_en_q[group]),
          .waddr_in (write_row_q[group]),
          .wdata_in (write_data_q[column*MACRO_BITS+:MACRO_BITS]),
          .wmask_in (bit_mask)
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
