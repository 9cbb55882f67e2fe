// =============================================================================
// mws_top_b.sv
// Variant B top: two schedulers, eight banks
// =============================================================================

module mws_top_b
  import mws_pkg::*;
#(
    localparam int unsigned NUM_ALU = 2
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,

    // Workgroup launch
    input  logic                 launch_valid,
    output logic                 launch_ready,
    input  logic [     WG_W-1:0] launch_wg,
    input  logic [WG_SIZE_W-1:0] launch_wg_size,
    input  logic [     PC_W-1:0] launch_pc,
    input  logic [NUM_LANES-1:0] launch_mask,

    // Workgroup completion
    output logic            done_valid,
    input  logic            done_ready,
    output logic [WG_W-1:0] done_wg,
    output logic            done_fault,

    // Instruction cache
    output logic                 ic_req_valid,
    input  logic                 ic_req_ready,
    output logic [     PC_W-1:0] ic_req_addr,
    output logic [   WARP_W-1:0] ic_req_warp,
    input  logic                 ic_rsp_valid,
    input  logic [   WARP_W-1:0] ic_rsp_warp,
    input  logic [IC_DATA_W-1:0] ic_rsp_data,
    input  logic                 ic_rsp_error,

    // ALU
    output logic [NUM_ALU-1:0]                alu_req_valid,
    input  logic [NUM_ALU-1:0]                alu_req_ready,
    output logic [NUM_ALU-1:0][ALU_TAG_W-1:0] alu_req_tag,
    output logic [NUM_ALU-1:0][          7:0] alu_req_op,
    output logic [NUM_ALU-1:0][   WARP_W-1:0] alu_req_warp,
    output logic [NUM_ALU-1:0][     WG_W-1:0] alu_req_wg,
    output logic [NUM_ALU-1:0][   RANK_W-1:0] alu_req_rank,
    output logic [NUM_ALU-1:0][     PC_W-1:0] alu_req_pc,
    output logic [NUM_ALU-1:0][NUM_LANES-1:0] alu_req_mask,
    output logic [NUM_ALU-1:0][    IMM_W-1:0] alu_req_imm,
    output logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_a,
    output logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_b,
    output logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_c,
    input  logic [NUM_ALU-1:0]                alu_rsp_valid,
    input  logic [NUM_ALU-1:0][ALU_TAG_W-1:0] alu_rsp_tag,
    input  logic [NUM_ALU-1:0][    VEC_W-1:0] alu_rsp_data,

    // SFU
    output logic                 sfu_req_valid,
    input  logic                 sfu_req_ready,
    output logic [SFU_TAG_W-1:0] sfu_req_tag,
    output logic [          7:0] sfu_req_op,
    output logic [   WARP_W-1:0] sfu_req_warp,
    output logic [     PC_W-1:0] sfu_req_pc,
    output logic [NUM_LANES-1:0] sfu_req_mask,
    output logic [    VEC_W-1:0] sfu_req_a,
    input  logic                 sfu_rsp_valid,
    output logic                 sfu_rsp_ready,
    input  logic [SFU_TAG_W-1:0] sfu_rsp_tag,
    input  logic [    VEC_W-1:0] sfu_rsp_data,

    // LSU
    output logic                  lsu_req_valid,
    input  logic                  lsu_req_ready,
    output logic                  lsu_req_store,
    output logic [LOAD_TAG_W-1:0] lsu_req_tag,
    output logic [    WARP_W-1:0] lsu_req_warp,
    output logic [      PC_W-1:0] lsu_req_pc,
    output logic [ NUM_LANES-1:0] lsu_req_mask,
    output logic [     IMM_W-1:0] lsu_req_imm,
    output logic [     VEC_W-1:0] lsu_req_addr,
    output logic [     VEC_W-1:0] lsu_req_data,
    input  logic                  lsu_rsp_valid,
    output logic                  lsu_rsp_ready,
    input  logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input  logic [     VEC_W-1:0] lsu_rsp_data,
    input  logic                  lsu_rsp_error,

    // APB4 control port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Interrupt
    output logic irq
);

  mws_core #(
      .VARIANT(VARIANT_B)
  ) u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .launch_valid  (launch_valid),
      .launch_ready  (launch_ready),
      .launch_wg     (launch_wg),
      .launch_wg_size(launch_wg_size),
      .launch_pc     (launch_pc),
      .launch_mask   (launch_mask),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_wg       (done_wg),
      .done_fault    (done_fault),
      .ic_req_valid  (ic_req_valid),
      .ic_req_ready  (ic_req_ready),
      .ic_req_addr   (ic_req_addr),
      .ic_req_warp   (ic_req_warp),
      .ic_rsp_valid  (ic_rsp_valid),
      .ic_rsp_warp   (ic_rsp_warp),
      .ic_rsp_data   (ic_rsp_data),
      .ic_rsp_error  (ic_rsp_error),
      .alu_req_valid (alu_req_valid),
      .alu_req_ready (alu_req_ready),
      .alu_req_tag   (alu_req_tag),
      .alu_req_op    (alu_req_op),
      .alu_req_warp  (alu_req_warp),
      .alu_req_wg    (alu_req_wg),
      .alu_req_rank  (alu_req_rank),
      .alu_req_pc    (alu_req_pc),
      .alu_req_mask  (alu_req_mask),
      .alu_req_imm   (alu_req_imm),
      .alu_req_a     (alu_req_a),
      .alu_req_b     (alu_req_b),
      .alu_req_c     (alu_req_c),
      .alu_rsp_valid (alu_rsp_valid),
      .alu_rsp_tag   (alu_rsp_tag),
      .alu_rsp_data  (alu_rsp_data),
      .sfu_req_valid (sfu_req_valid),
      .sfu_req_ready (sfu_req_ready),
      .sfu_req_tag   (sfu_req_tag),
      .sfu_req_op    (sfu_req_op),
      .sfu_req_warp  (sfu_req_warp),
      .sfu_req_pc    (sfu_req_pc),
      .sfu_req_mask  (sfu_req_mask),
      .sfu_req_a     (sfu_req_a),
      .sfu_rsp_valid (sfu_rsp_valid),
      .sfu_rsp_ready (sfu_rsp_ready),
      .sfu_rsp_tag   (sfu_rsp_tag),
      .sfu_rsp_data  (sfu_rsp_data),
      .lsu_req_valid (lsu_req_valid),
      .lsu_req_ready (lsu_req_ready),
      .lsu_req_store (lsu_req_store),
      .lsu_req_tag   (lsu_req_tag),
      .lsu_req_warp  (lsu_req_warp),
      .lsu_req_pc    (lsu_req_pc),
      .lsu_req_mask  (lsu_req_mask),
      .lsu_req_imm   (lsu_req_imm),
      .lsu_req_addr  (lsu_req_addr),
      .lsu_req_data  (lsu_req_data),
      .lsu_rsp_valid (lsu_rsp_valid),
      .lsu_rsp_ready (lsu_rsp_ready),
      .lsu_rsp_tag   (lsu_rsp_tag),
      .lsu_rsp_data  (lsu_rsp_data),
      .lsu_rsp_error (lsu_rsp_error),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq)
  );

endmodule
