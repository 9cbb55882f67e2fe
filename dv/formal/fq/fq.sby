[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mws_pkg.sv mws_fault_if.sv mws_fault_queue.sv mws_fault_queue_formal.sv --top mws_fault_queue_formal
prep -top mws_fault_queue_formal

[files]
rtl/pkg/mws_pkg.sv
rtl/if/mws_fault_if.sv
rtl/core/mws_fault_queue.sv
dv/formal/fq/mws_fault_queue_formal.sv
