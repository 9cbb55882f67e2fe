// =============================================================================
// mws_lsu_tb_core.sv
// Core-side request driver and response ready
// =============================================================================

module mws_lsu_tb_core
  import mws_lsu_pkg::*;
  import mws_lsu_tb_pkg::*;
  import mws_lsu_dpi_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reset_last,
    input int   cycle,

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
    input  logic [LOAD_TAG_W-1:0] lsu_rsp_tag
);

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int          gap_pct;
  int          rsp_ready_pct;
  int          rsp_stretch_max;
  int          rsp_run_max;
  int          tag_policy;
  int          tag_limit;
  int          generate_left;
  bit          hold;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  request_t    pending         [        $];
  request_t    current;
  request_t    current_asked;
  bit          presenting;
  bit          tag_busy        [LOAD_TAGS];
  int          freed           [        $];
  longint      takes;
  longint      generated;
  ready_source rsp_source;

  initial begin
    gap_pct         = 0;
    rsp_ready_pct   = 100;
    rsp_stretch_max = 0;
    rsp_run_max     = 0;
    tag_policy      = TAG_POLICY_RANDOM;
    tag_limit       = LOAD_TAGS;
    generate_left   = 0;
    hold            = 1'b0;
    presenting      = 1'b0;
    takes           = 0;
    generated       = 0;
    rsp_source      = new();
    foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    lsu_req_valid = 1'b0;
    lsu_req_store = 1'b0;
    lsu_req_tag   = '0;
    lsu_req_warp  = '0;
    lsu_req_pc    = '0;
    lsu_req_mask  = '0;
    lsu_req_imm   = '0;
    lsu_req_addr  = '0;
    lsu_req_data  = '0;
    lsu_rsp_ready = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Queue of requests
  // ---------------------------------------------------------------------------
  function automatic void push(request_t request);
    pending.push_back(request);
  endfunction

  function automatic bit drained();
    return !presenting && pending.size() == 0 && generate_left == 0;
  endfunction

  function automatic int busy_tags();
    int count;
    count = 0;
    foreach (tag_busy[t]) count += int'(tag_busy[t]);
    return count;
  endfunction

  function automatic void draw_generated();
    request_t             request;
    int                   store;
    int                   mask;
    int                   imm;
    int                   warp;
    int                   pc;
    bit       [VEC_W-1:0] addr;
    bit       [VEC_W-1:0] data;

    lsu_gen_next(store, mask, imm, addr, data, warp, pc);
    request.store    = store != 0;
    request.tag      = -1;
    request.warp     = warp & 32'h1F;
    request.pc       = pc & 32'hFF_FFFF;
    request.mask     = mask & 32'hFFFF;
    request.imm      = imm & 32'h07FF_FFFF;
    request.addr     = addr;
    request.data     = data;
    request.at_cycle = 0;
    pending.push_back(request);
    generated++;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag choice
  // ---------------------------------------------------------------------------
  // TAG_POLICY_RECENT takes the tag whose response transferred last, so a tag is sent
  // again in the cycle after its response whenever it can be.
  function automatic int pick_tag(int wanted);
    int free[$];
    if (wanted >= 0) return tag_busy[wanted] ? -1 : wanted;
    for (int t = 0; t < tag_limit && t < LOAD_TAGS; t++) if (!tag_busy[t]) free.push_back(t);
    if (free.size() == 0) return -1;
    case (tag_policy)
      TAG_POLICY_LOWEST: return free[0];
      TAG_POLICY_RECENT: begin
        for (int k = freed.size() - 1; k >= 0; k--) begin
          if (freed[k] < tag_limit && !tag_busy[freed[k]]) return freed[k];
        end
        return free[0];
      end
      default:           return free[random_below(free.size())];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Presentation
  // ---------------------------------------------------------------------------
  // Called at the edge before the cycle in which the request is presented.
  function automatic void present(bit no_gap = 1'b0);
    request_t request;
    int       tag;

    if (hold) return;
    if (pending.size() == 0 && generate_left > 0) begin
      draw_generated();
      generate_left--;
    end
    if (pending.size() == 0) return;
    request = pending[0];
    if (request.at_cycle > longint'(cycle) + 1) return;
    if (request.at_cycle == 0 && !no_gap && gap_pct > 0 && chance(gap_pct)) return;
    if (request.store) begin
      tag = (request.tag >= 0) ? request.tag : int'(random_below(LOAD_TAGS));
    end else begin
      tag = pick_tag(request.tag);
      if (tag < 0) return;
    end

    void'(pending.pop_front());
    current_asked = request;
    current       = request;
    current.tag   = tag;
    presenting    = 1'b1;
    lsu_req_valid <= 1'b1;
    lsu_req_store <= request.store;
    lsu_req_tag   <= LOAD_TAG_W'(tag);
    lsu_req_warp  <= WARP_W'(request.warp);
    lsu_req_pc    <= PC_W'(request.pc);
    lsu_req_mask  <= NUM_LANES'(request.mask);
    lsu_req_imm   <= IMM_W'(request.imm);
    lsu_req_addr  <= request.addr;
    lsu_req_data  <= request.data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // A request still presented is sent again after reset
      if (presenting) pending.push_front(current_asked);
      presenting = 1'b0;
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;
      freed.delete();
      rsp_source.clear();
      lsu_req_valid <= 1'b0;
      lsu_rsp_ready <= 1'b0;
      if (reset_last) begin
        present(1'b1);
        lsu_rsp_ready <= 1'b1;
      end
    end else begin
      if (lsu_rsp_valid === 1'b1 && lsu_rsp_ready) begin
        if (!$isunknown(lsu_rsp_tag)) begin
          tag_busy[lsu_rsp_tag] = 1'b0;
          freed.push_back(int'(lsu_rsp_tag));
          if (freed.size() > 4 * LOAD_TAGS) void'(freed.pop_front());
        end
      end

      if (lsu_req_valid && lsu_req_ready === 1'b1) begin
        takes++;
        if (!current.store) tag_busy[current.tag] = 1'b1;
        presenting = 1'b0;
        lsu_req_valid <= 1'b0;
      end

      if (!presenting) present();
      lsu_rsp_ready <= rsp_source.next(rsp_ready_pct, rsp_stretch_max, rsp_run_max);
    end
  end

endmodule
