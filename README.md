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
make lint test elab mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full build and on the one-port layout build |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven or multiply driven nets and initial values |
| `make test` | unit testbenches of the allocator and the burst builder, the reference model's self-test and the top-level tests |
| `make accept` | the long acceptance runs of the top-level harness (not run in CI) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each put into a copy of the RTL and run against its test or proved equivalent with eqy, eight rows at a time |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (not run in CI) |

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
| Mutants of the six built units | each killed or proved equivalent, at most two waived | 12 killed, 2 proved equivalent with eqy, 3 waived, of 17 | `make mutants` |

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

- The calendar, hint, power-state and quiet-window units are not built. The `hint` and
  `wake` streams hold `tready` low, ranging results are dropped and counted in
  `CNT_RANGING`, `PWR_CMD`, `PWR_STATE`, `RANGE_CMD` and `EQD_FIFO` store nothing, the
  report region and windows take no room, and commit refusal reason 3 never occurs.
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
- Only 17 of the 30 mutants are drawn, for the six built units. `gd_cfg` has two rows,
  because two of its drawn faults stepped a case label of the reciprocal table and did
  not build, and the replacement row has not been drawn and run yet. The calendar, hint,
  power-state and quiet-window units get the other rows when they are built.
- Three mutants are waived without a kill or a proof, one more than the two allowed.
  M006 (the payload flag of the burst builder's cut size unit while it takes no
  request), M010 (a reset value in the allocator's item pipeline) and M012 (a reset
  value of the level scan's weight sum) cannot change an output by reasoning, but no
  test can kill them and no eqy proof was finished. For M006 the induction of depth 10
  over the packer found a counterexample after about 25 minutes that was not analysed,
  and for M010 and M012 the induction would have to span a whole job or scan. M013 and
  M019 survive every test and are proved equivalent with eqy instead.
  *Gerygone-DBA verification* gives the reasons.
- The mutant runs found that no test reached the calendar check at commit or a
  truncation marker for a map that never started. `calendar_check` and
  `truncation_markers` now cover both, but the reference model does not predict commit
  refusals, so `calendar_check` compares the `COMMIT` fields with values worked out from
  the specification, and the framer allows truncation only in `truncation_markers`.
- `make lint test elab mutants` was measured in clean clones on an 8-core machine that
  other jobs kept at a load average of about 20. `make lint test elab` took about
  1,160 s, well above the 10-minute aim, and `make mutants` with the final table took
  1,419 s, eight rows at a time, most of it in eleven top-level builds at one compile job
  each. A whole CI run before M006 was waived took 2,961 s, because the failed M006 proof
  ran into the 30-minute row limit. An idle machine will be faster, and a 2-core machine
  runs two rows at a time and will take several times as long.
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
