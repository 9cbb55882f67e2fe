; =============================================================================
; done_order.s
; One-warp workgroups completing together while the sink holds its ready
; =============================================================================

.knob max_cycles=40000

; Each workgroup is one warp that runs EXIT and nothing else. The testbench
; launches eight of them at a time with selection stopped and then starts
; selection, so the EXITs fall one or two to a cycle. The launch order puts
; high indices on the oldest warps of each scheduler, so lower indices
; complete later and must wait behind the held offer.

finish: exit
        exit

.launch wg=6 size=1 mask=0xffff pc=finish
.launch wg=3 size=1 mask=0xffff pc=finish
.launch wg=7 size=1 mask=0xffff pc=finish
.launch wg=2 size=1 mask=0xffff pc=finish
.launch wg=5 size=1 mask=0xffff pc=finish
.launch wg=1 size=1 mask=0xffff pc=finish
.launch wg=4 size=1 mask=0xffff pc=finish
.launch wg=0 size=1 mask=0xffff pc=finish

.launch wg=7 size=1 mask=0xffff pc=finish
.launch wg=4 size=1 mask=0xffff pc=finish
.launch wg=1 size=1 mask=0xffff pc=finish
.launch wg=6 size=1 mask=0xffff pc=finish
.launch wg=0 size=1 mask=0xffff pc=finish
.launch wg=5 size=1 mask=0xffff pc=finish
.launch wg=2 size=1 mask=0xffff pc=finish
.launch wg=3 size=1 mask=0xffff pc=finish

.launch wg=5 size=1 mask=0xffff pc=finish
.launch wg=2 size=1 mask=0xffff pc=finish
.launch wg=4 size=1 mask=0xffff pc=finish
.launch wg=3 size=1 mask=0xffff pc=finish
.launch wg=7 size=1 mask=0xffff pc=finish
.launch wg=0 size=1 mask=0xffff pc=finish
.launch wg=6 size=1 mask=0xffff pc=finish
.launch wg=1 size=1 mask=0xffff pc=finish

.launch wg=4 size=1 mask=0xffff pc=finish
.launch wg=7 size=1 mask=0xffff pc=finish
.launch wg=3 size=1 mask=0xffff pc=finish
.launch wg=6 size=1 mask=0xffff pc=finish
.launch wg=2 size=1 mask=0xffff pc=finish
.launch wg=5 size=1 mask=0xffff pc=finish
.launch wg=0 size=1 mask=0xffff pc=finish
.launch wg=1 size=1 mask=0xffff pc=finish
