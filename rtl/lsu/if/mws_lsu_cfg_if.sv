// =============================================================================
// mws_lsu_cfg_if.sv
// Shared-memory window from the registers
// =============================================================================

interface mws_lsu_cfg_if
  import mws_lsu_pkg::*;
();

  logic                   smem_en;
  logic [SMEM_BASE_W-1:0] smem_base;

  modport csr(output smem_en, smem_base);

  modport request(input smem_en, smem_base);

endinterface
