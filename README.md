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
  multiply, and the spare words of each fill dealt by a signed per-alloc credit carried
  across DBA cycles of 1, 2 or 4 frames.
- Grouping of each ONU's allocs into one burst with guard, preamble and FEC overhead
  from three burst profiles per port, packed across the frames of the cycle and cut at
  frame ends.
- Shadow SLA, ONU and calendar tables with a commit at the DBA-cycle boundary and a
  generation count in every tag, so late records of a deleted alloc are dropped.
- One hint intake for all ports, which takes a hint every cycle, stamps it with its
  port's map frame at acceptance and checks it against the port's 64 calendar entries
  at once.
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
| `make test` | unit testbenches of the allocator, the burst builder, the calendar and the hint intake, the reference model's self-test and the top-level tests |
| `make accept` | the long acceptance runs of the top-level harness (not run in CI) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each run on a copy of the RTL (not run in CI) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (not run in CI) |

## Measured results

The figures below were measured on this release with the make targets named. Cycle
counts are at the nominal period of 53,125 cycles per frame.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Grants matching the reference model | every grant | every grant of every map in the 15 tests of `make test-top` and in `fairness_a`, `fairness_b` and `epoch_wrap`, and every grant record of the three allocator benches. The other acceptance runs were not run with the present fill rules | `make test`, `make accept` |
| Release margin before the frame, 4 ports at 10G, full tables, overloaded 200 frames | at least 8,500 cycles | 26,685 cycles smallest, no mismatch | `make accept` (`overload_long`) |
| Allocator enable activity, 32 of 1,024 allocs active per port | at most 10% of cycles | 1.02% | `make accept` (`activity`) |
| Burst builder enable activity, same run | at most 10% of cycles | 0.27% per port | `make accept` (`activity`) |
| Table SRAM reads per active alloc per frame, same run | at most 4 | 3.25 | `make accept` (`activity`) |
| Fill totals over 64 jobs, every member and each class, in the DR-9, DR-10, 1-to-4-word share and best-effort residue cases | within 2% of water-filling, or one word | all inside, worst member 2.46% (0.96 words) at 0.61 words a job in DR-10, 1.15% (1.43 words) at 1 to 4 words a job, 0.37% (2.61 words) at 11 words a job in DR-10, 0.11% in DR-9, 0.77 words in the 2-to-13-word residues, class totals exact | `make test` (`test-alloc`) |
| Fill words over 64 DBA cycles at the top, N = 1, 2, 4, every non-assured and best-effort alloc and each class, with shares of 1 to 4 words a cycle and best-effort residues of 2 and 13 words | within 2% of water-filling, or one word | class totals exact. Every alloc inside except 3 of 240 best-effort allocs of the 13-word residue at N = 4, up to 1.47 words short of 3.47. Worst elsewhere 0.97 words (1.38%) and, in the 2-word residue, 1.00 word | `make accept` (`fairness_a`, `fairness_b`) |
| Allocation job of 1,024 overloaded allocs | | 3,381 cycles with one fill searching a level (DR-9), 4,580 with both (`two-fills`) | `make test` (`test-alloc`) |

`make synth` was run once on the one-port layout build (1 port, 64 ONUs, 256 allocs).
It gave 276,097 cells and 48,871 um2 including 23 RAM macros. OpenSTA on that netlist
at the slow (WC) corner, with ideal clocks, no wire load and reset recovery checks
off, gave a worst data-path setup slack of +794.8 ps at the 2,353 ps clock (an input to
a `gd_cfg` counter, then the record FIFO to an est RAM address). These are
pre-placement figures. `make pnr` was not run, so no layout, clock tree or hold figure
is claimed.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found by
a test, a probe or by reasoning.

- The calendar, power-state and quiet-window units are not built. The hint intake is
  built, but with no calendar it finds no low-latency entry and drops every hint of a
  valid type and port as unknown, so `HINT_STALE` stays 0. The `wake` stream holds
  `tready` low, the wake counters and `IRQ_GLB` bits 6 and 7 stay 0, ranging results
  are dropped and counted in `CNT_RANGING`, `PWR_CMD`, `PWR_STATE`, `RANGE_CMD` and
  `EQD_FIFO` store nothing, the report region and windows take no room, and commit
  refusal reason 3 never occurs.
  The design-review cases DR-4, DR-5, DR-6, DR-11, DR-13, DR-14 and DR-16 and the
  second-reading cases R2-2, R2-5 and R2-6 wait for these units.
- `make formal` and `make coverage` are not built, so neither the SymbiYosys proofs nor
  the line, branch and cover-point figures exist yet.
- `make pnr` was not run. The one-port layout build is 276,097 cells after synthesis
  (the allocator alone about 99,000 in a hierarchical run), far above the 40,000-cell
  guide for a whole-block layout, so the layout will have to be done at reduced size or
  by unit. Many small arrays (the allocator histograms, the FIFOs, the reciprocal table)
  are flip-flops, and 41,049 of the flip-flops have no reset. Timing is measured only
  before placement.
- Only 18 of the 30 mutants are drawn (three for each built unit). They are not run in
  CI, because every row rebuilds a test target and the full table takes about two
  hours. Of the rows run so far, M002 (allocator) and M009 (burst builder) were killed,
  M006 and M013 (burst builder) survived `test-burst` and have neither a new test nor an
  equivalence proof yet, and the other 14 rows have not been scored.
- `make lint test elab` took 632 s in a clean clone on an 8-core machine, slightly above
  the 10-minute aim, mostly in the three allocator builds and the top-level build. A
  2-core machine will take longer.
- The acceptance run `main_full_long` was not run on this release.
- The release margin and activity figures above were measured before the present fill
  rules, which add a second-level pass and a floor pass of up to 512 cycles each to every
  fill that searches a level. They are to be measured again.
- A best-effort alloc whose water-filling share is 0, because the non-assured fill is over
  its capacity, still gets the spare words that the non-assured fill cannot place. That
  happens only when the non-assured fill has fewer open members than spare words, as
  with one open member whose share is above about 32,768 words, where the 16
  significant bits of the level leave it a few words short. In `random-15` of the
  one-port bench one word a job went to 18 such allocs, up to 7 words over 64 jobs for
  one of them. That test holds only its allocs of 4 words or more to the rule.
- `fairness_b` fails. With a best-effort residue of 13 words a cycle at N = 4, shared by
  240 allocs, 3 allocs got 2 words over 64 cycles against water-filling shares of 3.02
  to 3.47 words, more than the one word allowed. The maps match the model, so the grant
  rule causes it. The residue's spare words go to the open members one word at a time by
  rank and work-list position, and 64 rotations do not even them out to within a word.
  In `fairness_a` the 2-word residue at N = 2 reached the one-word allowance exactly.
- A member's credit is clamped to two words either way. A member refused for lack of
  budget in several jobs in a row loses what it was owed beyond two words.
- The first poll grant after an alloc is provisioned can come up to about twice the poll
  interval later (19 frames seen at an interval of 16), because the sweep reaches each
  entry once per interval. `dr3_idle_poll` enforces the interval plus two frames only
  between polls and after traffic starts.
- `epoch_wrap`, the wrap test of *Poll sweep* on the harness built with
  `EPOCH_BITS = 9`, takes about 17 minutes for its 600 frames, so it runs in
  `make accept` and not in CI. The reference model keeps 16-bit epochs and the refresh
  steps, so it does not take `EPOCH_BITS`.
- A record for a frame of the newest cycle that was applied before that cycle's
  write-back would read 0. The timing rules exclude this case, but no check enforces it.
- `gd_burst` keeps four cycle contexts, and a boundary that finds all four held skips
  its cycle: no job is posted and the cycle's maps are missed with `no_job` set.
  `held_output` in `make test-burst` shows the skip. At the top level a skip needs jobs
  that end after the next snapshot, and the reference model does not follow one.
- The top-level `DR-1` test covers records only, because no hint can be stored before the
  calendar is built, and wakes are not built. The hint stamps at S-1, S and S+1 are
  checked only in the hint intake's unit bench.
- The calendar and hint tests (`TOP_TB_CAL` for `make test-top-cal`, and `uc4_fronthaul`
  for `make accept-top-cal`) fail until `gd_cal` and `gd_hint` are in, because the
  `hint` stream holds `tready` low, `IRQ_GLB` and `IRQ_GLB_EN` answer SLVERR and no
  calendar grant is sent. They are kept out of `make test` and `make accept` until then.
