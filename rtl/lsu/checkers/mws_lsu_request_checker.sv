// =============================================================================
// mws_lsu_request_checker.sv
// Assertions on the request stage
// =============================================================================

module mws_lsu_request_checker
  import mws_lsu_pkg::*;
  import mws_lsu_checker_pkg::*;
#(
    localparam int unsigned PART_PTR_W   = $clog2(PART_DEPTH),
    localparam int unsigned PART_COUNT_W = PART_PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Core request
    input logic                  lsu_req_valid,
    input logic                  lsu_req_ready,
    input logic                  lsu_req_store,
    input logic [LOAD_TAG_W-1:0] lsu_req_tag,
    input logic [    WARP_W-1:0] lsu_req_warp,
    input logic [      PC_W-1:0] lsu_req_pc,
    input logic [ NUM_LANES-1:0] lsu_req_mask,
    input logic [     IMM_W-1:0] lsu_req_imm,
    input logic [     VEC_W-1:0] lsu_req_addr,
    input logic [     VEC_W-1:0] lsu_req_data,

    mws_lsu_cfg_if.request   cfg,
    mws_lsu_spart_if.source  spart,
    mws_lsu_gpart_if.source  gpart,
    mws_lsu_open_if.request  open,
    mws_lsu_event_if.request events,

    // Internal state
    input logic                            in_valid,
    input logic                            in_store,
    input logic         [  LOAD_TAG_W-1:0] in_tag,
    input logic         [      WARP_W-1:0] in_warp,
    input logic         [        PC_W-1:0] in_pc,
    input lane_mask_t                      in_mask,
    input logic         [       IMM_W-1:0] in_imm,
    input lane_data_t                      in_addr,
    input lane_data_t                      in_data,
    input window_t                         in_window,
    input logic                            take,
    input logic                            leave,
    input lane_mask_t                      shared_lanes,
    input lane_mask_t                      global_lanes,
    input logic                            shared_push,
    input logic                            global_push,
    input logic                            shared_pop,
    input logic                            global_pop,
    input logic         [PART_COUNT_W-1:0] shared_count,
    input logic         [PART_COUNT_W-1:0] global_count,
    input shared_part_t                    shared_new,
    input global_part_t                    global_new
);

  localparam logic [PART_COUNT_W-1:0] PART_FULL = PART_COUNT_W'(PART_DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as seen at the last edge. disable iff reads rst_n unsampled, so a
  // reset that ends at a clock edge would otherwise enable the properties on
  // values sampled in the last reset cycle.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  default disable iff (!rst_n || !rst_n_q);

  // ===========================================================================
  // Meaningful bits
  // ===========================================================================
  // Addresses and store data of lanes outside the mask, and the data of a load,
  // are don't care and may be unknown. Compares mask them off so that only an
  // unknown or wrong value in a lane that is accessed fails.
  function automatic logic same_shared(shared_part_t actual, shared_part_t expected);
    shared_part_t care;
    care      = '1;
    care.data = expected.store ? lane_bits(expected.lanes) : '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      care.bank[i]      = {BANK_W{expected.lanes[i]}};
      care.row[i]       = {ROW_W{expected.lanes[i]}};
      care.same_bank[i] = expected.lanes[i] ? expected.lanes : '0;
      care.same_word[i] = expected.lanes[i] ? expected.lanes : '0;
    end
    return ((actual ^ expected) & care) == '0;
  endfunction

  function automatic logic same_global(global_part_t actual, global_part_t expected);
    global_part_t care;
    care      = '1;
    care.data = expected.store ? lane_bits(expected.lanes) : '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      care.line[i]      = {LINE_W{expected.lanes[i]}};
      care.word[i]      = {WORD_IDX_W{expected.lanes[i]}};
      care.same_line[i] = expected.lanes[i] ? expected.lanes : '0;
    end
    return ((actual ^ expected) & care) == '0;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !lsu_req_ready && !spart.valid && !gpart.valid
                   && !open.valid)
  else $error("request: ready or valid high in reset");

  a_ready_after_reset :
  assert property (disable iff (1'b0) !rst_n ##1 rst_n |-> lsu_req_ready)
  else $error("request: lsu_req_ready low in the first cycle after reset");

  // ===========================================================================
  // Core request port
  // ===========================================================================
  // The core's handshake rule, checked on the inputs
  a_core_hold :
  assert property (lsu_req_valid && !lsu_req_ready |=> lsu_req_valid && $stable(
      {lsu_req_store, lsu_req_tag, lsu_req_warp, lsu_req_pc, lsu_req_mask, lsu_req_imm,
       lsu_req_addr, lsu_req_data}
  ))
  else $error("request: core dropped or changed a request before it was taken");

  // rst_n is part of the rule because disable iff reads it unsampled, so the
  // first edge after reset still sees the sampled ready of the reset cycle
  a_ready_rule :
  assert property (lsu_req_ready == (rst_n && (!in_valid || (shared_count != PART_FULL
                                                             && global_count != PART_FULL))))
  else $error("request: lsu_req_ready disagrees with the input register and queue counts");

  // Request as taken in the previous cycle
  logic                        take_q;
  logic                        store_q;
  logic       [LOAD_TAG_W-1:0] tag_q;
  lane_mask_t                  mask_q;
  logic       [     IMM_W-1:0] imm_q;
  lane_data_t                  addr_q;
  lane_data_t                  data_q;
  window_t                     window_q;
  lane_data_t                  taken_bits;

  always_ff @(posedge clk) begin
    take_q   <= take;
    store_q  <= lsu_req_store;
    tag_q    <= lsu_req_tag;
    mask_q   <= lsu_req_mask;
    imm_q    <= lsu_req_imm;
    addr_q   <= lsu_req_addr;
    data_q   <= lsu_req_data;
    window_q <= '{en: cfg.smem_en, base: cfg.smem_base};
  end

  assign taken_bits = lane_bits(mask_q);

  a_take_loads :
  assert property (take_q |-> in_valid && in_store == store_q && in_tag == tag_q
                   && in_mask == mask_q && in_imm == imm_q
                   && ((in_addr ^ addr_q) & taken_bits) == '0
                   && (!store_q || ((in_data ^ data_q) & taken_bits) == '0))
  else $error("request: taken request not in the input register");

  a_window_copy :
  assert property (take_q |-> in_window == window_q)
  else $error("request: window copy not taken with the request");

  // ===========================================================================
  // Input register
  // ===========================================================================
  a_no_overwrite :
  assert property (take |-> !in_valid || leave)
  else $error("request: take over a request that is not leaving");

  a_in_hold :
  assert property (in_valid && !leave |=> in_valid && $stable(
      {in_store, in_tag, in_warp, in_pc, in_mask, in_imm, in_addr, in_data, in_window}
  ))
  else $error("request: waiting request changed or lost");

  a_leave_gone :
  assert property (leave && !take |=> !in_valid)
  else $error("request: input register still valid after leaving");

  a_leave_room :
  assert property (leave |-> (!(|shared_lanes) || shared_count != PART_FULL)
                   && (!(|global_lanes) || global_count != PART_FULL))
  else $error("request: left without room in a queue it needs");

  a_leave_when_room :
  assert property (in_valid && shared_count != PART_FULL && global_count != PART_FULL |-> leave)
  else $error("request: held with room in both queues");

  // ===========================================================================
  // Split
  // ===========================================================================
  a_split_disjoint :
  assert property (in_valid |-> (shared_lanes & global_lanes) == '0
                   && (shared_lanes | global_lanes) == in_mask)
  else $error("request: shared and global lanes do not partition the mask");

  a_split_window_off :
  assert property (in_valid && !in_window.en |-> shared_lanes == '0)
  else $error("request: shared lane with the window disabled");

  a_push_parts :
  assert property (leave |-> shared_push == (|shared_lanes) && global_push == (|global_lanes))
  else $error("request: part pushes disagree with the split");

  a_push_lanes :
  assert property (leave |-> shared_new.lanes == shared_lanes && global_new.lanes == global_lanes
                   && shared_new.tag == in_tag && global_new.tag == in_tag
                   && shared_new.store == in_store && global_new.store == in_store)
  else $error("request: part record fields disagree with the input register");

  a_push_only_leaving :
  assert property (shared_push || global_push |-> leave)
  else $error("request: push without the request leaving");

  // ===========================================================================
  // Load open
  // ===========================================================================
  a_open_load :
  assert property (open.valid == (leave && !in_store))
  else $error("request: open is not exactly one per load leaving");

  a_open_fields :
  assert property (open.valid |-> open.tag == in_tag && open.has_shared == (|shared_lanes)
                   && open.has_global == (|global_lanes))
  else $error("request: open fields disagree with the leaving load");

  // ===========================================================================
  // Part queues
  // ===========================================================================
  a_count_range :
  assert property (shared_count <= PART_FULL && global_count <= PART_FULL)
  else $error("request: part queue count above %0d", PART_DEPTH);

  a_shared_step :
  assert property (##1 shared_count == $past(
      shared_count
  ) + PART_COUNT_W'($past(
      shared_push
  )) - PART_COUNT_W'($past(
      shared_pop
  )))
  else $error("request: shared count does not follow push and pop");

  a_global_step :
  assert property (##1 global_count == $past(
      global_count
  ) + PART_COUNT_W'($past(
      global_push
  )) - PART_COUNT_W'($past(
      global_pop
  )))
  else $error("request: global count does not follow push and pop");

  a_no_push_full :
  assert property (!(shared_push && shared_count == PART_FULL)
                   && !(global_push && global_count == PART_FULL))
  else $error("request: push into a full part queue");

  a_no_pop_empty :
  assert property (!(shared_pop && shared_count == '0) && !(global_pop && global_count == '0))
  else $error("request: pop of an empty part queue");

  a_queue_valid :
  assert property (spart.valid == (shared_count != '0) && gpart.valid == (global_count != '0))
  else $error("request: part valid disagrees with the queue count");

  a_shared_first :
  assert property (shared_push && shared_count == '0 |=> same_shared(spart.part, $past(shared_new)))
  else $error("request: shared part pushed into an empty queue is not the head");

  a_global_first :
  assert property (global_push && global_count == '0 |=> same_global(gpart.part, $past(global_new)))
  else $error("request: global part pushed into an empty queue is not the head");

  a_shared_head_stable :
  assert property (spart.valid && !spart.ready |=> spart.valid && $stable(spart.part))
  else $error("request: shared head changed without a pop");

  a_global_head_stable :
  assert property (gpart.valid && !gpart.ready |=> gpart.valid && $stable(gpart.part))
  else $error("request: global head changed without a pop");

  a_shared_not_empty :
  assert property (spart.valid |-> spart.part.lanes != '0)
  else $error("request: shared part without a lane");

  a_global_not_empty :
  assert property (gpart.valid |-> gpart.part.lanes != '0)
  else $error("request: global part without a lane");

  // ===========================================================================
  // Events
  // ===========================================================================
  a_events :
  assert property (events.load_taken == (take && !lsu_req_store)
                   && events.store_taken == (take && lsu_req_store)
                   && events.req_stall == (lsu_req_valid && !lsu_req_ready)
                   && events.request_busy == (in_valid || shared_count != '0 || global_count != '0))
  else $error("request: events disagree with the handshakes");

endmodule

bind mws_lsu_request mws_lsu_request_checker u_request_checker (.*);
