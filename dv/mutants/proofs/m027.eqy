# Chain tag and chain flag of each warp inside the scoreboard
[match *]
gold-nomatch /u_scoreboard\.g_warp\[\d+\]\.chain_(tag|ok)/
gate-nomatch /u_scoreboard\.g_warp\[\d+\]\.chain_(tag|ok)/
gold-nomatch /sb_bus\.chain(_tag)?/
gate-nomatch /sb_bus\.chain(_tag)?/

# Masked tag with its flag
[partition *]
merge chain chain_tag
