# Collector one-hot, which differs only when no collector is free
[match *]
gold-nomatch coll_onehot
gate-nomatch coll_onehot

# Follower flags with the selection that issues to a collector
[partition *]
merge /follow_(sfu|lsu)_q|issue_to_coll|issue_valid|sel_coll_bound|(override_|greedy_|oldest_)?pick|starve_ready|ready|short_res|lack_coll|coll_any/

# SAT induction takes each small partition in about a second, where one sby
# run per partition took ten. It stalls on the wide issue outputs, so it is
# stopped after a minute and sby takes the partitions it leaves open.
[strategy sat]
use sat
depth 5
timeout 60
