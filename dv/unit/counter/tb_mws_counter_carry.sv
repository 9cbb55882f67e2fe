// =============================================================================
// tb_mws_counter_carry.sv
// Counter carry from LO into HI
// =============================================================================

module tb_mws_counter_carry
  import mws_pkg::*;
#(
    parameter longint unsigned CARRY_AT = 64'h1_0000_0000
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned READS = 12;
  localparam int unsigned COUNTER_STRIDE = 8;

  // Counters that count in every cycle of an idle block with its ALU port
  // taking a request in every cycle
  localparam int unsigned NUM_CHECKED = 3;
  localparam int unsigned CHECKED[NUM_CHECKED] = '{CNT_CYCLES, CNT_ALU_BUSY, CNT_STALL_NO_WARP};
  localparam string CHECKED_NAME[NUM_CHECKED] = '{"CYCLES", "ALU_BUSY", "STALL_NO_WARP"};

  // ---------------------------------------------------------------------------
  // Clock, reset and an idle block around the register unit
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic                    apb_psel = 1'b0;
  logic                    apb_penable = 1'b0;
  logic                    apb_pwrite = 1'b0;
  logic [  APB_ADDR_W-1:0] apb_paddr = '0;
  logic [  APB_DATA_W-1:0] apb_pwdata = '0;
  logic [APB_DATA_W/8-1:0] apb_pstrb = '0;
  logic [             2:0] apb_pprot = '0;
  logic [  APB_DATA_W-1:0] apb_prdata;
  logic                    apb_pready;
  logic                    apb_pslverr;
  logic                    irq;
  logic                    issue_en;

  mws_fault_if fault ();
  mws_warp_if warps ();
  mws_pool_if pool ();
  mws_issue_if issue ();

  assign fault.head_valid = 1'b0;
  assign fault.head_rec   = '0;
  assign fault.full       = 1'b0;
  assign fault.count      = '0;
  assign warps.occupied   = '0;
  assign warps.running    = '0;
  assign warps.barrier    = '0;
  assign warps.halted     = '0;
  assign warps.wg         = '0;
  assign warps.rank       = '0;
  assign warps.older      = '0;
  assign pool.active      = '0;
  assign pool.demote      = '0;
  assign pool.head_wanted = '0;
  assign issue.valid      = '0;
  assign issue.warp       = '0;
  assign issue.entry      = '0;
  assign issue.mask       = '0;
  assign issue.to_coll    = '0;
  assign issue.elided     = '0;
  assign issue.taken      = '0;
  assign issue.fault      = '0;
  assign issue.fault_code = '0;
  assign issue.coll       = '0;
  assign issue.fwd        = '0;
  assign issue.fwd_tag    = '0;
  assign issue.load_tag   = '0;
  assign issue.chain      = '0;
  assign issue.chain_tag  = '0;
  assign issue.stall      = '{STALL_NO_WARP};

  mws_csr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .fault      (fault),
      .warps      (warps),
      .pool       (pool),
      .issue      (issue),
      .alu_fire   ('1),
      .issue_en   (issue_en)
  );

  bind mws_csr mws_csr_checker #(.NUM_SCHED(NUM_SCHED)) u_csr_checker (.*);

  // ---------------------------------------------------------------------------
  // APB read, returning the cycle of its access phase
  // ---------------------------------------------------------------------------
  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                      output longint unsigned access);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = address;
    @(negedge clk);
    apb_penable = 1'b1;
    access      = cycle;
    @(posedge clk);
    data = apb_prdata;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reads across the carry
  // ---------------------------------------------------------------------------
  // The checked counters count every cycle from the first one after reset,
  // and a read in the access phase of cycle t sees the cycles up to t - 2.
  // Each LO read is followed by the HI read of its hold register, and each
  // pair must give the 48-bit count of the LO access cycle. The reads start
  // shortly before LO wraps and end after it, and take the counters in turn.
  initial begin : main
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    logic [APB_ADDR_W-1:0] address;
    int unsigned           checked;
    longint unsigned       access;
    longint unsigned       first;
    longint unsigned       expected;
    longint unsigned       seen;
    int                    errors;
    int                    ahead;
    int                    after;

    errors = 0;
    ahead  = 0;
    after  = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    first = cycle;

    // Wait in one long delay, then read around the carry
    #(2 * (CARRY_AT - 3 * READS));
    for (int i = 0; i < 2 * READS; i++) begin
      checked = i % NUM_CHECKED;
      address = APB_ADDR_W'(12'h100 + CHECKED[checked] * COUNTER_STRIDE);
      read(address, low, access);
      read(address + 12'h4, high, expected);
      expected = access - first - 1;
      seen     = {high[15:0], low};
      if (high[31:16] !== '0 || seen !== expected) begin
        errors++;
        $display("ERROR counter: %s reads HI 0x%08h LO 0x%08h at cycle %0d, expected 0x%012h",
                 CHECKED_NAME[checked], high, low, access, expected);
      end
      if (expected < CARRY_AT) ahead++;
      else after++;
      if (i == 0 || i == 2 * READS - 1)
        $display("counter %s HI 0x%04h LO 0x%08h at cycle %0d", CHECKED_NAME[checked], high[15:0],
                 low, access);
    end

    $display("counter reads before the carry %0d, after it %0d", ahead, after);
    if (ahead == 0 || after == 0) errors++;
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
