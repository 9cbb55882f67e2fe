[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mws_opc_core.sv mws_opc_formal.sv --top mws_opc_formal
prep -top mws_opc_formal

[files]
rtl/core/mws_opc_core.sv
dv/formal/opc/mws_opc_formal.sv
