// =============================================================================
// mws_tb_icache.sv
// Instruction cache model over the reference program
// =============================================================================

module mws_tb_icache
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned SALT = 32'h1CAC
) (
    input logic clk,
    input logic rst_n,
    input int   seed,
    input int   ready_pct,
    input int   latency_min,
    input int   latency_max,
    input logic reorder,

    input  logic                 ic_req_valid,
    output logic                 ic_req_ready,
    input  logic [     PC_W-1:0] ic_req_addr,
    input  logic [   WARP_W-1:0] ic_req_warp,
    output logic                 ic_rsp_valid,
    output logic [   WARP_W-1:0] ic_rsp_warp,
    output logic [IC_DATA_W-1:0] ic_rsp_data,
    output logic                 ic_rsp_error
);

  typedef struct {
    logic [WARP_W-1:0] warp;
    logic [PC_W-1:0]   addr;
    longint            due;
  } request_t;

  mws_tb_rng rng;
  request_t  requests [$];
  longint    cycle;

  initial begin
    rng          = new(SALT);
    cycle        = 0;
    ic_req_ready = 1'b1;
    ic_rsp_valid = 1'b0;
    ic_rsp_warp  = '0;
    ic_rsp_data  = '0;
    ic_rsp_error = 1'b0;
  end

  // Pick a due request: the oldest when in order, else any due one
  function automatic int pick();
    int due[$];
    foreach (requests[i]) begin
      if (requests[i].due <= cycle) due.push_back(i);
      else if (!reorder) break;
    end
    if (due.size() == 0) return -1;
    if (!reorder) return due[0];
    return due[rng.below(due.size())];
  endfunction

  always @(posedge clk) begin
    int       chosen;
    request_t request;
    int       latency;

    if (!rst_n) begin
      rng.reseed(seed ^ SALT);
      requests.delete();
      ic_req_ready <= 1'b1;
      ic_rsp_valid <= 1'b0;
    end else begin
      // Accept
      if (ic_req_valid && ic_req_ready) begin
        latency = rng.between(latency_min, latency_max);
        requests.push_back('{warp: ic_req_warp, addr: ic_req_addr,
                           due: cycle + longint'(latency) - 1});
      end

      // Respond, at most one per cycle
      chosen = pick();
      if (chosen >= 0) begin
        request = requests[chosen];
        requests.delete(chosen);
        ic_rsp_valid <= 1'b1;
        ic_rsp_warp  <= request.warp;
        ic_rsp_data  <= {mws_imem_read(int'(request.addr) + 1), mws_imem_read(int'(request.addr))};
        ic_rsp_error <= mws_imem_error(int'(request.addr)) != 0;
      end else begin
        ic_rsp_valid <= 1'b0;
        ic_rsp_error <= 1'b0;
      end

      ic_req_ready <= rng.chance(ready_pct);
    end
    cycle++;
  end

endmodule
