; =============================================================================
; tag_collector_loss.s
; A load warp loses the tag reservation to a full set of collectors
; =============================================================================

; Scheduler 1 keeps all 32 tags in use with eight load warps. On scheduler 0
; an RCP and its follower hold two collectors against a slow SFU and six ALU
; warps keep the other two busy, so in some cycles no collector is free. The
; load warp of slot 0 starves on tags and claims the reservation, loses it in
; the next cycle without a free collector, and scheduler 1 keeps it until the
; next tag returns.
.knob lsu_latency_min=60
.knob lsu_latency_max=540
.knob sfu_req_ready_pct=1
.knob idle_limit=6000
.knob max_cycles=60000

xload:  s2r r0, lane
        movi r2, 0x60000
        iadd r2, r2, r0
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+64]
        ld r15, [r2+80]
        ld r16, [r2+96]
        ld r17, [r2+112]
        ld r18, [r2+0]
        ld r19, [r2+16]
        ld r20, [r2+32]
        ld r21, [r2+48]
        ld r22, [r2+64]
        ld r23, [r2+80]
        ld r24, [r2+96]
        ld r25, [r2+112]
        ld r26, [r2+0]
        ld r27, [r2+16]
        ld r28, [r2+32]
        ld r29, [r2+48]
        ld r30, [r2+64]
        ld r31, [r2+80]
        ld r32, [r2+96]
        ld r33, [r2+112]
        exit

s1load: s2r r0, lane
        movi r2, 0x60100
        iadd r2, r2, r0
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+64]
        ld r15, [r2+80]
        ld r16, [r2+96]
        ld r17, [r2+112]
        ld r18, [r2+0]
        ld r19, [r2+16]
        ld r20, [r2+32]
        ld r21, [r2+48]
        ld r22, [r2+64]
        ld r23, [r2+80]
        ld r24, [r2+96]
        ld r25, [r2+112]
        ld r26, [r2+0]
        ld r27, [r2+16]
        ld r28, [r2+32]
        ld r29, [r2+48]
        ld r10, [r2+64]
        ld r11, [r2+80]
        ld r12, [r2+96]
        ld r13, [r2+112]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r18, [r2+64]
        ld r19, [r2+80]
        ld r20, [r2+96]
        ld r21, [r2+112]
        ld r22, [r2+0]
        ld r23, [r2+16]
        ld r24, [r2+32]
        ld r25, [r2+48]
        ld r26, [r2+64]
        ld r27, [r2+80]
        ld r28, [r2+96]
        ld r29, [r2+112]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+64]
        ld r15, [r2+80]
        ld r16, [r2+96]
        ld r17, [r2+112]
        ld r18, [r2+0]
        ld r19, [r2+16]
        ld r20, [r2+32]
        ld r21, [r2+48]
        ld r22, [r2+64]
        ld r23, [r2+80]
        ld r24, [r2+96]
        ld r25, [r2+112]
        ld r26, [r2+0]
        ld r27, [r2+16]
        ld r28, [r2+32]
        ld r29, [r2+48]
        ld r10, [r2+64]
        ld r11, [r2+80]
        ld r12, [r2+96]
        ld r13, [r2+112]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r18, [r2+64]
        ld r19, [r2+80]
        ld r20, [r2+96]
        ld r21, [r2+112]
        ld r22, [r2+0]
        ld r23, [r2+16]
        ld r24, [r2+32]
        ld r25, [r2+48]
        ld r26, [r2+64]
        ld r27, [r2+80]
        ld r28, [r2+96]
        ld r29, [r2+112]
        exit

sfu:    s2r r0, lane
        iaddi r0, r0, 1
        i2f r0, r0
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

.fill 0x60000 512 5 1
.launch wg=0 size=8 mask=0xffff pc=xload
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=sfu
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=alu
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=alu
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=alu
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=alu
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=alu
.launch wg=1 size=8 mask=0xffff pc=s1load
.launch wg=0 size=8 mask=0xffff pc=alu
.launch wg=1 size=8 mask=0xffff pc=s1load
