; =============================================================================
; starvation_intermittent.s
; Older warps hold the SFU quota, a younger warp starves
; =============================================================================

; Each older warp feeds an RCP from a two-deep ALU chain, so its RCP holds a
; collector and an SFU quota place until the forwarded operand arrives. The
; SFU itself is seldom busy. The younger warp's RCPs have their operand ready
; and find a free quota place only now and then, and the older warps win
; those places on age until the younger warp starves.
.knob max_cycles=100000

older:  s2r r0, lane
        movi r10, 0
        movi r11, 120
        iaddi r1, r0, 1
        movi r2, 3
oloop:  imul r1, r1, r2
        iadd r12, r1, r2
        i2f r13, r12
        rcp r3, r13
        imul r1, r1, r2
        iadd r12, r1, r2
        i2f r13, r12
        rcp r4, r13
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra oloop
        exit

young:  s2r r0, lane
        movi r10, 0
        movi r11, 100
        iaddi r1, r0, 1
        i2f r4, r1
yloop:  rcp r3, r4
        rcp r5, r4
        rcp r6, r4
        rcp r7, r4
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra yloop
        exit

.launch wg=0 size=12 mask=0xffff pc=older count=12
.launch wg=1 size=2 mask=0xffff pc=young count=2
