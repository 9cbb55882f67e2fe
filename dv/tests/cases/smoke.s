; =============================================================================
; smoke.s
; Short program touching every pipe
; =============================================================================

.knob max_cycles=20000

start:  s2r r0, lane
        s2r r1, rank
        s2r r2, wg
        movi r3, 0xb0000
        movi r4, 32
        imad r3, r1, r4, r3
        movi r4, 256
        imad r3, r2, r4, r3
        iadd r3, r3, r0
        i2f r5, r0
        movi r6, 4
        isetp.lt p1, r0, r6
        @p1 fmul r5, r5, r5
        rsq r7, r5
        st [r3+0], r5
        ld r8, [r3+0]
        fadd r9, r8, r7
        @!p1 ffma r9, r9, r9, r8
        exit

.launch wg=0 size=2 mask=0xffff pc=start count=2
.launch wg=1 size=1 mask=0x00ff pc=start
