; =============================================================================
; barrier_store_order.s
; Stores before exit or barrier seen by loads after it
; =============================================================================

.knob lsu_latency_min=5
.knob lsu_latency_max=120
.knob max_cycles=40000

; Warp A stores and exits, warp B waits at the barrier and reads A's data
store_exit:
        s2r r0, lane
        movi r1, 0x50000
        iadd r1, r1, r0
        movi r2, 1000
        iadd r2, r2, r0
        st [r1+0], r2
        exit

load_after:
        s2r r0, lane
        movi r1, 0x50000
        iadd r1, r1, r0
        bar
        ld r3, [r1+0]
        iaddi r4, r3, 1
        exit

; Both warps store, meet at a barrier, then read each other's words
swap:   s2r r0, lane
        s2r r5, rank
        movi r1, 0x50100
        movi r6, 16
        imad r7, r5, r6, r1
        iadd r7, r7, r0
        movi r8, 1
        xor r9, r5, r8
        imad r10, r9, r6, r1
        iadd r10, r10, r0
        imad r11, r5, r6, r0
        st [r7+0], r11
        bar
        ld r12, [r10+0]
        iadd r13, r12, r11
        st [r7+64], r13
        bar
        ld r14, [r10+64]
        exit

.launch wg=0 size=2 mask=0xffff pc=load_after
.launch wg=0 size=2 mask=0xffff pc=store_exit
.launch wg=1 size=2 mask=0xffff pc=swap count=2
