; =============================================================================
; dep_pair.s
; Back-to-back dependent ALU pairs
; =============================================================================

.knob max_cycles=20000

start:  s2r r0, lane
        s2r r1, warp
        iadd r2, r0, r1
        iadd r3, r2, r2
        imul r4, r3, r2
        imad r5, r4, r3, r2
        movi r6, 3
        i2f r6, r6
        i2f r7, r0
        fmul r8, r7, r6
        fadd r9, r8, r8
        ffma r10, r9, r8, r7
        f2i r11, r10
        iadd r12, r11, r5
        iadd r12, r12, r12
        iadd r12, r12, r12
        xor r13, r12, r4
        shl r14, r13, r0
        sra r15, r14, r0
        imin r16, r15, r12
        imax r17, r16, r13
        iaddi r18, r17, -12345
        exit

; One warp alone, then a group whose warps interleave
.launch wg=0 size=1 mask=0xffff pc=start
.launch wg=1 size=3 mask=0xffff pc=start count=3
