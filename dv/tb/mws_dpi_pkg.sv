// =============================================================================
// mws_dpi_pkg.sv
// Imports of the C reference model
// =============================================================================

package mws_dpi_pkg;

  // ---------------------------------------------------------------------------
  // Test set-up
  // ---------------------------------------------------------------------------
  import "DPI-C" function void mws_model_set_case_dir(input string dir);
  import "DPI-C" function int mws_model_init(
    input string test,
    input int    seed,
    input int    variant
  );
  import "DPI-C" function int mws_model_reset();
  import "DPI-C" function int mws_model_knob(input string name);
  import "DPI-C" function int mws_model_num_launches();
  import "DPI-C" function void mws_model_launch_info(
    input  int index,
    output int wg,
    output int wg_size,
    output int pc,
    output int mask
  );
  import "DPI-C" function void mws_model_launched(
    input int index,
    input int warp_slot
  );

  // ---------------------------------------------------------------------------
  // Environment models
  // ---------------------------------------------------------------------------
  import "DPI-C" function longint mws_imem_read(input int pc);
  import "DPI-C" function int mws_imem_error(input int pc_even);
  import "DPI-C" function int mws_alu_lane(
    input int op,
    input int imm,
    input int warp,
    input int wg,
    input int rank,
    input int lane,
    input int a,
    input int b,
    input int c
  );
  import "DPI-C" function int mws_sfu_lane(
    input int op,
    input int a
  );
  import "DPI-C" function int mws_mem_load(
    input  int addr,
    output int error
  );
  import "DPI-C" function void mws_mem_store(
    input int addr,
    input int data
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  import "DPI-C" function int mws_check_issue(
    input int cycle,
    input int warp,
    input int pc,
    input int elided,
    input int mask
  );
  import "DPI-C" function int mws_check_vwrite(
    input int           cycle,
    input int           warp,
    input int           reg_index,
    input int           pc,
    input int           mask,
    input bit [511:0]   data
  );
  import "DPI-C" function int mws_check_pwrite(
    input int cycle,
    input int warp,
    input int preg,
    input int pc,
    input int mask,
    input int data
  );
  import "DPI-C" function int mws_check_fault(
    input int cycle,
    input int warp,
    input int wg,
    input int code,
    input int more,
    input int pc,
    input int mask
  );
  import "DPI-C" function int mws_check_done(
    input int cycle,
    input int wg,
    input int fault
  );
  import "DPI-C" function int mws_check_alu_req(
    input int           cycle,
    input int           warp,
    input int           pc,
    input int           op,
    input int           mask,
    input int           imm,
    input bit [511:0]   a,
    input bit [511:0]   b,
    input bit [511:0]   c
  );
  import "DPI-C" function int mws_check_sfu_req(
    input int           cycle,
    input int           warp,
    input int           pc,
    input int           op,
    input int           mask,
    input bit [511:0]   a
  );
  import "DPI-C" function int mws_check_lsu_req(
    input int           cycle,
    input int           warp,
    input int           pc,
    input int           store,
    input int           mask,
    input int           imm,
    input bit [511:0]   addr,
    input bit [511:0]   data
  );
  import "DPI-C" function int mws_model_final();

endpackage
