; =============================================================================
; quota_cap.s
; Stalled LSU and busy SFU beside an ALU warp
; =============================================================================

; The LSU takes no request for 600 cycles after reset and the SFU accepts at
; half its rate. In variant A the two store warps fill the LSU places of the
; one scheduler and the four SFU warps its SFU places. In variant B each
; scheduler gets one store warp, whose second and third stores wait in a
; collector and as a follower, and two SFU warps. The youngest warps run only
; independent ALU instructions and must keep being selected, because the two
; stalled pipes together may hold only three collectors of a scheduler.
.knob lsu_stall_start=1
.knob lsu_stall_cycles=600
.knob sfu_req_ready_pct=50
.knob max_cycles=40000

store:  s2r r0, lane
        movi r1, 3
        s2r r2, warp
        movi r3, 64
        movi r4, 0x60000
        imad r2, r2, r3, r4
        iadd r2, r2, r0
        st [r2+0], r0
        st [r2+16], r1
        st [r2+32], r0
        st [r2+48], r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r10, r11
        st [r2+0], r12
        exit

sfu:    s2r r0, lane
        iaddi r1, r0, 1
        i2f r2, r1
        movi r20, 0
        movi r21, 30
sloop:  rcp r3, r2
        rsq r4, r2
        rcp r5, r2
        rsq r6, r2
        rcp r7, r2
        rsq r8, r2
        rcp r9, r2
        rsq r10, r2
        iaddi r21, r21, -1
        isetp.gt p1, r21, r20
        @p1 bra sloop
        exit

alu:    s2r r0, lane
        movi r1, 7
        movi r20, 0
        movi r21, 120
aloop:  iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iaddi r21, r21, -1
        isetp.gt p1, r21, r20
        @p1 bra aloop
        exit

.launch wg=0 size=2 mask=0xffff pc=store count=2
.launch wg=1 size=4 mask=0xffff pc=sfu count=4
.launch wg=2 size=2 mask=0xffff pc=alu count=2
