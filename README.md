# Gerygone-DBA

Gerygone-DBA is an upstream bandwidth and burst scheduler for up to four XGS-PON-class
OLT ports, written in SystemVerilog. Each port serves 256 ONUs and 1,024 alloc entries
at 9.95328 or 2.48832 Gb/s, and the block builds every port's 125 us bandwidth map in
hardware from allocation records, on one clock near 425 MHz (53,125 cycles per frame).

This is release 1.0 with its first set of fixes: frame timing that keeps a port's
frames on its sync edges when they glitch, with a snapshot spacing that no edge pattern
or nominal period can undercut, a deadline guard that keeps every map 8,500 cycles ahead
of its frame, a late-job rule that loses only the maps a late job cannot reach, the
calendar bit rule of the ONU table and the hold of records after a renumbering or a late
job. On this RTL `.ci/run` passes. The last change, the late-job rule, touches `gd_est`
and `gd_out`, whose layouts were made on the RTL before it and were not repeated.
Of the units unchanged by it, `gd_cfg` meets timing and routing, `gd_alloc` routes and
meets setup but misses hold at the fast corner by 17.3 ps, and `gd_burst` has no routed layout of this RTL after two attempts, so the layout table keeps its release 1.0 row, where it misses setup by 27.0 ps.
Synthesis, the gate-level runs and the acceptance runs were not repeated on this RTL. On
release 1.0, 19 of the 20 acceptance runs passed (`fairness_b` misses its fairness bound
on one alloc by about 0.0001 words).
*What was run* below says which run was made on which RTL.

```
 AXI4-Lite --> gd_cfg (registers, shadow tables, commit check, interrupts) ---------+
                 | port settings and commit copies (SLA, ONU, calendar)            |
 rpt[p] --> gd_rpt[p] --> gd_est[p] --(gather)--> gd_alloc (shared) --> gd_burst[p] --> gd_out[p] --> gnt[p]
                             ^                                             |  ^
                             +------------(history and credit)-------------+  |
 hint ----> gd_hint (shared) --(hint store writes)--> gd_cal[p] --(calendar grants, region)
 wake ----> wake intake (shared) --> gd_pwr[p] --(awake bits, report plan and report grants)--> gd_est[p], gd_burst[p]
 gd_cal[p] --(calendar region, due slots)--> gd_qwin[p] <--(plan starts, report plan)--> gd_pwr[p]
 gd_rpt[p] --(ranging results)--> gd_qwin[p] --(regions, window plan)--> gd_alloc, gd_burst[p]
 frame_sync[p] --> gd_out[p] (frame timing, snapshot, cycle boundary, deadline)
```

## Features

- Four ports, each with its own frame timing from a frame-sync toggle (measured period,
  sync tolerance and re-lock) and a map deadline 8,520 cycles before the next frame.
- Demand per alloc from status reports or traffic monitoring, with report aging and a
  poll sweep.
- One shared allocator with two pipelines of one alloc a cycle. Fixed, assured and poll
  words are granted in full, then non-assured and best-effort words by weighted max-min
  fills. DBA cycles are 1, 2 or 4 frames long.
- Each ONU's allocs grouped into one burst with the overhead of one of three burst
  profiles per port (guard, preamble, FEC), packed over the frames of the cycle.
- A service-interval calendar of 64 entries per port, whose commit check refuses a
  calendar that does not fit or could move a fixed-interval start by more than 256 words.
- One hint intake for every port, which takes one hint a cycle and stores it for a
  low-latency calendar entry up to 15 frames ahead.
- Power states per ONU (awake, doze, cyclic sleep, watchful sleep), commanded through
  `PWR_CMD` and woken through one wake intake. A sleeping ONU is left out of allocation.
- Quiet windows per port for discovery and for ranging requests of `RANGE_CMD`. A window
  is moved or skipped but never shortened. Equalization delays are posted to `EQD_FIFO`.
- Shadow SLA, ONU and calendar tables, committed at a DBA-cycle boundary.
- Truncation markers for every missed map, and a frame tag check that drops a map built
  from the lists of another frame.
- AXI4-Lite registers, a C register header (`include/gd_regs.h`) and interrupts.

The specification is *Gerygone-DBA interface specification* (ports, descriptors,
registers, timing) with *Gerygone-DBA allocation and packing* (demand, allocation and
packing to the bit) and *Gerygone-DBA units* (one section per unit). *Gerygone-DBA
verification* describes the reference model, the testbenches, the proofs and the
coverage, *Gerygone-DBA implementation* the synthesis, layout and gate-level flows, and
*Design review* the findings of the reviews and their fixes.

## Building and testing

You need Verilator, slang, Verible, Yosys with `yosys-abc`, eqy and SymbiYosys with
Bitwuzla, GCC with `gcc-ar`, ccache, Python 3, Perl, GNU make and GNU time, and the
OpenROAD flow scripts with the ASAP7 platform, named by `FLOW_HOME`. Synthesis and
layout also need OpenROAD, and `make gl` needs Icarus Verilog. The checks of CI are

```
make lint test elab mutants coverage formal
```

`.ci/run` installs missing system packages, checks the tools and runs these checks
through `make ci`. Every target runs independent builds and tests side by side, one job
per core unless `-j` or `JOBS` is given, and every Verilator build compiles through
ccache (cache in `build/ccache`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout build, and the Verible format check |
| `make elab` | Yosys reads both builds and rejects latches, loops, undriven or multiply driven nets and initial values |
| `make test` | the unit testbenches, the model's self-test, the register header check and the 133 top-level runs |
| `make mutants` | the 57 rows of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its test or eqy proof |
| `make coverage` | lines, branches and cover points of the runs of `make test`, per unit and in all, against 90% |
| `make formal` | the 11 SymbiYosys proofs of `dv/formal` |
| `make ci` | the models of `make test`, then the six checks above side by side, with the time of each |
| `make accept` | the 20 acceptance runs, which CI does not run |
| `make test-alloc`, `test-burst`, `test-cal`, `test-hint`, `test-pwr`, `test-qwin`, `test-out`, `test-model`, `test-top` | one part of `make test` |
| `make synth`, `make synth-pnr` | ASAP7 synthesis of the full-size or the layout build, with cells, flip-flops, macros and slack per unit |
| `make pnr UNIT=<unit>`, `make pnr-report` | layout of one unit of the layout build, and the table of the finished layouts |
| `make gl`, `make gl-top` | the layout-build netlist through reset in Icarus, and with `main_full` (or `GL_TOP_TEST`) in Verilator |
| `make format` | formats every RTL file in place with Verible |

On the RTL of this version, `.ci/run` in a clean clone with an empty HOME and an empty
compiler cache passed in 1,219 s on 8 cores with nothing else running (models 246 s,
lint 23 s, elab 33 s, formal 278 s, test 971 s, mutants 578 s, coverage 2 s, 9,190 s of
CPU time in all), with 125 top-level runs passed and the 8 known failures failing as
listed. Its two-core time was
not measured. On release 1.0, one `.ci/run` on two cores (`taskset
-c 0,1`, so `nproc` gives 2), with nothing else running, took 3,862 s (64.4 minutes).
The checks run side by side, so their times overlap.

## What was run

The RTL of this version differs from release 1.0 in `gd_out` (frame timing, deadline
guard, the saturation of a measured period and the `no_job` bit), `gd_alloc`, `gd_est`
and `gd_burst` (skip of a late job, record hold after a renumbering or a late job),
`gd_cfg` (calendar bit rule, with a new count RAM) and `gd_top`. Its last change is the
late-job rule: `gd_top` judges a job late at every snapshot of its port and, at N = 1,
at the deadline, so at N = 2 or 4 a job that starts after the first deadline runs and only
the first map of its cycle is lost. With it `gd_est` holds records of the newest cycle's
frames until a late job's write-backs land, and `gd_out` marks a map missed in the cycle
after a boundary with `no_job = 1`. `gd_alloc` changed in a comment only. Before that,
`gd_out_timing` alone changed: a re-lock edge starts its frame at the edge, a frame ends
only after its snapshot, snapshots keep 4,096 cycles apart, and an edge `T + 1` cycles
after an own-timed start also counts the missing edge.

- On the RTL of this version: `.ci/run` (every check of CI), and the two stopped layouts
  of `gd_burst`, which is the same in this RTL as in the RTL of the first of them.
- On the RTL before the last change: the layouts of `gd_alloc` and `gd_out`, `make synth`,
  `make synth-pnr`, `make gl`, and `make gl-top` with `main_full` and `main_small`. The
  layouts of `gd_cfg` and `gd_est` were made on the RTL before the change of
  `gd_out_timing`, which is the same in those units. The `gd_alloc` and `gd_cfg` layouts
  stand for this RTL, and those of `gd_est` and `gd_out` do not.
- On release 1.0 or earlier RTL: the 20 runs of `make accept`, and the layout of
  `gd_burst` in the layout table, which has changed since. The layouts of `gd_cal`,
  `gd_hint`, `gd_pwr`, `gd_qwin`, `gd_rpt` and the wake intake were made on release 1.0
  or earlier RTL that is the same in those units as this RTL.
- Each layout row is the `make pnr-report` output of that unit's own layout, and no
  `make pnr-report` over all eleven units in one go was run.
- Not run: a layout of the whole block, and timing of the paths between units after
  placement.

The final RTL of release 1.0, on which the acceptance runs were made, is the RTL after the
fixes of the fourth review of the RTL (see *Design review*) and the address alignment fix
of `gd_cfg`, which makes a register address whose bits 1:0 are not 0 unmapped. Four of the
20 acceptance runs (`accept-ci`) ran on it, and the 16 others on RTL that differs from it
only in that fix. `make formal` proves (`aligned-full`, `aligned-pnr`) that the fix leaves
every word-aligned access unchanged, and the acceptance tests use word addresses only.

## Measured results

Each row names the make target that measured it. Cycle counts are at the nominal
53,125 cycles per frame.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Grants matching the reference model | every grant | every grant of every map in the 133 top-level runs and in the 20 acceptance runs, and every grant record of the allocator benches | `make test`, `make accept` |
| Release margin before the frame, 4 ports at 10G, full tables, overloaded, 200 frames | at least 8,500 cycles | 24,059 cycles smallest over 800 maps | `make accept` (`overload_long`) |
| Release margin of the maps after an early re-lock edge, at the toggle, 10G, `SYNC` period 20,000 | at least 8,500 cycles for every frame whose toggle comes one period after the one before | 9,728 cycles smallest (`relock_early_lead`), 9,730 (`relock_after_snapshot`), 15,604 (`relock_late_commit`) | `make test` |
| Work of one snapshot (commit copy, settling, calendar, placement, sweep), every port committing full tables at one boundary | below the snapshot spacing of 4,096 cycles | 3,063 cycles longest, on port 3 of the four-port harness, and 2,795 on the two-port harness | `snapshot_work` on the four-port harness alone, and in `make test` on two ports |
| Enable activity, 32 of 1,024 allocs active per port | at most 10% of cycles | allocator 1.02%, burst builders 0.34% to 0.35% | `make accept` (`activity`) |
| Table SRAM reads per active alloc per frame, same run | at most 4 | 3.25 | `make accept` (`activity`) |
| The same with the other 224 ONUs of each port asleep, and with one wake a frame per port | at most 4 | 3.25 asleep, 3.35 with wakes | `make accept` (`activity_asleep`, `activity_wakes`) |
| Activity and table reads with 16 calendar ONUs a port | at most 10%, at most 4 | allocator 0.44%, burst builders 0.14% to 0.21%, 0.92 reads | `make accept` (`activity_calendar`) |
| Allocator fill totals over 64 jobs against water-filling | within 2% or one word | all inside, worst member 2.46% (0.96 words), class totals exact | `make test` (`test-alloc`) |
| Fill words over 64 DBA cycles at the top, N = 1, 2, 4 | within 2% or one word | `fairness_a` all inside. `fairness_b` all but 1 of 240 allocs, 1.00 words short (about 0.0001 words beyond) | `make accept` (`fairness_a`, `fairness_b`) |
| Fixed-interval start variation, 4 ports overloaded, hints 1 to 20 frames ahead | at most 256 words | 0 words over 18,952 due frames | `make accept` (`uc4_fronthaul`) |
| Hints sent 2 or more frames ahead that appear in their frame, same run | every one | 10,062 of 10,062 | `make accept` (`uc4_fronthaul`) |
| Maps under random reprovisioning, 4 ports, 500 frames | every map of one committed version | 509 maps a port, 0 mismatches, 865 versions applied | `make accept` (`uc6_reprovision`) |
| Wake-to-grant distance, random wakes under overload, 200 frames | at most 2 frames | 2 frames over 2,385 wakes | `make accept` (`wake_latency_long`) |
| Wake-to-grant distance, every ONU of a port woken in one frame | at most 2 frames | 2 frames over 512 wakes | `make test` (`dr4_wake_all`) |
| Wake-to-grant distance, wakes aimed at the frames that windows run into, 10G | at most 2 frames | 2 frames over 130 wakes at 26 such frames, each granted in the frame it woke in | `make test` (`spill_wakes`) |
| The same with windows that fill the frame they run into, 2.5G | at most 2 frames | 3 frames for 10 of 25 wakes | `make test` (`spill_wakes_full`) |
| The same with all 1,024 entries parked, other ports overloaded | at most 2 frames, margin at least 8,500 cycles | 2 frames over 768 wakes, margins of 21,180 cycles and more | `make test` (`wake_all_parked`) |
| Grants inside a quiet window, low-latency grants lost | none | 0 inside a window, 0 of 4,771 lost | `make accept` (`uc5_windows_long`) |
| Report region at 2.5G with 200 of 256 ONUs asleep | inside the frame, no assured words lost | 1,575 of 9,720 words, 0 overcommitted jobs | `make test` (`r2_5_sleepers`) |
| `PWR_STATE` read while a snapshot settles | every field of the settled state | 14 reads, 0 mismatches, answered at most 204 cycles after a snapshot without a commit (bound 267) | `make test` (`pwr_state_walk`) |
| Allocation job of 1,024 overloaded allocs | | 3,388 cycles with one fill searching a level, 4,591 with both | `make test` (`test-alloc`) |
| Line and branch coverage, each unit and the whole RTL | at least 90% each | 99.1% of lines and 98.2% of branches, every unit at least 96.8% (`top`) and 90.0% (`top`), 44 of 44 cover points | `make coverage` |
| SymbiYosys proofs at 1 port, 4 ONUs and 8 allocs | non-overlap and the power states proved at a stated depth | 11 of 11 proofs pass. Missed in part: non-overlap is proved for dynamic grants alone, with FEC (`burst`, 34 cycles), and for calendar, report and window grants without dynamic grants, with FEC and cycles of 1, 2 and 4 frames (`burst-lead`, 22 cycles, the first map of a cycle), at frames of at most 63 words. No proof covers dynamic grants beside other grants or the trims and shifts of extra report slots | `make formal` |
| Mutants of the eleven units | each killed or proved equivalent, at most two waived | 57 rows: 48 killed, 6 equivalent, 2 waived (M006, M044), 1 surviving and listed in the known issues (M069) | `make mutants` |

The coverage, proof and mutant rows are from `.ci/run` on the RTL of this version, and the
`spill_wakes` and `spill_wakes_full` rows from their own runs on it. The other figures
were measured on release 1.0, and the tests of `make test` check their targets on this
RTL. On the netlist of the layout build of the RTL before the last change, `make gl` found all 11 control
outputs known in each of 1,508 cycles from the second cycle of reset and read `ID` and
`STATUS` as specified, and `make gl-top` matched every grant of `main_full` (408 grants in 6 maps) and of
`main_small` (115 grants in 24 maps) with the model.

## Synthesis

Both builds are synthesized for ASAP7 with the register-file and RAM macros, at a
2,353 ps clock, with each unit kept as a module of its own. The figures are before
placement, on the RTL before the last change, with each port's units summed in the full-size
build.

| Unit | Full-size cells | Flip-flops | Macros | Layout build cells | Flip-flops | Macros |
|---|---|---|---|---|---|---|
| `gd_cfg` | 109,517 | 16,307 | 36 | 24,729 | 3,810 | 8 |
| `gd_alloc` | 56,233 | 9,102 | 23 | 51,771 | 8,842 | 11 |
| `gd_hint` | 13,488 | 273 | 0 | 9,456 | 270 | 0 |
| wake intake | 386 | 43 | 0 | 208 | 40 | 0 |
| `gd_est` | 336,814 | 39,868 | 104 | 52,538 | 7,891 | 22 |
| `gd_cal` | 117,340 | 18,644 | 44 | 29,013 | 4,661 | 11 |
| `gd_pwr` | 173,479 | 26,136 | 16 | 14,720 | 2,090 | 2 |
| `gd_qwin` | 50,394 | 5,160 | 8 | 11,915 | 1,267 | 1 |
| `gd_burst` | 189,051 | 32,528 | 84 | 40,666 | 7,220 | 16 |
| `gd_rpt` | 4,553 | 640 | 4 | 1,142 | 160 | 1 |
| `gd_out` | 16,948 | 2,452 | 0 | 4,230 | 613 | 0 |
| top-level glue | 298 | 2 | 0 | 78 | 2 | 0 |
| total | 1,068,501 | 151,155 | 319 | 240,466 | 36,866 | 72 |

The worst data-path setup slack at the slow (WC) corner, with ideal clocks and no wire
load, is +591.1 ps in the full-size build (`make synth`) and +684.9 ps in the layout build
(`make synth-pnr`). Both paths start at the read pointer of the power unit's
report list and end at the extra report words of the report unit of the burst assembly. The reset recovery checks are reported apart, because the reset is one
unbuffered net until layout (see *Known issues*). The largest single unit is port 3's
`gd_est` of port 2, at 84,628 cells.

## Layout

Each unit of the layout build is laid out alone with `make pnr UNIT=<unit>`, and the
table is the output of `make pnr-report`. Cells leave out tap and fill cells, and the
slacks are at the 2,353 ps clock with extracted parasitics. A unit has met when no setup
or hold slack is negative at either corner, the router reports no violation and every
net is routed.

The rows of `gd_alloc` and `gd_cfg` are layouts of RTL that is the same in those units
as this RTL. The rows of `gd_est` and `gd_out` are layouts of the RTL before the last
change, which changed both units. The row of `gd_burst` is a layout of release 1.0, and
the unit has changed since. The other six units are the same in this RTL as in the RTL
of their layouts.

| Unit | Cells | Macros | Core area (um^2) | Utilization | WC setup WNS (ps) | WC setup TNS (ps) | BC hold WNS (ps) | BC setup WNS (ps) | WC hold WNS (ps) | Router DRC | Unrouted nets | Met |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `gd_cfg` | 31,378 | 8 | 21,061.2 | 33.0% | +39.6 | 0.0 | +0.3 | +531.1 | +51.4 | 0 | 0 | yes |
| `gd_alloc` | 64,772 | 11 | 40,602.6 | 28.0% | +40.8 | 0.0 | -17.3 | +522.6 | +35.6 | 0 | 0 | no |
| `gd_hint` | 11,488 | 0 | 3,072.6 | 36.0% | +635.5 | 0.0 | +23.5 | +868.6 | +22.9 | 0 | 0 | yes |
| `gd_est` | 62,543 | 22 | 43,921.3 | 33.0% | +9.0 | 0.0 | +5.1 | +544.9 | +43.9 | 0 | 0 | yes |
| `gd_cal` | 40,676 | 11 | 34,226.5 | 23.0% | +168.6 | 0.0 | +33.3 | +590.9 | +79.2 | 0 | 0 | yes |
| `gd_pwr` | 19,678 | 2 | 8,006.3 | 35.0% | +437.1 | 0.0 | +9.0 | +742.8 | +76.8 | 0 | 0 | yes |
| `gd_qwin` | 15,145 | 1 | 5,561.3 | 36.0% | +188.4 | 0.0 | +14.6 | +605.5 | +45.1 | 0 | 0 | yes |
| `gd_burst` | 61,351 | 16 | 40,472.2 | 34.0% | -27.0 | -679.6 | +7.0 | +504.4 | +39.6 | 0 | 0 | no |
| `gd_rpt` | 1,665 | 1 | 1,291.5 | 33.0% | +637.1 | 0.0 | +1.0 | +804.2 | +4.5 | 0 | 0 | yes |
| `gd_out` | 5,053 | 0 | 1,852.3 | 34.0% | +423.6 | 0.0 | +17.8 | +714.1 | +13.1 | 0 | 0 | yes |
| `gd_pwr_wake` | 331 | 0 | 107.5 | 40.0% | +825.5 | 0.0 | +30.5 | +888.0 | +8.3 | 0 | 0 | yes |

## Known issues

Each line gives a missed or unmeasured target or a weakness that a test, a probe or reasoning found.

**Targets and measured figures**

- `gd_alloc` misses BC hold by 17.3 ps (TNS -1,791.7 ps, 164 endpoints) in `make pnr`, all on the data pins of its beat register file, whose single TT library stands in for the fast corner. It routes with no violation and meets WC setup by +40.8 ps. This is its third layout on the fixed RTL: the first, at the release 1.0 settings (core utilization 30%, placement density 0.60), stopped in global routing with 1,098 overflows, and the second, at 25% and 0.50, was stopped before global routing to free the machine. The miss is listed here after those attempts.
- `gd_burst` has no routed layout of this RTL, so its row is of release 1.0, where it misses WC setup by 27.0 ps (TNS -679.6 ps) on input paths through the hold buffers of the port delays, the best figure of any of its layouts. Two layouts of this RTL at core utilization 27% and placement density 0.50 passed global routing and were stopped in detailed routing: the first, with a 40 ps setup margin, in its third pass (14,349 violations after the first, 5,138 after the second), and the second, with a 20 ps margin, after 25 passes and 114 minutes, with 2 violations left that the last 3 passes had not cleared (17,699 after the first pass, 4,931, 4,623, 1,267, then 65 after the 13th and 2 after the 22nd). A release 1.0 layout with an 80 ps margin stalled the same way at 1 violation. The miss is listed here after those attempts.
- The last change touches `gd_est` (record hold of a late job) and `gd_out` (the `no_job` bit of a deadline in the cycle after a boundary), and their layouts in the table are of the RTL before it. No layout of either was made on this RTL.
- `make accept` was not run on this RTL.
- `fairness_b` (`make accept`) fails on 1 of 240 best-effort allocs at N = 4, 3 words in 64 cycles against 4.00, about 0.0001 words past the allowance, as grants stray by credit range plus debt.
- Table reads per active alloc are 25.30 to 31.50 against 4 in the three frames after a commit copy writes a parked entry (`commit_parked_reads`, `make test`), as the next gather returns all of them.
- After a `FRAME_NUM` renumbering, the gather of the boundary that takes the write reads every entry of the port, 34.25 and 34.28 table reads per active alloc against 4 (`renumber_reads`, `make test`), as that boundary sets every active bit. The design sets them there also when no commit applies at that boundary.
- The first gather after every reset reads all 1,024 entries of the port, 34.25 table reads per active alloc against 4 with 32 valid allocs, whether the first map frame is 1 or not (`reset_frame_reads`, `make test`, a known failure). The specification gives no such read.
- An entry whose live report is ahead of the map frame is read at every gather until the report counts or the sweep clears it, for up to 128 frames. With 992 idle allocs holding a report and a renumbering 24 frames down, 20 frames read 29.41 to 34.06 table reads per active alloc against 4 (`report_ahead_reads`, `make test`, a known failure).
- The first poll after an alloc is provisioned can take about twice the poll interval (19 frames at 16 in `dr3_idle_poll`, `make accept`), because the sweep visits each entry once an interval.
- The poll sweep reads and writes back every entry it visits. At the reset poll interval of 128 frames that is 8 entries a snapshot, 0.25 writes per active alloc per frame (`sweep_writes`, `make test`). At the shortest interval of 8 frames it is 128 entries, 4.00 reads and 4.00 writes per active alloc with 32 active allocs, and the frames read 6.97 to 26.72 per active alloc against 4 (`sweep_writes_poll8`, `make test`, a known failure).
- The return walk is timed only from its first to its last return (1,279 cycles against the bound of 1,286 in `wake_all_parked`, `make test`), and the cycles around them come from the RTL.

**Timing and gate level**

- The whole block is timed only before placement (`make synth`, `make synth-pnr`), where the reset is one unbuffered net whose recovery checks fail by up to 607,022.6 ps in `make synth`.
- Paths between units, such as the hint intake's compare of `hint_tdata_i` with the port's 64 calendar entries, are not timed after placement, as unit layouts take fixed port delays.
- The unit layouts' port delays carry no clock latency of the driving unit, so hold repair pads every input that reaches a register, long paths included, and adding it means a new layout of each.
- Each macro has one timing library (TT, 25 C), used at both corners, so its pins lack corner data.
- An unknown that only traffic reaches is not looked for at gate level, because `make gl` keeps the stream inputs quiet and `make gl-top` is two-state (one seed of `main_full` and `main_small`).
- `make gl-top` replaces the library's flip-flop models, which race in Verilator, by `dv/gl/gd_gl_flops.v`, written from the two cells' tables, so a mistake in it goes unseen there.
- The layout build runs only port 0's settings (10G, N = 1, no FEC), and only three tests on them.

**Design**

- The `STALE` reset value of 6 frames is below the report age of 8 reached at N = 4, so firmware must write 8, and records over four frames late can still zero demand (8 is the largest limit).
- *Frame timing* does not give the cycle in which a `SYNC` write replaces `P` relative to the write's response. Four tests that lower the period of a locked port below its count (`short_period_2000_n1`, `short_period_2000_n4`, `short_period_200_n1`, `short_period_200_n4`, `make test`, listed in `TOP_TB_KNOWN_FAIL`) see the design start the frame two cycles after the harness timer and stay two cycles off, with no hang, no assertion and a map or marker for every frame.
- *Quiet windows* lets a window fill the frame that it runs into, which a window of almost two frames does at 2.5G. That frame then has no room for report slots, so a wake accepted just after the snapshot of the window's frame is first granted 3 frames after the frame of its acceptance, against the bound of 2. The design matches the model in every map (`spill_wakes_full`, `make test`, listed in `TOP_TB_KNOWN_FAIL`).
- A member's fill credit is clamped to two words either way, so a member refused for budget in several jobs in a row loses what it was owed beyond two words.
- A best-effort alloc of share 0 gets the spare words that an over-full non-assured fill with fewer open members than spare words cannot place, up to 7 in 64 jobs (`random-15` in `make test`).
- The reason-2 commit check refuses start movements that slot order already rules out, so it is stricter than needed, and the 0 words of start variation of `uc4_fronthaul` hold by construction.
- For up to 8 frames after a `FRAME_NUM` write, a record can meet the wrong history slot and a report be cleared as stale early, as old and new frame numbers are compared modulo 256.
- A `RANGE_CMD` write is held up to 2,273 cycles (`range_hold_longest`) and a profile write behind a calendar store 275 (`calendar_store_profile`), in `make test`, and writes behind them wait too.
- The specification gives 16 global registers no reset value, so neither the header's (all 0) nor the design's are held to one (see *Top-level harness* in *Gerygone-DBA verification*).
- `include/gd_regs.h` lacks the [7:0] field of `IRQ_GLB` and `IRQ_GLB_EN`, its generator unchanged.
- By reading, a job that starts in time but writes back after the next boundary marker can take the newer job's epoch after a `FRAME_NUM` write (see *gd_alloc* in *Gerygone-DBA units*).
- The snapshot spacing of 4,096 cycles rests on the longest work of one snapshot measured at the top level, 3,063 cycles on port 3 with every port committing full tables at one boundary (`snapshot_work`, `make test`), not on a bound worked out from the RTL.
- A burst builder a frame behind its snapshots drops its maps, can lose a hint for frame f to one for f + 16, and no top-level test makes a walk late (see *Frame tags* in *Gerygone-DBA units*).
- Only simulation checks `a_range_judged_alone`, `a_done_owed_room` and the ONU set check of `gd_qwin`.

**Verification**

- CI runs no `make accept`, so it lacks `power_states`, `uc6_reprovision` and the top-level epoch wraps (`make test` has narrower tests), and no wrap ran with frames of the nominal period.
- 95 top-level tests and nine of the ten top-level mutant rows run on the two-port harness, which checks neither that ports 2 and 3 stay quiet nor arbitration among more than two ports.
- The two-port harness crashes in its first evaluation when built with coverage, and without it needs `-fno-tree-vectorize`, and the cause of neither crash was found.
- Coverage counts 18 of the 128 top-level tests (`TOP_TB_COV`), no run of `test-out` or `test-qwin` and, of the tests added since the list was chosen, only `frame_num_cycle`, `early_edges`, `sync_missing_t_plus_1` and `relock_boundary_n4`.
- `make coverage` leaves unhit the return of all parked entries, the wait limit of `gd_est` generation reads, a dropped map's skipped pieces, the dropped-map marker and a countdown above a cut period.
- Proofs are small (`rpt` 10 cycles, `pwr` 24, `burst` 34, `burst-lead` 22, FIFOs 4 entries, `hint` with epoch = map frame), and `gd_est`, `gd_alloc`, `gd_cal`, `gd_qwin`, `gd_out` and most of `gd_cfg` have none.
- Non-overlap is proved only at frames of at most 63 words, with guard and preamble of at most 15 words and 2 pieces a frame: for the dynamic grants of one-frame cycles without other grants (`burst`, 34 cycles, with FEC), and for the calendar, planned and extra report and window grants of the first map of a cycle of 1, 2 or 4 frames without dynamic grants (`burst-lead`, 22 cycles, with FEC).
- No proof covers a dynamic grant in a map with calendar, report or window grants, the trims and shifts that extra report slots cause, a later map of a cycle of 2 or 4 frames, or the part of a window in the next frame, because proofs of the lists, windows, FEC and pieces together did not finish cycle 21 within 5 minutes, and the first dynamic grant leaves in cycle 30.
- Maps dropped on frame tags are tested only in `test-burst` and `test-out`, and `frame_tags` puts lists one frame behind or ahead only, so a fault moving the tag range split a few frames survives.
- A skipped DBA cycle, an owed `copy_done_o` pulse and a `RANGE_CMD` write answered in the boundary of a commit that gives its ONU calendar entries are tested only in unit testbenches.
- Some top-level checks take low-latency sizes, used entries, slot order and commit refusals from the model, so an error that the design and the model share is not caught there.
- The model sets an ONU's ranging flag at the snapshot, not at the map header as specified, so a result of its previous ranging grant arriving in between is judged by the new frame bits.
- The model posts a ranging result to `EQD_FIFO` two cycles after its acceptance, while the design posts it behind the records accepted ahead of it on the port (*Ranging results*), so a test with records just ahead of a result and an `EQD_FIFO` read soon after it would disagree, and no top-level test was checked for that case.
- The harness cannot check a `PWR_STATE` read whose address is taken in the cycle before a snapshot, nor follow a `FRAME_NUM` write answered after a boundary, so the tests avoid both.
- `a_record_after_wb` misses a job with no write-back.
- Mutant M069, which resets the late-skip flag of `gd_top` to 1, survives `truncation_markers_n4`. The flag is cleared at the first boundary, and no deadline can come before it, so by reasoning no output changes, but no proof was run and the row has no kill.
- A marker that merges misses carries the OR of their `no_job` bits, so a merged marker of a late job's first frame and a later map missed under framer backpressure looks like a skipped cycle, and the harness would then undo a job that ran. No test merges such markers.
- By reading, a record held for the write-back of a late job also holds the marker of the next snapshot behind it. With frames near the snapshot spacing, the sweep of that snapshot can then run after the port's power states have settled for the one after, and read later awake bits. No test shows it.
- After a `FRAME_NUM` write to the number of the current frame, the new job has the same first frame as the last one, so a write-back of the last job that landed after the next boundary marker would get the new job's epoch in `gd_est` and end the new job's record hold. No test has a write-back that late.
- M006 and M044 are waived, the most allowed, as eqy left partitions of M006 open and M044 needs `gd_qwin`, `gd_alloc` and `gd_est` in one proof, and by reasoning neither changes an output.
- `uc6_reprovision` reprovisions 24 ONUs of 3 allocs and one calendar ONU a port, not full tables, and changes no snapshot offset, poll, stale or discovery register and sends no hints.
- No test holds an `EQD_FIFO` read at `rready` low across the post of a ranging result.
- The demand checker (`status_demand_gaps`, fairness) counts only dynamic grants and met no woken ONU.
- In `spill_wakes` no extra report slot of a frame that a window runs into was refused, so a refusal there for want of fill words is not reached, only the refusal in a frame without room (`spill_wakes_full`).
