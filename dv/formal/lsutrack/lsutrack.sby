[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang mws_lsu_pkg.sv mws_lsu_line_if.sv mws_lsu_axi_if.sv mws_lsu_gfill_if.sv mws_lsu_event_if.sv mws_lsu_tracker.sv mws_lsu_axi.sv mws_lsu_tracker_formal.sv --top mws_lsu_tracker_formal
prep -flatten -top mws_lsu_tracker_formal

[files]
rtl/lsu/pkg/mws_lsu_pkg.sv
rtl/lsu/if/mws_lsu_line_if.sv
rtl/lsu/if/mws_lsu_axi_if.sv
rtl/lsu/if/mws_lsu_gfill_if.sv
rtl/lsu/if/mws_lsu_event_if.sv
rtl/lsu/core/mws_lsu_tracker.sv
rtl/lsu/core/mws_lsu_axi.sv
dv/formal/lsutrack/mws_lsu_tracker_formal.sv
