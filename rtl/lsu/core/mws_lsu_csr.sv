// =============================================================================
// mws_lsu_csr.sv
// APB4 registers, error log and counters
// =============================================================================

module mws_lsu_csr
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_cfg_if.csr   cfg,
    mws_lsu_event_if.csr events,

    // APB4 slave
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    // The map ignores pprot, address bits [1:0] and reserved write data bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Status
    output logic irq,
    output logic idle
);

  localparam int unsigned HOLD_W = COUNTER_W - APB_DATA_W;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned PAGE_LSB = 7;
  localparam int unsigned ERR_COUNT_W = 32;

  if (NUM_COUNTERS > (1 << INDEX_W) || HOLD_W > APB_DATA_W) begin : g_bad_counters
    $error("mws_lsu_csr: counter block does not fit its page");
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================
  typedef enum logic [3:0] {
    SEL_NONE      = 4'd0,
    SEL_ID        = 4'd1,
    SEL_CTRL      = 4'd2,
    SEL_SMEM_BASE = 4'd3,
    SEL_STATUS    = 4'd4,
    SEL_ERR_LINE  = 4'd5,
    SEL_ERR_INFO  = 4'd6,
    SEL_ERR_COUNT = 4'd7,
    SEL_COUNTER   = 4'd8
  } select_e;

  logic                     setup;
  logic    [APB_ADDR_W-1:0] address;
  select_e                  select;
  logic                     counter_hit;
  logic    [   INDEX_W-1:0] counter_index;

  select_e                  select_q;
  logic    [   INDEX_W-1:0] counter_index_q;
  logic                     counter_high_q;

  assign setup = apb_psel && !apb_penable;
  assign address = {apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign counter_index = apb_paddr[PAGE_LSB-1:3];
  assign counter_hit   = (apb_paddr[APB_ADDR_W-1:PAGE_LSB] == REG_CNT_BASE[APB_ADDR_W-1:PAGE_LSB])
                         && (32'(counter_index) < NUM_COUNTERS);

  always_comb begin
    unique case (address)
      REG_ID:        select = SEL_ID;
      REG_CTRL:      select = SEL_CTRL;
      REG_SMEM_BASE: select = SEL_SMEM_BASE;
      REG_STATUS:    select = SEL_STATUS;
      REG_ERR_LINE:  select = SEL_ERR_LINE;
      REG_ERR_INFO:  select = SEL_ERR_INFO;
      REG_ERR_COUNT: select = SEL_ERR_COUNT;
      default:       select = counter_hit ? SEL_COUNTER : SEL_NONE;
    endcase
  end

  // The address is held from the setup phase, so it is decoded there. A setup
  // phase in a reset cycle is still decoded, because its access can complete
  // in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (setup) begin
      select_q        <= select;
      counter_index_q <= counter_index;
      counter_high_q  <= apb_paddr[2];
    end else if (!rst_n) begin
      select_q <= SEL_NONE;
    end
  end

  // ===========================================================================
  // Register state
  // ===========================================================================
  logic                                   ctrl_smem_en;
  logic                                   ctrl_irq_write_en;
  logic                                   ctrl_irq_proto_en;
  logic                                   ctrl_freeze;
  logic [ SMEM_BASE_W-1:0]                smem_base;

  logic                                   write_err;
  logic                                   proto_err;
  logic                                   log_valid;
  logic [      LINE_W-1:0]                log_line;
  logic [      WARP_W-1:0]                log_warp;
  logic [        PC_W-1:0]                log_pc;
  logic [ ERR_COUNT_W-1:0]                err_count;

  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_value;
  logic [NUM_COUNTERS-1:0][   HOLD_W-1:0] count_hold;

  // ===========================================================================
  // Access
  // ===========================================================================
  logic                                   access;
  logic                                   mapped;
  logic                                   read_only;
  logic                                   error;
  logic                                   write_ok;
  logic                                   read_ok;
  logic [  APB_DATA_W-1:0]                read_data;
  logic [  APB_DATA_W-1:0]                counter_word;

  assign access = rst_n && apb_psel && apb_penable;

  // Counter word, a plain select so no index runs past the array
  always_comb begin
    counter_word = '0;
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      if (counter_index_q == INDEX_W'(k)) begin
        counter_word = counter_high_q ? APB_DATA_W'(count_hold[k]) : count_value[k][APB_DATA_W-1:0];
      end
    end
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b1;
    read_data = '0;
    unique case (select_q)
      SEL_ID:        read_data = ID_VALUE;
      SEL_CTRL: begin
        read_only                    = 1'b0;
        read_data[CTRL_SMEM_EN]      = ctrl_smem_en;
        read_data[CTRL_IRQ_WRITE_EN] = ctrl_irq_write_en;
        read_data[CTRL_IRQ_PROTO_EN] = ctrl_irq_proto_en;
        read_data[CTRL_CNT_FREEZE]   = ctrl_freeze;
      end
      SEL_SMEM_BASE: begin
        read_only                                      = 1'b0;
        read_data[APB_DATA_W-1:APB_DATA_W-SMEM_BASE_W] = smem_base;
      end
      SEL_STATUS: begin
        read_only                   = 1'b0;
        read_data[STATUS_IDLE]      = idle;
        read_data[STATUS_WRITE_ERR] = write_err;
        read_data[STATUS_PROTO_ERR] = proto_err;
      end
      SEL_ERR_LINE:  read_data[LINE_W-1:0] = log_line;
      SEL_ERR_INFO: begin
        read_data[PC_W-1:0]     = log_pc;
        read_data[PC_W+:WARP_W] = log_warp;
        read_data[APB_DATA_W-1] = log_valid;
      end
      SEL_ERR_COUNT: read_data = err_count;
      SEL_COUNTER:   read_data = counter_word;
      default:       mapped = 1'b0;
    endcase
  end

  assign error       = access && (!mapped || (apb_pwrite && (read_only || (apb_pstrb != '1))));
  assign write_ok    = access && apb_pwrite && !error;
  assign read_ok     = access && !apb_pwrite && !error;

  assign apb_pready  = rst_n && apb_psel;
  assign apb_pslverr = error;
  assign apb_prdata  = read_ok ? read_data : '0;

  // ===========================================================================
  // Control and window
  // ===========================================================================
  logic ctrl_write;
  logic base_write;
  logic counter_clear;

  assign ctrl_write    = write_ok && (select_q == SEL_CTRL);
  assign base_write    = write_ok && (select_q == SEL_SMEM_BASE);
  assign counter_clear = ctrl_write && apb_pwdata[CTRL_CNT_CLEAR];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_smem_en      <= 1'b0;
      ctrl_irq_write_en <= 1'b0;
      ctrl_irq_proto_en <= 1'b0;
      ctrl_freeze       <= 1'b0;
      smem_base         <= '0;
    end else begin
      if (ctrl_write) begin
        ctrl_smem_en      <= apb_pwdata[CTRL_SMEM_EN];
        ctrl_irq_write_en <= apb_pwdata[CTRL_IRQ_WRITE_EN];
        ctrl_irq_proto_en <= apb_pwdata[CTRL_IRQ_PROTO_EN];
        ctrl_freeze       <= apb_pwdata[CTRL_CNT_FREEZE];
      end
      if (base_write) begin
        smem_base <= apb_pwdata[APB_DATA_W-1:APB_DATA_W-SMEM_BASE_W];
      end
    end
  end

  assign cfg.smem_en   = ctrl_smem_en;
  assign cfg.smem_base = smem_base;

  // ===========================================================================
  // Status, error log and interrupt
  // ===========================================================================
  logic status_write;
  logic write_err_event;
  logic proto_err_event;
  logic log_write;

  assign status_write    = write_ok && (select_q == SEL_STATUS);
  assign write_err_event = events.write_done && events.write_error;
  assign proto_err_event = events.r_stray || events.b_stray;

  // Only the first error after WRITE_ERR was cleared is logged
  assign log_write       = write_err_event && !write_err;

  // A clear loses against an error in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_err <= 1'b0;
      proto_err <= 1'b0;
    end else begin
      write_err <= write_err_event
                   || (write_err && !(status_write && apb_pwdata[STATUS_WRITE_ERR]));
      proto_err <= proto_err_event
                   || (proto_err && !(status_write && apb_pwdata[STATUS_PROTO_ERR]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
      log_line  <= '0;
      log_warp  <= '0;
      log_pc    <= '0;
    end else if (log_write) begin
      log_valid <= 1'b1;
      log_line  <= events.write_line;
      log_warp  <= events.write_warp;
      log_pc    <= events.write_pc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_count <= '0;
    end else if (write_err_event && (err_count != '1)) begin
      err_count <= err_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= (write_err && ctrl_irq_write_en) || (proto_err && ctrl_irq_proto_en);
    end
  end

  assign idle = !(events.request_busy || events.sched_busy || events.smem_busy
                  || events.coalescer_busy || events.tracker_busy || events.axi_busy
                  || events.assembly_busy);

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [NUM_COUNTERS-1:0] bump;

  always_comb begin
    bump                   = '0;
    bump[CNT_LOADS]        = events.load_taken;
    bump[CNT_STORES]       = events.store_taken;
    bump[CNT_LINE_READS]   = events.line_read;
    bump[CNT_LINE_WRITES]  = events.line_write;
    bump[CNT_PASSES]       = events.pass;
    bump[CNT_CONFLICTS]    = events.conflict_pass;
    bump[CNT_HAZARD_STALL] = events.hazard_stall;
    bump[CNT_TABLE_STALL]  = events.table_stall;
    bump[CNT_REQ_STALL]    = events.req_stall;
  end

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic low_read;

    assign low_read = read_ok && (select_q == SEL_COUNTER) && !counter_high_q
                      && (counter_index_q == INDEX_W'(k));

    // The event selects between the count and its increment, so a late event
    // adds only the final mux to the carry chain. Clear beats the event.
    always_ff @(posedge clk) begin
      if (!rst_n || counter_clear) begin
        count_value[k] <= '0;
      end else if (bump[k] && !ctrl_freeze) begin
        count_value[k] <= count_value[k] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_hold[k] <= '0;
      end else if (low_read) begin
        count_hold[k] <= count_value[k][COUNTER_W-1:APB_DATA_W];
      end
    end
  end

endmodule
