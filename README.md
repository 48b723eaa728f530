# Gerygone-DBA

Gerygone-DBA is an upstream bandwidth and burst scheduler for up to four XGS-PON-class
OLT ports, written in SystemVerilog. Each port serves 256 ONUs and 1,024 alloc entries
at 9.95328 or 2.48832 Gb/s, and the block builds every port's 125 us bandwidth map in
hardware from allocation records, on one clock near 425 MHz (53,125 cycles per frame).

```
 AXI4-Lite --> gd_cfg (registers, shadow tables, commit, interrupts) --------------+
                 | port settings and commit copies                                 |
 rpt[p] --> gd_rpt[p] --> gd_est[p] --(gather)--> gd_alloc (shared) --> gd_burst[p] --> gd_out[p] --> gnt[p]
                             ^                                             |
                             +------------(history and credit)-------------+
 frame_sync[p] --> gd_out[p] (frame timing, snapshot, cycle boundary, deadline)
```

## Features

- Four ports, each with its own frame timing from a frame-sync toggle, measured period,
  sync tolerance, re-lock, and a deadline 8,516 cycles before the next frame.
- Demand per alloc from status reports or traffic monitoring, with a copy-on-write
  snapshot that applies the snapshot rule at acceptance, report aging and a poll sweep.
- One shared allocator with two one-alloc-per-cycle pipelines: fixed, assured and poll
  grants in full, then non-assured and best-effort weighted max-min fills by a 64-bin
  histogram level search with a 64-sub-bin refine, an 18-bit reciprocal and a 16x16
  multiply, with fractional credit carried across DBA cycles of 1, 2 or 4 frames.
- Grouping of each ONU's allocs into one burst with guard, preamble and FEC overhead
  from three burst profiles per port, packed across the frames of the cycle and cut at
  frame ends.
- Shadow SLA, ONU and calendar tables with a commit at the DBA-cycle boundary and a
  generation count in every tag, so late records of a deleted alloc are dropped.
- AXI4-Lite registers, a C register header (`include/gd_regs.h`) and interrupts.

The specification is in `doc/`: `interface.rst` (ports, descriptors, registers,
timing), `allocation.rst` (demand, allocation and packing to the bit), `units.rst` and
`design_review.rst`.

## Building and testing

You need Verilator, slang, Yosys, a C++ compiler and GNU make. The checks that CI runs
are

```
make lint test elab
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the one-port layout build |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven or multiply driven nets and initial values |
| `make test` | unit testbenches of the allocator and the burst builder, the reference model's self-test and the top-level tests |
| `make accept` | the long acceptance runs of the top-level harness (not run in CI) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each run on a copy of the RTL (not run in CI) |
| `make synth` | ASAP7 synthesis of the full-size build (4 ports, 256 ONUs, 1,024 allocs), a table of cells, flip-flops and macros per unit and the worst setup slack at the slow (WC) corner (not run in CI) |
| `make synth-pnr` | the same for the one-port layout build (1 port, 64 ONUs, 256 allocs) |
| `make pnr UNIT=gd_alloc` | layout of one unit of the layout build (not run in CI) |

## Synthesis and layout

Both builds are synthesized with the ASAP7 register-file and RAM macros, from one
configuration (`syn/config.mk`) and one set of timing constraints
(`syn/constraints.sdc`, a 2,353 ps clock). `GD_BUILD` picks the build (`full` or
`pnr`) and `GD_UNIT` the module that is the layout top. Synthesis keeps `gd_cfg`,
`gd_alloc` and every port's `gd_rpt`, `gd_est`, `gd_burst` and `gd_out` as modules of
their own, so that each unit is counted apart and can be laid out alone. After
synthesis, `syn/report.tcl` counts the cells, flip-flops and macros under each unit
instance and times the netlist at the slow corner, and writes both to `gd_units.txt`
and `gd_paths.txt` in the run's report folder. It gives the data paths apart from the
reset recovery checks, because the reset net is not buffered before layout. The cell
mapping uses the area script of the flow, because the timing-driven script had not
finished mapping the allocator of the layout build after 14 minutes.

Every array above 512 bits behind `gd_ram_1rw`, `gd_ram_1r1w` or `gd_fifo` is held in
macros when `GD_ASAP7_MACROS` is defined, since half a kilobit of flip-flops with their
enables and read multiplexer already costs more cells than the smallest register file.
A RAM wrapper holds its read data until the next read in both forms, unless its
reader clears `HOLD_DATA` and takes the data in the cycle after the read. A FIFO of that
size keeps a two-entry output buffer in flip-flops in front of its register file, and
shows its head in the same cycles as the flip-flop FIFO.

The weight reciprocal of the commit copy stays a constant table of 256 entries, about
510 cells on its own. A divider that keeps up with one copy beat a cycle needs one stage
per quotient bit with the beat carried beside it, which takes more than the table.

`make pnr UNIT=<unit>` lays out one unit of the layout build (`gd_cfg`, `gd_alloc`,
`gd_est`, `gd_burst`, `gd_rpt` or `gd_out`, with port 0's parameters) with the same
configuration and constraints, so that no layout run has to hold the whole block.

## Measured results

The figures below were measured on this release with the make targets named. Cycle
counts are at the nominal period of 53,125 cycles per frame.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Grants matching the reference model | every grant | every grant of every map in every test | `make test`, `make accept` |
| Release margin before the frame, 4 ports at 10G, full tables, overloaded 200 frames | at least 8,500 cycles | 26,685 cycles smallest, no mismatch | `make accept` (`overload_long`) |
| Allocator enable activity, 32 of 1,024 allocs active per port | at most 10% of cycles | 1.02% | `make accept` (`activity`) |
| Burst builder enable activity, same run | at most 10% of cycles | 0.27% per port | `make accept` (`activity`) |
| Table SRAM reads per active alloc per frame, same run | at most 4 | 3.25 | `make accept` (`activity`) |
| Fill shares over 64 jobs, allocs with a share of 4 words or more | within 2% of water-filling | worst 0.83% (DR-10 cases), 0.39% (DR-9 case) | `make test` (`test-alloc`) |
| Fill shares over 64 DBA cycles at the top, N = 1, 2, 4 | within 2% | worst 0.125% in every fill of more than a few words a cycle, see the known issues for the rest | `make accept` (`fairness_a`, `fairness_b`) |
| Allocation job of 1,024 overloaded allocs | | about 2,300 cycles | `make test` (`test-alloc`) |

The layout build after `make synth-pnr`, before placement, is below. The same target on
the RTL of the previous release gave 94,612 cells in `gd_alloc`, 73,178 in `gd_cfg`,
57,207 in `gd_est`, 42,644 in `gd_burst`, 19,005 in `gd_rpt` and 291,152 in all, with
51,604 flip-flops and 23 macros.

| Unit | Cells | Flip-flops | Macros |
|---|---|---|---|
| `gd_cfg` | 56,035 | 9,102 | 2 |
| `gd_alloc` | 77,560 | 13,832 | 8 |
| `gd_est` | 39,840 | 6,258 | 20 |
| `gd_burst` | 18,642 | 3,377 | 10 |
| `gd_rpt` | 987 | 158 | 1 |
| `gd_out` | 4,429 | 650 | 0 |
| top-level glue | 49 | 2 | 0 |
| total | 197,542 | 33,379 | 41 |

Every unit of the layout build except `gd_alloc` is below 60,000 cells, which one
layout run holds in about 18 GB (see the known issues). The worst data-path setup slack
at the slow (WC) corner is +929.4 ps at the 2,353 ps clock, with ideal clocks and no
wire load, from the `rpt` input of the port to an event counter of `gd_cfg`.

The full-size build after `make synth` is below, each port's units summed.

| Unit | Cells | Flip-flops | Macros |
|---|---|---|---|
| `gd_cfg` | 200,278 | 31,207 | 20 |
| `gd_alloc` | 81,836 | 14,191 | 20 |
| `gd_est` | 242,889 | 30,624 | 56 |
| `gd_burst` | 95,430 | 15,572 | 64 |
| `gd_rpt` | 3,929 | 632 | 4 |
| `gd_out` | 17,642 | 2,600 | 0 |
| top-level glue | 171 | 2 | 0 |
| total | 642,175 | 94,828 | 164 |

Its worst data-path setup slack at the slow corner is +843.0 ps, from the frame register
of a burst packer to the count of its item FIFO. The run took 36 minutes and 3.2 GB on a
shared 8-core machine. These are pre-placement figures.
`make pnr` was not run, so no layout, clock tree or hold figure is claimed.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found by
a test, a probe or by reasoning.

- The calendar, hint, power-state and quiet-window units are not built. The `hint` and
  `wake` streams hold `tready` low, ranging results are dropped and counted in
  `CNT_RANGING`, `PWR_CMD`, `PWR_STATE`, `RANGE_CMD` and `EQD_FIFO` store nothing, the
  report region and windows take no room, and commit refusal reason 3 never occurs.
  The design-review cases DR-4, DR-5, DR-6, DR-11, DR-13, DR-14 and DR-16 and the
  second-reading cases R2-2, R2-5 and R2-6 wait for these units.
- `make formal` and `make coverage` are not built, so neither the SymbiYosys proofs nor
  the line, branch and cover-point figures exist yet.
- `gd_alloc` of the layout build is 77,560 cells after synthesis, above the 60,000
  cells that one layout run holds in about 18 GB. Its two level histograms take about
  14,000 cells each in flip-flops. They cannot move into a register file, because the
  scan reads a bin in the cycle in which it names it and a register file answers one
  cycle later. Issuing each bin one cycle ahead in `gd_alloc_scan` would let each
  histogram move into one register file.
- `make pnr` was not run, so no unit has been laid out. Timing is measured only before
  placement. The reset net from `gd_rst_sync` is one unbuffered net in the synthesized
  netlist, so its recovery checks fail by far until the layout flow buffers it.
- The synthesis maps cells with the area script of the flow. The timing-driven script
  was not run to the end on this release.
- The unit and top-level tests run without `GD_ASAP7_MACROS`, so CI simulates no macro
  tile. The macro models leave their output unknown after a cycle without a read, as
  the vendor model does. With these models 10 of the 13 CI top-level tests failed until
  the RAM wrappers held their read data themselves, because `gd_burst_link` keeps
  reading a record RAM output while its consumer stalls. All 13 pass on this release
  with `make test-top TOP_TB_DIR=build/top-tb-macros TOP_TB_EXTRA_FLAGS="-DGD_ASAP7_MACROS
  -f rtl/lib/sim/gd_macros_sim.f"`, which is not part of `make test`.
- Only 18 of the 30 mutants are drawn (three for each built unit). They are not run in
  CI, because every row rebuilds a test target and the full table takes about two
  hours. Of the rows run so far, M002 (allocator) and M009 (burst builder) were killed,
  M006 and M013 (burst builder) survived `test-burst` and have neither a new test nor an
  equivalence proof yet, and the other 14 rows have not been scored.
- `make lint test elab` took 632 s in a clean clone on an 8-core machine, slightly above
  the 10-minute aim, mostly in the three allocator builds and the top-level build. A
  2-core machine will take longer.
- The acceptance run `main_full_long` was not run on this release.
- For allocs whose fair share is below 4 words per job, the 64-job average can be more
  than 2% off water-filling (the model shows up to 10% at a level of 1.8 words), because
  whole words are granted and the fraction is carried only up to four words.
- When the non-assured fill takes almost all of the capacity, the best-effort fill is
  left a few words, levels for two words less and grants almost nothing. In `fairness_a`
  and `fairness_b` such fills (2 to 13 words a cycle) got 28% to 58% of their
  water-filling words over 64 cycles, within the harness's allowance of one word a
  cycle but not within 2%.
- The first poll grant after an alloc is provisioned can come up to about twice the poll
  interval later (19 frames seen at an interval of 16), because the sweep reaches each
  entry once per interval. `dr3_idle_poll` enforces the interval plus two frames only
  between polls and after traffic starts.
- An est entry whose active bit stays set with no record for 65,536 frames can read its
  old snapshot copy once, because the epoch is 16 bits.
- A record for a frame more than 8 - N frames before a job's first frame, applied
  between the job's snapshot and its write-back, sees the old history in its traffic
  estimate.
- `gd_out` queues at most four truncation markers. A framer that holds `tready` low
  across more than four deadlines loses the later markers, although the misses are
  still counted.
- `gd_burst` keeps four cycle contexts. A port more than three cycles behind, seen only
  with 150-cycle frames and heavy backpressure in a unit bench, overflows the queue and
  stops on an assertion.
- The top-level `DR-1` test covers records only, because hints and wakes are not built.
