; =============================================================================
; fetch_meet.s
; Fetch choices of two schedulers meeting after barrier releases
; =============================================================================

.knob ic_latency_min=1
.knob ic_latency_max=3
.knob max_cycles=40000

; One warp of each scheduler runs blocks of three MOVI and a BAR that ends a
; pair. Both leave each barrier together, so their next selections fall in one
; cycle. Each selection leaves a MOVI in the buffer, so both warps can be
; chosen for the port in that cycle.

start:  movi r1, 1
        movi r2, 2
        movi r3, 3
        bar
        movi r1, 4
        movi r2, 5
        movi r3, 6
        bar
        movi r1, 5
        movi r2, 6
        movi r3, 7
        bar
        movi r1, 6
        movi r2, 7
        movi r3, 8
        bar
        movi r1, 7
        movi r2, 8
        movi r3, 9
        bar
        movi r1, 8
        movi r2, 9
        movi r3, 10
        bar
        movi r1, 9
        movi r2, 10
        movi r3, 11
        bar
        movi r1, 10
        movi r2, 11
        movi r3, 12
        bar
        movi r1, 11
        movi r2, 12
        movi r3, 13
        bar
        movi r1, 12
        movi r2, 13
        movi r3, 14
        bar
        movi r1, 13
        movi r2, 14
        movi r3, 15
        bar
        movi r1, 14
        movi r2, 15
        movi r3, 16
        bar
        movi r1, 15
        movi r2, 16
        movi r3, 17
        bar
        movi r1, 16
        movi r2, 17
        movi r3, 18
        bar
        movi r1, 17
        movi r2, 18
        movi r3, 19
        bar
        movi r1, 18
        movi r2, 19
        movi r3, 20
        bar
        movi r1, 19
        movi r2, 20
        movi r3, 21
        bar
        movi r1, 20
        movi r2, 21
        movi r3, 22
        bar
        movi r1, 21
        movi r2, 22
        movi r3, 23
        bar
        movi r1, 22
        movi r2, 23
        movi r3, 24
        bar
        movi r1, 23
        movi r2, 24
        movi r3, 25
        bar
        movi r1, 24
        movi r2, 25
        movi r3, 26
        bar
        movi r1, 25
        movi r2, 26
        movi r3, 27
        bar
        movi r1, 26
        movi r2, 27
        movi r3, 28
        bar
        iadd r4, r1, r2
        iadd r5, r3, r4
        exit

.launch wg=0 size=2 mask=0xffff pc=start count=2
.launch wg=0 size=2 mask=0xffff pc=start count=2
.launch wg=1 size=2 mask=0x0ff0 pc=start count=2
