; =============================================================================
; lsu_stall_follower.s
; Stalled stores and a follower beside independent ALU warps
; =============================================================================

; The LSU takes no request for the first 200 cycles after reset. Slot 0
; stores twice: the first store fills the LSU dispatch register, the second
; waits in a collector and the IADD after it follows it into another one.
; Slot 2 stores once more, which finds both LSU places of scheduler 0 taken
; in both variants. Fourteen warps run independent IADDs, all of them beside
; the stores in variant A and six in variant B, and every head that is not a
; store is an ALU instruction, so the ALU is never saturated.

; Slot 0 is launched alone and the other launches wait until its follower is
; held, so slot 2's store cannot take the second place first.
.knob lsu_stall_start=1
.knob lsu_stall_cycles=200
.knob launch_hold=1
.knob max_cycles=20000

first:  s2r r0, lane
        movi r1, 3
        movi r2, 0x50000
        iadd r2, r2, r0
        st [r2+0], r0
        iadd r11, r0, r1
        st [r2+16], r1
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

second: s2r r0, lane
        movi r1, 5
        movi r2, 0x50100
        iadd r2, r2, r0
        st [r2+0], r0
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
        exit

.launch wg=0 size=1 mask=0xffff pc=first
.launch wg=1 size=14 mask=0xffff pc=alu
.launch wg=2 size=1 mask=0xffff pc=second
.launch wg=1 size=14 mask=0xffff pc=alu count=13
