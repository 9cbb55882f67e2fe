; =============================================================================
; cap_load_share.s
; One LSU place left to seven load warps by the cap
; =============================================================================

; The SFU is seldom ready. Slot 0 streams RCPs, so one RCP waits in a
; collector and the next follows it into another, and two collectors take SFU
; places. The cap of three then leaves one LSU place, and slots 1 to 7 issue
; independent loads through it while a fourth collector stays free. Tags never
; run out and the LSU is always ready, so only the cap of three exempts a load
; that waits.
.knob sfu_req_ready_pct=3
.knob lsu_latency_min=2
.knob lsu_latency_max=6
.knob max_cycles=40000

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
        exit

loads:  s2r r0, lane
        movi r2, 0x60000
        iadd r2, r2, r0
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        ld r10, [r2+0]
        ld r11, [r2+16]
        ld r12, [r2+32]
        ld r13, [r2+48]
        ld r14, [r2+0]
        ld r15, [r2+16]
        ld r16, [r2+32]
        ld r17, [r2+48]
        exit

.fill 0x60000 256 5 1
.launch wg=0 size=1 mask=0xffff pc=sfu
.launch wg=1 size=7 mask=0xffff pc=loads count=7
