# Lowest free slot and lowest pushing warp, unmasked
[match *]
gold-nomatch /launch_bus\.(warp|start)|u_lifecycle\.(launch_)?slot|slot/
gate-nomatch /launch_bus\.(warp|start)|u_lifecycle\.(launch_)?slot|slot/
gold-nomatch /u_lifecycle\.(launch_fire|launch_take|push_warp|push_fire|push_grant)/
gate-nomatch /u_lifecycle\.(launch_fire|launch_take|push_warp|push_fire|push_grant)/
gold-nomatch /fault_bus\.push_(rec|valid)/
gate-nomatch /fault_bus\.push_(rec|valid)/

# Launch and push qualifiers with the state written under them
[partition *]
merge /launch_ready|launch_slot|start|start_warp|push_valid|push_rec|older|warp_rank|warp_wg|u_lifecycle\.(arrived|finished|free_now|push_after|record_[a-z]+|state)/

# The merged partition holds most of the warp state. Its base case ran for
# over 15 minutes at depth 4, and one step of induction already proves it.
[strategy sby]
use sby
depth 1
engine smtbmc yices
