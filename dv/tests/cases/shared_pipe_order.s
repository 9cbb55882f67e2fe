; =============================================================================
; shared_pipe_order.s
; SFU and LSU instructions of both schedulers waiting for the shared pipes
; =============================================================================

.knob sfu_req_ready_pct=15
.knob lsu_req_ready_pct=10
.knob lsu_latency_min=2
.knob lsu_latency_max=20
.knob max_cycles=100000

; Sixteen warps, eight on each scheduler, run either SFU instructions or loads
; and stores, and each scheduler gets both kinds. The SFU takes a request in
; about one cycle of ten and the LSU in one of ten, so the collectors of both
; schedulers wait complete for the shared dispatch registers. The operands
; come from registers written by the set-up code, and the results are not
; read. Each warp loads and stores its own words.

special:
        s2r r0, lane
        s2r r1, rank
        s2r r2, wg
        movi r3, 0x40000
        movi r4, 64
        imad r3, r1, r4, r3
        movi r4, 1024
        imad r3, r2, r4, r3
        iadd r3, r3, r0
        i2f r5, r0
        movi r6, 7
        iaddi r7, r0, 1
        st [r3+0], r6
        st [r3+1], r7
        st [r3+2], r6
        iadd r8, r0, r7
        iadd r9, r8, r7
        iadd r8, r9, r0
        rcp r10, r5
        rsq r11, r5
        sin r12, r5
        cos r13, r5
        ex2 r14, r5
        lg2 r15, r5
        rcp r16, r5
        rsq r17, r5
        sin r18, r5
        cos r19, r5
        ex2 r20, r5
        lg2 r21, r5
        rcp r22, r5
        rsq r23, r5
        sin r24, r5
        cos r25, r5
        ex2 r26, r5
        lg2 r27, r5
        rcp r28, r5
        rsq r29, r5
        sin r30, r5
        cos r31, r5
        ex2 r32, r5
        lg2 r33, r5
        exit

memory:
        s2r r0, lane
        s2r r1, rank
        s2r r2, wg
        movi r3, 0x40000
        movi r4, 64
        imad r3, r1, r4, r3
        movi r4, 1024
        imad r3, r2, r4, r3
        iadd r3, r3, r0
        i2f r5, r0
        movi r6, 7
        iaddi r7, r0, 1
        st [r3+0], r6
        st [r3+1], r7
        st [r3+2], r6
        iadd r8, r0, r7
        iadd r9, r8, r7
        iadd r8, r9, r0
        ld r30, [r3+0]
        ld r31, [r3+1]
        st [r3+2], r5
        ld r33, [r3+0]
        ld r34, [r3+1]
        st [r3+5], r5
        ld r36, [r3+0]
        ld r37, [r3+1]
        st [r3+8], r5
        ld r39, [r3+0]
        ld r40, [r3+1]
        st [r3+11], r5
        ld r42, [r3+0]
        ld r43, [r3+1]
        st [r3+14], r5
        ld r45, [r3+0]
        ld r46, [r3+1]
        st [r3+17], r5
        ld r48, [r3+0]
        ld r49, [r3+1]
        st [r3+20], r5
        ld r51, [r3+0]
        ld r52, [r3+1]
        st [r3+23], r5
        exit

.launch wg=0 size=8 mask=0xffff pc=special count=2
.launch wg=0 size=8 mask=0xffff pc=memory count=2
.launch wg=0 size=8 mask=0xffff pc=special count=2
.launch wg=0 size=8 mask=0xffff pc=memory count=2
.launch wg=1 size=8 mask=0xffff pc=special count=2
.launch wg=1 size=8 mask=0xffff pc=memory count=2
.launch wg=1 size=8 mask=0xffff pc=special count=2
.launch wg=1 size=8 mask=0xffff pc=memory count=2
