[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang mws_lsu_pkg.sv mws_lsu_spart_if.sv mws_lsu_pass_if.sv mws_lsu_event_if.sv mws_lsu_bank_sched.sv mws_lsu_bank_sched_formal.sv --top mws_lsu_bank_sched_formal
prep -flatten -top mws_lsu_bank_sched_formal

[files]
rtl/lsu/pkg/mws_lsu_pkg.sv
rtl/lsu/if/mws_lsu_spart_if.sv
rtl/lsu/if/mws_lsu_pass_if.sv
rtl/lsu/if/mws_lsu_event_if.sv
rtl/lsu/core/mws_lsu_bank_sched.sv
dv/formal/lsusched/mws_lsu_bank_sched_formal.sv
