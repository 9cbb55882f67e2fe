// =============================================================================
// mws_tb_done_sink.sv
// Completion port sink with random backpressure
// =============================================================================

module mws_tb_done_sink
  import mws_tb_pkg::*;
#(
    parameter int unsigned SALT = 32'h0D0E
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    input  int   ready_pct,
    input  logic hold,
    output logic done_ready
);

  mws_tb_rng rng;

  initial begin
    rng        = new(SALT);
    done_ready = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rng.reseed(seed ^ SALT);
      done_ready <= 1'b1;
    end else begin
      done_ready <= rng.chance(ready_pct) && !hold;
    end
  end

endmodule
