; =============================================================================
; tags_exhausted.s
; All 32 load tags in use while another warp runs ALU work
; =============================================================================

.knob lsu_latency_min=600
.knob lsu_latency_max=600
.knob max_cycles=40000

; Eight warps issue four independent loads each, then a fifth that needs a tag
loads:  s2r r0, lane
        s2r r1, rank
        movi r2, 0x90000
        movi r3, 128
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        ld r4, [r2+0]
        ld r5, [r2+16]
        ld r6, [r2+32]
        ld r7, [r2+48]
        ld r8, [r2+64]
        iadd r9, r4, r5
        iadd r9, r9, r6
        iadd r9, r9, r7
        iadd r9, r9, r8
        st [r2+96], r9
        exit

alu:    s2r r0, lane
        movi r9, 0
        movi r2, 200
        i2f r3, r0
aloop:  ffma r3, r3, r3, r3
        fmin r3, r3, r3
        iaddi r2, r2, -1
        isetp.gt p1, r2, r9
        @p1 bra aloop
        exit

.launch wg=0 size=8 mask=0xffff pc=loads count=8
.launch wg=1 size=1 mask=0xffff pc=alu
