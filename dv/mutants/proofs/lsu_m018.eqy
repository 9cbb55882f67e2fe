# Counter word, register read data, address select and the registered select
# with its counter index, unmatched
[match *]
gold-nomatch /u_csr\.(select|select_q|counter_hit|counter_index_q|counter_word|read_data)/
gate-nomatch /u_csr\.(select|select_q|counter_hit|counter_index_q|counter_word|read_data)/

# Readers of the registered select
[partition *]
merge /apb_prdata|u_csr\.(base_write|ctrl_write|status_write|mapped|read_only|g_counter\[\d+\]\.low_read)/

# The select register holds its value while no access is set up, so no depth
# of induction shows that it names a counter only with a counter index below
# NUM_COUNTERS. PDR finds that invariant instead.
[strategy sby]
use sby
depth 1
engine abc pdr
