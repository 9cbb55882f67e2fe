; =============================================================================
; accumulate_chain.s
; Accumulator chains that write their own source
; =============================================================================

.knob max_cycles=20000

start:  s2r r0, lane
        movi r1, 3
        i2f r1, r1
        i2f r2, r0
        movi r10, 0
        movi r11, 0
        movi r9, 8
        isetp.lt p1, r0, r9

        ; single chain
        ffma r10, r1, r2, r10
        ffma r10, r1, r2, r10
        ffma r10, r1, r2, r10
        ffma r10, r1, r2, r10
        ffma r10, r1, r2, r10
        ffma r10, r1, r2, r10

        ; two interleaved chains
        ffma r10, r2, r2, r10
        imad r11, r0, r0, r11
        ffma r10, r2, r2, r10
        imad r11, r0, r0, r11
        ffma r10, r2, r2, r10
        imad r11, r0, r0, r11

        ; a partial write inside the chain stops forwarding
        iadd r12, r0, r0
        iadd r12, r12, r0
        @p1 iadd r12, r12, r0
        iadd r12, r12, r0
        iadd r12, r12, r0

        ; chain consumer of a chain
        fadd r13, r10, r10
        fadd r13, r13, r10
        iadd r14, r11, r12
        exit

.launch wg=0 size=1 mask=0xffff pc=start
.launch wg=1 size=3 mask=0xffff pc=start count=3
.launch wg=2 size=1 mask=0x00ff pc=start
