# Free ALU tag and the allocation it selects, unmasked
[match *]
gold-nomatch /credit_bus\.alu_(free|free_tag|alloc)|u_writeback\.alu_alloc_hit/
gate-nomatch /credit_bus\.alu_(free|free_tag|alloc)|u_writeback\.alu_alloc_hit/

# Free flag with the entry state written on an allocation
[partition *]
merge /alu_free|alu_free_tag|fwd_(ok|warp|reg)|u_writeback\.(alu_[a-z]+_q|target_q|entry_bank)/
