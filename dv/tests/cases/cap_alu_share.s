; =============================================================================
; cap_alu_share.s
; Stalled stores and a slow SFU leave one collector to six ALU warps
; =============================================================================

; The LSU takes no request for 400 cycles. Slot 0 stores three times: the
; first store fills the LSU dispatch register, the second waits in a
; collector and the third follows it into another, so two collectors take
; LSU places. Slot 1 streams RCPs against an SFU that is seldom ready, so a
; third collector takes an SFU place and the cap of three is reached. Slots 2
; to 7 run independent IADDs and share the one collector left. The ALU is
; never saturated.
.knob lsu_stall_start=1
.knob lsu_stall_cycles=400
.knob sfu_req_ready_pct=3
.knob max_cycles=40000

first:  s2r r0, lane
        movi r1, 3
        movi r2, 0x50000
        iadd r2, r2, r0
        st [r2+0], r0
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        st [r2+16], r1
        st [r2+32], r1
        iadd r10, r0, r1
        exit

sfu:    s2r r0, lane
        iaddi r0, r0, 1
        i2f r0, r0
        iadd r10, r0, r0
        iadd r11, r0, r0
        iadd r12, r0, r0
        iadd r13, r0, r0
        iadd r14, r0, r0
        iadd r15, r0, r0
        rcp r10, r0
        rcp r11, r0
        rcp r12, r0
        rcp r13, r0
        rcp r14, r0
        rcp r15, r0
        rcp r16, r0
        rcp r17, r0
        rcp r10, r0
        rcp r11, r0
        rcp r12, r0
        rcp r13, r0
        rcp r14, r0
        rcp r15, r0
        rcp r16, r0
        rcp r17, r0
        rcp r10, r0
        rcp r11, r0
        rcp r12, r0
        rcp r13, r0
        rcp r14, r0
        rcp r15, r0
        rcp r16, r0
        rcp r17, r0
        exit

alu:    s2r r0, lane
        movi r1, 7
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        exit

.launch wg=0 size=1 mask=0xffff pc=first
.launch wg=1 size=1 mask=0xffff pc=sfu
.launch wg=2 size=6 mask=0xffff pc=alu count=6
