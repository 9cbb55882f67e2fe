// =============================================================================
// mws_tb_alu.sv
// ALU port model with fixed result latency
// =============================================================================

module mws_tb_alu
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned SALT = 32'hA100
) (
    input logic clk,
    input logic rst_n,
    input int   seed,
    input int   ready_pct,

    input  logic                 alu_req_valid,
    output logic                 alu_req_ready,
    input  logic [ALU_TAG_W-1:0] alu_req_tag,
    input  logic [          7:0] alu_req_op,
    input  logic [   WARP_W-1:0] alu_req_warp,
    input  logic [     WG_W-1:0] alu_req_wg,
    input  logic [   RANK_W-1:0] alu_req_rank,
    input  logic [    IMM_W-1:0] alu_req_imm,
    input  logic [    VEC_W-1:0] alu_req_a,
    input  logic [    VEC_W-1:0] alu_req_b,
    input  logic [    VEC_W-1:0] alu_req_c,

    output logic                 alu_rsp_valid,
    output logic [ALU_TAG_W-1:0] alu_rsp_tag,
    output logic [    VEC_W-1:0] alu_rsp_data
);

  mws_tb_rng                 rng;
  logic                      stage_valid[ALU_LATENCY];
  logic      [ALU_TAG_W-1:0] stage_tag  [ALU_LATENCY];
  logic      [    VEC_W-1:0] stage_data [ALU_LATENCY];

  initial begin
    rng           = new(SALT);
    alu_req_ready = 1'b1;
    foreach (stage_valid[i]) begin
      stage_valid[i] = 1'b0;
      stage_tag[i]   = '0;
      stage_data[i]  = '0;
    end
  end

  // Every lane is computed whatever the mask, compares packed one bit a lane
  function automatic logic [VEC_W-1:0] compute();
    logic [VEC_W-1:0] result;
    int               value;

    result = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      value = mws_alu_lane(
          int'(alu_req_op),
          raw_imm(
              alu_req_imm
          ),
          int'(alu_req_warp),
          int'(alu_req_wg),
          int'(alu_req_rank),
          lane,
          lane_word(
              alu_req_a, lane
          ),
          lane_word(
              alu_req_b, lane
          ),
          lane_word(
              alu_req_c, lane)
      );
      if (is_compare(alu_req_op)) result[lane] = value[0];
      else result[lane*LANE_W+:LANE_W] = value;
    end
    return result;
  endfunction

  // Stage 0 is loaded at the transfer edge, so the last stage is sampled
  // exactly ALU_LATENCY edges later.
  always @(posedge clk) begin
    if (!rst_n) begin
      rng.reseed(seed ^ SALT);
      alu_req_ready <= 1'b1;
      foreach (stage_valid[i]) stage_valid[i] <= 1'b0;
    end else begin
      stage_valid[0] <= alu_req_valid && alu_req_ready;
      if (alu_req_valid && alu_req_ready) begin
        stage_tag[0]  <= alu_req_tag;
        stage_data[0] <= compute();
      end
      for (int i = 1; i < ALU_LATENCY; i++) begin
        stage_valid[i] <= stage_valid[i-1];
        stage_tag[i]   <= stage_tag[i-1];
        stage_data[i]  <= stage_data[i-1];
      end
      alu_req_ready <= rng.chance(ready_pct);
    end
  end

  assign alu_rsp_valid = stage_valid[ALU_LATENCY-1];
  assign alu_rsp_tag   = stage_tag[ALU_LATENCY-1];
  assign alu_rsp_data  = stage_data[ALU_LATENCY-1];

endmodule
