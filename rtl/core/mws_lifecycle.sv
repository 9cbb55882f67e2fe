// =============================================================================
// mws_lifecycle.sv
// Warp slots, workgroups, barriers and fault records
// =============================================================================

module mws_lifecycle
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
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

    // Warp events and drain status
          mws_issue_if.sink                 issue,
          mws_wb_if.sink                    wb,
          mws_sb_if.sink                    sb,
          mws_pred_if.sink                  pred,
    input logic             [NUM_WARPS-1:0] warp_busy,
    input logic             [NUM_WARPS-1:0] fetch_pending,

    // Lifecycle state
           mws_launch_if.source                launch,
           mws_warp_if.lifecycle               warps,
           mws_fault_if.lifecycle              fault,
    output logic                  [WARP_W-1:0] launch_slot
);

  localparam int unsigned HALF_WARPS = NUM_WARPS / 2;
  localparam int unsigned HALF_W = WARP_W - 1;
  localparam int unsigned COUNT_W = WG_SIZE_W;

  typedef enum logic [1:0] {
    WARP_FREE     = 2'd0,
    WARP_RUNNING  = 2'd1,
    WARP_WAITING  = 2'd2,
    WARP_DRAINING = 2'd3
  } warp_state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [COUNT_W-1:0] count_ones(input logic [NUM_WARPS-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < NUM_WARPS; i++) begin
      total = total + COUNT_W'(bits[i]);
    end
    return total;
  endfunction

  function automatic logic [COUNT_W-1:0] count_half(input logic [HALF_WARPS-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < HALF_WARPS; i++) begin
      total = total + COUNT_W'(bits[i]);
    end
    return total;
  endfunction

  function automatic logic [WARP_W-1:0] lowest_warp(input logic [NUM_WARPS-1:0] bits);
    logic [WARP_W-1:0] index;
    index = '0;
    for (int i = NUM_WARPS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = WARP_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [HALF_W-1:0] lowest_half(input logic [HALF_WARPS-1:0] bits);
    logic [HALF_W-1:0] index;
    index = '0;
    for (int i = HALF_WARPS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = HALF_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [WG_W-1:0] lowest_group(input logic [NUM_WG-1:0] bits);
    logic [WG_W-1:0] index;
    index = '0;
    for (int i = NUM_WG - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = WG_W'(i);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  warp_state_e [NUM_WARPS-1:0]                state;
  logic        [NUM_WARPS-1:0]                arrived;
  logic        [NUM_WARPS-1:0]                finished;
  logic        [NUM_WARPS-1:0][     WG_W-1:0] warp_wg;
  logic        [NUM_WARPS-1:0][   RANK_W-1:0] warp_rank;
  logic        [NUM_WARPS-1:0][NUM_WARPS-1:0] older;

  // Held fault records
  logic        [NUM_WARPS-1:0]                record_valid;
  logic        [NUM_WARPS-1:0]                record_more;
  fault_e      [NUM_WARPS-1:0]                record_code;
  logic        [NUM_WARPS-1:0][     PC_W-1:0] record_pc;
  logic        [NUM_WARPS-1:0][NUM_LANES-1:0] record_mask;

  // Workgroup table
  logic        [   NUM_WG-1:0]                group_open;
  logic        [   NUM_WG-1:0]                group_fault;
  logic        [   NUM_WG-1:0][  COUNT_W-1:0] group_expected;
  logic        [   NUM_WG-1:0][  COUNT_W-1:0] group_launched;
  logic        [   NUM_WG-1:0][  COUNT_W-1:0] group_arrived;
  logic        [   NUM_WG-1:0][  COUNT_W-1:0] group_finished;
  logic        [   NUM_WG-1:0][  COUNT_W-1:0] group_drained;

  // Completion offer
  logic                                       done_valid_q;
  logic        [     WG_W-1:0]                done_wg_q;
  logic                                       done_fault_q;

  // ===========================================================================
  // Per-warp events
  // ===========================================================================
  logic        [NUM_WARPS-1:0]                occupied;
  logic        [NUM_WARPS-1:0]                exit_event;
  logic        [NUM_WARPS-1:0]                bar_event;
  logic        [NUM_WARPS-1:0]                fault_event;
  logic        [NUM_WARPS-1:0]                load_error;
  logic        [NUM_WARPS-1:0]                halt_event;
  fault_e      [NUM_WARPS-1:0]                fault_code;
  logic        [NUM_WARPS-1:0][     PC_W-1:0] fault_pc;
  logic        [NUM_WARPS-1:0][NUM_LANES-1:0] fault_mask;

  logic        [NUM_WARPS-1:0]                release_warp;
  logic        [NUM_WARPS-1:0]                arrive_now;
  logic        [NUM_WARPS-1:0]                finish_now;
  logic        [NUM_WARPS-1:0]                move_now;
  logic        [NUM_WARPS-1:0]                drained;
  logic        [NUM_WARPS-1:0]                push_want;
  logic        [NUM_WARPS-1:0]                push_grant;
  logic        [NUM_WARPS-1:0]                free_now;
  logic        [NUM_WARPS-1:0]                launch_take;

  logic        [   NUM_WG-1:0]                group_release;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_event
    localparam int unsigned SCHED = (NUM_SCHED > 1) ? (w % NUM_SCHED) : 0;

    logic selected;

    assign occupied[w] = (state[w] != WARP_FREE);
    assign selected = occupied[w] && issue.valid[SCHED] && (issue.warp[SCHED] == WARP_W'(w));
    assign exit_event[w] = selected && issue.taken[SCHED] && (issue.entry[SCHED].ctrl == CTRL_EXIT);
    assign bar_event[w] = selected && issue.taken[SCHED] && (issue.entry[SCHED].ctrl == CTRL_BAR);
    assign fault_event[w] = selected && issue.fault[SCHED];
    assign load_error[w] = occupied[w] && wb.lderr_valid && (wb.lderr_warp == WARP_W'(w));
    assign halt_event[w] = exit_event[w] || fault_event[w] || load_error[w];

    // A precise fault and a load error in one cycle keep the precise record
    // and set its more flag.
    always_comb begin
      if (fault_event[w]) begin
        fault_code[w] = issue.fault_code[SCHED];
        fault_pc[w] = issue.entry[SCHED].pc;
        fault_mask[w] = (issue.fault_code[SCHED] == FAULT_DIVERGENT) ? issue.mask[SCHED]
                                                                      : pred.launch_mask[w];
      end else begin
        fault_code[w] = FAULT_LOAD;
        fault_pc[w]   = wb.lderr_pc;
        fault_mask[w] = wb.lderr_mask;
      end
    end

    // Barrier and drain progress
    assign release_warp[w] = (state[w] == WARP_WAITING) && group_release[warp_wg[w]];
    assign arrive_now[w]   = (state[w] == WARP_WAITING) && !arrived[w] && !warp_busy[w]
                             && !group_release[warp_wg[w]];
    assign finish_now[w] = (state[w] == WARP_DRAINING) && !finished[w] && !warp_busy[w];
    assign move_now[w] = finish_now[w] && arrived[w];
    // A failed load keeps its destination pending until the end of its
    // response cycle, so sb.clear already holds the drain back in that cycle.
    assign drained[w]      = (state[w] == WARP_DRAINING) && !warp_busy[w] && sb.clear[w]
                             && !fetch_pending[w];
    assign push_want[w] = drained[w] && record_valid[w];
    assign free_now[w] = drained[w] && (!record_valid[w] || push_grant[w]);
  end

  // ===========================================================================
  // Launch
  // ===========================================================================
  logic              launch_fire;
  logic              launch_zero;
  logic [WARP_W-1:0] slot;
  logic [RANK_W-1:0] launch_rank;
  logic [NUM_WG-1:0] launch_group;

  assign launch_ready = rst_n && !(&occupied);
  assign launch_fire  = launch_valid && launch_ready;
  assign launch_zero  = (launch_mask == '0);
  assign launch_slot  = slot;

  if (NUM_SCHED > 1) begin : g_slot_halves
    logic [HALF_WARPS-1:0] even_occupied;
    logic [HALF_WARPS-1:0] odd_occupied;
    logic                  use_odd;

    for (genvar i = 0; i < HALF_WARPS; i++) begin : g_split
      assign even_occupied[i] = occupied[2*i];
      assign odd_occupied[i]  = occupied[2*i+1];
    end

    assign use_odd = (count_half(odd_occupied) < count_half(even_occupied));
    assign slot = use_odd ? {lowest_half(
        ~odd_occupied
    ), 1'b1} : {lowest_half(
        ~even_occupied
    ), 1'b0};
  end else begin : g_slot_lowest
    assign slot = lowest_warp(~occupied);
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_take
    assign launch_take[w] = launch_fire && (slot == WARP_W'(w));
  end

  for (genvar g = 0; g < NUM_WG; g++) begin : g_launch_group
    assign launch_group[g] = launch_fire && (launch_wg == WG_W'(g));
  end

  assign launch_rank  = group_open[launch_wg] ? group_launched[launch_wg][RANK_W-1:0] : '0;

  assign launch.start = launch_fire && !launch_zero;
  assign launch.warp  = slot;
  assign launch.pc    = launch_pc;
  assign launch.mask  = launch_mask;

  // ===========================================================================
  // Warp state
  // ===========================================================================
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[w]        <= WARP_FREE;
        arrived[w]      <= 1'b0;
        finished[w]     <= 1'b0;
        warp_wg[w]      <= '0;
        warp_rank[w]    <= '0;
        record_valid[w] <= 1'b0;
        record_more[w]  <= 1'b0;
      end else if (launch_take[w]) begin
        state[w]        <= launch_zero ? WARP_DRAINING : WARP_RUNNING;
        arrived[w]      <= 1'b0;
        finished[w]     <= launch_zero;
        warp_wg[w]      <= launch_wg;
        warp_rank[w]    <= launch_rank;
        record_valid[w] <= launch_zero;
        record_more[w]  <= 1'b0;
      end else begin
        unique case (state[w])
          WARP_RUNNING: begin
            if (halt_event[w]) begin
              state[w] <= WARP_DRAINING;
            end else if (bar_event[w]) begin
              state[w] <= WARP_WAITING;
            end
          end
          WARP_WAITING: begin
            if (halt_event[w]) begin
              state[w] <= WARP_DRAINING;
            end else if (release_warp[w]) begin
              state[w] <= WARP_RUNNING;
            end
          end
          WARP_DRAINING: begin
            if (free_now[w]) begin
              state[w] <= WARP_FREE;
            end
          end
          default: ;
        endcase

        if (finish_now[w] || group_release[warp_wg[w]]) begin
          arrived[w] <= 1'b0;
        end else if (arrive_now[w]) begin
          arrived[w] <= 1'b1;
        end

        if (finish_now[w]) begin
          finished[w] <= 1'b1;
        end

        if (free_now[w]) begin
          record_valid[w] <= 1'b0;
        end else if (fault_event[w] || load_error[w]) begin
          record_valid[w] <= 1'b1;
          record_more[w]  <= record_valid[w] || (fault_event[w] && load_error[w]);
        end
      end
    end

    // Record payload, valid only with record_valid
    always_ff @(posedge clk) begin
      if (launch_take[w]) begin
        record_code[w] <= FAULT_LAUNCH;
        record_pc[w]   <= launch_pc;
        record_mask[w] <= '0;
      end else if ((fault_event[w] || load_error[w]) && !record_valid[w]) begin
        record_code[w] <= fault_code[w];
        record_pc[w]   <= fault_pc[w];
        record_mask[w] <= fault_mask[w];
      end
    end
  end

  // Launch age, row n cleared and column n set for the new warp n
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else if (launch_fire) begin
      for (int i = 0; i < NUM_WARPS; i++) begin
        older[i][slot] <= (WARP_W'(i) != slot);
        older[slot][i] <= 1'b0;
      end
    end
  end

  assign warps.occupied = occupied;
  assign warps.wg       = warp_wg;
  assign warps.rank     = warp_rank;
  assign warps.older    = older;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_status
    assign warps.running[w] = (state[w] == WARP_RUNNING) || (state[w] == WARP_WAITING);
    assign warps.barrier[w] = (state[w] == WARP_WAITING);
    assign warps.halted[w]  = (state[w] == WARP_DRAINING);
  end

  // ===========================================================================
  // Fault record push
  // ===========================================================================
  // Slots above the last pushed one go first, so a ready record waits behind
  // at most NUM_WARPS - 1 others.
  logic [NUM_WARPS-1:0] push_after;
  logic [NUM_WARPS-1:0] push_upper;
  logic [   WARP_W-1:0] push_warp;
  logic                 push_fire;

  assign push_upper = push_want & push_after;
  assign push_warp  = (|push_upper) ? lowest_warp(push_upper) : lowest_warp(push_want);
  assign push_fire  = fault.push_valid && fault.push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_after <= '1;
    end else if (push_fire) begin
      push_after <= ({NUM_WARPS{1'b1}} << push_warp) << 1;
    end
  end

  assign fault.push_valid    = |push_want;
  assign fault.push_rec.warp = push_warp;
  assign fault.push_rec.wg   = warp_wg[push_warp];
  assign fault.push_rec.code = record_code[push_warp];
  assign fault.push_rec.more = record_more[push_warp];
  assign fault.push_rec.pc   = record_pc[push_warp];
  assign fault.push_rec.mask = record_mask[push_warp];

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_grant
    assign push_grant[w] = push_fire && (push_warp == WARP_W'(w));
  end

  // ===========================================================================
  // Workgroup table
  // ===========================================================================
  logic done_take;

  assign done_take = done_valid && done_ready;

  for (genvar g = 0; g < NUM_WG; g++) begin : g_group
    logic [NUM_WARPS-1:0] member;
    logic [  COUNT_W-1:0] arrive_count;
    logic [  COUNT_W-1:0] move_count;
    logic [  COUNT_W-1:0] finish_count;
    logic [  COUNT_W-1:0] drain_count;
    logic                 error_seen;

    for (genvar w = 0; w < NUM_WARPS; w++) begin : g_member
      assign member[w] = (warp_wg[w] == WG_W'(g));
    end

    assign arrive_count = count_ones(arrive_now & member);
    assign move_count = count_ones(move_now & member);
    assign finish_count = count_ones(finish_now & member);
    assign drain_count = count_ones(free_now & member);
    assign error_seen = |((fault_event | load_error) & member);

    assign group_release[g] = group_open[g] && (group_arrived[g] != '0)
                              && (group_arrived[g] == group_expected[g] - group_finished[g]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_open[g]     <= 1'b0;
        group_fault[g]    <= 1'b0;
        group_expected[g] <= '0;
        group_launched[g] <= '0;
        group_arrived[g]  <= '0;
        group_finished[g] <= '0;
        group_drained[g]  <= '0;
      end else if (launch_group[g] && !group_open[g]) begin
        group_open[g]     <= 1'b1;
        group_fault[g]    <= launch_zero;
        group_expected[g] <= launch_wg_size;
        group_launched[g] <= COUNT_W'(1);
        group_arrived[g]  <= '0;
        group_finished[g] <= COUNT_W'(launch_zero);
        group_drained[g]  <= '0;
      end else begin
        if (done_take && (done_wg_q == WG_W'(g))) begin
          group_open[g] <= 1'b0;
        end

        if (error_seen || (launch_group[g] && launch_zero)) begin
          group_fault[g] <= 1'b1;
        end

        if (group_release[g]) begin
          group_arrived[g] <= '0;
        end else begin
          group_arrived[g] <= group_arrived[g] + arrive_count - move_count;
        end

        group_launched[g] <= group_launched[g] + COUNT_W'(launch_group[g]);
        group_finished[g] <= group_finished[g] + finish_count
                             + COUNT_W'(launch_group[g] && launch_zero);
        group_drained[g] <= group_drained[g] + drain_count;
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  logic [NUM_WG-1:0] complete;
  logic [  WG_W-1:0] complete_wg;

  for (genvar g = 0; g < NUM_WG; g++) begin : g_complete
    assign complete[g] = group_open[g] && (group_drained[g] == group_expected[g])
                         && !(done_valid_q && (done_wg_q == WG_W'(g)));
  end

  assign complete_wg = lowest_group(complete);

  // The offer is registered and held, so a lower group completing later waits
  // for the next transfer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_wg_q    <= '0;
      done_fault_q <= 1'b0;
    end else if (!done_valid_q || done_ready) begin
      done_valid_q <= |complete;
      done_wg_q    <= complete_wg;
      done_fault_q <= group_fault[complete_wg];
    end
  end

  assign done_valid = rst_n && done_valid_q;
  assign done_wg    = done_wg_q;
  assign done_fault = done_fault_q;

endmodule
