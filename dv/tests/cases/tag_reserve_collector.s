; =============================================================================
; tag_reserve_collector.s
; A warp starving on a load tag beside ALU chains
; =============================================================================

; Four warps take all 32 tags with eight loads each, held for 600 cycles, and
; then wait at a ninth load for a tag. Eight warps run accumulate chains, so
; their consumers hold collectors while they wait for a forwarded result and
; the collectors are often all busy when a load warp starts to starve. The
; ALU warps must keep issuing while no tag is free.
.knob lsu_latency_min=600
.knob lsu_latency_max=600
.knob max_cycles=40000

loads:  s2r r0, lane
        s2r r1, rank
        movi r2, 0x90000
        movi r3, 256
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        ld r4, [r2+0]
        ld r5, [r2+16]
        ld r6, [r2+32]
        ld r7, [r2+48]
        ld r8, [r2+64]
        ld r9, [r2+80]
        ld r10, [r2+96]
        ld r11, [r2+112]
        ld r12, [r2+128]
        iadd r13, r4, r5
        iadd r13, r13, r6
        iadd r13, r13, r7
        iadd r13, r13, r8
        iadd r13, r13, r9
        iadd r13, r13, r10
        iadd r13, r13, r11
        iadd r13, r13, r12
        st [r2+160], r13
        exit

alu:    s2r r0, lane
        movi r9, 0
        movi r2, 250
        i2f r3, r0
        i2f r4, r0
aloop:  ffma r3, r3, r3, r3
        ffma r4, r4, r4, r4
        fmin r3, r3, r4
        iaddi r2, r2, -1
        isetp.gt p1, r2, r9
        @p1 bra aloop
        exit

.launch wg=0 size=4 mask=0xffff pc=loads count=4
.launch wg=1 size=8 mask=0xffff pc=alu count=8
