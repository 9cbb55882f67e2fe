// =============================================================================
// mws_writeback_checker.sv
// Assertions for result buffers and bank writes
// =============================================================================

module mws_writeback_checker
  import mws_pkg::*;
#(
    parameter  int unsigned NUM_SCHED   = 1,
    parameter  int unsigned NUM_BANKS   = 4,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned SFU_BASE    = ALU_TAGS * NUM_SCHED,
    localparam int unsigned LSU_BASE    = SFU_BASE + SFU_TAGS,
    localparam int unsigned NUM_ENTRIES = LSU_BASE + LSU_RESULTS
) (
    input logic clk,
    input logic rst_n,

    // Pipe results
    input logic [ NUM_SCHED-1:0]                alu_rsp_valid,
    input logic [ NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_rsp_tag,
    input logic                                 sfu_rsp_valid,
    input logic                                 sfu_rsp_ready,
    input logic [ SFU_TAG_W-1:0]                sfu_rsp_tag,
    input logic [     VEC_W-1:0]                sfu_rsp_data,
    input logic                                 lsu_rsp_valid,
    input logic                                 lsu_rsp_ready,
    input logic [LOAD_TAG_W-1:0]                lsu_rsp_tag,
    input logic [     VEC_W-1:0]                lsu_rsp_data,
    input logic                                 lsu_rsp_error,
    input logic [ NUM_SCHED-1:0][    VEC_W-1:0] alu_rsp_data,

    // Mask of the responding load
    mws_ldtag_if.writeback ldtag,

    // Buffer state
    input logic [NUM_ENTRIES-1:0]                  waiting_q,
    input logic [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_due,
    input logic [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_reserved_q,
    input logic [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_pred_q,
    input logic [   SFU_TAGS-1:0]                  sfu_reserved_q,
    input logic [NUM_ENTRIES-1:0]                  arrive,
    input logic [NUM_ENTRIES-1:0]                  grant,
    input logic [  NUM_BANKS-1:0][NUM_ENTRIES-1:0] bank_grant,
    input logic [NUM_ENTRIES-1:0][     BANK_W-1:0] entry_bank,
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older,

    // Credits and outputs
    input logic [NUM_SCHED-1:0]                credit_alu_alloc,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] credit_alu_free_tag,
    input logic                                credit_sfu_alloc,
    input logic [SFU_TAG_W-1:0]                credit_sfu_free_tag,
    input logic [NUM_SCHED-1:0][ ALU_TAGS-1:0] fwd_ok,
    input logic [NUM_BANKS-1:0]                wr_en,
    input logic [NUM_BANKS-1:0][    VEC_W-1:0] wr_data,
    input logic [  NUM_BANKS:0]                vclr_valid,
    input logic                                lderr_valid
);

  // ---------------------------------------------------------------------------
  // Reset and response ports
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sfu_rsp_ready && !lsu_rsp_ready)
  else $error("response ready during reset");

  a_sfu_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfu_rsp_valid && !sfu_rsp_ready |=> sfu_rsp_valid && $stable(
      {sfu_rsp_tag, sfu_rsp_data}
  ))
  else $error("SFU dropped or changed a pending response");

  a_lsu_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_rsp_valid && !lsu_rsp_ready |=> lsu_rsp_valid &&
      $stable(
      {lsu_rsp_tag, lsu_rsp_data, lsu_rsp_error}
  ))
  else $error("LSU dropped or changed a pending response");

  // The ALU has no ready, so every result must find its entry reserved and empty
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_alu
    a_alu_rsp_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_rsp_valid[s] |-> alu_reserved_q[s][alu_rsp_tag[s]] &&
        !waiting_q[s*ALU_TAGS+32'(alu_rsp_tag[s])])
    else $error("ALU port %0d result for tag %0d found no reserved entry", s, alu_rsp_tag[s]);

    a_alu_rsp_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_due[s] == (alu_rsp_valid[s] ? ALU_TAGS'(1) << alu_rsp_tag[s] : '0))
    else
      $error(
          "ALU port %0d result (valid %0b, tag %0d) not %0d cycles after its request, expected %b",
          s,
          alu_rsp_valid[s],
          alu_rsp_tag[s],
          ALU_LATENCY,
          alu_due[s]
      );

    a_alu_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_alu_alloc[s] |-> !alu_reserved_q[s][credit_alu_free_tag[s]])
    else $error("ALU port %0d reserved a busy entry", s);

    for (genvar e = 0; e < ALU_TAGS; e++) begin : g_entry
      a_fwd_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          fwd_ok[s][e] |-> alu_reserved_q[s][e] && !waiting_q[s*ALU_TAGS+e])
      else $error("forwarding offered from ALU entry %0d.%0d without pending data", s, e);
    end
  end

  a_sfu_rsp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfu_rsp_valid |-> sfu_reserved_q[sfu_rsp_tag] && !waiting_q[SFU_BASE+32'(sfu_rsp_tag)])
  else $error("SFU result for tag %0d found no reserved entry", sfu_rsp_tag);

  a_sfu_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_sfu_alloc |-> !sfu_reserved_q[credit_sfu_free_tag])
  else $error("SFU reserved a busy entry");

  a_lderr_release :
  assert property (@(posedge clk) disable iff (!rst_n) vclr_valid[NUM_BANKS] == lderr_valid)
  else $error("failed load without its pending release");

  a_lderr_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      lderr_valid |-> !(|arrive[LSU_BASE+:LSU_RESULTS]))
  else $error("failed load took a result entry");

  // ---------------------------------------------------------------------------
  // Write arbitration
  // ---------------------------------------------------------------------------
  a_grant_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~waiting_q) == '0)
  else $error("write granted to an empty entry");

  a_sfu_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[SFU_BASE+:SFU_TAGS]))
  else $error("SFU buffer wrote more than one entry");

  a_lsu_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[LSU_BASE+:LSU_RESULTS]))
  else $error("LSU buffer wrote more than one entry");

  a_release_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) vclr_valid[NUM_BANKS-1:0] == wr_en)
  else $error("bank write without its pending release");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_bank_single :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[b]))
    else $error("bank %0d granted more than one entry", b);
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_age
    for (genvar j = i + 1; j < NUM_ENTRIES; j++) begin : g_pair
      a_age_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_q[i] && waiting_q[j] |-> older[i][j] != older[j][i])
      else $error("entries %0d and %0d have no arrival order", i, j);
    end
  end

  // ---------------------------------------------------------------------------
  // Bounded write wait
  // ---------------------------------------------------------------------------
  // Every cycle an entry waits, an older entry is written: an ALU entry loses
  // only to an older entry of its bank, an SFU or LSU entry also waits behind
  // older entries of its own buffer, which may lose on other banks. The bound
  // is taken in the first waiting cycle, when no younger entry can overtake.
  localparam int unsigned COUNT_W = $clog2(NUM_ENTRIES + 1);

  logic [NUM_ENTRIES-1:0]              fresh_q;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] ahead;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] bound_q;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] waited_q;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] bound;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] waited;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      ahead[i] = '0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if ((i != j) && waiting_q[j] && older[i][j] &&
            ((i >= SFU_BASE) || (entry_bank[j] == entry_bank[i]))) begin
          ahead[i] = ahead[i] + 1'b1;
        end
      end
      bound[i]  = fresh_q[i] ? ahead[i] : bound_q[i];
      waited[i] = fresh_q[i] ? '0 : waited_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q  <= '0;
      bound_q  <= '0;
      waited_q <= '0;
    end else begin
      fresh_q <= arrive;
      bound_q <= bound;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        waited_q[i] <= waited[i] + COUNT_W'(waiting_q[i] && !grant[i]);
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_wait
    a_write_wait :
    assert property (@(posedge clk) disable iff (!rst_n) waiting_q[i] |-> waited[i] <= bound[i])
    else $error("entry %0d waited %0d cycles with %0d older entries ahead", i, waited[i], bound[i]);
  end

  // ---------------------------------------------------------------------------
  // Results kept and written once
  // ---------------------------------------------------------------------------
  // The shadow takes every result from the pipe ports and keeps it until the
  // bank write of its entry. Arrival order is kept as in the arbiter, lower
  // entry first within one cycle. Ready is compared with rst_n included,
  // because the disable sees the new reset value at the first edge out of
  // reset while the ready is sampled from the reset cycle.
  localparam int unsigned WRITE_BOUND = NUM_ENTRIES;

  logic [NUM_ENTRIES-1:0]                  held_q;
  logic [NUM_ENTRIES-1:0][      VEC_W-1:0] value_q;
  logic [LSU_RESULTS-1:0][  NUM_LANES-1:0] lsu_lanes_q;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] before_q;
  logic [NUM_ENTRIES-1:0][    COUNT_W-1:0] age_q;
  logic [NUM_ENTRIES-1:0]                  taken;
  logic [NUM_ENTRIES-1:0]                  offered;
  logic [NUM_ENTRIES-1:0]                  passed;
  logic                                    lsu_fill;

  assign lsu_fill = lsu_rsp_valid && lsu_rsp_ready && !lsu_rsp_error;

  always_comb begin
    taken = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (alu_rsp_valid[s] && !alu_pred_q[s][alu_rsp_tag[s]]) begin
        taken[s*ALU_TAGS+32'(alu_rsp_tag[s])] = 1'b1;
      end
    end
    if (sfu_rsp_valid && sfu_rsp_ready) begin
      taken[SFU_BASE+32'(sfu_rsp_tag)] = 1'b1;
    end
    taken[LSU_BASE+:LSU_RESULTS] = arrive[LSU_BASE+:LSU_RESULTS];
  end

  // An SFU or LSU buffer offers only its oldest held entry, an ALU entry is
  // always offered. A written entry must be offered with no offered entry of
  // its bank before it.
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      offered[i] = held_q[i];
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if ((j != i) && held_q[j] && before_q[i][j] && (i >= SFU_BASE) && (j >= SFU_BASE) &&
            ((i >= LSU_BASE) == (j >= LSU_BASE))) begin
          offered[i] = 1'b0;
        end
      end
    end
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      passed[i] = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if ((j != i) && grant[i] && offered[j] && before_q[i][j] &&
            (entry_bank[j] == entry_bank[i])) begin
          passed[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q   <= '0;
      before_q <= '0;
      age_q    <= '0;
    end else begin
      held_q <= (held_q & ~grant) | taken;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (taken[i]) begin
          age_q[i] <= '0;
          for (int j = 0; j < NUM_ENTRIES; j++) begin
            before_q[i][j] <= (j != i) && ((held_q[j] && !grant[j]) || (taken[j] && (j < i)));
            if (!taken[j]) begin
              before_q[j][i] <= 1'b0;
            end
          end
        end else if (held_q[i] && !grant[i] && (age_q[i] != '1)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int e = 0; e < ALU_TAGS; e++) begin
        if (taken[s*ALU_TAGS+e]) begin
          value_q[s*ALU_TAGS+e] <= alu_rsp_data[s];
        end
      end
    end
    for (int k = 0; k < SFU_TAGS; k++) begin
      if (taken[SFU_BASE+k]) begin
        value_q[SFU_BASE+k] <= sfu_rsp_data;
      end
    end
    for (int k = 0; k < LSU_RESULTS; k++) begin
      if (taken[LSU_BASE+k]) begin
        value_q[LSU_BASE+k] <= lsu_rsp_data;
        lsu_lanes_q[k]      <= ldtag.lookup_mask;
      end
    end
  end

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_alu_taken
    a_alu_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_rsp_valid[s] |-> arrive[s*ALU_TAGS+32'(alu_rsp_tag[s])] == !alu_pred_q[s][alu_rsp_tag[s]])
    else $error("ALU port %0d result for tag %0d was not taken", s, alu_rsp_tag[s]);
  end

  a_taken_arrive :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken[LSU_BASE-1:0] == arrive[LSU_BASE-1:0] &&
      $onehot0(
      arrive[LSU_BASE+:LSU_RESULTS]
  ) && lsu_fill == |arrive[LSU_BASE+:LSU_RESULTS])
  else $error("results taken %h, entries filled %h", taken, arrive);

  a_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (taken & held_q) == '0)
  else $error("result overwrote entries %h before their write", taken & held_q);

  a_held_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q == held_q && (grant & ~held_q) == '0)
  else $error("entries waiting %h, granted %h, results held %h", waiting_q, grant, held_q);

  a_lsu_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_rsp_ready == (rst_n && !(&held_q[LSU_BASE+:LSU_RESULTS])))
  else
    $error("LSU ready %0b with LSU entries %b held", lsu_rsp_ready, held_q[LSU_BASE+:LSU_RESULTS]);

  // Load data outside the mask of its load is don't care and may be unknown,
  // so an LSU entry is compared on the lanes of that mask only. ALU and SFU
  // results are compared whole.
  logic [NUM_ENTRIES-1:0][VEC_W-1:0] value_care;

  always_comb begin
    value_care = '1;
    for (int k = 0; k < LSU_RESULTS; k++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        value_care[LSU_BASE+k][lane*LANE_W+:LANE_W] = {LANE_W{lsu_lanes_q[k][lane]}};
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_value
    for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
      a_write_value :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_grant[b][i] |-> ((wr_data[b] ^ value_q[i]) & value_care[i]) == '0)
      else $error("bank %0d write from entry %0d does not carry its result", b, i);
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_order
    a_write_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] |-> offered[i] && !passed[i])
    else $error("entry %0d written ahead of an older offered entry of bank %0d", i, entry_bank[i]);

    a_write_offered :
    assert property (@(posedge clk) disable iff (!rst_n) offered[i] |-> wr_en[entry_bank[i]])
    else $error("bank %0d idle while entry %0d is offered", entry_bank[i], i);

    a_write_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[i] |-> 32'(age_q[i]) < WRITE_BOUND)
    else $error("entry %0d waited %0d cycles for its bank write", i, age_q[i]);
  end

endmodule
