// =============================================================================
// mws_lsu_dpi_pkg.sv
// Imports of the Malvasia-LSU C model and generator
// =============================================================================

package mws_lsu_dpi_pkg;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void lsu_model_init(input int seed);
  import "DPI-C" function void lsu_global_set(
    input int unsigned word_addr,
    input int unsigned value
  );
  import "DPI-C" function void lsu_poison_set(
    input int unsigned line,
    input int          kind
  );
  import "DPI-C" function int lsu_model_request(
    input int         store,
    input int         tag,
    input int         warp,
    input int         pc,
    input int         mask,
    input int         imm,
    input bit [511:0] addr,
    input bit [511:0] data,
    input int         smem_en,
    input int         smem_base
  );
  import "DPI-C" function int lsu_model_response(
    input int         tag,
    input bit [511:0] data,
    input int         error
  );
  import "DPI-C" function int lsu_model_outstanding();
  import "DPI-C" function void lsu_model_reset();
  import "DPI-C" function void lsu_model_idle();
  import "DPI-C" function int lsu_model_write_errors();
  import "DPI-C" function int lsu_model_first_error(
    output int unsigned line,
    output int          warp,
    output int          pc
  );
  import "DPI-C" function void lsu_model_clear_error_log();
  import "DPI-C" function int lsu_model_shared_known(
    input  int unsigned offset,
    output int unsigned value
  );

  // ---------------------------------------------------------------------------
  // Generator
  // ---------------------------------------------------------------------------
  import "DPI-C" function void lsu_gen_config(
    input int profile,
    input int smem_en,
    input int smem_base
  );
  import "DPI-C" function void lsu_gen_next(
    output int         store,
    output int         mask,
    output int         imm,
    output bit [511:0] addr,
    output bit [511:0] data,
    output int         warp,
    output int         pc
  );
  import "DPI-C" function int unsigned lsu_gen_rand(input int unsigned bound);

endpackage
