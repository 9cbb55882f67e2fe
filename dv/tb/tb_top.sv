// =============================================================================
// tb_top.sv
// Top-level testbench for both variants
// =============================================================================

module tb
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int VARIANT   = 0,
    parameter int LSU_JOINT = 0
);

  timeunit 1ns / 1ps;

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_SCHED = (VARIANT != 0) ? 2 : 1;
  localparam int unsigned NUM_ALU = NUM_SCHED;
  localparam int unsigned NUM_BANKS = (VARIANT != 0) ? 8 : 4;
  localparam int unsigned NUM_COLLECTORS = NUM_SCHED * COLL_PER_SCHED;

  localparam realtime CLOCK_PERIOD = 3.0ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 32;

  // CTRL.ISSUE_EN clear stops issue from the second edge after its write
  localparam int unsigned ISSUE_STOP_LATENCY = 1;

  localparam apb_data_t CTRL_RUN = (1 << CTRL_ISSUE_EN) | (1 << CTRL_IRQ_EN);

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic rst_n_previous;
  int   cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle          <= cycle + 1;
    rst_n_previous <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Block ports
  // ---------------------------------------------------------------------------
  logic                                   launch_valid;
  logic                                   launch_ready;
  logic [        WG_W-1:0]                launch_wg;
  logic [   WG_SIZE_W-1:0]                launch_wg_size;
  logic [        PC_W-1:0]                launch_pc;
  logic [   NUM_LANES-1:0]                launch_mask;

  logic                                   done_valid;
  logic                                   done_ready;
  logic [        WG_W-1:0]                done_wg;
  logic                                   done_fault;

  logic                                   ic_req_valid;
  logic                                   ic_req_ready;
  logic [        PC_W-1:0]                ic_req_addr;
  logic [      WARP_W-1:0]                ic_req_warp;
  logic                                   ic_rsp_valid;
  logic [      WARP_W-1:0]                ic_rsp_warp;
  logic [   IC_DATA_W-1:0]                ic_rsp_data;
  logic                                   ic_rsp_error;

  logic [     NUM_ALU-1:0]                alu_req_valid;
  logic [     NUM_ALU-1:0]                alu_req_ready;
  logic [     NUM_ALU-1:0][ALU_TAG_W-1:0] alu_req_tag;
  logic [     NUM_ALU-1:0][          7:0] alu_req_op;
  logic [     NUM_ALU-1:0][   WARP_W-1:0] alu_req_warp;
  logic [     NUM_ALU-1:0][     WG_W-1:0] alu_req_wg;
  logic [     NUM_ALU-1:0][   RANK_W-1:0] alu_req_rank;
  logic [     NUM_ALU-1:0][     PC_W-1:0] alu_req_pc;
  logic [     NUM_ALU-1:0][NUM_LANES-1:0] alu_req_mask;
  logic [     NUM_ALU-1:0][    IMM_W-1:0] alu_req_imm;
  logic [     NUM_ALU-1:0][    VEC_W-1:0] alu_req_a;
  logic [     NUM_ALU-1:0][    VEC_W-1:0] alu_req_b;
  logic [     NUM_ALU-1:0][    VEC_W-1:0] alu_req_c;
  logic [     NUM_ALU-1:0]                alu_rsp_valid;
  logic [     NUM_ALU-1:0][ALU_TAG_W-1:0] alu_rsp_tag;
  logic [     NUM_ALU-1:0][    VEC_W-1:0] alu_rsp_data;

  logic                                   sfu_req_valid;
  logic                                   sfu_req_ready;
  logic [   SFU_TAG_W-1:0]                sfu_req_tag;
  logic [             7:0]                sfu_req_op;
  logic [      WARP_W-1:0]                sfu_req_warp;
  logic [        PC_W-1:0]                sfu_req_pc;
  logic [   NUM_LANES-1:0]                sfu_req_mask;
  logic [       VEC_W-1:0]                sfu_req_a;
  logic                                   sfu_rsp_valid;
  logic                                   sfu_rsp_ready;
  logic [   SFU_TAG_W-1:0]                sfu_rsp_tag;
  logic [       VEC_W-1:0]                sfu_rsp_data;

  logic                                   lsu_req_valid;
  logic                                   lsu_req_ready;
  logic                                   lsu_req_store;
  logic [  LOAD_TAG_W-1:0]                lsu_req_tag;
  logic [      WARP_W-1:0]                lsu_req_warp;
  logic [        PC_W-1:0]                lsu_req_pc;
  logic [   NUM_LANES-1:0]                lsu_req_mask;
  logic [       IMM_W-1:0]                lsu_req_imm;
  logic [       VEC_W-1:0]                lsu_req_addr;
  logic [       VEC_W-1:0]                lsu_req_data;
  logic                                   lsu_rsp_valid;
  logic                                   lsu_rsp_ready;
  logic [  LOAD_TAG_W-1:0]                lsu_rsp_tag;
  logic [       VEC_W-1:0]                lsu_rsp_data;
  logic                                   lsu_rsp_error;

  logic                                   apb_psel;
  logic                                   apb_penable;
  logic                                   apb_pwrite;
  logic [  APB_ADDR_W-1:0]                apb_paddr;
  logic [  APB_DATA_W-1:0]                apb_pwdata;
  logic [APB_DATA_W/8-1:0]                apb_pstrb;
  logic [             2:0]                apb_pprot;
  logic [  APB_DATA_W-1:0]                apb_prdata;
  logic                                   apb_pready;
  logic                                   apb_pslverr;

  logic                                   irq;

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  // Both branches carry one label, so the trace is reached by one path.
  if (VARIANT != 0) begin : g_dut
    mws_top_b u_dut (.*);
  end else begin : g_dut
    mws_top_a u_dut (.*);
  end

  mws_trace_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) trace (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign trace.launch_fire  = g_dut.u_dut.u_core.trace.launch_fire;
  assign trace.launch_warp  = g_dut.u_dut.u_core.trace.launch_warp;
  assign trace.issue_valid  = g_dut.u_dut.u_core.trace.issue_valid;
  assign trace.issue_warp   = g_dut.u_dut.u_core.trace.issue_warp;
  assign trace.issue_pc     = g_dut.u_dut.u_core.trace.issue_pc;
  assign trace.issue_elided = g_dut.u_dut.u_core.trace.issue_elided;
  assign trace.issue_mask   = g_dut.u_dut.u_core.trace.issue_mask;
  assign trace.vwrite_valid = g_dut.u_dut.u_core.trace.vwrite_valid;
  assign trace.vwrite_warp  = g_dut.u_dut.u_core.trace.vwrite_warp;
  assign trace.vwrite_reg   = g_dut.u_dut.u_core.trace.vwrite_reg;
  assign trace.vwrite_pc    = g_dut.u_dut.u_core.trace.vwrite_pc;
  assign trace.vwrite_mask  = g_dut.u_dut.u_core.trace.vwrite_mask;
  assign trace.vwrite_data  = g_dut.u_dut.u_core.trace.vwrite_data;
  assign trace.pwrite_valid = g_dut.u_dut.u_core.trace.pwrite_valid;
  assign trace.pwrite_warp  = g_dut.u_dut.u_core.trace.pwrite_warp;
  assign trace.pwrite_reg   = g_dut.u_dut.u_core.trace.pwrite_reg;
  assign trace.pwrite_pc    = g_dut.u_dut.u_core.trace.pwrite_pc;
  assign trace.pwrite_mask  = g_dut.u_dut.u_core.trace.pwrite_mask;
  assign trace.pwrite_data  = g_dut.u_dut.u_core.trace.pwrite_data;
  assign trace.fault_push   = g_dut.u_dut.u_core.trace.fault_push;
  assign trace.fault_rec    = g_dut.u_dut.u_core.trace.fault_rec;
  assign trace.warp_active  = g_dut.u_dut.u_core.trace.warp_active;
  assign trace.warp_ready     = g_dut.u_dut.u_core.trace.warp_ready;
  assign trace.warp_dep_ready = g_dut.u_dut.u_core.trace.warp_dep_ready;
  assign trace.warp_candidate = g_dut.u_dut.u_core.trace.warp_candidate;

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  string       program_name;
  int          seed;
  int          tb_errors;
  bit          ending;

  logic        launch_enable;
  logic        launch_held;
  logic        sfu_held;
  logic        check_enable;
  logic        fault_enable;
  logic        irq_enable;
  logic        issue_enable;
  logic        issue_blocked;
  logic        watch;
  logic        window_open;
  logic        target_window;
  bit          polling;
  bit          background;
  bit          background_running;
  int unsigned resident;
  int          program_start;

  // Knobs
  int          max_cycles;
  int          idle_limit;
  int          launch_gap;
  int          done_ready_pct;
  int          ic_ready_pct;
  int          ic_latency_min;
  int          ic_latency_max;
  logic        ic_reorder;
  int          alu_ready_pct;
  int          sfu_ready_pct;
  int          lsu_ready_pct;
  int          lsu_latency_min;
  int          lsu_latency_max;
  int          fault_pop_start;
  int          fault_pop_gap;
  int          lsu_stall_start;
  int          lsu_stall_cycles;
  int          lsu_stretch_max;
  int          lsu_run_max;
  int          sfu_hold_loads;
  int          sfu_latency;
  int          launch_hold;
  int          reset_cycle;
  int          target_ipc_pct;
  int          target_alu_busy_pct;
  int          max_bank_stall_pct;
  int          target_min_warps;
  int          apb_test;

  mws_tb_rng   rng;
  mws_tb_rng   background_rng;

  // Launch PCs of each slot in launch order, for records of warps that never
  // ran. A slot can be launched again once its record is queued, so several
  // records of one slot may wait in the queue.
  int unsigned slot_pc             [NUM_WARPS][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (slot_pc[w]) slot_pc[w].delete();
    end else if (trace.launch_fire) begin
      slot_pc[trace.launch_warp].push_back(int'(launch_pc));
    end
  end

  initial begin
    tb_errors          = 0;
    ending             = 1'b0;
    launch_enable      = 1'b0;
    check_enable       = 1'b0;
    fault_enable       = 1'b0;
    irq_enable         = 1'b0;
    issue_enable       = 1'b1;
    issue_blocked      = 1'b0;
    watch              = 1'b0;
    window_open        = 1'b0;
    polling            = 1'b0;
    background         = 1'b0;
    background_running = 1'b0;
    resident           = 0;
    program_start      = 0;
    done_hold          = 1'b0;
    rng                = new(32'h7B7B);
    background_rng     = new(32'hA9B0);
  end

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR tb: %s at cycle %0d", message, cycle);
  endfunction

  // A bound that a test judges among its situation checks. It fails the run
  // as a design check, so a known-issue entry can never excuse it.
  int tb_bound_errors;

  function automatic void tb_bound_fail(string message);
    tb_bound_errors++;
    tb_fail(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  mws_tb_apb_bus apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign apb_psel    = apb.psel;
  assign apb_penable = apb.penable;
  assign apb_pwrite  = apb.pwrite;
  assign apb_paddr   = apb.paddr;
  assign apb_pwdata  = apb.pwdata;
  assign apb_pstrb   = apb.pstrb;
  assign apb_pprot   = apb.pprot;
  assign apb.prdata  = apb_prdata;
  assign apb.pready  = apb_pready;
  assign apb.pslverr = apb_pslverr;

  int   launch_index;
  logic launches_finished;
  int   groups;
  logic done_hold;

  mws_tb_dispatcher u_dispatcher (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (launch_enable && !launch_held),
      .launch_gap    (launch_gap),
      .launch_valid  (launch_valid),
      .launch_ready  (launch_ready),
      .launch_wg     (launch_wg),
      .launch_wg_size(launch_wg_size),
      .launch_pc     (launch_pc),
      .launch_mask   (launch_mask),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_wg       (done_wg),
      .launch_index  (launch_index),
      .finished      (launches_finished),
      .groups        (groups)
  );

  mws_tb_done_sink u_done_sink (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .ready_pct (done_ready_pct),
      .hold      (done_hold),
      .done_ready(done_ready)
  );

  mws_tb_icache u_icache (
      .clk         (clk),
      .rst_n       (rst_n),
      .seed        (seed),
      .ready_pct   (ic_ready_pct),
      .latency_min (ic_latency_min),
      .latency_max (ic_latency_max),
      .reorder     (ic_reorder),
      .ic_req_valid(ic_req_valid),
      .ic_req_ready(ic_req_ready),
      .ic_req_addr (ic_req_addr),
      .ic_req_warp (ic_req_warp),
      .ic_rsp_valid(ic_rsp_valid),
      .ic_rsp_warp (ic_rsp_warp),
      .ic_rsp_data (ic_rsp_data),
      .ic_rsp_error(ic_rsp_error)
  );

  for (genvar port = 0; port < NUM_ALU; port++) begin : g_alu
    mws_tb_alu #(
        .SALT(32'hA100 + port)
    ) u_alu (
        .clk          (clk),
        .rst_n        (rst_n),
        .seed         (seed),
        .ready_pct    (alu_ready_pct),
        .alu_req_valid(alu_req_valid[port]),
        .alu_req_ready(alu_req_ready[port]),
        .alu_req_tag  (alu_req_tag[port]),
        .alu_req_op   (alu_req_op[port]),
        .alu_req_warp (alu_req_warp[port]),
        .alu_req_wg   (alu_req_wg[port]),
        .alu_req_rank (alu_req_rank[port]),
        .alu_req_imm  (alu_req_imm[port]),
        .alu_req_a    (alu_req_a[port]),
        .alu_req_b    (alu_req_b[port]),
        .alu_req_c    (alu_req_c[port]),
        .alu_rsp_valid(alu_rsp_valid[port]),
        .alu_rsp_tag  (alu_rsp_tag[port]),
        .alu_rsp_data (alu_rsp_data[port])
    );
  end

  mws_tb_sfu u_sfu (
      .clk          (clk),
      .rst_n        (rst_n),
      .seed         (seed),
      .ready_pct    (sfu_ready_pct),
      .latency      (sfu_latency),
      .hold         (sfu_held),
      .sfu_req_valid(sfu_req_valid),
      .sfu_req_ready(sfu_req_ready),
      .sfu_req_tag  (sfu_req_tag),
      .sfu_req_op   (sfu_req_op),
      .sfu_req_a    (sfu_req_a),
      .sfu_rsp_valid(sfu_rsp_valid),
      .sfu_rsp_ready(sfu_rsp_ready),
      .sfu_rsp_tag  (sfu_rsp_tag),
      .sfu_rsp_data (sfu_rsp_data)
  );

  // The joint build puts Malvasia-LSU and an AXI memory in place of the model.
  if (LSU_JOINT != 0) begin : g_lsu
    mws_tb_lsu_joint u_lsu (
        .clk          (clk),
        .rst_n        (rst_n),
        .seed         (seed),
        .ready_pct    (lsu_ready_pct),
        .latency_min  (lsu_latency_min),
        .latency_max  (lsu_latency_max),
        .stall_start  (lsu_stall_start),
        .stall_cycles (lsu_stall_cycles),
        .stretch_max  (lsu_stretch_max),
        .run_max      (lsu_run_max),
        .lsu_req_valid(lsu_req_valid),
        .lsu_req_ready(lsu_req_ready),
        .lsu_req_store(lsu_req_store),
        .lsu_req_tag  (lsu_req_tag),
        .lsu_req_warp (lsu_req_warp),
        .lsu_req_pc   (lsu_req_pc),
        .lsu_req_mask (lsu_req_mask),
        .lsu_req_imm  (lsu_req_imm),
        .lsu_req_addr (lsu_req_addr),
        .lsu_req_data (lsu_req_data),
        .lsu_rsp_valid(lsu_rsp_valid),
        .lsu_rsp_ready(lsu_rsp_ready),
        .lsu_rsp_tag  (lsu_rsp_tag),
        .lsu_rsp_data (lsu_rsp_data),
        .lsu_rsp_error(lsu_rsp_error)
    );
  end else begin : g_lsu
    mws_tb_lsu u_lsu (
        .clk          (clk),
        .rst_n        (rst_n),
        .seed         (seed),
        .ready_pct    (lsu_ready_pct),
        .latency_min  (lsu_latency_min),
        .latency_max  (lsu_latency_max),
        .stall_start  (lsu_stall_start),
        .stall_cycles (lsu_stall_cycles),
        .stretch_max  (lsu_stretch_max),
        .run_max      (lsu_run_max),
        .lsu_req_valid(lsu_req_valid),
        .lsu_req_ready(lsu_req_ready),
        .lsu_req_store(lsu_req_store),
        .lsu_req_tag  (lsu_req_tag),
        .lsu_req_mask (lsu_req_mask),
        .lsu_req_imm  (lsu_req_imm),
        .lsu_req_addr (lsu_req_addr),
        .lsu_req_data (lsu_req_data),
        .lsu_rsp_valid(lsu_rsp_valid),
        .lsu_rsp_ready(lsu_rsp_ready),
        .lsu_rsp_tag  (lsu_rsp_tag),
        .lsu_rsp_data (lsu_rsp_data),
        .lsu_rsp_error(lsu_rsp_error)
    );
  end

  // ---------------------------------------------------------------------------
  // Holds of directed tests
  // ---------------------------------------------------------------------------
  // A hold keeps the SFU or the launch port waiting until the block has built
  // the state a test needs, so that state does not depend on fetch or
  // selection timing.
  logic        follower_seen;
  logic        lsu_refused;
  int          loads_outstanding;
  int unsigned launches_seen;
  int unsigned lsu_selected      [NUM_WARPS];
  int unsigned lsu_presented     [NUM_WARPS];
  int unsigned follower_mark     [NUM_WARPS];

  assign launch_held = launch_hold > 0 && !follower_seen &&
      launches_seen + int'(launch_valid && launch_ready) >= launch_hold;

  // Loads and stores of a warp reach the LSU port in program order, so those
  // selected but not yet presented sit in collectors. An ALU instruction
  // selected behind them is a follower, held from the next cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      lsu_refused       = 1'b0;
      loads_outstanding = 0;
      foreach (lsu_selected[w]) begin
        lsu_selected[w]  = 0;
        lsu_presented[w] = 0;
        follower_mark[w] = 0;
      end
      sfu_held      <= sfu_hold_loads > 0;
      follower_seen <= 1'b0;
      launches_seen <= 0;
    end else begin
      if (lsu_req_valid && lsu_req_ready && !lsu_req_store) loads_outstanding++;
      if (lsu_rsp_valid && lsu_rsp_ready) loads_outstanding--;
      if (sfu_hold_loads > 0 && loads_outstanding >= sfu_hold_loads) sfu_held <= 1'b0;
      if (launch_valid && launch_ready) launches_seen <= launches_seen + 1;

      if (lsu_req_valid && !lsu_refused) lsu_presented[lsu_req_warp]++;
      foreach (follower_mark[w]) begin
        if (follower_mark[w] > lsu_presented[w] && lsu_req_valid && !lsu_req_ready)
          follower_seen <= 1'b1;
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned       w;
        logic        [7:0] opcode;
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        w      = int'(trace.issue_warp[s]);
        opcode = 8'(mws_imem_read(int'(trace.issue_pc[s])) >> 56);
        if (opcode == OP_LD || opcode == OP_ST) lsu_selected[w]++;
        else if (opcode >= OP_IADD && opcode < OP_RCP && lsu_selected[w] > lsu_presented[w])
          follower_mark[w] = lsu_selected[w];
      end
      lsu_refused = lsu_req_valid && !lsu_req_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors and checkers
  // ---------------------------------------------------------------------------
  int     trace_errors;
  longint trace_events;
  int     port_errors;
  int     completions;
  int     last_done_wg;
  logic   last_done_fault;
  int     protocol_errors;
  int     invariant_errors;
  logic   watchdog_expired;
  int     fault_errors;
  int     faults_pending;
  logic   faults_active;
  logic   faults_idle;

  mws_tb_trace_monitor #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) u_trace_monitor (
      .trace       (trace),
      .cycle       (cycle),
      .check_enable(check_enable),
      .launch_index(launch_index),
      .errors      (trace_errors),
      .events      (trace_events)
  );

  mws_tb_port_monitor #(
      .NUM_ALU(NUM_ALU)
  ) u_port_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle          (cycle),
      .check_enable   (check_enable),
      .alu_req_valid  (alu_req_valid),
      .alu_req_ready  (alu_req_ready),
      .alu_req_op     (alu_req_op),
      .alu_req_warp   (alu_req_warp),
      .alu_req_pc     (alu_req_pc),
      .alu_req_mask   (alu_req_mask),
      .alu_req_imm    (alu_req_imm),
      .alu_req_a      (alu_req_a),
      .alu_req_b      (alu_req_b),
      .alu_req_c      (alu_req_c),
      .sfu_req_valid  (sfu_req_valid),
      .sfu_req_ready  (sfu_req_ready),
      .sfu_req_op     (sfu_req_op),
      .sfu_req_warp   (sfu_req_warp),
      .sfu_req_pc     (sfu_req_pc),
      .sfu_req_mask   (sfu_req_mask),
      .sfu_req_a      (sfu_req_a),
      .lsu_req_valid  (lsu_req_valid),
      .lsu_req_ready  (lsu_req_ready),
      .lsu_req_store  (lsu_req_store),
      .lsu_req_warp   (lsu_req_warp),
      .lsu_req_pc     (lsu_req_pc),
      .lsu_req_mask   (lsu_req_mask),
      .lsu_req_imm    (lsu_req_imm),
      .lsu_req_addr   (lsu_req_addr),
      .lsu_req_data   (lsu_req_data),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_wg        (done_wg),
      .done_fault     (done_fault),
      .errors         (port_errors),
      .completions    (completions),
      .last_done_wg   (last_done_wg),
      .last_done_fault(last_done_fault)
  );

  mws_tb_protocol_check #(
      .NUM_ALU(NUM_ALU)
  ) u_protocol_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch_ready (launch_ready),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_wg      (done_wg),
      .done_fault   (done_fault),
      .ic_req_valid (ic_req_valid),
      .ic_req_ready (ic_req_ready),
      .ic_req_addr  (ic_req_addr),
      .ic_req_warp  (ic_req_warp),
      .ic_rsp_valid (ic_rsp_valid),
      .ic_rsp_warp  (ic_rsp_warp),
      .alu_req_valid(alu_req_valid),
      .alu_req_ready(alu_req_ready),
      .alu_req_tag  (alu_req_tag),
      .alu_req_op   (alu_req_op),
      .alu_req_warp (alu_req_warp),
      .alu_req_wg   (alu_req_wg),
      .alu_req_rank (alu_req_rank),
      .alu_req_pc   (alu_req_pc),
      .alu_req_mask (alu_req_mask),
      .alu_req_imm  (alu_req_imm),
      .alu_req_a    (alu_req_a),
      .alu_req_b    (alu_req_b),
      .alu_req_c    (alu_req_c),
      .alu_rsp_valid(alu_rsp_valid),
      .alu_rsp_tag  (alu_rsp_tag),
      .sfu_req_valid(sfu_req_valid),
      .sfu_req_ready(sfu_req_ready),
      .sfu_req_tag  (sfu_req_tag),
      .sfu_req_op   (sfu_req_op),
      .sfu_req_warp (sfu_req_warp),
      .sfu_req_pc   (sfu_req_pc),
      .sfu_req_mask (sfu_req_mask),
      .sfu_req_a    (sfu_req_a),
      .sfu_rsp_valid(sfu_rsp_valid),
      .sfu_rsp_ready(sfu_rsp_ready),
      .sfu_rsp_tag  (sfu_rsp_tag),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .lsu_req_mask (lsu_req_mask),
      .lsu_req_imm  (lsu_req_imm),
      .lsu_req_addr (lsu_req_addr),
      .lsu_req_data (lsu_req_data),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .apb_pready   (apb_pready),
      .errors       (protocol_errors)
  );

  mws_tb_invariant_check #(
      .NUM_SCHED(NUM_SCHED)
  ) u_invariant_check (
      .trace        (trace),
      .launch_valid (launch_valid),
      .launch_ready (launch_ready),
      .issue_blocked(issue_blocked),
      .watch        (watch),
      .max_cycles   (max_cycles),
      .idle_limit   (idle_limit),
      .errors       (invariant_errors),
      .expired      (watchdog_expired)
  );

  int     pool_errors;

  mws_tb_pool_check #(
      .NUM_SCHED(NUM_SCHED)
  ) u_pool_check (
      .trace        (trace),
      .launch_wg    (launch_wg),
      .launch_pc    (launch_pc),
      .launch_mask  (launch_mask),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_wg      (done_wg),
      .ic_req_valid (ic_req_valid),
      .ic_req_ready (ic_req_ready),
      .ic_req_addr  (ic_req_addr),
      .ic_req_warp  (ic_req_warp),
      .ic_rsp_valid (ic_rsp_valid),
      .ic_rsp_warp  (ic_rsp_warp),
      .alu_req_valid(alu_req_valid),
      .alu_req_ready(alu_req_ready),
      .alu_req_warp (alu_req_warp),
      .alu_req_pc   (alu_req_pc),
      .sfu_req_valid(sfu_req_valid),
      .sfu_req_ready(sfu_req_ready),
      .sfu_req_warp (sfu_req_warp),
      .sfu_req_pc   (sfu_req_pc),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_error(lsu_rsp_error),
      .issue_enable (issue_enable),
      .queue_full   (faults_pending >= FAULT_DEPTH),
      .errors       (pool_errors)
  );

  int     collector_errors;

  mws_tb_collector_check #(
      .NUM_SCHED(NUM_SCHED)
  ) u_collector_check (
      .trace        (trace),
      .launch_pc    (launch_pc),
      .alu_req_valid(alu_req_valid),
      .alu_req_ready(alu_req_ready),
      .alu_req_warp (alu_req_warp),
      .alu_req_pc   (alu_req_pc),
      .sfu_req_valid(sfu_req_valid),
      .sfu_req_ready(sfu_req_ready),
      .sfu_req_warp (sfu_req_warp),
      .sfu_req_pc   (sfu_req_pc),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .errors       (collector_errors)
  );

  mws_tb_fault_service u_fault_service (
      .clk       (clk),
      .rst_n     (rst_n),
      .trace     (trace),
      .apb       (apb),
      .irq       (irq),
      .irq_enable(irq_enable),
      .enable    (fault_enable),
      .pop_start (fault_pop_start),
      .pop_gap   (fault_pop_gap),
      .cycle     (cycle),
      .errors    (fault_errors),
      .pending   (faults_pending),
      .active    (faults_active),
      .idle      (faults_idle)
  );

  int     meet_errors;

  mws_tb_meet_monitor #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) u_meet_monitor (
      .trace        (trace),
      .cycle        (cycle),
      .launch_valid (launch_valid),
      .launch_ready (launch_ready),
      .launch_wg    (launch_wg),
      .launch_mask  (launch_mask),
      .ic_req_valid (ic_req_valid),
      .ic_req_ready (ic_req_ready),
      .ic_req_warp  (ic_req_warp),
      .ic_rsp_valid (ic_rsp_valid),
      .ic_rsp_warp  (ic_rsp_warp),
      .done_valid   (done_valid),
      .done_ready   (done_ready),
      .done_wg      (done_wg),
      .alu_req_valid(alu_req_valid),
      .alu_req_ready(alu_req_ready),
      .alu_req_tag  (alu_req_tag),
      .alu_req_warp (alu_req_warp),
      .alu_req_pc   (alu_req_pc),
      .alu_rsp_valid(alu_rsp_valid),
      .alu_rsp_tag  (alu_rsp_tag),
      .sfu_req_valid(sfu_req_valid),
      .sfu_req_ready(sfu_req_ready),
      .sfu_req_tag  (sfu_req_tag),
      .sfu_req_warp (sfu_req_warp),
      .sfu_req_pc   (sfu_req_pc),
      .sfu_rsp_valid(sfu_rsp_valid),
      .sfu_rsp_ready(sfu_rsp_ready),
      .sfu_rsp_tag  (sfu_rsp_tag),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_error(lsu_rsp_error),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_prdata   (apb_prdata),
      .irq          (irq),
      .meet_errors  (meet_errors)
  );

  // Fetch and shared dispatch order, and the warp status registers, are
  // judged only in the tests built for them, whose programs keep to what
  // these monitors model.
  int   order_errors;
  int   status_errors;
  logic fetch_order_enable;
  logic dispatch_order_enable;
  logic status_enable;

  mws_tb_order_monitor #(
      .NUM_SCHED(NUM_SCHED)
  ) u_order_monitor (
      .trace          (trace),
      .cycle          (cycle),
      .fetch_enable   (fetch_order_enable),
      .dispatch_enable(dispatch_order_enable),
      .launch_pc      (launch_pc),
      .ic_req_valid   (ic_req_valid),
      .ic_req_ready   (ic_req_ready),
      .ic_req_warp    (ic_req_warp),
      .ic_rsp_valid   (ic_rsp_valid),
      .ic_rsp_warp    (ic_rsp_warp),
      .ic_rsp_error   (ic_rsp_error),
      .alu_req_valid  (alu_req_valid),
      .alu_req_ready  (alu_req_ready),
      .alu_req_warp   (alu_req_warp),
      .alu_req_pc     (alu_req_pc),
      .sfu_req_valid  (sfu_req_valid),
      .sfu_req_ready  (sfu_req_ready),
      .sfu_req_warp   (sfu_req_warp),
      .sfu_req_pc     (sfu_req_pc),
      .lsu_req_valid  (lsu_req_valid),
      .lsu_req_ready  (lsu_req_ready),
      .lsu_req_warp   (lsu_req_warp),
      .lsu_req_pc     (lsu_req_pc),
      .lsu_rsp_valid  (lsu_rsp_valid),
      .lsu_rsp_error  (lsu_rsp_error),
      .errors         (order_errors)
  );

  mws_tb_status_monitor #(
      .NUM_SCHED(NUM_SCHED)
  ) u_status_monitor (
      .trace         (trace),
      .cycle         (cycle),
      .enable        (status_enable),
      .launch_wg     (launch_wg),
      .launch_wg_size(launch_wg_size),
      .launch_mask   (launch_mask),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_wg       (done_wg),
      .alu_req_valid (alu_req_valid),
      .alu_req_ready (alu_req_ready),
      .alu_req_warp  (alu_req_warp),
      .sfu_req_valid (sfu_req_valid),
      .sfu_req_ready (sfu_req_ready),
      .sfu_req_warp  (sfu_req_warp),
      .lsu_req_valid (lsu_req_valid),
      .lsu_req_ready (lsu_req_ready),
      .lsu_req_store (lsu_req_store),
      .lsu_req_tag   (lsu_req_tag),
      .lsu_req_warp  (lsu_req_warp),
      .lsu_rsp_valid (lsu_rsp_valid),
      .lsu_rsp_ready (lsu_rsp_ready),
      .lsu_rsp_tag   (lsu_rsp_tag),
      .lsu_rsp_error (lsu_rsp_error),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_prdata    (apb_prdata),
      .errors        (status_errors)
  );

  // ---------------------------------------------------------------------------
  // Fetch saturation
  // ---------------------------------------------------------------------------
  // Bound on the gap between two ALU transfers of one warp in fetch_saturation,
  // with every port ready and each fetch answered in the cycle after its
  // request. A warp whose buffer empties at a selection is chosen for the
  // port within 32 cycles, because the waiting warps get at least every
  // second choice and at most 15 other warps are ahead of it under the
  // pointer. The request follows 1 cycle later and the response 1 cycle after
  // that. A response parked behind an older parked one is written at most 2
  // cycles later, the head is valid in the next cycle, and the warp is then
  // selected within 16 cycles, 53 cycles after the selection before. Between
  // selection and transfer an IADD waits for at most 7 older collectors on
  // each of its two banks and 3 older ALU collectors of its scheduler, which
  // adds 10 cycles. The 16-cycle bound needs collectors that are not
  // saturated, so a gap over the bound in a window of saturated collectors
  // still fails here and has to be examined.
  localparam int FETCH_GAP_BOUND = 63;

  // Both schedulers of variant B together take one pair a cycle at full rate,
  // which is all the port delivers
  localparam int FETCH_BUSY_PCT = 90;

  int fetch_last_transfer[NUM_WARPS];
  bit fetch_past_prologue[NUM_WARPS];
  int fetch_largest_gap  [NUM_WARPS];
  int fetch_gap_end      [NUM_WARPS];
  bit fetch_window_open;
  bit fetch_window_closed;
  int fetch_window_cycles;
  int fetch_request_cycles;
  int fetch_response_cycles;

  // Every port is ready and the fetch latency fixed, so the seed alone would
  // change nothing. Seed 1 launches back to back, and later seeds space the
  // launches 0 to 3 cycles apart at random, which shifts the warps against
  // each other.
  mws_tb_rng fetch_rng;

  initial fetch_rng = new(32'hF37C);

  always @(posedge clk) begin
    if (!rst_n) fetch_rng.reseed(seed);
    else if (test_name == "fetch_saturation" && seed > 1 && launch_valid && launch_ready)
      launch_gap <= int'(fetch_rng.below(4));
  end

  // Fetch use is counted from the first IADD transfer to the first store,
  // while every warp that started still runs its IADD
  always @(posedge clk) begin
    int unsigned warp;
    if (!rst_n) begin
      foreach (fetch_past_prologue[w]) begin
        fetch_past_prologue[w] = 1'b0;
        fetch_largest_gap[w]   = 0;
      end
      fetch_window_open     = 1'b0;
      fetch_window_closed   = 1'b0;
      fetch_window_cycles   = 0;
      fetch_request_cycles  = 0;
      fetch_response_cycles = 0;
    end else begin
      if (trace.launch_fire) begin
        fetch_past_prologue[trace.launch_warp] = 1'b0;
        fetch_largest_gap[trace.launch_warp]   = 0;
      end

      for (int port = 0; port < NUM_ALU; port++) begin
        if (!(alu_req_valid[port] && alu_req_ready[port])) continue;
        warp = int'(alu_req_warp[port]);
        if (fetch_past_prologue[warp] &&
            cycle - fetch_last_transfer[warp] > fetch_largest_gap[warp]) begin
          fetch_largest_gap[warp] = cycle - fetch_last_transfer[warp];
          fetch_gap_end[warp]     = cycle;
        end
        if (alu_req_op[port] == OP_IADD) begin
          fetch_past_prologue[warp] = 1'b1;
          if (!fetch_window_closed) fetch_window_open = 1'b1;
        end
        fetch_last_transfer[warp] = cycle;
      end

      if (lsu_req_valid && lsu_req_ready && lsu_req_store) begin
        fetch_window_open   = 1'b0;
        fetch_window_closed = 1'b1;
      end
      if (fetch_window_open) begin
        fetch_window_cycles++;
        if (ic_req_valid && ic_req_ready) fetch_request_cycles++;
        if (ic_rsp_valid) fetch_response_cycles++;
      end
    end
  end

  function automatic void check_fetch_saturation();
    int    largest;
    int    measured;
    real   request_pct;
    real   response_pct;
    string gaps;

    largest  = 0;
    measured = 0;
    gaps     = "";
    foreach (fetch_past_prologue[w]) begin
      if (!fetch_past_prologue[w]) continue;
      measured++;
      gaps = {gaps, $sformatf(" %0d:%0d", w, fetch_largest_gap[w])};
      if (fetch_largest_gap[w] > largest) largest = fetch_largest_gap[w];
      if (fetch_largest_gap[w] > FETCH_GAP_BOUND)
        tb_bound_fail($sformatf("warp %0d waited %0d cycles between ALU transfers up to cycle %0d, bound %0d",
                          w, fetch_largest_gap[w], fetch_gap_end[w], FETCH_GAP_BOUND));
    end

    request_pct  = 100.0 * fetch_request_cycles / ((fetch_window_cycles > 0) ? fetch_window_cycles : 1);
    response_pct = 100.0 * fetch_response_cycles / ((fetch_window_cycles > 0) ? fetch_window_cycles : 1);
    $display("FETCH largest ALU transfer gap %0d cycles (bound %0d), per warp%s", largest,
             FETCH_GAP_BOUND, gaps);
    $display("FETCH window %0d cycles, request transfers in %0d (%0.1f%%), responses in %0d (%0.1f%%)",
             fetch_window_cycles, fetch_request_cycles, request_pct, fetch_response_cycles,
             response_pct);

    if (measured == 0) tb_fail("no warp reached its IADD");
    if (u_order_monitor.parks_both == 0)
      tb_fail("no cycle in which both parked fetch responses could be written");
    if (NUM_SCHED > 1 && request_pct < real'(FETCH_BUSY_PCT))
      tb_fail($sformatf("fetch port carried a request in %0.1f%% of the window, %0d%% needed",
                        request_pct, FETCH_BUSY_PCT));
  endfunction

  // ---------------------------------------------------------------------------
  // Performance window
  // ---------------------------------------------------------------------------
  longint perf_cycles;
  longint perf_issued         [NUM_SCHED];
  longint perf_elided         [NUM_SCHED];
  longint perf_alu_busy       [NUM_SCHED];
  longint perf_precise_faults [NUM_SCHED];
  longint target_cycles;
  longint target_instructions;
  longint target_alu_busy;

  assign target_window = target_min_warps <= 0 || resident >= target_min_warps;

  mws_tb_perf #(
      .NUM_SCHED(NUM_SCHED)
  ) u_perf (
      .trace              (trace),
      .alu_fire           (alu_req_valid & alu_req_ready),
      .window_open        (window_open),
      .target_window      (target_window),
      .cycles             (perf_cycles),
      .issued             (perf_issued),
      .elided             (perf_elided),
      .alu_busy           (perf_alu_busy),
      .precise_faults     (perf_precise_faults),
      .target_cycles      (target_cycles),
      .target_instructions(target_instructions),
      .target_alu_busy    (target_alu_busy)
  );

  // ---------------------------------------------------------------------------
  // First cycle after reset
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && !rst_n_previous) begin
      if (launch_valid && launch_ready !== 1'b1)
        tb_fail("launch not taken in the first cycle after reset");
      if (sfu_rsp_ready !== 1'b1) tb_fail("sfu_rsp_ready low in the first cycle after reset");
      if (lsu_rsp_ready !== 1'b1) tb_fail("lsu_rsp_ready low in the first cycle after reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  function automatic int knob(string name, int fallback);
    int value;
    value = mws_model_knob(name);
    return (value != 0) ? value : fallback;
  endfunction

  function automatic bit is_random_test(string name);
    return name.len() > 7 && name.substr(0, 6) == "random_";
  endfunction

  function automatic bit is_perf_test(string name);
    return name.len() > 5 && name.substr(0, 4) == "perf_";
  endfunction

  // Random scenarios put backpressure on every ready the environment drives.
  // Performance tests run the environment at full rate whatever the program
  // asks, so a random program measures the block and not the seed's knobs.
  task automatic load_knobs();
    bit pressure;
    bit full_rate;

    full_rate           = is_perf_test(test_name);
    pressure            = is_random_test(program_name) && !full_rate;
    max_cycles          = knob("max_cycles", 1_000_000);
    launch_gap          = knob("launch_gap", 0);
    done_ready_pct      = knob("done_ready_pct", pressure ? 70 : 100);
    ic_ready_pct        = knob("ic_req_ready_pct", pressure ? 75 : 100);
    ic_latency_min      = knob("ic_latency_min", 1);
    ic_latency_max      = knob("ic_latency_max", pressure ? 12 : 4);
    ic_reorder          = pressure || knob("ic_reorder", 0) != 0;
    alu_ready_pct       = knob("alu_ready_pct", pressure ? 85 : 100);
    sfu_ready_pct       = knob("sfu_req_ready_pct", pressure ? 70 : 100);
    lsu_ready_pct       = knob("lsu_req_ready_pct", pressure ? 60 : 100);
    lsu_latency_min     = knob("lsu_latency_min", 2);
    lsu_latency_max     = knob("lsu_latency_max", pressure ? 60 : 20);
    fault_pop_start     = knob("fault_pop_start", 0);
    fault_pop_gap       = knob("fault_pop_gap", 0);
    lsu_stall_start     = knob("lsu_stall_start", 0);
    lsu_stall_cycles    = knob("lsu_stall_cycles", 0);
    lsu_stretch_max     = knob("lsu_stretch_max", 0);
    lsu_run_max         = knob("lsu_run_max", 0);
    sfu_hold_loads      = knob("sfu_hold_loads", 0);
    sfu_latency         = knob("sfu_latency", SFU_LATENCY);
    launch_hold         = knob("launch_hold", 0);
    reset_cycle         = knob("reset_cycle", 0);
    target_ipc_pct      = knob("target_ipc_pct", 0);
    target_alu_busy_pct = knob("target_alu_busy_pct", 0);
    max_bank_stall_pct  = knob("max_bank_stall_pct", 0);
    target_min_warps    = knob("target_min_warps", 0);
    apb_test            = knob("apb_test", 0);

    if (full_rate) begin
      done_ready_pct = 100;
      ic_ready_pct   = 100;
      alu_ready_pct  = 100;
      sfu_ready_pct  = 100;
      lsu_ready_pct  = 100;
    end

    if (ic_latency_min < 1) ic_latency_min = 1;
    if (ic_latency_max < ic_latency_min) ic_latency_max = ic_latency_min;
    if (lsu_latency_min < 1) lsu_latency_min = 1;
    if (lsu_latency_max < lsu_latency_min) lsu_latency_max = lsu_latency_min;
    if (sfu_latency < 1) sfu_latency = 1;
    idle_limit = knob("idle_limit", 20_000);
    if (idle_limit < 8 * lsu_latency_max) idle_limit = 8 * lsu_latency_max;

    $display("KNOBS gap=%0d done=%0d%% ic=%0d%% %0d..%0d reorder=%0b alu=%0d%% sfu=%0d%%",
             launch_gap, done_ready_pct, ic_ready_pct, ic_latency_min, ic_latency_max, ic_reorder,
             alu_ready_pct, sfu_ready_pct);
    $display("KNOBS lsu=%0d%% %0d..%0d max_cycles=%0d idle_limit=%0d apb_test=%0d", lsu_ready_pct,
             lsu_latency_min, lsu_latency_max, max_cycles, idle_limit, apb_test);
    $display("KNOBS lsu_stall=%0d+%0d stretches=%0d/%0d fault_pop=%0d+%0d", lsu_stall_start,
             lsu_stall_cycles, lsu_stretch_max, lsu_run_max, fault_pop_start, fault_pop_gap);
    $display("KNOBS sfu_hold_loads=%0d launch_hold=%0d sfu_latency=%0d", sfu_hold_loads, launch_hold,
             sfu_latency);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and program steps
  // ---------------------------------------------------------------------------
  // Controls read by the environment change by non-blocking writes, at most
  // once per variable in a time step.
  task automatic enter_reset();
    rst_n         <= 1'b0;
    window_open   <= 1'b0;
    issue_blocked <= 1'b0;
    issue_enable  <= 1'b1;
    irq_enable    <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
  endtask

  // The counter clear is written from the first cycle after reset.
  task automatic leave_reset();
    rst_n <= 1'b1;
    program_start = completions;
    start_window(CTRL_RUN);
  endtask

  task automatic start_window(apb_data_t ctrl);
    apb.write(REG_CTRL, ctrl | (1 << CTRL_CNT_CLEAR));
    window_open <= 1'b1;
    irq_enable  <= ctrl[CTRL_IRQ_EN];
  endtask

  task automatic close_window();
    apb.write(REG_CTRL, CTRL_RUN | (1 << CTRL_CNT_FREEZE));
    window_open <= 1'b0;
  endtask

  task automatic arm_program();
    u_dispatcher.load_model();
    launch_enable <= 1'b1;
    check_enable  <= 1'b1;
    fault_enable  <= 1'b1;
  endtask

  function automatic bit program_done();
    return launches_finished && completions - program_start >= groups && faults_idle;
  endfunction

  task automatic wait_program_done();
    while (!program_done()) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    while (!faults_idle) @(posedge clk);
  endtask

  task automatic wait_for_traffic(int unsigned limit);
    for (int unsigned i = 0; i < limit; i++) begin
      if ((|(alu_req_valid & alu_req_ready)) || (lsu_req_valid && lsu_req_ready)) break;
      @(posedge clk);
    end
  endtask

  // Reset under traffic, then the same launch list from its start. A pop in
  // progress is finished first, so its record is not lost to the reset.
  task automatic reset_in_traffic();
    fault_enable <= 1'b0;
    @(posedge clk);
    while (apb.busy || faults_active) @(posedge clk);
    $display("NOTE reset under traffic at cycle %0d", cycle);
    enter_reset();
    void'(mws_model_reset());
    u_dispatcher.load_model();
    fault_enable <= 1'b1;
    leave_reset();
  endtask

  // Occupancy for the target window, sampled over APB
  task automatic poll_residency();
    apb_data_t occupied;
    while (polling) begin
      apb.read(REG_WARP_OCCUPIED, occupied);
      resident <= $countones(occupied);
    end
    resident <= 0;
  endtask

  // Register reads in mid-traffic, with up to apb_test idle cycles between
  // them. The values of the identification registers are checked.
  task automatic background_reads();
    apb_addr_t targets [$];
    apb_addr_t address;
    apb_data_t data;

    targets = '{
        REG_ID,
        REG_CONFIG,
        REG_STATUS,
        REG_WARP_OCCUPIED,
        REG_WARP_ACTIVE,
        REG_WARP_BARRIER,
        REG_WARP_HALTED,
        REG_FAULT_INFO
    };
    background_running = 1'b1;
    while (background) begin
      repeat (background_rng.below(apb_test + 1)) @(posedge clk);
      if (!background) break;
      address = targets[background_rng.below(targets.size())];
      apb.read(address, data);
      if (address == REG_ID && data !== ID_VALUE)
        tb_fail($sformatf("ID reads 0x%08h in traffic", data));
      if (address == REG_CONFIG && data !== config_value(
              2'(NUM_SCHED), 4'(NUM_BANKS), 4'(NUM_COLLECTORS)
          )) begin
        tb_fail($sformatf("CONFIG reads 0x%08h in traffic", data));
      end
    end
    background_running = 1'b0;
  endtask

  task automatic start_background();
    if (apb_test <= 0) return;
    background = 1'b1;
    fork
      background_reads();
    join_none
  endtask

  task automatic stop_background();
    background = 1'b0;
    while (background_running) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Counter cross-check and performance report
  // ---------------------------------------------------------------------------
  task automatic check_counters();
    longint unsigned counter            [NUM_SCHED][NUM_COUNTERS];
    longint          total_cycles;
    longint          total_instructions;
    longint          total_alu;
    longint          total_bank;
    longint          accounted;
    real             ipc;
    real             alu_busy;
    real             bank_stall;

    total_instructions = 0;
    total_alu          = 0;
    total_bank         = 0;
    total_cycles       = 0;

    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) apb.read_counter(s, k, counter[s][k]);

      $display("COUNTERS sched %0d tb/block: cycles %0d/%0d issued %0d/%0d elided %0d/%0d", s,
               perf_cycles, counter[s][CNT_CYCLES], perf_issued[s], counter[s][CNT_ISSUED],
               perf_elided[s], counter[s][CNT_ELIDED]);
      $display("COUNTERS sched %0d tb/block: alu_busy %0d/%0d", s, perf_alu_busy[s],
               counter[s][CNT_ALU_BUSY]);

      if (counter[s][CNT_CYCLES] != longint'(perf_cycles))
        tb_fail($sformatf("sched %0d CYCLES mismatch", s));
      if (counter[s][CNT_ISSUED] != longint'(perf_issued[s]))
        tb_fail($sformatf("sched %0d ISSUED mismatch", s));
      if (counter[s][CNT_ELIDED] != longint'(perf_elided[s]))
        tb_fail($sformatf("sched %0d ELIDED mismatch", s));
      if (counter[s][CNT_ALU_BUSY] != longint'(perf_alu_busy[s]))
        tb_fail($sformatf("sched %0d ALU_BUSY mismatch", s));

      // Every cycle is an issue, an elision, a fault at issue or exactly one stall
      accounted = counter[s][CNT_ISSUED] + counter[s][CNT_ELIDED] + perf_precise_faults[s];
      for (int k = CNT_STALL_NO_WARP; k <= CNT_STALL_BANK; k++) accounted += counter[s][k];
      if (accounted != longint'(counter[s][CNT_CYCLES])) begin
        tb_fail($sformatf(
                "sched %0d issue, elide, fault and stall counts add to %0d over %0d cycles",
                s,
                accounted,
                counter[s][CNT_CYCLES]
                ));
      end

      total_cycles += counter[s][CNT_CYCLES];
      total_bank += counter[s][CNT_STALL_BANK];
    end

    if (target_min_warps > 0) begin
      total_instructions = target_instructions;
      total_alu          = target_alu_busy;
      total_cycles       = target_cycles * NUM_SCHED;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        total_instructions += perf_issued[s] + perf_elided[s];
        total_alu += perf_alu_busy[s];
      end
    end

    ipc = (total_cycles > 0) ? real'(total_instructions) * NUM_SCHED / real'(total_cycles) : 0.0;
    alu_busy = (total_cycles > 0) ? 100.0 * real'(total_alu) / real'(total_cycles) : 0.0;
    bank_stall = 0.0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (counter[s][CNT_CYCLES] > 0)
        bank_stall += 100.0 * real'(counter[s][CNT_STALL_BANK]) /
          real'(counter[s][CNT_CYCLES]) / NUM_SCHED;
    end
    $display("PERF %s ipc=%0.3f alu_busy=%0.1f%% bank_stall=%0.1f%% candidate_wait=%0d long_collectors=%s",
             test_name, ipc, alu_busy, bank_stall, u_pool_check.longest_wait,
             u_collector_check.worst_text());

    // Targets given by the program
    if (target_ipc_pct > 0 && ipc * 100.0 < real'(target_ipc_pct)) begin
      tb_fail($sformatf(
              "ipc %0.3f below target %0d.%02d", ipc, target_ipc_pct / 100, target_ipc_pct % 100));
    end
    if (target_alu_busy_pct > 0 && alu_busy < real'(target_alu_busy_pct)) begin
      tb_fail($sformatf("ALU busy %0.1f%% below target %0d%%", alu_busy, target_alu_busy_pct));
    end
    if (max_bank_stall_pct > 0 && bank_stall > real'(max_bank_stall_pct)) begin
      tb_fail($sformatf("bank stall %0.1f%% above limit %0d%%", bank_stall, max_bank_stall_pct));
    end
    if ((target_ipc_pct > 0 || target_alu_busy_pct > 0) && target_cycles == 0) begin
      tb_fail($sformatf("no cycle with %0d warps resident to measure targets", target_min_warps));
    end
  endtask

  task automatic check_idle();
    apb.read_check(REG_STATUS, status_value(1'b0, 0), 32'h0000_00FF, "STATUS at end");
    apb.read_check(REG_WARP_OCCUPIED, '0, '1, "WARP_OCCUPIED at end");
  endtask

  // ---------------------------------------------------------------------------
  // Flow: one program to completion
  // ---------------------------------------------------------------------------
  task automatic flow_program(int reset_at);
    arm_program();
    enter_reset();
    watch <= 1'b1;
    leave_reset();
    start_background();

    if (reset_at > 0) begin
      while (cycle - program_start < reset_at && !program_done()) @(posedge clk);
      wait_for_traffic(500);
      if (program_done()) tb_fail("program ended before the reset under traffic");
      stop_background();
      reset_in_traffic();
      start_background();
    end

    if (target_min_warps > 0 && (target_ipc_pct > 0 || target_alu_busy_pct > 0)) begin
      polling = 1'b1;
      fork
        poll_residency();
      join_none
    end

    wait_program_done();
    polling = 1'b0;
    stop_background();
    while (apb.busy) @(posedge clk);
    close_window();
    check_counters();
    check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Flow: CTRL.ISSUE_EN cleared in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic flow_issue_enable();
    longint      events_before;
    int unsigned hold;

    arm_program();
    enter_reset();
    watch <= 1'b1;
    leave_reset();
    start_background();

    events_before = longint'(rng.between(10, 60));
    while (trace_events < events_before && !program_done()) @(posedge clk);
    if (program_done()) tb_fail("program ended before ISSUE_EN was cleared");

    apb.write(REG_CTRL, CTRL_RUN & ~(1 << CTRL_ISSUE_EN));
    issue_enable <= 1'b0;
    repeat (ISSUE_STOP_LATENCY) @(posedge clk);
    issue_blocked <= 1'b1;
    $display("NOTE issue disabled at cycle %0d", cycle);

    hold = rng.between(50, 300);
    repeat (hold) @(posedge clk);
    apb.read_check(REG_CTRL, CTRL_RUN & ~(1 << CTRL_ISSUE_EN), CTRL_WRITABLE,
                   "CTRL while disabled");

    apb.write(REG_CTRL, CTRL_RUN);
    issue_blocked <= 1'b0;
    issue_enable  <= 1'b1;
    $display("NOTE issue enabled at cycle %0d", cycle);

    wait_program_done();
    stop_background();
    close_window();
    check_counters();
    check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Flow: register map, counters and fault queue
  // ---------------------------------------------------------------------------
  task automatic check_reset_values();
    apb_data_t data;
    apb_data_t cycles;
    apb_data_t no_warp;

    apb.read_check(REG_ID, ID_VALUE, '1, "ID");
    apb.read_check(REG_CONFIG, config_value(2'(NUM_SCHED), 4'(NUM_BANKS), 4'(NUM_COLLECTORS)), '1,
                   "CONFIG");
    apb.read_check(REG_CTRL, CTRL_RESET, '1, "CTRL");
    apb.read_check(REG_STATUS, '0, '1, "STATUS");
    apb.read_check(REG_WARP_OCCUPIED, '0, '1, "WARP_OCCUPIED");
    apb.read_check(REG_WARP_ACTIVE, '0, '1, "WARP_ACTIVE");
    apb.read_check(REG_WARP_BARRIER, '0, '1, "WARP_BARRIER");
    apb.read_check(REG_WARP_HALTED, '0, '1, "WARP_HALTED");
    apb.read_check(REG_FAULT_INFO, '0, '1, "FAULT_INFO");
    apb.read_check(REG_FAULT_PC, '0, '1, "FAULT_PC");
    apb.read_check(REG_FAULT_MASK, '0, '1, "FAULT_MASK");
    apb.read_check(REG_FAULT_POP, '0, '1, "FAULT_POP");

    // With no warp every cycle counts as STALL_NO_WARP and nothing else
    apb.write(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE));
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        apb.read(counter_address(s, k), data);
        apb.read_check(counter_address(s, k) + 12'h4, '0, '1, "counter HI");
        if (k == CNT_CYCLES) cycles = data;
        else if (k == CNT_STALL_NO_WARP) no_warp = data;
        else if (data !== '0) tb_fail($sformatf("counter %0d/%0d is %0d after reset", s, k, data));
      end
      if (cycles == 0 || cycles !== no_warp) begin
        tb_fail($sformatf("idle sched %0d: CYCLES %0d, STALL_NO_WARP %0d", s, cycles, no_warp));
      end
    end
  endtask

  task automatic check_counter_control();
    apb_data_t first;
    apb_data_t second;

    // Frozen counters hold
    apb.read(counter_address(0, CNT_CYCLES), first);
    repeat (10) @(posedge clk);
    apb.read(counter_address(0, CNT_CYCLES), second);
    if (first !== second) tb_fail($sformatf("frozen CYCLES moved from %0d to %0d", first, second));

    // Clear while frozen, CNT_CLEAR reads back 0
    apb.write(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE) | (1 << CTRL_CNT_CLEAR));
    apb.read_check(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE), '1, "CTRL after clear");
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        apb.read_check(counter_address(s, k), '0, '1, "counter after clear");
      end
    end

    // Running again
    apb.write(REG_CTRL, CTRL_RESET);
    repeat (20) @(posedge clk);
    apb.read(counter_address(0, CNT_CYCLES), first);
    if (first < 20 || first > 30)
      tb_fail($sformatf("CYCLES %0d about 22 cycles after unfreeze", first));

    // Clear while running wins over the increment of its own cycle
    apb.write(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_CLEAR));
    apb.read(counter_address(0, CNT_CYCLES), second);
    if (second > 3) tb_fail($sformatf("CYCLES %0d two cycles after a clear", second));

    check_counter_timing();
  endtask

  // Exact counts against the access cycles, from the rules of the counter
  // section: a read in the access phase of cycle t sees the events up to
  // t - 2, a clear written in cycle t counts from t + 1, and a freeze written
  // in cycle t still counts the event of cycle t. Each access is stamped with
  // the cycle count on its return, which differs from its access cycle by a
  // constant, so only differences of stamps are used.
  task automatic check_counter_timing();
    apb_addr_t cycles_address;
    apb_data_t first;
    apb_data_t second;
    int        first_at;
    int        second_at;
    int        write_at;

    cycles_address = counter_address(0, CNT_CYCLES);

    // Two reads of a running counter
    apb.read(cycles_address, first);
    first_at = cycle;
    apb.read(cycles_address, second);
    second_at = cycle;
    if (second - first != apb_data_t'(second_at - first_at)) begin
      tb_fail($sformatf("CYCLES moved by %0d between reads %0d cycles apart", second - first,
                        second_at - first_at));
    end

    // A refused write to the counter and a write of CTRL that does not clear
    // it both leave the count going
    apb.read(cycles_address, first);
    first_at = cycle;
    apb.write(cycles_address, '0, 4'hF, 1'b1);
    apb.write(REG_CTRL, CTRL_RESET);
    apb.read(cycles_address, second);
    second_at = cycle;
    if (second - first != apb_data_t'(second_at - first_at)) begin
      tb_fail($sformatf("CYCLES moved by %0d over %0d cycles with a write to it and to CTRL",
                        second - first, second_at - first_at));
    end

    // Clear, then the first read after it
    apb.write(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_CLEAR));
    write_at = cycle;
    apb.read(cycles_address, first);
    first_at = cycle;
    if (first != apb_data_t'(first_at - write_at - 2)) begin
      tb_fail($sformatf("CYCLES %0d in a read %0d cycles after the clear", first,
                        first_at - write_at));
    end

    // Freeze counts its own cycle and then holds
    apb.read(cycles_address, first);
    first_at = cycle;
    apb.write(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE));
    write_at = cycle;
    apb.read(cycles_address, second);
    if (second - first != apb_data_t'(write_at - first_at + 2)) begin
      tb_fail($sformatf("CYCLES moved by %0d from a read to a freeze written %0d cycles later",
                        second - first, write_at - first_at));
    end
    repeat (5) @(posedge clk);
    apb.read(cycles_address, first);
    if (first != second) tb_fail($sformatf("frozen CYCLES moved from %0d to %0d", second, first));
    apb.write(REG_CTRL, CTRL_RESET);
  endtask

  task automatic check_access_rules();
    apb_addr_t read_only[$];
    apb_addr_t unmapped [$];
    apb_data_t original;
    apb_data_t updated;

    // CTRL read and write
    for (int value = 0; value < 8; value++) begin
      apb.write(REG_CTRL, apb_data_t'(value));
      apb.read_check(REG_CTRL, apb_data_t'(value), CTRL_WRITABLE, "CTRL read back");
    end
    apb.write(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE));

    // Strobes other than all ones change nothing
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb.write(REG_CTRL, 32'h0000_0002, 4'(strobe), 1'b1);
    end
    apb.read_check(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE), '1, "CTRL after bad strobes");

    // Read-only registers refuse writes
    read_only = '{
        REG_ID,
        REG_CONFIG,
        REG_STATUS,
        REG_WARP_OCCUPIED,
        REG_WARP_ACTIVE,
        REG_WARP_BARRIER,
        REG_WARP_HALTED,
        REG_FAULT_INFO,
        REG_FAULT_PC,
        REG_FAULT_MASK
    };
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        read_only.push_back(counter_address(s, k));
        read_only.push_back(counter_address(s, k) + 12'h4);
      end
    end
    foreach (read_only[i]) begin
      apb.read(read_only[i], original);
      apb.write(read_only[i], ~original, 4'hF, 1'b1);
      apb.read(read_only[i], updated);
      if (updated !== original) begin
        tb_fail($sformatf(
                "write to read-only 0x%03h changed it from 0x%08h to 0x%08h",
                read_only[i],
                original,
                updated
                ));
      end
    end

    // Unmapped addresses
    unmapped = '{
        12'h030,
        12'h03C,
        12'h0FC,
        counter_address(0, NUM_COUNTERS),
        12'h17C,
        12'h200,
        12'h400,
        12'h800,
        12'hFFC
    };
    if (NUM_SCHED == 1) begin
      unmapped.push_back(counter_address(1, 0));
      unmapped.push_back(counter_address(1, CNT_ISSUED) + 12'h4);
    end else begin
      unmapped.push_back(counter_address(1, NUM_COUNTERS));
    end
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], original, 1'b1);
      apb.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    apb.read_check(REG_CTRL, CTRL_RESET | (1 << CTRL_CNT_FREEZE), '1, "CTRL after unmapped writes");
  endtask

  // Zero-mask launches fault without running, so the queue fills with known
  // records and the two warps left over keep their slots until there is room.
  task automatic check_fault_queue();
    localparam int unsigned FAULT_WG = 3;
    localparam int unsigned FAULT_WARPS = FAULT_DEPTH + 2;
    localparam int unsigned FAULT_PC0 = 'h000400;

    int unsigned popped;
    int          done_seen;
    int unsigned first_done;
    apb_data_t   info;
    apb_data_t   pc;
    apb_data_t   occupied;
    int unsigned warp;

    apb.write(REG_CTRL, CTRL_RUN | (1 << CTRL_CNT_FREEZE));
    irq_enable <= 1'b1;

    first_done = completions;
    u_dispatcher.clear();
    for (int i = 0; i < FAULT_WARPS; i++)
      u_dispatcher.load_directed(FAULT_WG, FAULT_WARPS, FAULT_PC0 + i, 0);
    launch_enable <= 1'b1;

    popped = 0;
    for (int i = 0; i < 200 && faults_pending < FAULT_DEPTH; i++) @(posedge clk);
    repeat (20) @(posedge clk);
    if (faults_pending != FAULT_DEPTH)
      tb_fail($sformatf("%0d fault records pushed, expected a full queue", faults_pending));
    if (irq !== 1'b1) tb_fail("irq low with a full fault queue");

    apb.read_check(REG_STATUS, status_value(1'b1, FAULT_DEPTH), '1, "STATUS with a full queue");
    apb.read(REG_WARP_OCCUPIED, occupied);
    if ($countones(occupied) != FAULT_WARPS - FAULT_DEPTH) begin
      tb_fail($sformatf(
              "WARP_OCCUPIED 0x%08h with a full queue, expected %0d warps",
              occupied,
              FAULT_WARPS - FAULT_DEPTH
              ));
    end

    // A pop with a bad strobe is refused
    apb.write(REG_FAULT_POP, '0, 4'h3, 1'b1);
    apb.read_check(REG_STATUS, status_value(1'b1, FAULT_DEPTH), '1, "STATUS after refused pop");

    // Drain, checking each record against its launch
    while (popped < FAULT_WARPS) begin
      if (faults_pending == 0) begin
        @(posedge clk);
        continue;
      end
      apb.read(REG_FAULT_INFO, info);
      apb.read(REG_FAULT_PC, pc);
      warp = int'(info[12:8]);
      if (info[31] !== 1'b1 || info[30] !== 1'b0 || info[26:24] !== FAULT_LAUNCH ||
          info[18:16] !== 3'(FAULT_WG)) begin
        tb_fail($sformatf("FAULT_INFO 0x%08h for a zero-mask launch", info));
      end
      if (slot_pc[warp].size() == 0) begin
        tb_fail($sformatf("record of warp %0d, which was not launched", warp));
      end else begin
        if (pc !== apb_data_t'(slot_pc[warp][0])) begin
          tb_fail($sformatf(
                  "FAULT_PC 0x%06h for warp %0d launched at 0x%06h", pc, warp, slot_pc[warp][0]));
        end
        void'(slot_pc[warp].pop_front());
      end
      apb.read_check(REG_FAULT_MASK, '0, '1, "FAULT_MASK of a zero-mask launch");
      u_fault_service.pop_and_check();
      popped++;
    end

    // Queue empty, completion reported with its fault flag
    repeat (20) @(posedge clk);
    apb.read_check(REG_STATUS, status_value(1'b0, 0), '1, "STATUS after draining the queue");
    apb.read_check(REG_FAULT_INFO, '0, '1, "FAULT_INFO when empty");
    apb.write(REG_FAULT_POP, '0);
    apb.read_check(REG_STATUS, status_value(1'b0, 0), '1, "STATUS after a pop of an empty queue");
    if (irq !== 1'b0) tb_fail("irq high with an empty fault queue");
    done_seen = completions - int'(first_done);
    if (done_seen != 1 || last_done_wg != int'(FAULT_WG) || last_done_fault !== 1'b1) begin
      tb_fail($sformatf(
              "completion of workgroup %0d: %0d seen, last wg %0d fault %b",
              FAULT_WG,
              done_seen,
              last_done_wg,
              last_done_fault
              ));
    end

    u_dispatcher.clear();
  endtask

  task automatic flow_apb_regs();
    enter_reset();
    watch <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);

    check_reset_values();
    check_counter_control();
    check_access_rules();
    check_fault_queue();

    // Then the program, counted from a fresh clear
    arm_program();
    program_start = completions;
    start_window(CTRL_RUN);
    wait_program_done();
    close_window();
    check_counters();
    check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Flow: fault queue pops written without looking
  // ---------------------------------------------------------------------------
  // Pops come close together while the queue is nearly empty, so some meet a
  // push into an empty queue, and then slower, with reads of the queue state
  // between them, so that the queue fills and a pop meets a waiting record.
  // The handler stays off, and the shadow of the fault service checks every
  // read against the pops and pushes it saw.
  localparam int unsigned RACE_FAST_POPS = 40;

  bit racing;

  task automatic blind_pops();
    apb_data_t data;
    int unsigned pops;

    pops = 0;
    while (racing) begin
      apb.write(REG_FAULT_POP, '0);
      pops++;
      if (pops > RACE_FAST_POPS) begin
        apb.read(REG_STATUS, data);
        apb.read(REG_FAULT_INFO, data);
        apb.read(REG_FAULT_PC, data);
      end
      repeat (rng.below(3)) @(posedge clk);
    end
  endtask

  task automatic flow_fault_pop_race();
    u_dispatcher.load_model();
    launch_enable <= 1'b1;
    check_enable  <= 1'b1;
    enter_reset();
    watch <= 1'b1;
    leave_reset();

    racing = 1'b1;
    fork
      blind_pops();
    join_none
    wait_program_done();
    racing = 1'b0;
    while (apb.busy) @(posedge clk);

    close_window();
    check_counters();
    check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Flow: completion offers held back by the dispatcher
  // ---------------------------------------------------------------------------
  // Each round launches eight one-warp workgroups while selection is stopped,
  // so every warp holds its EXIT. Selection then starts, and each scheduler
  // runs its warps oldest first, up to two EXITs per cycle. Warps that run
  // the same EXIT with nothing else outstanding drain a fixed time after it,
  // so EXITs in one cycle are completions in one cycle, and an earlier EXIT
  // is an earlier completion. A workgroup complete no later than a higher
  // one must then be reported first. Where the sink holds its ready until
  // every slot is free, the held offer goes first and the others follow in
  // index order.
  localparam int unsigned DONE_ROUND_SIZE = 8;
  localparam int unsigned DONE_ROUNDS = 4;
  localparam int unsigned DONE_FETCH_CYCLES = 40;
  localparam int unsigned DONE_PULSE_GAP = 4;
  localparam int DONE_NO_EXIT = -1;

  int done_transfers [$];
  int done_exit_cycle[NUM_WG];
  int done_slot_wg   [NUM_WARPS];
  int done_launches;

  always @(posedge clk) begin
    longint word;
    if (!rst_n) begin
      done_launches = 0;
    end else begin
      if (trace.launch_fire) begin
        done_slot_wg[trace.launch_warp] = int'(launch_wg);
        done_launches++;
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.issue_valid[s] && !trace.issue_elided[s]) begin
          word = mws_imem_read(int'(trace.issue_pc[s]));
          if (word[63:56] == OP_EXIT) done_exit_cycle[done_slot_wg[trace.issue_warp[s]]] = cycle;
        end
      end
      if (done_valid && done_ready) done_transfers.push_back(int'(done_wg));
    end
  end

  task automatic set_issue(bit enabled);
    apb_data_t ctrl;
    ctrl = enabled ? CTRL_RUN : (CTRL_RUN & ~(1 << CTRL_ISSUE_EN));
    apb.write(REG_CTRL, ctrl);
    if (enabled) begin
      issue_blocked <= 1'b0;
      issue_enable  <= 1'b1;
    end else begin
      issue_enable <= 1'b0;
      repeat (ISSUE_STOP_LATENCY) @(posedge clk);
      issue_blocked <= 1'b1;
    end
  endtask

  task automatic wait_slots_free();
    apb_data_t occupied;
    do begin
      apb.read(REG_WARP_OCCUPIED, occupied);
    end while (occupied != '0);
  endtask

  task automatic check_done_round(int round, int first, bit held);
    int position[NUM_WG];
    int order   [$];

    order = done_transfers[first:first+DONE_ROUND_SIZE-1];
    $display("DONE round %0d order %p, EXIT cycles %p", round, order, done_exit_cycle);
    foreach (position[g]) position[g] = -1;
    foreach (order[i]) position[order[i]] = i;
    foreach (position[x]) begin
      if (position[x] < 0 || done_exit_cycle[x] == DONE_NO_EXIT) begin
        tb_fail($sformatf("round %0d: workgroup %0d not run and reported once", round, x));
        return;
      end
    end
    for (int x = 0; x < NUM_WG; x++) begin
      for (int y = x + 1; y < NUM_WG; y++) begin
        if (done_exit_cycle[x] <= done_exit_cycle[y] && position[x] > position[y]) begin
          tb_fail($sformatf(
                  "round %0d: workgroup %0d (EXIT at %0d) reported after %0d (EXIT at %0d)",
                  round, x, done_exit_cycle[x], y, done_exit_cycle[y]));
        end
      end
    end
    if (held) begin
      for (int i = 2; i < DONE_ROUND_SIZE; i++) begin
        if (order[i] < order[i-1])
          tb_fail($sformatf("round %0d: held completions reported out of index order", round));
      end
    end
  endtask

  task automatic flow_done_order();
    int first;
    int held_wg;

    u_dispatcher.load_model();
    check_enable <= 1'b1;
    fault_enable <= 1'b1;
    enter_reset();
    watch <= 1'b1;
    rst_n <= 1'b1;
    program_start = completions;
    start_window(CTRL_RUN & ~(1 << CTRL_ISSUE_EN));
    issue_enable <= 1'b0;
    @(posedge clk);
    issue_blocked <= 1'b1;

    for (int round = 0; round < DONE_ROUNDS; round++) begin
      bit held;
      bit pulses;

      held   = round != 2;
      pulses = round == 3;
      foreach (done_exit_cycle[g]) done_exit_cycle[g] = DONE_NO_EXIT;

      launch_enable <= 1'b1;
      while (done_launches < (round + 1) * DONE_ROUND_SIZE) @(posedge clk);
      launch_enable <= 1'b0;
      repeat (DONE_FETCH_CYCLES) @(posedge clk);

      first = done_transfers.size();
      done_hold <= held;
      @(posedge clk);
      set_issue(1'b1);
      if (held) begin
        wait_slots_free();
        set_issue(1'b0);
        repeat (4) @(posedge clk);
        held_wg = int'(done_wg);
        if (done_valid !== 1'b1 || done_transfers.size() != first)
          tb_fail($sformatf("round %0d: no completion offer held with every slot free", round));
        while (done_transfers.size() < first + DONE_ROUND_SIZE) begin
          done_hold <= 1'b0;
          @(posedge clk);
          if (pulses) begin
            done_hold <= 1'b1;
            repeat (DONE_PULSE_GAP) @(posedge clk);
            if (done_transfers.size() < first + DONE_ROUND_SIZE && done_valid !== 1'b1)
              tb_fail($sformatf("round %0d: offer missing between transfers", round));
          end
        end
        if (done_transfers[first] != held_wg)
          tb_fail($sformatf("round %0d: workgroup %0d offered, %0d transferred first", round,
                            held_wg, done_transfers[first]));
      end else begin
        while (done_transfers.size() < first + DONE_ROUND_SIZE) @(posedge clk);
        set_issue(1'b0);
      end
      done_hold <= 1'b0;
      check_done_round(round, first, held);
    end

    set_issue(1'b1);
    launch_enable <= 1'b1;
    wait_program_done();
    close_window();
    check_counters();
    check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Flow: warp status registers read throughout a program
  // ---------------------------------------------------------------------------
  // Reads of the three warp registers follow each other with zero or one idle
  // cycle, so over many launches, barriers, exits, load errors and record
  // pushes some land in the cycle before, of and after each event. BARs are
  // the most frequent events, so WARP_BARRIER is otherwise read least, and not
  // at all while a record waits for its push. Half the reads go to WARP_BARRIER
  // while a group has one warp left to arrive or is not yet free to release,
  // because that window is often shorter than the delay from the choice of
  // register to its access. The status monitor judges every read.
  bit status_reading;

  task automatic warp_state_reader();
    apb_addr_t   target;
    apb_data_t   data;
    int unsigned draw;

    while (status_reading) begin
      draw = rng.below(10);
      if (u_status_monitor.records_waiting() > 0) draw = draw % 8;
      else if (u_status_monitor.release_near() && draw % 2 == 0) draw = 9;
      target = (draw < 4) ? REG_WARP_OCCUPIED : (draw < 8) ? REG_WARP_HALTED : REG_WARP_BARRIER;
      apb.read(target, data);
      repeat (rng.below(2)) @(posedge clk);
    end
  endtask

  task automatic flow_warp_state();
    arm_program();
    enter_reset();
    watch <= 1'b1;
    leave_reset();

    status_reading = 1'b1;
    fork
      warp_state_reader();
    join_none
    wait_program_done();
    status_reading = 1'b0;
    while (apb.busy) @(posedge clk);

    close_window();
    check_counters();
    check_idle();
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Directed pool tests fail when their situation never arose, because the
  // bound they target was then not checked at all.
  localparam int unsigned LSU_STALL_MEETINGS = 40;
  localparam int unsigned CAP_MEETINGS = 40;
  localparam int unsigned STRESS_CYCLES = 1000;
  localparam int unsigned STRESS_RELEASES = 20;
  localparam int unsigned FETCH_MEETINGS = 10;
  localparam int unsigned SHARED_MOVES = 10;

  task automatic check_scenario();
    case (test_name)
      "double_wake": begin
        if (u_pool_check.double_wakes_barrier == 0)
          tb_fail("no SFU and load wake in one cycle with barrier-release candidates waiting");
        if (u_pool_check.wake_checked == 0) tb_fail("no wake met the conditions of the bound");
      end
      "elided_two_writes": begin
        if (u_pool_check.restart_wakes_aged == 0)
          tb_fail("no wake bound judged from a restarting write with an aged launch candidate waiting");
      end
      "aged_promotion": begin
        if (u_pool_check.aged_barrier == 0)
          tb_fail("no barrier-release candidate reached the aged limit");
      end
      "starvation_intermittent": begin
        if (u_pool_check.sfu_starved_issues == 0)
          tb_fail("no SFU instruction was held back by the quota while starving");
      end
      "launch_half_choice": begin
        if (u_pool_check.half_forced == 0)
          tb_fail("no launch met one half full of draining warps");
      end
      "lsu_stall_follower": begin
        if (u_pool_check.follower_stalls < LSU_STALL_MEETINGS)
          tb_fail($sformatf("follower held behind a stalled store beside another warp's store in %0d cycles",
                            u_pool_check.follower_stalls));
      end
      "tag_reserve_both": begin
        if (u_pool_check.tag_starved_both == 0)
          tb_fail("no cycle with a warp of each scheduler starving on a load tag");
      end
      "tag_reserve_collector": begin
        if (u_pool_check.tag_starved_full == 0)
          tb_fail("no warp starved on a load tag with every collector busy");
        if (u_pool_check.alu_issue_no_tag == 0) tb_fail("no ALU issue while a warp starved on a tag");
      end
      "reserve_halt": begin
        if (u_pool_check.reserve_halts == 0)
          tb_fail("no load error on the longest-waiting starving warp");
      end
      "wake_vs_aged": begin
        if (u_pool_check.wake_overdue_checked == 0)
          tb_fail("no wake met two free slots with the overdue candidate waiting");
      end
      "aged_order": begin
        if (u_pool_check.aged_tracked_count == 0) tb_fail("no candidate reached the aged limit");
        if (u_pool_check.overdue_checks == 0)
          tb_fail("no slot freed while an overdue candidate waited");
      end
      "quota_cap": begin
        if (u_pool_check.cap_meetings < CAP_MEETINGS)
          tb_fail($sformatf("place cap met with the LSU stalled and an ALU warp waiting in %0d cycles",
                            u_pool_check.cap_meetings));
        for (int s = 0; s < NUM_SCHED; s++) begin
          if (u_collector_check.worst[s] < u_collector_check.LONG_COLLECTORS)
            tb_fail($sformatf("scheduler %0d never had %0d collectors with SFU or LSU work", s,
                              u_collector_check.LONG_COLLECTORS));
        end
      end
      "sfu_slow": begin
        if (u_pool_check.sfu_place_windows == 0)
          tb_fail("no SFU wait over the bound that only the place limits exempt");
      end
      "lsu_place_barrier": begin
        if (u_pool_check.lsu_heads_places == 0)
          tb_fail("no cycle with every active warp at a load or store and both LSU places taken");
        if (u_pool_check.lsu_place_windows == 0)
          tb_fail("no LSU wait over the bound that only the place limits exempt");
      end
      "release_wake": begin
        if (u_pool_check.release_wakes == 0)
          tb_fail("no judged wake landed beside a barrier release of two or more warps");
      end
      "saturated_tag_order": begin
        if (u_pool_check.full_load_waits == 0)
          tb_fail("no load warp at the top wait count saw another warp take a tag");
        if (u_pool_check.most_full_takes > ACTIVE_SLOTS - 1)
          tb_bound_fail($sformatf("%0d tags taken by other warps while a load warp waited at the top count",
                            u_pool_check.most_full_takes));
      end
      "random_stress": begin
        if (u_pool_check.lsu_saturated_cycles < STRESS_CYCLES ||
            u_pool_check.sfu_saturated_cycles < STRESS_CYCLES ||
            u_pool_check.tags_exhausted_cycles < STRESS_CYCLES) begin
          tb_fail($sformatf("LSU saturated %0d, SFU saturated %0d, tags exhausted %0d cycles, %0d needed each",
                            u_pool_check.lsu_saturated_cycles, u_pool_check.sfu_saturated_cycles,
                            u_pool_check.tags_exhausted_cycles, STRESS_CYCLES));
        end
        if (u_pool_check.stall_launches == 0) tb_fail("no launch while the LSU was stalled");
        if (u_pool_check.barrier_releases < STRESS_RELEASES)
          tb_fail($sformatf("%0d barrier releases seen", u_pool_check.barrier_releases));
      end
      "fault_load_meet": begin
        if (u_meet_monitor.fault_error_same == 0)
          tb_fail("no precise fault met a load error of its warp in one cycle");
      end
      "barrier_finish_meet": begin
        if (u_meet_monitor.bar_exit_same + u_meet_monitor.bar_exit_adjacent == 0 ||
            u_meet_monitor.bar_fault_same + u_meet_monitor.bar_fault_adjacent == 0)
          tb_fail("no BAR within a cycle of the exit or the fault of its partner");
        if (NUM_SCHED > 1 && u_meet_monitor.bar_exit_same == 0)
          tb_fail("no BAR and EXIT of one group selected in one cycle");
        if (u_meet_monitor.error_at_release == 0)
          tb_fail("no load error at a barrier within a cycle of the last arrival");
      end
      "halt_parked_fetch": begin
        if (u_meet_monitor.halt_parked == 0) tb_fail("no load error halted a warp with a fetch parked");
      end
      "exit_error_meet": begin
        if (u_meet_monitor.exit_error_same == 0) tb_fail("no load error met the EXIT of its warp");
      end
      "barrier_zero_launch": begin
        if (u_meet_monitor.zero_launch_at_bar == 0)
          tb_fail("no zero-mask launch met a warp of its group at the barrier");
      end
      "fault_pop_race": begin
        if (u_fault_service.pops_empty_push == 0)
          tb_fail("no pop of an empty queue met a push");
        if (u_fault_service.pops_full == 0 || u_fault_service.pushes_after_full_pop == 0)
          tb_fail("no pop of a full queue was followed at once by a waiting record");
      end
      "fetch_meet": begin
        if (u_order_monitor.meetings_judged < FETCH_MEETINGS)
          tb_fail($sformatf("%0d fetch meetings judged", u_order_monitor.meetings_judged));
      end
      "fetch_saturation": check_fetch_saturation();
      "shared_pipe_order": begin
        if (u_order_monitor.sfu_both < SHARED_MOVES || u_order_monitor.lsu_both < SHARED_MOVES)
          tb_fail($sformatf("shared dispatch moves judged against the other scheduler: SFU %0d, LSU %0d",
                            u_order_monitor.sfu_both, u_order_monitor.lsu_both));
      end
      "warp_state_reads": begin
        if (u_status_monitor.missing() != 0)
          tb_fail($sformatf("%0d event and offset pairs without a judged read", u_status_monitor.missing()));
        if (u_status_monitor.releases == 0) tb_fail("no barrier release seen");
      end
      "record_push_order": begin
        if (u_pool_check.record_bypasses == 0)
          tb_fail("no zero-mask launch below a waiting record with the queue full");
      end
      default: ;
    endcase
  endtask

  // Pool view and status registers for a hang report. The reads go through
  // the same bus as the fault handler, so the handler is stopped first.
  task automatic report_hang();
    apb_data_t value;
    apb_addr_t targets[$];
    string     names  [$];

    $display("HANG pool: active 0x%08h ready 0x%08h dep_ready 0x%08h candidate 0x%08h",
             trace.warp_active, trace.warp_ready, trace.warp_dep_ready, trace.warp_candidate);
    background   = 1'b0;
    polling      = 1'b0;
    fault_enable <= 1'b0;
    targets = '{
        REG_STATUS,
        REG_WARP_OCCUPIED,
        REG_WARP_ACTIVE,
        REG_WARP_BARRIER,
        REG_WARP_HALTED,
        REG_FAULT_INFO
    };
    names = '{"STATUS", "WARP_OCCUPIED", "WARP_ACTIVE", "WARP_BARRIER", "WARP_HALTED", "FAULT_INFO"};
    foreach (targets[i]) begin
      apb.read(targets[i], value);
      $display("HANG %s 0x%08h", names[i], value);
    end
    $display("HANG launch index %0d of the list, %0d completions, %0d records pending",
             launch_index, completions - program_start, faults_pending);
  endtask

  task automatic end_test();
    int model_errors;
    int scenario_errors;
    int total;

    if (ending) return;
    ending = 1'b1;
    if (watchdog_expired) report_hang();
    u_pool_check.report();
    u_collector_check.report();
    u_fault_service.report();
    u_meet_monitor.report();
    u_order_monitor.report();
    u_status_monitor.report();
    scenario_errors = tb_errors - tb_bound_errors;
    check_scenario();
    scenario_errors = tb_errors - tb_bound_errors - scenario_errors;

    model_errors = mws_model_final();
    total = tb_errors + trace_errors + port_errors + protocol_errors + invariant_errors +
        pool_errors + collector_errors + fault_errors + meet_errors + order_errors + status_errors +
        apb.errors + model_errors;
    $display(
        "ERRORS tb=%0d trace=%0d ports=%0d protocol=%0d invariant=%0d pool=%0d collectors=%0d faults=%0d meet=%0d order=%0d status=%0d apb=%0d model=%0d",
        tb_errors, trace_errors, port_errors, protocol_errors, invariant_errors, pool_errors,
        collector_errors, fault_errors, meet_errors, order_errors, status_errors, apb.errors,
        model_errors);
    if (total == 0) begin
      $display("TEST %s seed %0d: PASS", test_name, seed);
      $finish;
    end else if (total == scenario_errors) begin
      // End with $finish rather than $fatal, so that the exit status still
      // tells whether a bound assertion fired during the run.
      $display("TEST %s seed %0d: FAIL (scenario check only, %0d errors)", test_name, seed, total);
      $finish;
    end else begin
      $display("TEST %s seed %0d: FAIL (%0d errors)", test_name, seed, total);
      $fatal(1, "test failed");
    end
  endtask

  always @(posedge clk) begin
    if (watchdog_expired) end_test();
  end

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin : main
    string case_dir;
    int    reset_at;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng.reseed(seed);

    case (test_name)
      "apb_regs":                                                   program_name = "smoke";
      "issue_enable", "reset_mid", "random_init", "perf_random_mix": program_name = "random_mix";
      default:                                                      program_name = test_name;
    endcase
    void'($value$plusargs("program=%s", program_name));
    if ($value$plusargs("cases=%s", case_dir)) mws_model_set_case_dir(case_dir);

    $display("TEST %s seed %0d variant %s program %s", test_name, seed, (VARIANT != 0) ? "B" : "A",
             program_name);
    if (mws_model_init(program_name, seed, VARIANT) != 0) begin
      $display("TEST %s seed %0d: FAIL (1 errors)", test_name, seed);
      $fatal(1, "reference model refused program %s", program_name);
    end
    load_knobs();
    fetch_order_enable    = test_name inside {"fetch_meet", "fetch_saturation"};
    dispatch_order_enable = test_name == "shared_pipe_order";
    status_enable         = test_name == "warp_state_reads";

    @(posedge clk);
    case (test_name)
      "apb_regs":     flow_apb_regs();
      "issue_enable": flow_issue_enable();
      "fault_pop_race": flow_fault_pop_race();
      "done_order":     flow_done_order();
      "warp_state_reads": flow_warp_state();
      "reset_mid": begin
        reset_at = (reset_cycle > 0) ? reset_cycle : int'(rng.between(200, 1200));
        flow_program(reset_at);
      end
      default:        flow_program(reset_cycle);
    endcase

    end_test();
  end

endmodule
