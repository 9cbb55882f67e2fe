; =============================================================================
; barrier_zero_launch.s
; Zero-mask launches finishing at a waiting barrier
; =============================================================================

; Two warps of each group wait at the barrier when the third is launched with
; a zero mask, so its finish alone completes the barrier count.
.knob launch_gap=60
.knob max_cycles=40000

start:  s2r r0, lane
        s2r r2, rank
        s2r r3, wg
        movi r1, 0x30000
        movi r4, 64
        imad r1, r2, r4, r1
        movi r4, 256
        imad r1, r3, r4, r1
        iadd r1, r1, r0
        st [r1+0], r0
        bar
        ld r5, [r1+0]
        iadd r5, r5, r2
        st [r1+16], r5
        exit

.launch wg=0 size=3 mask=0xffff pc=start count=2
.launch wg=0 size=3 mask=0x0000 pc=start
.launch wg=1 size=3 mask=0x00ff pc=start count=2
.launch wg=1 size=3 mask=0x0000 pc=start
