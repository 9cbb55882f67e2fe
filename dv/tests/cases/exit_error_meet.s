; =============================================================================
; exit_error_meet.s
; Load errors landing around the EXIT of their warp
; =============================================================================

; Each warp runs alone and puts a different number of NOPs between its
; failing load and its EXIT, so one of them selects EXIT in the response cycle.
.knob lsu_latency_min=13
.knob lsu_latency_max=13
.knob launch_gap=120
.knob ic_latency_min=1
.knob ic_latency_max=1
.knob max_cycles=40000

wait0:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        exit

wait1:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        exit

wait2:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        exit

wait3:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        exit

wait4:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        exit

wait5:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        exit

wait6:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait7:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait8:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait9:  s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait10: s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait11: s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait12: s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait13: s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait14: s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

wait15: s2r r0, lane
        movi r1, 0x81000
        iadd r1, r1, r0
        ld r2, [r1+0]
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        nop
        exit

.poison_load 0x81005

.launch wg=0 size=1 mask=0xffff pc=wait0
.launch wg=1 size=1 mask=0xffff pc=wait1
.launch wg=2 size=1 mask=0xffff pc=wait2
.launch wg=3 size=1 mask=0xffff pc=wait3
.launch wg=4 size=1 mask=0xffff pc=wait4
.launch wg=5 size=1 mask=0xffff pc=wait5
.launch wg=6 size=1 mask=0xffff pc=wait6
.launch wg=7 size=1 mask=0xffff pc=wait7
.launch wg=0 size=1 mask=0xffff pc=wait8
.launch wg=1 size=1 mask=0xffff pc=wait9
.launch wg=2 size=1 mask=0xffff pc=wait10
.launch wg=3 size=1 mask=0xffff pc=wait11
.launch wg=4 size=1 mask=0xffff pc=wait12
.launch wg=5 size=1 mask=0xffff pc=wait13
.launch wg=6 size=1 mask=0xffff pc=wait14
.launch wg=7 size=1 mask=0xffff pc=wait15
