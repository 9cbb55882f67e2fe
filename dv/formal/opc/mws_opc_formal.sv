// =============================================================================
// mws_opc_formal.sv
// Formal harness for the operand collectors
// =============================================================================

module mws_opc_formal #(
    localparam int unsigned WARPS  = 2,
    localparam int unsigned BANKS  = 2,
    localparam int unsigned COLLS  = 3,
    localparam int unsigned SLOTS  = 3,
    localparam int unsigned REG_W  = 2,
    localparam int unsigned TAG_W  = 2,
    localparam int unsigned DATA_W = 4,
    localparam int unsigned WARP_W = 1,
    localparam int unsigned BANK_W = 1,
    localparam int unsigned COLL_W = 2
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic                          reset_request,
    input logic                          alloc_valid,
    input logic                          alloc_meta,
    input logic [COLL_W-1:0]             alloc_coll,
    input logic [WARP_W-1:0]             alloc_warp,
    input logic [ SLOTS-1:0]             alloc_src_en,
    input logic [ SLOTS-1:0][ REG_W-1:0] alloc_src,
    input logic [ SLOTS-1:0]             alloc_fwd,
    input logic [ SLOTS-1:0][ TAG_W-1:0] alloc_fwd_tag,
    input logic                          result_valid,
    input logic [ TAG_W-1:0]             result_tag,
    input logic [DATA_W-1:0]             result_junk,
    input logic [ BANKS-1:0][DATA_W-1:0] read_junk,
    input logic [ COLLS-1:0]             take
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned ROW_W = WARP_W + REG_W - BANK_W;
  localparam int unsigned WAIT_BOUND = SLOTS * COLLS - 1;
  localparam int unsigned AGE_W = 4;

  // Each warp has two rows per bank here, so three collectors can keep a read
  // waiting for at most three cycles, well inside the general bound.
  localparam int unsigned LONGEST_WAIT = 3;

  // Bank data is {0, row, bank} and ALU data is {1, 0, tag}, so every
  // register and every tag carries a distinct value.
  function automatic logic [DATA_W-1:0] bank_value(logic [WARP_W-1:0] w, logic [REG_W-1:0] r);
    return {1'b0, w, r[1], r[0] ^ w};
  endfunction

  function automatic logic [DATA_W-1:0] result_value(logic [TAG_W-1:0] tag);
    return {2'b10, tag};
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Only this register has a known start value, so the design must reach a
  // clean state through its own reset.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [ BANKS-1:0]                         rd_en;
  logic [ BANKS-1:0][ ROW_W-1:0]             rd_row;
  logic [ BANKS-1:0][DATA_W-1:0]             rd_data;
  logic [DATA_W-1:0]                         result_data;
  logic [ COLLS-1:0]                         busy;
  logic [ COLLS-1:0][WARP_W-1:0]             warp;
  logic [ COLLS-1:0]                         meta;
  logic [ COLLS-1:0]                         conflict;
  logic [ COLLS-1:0]                         ready;
  logic [ COLLS-1:0][ SLOTS-1:0][DATA_W-1:0] operand;
  logic [ COLLS-1:0][ COLLS-1:0]             older;

  mws_opc_core #(
      .WARPS (WARPS),
      .BANKS (BANKS),
      .COLLS (COLLS),
      .SCHEDS(1),
      .SLOTS (SLOTS),
      .REG_W (REG_W),
      .DATA_W(DATA_W),
      .TAG_W (TAG_W),
      .META_W(1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_coll   (alloc_coll),
      .alloc_warp   (alloc_warp),
      .alloc_src_en (alloc_src_en),
      .alloc_src    (alloc_src),
      .alloc_fwd    (alloc_fwd),
      .alloc_fwd_tag(alloc_fwd_tag),
      .alloc_meta   (alloc_meta),
      .result_valid (result_valid),
      .result_tag   (result_tag),
      .result_data  (result_data),
      .rd_en        (rd_en),
      .rd_row       (rd_row),
      .rd_data      (rd_data),
      .busy         (busy),
      .warp         (warp),
      .meta         (meta),
      .conflict     (conflict),
      .ready        (ready),
      .operand      (operand),
      .older        (older),
      .take         (take)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Bank model: data only in the cycle after a read, junk otherwise
  logic [BANKS-1:0]            read_q;
  logic [BANKS-1:0][ROW_W-1:0] row_q;

  always_ff @(posedge clk) begin
    read_q <= rd_en;
    row_q  <= rd_row;
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      rd_data[b] = read_q[b] ? {1'b0, row_q[b], BANK_W'(b)} : read_junk[b];
    end
    result_data = result_valid ? result_value(result_tag) : result_junk;
  end

  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || (int'(alloc_coll) < COLLS && !busy[alloc_coll]));
      assume ((take & ~ready) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of every collector
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0]                        sh_busy;
  logic [COLLS-1:0][WARP_W-1:0]            sh_warp;
  logic [COLLS-1:0]                        sh_meta;
  logic [COLLS-1:0][ AGE_W-1:0]            sh_age;
  logic [COLLS-1:0][ SLOTS-1:0]            sh_read;
  logic [COLLS-1:0][ SLOTS-1:0]            sh_fwd;
  logic [COLLS-1:0][ SLOTS-1:0][REG_W-1:0] sh_src;
  logic [COLLS-1:0][ SLOTS-1:0][TAG_W-1:0] sh_tag;
  logic [COLLS-1:0][ SLOTS-1:0]            sh_served;
  logic [COLLS-1:0][ SLOTS-1:0]            sh_filled;

  logic [COLLS-1:0][ SLOTS-1:0]            served_now;
  logic [COLLS-1:0][ SLOTS-1:0]            fwd_now;
  logic [BANKS-1:0][ COLLS-1:0]            useful;

  always_comb begin
    useful = '0;
    for (int unsigned c = 0; c < COLLS; c++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        logic [BANK_W-1:0] bank;
        logic [ ROW_W-1:0] row;
        bank = sh_src[c][k][0] ^ sh_warp[c];
        row = {sh_warp[c], sh_src[c][k][1]};
        served_now[c][k] = sh_busy[c] && sh_read[c][k] && !sh_served[c][k]
            && dut.grant[bank][c] && rd_row[bank] == row;
        fwd_now[c][k] = sh_busy[c] && sh_fwd[c][k] && !sh_filled[c][k]
            && result_valid && result_tag == sh_tag[c][k];
        if (served_now[c][k]) useful[bank][c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_busy   <= '0;
      sh_served <= '0;
      sh_filled <= '0;
    end else begin
      for (int unsigned c = 0; c < COLLS; c++) begin
        if (alloc_valid && alloc_coll == COLL_W'(c)) begin
          sh_busy[c]   <= 1'b1;
          sh_warp[c]   <= alloc_warp;
          sh_meta[c]   <= alloc_meta;
          sh_age[c]    <= '0;
          sh_src[c]    <= alloc_src;
          sh_tag[c]    <= alloc_fwd_tag;
          sh_read[c]   <= alloc_src_en & ~alloc_fwd;
          sh_fwd[c]    <= alloc_src_en & alloc_fwd;
          sh_served[c] <= '0;
          sh_filled[c] <= '0;
        end else if (take[c]) begin
          sh_busy[c] <= 1'b0;
        end else begin
          if (sh_age[c] != '1) sh_age[c] <= sh_age[c] + 1'b1;
          sh_served[c] <= sh_served[c] | served_now[c];
          sh_filled[c] <= sh_filled[c] | dut.arrive[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected readiness
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0] complete;
  logic [COLLS-1:0] blocked;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      complete[c] = sh_busy[c];
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (sh_read[c][k] && !(sh_served[c][k] && (sh_filled[c][k] || dut.arrive[c][k])))
          complete[c] = 1'b0;
        if (sh_fwd[c][k] && !(sh_filled[c][k] || fwd_now[c][k])) complete[c] = 1'b0;
      end
      blocked[c] = 1'b0;
      for (int unsigned d = 0; d < COLLS; d++) begin
        if (d != c && sh_busy[d] && older[d][c] && sh_warp[d] == sh_warp[c]) blocked[c] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int unsigned c = 0; c < COLLS; c++) begin
        assert (busy[c] == sh_busy[c]);
        assert (!busy[c] || (warp[c] == sh_warp[c] && meta[c] == sh_meta[c]));
        assert (!conflict[c] || busy[c]);

        // Ready exactly when complete and no older collector of the warp waits
        assert (ready[c] == (complete[c] && !blocked[c]));

        // Every read is one the collector still needs
        for (int unsigned b = 0; b < BANKS; b++) begin
          assert (!dut.grant[b][c] || useful[b][c]);
        end

        // Filled once, from its read or its forward, within the wait bound
        for (int unsigned k = 0; k < SLOTS; k++) begin
          assert (!dut.arrive[c][k] || !sh_filled[c][k]);
          assert (!dut.arrive[c][k] || sh_read[c][k] || sh_fwd[c][k]);
          assert (!sh_read[c][k] || !dut.arrive[c][k] || sh_served[c][k]);
          assert (!fwd_now[c][k] || dut.arrive[c][k]);
          assert (!sh_busy[c] || !sh_read[c][k] || sh_served[c][k] || served_now[c][k]
              || int'(sh_age[c]) < WAIT_BOUND);
          if (take[c] && sh_read[c][k]) begin
            assert (operand[c][k] == bank_value(sh_warp[c], sh_src[c][k]));
          end
          if (take[c] && sh_fwd[c][k]) begin
            assert (operand[c][k] == result_value(sh_tag[c][k]));
          end
        end

        // Age order matches allocation order
        for (int unsigned d = 0; d < COLLS; d++) begin
          if (d != c && sh_busy[c] && sh_busy[d]) begin
            assert (older[c][d] != older[d][c]);
            if (sh_age[d] > sh_age[c]) assert (older[d][c]);
          end
        end
      end

      for (int unsigned b = 0; b < BANKS; b++) begin
        assert (rd_en[b] == |dut.grant[b]);
        assert ((dut.grant[b] & (dut.grant[b] - 1'b1)) == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int unsigned c = 0; c < COLLS; c++) begin
        cover (take[c] && sh_read[c] == '1);
        cover (take[c] && sh_fwd[c] != '0 && sh_read[c] != '0);
        cover (sh_busy[c] && sh_read[c] != sh_served[c] && sh_age[c] == AGE_W'(LONGEST_WAIT));
        cover (complete[c] && blocked[c]);
      end
    end
  end

endmodule
