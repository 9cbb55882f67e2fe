// =============================================================================
// mws_issue_if.sv
// Issue events from each scheduler
// =============================================================================

interface mws_issue_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_COLL  = 4
) ();

  localparam int unsigned COLL_W = $clog2(NUM_COLL);

  // Entry leaving the buffer
  logic   [NUM_SCHED-1:0]                                valid;
  logic   [NUM_SCHED-1:0][    WARP_W-1:0]                warp;
  dec_t   [NUM_SCHED-1:0]                                entry;
  logic   [NUM_SCHED-1:0][ NUM_LANES-1:0]                mask;

  // Outcome
  logic   [NUM_SCHED-1:0]                                to_coll;
  logic   [NUM_SCHED-1:0]                                elided;
  logic   [NUM_SCHED-1:0]                                taken;
  logic   [NUM_SCHED-1:0]                                fault;
  fault_e [NUM_SCHED-1:0]                                fault_code;

  // Collector write
  logic   [NUM_SCHED-1:0][    COLL_W-1:0]                coll;
  logic   [NUM_SCHED-1:0][  NUM_SRCS-1:0]                fwd;
  logic   [NUM_SCHED-1:0][  NUM_SRCS-1:0][ALU_TAG_W-1:0] fwd_tag;
  logic   [NUM_SCHED-1:0][LOAD_TAG_W-1:0]                load_tag;

  // Accumulate chain opened on the entry holding chain_tag
  logic   [NUM_SCHED-1:0]                                chain;
  logic   [NUM_SCHED-1:0][ ALU_TAG_W-1:0]                chain_tag;

  // Cycle accounting
  stall_e [NUM_SCHED-1:0]                                stall;

  modport issue(
      output valid, warp, entry, mask, to_coll, elided, taken, fault, fault_code,
      output coll, fwd, fwd_tag, load_tag, chain, chain_tag, stall
  );

  modport sink(
      input valid, warp, entry, mask, to_coll, elided, taken, fault, fault_code,
      input coll, fwd, fwd_tag, load_tag, chain, chain_tag, stall
  );

endinterface
