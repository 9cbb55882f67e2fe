rtl/lsu/pkg/mws_lsu_pkg.sv
rtl/lsu/if/mws_lsu_spart_if.sv
rtl/lsu/if/mws_lsu_pass_if.sv
rtl/lsu/if/mws_lsu_event_if.sv
rtl/lsu/core/mws_lsu_bank_sched.sv
rtl/lsu/checkers/mws_lsu_bank_sched_checker.sv
dv/unit/lsu_bank_sched/tb_mws_lsu_bank_sched.sv
