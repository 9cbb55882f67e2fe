[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang mws_lsu_pkg.sv mws_lsu_open_if.sv mws_lsu_sfill_if.sv mws_lsu_gfill_if.sv mws_lsu_event_if.sv mws_lsu_assembly.sv mws_lsu_assembly_formal.sv --top mws_lsu_assembly_formal
prep -flatten -top mws_lsu_assembly_formal

[files]
rtl/lsu/pkg/mws_lsu_pkg.sv
rtl/lsu/if/mws_lsu_open_if.sv
rtl/lsu/if/mws_lsu_sfill_if.sv
rtl/lsu/if/mws_lsu_gfill_if.sv
rtl/lsu/if/mws_lsu_event_if.sv
rtl/lsu/core/mws_lsu_assembly.sv
dv/formal/lsuasm/mws_lsu_assembly_formal.sv
