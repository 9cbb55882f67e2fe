// =============================================================================
// mws_tb_sfu.sv
// SFU model with issue interval and in-order results
// =============================================================================

module mws_tb_sfu
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned SALT = 32'h5F00
) (
    input logic clk,
    input logic rst_n,
    input int   seed,
    input int   ready_pct,
    input int   latency,
    input logic hold,

    input  logic                 sfu_req_valid,
    output logic                 sfu_req_ready,
    input  logic [SFU_TAG_W-1:0] sfu_req_tag,
    input  logic [          7:0] sfu_req_op,
    input  logic [    VEC_W-1:0] sfu_req_a,

    output logic                 sfu_rsp_valid,
    input  logic                 sfu_rsp_ready,
    output logic [SFU_TAG_W-1:0] sfu_rsp_tag,
    output logic [    VEC_W-1:0] sfu_rsp_data
);

  typedef struct {
    logic [SFU_TAG_W-1:0] tag;
    logic [VEC_W-1:0]     data;
    longint               due;
  } result_t;

  mws_tb_rng   rng;
  result_t     results   [$];
  longint      cycle;
  int unsigned busy_left;

  initial begin
    rng           = new(SALT);
    cycle         = 0;
    busy_left     = 0;
    sfu_req_ready = 1'b1;
    sfu_rsp_valid = 1'b0;
    sfu_rsp_tag   = '0;
    sfu_rsp_data  = '0;
  end

  function automatic logic [VEC_W-1:0] compute();
    logic [VEC_W-1:0] result;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      result[lane*LANE_W+:LANE_W] = mws_sfu_lane(int'(sfu_req_op), lane_word(sfu_req_a, lane));
    end
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rng.reseed(seed ^ SALT);
      results.delete();
      busy_left = 0;
      sfu_req_ready <= 1'b1;
      sfu_rsp_valid <= 1'b0;
    end else begin
      // Result taken
      if (sfu_rsp_valid && sfu_rsp_ready) void'(results.pop_front());

      // Accept, then ready stays low for the rest of the interval
      if (sfu_req_valid && sfu_req_ready) begin
        results.push_back('{tag: sfu_req_tag, data: compute(),
                          due: cycle + longint'(latency) - 1});
        busy_left = SFU_INTERVAL - 2;
        sfu_req_ready <= 1'b0;
      end else if (busy_left > 0) begin
        busy_left--;
        sfu_req_ready <= 1'b0;
      end else begin
        sfu_req_ready <= rng.chance(ready_pct) && !hold;
      end

      // Offer the oldest result once due
      if (results.size() > 0 && results[0].due <= cycle) begin
        sfu_rsp_valid <= 1'b1;
        sfu_rsp_tag   <= results[0].tag;
        sfu_rsp_data  <= results[0].data;
      end else begin
        sfu_rsp_valid <= 1'b0;
      end
    end
    cycle++;
  end

endmodule
