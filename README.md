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
| Convolution, 8 warps resident (`perf_conv8`)               | 0.9 / 1.7   | 0.953 IPC    | 1.725 IPC     |
| Convolution, 16 warps (`perf_conv16`)                      | 0.9 / 1.7   | 0.955 IPC    | 1.807 IPC     |
| Convolution, 32 warps (`perf_conv32`)                      | 0.9 / 1.7   | 0.965 IPC    | 1.785 IPC     |
| ALU busy, 24 warps, 300-cycle loads (`random_loads`)       | 85 %        | 91.5 %       | 85.8 %        |
| Bank-conflict stall, random mix (`perf_random_mix`, 4 seeds) | 8 % maximum | 1.3 to 1.5 % | 0.6 to 1.4 %  |
| Wake to eligible, slot free (wake-bound checker)           | 4 cycles    | checked      | checked       |

Synthesis at the ASAP7 slow corner (`make synth`) gives the following figures.
Layout (`make pnr`), equivalence of the netlists and netlist simulation have not
been run.

| Figure (`make synth`, slow corner, 3.0 ns)       | Variant A        | Variant B        |
|--------------------------------------------------|------------------|------------------|
| Cells, macros included                           | 249,861          | 363,970          |
| Flip-flops                                       | 42,841           | 55,934           |
| Area, of which 128 register file macros          | 69,643 um2, 35,224 um2 | 86,837 um2, 35,224 um2 |
| Worst slack, layout estimate of synthesis        | +0.6 ps          | +7.7 ps          |
| Worst slack, path report before buffering        | -241.9 ps        | -873.1 ps        |

The layout estimate counts wires, the clock tree and buffering and meets the
clock in both variants, by very little in variant A. The path report takes
ideal clocks and unbuffered nets. In variant A it fails on the carry chain of
the 48-bit issue counters behind the select loop and on the fetch request
outputs. In variant B it fails where one net drives the 64 write-mask pins of a
macro, which layout buffers.

Coverage (`make coverage`, Verilator, both variants merged) reached 99.9 % of
the RTL's lines (1342 of 1344) and 99.8 % of its branches (458 of 459), with
two exclusions whose reasons are in `dv/coverage/exclusions.txt`, and every
cover point of the test plan. The collector proof (`make formal`) passes in
full by PDR, with a bounded check to depth 24 and its covers. Of the 30
mutants of `make mutants`, 24 are killed by their tests, four survivors are
proved equivalent with eqy (`make mutants-prove`) and two are waived with
their reasons in `dv/mutants/waivers.txt`.


## Known issues

Each line names the failing test or the missed target and its figure. The
tests stay in the suite and are listed in `dv/known_issues.txt`.

- `release_wake`, variant B, seed 1: a warp released from a barrier with an empty instruction buffer becomes a candidate at the release, before its outstanding load returns, because the pool judges only a buffered head. It ranks with the release candidates and is not active 4 cycles after the load is written (review case S18, open in part).
- Timing: variant A meets 3.0 ns by only 0.6 ps in the layout estimate of synthesis, and the path report before buffering fails by 241.9 ps on the 48-bit issue counters behind the select loop.
- Layout (`make pnr`), equivalence checking of the netlists, netlist simulation and the reduced-size or unit-by-unit layout that a design of this size needs have not been run, so the release checks of the requirements are not met yet.
