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

.include perf_conv_kernel.inc

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=8 mask=0xffff pc=start count=8
