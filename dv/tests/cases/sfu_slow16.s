; =============================================================================
; sfu_slow16.s
; Sixteen warps of RCPs on a 40-cycle SFU
; =============================================================================

; The program of sfu_slow on sixteen warps, eight on each scheduler of
; variant B, which share the SFU and its four result entries.
.knob sfu_latency=40
.knob max_cycles=60000

.include sfu_slow_kernel.inc

.launch wg=0 size=16 mask=0xffff pc=start count=16
