[tasks]
prove_a prove a
prove_b prove b
cover_a cover a
cover_b cover b

[options]
prove_a: mode prove
prove_a: depth 2
prove_b: mode prove
prove_b: depth 2
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
a: read_slang -G NUM_SCHED=1 mws_pkg.sv mws_issue_if.sv mws_ldtag_if.sv mws_load_tags.sv mws_load_tags_formal.sv --top mws_load_tags_formal
b: read_slang -G NUM_SCHED=2 mws_pkg.sv mws_issue_if.sv mws_ldtag_if.sv mws_load_tags.sv mws_load_tags_formal.sv --top mws_load_tags_formal
prep -top mws_load_tags_formal

[files]
rtl/pkg/mws_pkg.sv
rtl/if/mws_issue_if.sv
rtl/if/mws_ldtag_if.sv
rtl/core/mws_load_tags.sv
dv/formal/ldtag/mws_load_tags_formal.sv
