// =============================================================================
// mws_tb_port_monitor.sv
// Forwards pipe requests and completions to the model
// =============================================================================

module mws_tb_port_monitor
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned NUM_ALU = 1
) (
    input logic clk,
    input logic rst_n,
    input int   cycle,
    input logic check_enable,

    input logic [NUM_ALU-1:0]                alu_req_valid,
    input logic [NUM_ALU-1:0]                alu_req_ready,
    input logic [NUM_ALU-1:0][          7:0] alu_req_op,
    input logic [NUM_ALU-1:0][   WARP_W-1:0] alu_req_warp,
    input logic [NUM_ALU-1:0][     PC_W-1:0] alu_req_pc,
    input logic [NUM_ALU-1:0][NUM_LANES-1:0] alu_req_mask,
    input logic [NUM_ALU-1:0][    IMM_W-1:0] alu_req_imm,
    input logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_a,
    input logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_b,
    input logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_c,

    input logic                 sfu_req_valid,
    input logic                 sfu_req_ready,
    input logic [          7:0] sfu_req_op,
    input logic [   WARP_W-1:0] sfu_req_warp,
    input logic [     PC_W-1:0] sfu_req_pc,
    input logic [NUM_LANES-1:0] sfu_req_mask,
    input logic [    VEC_W-1:0] sfu_req_a,

    input logic                 lsu_req_valid,
    input logic                 lsu_req_ready,
    input logic                 lsu_req_store,
    input logic [   WARP_W-1:0] lsu_req_warp,
    input logic [     PC_W-1:0] lsu_req_pc,
    input logic [NUM_LANES-1:0] lsu_req_mask,
    input logic [    IMM_W-1:0] lsu_req_imm,
    input logic [    VEC_W-1:0] lsu_req_addr,
    input logic [    VEC_W-1:0] lsu_req_data,

    input logic            done_valid,
    input logic            done_ready,
    input logic [WG_W-1:0] done_wg,
    input logic            done_fault,

    output int   errors,
    output int   completions,
    output int   last_done_wg,
    output logic last_done_fault
);

  initial begin
    errors          = 0;
    completions     = 0;
    last_done_wg    = -1;
    last_done_fault = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Pipe requests
      for (int port = 0; port < NUM_ALU; port++) begin
        if (check_enable && alu_req_valid[port] && alu_req_ready[port]) begin
          errors += mws_check_alu_req(
              cycle,
              int'(alu_req_warp[port]),
              int'(alu_req_pc[port]),
              int'(alu_req_op[port]),
              int'(alu_req_mask[port]),
              raw_imm(
                  alu_req_imm[port]
              ),
              alu_req_a[port],
              alu_req_b[port],
              alu_req_c[port]
          );
        end
      end

      if (check_enable && sfu_req_valid && sfu_req_ready) begin
        errors += mws_check_sfu_req(
            cycle,
            int'(sfu_req_warp),
            int'(sfu_req_pc),
            int'(sfu_req_op),
            int'(sfu_req_mask),
            sfu_req_a
        );
      end

      if (check_enable && lsu_req_valid && lsu_req_ready) begin
        errors += mws_check_lsu_req(
            cycle,
            int'(lsu_req_warp),
            int'(lsu_req_pc),
            int'(lsu_req_store),
            int'(lsu_req_mask),
            raw_imm(
                lsu_req_imm
            ),
            lsu_req_addr,
            lsu_req_data
        );
      end

      // Completions
      if (done_valid && done_ready) begin
        if (check_enable) errors += mws_check_done(cycle, int'(done_wg), int'(done_fault));
        completions++;
        last_done_wg    = int'(done_wg);
        last_done_fault = done_fault;
      end
    end
  end

endmodule
