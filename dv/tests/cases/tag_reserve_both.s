; =============================================================================
; tag_reserve_both.s
; Load warps of both schedulers starving on tags
; =============================================================================

; Twenty-four warps, twelve on each scheduler, ask for four loads at a time
; against 32 tags held for 300 cycles each. Each scheduler then has warps
; whose head is a load that waits only for a tag, and its longest-waiting
; one starves while the other scheduler's does too.
.knob lsu_latency_min=300
.knob lsu_latency_max=300
.knob idle_limit=4000
.knob max_cycles=60000

loads:  s2r r0, lane
        s2r r1, warp
        movi r2, 0x60000
        movi r3, 64
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        movi r9, 0
        movi r10, 0
        movi r11, 4
lloop:  ld r4, [r2+0]
        ld r5, [r2+16]
        ld r6, [r2+32]
        ld r7, [r2+48]
        iadd r8, r4, r5
        iadd r8, r8, r6
        iadd r8, r8, r7
        iadd r9, r9, r8
        iaddi r11, r11, -1
        isetp.gt p1, r11, r10
        @p1 bra lloop
        st [r2+0], r9
        exit

.fill 0x60000 2048 11 3

.launch wg=0 size=12 mask=0xffff pc=loads count=12
.launch wg=1 size=12 mask=0xffff pc=loads count=12
