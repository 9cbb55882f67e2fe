// =============================================================================
// mws_dispatch_checker.sv
// Assertions for dispatch registers and load tags
// =============================================================================

module mws_dispatch_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_COLL  = 4
) (
    input logic clk,
    input logic rst_n,

    // Collectors
    input logic [NUM_COLL-1:0]               disp_ready,
    input dec_t [NUM_COLL-1:0]               disp_entry,
    input logic [NUM_COLL-1:0][NUM_COLL-1:0] disp_older,
    input logic [NUM_COLL-1:0]               disp_take,

    // Credits
    input logic [NUM_SCHED-1:0]                credit_alu_free,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] credit_alu_free_tag,
    input logic [NUM_SCHED-1:0]                credit_alu_alloc,
    input logic                                credit_sfu_free,
    input logic [SFU_TAG_W-1:0]                credit_sfu_free_tag,
    input logic                                credit_sfu_alloc,

    // Load tags
    input logic [ LOAD_TAGS-1:0]                 tag_busy,
    input logic [ NUM_SCHED-1:0]                 tag_avail,
    input logic [ NUM_SCHED-1:0][LOAD_TAG_W-1:0] tag_offer,
    input logic [ NUM_SCHED-1:0]                 tag_reserve,
    input logic [ NUM_SCHED-1:0][LOAD_TAG_W-1:0] tag_reserved,
    input logic                                  tag_release_valid,
    input logic [LOAD_TAG_W-1:0]                 tag_release,

    // Pipe ports
    input logic [NUM_SCHED-1:0]                alu_req_valid,
    input logic [NUM_SCHED-1:0]                alu_req_ready,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_req_tag,
    input logic [NUM_SCHED-1:0][          7:0] alu_req_op,
    input logic [NUM_SCHED-1:0][   WARP_W-1:0] alu_req_warp,
    input logic [NUM_SCHED-1:0][     WG_W-1:0] alu_req_wg,
    input logic [NUM_SCHED-1:0][   RANK_W-1:0] alu_req_rank,
    input logic [NUM_SCHED-1:0][     PC_W-1:0] alu_req_pc,
    input logic [NUM_SCHED-1:0][NUM_LANES-1:0] alu_req_mask,
    input logic [NUM_SCHED-1:0][    IMM_W-1:0] alu_req_imm,
    input logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_req_a,
    input logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_req_b,
    input logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_req_c,

    input logic                 sfu_req_valid,
    input logic                 sfu_req_ready,
    input logic [SFU_TAG_W-1:0] sfu_req_tag,
    input logic [          7:0] sfu_req_op,
    input logic [   WARP_W-1:0] sfu_req_warp,
    input logic [     PC_W-1:0] sfu_req_pc,
    input logic [NUM_LANES-1:0] sfu_req_mask,
    input logic [    VEC_W-1:0] sfu_req_a,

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

    input logic [NUM_WARPS-1:0] warp_busy,
    input logic [NUM_SCHED-1:0] alu_fire
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(|alu_req_valid) && !sfu_req_valid && !lsu_req_valid)
  else $error("pipe request valid during reset");

  // ---------------------------------------------------------------------------
  // Valid/ready hold
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_alu_port
    a_alu_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_req_valid[s] && !alu_req_ready[s] |=> alu_req_valid[s] &&
        $stable(
        {alu_req_tag[s], alu_req_op[s], alu_req_warp[s], alu_req_wg[s],
                 alu_req_rank[s], alu_req_pc[s], alu_req_mask[s], alu_req_imm[s],
                 alu_req_a[s], alu_req_b[s], alu_req_c[s]}
    ))
    else $error("ALU port %0d dropped or changed a pending request", s);

    a_alu_fire :
    assert property (@(posedge clk) alu_fire[s] == (alu_req_valid[s] && alu_req_ready[s]))
    else $error("alu_fire[%0d] does not match the transfer", s);

    a_alu_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_req_valid[s] |-> warp_busy[alu_req_warp[s]])
    else $error("ALU register holds warp %0d but warp_busy is low", alu_req_warp[s]);

    a_alu_credit :
    assert property (@(posedge clk) disable iff (!rst_n) credit_alu_alloc[s] |-> credit_alu_free[s])
    else $error("ALU port %0d loaded without a free result entry", s);

    a_alu_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_alu_alloc[s] |=> alu_req_valid[s] && (alu_req_tag[s] == $past(
        credit_alu_free_tag[s]
    )))
    else $error("ALU port %0d request does not carry its reserved tag", s);
  end

  a_sfu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfu_req_valid && !sfu_req_ready |=> sfu_req_valid &&
      $stable(
      {sfu_req_tag, sfu_req_op, sfu_req_warp, sfu_req_pc, sfu_req_mask, sfu_req_a}
  ))
  else $error("SFU port dropped or changed a pending request");

  a_lsu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_req_valid && !lsu_req_ready |=> lsu_req_valid &&
      $stable(
      {lsu_req_store, lsu_req_tag, lsu_req_warp, lsu_req_pc, lsu_req_mask,
               lsu_req_imm, lsu_req_addr, lsu_req_data}
  ))
  else $error("LSU port dropped or changed a pending request");

  a_sfu_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_sfu_alloc |-> credit_sfu_free)
  else $error("SFU register loaded without a free result entry");

  a_sfu_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_sfu_alloc |=> sfu_req_valid && (sfu_req_tag == $past(
      credit_sfu_free_tag
  )))
  else $error("SFU request does not carry its reserved tag");

  a_sfu_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sfu_req_valid |-> warp_busy[sfu_req_warp])
  else $error("SFU register holds warp %0d but warp_busy is low", sfu_req_warp);

  a_lsu_busy :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_req_valid |-> warp_busy[lsu_req_warp])
  else $error("LSU register holds warp %0d but warp_busy is low", lsu_req_warp);

  // ---------------------------------------------------------------------------
  // Collector takes
  // ---------------------------------------------------------------------------
  logic [NUM_COLL-1:0] alu_coll;
  logic [NUM_COLL-1:0] sfu_coll;
  logic [NUM_COLL-1:0] lsu_coll;

  always_comb begin
    for (int c = 0; c < NUM_COLL; c++) begin
      alu_coll[c] = disp_entry[c].pipe == PIPE_ALU;
      sfu_coll[c] = disp_entry[c].pipe == PIPE_SFU;
      lsu_coll[c] = disp_entry[c].pipe == PIPE_LSU;
    end
  end

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (disp_take & ~disp_ready) == '0)
  else $error("collector taken while not ready");

  a_take_sfu :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      disp_take & sfu_coll
  ) && ((|(disp_take & sfu_coll)) == credit_sfu_alloc))
  else $error("SFU takes do not match the SFU register load");

  a_take_lsu :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(disp_take & lsu_coll))
  else $error("more than one collector taken for the LSU");

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_alu_take
    localparam logic [NUM_COLL-1:0] OWN = ((NUM_COLL'(1) << COLL_PER_SCHED) - 1) << (s * COLL_PER_SCHED);

    a_take_alu :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        disp_take & alu_coll & OWN
    ) && ((|(disp_take & alu_coll & OWN)) == credit_alu_alloc[s]))
    else $error("ALU port %0d takes do not match its register load", s);
  end

  // Oldest first: no ready collector of the same pipe port is older than a taken one
  for (genvar c = 0; c < NUM_COLL; c++) begin : g_oldest
    for (genvar d = 0; d < NUM_COLL; d++) begin : g_other
      if (c != d) begin : g_pair
        localparam bit SAME_SCHED = (c / COLL_PER_SCHED) == (d / COLL_PER_SCHED);

        a_oldest :
        assert property (@(posedge clk) disable iff (!rst_n)
            disp_take[c] && disp_ready[d] && disp_older[d][c] &&
            (disp_entry[d].pipe == disp_entry[c].pipe) |->
            (disp_entry[c].pipe == PIPE_ALU) && !SAME_SCHED)
        else $error("collector %0d dispatched ahead of older collector %0d", c, d);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load tags
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_tag_sched
    a_offer_free :
    assert property (@(posedge clk) disable iff (!rst_n) tag_avail[s] |-> !tag_busy[tag_offer[s]])
    else $error("scheduler %0d offered busy load tag %0d", s, tag_offer[s]);

    a_reserve_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_reserve[s] |-> !tag_busy[tag_reserved[s]])
    else $error("load issued with busy tag %0d", tag_reserved[s]);
  end

  if (NUM_SCHED == 2) begin : g_distinct
    a_offer_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_avail[0] && tag_avail[1] |-> tag_offer[0] != tag_offer[1])
    else $error("both schedulers offered load tag %0d", tag_offer[0]);

    a_reserve_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_reserve[0] && tag_reserve[1] |-> tag_reserved[0] != tag_reserved[1])
    else $error("both schedulers reserved load tag %0d", tag_reserved[0]);
  end

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tag_release_valid |-> tag_busy[tag_release])
  else $error("release of free load tag %0d", tag_release);

  // A load leaves for the LSU once per reservation and is answered once
  logic [LOAD_TAGS-1:0] in_flight_q;
  logic                 load_fire;

  assign load_fire = lsu_req_valid && lsu_req_ready && !lsu_req_store;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int t = 0; t < LOAD_TAGS; t++) begin
        if (load_fire && (lsu_req_tag == LOAD_TAG_W'(t))) begin
          in_flight_q[t] <= 1'b1;
        end else if (tag_release_valid && (tag_release == LOAD_TAG_W'(t))) begin
          in_flight_q[t] <= 1'b0;
        end
      end
    end
  end

  a_load_tag_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_fire |-> tag_busy[lsu_req_tag] && !in_flight_q[lsu_req_tag])
  else $error("load sent with tag %0d that is free or already in flight", lsu_req_tag);

  a_release_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_release_valid |-> in_flight_q[tag_release])
  else $error("response for load tag %0d that was never sent", tag_release);

endmodule
