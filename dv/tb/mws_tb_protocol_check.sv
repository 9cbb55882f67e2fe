// =============================================================================
// mws_tb_protocol_check.sv
// Port handshake and ordering assertions
// =============================================================================

module mws_tb_protocol_check
  import mws_pkg::*;
#(
    parameter int unsigned NUM_ALU = 1
) (
    input logic clk,
    input logic rst_n,

    input logic launch_ready,

    input logic            done_valid,
    input logic            done_ready,
    input logic [WG_W-1:0] done_wg,
    input logic            done_fault,

    input logic              ic_req_valid,
    input logic              ic_req_ready,
    input logic [  PC_W-1:0] ic_req_addr,
    input logic [WARP_W-1:0] ic_req_warp,
    input logic              ic_rsp_valid,
    input logic [WARP_W-1:0] ic_rsp_warp,

    input logic [NUM_ALU-1:0]                alu_req_valid,
    input logic [NUM_ALU-1:0]                alu_req_ready,
    input logic [NUM_ALU-1:0][ALU_TAG_W-1:0] alu_req_tag,
    input logic [NUM_ALU-1:0][          7:0] alu_req_op,
    input logic [NUM_ALU-1:0][   WARP_W-1:0] alu_req_warp,
    input logic [NUM_ALU-1:0][     WG_W-1:0] alu_req_wg,
    input logic [NUM_ALU-1:0][   RANK_W-1:0] alu_req_rank,
    input logic [NUM_ALU-1:0][     PC_W-1:0] alu_req_pc,
    input logic [NUM_ALU-1:0][NUM_LANES-1:0] alu_req_mask,
    input logic [NUM_ALU-1:0][    IMM_W-1:0] alu_req_imm,
    input logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_a,
    input logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_b,
    input logic [NUM_ALU-1:0][    VEC_W-1:0] alu_req_c,
    input logic [NUM_ALU-1:0]                alu_rsp_valid,
    input logic [NUM_ALU-1:0][ALU_TAG_W-1:0] alu_rsp_tag,

    input logic                 sfu_req_valid,
    input logic                 sfu_req_ready,
    input logic [SFU_TAG_W-1:0] sfu_req_tag,
    input logic [          7:0] sfu_req_op,
    input logic [   WARP_W-1:0] sfu_req_warp,
    input logic [     PC_W-1:0] sfu_req_pc,
    input logic [NUM_LANES-1:0] sfu_req_mask,
    input logic [    VEC_W-1:0] sfu_req_a,
    input logic                 sfu_rsp_valid,
    input logic                 sfu_rsp_ready,
    input logic [SFU_TAG_W-1:0] sfu_rsp_tag,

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
    input logic                  lsu_rsp_valid,
    input logic                  lsu_rsp_ready,
    input logic [LOAD_TAG_W-1:0] lsu_rsp_tag,

    input logic apb_pready,

    output int errors
);

  initial errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR protocol: %s at %0t", message, $time);
  endfunction

  // ---------------------------------------------------------------------------
  // Outstanding bookkeeping
  // ---------------------------------------------------------------------------
  // A tag or warp freed by a response may be taken again in the same cycle.
  logic [NUM_WARPS-1:0]               fetch_outstanding;
  logic [LOAD_TAGS-1:0]               load_outstanding;
  logic [ SFU_TAGS-1:0]               sfu_outstanding;
  logic [  NUM_ALU-1:0][ALU_TAGS-1:0] alu_outstanding;

  logic                               fetch_fire;
  logic                               load_fire;
  logic                               load_return;
  logic                               sfu_fire;
  logic                               sfu_return;
  logic [  NUM_ALU-1:0]               alu_fire;

  logic                               fetch_twice;
  logic                               load_tag_reused;
  logic                               sfu_tag_reused;
  logic [  NUM_ALU-1:0]               alu_tag_reused;

  assign fetch_fire = ic_req_valid && ic_req_ready;
  assign load_fire = lsu_req_valid && lsu_req_ready && !lsu_req_store;
  assign load_return = lsu_rsp_valid && lsu_rsp_ready;
  assign sfu_fire = sfu_req_valid && sfu_req_ready;
  assign sfu_return = sfu_rsp_valid && sfu_rsp_ready;
  assign alu_fire = alu_req_valid & alu_req_ready;

  assign fetch_twice = fetch_fire && fetch_outstanding[ic_req_warp] &&
      !(ic_rsp_valid && ic_rsp_warp == ic_req_warp);
  assign load_tag_reused = load_fire && load_outstanding[lsu_req_tag] &&
      !(load_return && lsu_rsp_tag == lsu_req_tag);
  assign sfu_tag_reused = sfu_fire && sfu_outstanding[sfu_req_tag] &&
      !(sfu_return && sfu_rsp_tag == sfu_req_tag);

  for (genvar port = 0; port < NUM_ALU; port++) begin : g_alu_reuse
    assign alu_tag_reused[port] = alu_fire[port] &&
        alu_outstanding[port][alu_req_tag[port]] &&
        !(alu_rsp_valid[port] && alu_rsp_tag[port] == alu_req_tag[port]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_outstanding <= '0;
      load_outstanding  <= '0;
      sfu_outstanding   <= '0;
      alu_outstanding   <= '0;
    end else begin
      logic [NUM_WARPS-1:0]               fetch_next;
      logic [LOAD_TAGS-1:0]               load_next;
      logic [ SFU_TAGS-1:0]               sfu_next;
      logic [  NUM_ALU-1:0][ALU_TAGS-1:0] alu_next;

      fetch_next = fetch_outstanding;
      if (ic_rsp_valid) fetch_next[ic_rsp_warp] = 1'b0;
      if (fetch_fire) fetch_next[ic_req_warp] = 1'b1;
      fetch_outstanding <= fetch_next;

      load_next = load_outstanding;
      if (load_return) load_next[lsu_rsp_tag] = 1'b0;
      if (load_fire) load_next[lsu_req_tag] = 1'b1;
      load_outstanding <= load_next;

      sfu_next = sfu_outstanding;
      if (sfu_return) sfu_next[sfu_rsp_tag] = 1'b0;
      if (sfu_fire) sfu_next[sfu_req_tag] = 1'b1;
      sfu_outstanding <= sfu_next;

      alu_next = alu_outstanding;
      for (int port = 0; port < NUM_ALU; port++) begin
        if (alu_rsp_valid[port]) alu_next[port][alu_rsp_tag[port]] = 1'b0;
        if (alu_fire[port]) alu_next[port][alu_req_tag[port]] = 1'b1;
      end
      alu_outstanding <= alu_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet outputs during reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !(launch_ready || done_valid || ic_req_valid || (|alu_req_valid) ||
                   sfu_req_valid || sfu_rsp_ready || lsu_req_valid || lsu_rsp_ready ||
                   apb_pready))
  else fail("valid or ready output high during reset");

  // ---------------------------------------------------------------------------
  // Valid held with stable payload until ready
  // ---------------------------------------------------------------------------
  property p_held(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_done_held :
  assert property (p_held(done_valid, done_ready, {done_wg, done_fault}))
  else fail("done payload changed or valid dropped before ready");

  a_fetch_held :
  assert property (p_held(ic_req_valid, ic_req_ready, {ic_req_addr, ic_req_warp}))
  else fail("instruction fetch changed or dropped before ready");

  a_sfu_held :
  assert property (p_held(
      sfu_req_valid,
      sfu_req_ready,
      {
        sfu_req_tag, sfu_req_op, sfu_req_warp, sfu_req_pc, sfu_req_mask, sfu_req_a
      }
  ))
  else fail("SFU request changed or dropped before ready");

  a_lsu_held :
  assert property (p_held(
      lsu_req_valid,
      lsu_req_ready,
      {
        lsu_req_store,
        lsu_req_tag,
        lsu_req_warp,
        lsu_req_pc,
        lsu_req_mask,
        lsu_req_imm,
        lsu_req_addr,
        lsu_req_data
      }
  ))
  else fail("LSU request changed or dropped before ready");

  for (genvar port = 0; port < NUM_ALU; port++) begin : g_alu
    a_alu_held :
    assert property (p_held(
        alu_req_valid[port],
        alu_req_ready[port],
        {
          alu_req_tag[port],
          alu_req_op[port],
          alu_req_warp[port],
          alu_req_wg[port],
          alu_req_rank[port],
          alu_req_pc[port],
          alu_req_mask[port],
          alu_req_imm[port],
          alu_req_a[port],
          alu_req_b[port],
          alu_req_c[port]
        }
    ))
    else fail($sformatf("ALU %0d request changed or dropped before ready", port));

    // Environment own check: result exactly ALU_LATENCY edges after the transfer
    a_alu_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        alu_fire[port] |-> ##ALU_LATENCY alu_rsp_valid[port] &&
                                         alu_rsp_tag[port] == $past(
        alu_req_tag[port], ALU_LATENCY
    ))
    else fail($sformatf("ALU %0d result not %0d cycles after its request", port, ALU_LATENCY));

    a_alu_unsolicited :
    assert property (@(posedge clk) disable iff (!rst_n) alu_rsp_valid[port] |-> $past(
        alu_fire[port], ALU_LATENCY
    ))
    else fail($sformatf("ALU %0d result without a request", port));

    a_alu_tag_reuse :
    assert property (@(posedge clk) disable iff (!rst_n) !alu_tag_reused[port])
    else fail($sformatf("ALU %0d tag %0d reused while outstanding", port, alu_req_tag[port]));
  end

  // ---------------------------------------------------------------------------
  // Fetch, load tags and SFU
  // ---------------------------------------------------------------------------
  a_fetch_pair :
  assert property (@(posedge clk) disable iff (!rst_n) ic_req_valid |-> !ic_req_addr[0])
  else fail("instruction fetch address is odd");

  a_fetch_once :
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_twice)
  else fail($sformatf("second fetch outstanding for warp %0d", ic_req_warp));

  a_load_tag_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) !load_tag_reused)
  else fail($sformatf("load tag %0d reused while outstanding", lsu_req_tag));

  a_sfu_tag_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) !sfu_tag_reused)
  else fail($sformatf("SFU tag %0d reused while outstanding", sfu_req_tag));

  // Environment own check: the SFU takes one request per interval
  a_sfu_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfu_fire |=> !sfu_req_ready [* (SFU_INTERVAL - 1)])
  else fail("SFU ready within its interval");

endmodule
