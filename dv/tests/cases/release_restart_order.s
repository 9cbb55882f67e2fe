; =============================================================================
; release_restart_order.s
; Restart by a write the head does not read
; =============================================================================

; Fetch takes 30 cycles. Warp 3 leaves the barrier with an empty instruction
; buffer and a load and an RCP outstanding, and its head reads only the load.
; The load is written at cycle 190 while the eight slots are full, which makes
; warp 3 a wake candidate. The load error of warp 2 follows at cycle 191 and
; frees one slot at cycle 193. At cycle 192 the RCP result restarts warp 3,
; and the load of the older warp 1 makes it a wake candidate, so both are in
; their first cycle at cycle 193 and the slot goes to warp 1. Warp 3 is not
; active 4 cycles after the write its head reads, although it became a
; candidate 2 cycles before warp 1 (Malvasia-WS Interface Specification,
; section 9.4). The testbench judges the bound of a warp without a head from
; the write that last restarted it, so it accepts this order. Load latencies
; of 73 or 74 cycles and seed 2 give this order.
.knob ic_latency_min=30
.knob ic_latency_max=30
.knob lsu_latency_min=73
.knob lsu_latency_max=74
.knob max_cycles=40000

.org 0
lead:   bar
        exit

.org 16
older:  s2r r0, lane
        movi r1, 0x62000
        movi r3, 1
        movi r4, 0
        iadd r1, r1, r0
        ld r9, [r1+0]
        iadd r10, r9, r9
        st [r1+32], r10
        exit

.org 48
failing: s2r r0, lane
        movi r1, 0x61000
        movi r3, 1
        movi r4, 0
        iadd r1, r1, r0
        ld r9, [r1+0]
        movi r20, 0
        movi r21, 40
floop:  iaddi r21, r21, -1
        isetp.gt p2, r21, r20
        @p2 bra floop
        exit

.org 80
waiter: s2r r0, lane
        movi r1, 0x60000
        iadd r1, r1, r0
        movi r3, 1
        ld r7, [r1+0]
        i2f r3, r3
        movi r9, 7
        movi r10, 9
        rcp r5, r3
        bar
        iadd r6, r7, r7
        iadd r8, r5, r5
        st [r1+32], r6
        st [r1+48], r8
        exit

.org 128
filler: s2r r0, lane
        movi r20, 0
        movi r21, 40
        movi r22, 1
lloop:  iadd r22, r22, r0
        iaddi r21, r21, -1
        isetp.gt p2, r21, r20
        @p2 bra lloop
        exit

.fill 0x60000 16 100 1
.fill 0x61000 16 5 1
.fill 0x62000 16 7 1
.poison_load 0x61003

.launch wg=0 size=2 mask=0xffff pc=lead
.launch wg=1 size=1 mask=0xffff pc=older
.launch wg=4 size=1 mask=0xffff pc=failing
.launch wg=0 size=2 mask=0xffff pc=waiter
.launch wg=2 size=4 mask=0xffff pc=filler count=4
.launch wg=3 size=3 mask=0xffff pc=filler count=3
