// =============================================================================
// mws_tb_lsu.sv
// Load-store unit model over the reference memory
// =============================================================================

module mws_tb_lsu
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned SALT = 32'h15B0
) (
    input logic clk,
    input logic rst_n,
    input int   seed,
    input int   ready_pct,
    input int   latency_min,
    input int   latency_max,
    input int   stall_start,
    input int   stall_cycles,
    input int   stretch_max,
    input int   run_max,

    input  logic                  lsu_req_valid,
    output logic                  lsu_req_ready,
    input  logic                  lsu_req_store,
    input  logic [LOAD_TAG_W-1:0] lsu_req_tag,
    input  logic [ NUM_LANES-1:0] lsu_req_mask,
    input  logic [     IMM_W-1:0] lsu_req_imm,
    input  logic [     VEC_W-1:0] lsu_req_addr,
    input  logic [     VEC_W-1:0] lsu_req_data,

    output logic                  lsu_rsp_valid,
    input  logic                  lsu_rsp_ready,
    output logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    output logic [     VEC_W-1:0] lsu_rsp_data,
    output logic                  lsu_rsp_error
);

  typedef struct {
    longint                serial;
    logic [LOAD_TAG_W-1:0] tag;
    logic [VEC_W-1:0]      data;
    logic                  error;
    longint                due;
  } load_t;

  mws_tb_rng     rng;
  mws_tb_stretch stretches;
  load_t         loads     [$];
  longint        cycle;
  longint        run_cycle;
  longint        serial;
  longint        offered;

  initial begin
    rng           = new(SALT);
    stretches     = new(SALT + 1);
    cycle         = 0;
    run_cycle     = 0;
    serial        = 0;
    offered       = -1;
    lsu_req_ready = 1'b1;
    lsu_rsp_valid = 1'b0;
    lsu_rsp_tag   = '0;
    lsu_rsp_data  = '0;
    lsu_rsp_error = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Memory access at acceptance
  // ---------------------------------------------------------------------------
  // Accesses are made in acceptance order, so a later load of any warp sees
  // every store accepted before it.
  task automatic perform(input int unsigned latency);
    logic [VEC_W-1:0] data;
    logic             error;
    int               address;
    int               lane_error;

    data  = '0;
    error = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lsu_req_mask[lane]) begin
        address = lane_word(lsu_req_addr, lane) + signed_imm(lsu_req_imm);
        if (lsu_req_store) begin
          mws_mem_store(address, lane_word(lsu_req_data, lane));
        end else begin
          data[lane*LANE_W+:LANE_W] = mws_mem_load(address, lane_error);
          error |= lane_error != 0;
        end
      end
    end
    if (!lsu_req_store) begin
      loads.push_back('{serial: serial, tag: lsu_req_tag, data: data, error: error,
                      due: cycle + longint'(latency) - 1});
      serial++;
    end
  endtask

  // A random due load, so results leave out of order
  function automatic int pick();
    int due[$];
    foreach (loads[i]) if (loads[i].due <= cycle) due.push_back(i);
    if (due.size() == 0) return -1;
    return due[rng.below(due.size())];
  endfunction

  always @(posedge clk) begin
    int chosen;
    bit stretch;

    if (!rst_n) begin
      rng.reseed(seed ^ SALT);
      stretches.restart(seed ^ (SALT + 1), stretch_max, run_max);
      loads.delete();
      offered   = -1;
      run_cycle = 0;
      lsu_req_ready <= 1'b1;
      lsu_rsp_valid <= 1'b0;
    end else begin
      // Result taken
      if (lsu_rsp_valid && lsu_rsp_ready) begin
        foreach (loads[i]) begin
          if (loads[i].serial == offered) begin
            loads.delete(i);
            break;
          end
        end
        offered = -1;
      end

      if (lsu_req_valid && lsu_req_ready) perform(rng.between(latency_min, latency_max));

      // Offer a result, held until taken
      if (offered < 0) begin
        chosen = pick();
        if (chosen >= 0) begin
          offered = loads[chosen].serial;
          lsu_rsp_valid <= 1'b1;
          lsu_rsp_tag   <= loads[chosen].tag;
          lsu_rsp_data  <= loads[chosen].data;
          lsu_rsp_error <= loads[chosen].error;
        end else begin
          lsu_rsp_valid <= 1'b0;
          lsu_rsp_error <= 1'b0;
        end
      end

      // Requests stall for a window counted from the end of reset
      stretch = stretches.step(stretch_max, run_max);
      lsu_req_ready <= rng.chance(ready_pct) && !in_stall(run_cycle + 1, stall_start, stall_cycles)
          && !stretch;
      run_cycle++;
    end
    cycle++;
  end

endmodule
