rtl/pkg/mws_pkg.sv
rtl/if/mws_launch_if.sv
rtl/if/mws_sb_if.sv
rtl/if/mws_warp_if.sv
rtl/if/mws_pool_if.sv
rtl/core/mws_pool_sched.sv
rtl/core/mws_pool.sv
rtl/checkers/mws_pool_checker.sv
dv/unit/pool/tb_mws_pool.sv
