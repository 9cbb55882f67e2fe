rtl/pkg/mws_pkg.sv
rtl/if/mws_fault_if.sv
rtl/if/mws_warp_if.sv
rtl/if/mws_pool_if.sv
rtl/if/mws_issue_if.sv
rtl/core/mws_csr.sv
rtl/checkers/mws_csr_checker.sv
dv/unit/counter/tb_mws_counter_carry.sv
