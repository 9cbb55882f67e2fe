// =============================================================================
// mws_csr.sv
// APB4 registers, fault queue head and counters
// =============================================================================

module mws_csr
  import mws_pkg::*;
#(
    parameter variant_e    VARIANT   = VARIANT_A,
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_COLL  = 4
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    // The map ignores pprot and address bits [1:0]
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Interrupt
    output logic irq,

    // Block status and events
           mws_fault_if.csr                  fault,
           mws_warp_if.sink                  warps,
           mws_pool_if.sink                  pool,
           mws_issue_if.sink                 issue,
    input  logic             [NUM_SCHED-1:0] alu_fire,
    output logic                             issue_en
);

  localparam int unsigned HOLD_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned SCHED_W = (NUM_SCHED > 1) ? $clog2(NUM_SCHED) : 1;

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WARP_OCCUPIED = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_WARP_ACTIVE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_WARP_BARRIER = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_WARP_HALTED = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_INFO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_PC = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_MASK = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_POP = 12'h02C;
  localparam logic [3:0] COUNTER_PAGE = 4'h1;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D57_5301;
  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {
    9'd0, 5'(NUM_LANES), 6'(NUM_WARPS), 4'(NUM_COLL), 4'(NUM_BANKS), 2'd0, 2'(NUM_SCHED)
  };

  localparam int unsigned CTRL_ISSUE_EN = 0;
  localparam int unsigned CTRL_IRQ_EN = 1;
  localparam int unsigned CTRL_CNT_FREEZE = 2;
  localparam int unsigned CTRL_CNT_CLEAR = 3;

  localparam int unsigned VARIANT_SCHED = variant_schedulers(VARIANT);
  localparam int unsigned VARIANT_BANKS = variant_banks(VARIANT);

  if (NUM_SCHED != VARIANT_SCHED || NUM_BANKS != VARIANT_BANKS) begin : g_bad_variant
    $error("mws_csr: NUM_SCHED and NUM_BANKS do not match the variant");
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================
  typedef enum logic [3:0] {
    SEL_NONE          = 4'd0,
    SEL_ID            = 4'd1,
    SEL_CONFIG        = 4'd2,
    SEL_CTRL          = 4'd3,
    SEL_STATUS        = 4'd4,
    SEL_WARP_OCCUPIED = 4'd5,
    SEL_WARP_ACTIVE   = 4'd6,
    SEL_WARP_BARRIER  = 4'd7,
    SEL_WARP_HALTED   = 4'd8,
    SEL_FAULT_INFO    = 4'd9,
    SEL_FAULT_PC      = 4'd10,
    SEL_FAULT_MASK    = 4'd11,
    SEL_FAULT_POP     = 4'd12,
    SEL_COUNTER       = 4'd13
  } select_e;

  logic                                                      setup;
  logic    [APB_ADDR_W-1:0]                                  address;
  select_e                                                   select;
  logic                                                      counter_hit;
  logic    [   SCHED_W-1:0]                                  counter_sched;
  logic    [   INDEX_W-1:0]                                  counter_index;

  select_e                                                   select_q;
  logic    [   SCHED_W-1:0]                                  counter_sched_q;
  logic    [   INDEX_W-1:0]                                  counter_index_q;
  logic                                                      counter_high_q;

  logic                                                      access;
  logic                                                      write_ok;
  logic                                                      read_ok;
  logic                                                      mapped;
  logic                                                      read_only;
  logic                                                      error;
  logic    [APB_DATA_W-1:0]                                  read_data;

  logic                                                      ctrl_issue_en;
  logic                                                      ctrl_irq_en;
  logic                                                      ctrl_freeze;
  logic                                                      counter_clear;

  logic    [ NUM_SCHED-1:0][NUM_COUNTERS-1:0][COUNTER_W-1:0] count_value;
  logic    [ NUM_SCHED-1:0][NUM_COUNTERS-1:0][   HOLD_W-1:0] count_hold;

  assign setup   = apb_psel && !apb_penable;
  assign address = {apb_paddr[APB_ADDR_W-1:2], 2'b00};

  if (NUM_SCHED > 1) begin : g_sched_field
    assign counter_sched = apb_paddr[7:7];
  end else begin : g_sched_zero
    assign counter_sched = 1'b0;
  end

  assign counter_index = apb_paddr[6:3];
  assign counter_hit   = (apb_paddr[APB_ADDR_W-1:8] == COUNTER_PAGE)
                         && (32'(apb_paddr[7]) < NUM_SCHED)
                         && (32'(counter_index) < NUM_COUNTERS);

  always_comb begin
    unique case (address)
      ADDR_ID:            select = SEL_ID;
      ADDR_CONFIG:        select = SEL_CONFIG;
      ADDR_CTRL:          select = SEL_CTRL;
      ADDR_STATUS:        select = SEL_STATUS;
      ADDR_WARP_OCCUPIED: select = SEL_WARP_OCCUPIED;
      ADDR_WARP_ACTIVE:   select = SEL_WARP_ACTIVE;
      ADDR_WARP_BARRIER:  select = SEL_WARP_BARRIER;
      ADDR_WARP_HALTED:   select = SEL_WARP_HALTED;
      ADDR_FAULT_INFO:    select = SEL_FAULT_INFO;
      ADDR_FAULT_PC:      select = SEL_FAULT_PC;
      ADDR_FAULT_MASK:    select = SEL_FAULT_MASK;
      ADDR_FAULT_POP:     select = SEL_FAULT_POP;
      default:            select = counter_hit ? SEL_COUNTER : SEL_NONE;
    endcase
  end

  // The address is held from the setup phase, so it is decoded there and the
  // access phase uses the registered result. A setup phase in a reset cycle
  // is still decoded, because its access can complete in the first cycle
  // after reset.
  always_ff @(posedge clk) begin
    if (setup) begin
      select_q        <= select;
      counter_sched_q <= counter_sched;
      counter_index_q <= counter_index;
      counter_high_q  <= apb_paddr[2];
    end else if (!rst_n) begin
      select_q <= SEL_NONE;
    end
  end

  // ===========================================================================
  // Access
  // ===========================================================================
  assign access = rst_n && apb_psel && apb_penable;

  // Counter word, a plain select so no index runs past the array
  logic [APB_DATA_W-1:0] counter_word;

  always_comb begin
    counter_word = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (counter_sched_q == SCHED_W'(s) && counter_index_q == INDEX_W'(k)) begin
          counter_word = counter_high_q ? APB_DATA_W'(count_hold[s][k])
                                        : count_value[s][k][APB_DATA_W-1:0];
        end
      end
    end
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b1;
    read_data = '0;
    unique case (select_q)
      SEL_ID:            read_data = ID_VALUE;
      SEL_CONFIG:        read_data = CONFIG_VALUE;
      SEL_CTRL: begin
        read_only                  = 1'b0;
        read_data[CTRL_ISSUE_EN]   = ctrl_issue_en;
        read_data[CTRL_IRQ_EN]     = ctrl_irq_en;
        read_data[CTRL_CNT_FREEZE] = ctrl_freeze;
      end
      SEL_STATUS: begin
        read_data[0]   = |warps.occupied;
        read_data[1]   = fault.head_valid;
        read_data[2]   = fault.full;
        read_data[7:4] = fault.count;
      end
      SEL_WARP_OCCUPIED: read_data = warps.occupied;
      SEL_WARP_ACTIVE:   read_data = pool.active;
      SEL_WARP_BARRIER:  read_data = warps.barrier;
      SEL_WARP_HALTED:   read_data = warps.halted;
      SEL_FAULT_INFO: begin
        if (fault.head_valid) begin
          read_data[31]    = 1'b1;
          read_data[30]    = fault.head_rec.more;
          read_data[26:24] = fault.head_rec.code;
          read_data[18:16] = fault.head_rec.wg;
          read_data[12:8]  = fault.head_rec.warp;
        end
      end
      SEL_FAULT_PC: begin
        if (fault.head_valid) begin
          read_data[PC_W-1:0] = fault.head_rec.pc;
        end
      end
      SEL_FAULT_MASK: begin
        if (fault.head_valid) begin
          read_data[NUM_LANES-1:0] = fault.head_rec.mask;
        end
      end
      SEL_FAULT_POP:     read_only = 1'b0;
      SEL_COUNTER:       read_data = counter_word;
      default:           mapped = 1'b0;
    endcase
  end

  assign error       = access && (!mapped || (apb_pwrite && (read_only || (apb_pstrb != '1))));
  assign write_ok    = access && apb_pwrite && !error;
  assign read_ok     = access && !apb_pwrite && !error;

  assign apb_pready  = rst_n && apb_psel;
  assign apb_pslverr = error;
  assign apb_prdata  = read_ok ? read_data : '0;

  // ===========================================================================
  // Control register and interrupt
  // ===========================================================================
  logic ctrl_write;

  assign ctrl_write    = write_ok && (select_q == SEL_CTRL);
  assign counter_clear = ctrl_write && apb_pwdata[CTRL_CNT_CLEAR];
  assign fault.pop     = write_ok && (select_q == SEL_FAULT_POP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_issue_en <= 1'b1;
      ctrl_irq_en   <= 1'b0;
      ctrl_freeze   <= 1'b0;
      irq           <= 1'b0;
    end else begin
      if (ctrl_write) begin
        ctrl_issue_en <= apb_pwdata[CTRL_ISSUE_EN];
        ctrl_irq_en   <= apb_pwdata[CTRL_IRQ_EN];
        ctrl_freeze   <= apb_pwdata[CTRL_CNT_FREEZE];
      end
      irq <= ctrl_irq_en && fault.head_valid;
    end
  end

  assign issue_en = ctrl_issue_en;

  // ===========================================================================
  // Counters
  // ===========================================================================
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched
    logic [NUM_COUNTERS-1:0] bump;
    logic [NUM_COUNTERS-1:0] bump_q;

    always_comb begin
      bump               = '0;
      bump[CNT_CYCLES]   = 1'b1;
      bump[CNT_ALU_BUSY] = alu_fire[s];
      if (issue.valid[s]) begin
        if (!issue.fault[s]) begin
          bump[CNT_ELIDED] = issue.elided[s];
          bump[CNT_ISSUED] = !issue.elided[s];
        end
      end else begin
        unique case (issue.stall[s])
          STALL_BANK:      bump[CNT_STALL_BANK] = 1'b1;
          STALL_COLLECTOR: bump[CNT_STALL_COLLECTOR] = 1'b1;
          STALL_SHORT:     bump[CNT_STALL_SHORT] = 1'b1;
          STALL_LONG:      bump[CNT_STALL_LONG] = 1'b1;
          STALL_BARRIER:   bump[CNT_STALL_BARRIER] = 1'b1;
          STALL_EMPTY:     bump[CNT_STALL_EMPTY] = 1'b1;
          STALL_NO_WARP:   bump[CNT_STALL_NO_WARP] = 1'b1;
          default:         ;
        endcase
      end
    end

    // The events of a cycle are registered and added in the next cycle, so
    // no carry chain follows the select loop. Freeze gates the event and
    // clear drops the one in flight, so the counts stay exact.
    always_ff @(posedge clk) begin
      if (!rst_n || counter_clear || ctrl_freeze) begin
        bump_q <= '0;
      end else begin
        bump_q <= bump;
      end
    end

    for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
      logic low_read;

      assign low_read = read_ok && (select_q == SEL_COUNTER) && !counter_high_q
                        && (counter_sched_q == SCHED_W'(s)) && (counter_index_q == INDEX_W'(k));

      // Clear beats the increment
      always_ff @(posedge clk) begin
        if (!rst_n || counter_clear) begin
          count_value[s][k] <= '0;
        end else if (bump_q[k]) begin
          count_value[s][k] <= count_value[s][k] + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count_hold[s][k] <= '0;
        end else if (low_read) begin
          count_hold[s][k] <= count_value[s][k][COUNTER_W-1:APB_DATA_W];
        end
      end
    end
  end

endmodule
