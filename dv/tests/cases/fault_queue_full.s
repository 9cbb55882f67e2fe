; =============================================================================
; fault_queue_full.s
; Twelve faulting warps against eight queue entries
; =============================================================================

; No record is popped before cycle 4000, so the queue fills and the last
; faulting warps hold their records and slots. Healthy groups must still
; complete meanwhile.
.knob fault_pop_start=4000
.knob apb_test=1
.knob max_cycles=60000

illegal:
        s2r r0, lane
        s2r r1, rank
        iadd r2, r0, r1
        imul r3, r2, r2
        .word 0x7f00000000000000
        exit

diverge:
        s2r r0, lane
        s2r r1, rank
        iaddi r2, r1, 1
        isetp.lt p1, r0, r2
        @p1 bra diverge_end
diverge_end:
        exit

healthy:
        s2r r0, lane
        s2r r1, wg
        movi r9, 0
        movi r2, 30
        iadd r3, r0, r1
hloop:  imad r3, r3, r3, r0
        xor r3, r3, r1
        iaddi r2, r2, -1
        isetp.gt p1, r2, r9
        @p1 bra hloop
        exit

.launch wg=0 size=6 mask=0xffff pc=illegal count=6
.launch wg=1 size=6 mask=0xffff pc=diverge count=6
.launch wg=2 size=4 mask=0xffff pc=healthy count=4
.launch wg=3 size=4 mask=0xffff pc=healthy count=4
.launch wg=4 size=4 mask=0xffff pc=healthy count=4
.launch wg=5 size=4 mask=0x00ff pc=healthy count=4
; Reuse of a completed index while the queue is still full
.launch wg=2 size=2 mask=0xffff pc=healthy count=2
