// =============================================================================
// mws_lsu_csr_checker.sv
// Assertions on the APB port, status and counters
// =============================================================================

module mws_lsu_csr_checker
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_cfg_if.csr   cfg,
    mws_lsu_event_if.csr events,

    // Ports of the unit
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [  APB_DATA_W-1:0] apb_prdata,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic                    irq,
    input logic                    idle,

    // Internal state
    input logic                                   ctrl_smem_en,
    input logic                                   ctrl_irq_write_en,
    input logic                                   ctrl_irq_proto_en,
    input logic                                   ctrl_freeze,
    input logic                                   counter_clear,
    input logic                                   status_write,
    input logic                                   write_err,
    input logic                                   proto_err,
    input logic                                   log_valid,
    input logic [      LINE_W-1:0]                log_line,
    input logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_value
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as seen at the last edge. disable iff reads rst_n unsampled, so a
  // reset that ends at a clock edge would otherwise enable the properties on
  // values sampled in the last reset cycle.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  default disable iff (!rst_n || !rst_n_q);

  logic access;
  logic setup;

  assign access = apb_psel && apb_penable;
  assign setup  = apb_psel && !apb_penable;

  // ===========================================================================
  // APB
  // ===========================================================================
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !apb_pready && !apb_pslverr && apb_prdata == '0)
  else $error("csr: APB response in reset");

  a_no_wait :
  assert property (apb_pready == apb_psel)
  else $error("csr: pready does not follow psel");

  a_error_access :
  assert property (apb_pslverr |-> access)
  else $error("csr: pslverr outside the access phase");

  a_strobe_error :
  assert property (access && apb_pwrite && apb_pstrb != '1 |-> apb_pslverr)
  else $error("csr: partial write accepted");

  a_read_data :
  assert property (apb_prdata != '0 |-> access && !apb_pwrite && !apb_pslverr)
  else $error("csr: read data outside a good read");

  a_apb_order :
  assert property (setup |=> access)
  else $error("csr: setup phase not followed by an access phase");

  // The address decode is registered in the setup phase.
  a_apb_setup :
  assert property (access |-> $past(setup) && $stable(apb_paddr))
  else $error("csr: access phase without a setup phase at the same address");

  // ===========================================================================
  // Control, status and interrupt
  // ===========================================================================
  a_cfg :
  assert property (cfg.smem_en == ctrl_smem_en)
  else $error("csr: smem_en does not follow CTRL");

  a_irq :
  assert property (##1 irq == $past(
      (write_err && ctrl_irq_write_en) || (proto_err && ctrl_irq_proto_en)
  ))
  else $error("csr: irq does not follow the status bits and their enables");

  a_idle :
  assert property (idle == !(events.request_busy || events.sched_busy || events.smem_busy
                             || events.coalescer_busy || events.tracker_busy || events.axi_busy
                             || events.assembly_busy))
  else $error("csr: idle does not follow the busy flags");

  a_write_err_set :
  assert property (events.write_done && events.write_error |=> write_err)
  else $error("csr: write error not recorded");

  a_proto_err_set :
  assert property (events.r_stray || events.b_stray |=> proto_err)
  else $error("csr: stray response not recorded");

  a_write_err_hold :
  assert property (write_err && !status_write |=> write_err)
  else $error("csr: WRITE_ERR cleared without a write");

  a_proto_err_hold :
  assert property (proto_err && !status_write |=> proto_err)
  else $error("csr: PROTO_ERR cleared without a write");

  a_log_first :
  assert property (events.write_done && events.write_error && !write_err |=> log_valid
                   && log_line == $past(
      events.write_line
  ))
  else $error("csr: first write error not logged");

  a_log_hold :
  assert property (write_err |=> $stable(log_line))
  else $error("csr: log overwritten while WRITE_ERR is set");

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [NUM_COUNTERS-1:0] event_seen;

  always_comb begin
    event_seen                   = '0;
    event_seen[CNT_LOADS]        = events.load_taken;
    event_seen[CNT_STORES]       = events.store_taken;
    event_seen[CNT_LINE_READS]   = events.line_read;
    event_seen[CNT_LINE_WRITES]  = events.line_write;
    event_seen[CNT_PASSES]       = events.pass;
    event_seen[CNT_CONFLICTS]    = events.conflict_pass;
    event_seen[CNT_HAZARD_STALL] = events.hazard_stall;
    event_seen[CNT_TABLE_STALL]  = events.table_stall;
    event_seen[CNT_REQ_STALL]    = events.req_stall;
  end

  a_clear :
  assert property (counter_clear |=> count_value == '0)
  else $error("csr: counters not cleared");

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    // A counter moves up by one or stays, and only a clear takes it down.
    a_monotonic :
    assert property (!counter_clear |=> count_value[k] == $past(
        count_value[k]
    ) || count_value[k] == $past(
        count_value[k]
    ) + 1'b1)
    else $error("csr: counter %0d moved other than by one", k);

    a_count :
    assert property (!counter_clear |=> count_value[k] == $past(
        count_value[k]
    ) + COUNTER_W'($past(
        event_seen[k] && !ctrl_freeze
    )))
    else $error("csr: counter %0d does not follow its event", k);
  end

endmodule

bind mws_lsu_csr mws_lsu_csr_checker u_csr_checker (.*);
