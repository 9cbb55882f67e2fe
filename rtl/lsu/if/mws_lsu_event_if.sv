// =============================================================================
// mws_lsu_event_if.sv
// Counter events, error reports and busy flags
// =============================================================================

interface mws_lsu_event_if
  import mws_lsu_pkg::*;
();

  // Request stage
  logic load_taken;
  logic store_taken;
  logic req_stall;
  logic request_busy;

  // Shared path
  logic pass;
  logic conflict_pass;
  logic sched_busy;
  logic smem_busy;

  // Global path
  logic              coalescer_busy;
  logic              hazard_stall;
  logic              table_stall;
  logic              tracker_busy;
  logic              write_done;
  logic              write_error;
  logic [LINE_W-1:0] write_line;
  logic [WARP_W-1:0] write_warp;
  logic [  PC_W-1:0] write_pc;

  // AXI manager
  logic line_read;
  logic line_write;
  logic r_stray;
  logic b_stray;
  logic axi_busy;

  // Load assembly
  logic assembly_busy;

  modport request(output load_taken, store_taken, req_stall, request_busy);

  modport sched(output pass, conflict_pass, sched_busy);

  modport smem(output smem_busy);

  modport coalescer(output coalescer_busy);

  modport tracker(
      output hazard_stall, table_stall, tracker_busy, write_done, write_error, write_line,
      write_warp, write_pc
  );

  modport axi(output line_read, line_write, r_stray, b_stray, axi_busy);

  modport assembly(output assembly_busy);

  modport csr(
      input load_taken, store_taken, req_stall, request_busy, pass, conflict_pass, sched_busy,
      smem_busy, coalescer_busy, hazard_stall, table_stall, tracker_busy, write_done, write_error,
      write_line, write_warp, write_pc, line_read, line_write, r_stray, b_stray, axi_busy,
      assembly_busy
  );

endinterface
