; =============================================================================
; forward_full_partial.s
; Consumers of full-mask and partial-mask ALU producers
; =============================================================================

.knob max_cycles=20000

; A producer whose lane mask equals the launch mask may be forwarded. After a
; partial producer the consumer must see the merged register: new lanes from
; the producer, old lanes from the earlier write.
start:  s2r r0, lane
        movi r1, 10
        movi r9, 6
        isetp.lt p1, r0, r9
        isetp.lt p2, r0, r1

        iadd r2, r0, r1
        iadd r3, r2, r2
        @p1 iadd r2, r0, r0
        iadd r4, r2, r1
        @p1 imul r5, r4, r4
        @!p1 imul r5, r4, r1
        iadd r6, r5, r5

        @p2 iadd r7, r0, r9
        iadd r8, r7, r7
        @p2 fmul r10, r8, r8
        @p2 ffma r11, r10, r10, r10

        i2f r12, r0
        fadd r12, r12, r12
        @p1 fadd r12, r12, r12
        fmul r13, r12, r12
        exit

.launch wg=0 size=1 mask=0xffff pc=start
; Launch mask 0x003f: guard p1 covers exactly the launched lanes
.launch wg=1 size=1 mask=0x003f pc=start
; Launch mask 0x03ff: guard p2 covers exactly the launched lanes
.launch wg=2 size=2 mask=0x03ff pc=start count=2
