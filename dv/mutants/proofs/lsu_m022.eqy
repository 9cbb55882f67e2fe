# Lane pair bits that reach no output are dropped bit by bit in both designs.
# Left in, they would keep the part queue entries, whose diagonal and upper
# triangle differ, from being matched as registers.
[script]
splitcells
splitnets -driver
opt -fast
opt_clean -purge

# Heads, entries and lane pair bits of each queue, one partition a group
[partition *]
merge /spart_part|spart_bus\.part.*/
merge /u_request\.shared_entry.*/
merge /u_request\.(same_bank|same_word).*/
merge /gpart_part|gpart_bus\.part.*/
merge /u_request\.global_entry.*/
merge /u_request\.(global_new|same_line).*/

# Every register is matched, so one step of induction proves a partition
[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
