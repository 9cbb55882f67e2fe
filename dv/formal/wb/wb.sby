[tasks]
prove_a buffers a
prove_b buffers b
arbiter small
cover_a buffers a
cover_arbiter small

[options]
prove_a: mode prove
prove_a: depth 1
prove_b: mode prove
prove_b: depth 1
arbiter: mode prove
cover_a: mode cover
cover_a: depth 16
cover_arbiter: mode cover
cover_arbiter: depth 12

[engines]
prove_a: smtbmc bitwuzla
prove_b: smtbmc bitwuzla
arbiter: abc pdr
cover_a: smtbmc bitwuzla
cover_arbiter: smtbmc bitwuzla

[script]
a: read_slang --unroll-limit=100000 -G NUM_SCHED=1 -G NUM_BANKS=4 mws_pkg.sv mws_credit_if.sv mws_ldtag_if.sv mws_issue_if.sv mws_rf_if.sv mws_wb_if.sv mws_write_arbiter.sv mws_writeback.sv mws_writeback_formal.sv --top mws_writeback_formal
b: read_slang --unroll-limit=100000 -G NUM_SCHED=2 -G NUM_BANKS=8 mws_pkg.sv mws_credit_if.sv mws_ldtag_if.sv mws_issue_if.sv mws_rf_if.sv mws_wb_if.sv mws_write_arbiter.sv mws_writeback.sv mws_writeback_formal.sv --top mws_writeback_formal
buffers: prep -top mws_writeback_formal
small: read_slang -G ALU_ENTRIES=4 -G SFU_ENTRIES=2 -G LSU_ENTRIES=2 -G NUM_BANKS=2 mws_write_arbiter.sv mws_write_arbiter_formal.sv --top mws_write_arbiter_formal
small: prep -top mws_write_arbiter_formal

[files]
rtl/pkg/mws_pkg.sv
rtl/if/mws_credit_if.sv
rtl/if/mws_ldtag_if.sv
rtl/if/mws_issue_if.sv
rtl/if/mws_rf_if.sv
rtl/if/mws_wb_if.sv
rtl/core/mws_write_arbiter.sv
rtl/core/mws_writeback.sv
dv/formal/wb/mws_writeback_formal.sv
dv/formal/wb/mws_write_arbiter_formal.sv
