// =============================================================================
// mws_csr_checker.sv
// Assertions on the APB port and counters
// =============================================================================

module mws_csr_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic clk,
    input logic rst_n,

    // Ports of the unit
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,
    input logic [ NUM_SCHED-1:0] alu_fire,
    input logic                  issue_en,

    mws_fault_if.csr  fault,
    mws_issue_if.sink issue,

    // Internal state
    input logic                                                  ctrl_irq_en,
    input logic                                                  ctrl_freeze,
    input logic                                                  counter_clear,
    input logic [NUM_SCHED-1:0][NUM_COUNTERS-1:0][COUNTER_W-1:0] count_value
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic access;

  assign access = apb_psel && apb_penable;

  // ===========================================================================
  // APB
  // ===========================================================================
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !apb_pready && !apb_pslverr)
  else $error("csr: APB response in reset");

  a_no_wait :
  assert property (apb_pready == apb_psel)
  else $error("csr: pready does not follow psel");

  a_error_access :
  assert property (apb_pslverr |-> access)
  else $error("csr: pslverr outside the access phase");

  a_read_data :
  assert property (apb_prdata != '0 |-> access && !apb_pwrite && !apb_pslverr)
  else $error("csr: read data outside a good read");

  a_apb_order :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("csr: setup phase not followed by an access phase");

  // The address decode is registered in the setup phase.
  a_apb_setup :
  assert property (access |-> $past(apb_psel && !apb_penable) && $stable(apb_paddr))
  else $error("csr: access phase without a setup phase at the same address");

  // ===========================================================================
  // Interrupt and control
  // ===========================================================================
  a_irq :
  assert property (##1 irq == $past(ctrl_irq_en && fault.head_valid))
  else $error("csr: irq does not follow IRQ_EN and the queue");

  a_issue_stop :
  assert property (!issue_en |-> issue.valid == '0)
  else $error("csr: issue while ISSUE_EN is 0");

  // ===========================================================================
  // Counters
  // ===========================================================================
  a_clear :
  assert property (counter_clear |=> count_value == '0)
  else $error("csr: counters not cleared");

  // An event is added one cycle after it happens, so a frozen cycle shows
  // as a stable count one cycle later.
  a_freeze :
  assert property (rst_n && ctrl_freeze && !counter_clear ##1 !counter_clear |=> $stable(
      count_value
  ))
  else $error("csr: counter moved for a frozen cycle");

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched
    a_stall_cause :
    assert property (!issue.valid[s] |-> issue.stall[s] != STALL_NONE)
    else $error("csr: scheduler %0d idle cycle without a stall cause", s);

    a_outcome :
    assert property (issue.valid[s] |-> !(issue.elided[s] && issue.fault[s]))
    else $error("csr: scheduler %0d instruction both elided and faulting", s);

    a_alu_busy :
    assert property (rst_n && !ctrl_freeze && !counter_clear ##1 !counter_clear |=>
      count_value[s][CNT_ALU_BUSY] ==
        $past(
        count_value[s][CNT_ALU_BUSY]
    ) + COUNTER_W'($past(
        alu_fire[s], 2
    )))
    else $error("csr: scheduler %0d ALU busy count wrong", s);

    a_cycles :
    assert property (rst_n && !ctrl_freeze && !counter_clear ##1 !counter_clear |=>
      count_value[s][CNT_CYCLES] == $past(
        count_value[s][CNT_CYCLES]
    ) + 1'b1)
    else $error("csr: scheduler %0d cycle counter missed a cycle", s);

    a_issued :
    assert property (rst_n && !ctrl_freeze && !counter_clear ##1 !counter_clear |=>
      count_value[s][CNT_ISSUED] == $past(
        count_value[s][CNT_ISSUED]
    ) + COUNTER_W'($past(
        issue.valid[s] && !issue.fault[s] && !issue.elided[s], 2
    )))
    else $error("csr: scheduler %0d issue count wrong", s);
  end

endmodule
