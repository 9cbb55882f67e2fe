; =============================================================================
; record_push_order.s
; A held record against a stream of launch faults
; =============================================================================

; Twenty zero-mask launches fill the fault queue and hold records in slots 0
; to 19. The next warp, in slot 20, loads a poisoned word and holds its record
; from the error on. Popping starts late and is slow, and the dispatcher
; keeps launching zero-mask warps, which take the lowest free slots and hold
; records of their own. The record of slot 20 is older than every record of
; a warp launched after its error and must be pushed before them.
.knob lsu_latency_min=200
.knob lsu_latency_max=200
.knob fault_pop_start=700
.knob fault_pop_gap=24
.knob max_cycles=60000

idle:   exit

faulty: s2r r0, lane
        movi r2, 0xA0000
        iadd r2, r2, r0
        ld r3, [r2+0]
        iadd r4, r3, r3
        exit

.poison_load 0xA0000

.launch wg=0 size=20 mask=0 pc=idle count=20
.launch wg=1 size=1 mask=0xffff pc=faulty
.launch wg=2 size=32 mask=0 pc=idle count=32
.launch wg=3 size=32 mask=0 pc=idle count=32
