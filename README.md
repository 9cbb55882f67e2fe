# Malvasia-WS

Malvasia-WS is the warp scheduler and operand-collection engine of one 16-lane
shader core. It holds 32 resident warps of 16 threads in a two-level
active/pending pool, fetches their 64-bit instructions, tracks register
hazards, issues one instruction per cycle (two in variant B), collects operands
from a banked 128 KiB vector register file and dispatches to external ALU, SFU
and LSU pipes. Divergence is handled by predication alone, and a non-uniform
branch, exit or barrier raises a precise fault.

Both variants are built from one source tree.

| Variant | Top         | Schedulers | Collectors | Banks          | ALU ports |
|---------|-------------|-----------:|-----------:|----------------|----------:|
| A       | `mws_top_a` |          1 |          4 | 4 x 512 x 512b |         1 |
| B       | `mws_top_b` |          2 |          8 | 8 x 256 x 512b |         2 |

## Block diagram

```
              launch / done            instruction cache            APB4, irq
                   |                          |                         |
             +-----v------+   +---------------v--+                +-----v-----+
             | lifecycle  |   | fetch + decode   |                |    csr    |
             | barriers   |   +--------+---------+                | counters  |
             | fault recs +-->         |                          +-----^-----+
             +-----+------+   +--------v---------+                      |
                   |          | instruction bufs |                fault queue
                   |          +--------+---------+
                   |                   | heads
        +----------v------+   +--------v---------+   +-------------+
        | warp pool       +--> issue (per sched) <---+ scoreboard  |
        | active/pending  |   | greedy-then-old  |   | predicates  |
        +-----------------+   +--------+---------+   +------^------+
                                       |                    |
                              +--------v---------+   +------+------+
                              | operand          |   | writeback   |
                              | collectors +     <---+ result bufs |
                              | bank arbiter     |   | write arb   |
                              +---+----------^---+   +--^---^---^--+
                                  |          |          |   |   |
                              +---v----------+---+      |   |   |
                              | register file    <------+   |   |
                              | 1R1W macro banks |          |   |
                              +------------------+          |   |
                              +------------------+          |   |
                              | dispatch regs    +--> ALU --+   |
                              | load tags        +--> SFU ------+
                              |                  +--> LSU ------+
                              +------------------+
```

## Features

- Two variants from one tree: variant A issues one instruction per cycle, variant B two (even and odd warps).
- Per-warp PC, two-entry decoded instruction buffers and fetch arbitration to a 128-bit instruction cache port.
- Scoreboard for 64 vector and 8 predicate registers per warp, with long-latency producers kept apart, ALU result forwarding into collectors and chained accumulation.
- Two-level scheduler: 8 active slots per scheduler picked greedy-then-oldest with a starvation override, demotion on long-latency waits and barriers, oldest-first promotion with an aged-candidate rule.
- Operand collectors (3 slots each) with oldest-first bank arbitration and a bounded wait, over 1R1W banks tiled from ASAP7 `fakeregfile_128x64` macros; registers map to bank (register + warp) mod banks.
- Predication: launch masks, 8 predicate registers per warp, guarded compares merged under the guard, per-lane write masks, elision of fully false instructions.
- Dispatch over valid/ready ports to a 4-cycle ALU (never stalled), a 12-cycle SFU and an out-of-order LSU with 32 load tags; per-bank write arbitration of the result buffers.
- Warp lifecycle: launch, barriers for 8 workgroups, exit with loads outstanding, drain, workgroup completion, a lossless 8-entry fault queue and precise divergent-branch faults.
- APB4 control and status registers with 48-bit issue and stall counters. The register map is in `sw/mws_regs.h`.

## Documents

The documents are in `doc/`: the interface specification (`interface.rst`),
the microarchitecture (`architecture.rst`), the design review table
(`design_review.rst`) and the test plan (`verification.rst`).

## Building and testing

The test command is `.ci/run`, which runs the following make targets.

| Target      | What it does                                                                 |
|-------------|------------------------------------------------------------------------------|
| `lint`      | Verilator `-Wall` and slang on each variant, waivers in `rtl/lint.vlt`        |
| `elab`      | Synthesis elaboration checks: no latch, loop, undriven or multiply driven net |
| `test`      | Reference-model self-test, unit testbenches and all top-level tests on the simulator |
| `formal`    | SymbiYosys proof of the operand collectors at 2 warps and 2 banks             |
| `mutants`   | The mutant table of `dv/mutants`, each fault on a scratch copy                |
| `synth`     | Synthesis of one variant at the slow corner (`make synth VARIANT=a`)          |
| `pnr`       | Layout under OpenROAD-flow-scripts, not run in CI                             |

`make test ONLY='regex' VARIANT=a` runs a subset. The tool commands and
versions behind these targets are in `tools/`, described in
`tools/README.rst`.

## Measured results

The following figures were measured by `make test` on the simulator (seed 1
unless stated). The targets are those of the requirements.

| Figure (test)                                              | Target      | Variant A    | Variant B     |
|------------------------------------------------------------|-------------|--------------|---------------|
| Convolution, 8 warps resident (`perf_conv8`)               | 0.9 / 1.7   | 0.953 IPC    | 1.697 IPC (missed) |
| Convolution, 16 warps (`perf_conv16`)                      | 0.9 / 1.7   | 0.955 IPC    | 1.804 IPC     |
| Convolution, 32 warps (`perf_conv32`)                      | 0.9 / 1.7   | 0.949 IPC    | 1.770 IPC     |
| ALU busy, 24 warps, 300-cycle loads (`random_loads`)       | 85 %        | 91.5 %       | 85.7 %        |
| Bank-conflict stall, random mix (`perf_random_mix`, 4 seeds) | 8 % maximum | 1.3 to 1.6 % | 0.6 to 1.4 %  |
| Wake to eligible, slot free (wake-bound checker)           | 4 cycles    | checked      | checked       |

Synthesis at the ASAP7 slow corner (`make synth`) gives the following figures.
Layout (`make pnr`), equivalence of the netlists and netlist simulation have not
been run.

| Figure (`make synth`, slow corner, 3.0 ns)       | Variant A        | Variant B        |
|--------------------------------------------------|------------------|------------------|
| Cells, macros included                           | 262,966          | 385,761          |
| Flip-flops                                       | 45,374           | 60,512           |
| Area, of which 128 register file macros          | 71,464 um2, 35,224 um2 | 89,480 um2, 35,224 um2 |
| Worst slack, layout estimate of synthesis        | +4.7 ps          | +2.0 ps          |
| Worst slack, path report before buffering        | -411.0 ps        | -220.4 ps        |
| Failing ends, path report before buffering       | 4,744            | 896              |

The layout estimate counts wires, the clock tree and buffering and meets the
clock in both variants. Synthesis gives any time that the estimate leaves
spare back for area, so the estimate ends a few picoseconds above the clock
whatever the depth of the logic. By its own guess without wire loads, a build
for speed would leave about 0.8 ns spare in both variants. The path report
takes ideal clocks and unbuffered nets. The counters, the fetch request
outputs and the register file write mask, which failed in earlier runs, are
now driven from registers, and no failing end of the report lies in the
register file, the macro pins, the counters or a port. Every failing end
loads the outcome of the select loop in the selection cycle: the scoreboard's
chain and pending state, the lifecycle fault records, the instruction buffer
shift, the load tag table and, in variant A, 18 bits of the fetch unit's
buffer-empty copy. Those paths are still open.

Coverage (`make coverage`, Verilator, both variants merged) reached 99.9 % of
the RTL's lines (1342 of 1344) and 99.8 % of its branches (458 of 459), with
two exclusions whose reasons are in `dv/coverage/exclusions.txt`, and every
cover point of the test plan. The collector proof (`make formal`) passes in
full by PDR, with a bounded check to depth 24 and its covers. Of the 30
mutant rows of `make mutants` (15 in control logic, 15 in data), 23 are
killed by their tests, five survivors are proved equivalent with eqy
(`make mutants-prove`) and two are waived with their reasons in
`dv/mutants/waivers.txt`. Rows m011 and m024 left the table because the
fetch and register file timing changes removed their lines, and m034 and
m035 were drawn after them. The scripts behind `make test`, `make coverage`
and `make mutants` were rewritten earlier and run again, and they gave the
test results, coverage figures and mutant outcomes of the scripts they
replaced. The draw script reproduces the committed mutant rows from the
committed seed, except three tests chosen by hand after the draws.


## Known issues

Each line names the failing test or the missed target and its figure. The
tests stay in the suite and are listed in `dv/known_issues.txt`.

- `release_wake`, variant B, seed 1: a warp released from a barrier with an empty instruction buffer becomes a candidate at the release, before its outstanding load returns, because the pool judges only a buffered head. It ranks with the release candidates and is not active 4 cycles after the load is written (review case S18, open in part).
- Timing: variant A meets 3.0 ns by only 0.6 ps in the layout estimate of synthesis, and the path report before buffering fails by 241.9 ps on the 48-bit issue counters behind the select loop.
- `perf_conv8`, variant B: 1.697 instructions per cycle against the 1.70 target (1.711 before the fetch request port was registered). A warp that was not asked for ahead of its last issue now reaches the port one cycle later, and the two schedulers meet on the single request per cycle.
- The load tag reservation can pass from one starving load warp to the next while tags are free. With the earlier fetch timing this held two warps of `perf_conv` and `perf_conv32` (variant B, seed 1) dependency-ready for 17 cycles, one over the 16-cycle bound. Those tests pass now because the fetch timing moved, but the case itself is not fixed.
- Open review case S16 (design review table): with the LSU stalled and the SFU busy, the SFU and LSU quotas can hold all four collectors of a scheduler, and an ALU warp can then wait 18 to 24 cycles, over the 16-cycle bound. No test covers it yet.
- Open review case S18: a warp released from a barrier after its load returned ranks as a wake candidate, so several such warps can delay a warp woken in the same cycle past the 4-cycle bound. No test covers it yet.
- Timing: the path report of `make synth` before buffering fails by 411.0 ps in variant A and 220.4 ps in variant B, on the loads of the select loop's outcome in the scoreboard, lifecycle, instruction buffer, load tags and fetch units. The layout estimate meets 3.0 ns by 4.7 ps and 2.0 ps.
- Coverage has not been run again since the fetch, counter and register file changes.
- Layout (`make pnr`), equivalence checking of the netlists, netlist simulation and the reduced-size or unit-by-unit layout that a design of this size needs have not been run, so the release checks of the requirements are not met yet.
