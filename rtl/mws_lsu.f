rtl/lsu/pkg/mws_lsu_pkg.sv
rtl/lsu/if/mws_lsu_cfg_if.sv
rtl/lsu/if/mws_lsu_spart_if.sv
rtl/lsu/if/mws_lsu_gpart_if.sv
rtl/lsu/if/mws_lsu_open_if.sv
rtl/lsu/if/mws_lsu_pass_if.sv
rtl/lsu/if/mws_lsu_sfill_if.sv
rtl/lsu/if/mws_lsu_line_if.sv
rtl/lsu/if/mws_lsu_axi_if.sv
rtl/lsu/if/mws_lsu_gfill_if.sv
rtl/lsu/if/mws_lsu_event_if.sv
rtl/lsu/core/mws_lsu_request.sv
rtl/lsu/core/mws_lsu_bank_sched.sv
rtl/lsu/ram/mws_lsu_smem_bank.sv
rtl/lsu/core/mws_lsu_smem.sv
rtl/lsu/core/mws_lsu_coalescer.sv
rtl/lsu/core/mws_lsu_tracker.sv
rtl/lsu/core/mws_lsu_axi.sv
rtl/lsu/core/mws_lsu_assembly.sv
rtl/lsu/core/mws_lsu_csr.sv
rtl/lsu/top/mws_lsu_top.sv
