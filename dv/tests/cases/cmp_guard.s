; =============================================================================
; cmp_guard.s
; Compares followed at once by instructions they guard
; =============================================================================

.knob max_cycles=20000

start:  s2r r0, lane
        s2r r10, rank
        movi r9, 0
        movi r1, 5
        movi r2, 100
        movi r11, 0x40000
        movi r12, 16
        imad r11, r10, r12, r11
        s2r r13, wg
        movi r14, 64
        imad r11, r13, r14, r11
        iadd r11, r11, r0

        ; partial guard straight after the compare
        isetp.lt p1, r0, r1
        @p1 iadd r2, r0, r1

        ; compare guarded by the compare before it, merging into its guard
        isetp.ge p2, r0, r1
        @!p2 isetp.eq p2, r0, r0

        ; all-false guard straight after the compare: elided
        isetp.lt p3, r0, r9
        @p3 fadd r4, r0, r0

        ; uniform guard on control straight after the compare
        isetp.ge p4, r0, r9
        @p4 bra next
        movi r2, 7
next:   @p1 st [r11+0], r2
        i2f r5, r0
        fsetp.gt p5, r5, r5
        @!p5 fmul r6, r5, r5
        @p5 sin r7, r5
        isetp.lt p6, r0, r1
        @!p6 rcp r8, r5
        isetp.ge p7, r0, r1
        @p7 ld r3, [r11+0]
        @p2 exit
        exit

.launch wg=0 size=2 mask=0xffff pc=start count=2
.launch wg=1 size=2 mask=0x0ff0 pc=start count=2
