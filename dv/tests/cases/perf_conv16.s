; =============================================================================
; perf_conv16.s
; 3x3 convolution on 16 resident warps
; =============================================================================

; The same 64 by 128 output as perf_conv, split among 16 warps: four column
; strips of 16 lanes and 4 bands of 32 rows, four pixels per loop pass.
; Instructions per cycle are measured while all 16 warps are resident.

.equ W       66
.equ BAND    32
.equ PASSES  8
.equ IN      0x100000
.equ OUT     0x200000
.equ WEIGHTS 0x0f0000

.knob lsu_latency_min=20
.knob lsu_latency_max=40
.knob ic_latency_min=1
.knob ic_latency_max=3
.knob launch_gap=0
.knob max_cycles=200000
.knob target_min_warps=16
.knob.a target_ipc_pct=90
.knob.b target_ipc_pct=170

start:  s2r r0, lane
        s2r r1, wg
        s2r r2, rank
        movi r43, 0
        movi r40, 8
        imad r3, r1, r40, r2
        movi r37, 3
        and r4, r3, r37
        movi r38, 2
        shr r5, r3, r38
        movi r41, 16
        imad r6, r4, r41, r0
        movi r42, BAND
        imul r44, r5, r42
        movi r39, W
        movi r7, IN
        imad r7, r44, r39, r7
        iadd r7, r7, r6
        movi r40, 64
        movi r8, OUT
        imad r8, r44, r40, r8
        iadd r8, r8, r6

        ; weights, the same word in every lane
        movi r9, WEIGHTS
        ld r10, [r9+0]
        ld r11, [r9+1]
        ld r12, [r9+2]
        ld r13, [r9+3]
        ld r14, [r9+4]
        ld r15, [r9+5]
        ld r16, [r9+6]
        ld r17, [r9+7]
        ld r18, [r9+8]

        ; rows y and y+1 of the first window
        ld r20, [r7+0]
        ld r21, [r7+1]
        ld r22, [r7+2]
        ld r23, [r7+W]
        ld r24, [r7+W+1]
        ld r25, [r7+W+2]
        movi r19, PASSES

loop:
        ; rows y+2 and y+3
        ld r26, [r7+2*W]
        ld r27, [r7+2*W+1]
        ld r28, [r7+2*W+2]
        ld r29, [r7+3*W]
        ld r30, [r7+3*W+1]
        ld r31, [r7+3*W+2]
        ; pixels y and y+1, two interleaved chains
        fmul r32, r20, r10
        fmul r33, r23, r10
        ffma r32, r21, r11, r32
        ffma r33, r24, r11, r33
        ffma r32, r22, r12, r32
        ffma r33, r25, r12, r33
        ffma r32, r23, r13, r32
        ffma r33, r26, r13, r33
        ffma r32, r24, r14, r32
        ffma r33, r27, r14, r33
        ffma r32, r25, r15, r32
        ffma r33, r28, r15, r33
        ffma r32, r26, r16, r32
        ffma r33, r29, r16, r33
        ffma r32, r27, r17, r32
        ffma r33, r30, r17, r33
        ffma r32, r28, r18, r32
        ffma r33, r31, r18, r33
        st [r8+0], r32
        st [r8+64], r33
        ; rows y+4 and y+5 into the registers freed above
        ld r20, [r7+4*W]
        ld r21, [r7+4*W+1]
        ld r22, [r7+4*W+2]
        ld r23, [r7+5*W]
        ld r24, [r7+5*W+1]
        ld r25, [r7+5*W+2]
        ; pixels y+2 and y+3
        fmul r34, r26, r10
        fmul r35, r29, r10
        ffma r34, r27, r11, r34
        ffma r35, r30, r11, r35
        ffma r34, r28, r12, r34
        ffma r35, r31, r12, r35
        ffma r34, r29, r13, r34
        ffma r35, r20, r13, r35
        ffma r34, r30, r14, r34
        ffma r35, r21, r14, r35
        ffma r34, r31, r15, r34
        ffma r35, r22, r15, r35
        ffma r34, r20, r16, r34
        ffma r35, r23, r16, r35
        ffma r34, r21, r17, r34
        ffma r35, r24, r17, r35
        ffma r34, r22, r18, r34
        ffma r35, r25, r18, r35
        st [r8+128], r34
        st [r8+192], r35
        iaddi r7, r7, 4*W
        iaddi r8, r8, 256
        iaddi r19, r19, -1
        isetp.gt p1, r19, r43
        @p1 bra loop
        exit

.mem WEIGHTS+0 0.0625f
.mem WEIGHTS+1 0.125f
.mem WEIGHTS+2 0.0625f
.mem WEIGHTS+3 0.125f
.mem WEIGHTS+4 0.25f
.mem WEIGHTS+5 0.125f
.mem WEIGHTS+6 0.0625f
.mem WEIGHTS+7 0.125f
.mem WEIGHTS+8 -0.0625f
.fill IN W*130 0.5f 0.375f

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=8 mask=0xffff pc=start count=8
