// =============================================================================
// mws_opc_checker.sv
// Operand collector assertions
// =============================================================================

module mws_opc_checker #(
    parameter  int unsigned WARPS  = 32,
    parameter  int unsigned BANKS  = 4,
    parameter  int unsigned COLLS  = 4,
    parameter  int unsigned SCHEDS = 1,
    parameter  int unsigned SLOTS  = 3,
    parameter  int unsigned REG_W  = 6,
    parameter  int unsigned DATA_W = 512,
    parameter  int unsigned TAG_W  = 3,
    localparam int unsigned WARP_W = $clog2(WARPS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COLL_W = $clog2(COLLS),
    localparam int unsigned ROW_W  = WARP_W + REG_W - BANK_W
) (
    input logic clk,
    input logic rst_n,

    input logic [SCHEDS-1:0]                        alloc_valid,
    input logic [SCHEDS-1:0][COLL_W-1:0]            alloc_coll,
    input logic [SCHEDS-1:0][WARP_W-1:0]            alloc_warp,
    input logic [SCHEDS-1:0][ SLOTS-1:0]            alloc_src_en,
    input logic [SCHEDS-1:0][ SLOTS-1:0][REG_W-1:0] alloc_src,
    input logic [SCHEDS-1:0][ SLOTS-1:0]            alloc_fwd,
    input logic [SCHEDS-1:0][ SLOTS-1:0][TAG_W-1:0] alloc_fwd_tag,

    input logic [SCHEDS-1:0]             result_valid,
    input logic [SCHEDS-1:0][ TAG_W-1:0] result_tag,
    input logic [SCHEDS-1:0][DATA_W-1:0] result_data,

    input logic [BANKS-1:0]             rd_en,
    input logic [BANKS-1:0][ ROW_W-1:0] rd_row,
    input logic [BANKS-1:0][DATA_W-1:0] rd_data,

    input logic [COLLS-1:0]                         busy,
    input logic [COLLS-1:0][WARP_W-1:0]             warp,
    input logic [COLLS-1:0]                         conflict,
    input logic [COLLS-1:0]                         ready,
    input logic [COLLS-1:0][ SLOTS-1:0][DATA_W-1:0] operand,
    input logic [COLLS-1:0][ COLLS-1:0]             older,
    input logic [COLLS-1:0]                         take,

    // Internal arbiter and slot state
    input logic [BANKS-1:0][COLLS-1:0] grant,
    input logic [COLLS-1:0][SLOTS-1:0] inflight_q,
    input logic [COLLS-1:0][SLOTS-1:0] arrive
);

  localparam int unsigned PER_SCHED = COLLS / SCHEDS;
  localparam int unsigned WAIT_BOUND = SLOTS * COLLS - 1;
  localparam int unsigned COUNT_W = $clog2(WAIT_BOUND + 2);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reference records
  // ---------------------------------------------------------------------------
  logic [     31:0]                          cycle;
  logic [COLLS-1:0]                          alloc;
  logic [COLLS-1:0][      31:0]              stamp;
  logic [COLLS-1:0][WARP_W-1:0]              rec_warp;
  logic [COLLS-1:0][ SLOTS-1:0]              rec_read;
  logic [COLLS-1:0][ SLOTS-1:0]              rec_fwd;
  logic [COLLS-1:0][ SLOTS-1:0][  REG_W-1:0] rec_src;
  logic [COLLS-1:0][ SLOTS-1:0][  TAG_W-1:0] rec_tag;
  logic [COLLS-1:0][ SLOTS-1:0]              filled;
  logic [COLLS-1:0][ SLOTS-1:0]              unread;
  logic [COLLS-1:0][ SLOTS-1:0][COUNT_W-1:0] wait_count;
  logic [COLLS-1:0][ SLOTS-1:0][ BANK_W-1:0] rec_bank;
  logic [COLLS-1:0][ SLOTS-1:0][  ROW_W-1:0] rec_row;
  logic [COLLS-1:0][ SLOTS-1:0]              served;
  logic [BANKS-1:0][ COLLS-1:0]              useful;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      alloc[c] = alloc_valid[c/PER_SCHED] && alloc_coll[c/PER_SCHED] == COLL_W'(c);
      for (int unsigned k = 0; k < SLOTS; k++) begin
        rec_bank[c][k] = BANK_W'(rec_src[c][k] + REG_W'(rec_warp[c]));
        rec_row[c][k] = {rec_warp[c], rec_src[c][k][REG_W-1:BANK_W]};
        served[c][k]   = unread[c][k] && grant[rec_bank[c][k]][c]
            && rd_row[rec_bank[c][k]] == rec_row[c][k];
      end
    end

    useful = '0;
    for (int unsigned c = 0; c < COLLS; c++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (served[c][k]) useful[rec_bank[c][k]][c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle      <= '0;
      filled     <= '0;
      unread     <= '0;
      wait_count <= '0;
    end else begin
      cycle <= cycle + 1;
      for (int unsigned c = 0; c < COLLS; c++) begin
        if (alloc[c]) begin
          stamp[c]      <= cycle;
          rec_warp[c]   <= alloc_warp[c/PER_SCHED];
          rec_src[c]    <= alloc_src[c/PER_SCHED];
          rec_tag[c]    <= alloc_fwd_tag[c/PER_SCHED];
          rec_read[c]   <= alloc_src_en[c/PER_SCHED] & ~alloc_fwd[c/PER_SCHED];
          rec_fwd[c]    <= alloc_src_en[c/PER_SCHED] & alloc_fwd[c/PER_SCHED];
          unread[c]     <= alloc_src_en[c/PER_SCHED] & ~alloc_fwd[c/PER_SCHED];
          filled[c]     <= '0;
          wait_count[c] <= '0;
        end else begin
          filled[c] <= filled[c] | arrive[c];
          unread[c] <= unread[c] & ~served[c];
          for (int unsigned k = 0; k < SLOTS; k++) begin
            if (unread[c][k] && !served[c][k]) wait_count[c][k] <= wait_count[c][k] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and dispatch handshake
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < SCHEDS; s++) begin : g_sched
    a_alloc_free :
    assert property (alloc_valid[s] |-> !busy[alloc_coll[s]]);
    a_alloc_range :
    assert property (alloc_valid[s] |-> int'(alloc_coll[s]) / PER_SCHED == s);
  end

  for (genvar c = 0; c < COLLS; c++) begin : g_coll
    a_take_ready :
    assert property (take[c] |-> ready[c]);
    a_ready_busy :
    assert property (ready[c] |-> busy[c]);
    a_conflict_busy :
    assert property (conflict[c] |-> busy[c]);
    a_free_after_take :
    assert property (take[c] |=> !busy[c]);

    // Program order within a warp
    for (genvar d = 0; d < COLLS; d++) begin : g_other
      if (d != c) begin : g_pair
        a_warp_order :
        assert property (ready[c] && busy[d] && warp[d] == warp[c] |-> older[c][d]);
        a_age_antisym :
        assert property (busy[c] && busy[d] |-> older[c][d] != older[d][c]);
        a_age_stamp :
        assert property (busy[c] && busy[d] && stamp[c] < stamp[d] |-> older[c][d]);
        if (c / PER_SCHED != d / PER_SCHED) begin : g_tie
          a_age_tie :
          assert property (busy[c] && busy[d] && stamp[c] == stamp[d]
              |-> older[c][d] == (stamp[c][0] == 1'(c / PER_SCHED)));
        end
      end
    end

    // -------------------------------------------------------------------------
    // Operands: each filled exactly once from the right source
    // -------------------------------------------------------------------------
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_no_duplicate :
      assert property (arrive[c][k] |-> !filled[c][k]);
      a_arrive_needed :
      assert property (arrive[c][k] |-> rec_read[c][k] || rec_fwd[c][k]);
      a_none_lost :
      assert property (take[c] && (rec_read[c][k] || rec_fwd[c][k]) |-> filled[c][k] || arrive[c][k]);
      a_read_served :
      assert property (served[c][k] |=> inflight_q[c][k]);
      a_served_read :
      assert property (inflight_q[c][k] |-> $past(served[c][k]));
      a_bank_data :
      assert property (inflight_q[c][k] |-> operand[c][k] === rd_data[rec_bank[c][k]]);
      a_fwd_tag :
      assert property (arrive[c][k] && rec_fwd[c][k] |-> result_valid[c/PER_SCHED]
          && result_tag[c/PER_SCHED] == rec_tag[c][k]
          && operand[c][k] === result_data[c/PER_SCHED]);
      a_operand_stable :
      assert property (busy[c] && filled[c][k] && !alloc[c] |=> $stable(operand[c][k]));
      a_wait_bound :
      assert property (wait_count[c][k] <= COUNT_W'(WAIT_BOUND));
    end
  end

  // ---------------------------------------------------------------------------
  // Bank arbiter
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_grant_onehot :
    assert property ($onehot0(grant[b]));
    a_read_granted :
    assert property (rd_en[b] == |grant[b]);
    for (genvar c = 0; c < COLLS; c++) begin : g_coll
      a_grant_busy :
      assert property (grant[b][c] |-> busy[c]);
      a_grant_useful :
      assert property (grant[b][c] |-> useful[b][c]);
    end
  end

endmodule
