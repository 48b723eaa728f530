Gerygone-DBA verification
=========================

The block is checked against one C++ transaction-level reference model, written from
*Gerygone-DBA interface specification* and *Gerygone-DBA allocation and packing*
without reading the RTL. Every grant of every map is compared with the model bit for
bit. The allocator, the burst builder and the window unit also have testbenches of their
own, which compare with the same model's job, packing and window functions. The hint
intake has a bench that judges each hint on its own. Where the RTL and the model disagree, the
specification decides which side is fixed.

All testbenches are C++ on Verilator, built with ``--assert``, ``--x-initial unique`` and
``--x-assign unique`` and run from a random initial state, so the concurrent assertions
of every module are on. Every test has a cycle watchdog and ends with a PASS or FAIL line.
A top-level test that has printed nothing for 11 frame periods gets a progress line from
the harness, with the frames simulated, the maps of each port and the errors so far, and
the fairness runs print each DBA cycle that every port has checked.

Reference model
---------------

The model (``dv/model``) keeps the shadow and active tables, the est entries with their
live and snapshot copies, the poll sweep and the frames-left count of every port. The
harness tells it every register write with the cycle in which its response was first
valid, every accepted ``rpt`` beat with its cycle, and every snapshot. It then predicts
each map. Its gather visits every valid entry, which the specification makes equal to
the RTL's bitmap walk. Its epochs are 16 bits wide, so the wrap of a build with fewer
epoch bits is checked against results that no wrap has touched. A separate
double-precision water-filling function gives the fair shares for the allocator
fairness checks. ``make test-model`` runs the model's own checks, among them fills
computed by hand for the ranks, the spare budget and the credit clamp. It also keeps
each port's active calendar, taken at every applied commit, the commit check with its
refusal reasons, and the hint store. The harness tells it every ``hint`` beat in the
cycle in which the design accepted it, and the model judges the hint in that cycle as
*Hints* in *Gerygone-DBA interface specification* states.

The model answers every register and table write by the rules of *Register access* and
*Tables*. An ONU write that changes the calendar bit is refused while the shadow ONU entry is
valid or any valid shadow SLA entry of the port names the ONU, and an SLA write is judged by
the calendar bit of the shadow ONU entry whatever its valid bit. No committed state of the
model therefore has a dynamic alloc on a calendar ONU or a calendar alloc on a dynamic ONU,
whichever entry was written last. A record is judged by its frame bits as the numbers stand,
also after a ``FRAME_NUM`` write, as *Applying a record* in *Gerygone-DBA allocation and
packing* gives. The model lands a job's write-backs at its boundary snapshot and counts the
records whose traffic update would have differed before the write-back of their entry.

The model also keeps the power state of every ONU. The harness tells it every ``wake``
beat with the cycle of its acceptance, and the model settles the states at each
snapshot, plans the report region of each frame of a new cycle, leaves sleeping ONUs out
of the gather and the poll sweep, drops the calendar grants of sleeping ONUs, places the
report grants and trims and shifts the dynamic grants for extra report slots, and takes
the trimmed words off the history. Its self-test checks the trims of two frames worked
out by hand, the phases of a cyclic sleep, and a report plan at 2.5G in which two slots
of 514 words that do not fit are left out and the 6-word slot of a later ONU is planned
after the 18 that fit.

For quiet windows the model keeps each port's discovery countdown, ranging queue, the
window that the last cycle runs into the next, and per ONU the equalization delay and
the frame bits of its last ranging grant. At each boundary it holds a commit for
reason 3 when a window of the last cycle runs into the new one, plans the report regions
from ``b(k)``, and then places the discovery windows in frame order and the ranging
window of the queue head, each in the first frame from its due frame that is free and
where it fits or may run into the next frame. The window length and the spill test use
the window grant words ``Wg`` of ``REPORT`` [15:8]. The placement sets ``rs(k)`` and
``ds(k)``, so the allocation, the packing and the report slots of the cycle follow it,
and the window grant goes into the map after the report grants that start before it.
The window grant carries ``Wg`` words and the window field, with bit 53 set for a
ranging grant. The ONU of a placed ranging window is ranged for the cycle. The model
leaves it out of the cycle's gather, drops its report grant in the window's frame, and
sets its ranging flag from the frame of the map header that carries the grant, when that
map is assembled. The model assembles a map at its snapshot, and the design builds the
header later, so a result for the ONU's previous ranging grant that arrives between the
two would be judged by the new frame bits in the model and by the old ones in the design.
The model refuses a ranging request for an ONU of the active calendar at its write and
at the head of the queue, takes a ``FRAME_NUM`` write at the next
boundary and holds it under a window of the last cycle, and stores hints by the snapshot
count of their frame. It discards every stored hint of a port at a boundary whose commit
changes the port's rate, also a hint accepted in that boundary cycle, and gives ``STATUS``
[17] of a read cycle from the responses of the ``FRAME_NUM`` writes and the boundaries
that took them. Ranging results are applied, saturated
and posted to ``EQD_FIFO`` at acceptance, and a read of ``EQD_FIFO`` pops the model's
copy. Its self-test places windows worked out by hand (a window that fits, spills
inside a cycle and into the next, a due slot under a spill, a carried window and the
moves and skips these cause) and runs a commit hold, ranging results that repeat, miss
and saturate, and an ``EQD_FIFO`` overflow through the block. It also checks the reset
value of ``REPORT`` and the refusal of a write whose [15:8] is 0, window grants of
``Wg`` words with ``REPORT`` [7:0] 0, a ranging grant in a map whose frame was
renumbered after the boundary with the result for the new number applied, and a ranged
calendar ONU and a ranged dynamic ONU without their other grants.

Top-level harness
-----------------

The harness (``dv/top``) drives the AXI4-Lite port with independent channel delays, the
four ``rpt`` streams with random gaps, the frame syncs (with a period offset, missing
edges, phase jumps and one cycle of jitter), and sinks the four ``gnt`` streams with
random backpressure. ONU models hold per-alloc queues fed by traffic sources and answer
every grant with one allocation record after an equalization delay of one to two frames.
The framer model checks the map format, compares every map with the model, measures each
map's release margin against the start of the next frame as the reference frame timer
gives it (the edge that starts a frame or realigns an own-timed start, or a start that waited
for its snapshot), and checks that bursts never
overlap (guard included), never cross the frame end, stay one per ONU per frame, and that
no alloc gets less than its fixed, assured and poll words for the model's demand or more
than its maximum. A second allocation job, written apart from the model, is fed the same
gather items and names the side that breaks the specification when the two disagree.

At the end of every test the harness prints how many write and read addresses the slave
took and how many of them have bits 1:0 other than 0 (the ``axil:`` line). The count never
fails a test. While a valid is low the agent drives random addresses, which the slave
does not take and the count leaves out. In the runs of ``make test-top`` with
``SIM_COVERAGE_FLAGS=`` (90 of its 92 runs, without the two reruns on the harness with the
macro models), ``axil_unaligned`` was the only test that sent an unaligned address, and the
other runs sent 244,483 write and 7,890 read addresses, all of them aligned. Since its round
with entries in ``EQD_FIFO`` was added, ``axil_unaligned`` sends 1 unaligned address of its
148 writes and 10 of its 58 reads (its own run on the two-port harness).

The reference frame timer of the harness follows *Frame timing*. A re-lock edge starts its
frame at the edge. When a start is due before the snapshot of the current frame has fired,
the timer restarts the count, fires the snapshot as soon as the spacing allows and starts
the frame in the next cycle with the count running on. An edge while such a start waits
only restarts the count, as the table of *Frame timing* gives. No snapshot fires less than
4,096 cycles (``kSnapshotSpacing``) after the one before, and a snapshot due earlier waits
for the spacing. The deadline fires at its count, or in the cycle after the snapshot when
the snapshot came at or after that count, and a deadline still open at a frame start fires
in that cycle, with a snapshot due then one cycle later. An edge exactly T + 1 cycles after
an own-timed start counts both a missing edge and a re-lock. A ``SYNC`` write replaces the
measured period at once, which is how the design behaves. The deadline of the harness is
``P - 8,520`` (``kDeadlineLead``), and the measured period saturates at 131,071. The framer
model does not measure the release margin of a map that was done before a re-lock edge,
because that map belongs to the frame that the edge starts.

The framer model rejects every marker with ``no_job = 1`` unless the test allows skipped
jobs. A test that allows them takes a DBA cycle whose every frame is covered by markers
with ``no_job = 1`` as a skipped job, and the harness tells the model. The model then
undoes that job as *Gerygone-DBA allocation and packing* states for a skipped job. It puts
back the history, credits, ``last_grant_epoch`` and ``poll_pending`` that the job's
write-backs changed, the overcommit and shortened counts that the job added and the woken
flags that its maps ended, so the next job sees the demand kept. The markers of the last
frame of a cycle come at its deadline, before the next boundary snapshot, and a skip seen
later fails the test. The model does not undo the windows, ranging flags, calendar grants
or hints of a skipped cycle, so the tests that skip jobs use none of them.

A cycle of two or four frames in which only the first frame is covered by a marker with
``no_job = 1`` had a job that started its gather after that deadline and ran. The
harness counts it as a late job and leaves it in the model, so the maps of the later
frames are compared with that job. A job that has not started by the second snapshot of
its cycle (by its deadline at N = 1) is skipped, and every frame of its cycle then gets
such a marker, so a cycle whose every frame has one is a skip at every N. A marker with ``no_job = 1`` that follows a map of its own cycle
sent whole or missed with ``no_job = 0`` fails the test, because the job had started by
then. A marker that covers more than one map is exempt, because it carries the
``no_job`` bit of every miss merged into it.

The harness also follows the committed table versions itself, so that no map can mix old
and new settings unnoticed. It keeps its own copy of the shadow registers and tables from
the writes that it issued, with the cycle of each response, and decides every cycle
boundary from the cycle lengths that it committed. At a boundary that applies a commit it
copies the marked entries, the whole calendar and the port registers into a new version,
with the generation of every alloc whose valid bit or alloc-ID changed. Only the refusal
of a commit is taken from the model, so a refusal that the design and the model get wrong
in the same way is not caught by this check, and ``COMMIT`` and ``CNT_REFUSED`` are read
back against the model. Each map is then held to the version in use at the
boundary of its cycle. Every grant must name a valid alloc of that version at its
generation, with that version's ONU and profile, and every burst must fit the frame at
that version's rate with its profiles. A dynamic burst must start after the version's
calendar region, and a calendar grant must lie in its ONU's slot and match a due entry of
the version. The check is on in every top-level test, and ``harness_selftest`` shows that it
flags a map held to the wrong version.

The harness cannot follow a ``FRAME_NUM`` write whose response handshake comes after a
boundary, or after the lock, that followed the cycle in which the response was first
valid. It reports such a write as an error, so the tests that aim ``FRAME_NUM`` writes at
a boundary drive the AXI4-Lite channels without delays. The random plans of the harness
pick a stale limit of 4 to 8 at every N, so the tests that use them still meet the demand
gaps of *Report age* in *Gerygone-DBA allocation and packing* at N = 4 and only compare
them with the model.

The harness and the model are sized for the full build unless the C++ is compiled with
``GD_TB_PORTS``, ``GD_TB_ONUS`` and ``GD_TB_ALLOCS``. ``GD_TB_PROBES=0`` empties the probe
table, so that the harness needs no internal signal and builds against a netlist. A test
that measures through probes (the ``activity`` runs) then fails with the reason, and a test
that drives a port outside the build stops with a fatal error. The per-port settings of
the tests are written for four ports, and a smaller build takes the first of them.
``make test-top-pnr`` builds the harness for the layout build (1 port, 64 ONUs, 256 allocs,
``GD_ASAP7_MACROS`` with the macro models, no probes) and runs ``main_full`` on its RTL.
``main_full`` provisions every ONU and alloc entry of the build it runs on, and
``TOP_TB_PNR_TEST`` names another test. The layout build therefore runs the settings of
the first port only (10G, N = 1, no FEC), and ``make test`` runs only ``main_full``,
``main_small`` and ``axil_edges`` on it. Tests written for four ports or for 256 ONUs stop
there, for example ``activity``, whose provisioning of ONU 64 is refused and which then
stops on port 1.

A window checker sees every map of every test. From each window grant (kind 3) it takes
the window ``[w, w + Lw)`` with ``w = start - OH0`` and checks that no other grant of that
frame, nor of the next frame where the window runs over, has a word inside it, counting a
burst's guard, preamble and delimiter. It takes the kind of a window grant from bit 53
of the descriptor alone, and checks that bits 52:40 are 0, that a discovery grant names
ONU 0xFF, that the size is ``Wg`` and that the kind and ONU are those of the model's
window. It also checks that every low-latency calendar grant that the model expects is
delivered. The sleep checker takes a discovery grant as one for no ONU and flags a
ranging grant to a sleeping ONU, ONU 255 included. A ranging grant counts as its ONU's
burst in the one-burst-per-ONU check of every test. The wake tracker takes no discovery
grant as a grant of ONU 255. The upstream deframer model answers each ranging grant,
told by bit 53, with a ranging result for the frame of the header of the map that
carried it, at the grant's line position: offsets of up to 2,000 words either way, and now
and then offsets that saturate the delay at either end, results for a wrong frame or a
wrong ONU, and repeated results. Firmware reads ``EQD_FIFO`` once no ranging result is
on its way, and every read is checked against the model.

``make test-regs-header``, part of ``make test``, checks ``include/gd_regs.h`` twice.
It first compiles a file of static assertions that holds every offset, field mask and the
port block base of the header to the constants of the harness (``tb_common.h`` and
``tb_tables.h``), and the global interrupt bits and refusal reasons to those of the
model. A difference stops the compile with the name of the register or field. The
register tests hold the same constants to the design.

It then runs ``dv/top/check_regs_spec.py``, which reads the global and port register
tables of *Register access* and the table and entry tables of *Tables* in the interface
specification, and compares the header with them:

* the name and offset of every global and port register, and the port block base
* every reset value that the specification gives, from the Reset column, from a
  ``reset`` note in the Fields column, or as the value of an RO constant (``ID`` and
  ``VERSION``)
* the bit range of every register field, and of every field that a register takes from
  the row above it (``same`` and ``same layout``)
* the bits of a port in ``IRQ_STATUS`` and the two ``TBL_CMD`` values
* the table numbers and the word and bit range of every SLA, ONU and calendar entry
  field

The header carries no access type, so the access column is compared only where the header
shows it. A WO register, and a register whose reset the specification gives as none, must
have no reset value in the header. The script also checks that a field written under
``write`` sits in a writable register and that sticky and level fields sit in an RW1C
register. The header names the port ``STATUS`` register ``PORT_STATUS``, and a list in
the script maps the header's field names to the specification's words where they differ
(``CYCLE_LEN`` for ``cycle length``). Bit ranges are compared whatever the names.

The script fails on a section or table that it cannot find, on a table row, field or
reset note that it cannot read, on a register that is in only one of the two, and on
every difference that ``TOP_TB_REGS_KNOWN`` in ``dv/top/test.mk`` does not list. Each
listed difference is in the README's known issues, and the script fails when one of
them no longer occurs. The one listed difference, ``IRQ_GLB.fields``, is the field [7:0]
of ``IRQ_GLB`` and ``IRQ_GLB_EN``, which ``include/gd_regs.h`` does not define. The header
gives only ``GD_IRQ_GLB_EVENTS`` and the bit of each event, because
``scripts/gen_regs.py``, which generates it, was not changed in this release. The global
register table gives no reset value for 16 registers (``STATUS``, ``IRQ_STATUS``,
``IRQ_GLB``, ``TBL_SEL``, ``TBL_DATA0`` to ``TBL_DATA3`` and the eight hint and wake
counters), so the script prints their reset values from the header, all 0, and compares
none of them.

The script also writes ``dv/top/tb_spec_resets.h`` when it is run with
``--write-table``. The file holds the reset value of every readable register whose reset
the specification gives, and ``make test-regs-header`` fails when the committed file
differs from the tables. The ``reset_values`` test reads each of these registers after
the first reset, on both ports of the two-port harness, and compares it with that file,
so the design's reset values are held to the specification rather than to the header.
The 16 global registers without a reset value in the specification are not among them.
``axil_access`` reads ``STATUS``, ``IRQ_STATUS`` and the eight hint and wake counters
after reset against values written into the test.

A top-level test that fails on a known issue of the design is listed in
``TOP_TB_KNOWN_FAIL`` of ``dv/top/test.mk`` (three of the table access tests,
``spill_wakes_full`` and the four ``short_period`` tests), and in the
README's known issues. ``make test`` runs it and reports it
as a known failure without failing. It fails when such a
test passes, so that the list is kept current, and when the test ends without the FAIL
line that the harness prints, as in a crash.

==========================  ==============================================================
Test                        What it covers
==========================  ==============================================================
``harness_selftest``        Each framer checker flags a deliberately broken map.
``axil_access``             Registers, tables, every error response, backpressure, reset in mid-traffic and an access in the first cycle after it.
``reset_first_access``      Reset on the pin while ports 0 and 1 send maps and take records, hints, wakes and register accesses. Every ready, ``gnt_tvalid_o`` and ``irq_o`` stays low while the pin is low. A register write and read and a beat on each ``rpt`` stream, the ``hint`` stream and the ``wake`` stream wait from the release, and each must be taken exactly in the first cycle after the initialization sweep. The read must show ``STATUS`` [0] set, the write must read back, and the records, the hint and the wake, all for ports that are off, must each be dropped and counted once, as the model gives. Both ports then start over. ``make test`` runs it on the two-port harness.
``reset_values``            Every readable register whose reset value the specification gives (4 global and 31 port registers, 66 reads on two ports), read after the first reset and compared with the values that ``make test-regs-header`` takes from the register tables. ``make test`` runs it on the two-port harness.
``axil_edges``              Writes with every strobe pattern to unmapped global and port addresses and to the port block at ``NUM_PORTS``, ``TBL_CMD`` values other than 1 and 2, ``TBL_SEL`` naming tables 3 to 15 and ports at or above ``NUM_PORTS``, calendar entries that break each calendar rule with the valid bit set and clear, each read back after its SLVERR, writes to RO registers, reads of WO registers and the undefined bits of every written register. Every response and read-back is compared with the model. It runs again on the harness of the layout build, whose 256 allocs let it write a calendar alloc at or above ``NUM_ALLOCS``, which the alloc field of a 1,024-alloc build cannot name.
``axil_unaligned``          Reads of 0x0001, 0x0006, 0x0103 and 0x018E (``EQD_FIFO`` of port 0, empty) and a write of 0x0016 with full strobes get SLVERR, read data 0 and leave ``IRQ_ENABLE`` unchanged. Once two ranging results have been posted to ``EQD_FIFO`` of ports 0 and 1, reads of its three unaligned addresses on each port (0x018D to 0x018F and 0x028D to 0x028F) get SLVERR and read data 0, and the aligned reads that follow return both entries in order, as the model gives them, and then find the FIFO empty.
``main_small``              All four ports with small tables, bit-exact maps.
``main_full``               Full tables on all four ports.
``frame_timing``            Periods 100 ppm off, a missing edge, a phase jump, jitter after an own-timing start, N changed 1, 4, 2 under traffic and a frame counter load. The phase jump of 20,000 cycles comes after an own-timed start and gives one re-lock before the snapshot offset of port 2, so the snapshot fires at the edge and the next frame starts in the cycle after it. Port 2 must count 2 missing edges and 1 re-lock, and only the map of that frame may be missed, with a marker that the harness takes as a skip.
``dr1_snapshot_rule``       Records accepted at S-2, S-1, S and S+1 with the ingest FIFO full.
``late_demand``             A record after the snapshot reports new demand for an alloc whose snapshot demand was zero.
``status_demand_gaps``      Ports 0 and 1 at N = 4, one without FEC and a snapshot offset of 12,000 cycles and one with FEC and 27,000, each with 16 ONUs of one status-reported non-assured and one status-reported best-effort alloc. Every alloc has fixed words, so it is granted and reports in every cycle, and its traffic keeps the port overloaded. The equalization delays are one to one and a half frames, and the stale limit is the one that *Report age* in *Gerygone-DBA allocation and packing* gives. The demand checker below prints every alloc's demand and ONU queue at each boundary. The test fails unless a counted report reached the age of 8 frames. ``make test`` runs it on the two-port harness.
``dr7_aligned_drain``       Aligned syncs, an alloc of the last port drains after the snapshot.
``error_records``           Unknown tags, old generations, a report for a deleted alloc, undefined types, ranging results, reset under traffic.
``big_onu``                 One ONU whose allocs together exceed a frame, at N = 1 and N = 4 with FEC.
``overload_short``          All ports overloaded for a short run.
``dr12_fec_packed``         FEC on, N = 4, fully packed, no assured shortfall.
``dr3_idle_poll``           Idle allocs provisioned and traffic started later. The test prints the frames from the commit to the first poll of each alloc and holds them to no limit, because the sweep visits each entry once per poll interval, so the first poll can come up to about twice the interval later (19 frames at an interval of 16 in ``make accept``). It holds the later polls, and the first grant after the traffic starts, to the interval plus two frames.
``truncation_markers``      ``tready`` held low across two deadlines, and the markers cover at least the two missed maps.
``truncation_markers_n4``   As ``truncation_markers`` at N = 4, where the stall covers frames after the second snapshot of a cycle whose job ran, so every marker must have ``no_job = 0``. ``make test`` runs it on the two-port harness.
``calendar_check``          Calendar entries refused for reason 2 on one ONU and applied across two, with commits right after the writes.
``calendar_bit_order``      At 10G and N = 1, a dynamic alloc on an invalid dynamic ONU and then the ONU written valid with the calendar bit set, which must be refused, and a fixed-interval alloc with its calendar entry on an invalid calendar ONU and then the ONU written valid and dynamic, also refused. Each ONU is then made valid with its own bit, and finally moved to the other kind by deleting its SLA entries, changing the bit while the ONU is invalid and provisioning again. After each commit and a report for the dynamic allocs, the test prints the calendar and dynamic grants of both ONUs and the most bursts of one ONU in a frame, and fails on an ONU with both kinds of grant or two bursts in a frame. ``make test`` runs it on the two-port harness.
``weight_sweep``            Two ports of 256 allocs (10G at N = 2, 2.5G at N = 4) whose fill allocs carry every weight from 1 to 255 and one alloc of elig 0 with weight 0, then a second commit that gives each fill alloc the weight 256 - w. The commit copies look up every reciprocal of ``gd_recip_rom``, and every map is compared with the model.
==========================  ==============================================================

The demand checker of ``status_demand_gaps`` and the fairness runs takes every record,
map and ONU grant of its ports. At each boundary it recomputes the demand of every
status-reported alloc from the newest counted report and the dynamic grants of the maps
of the last eight frames, and holds the model's demand to it. While the report is at
most 8 frames old, it holds the words taken off the report to the dynamic grant words
that the ONU was issued after the report's frame. It fails when an alloc shows zero
demand while the queue in its newest report is above those words. It counts only
dynamic grants, and no woken ONU was run under it.

Calendar and hint tests
~~~~~~~~~~~~~~~~~~~~~~~

A distributed unit model sends hints for the low-latency allocs of every port, 1 to 20
frames ahead with random sizes and random gaps on ``tvalid``, and judges each accepted
hint itself. Its checkers see every map. They check that calendar grants follow the slot
order, that every used low-latency entry gets its hinted or default size in every frame,
and they measure the largest start variation of every fixed-interval alloc between its
due frames (target at most 256 words) and the share of hints sent two or more frames
ahead, inside the horizon, that appear in their frame (target every one). A hint that a
later one replaced, or that a commit may have made stale, is left out of the share. The
framer checks calendar grants for overlap with every other burst as it does dynamic ones.

The framer takes the size of each due low-latency entry from the model's hint store, and
the hint checker checks sizes on its own only for the hints that it classifies. The
checkers take the used entries and the slot order from the model's calendar. Slot order
puts the periodic entries of a slot by ascending interval, so a fixed-interval start moves
only at a commit, and the start variation that they measure is 0 by construction.

A new hazard test is listed for ``make test-top-hazard`` until it passes.

Power state tests
~~~~~~~~~~~~~~~~~

The ONU models answer report grants as they answer dynamic grants, so a sleeping ONU
sends records only for the grants it received. In every test the framer takes the power
state of each ONU in each frame from the model. It flags any grant to an ONU in its sleep
phase and any grant other than a report grant to a sleeping ONU in its aware phase. It
checks that every report grant carries the ONU's report alloc with the generation of its
est entry, ``REPORT`` words and both bits, lies after the calendar region, and forms a
burst of its own, and that no ONU has two bursts in a frame. The wake tracker offers
wake requests in chosen cycles, holds them while ``wake_tready_o`` is low, and measures
the frames from the frame in which each request was accepted to the ONU's next grant
(target at most 2). The probes of the parked entries also keep the first and last cycle
in which each signal was set, and ``wake_all_parked`` times the return walk of a gather
from them. They do not see ``gather_start_i`` or the start of the lanes, so the test times
the returns from the first to the last (1,279 cycles in each round in ``make test``,
against the bound of 1,286), and the rest of the bound is worked out from the RTL.

The harness compares a ``PWR_STATE`` read with the model when the read completes. A read
whose address is accepted in the cycle before a snapshot is answered with the earlier
state, which the model no longer holds by then, so ``pwr_state_walk`` aims its reads at
the snapshot cycle and later, the other tests read away from snapshots, and no top-level
test checks such a read. The ``wake`` stream may hold ``tready`` low only while its queue
is full, and the wake intake takes one request a cycle, so the 36 wakes ahead of the edge
wakes of ``dr1_wake_edges`` never stall it. The test prints the stalled cycles of its
flood rounds and says when the case of edge wakes behind a full queue was not reached.

==========================  ==============================================================
Test                        What it covers
==========================  ==============================================================
``power_states``            Every command in every state at N = 1 (10G) and N = 4 (2.5G), phase lengths of 0 to 4 frames, a sleep command and a wake before one snapshot, a command after it, commands and a wake around a commit that changes and removes ONUs, wakes of a bad type and for a port that is off, random commands and wakes, and ``PWR_STATE`` read back. ``make accept`` runs it as ``accept-ci-power_states``, and ``make test`` does not.
``wake_latency``            Random wakes on all four ports under overload at N = 1, 2 and 4, some in the cycle before a snapshot and in the snapshot cycle, 64 ONUs a port.
``dr4_wake_all``            All 256 ONUs of a port woken in one frame, at N = 1 and N = 4.
``dr6_calendar_sleep``      A calendar ONU in cyclic sleep between two others. It gets no grant outside its aware phase, and every calendar burst starts at its slot anchor.
``r2_5_sleepers``           200 of 256 ONUs asleep at 2.5G, N = 1 and N = 4. No job is overcommitted and the awake ONUs get their assured words.
``r2_6_calendar_wake``      A woken calendar ONU gets report grants only until its first calendar grant, three times at N = 1 and N = 4.
``reset_asleep``            Reset under traffic with ONUs asleep, a wake offered from the first cycle after reset, then sleep and wake again.
``dr1_wake_edges``          Wakes accepted at S-2, S-1, S and S+1, every second round behind a queue of 36 other wakes.
``wake_before_release``     Wakes for ONUs in a long sleep phase, accepted in the cycle before S(f), which must give the ONU a grant in frame f, and accepted in the cycle before the header of map f is taken, after S(f), which must leave the ONU out of map f and give it a grant in frame f + 1. The framer holds map f until the wake is in. Each case runs before a boundary snapshot at N = 1 and N = 4 and before a snapshot inside the cycle at N = 4, with half of the 32 ONUs of each port awake under traffic. A case whose wake or map missed its cycle fails. ``make test`` runs it on the two-port harness.
``pwr_state_walk``          ``PWR_STATE`` reads of a sleeping ONU at N = 4 with 192 of 256 ONUs asleep, their address accepted 0 to 300 cycles after a snapshot, and 0 to 30 cycles after a boundary with a commit, some after a command written during the walk. Each read is compared with the model's settled state, and the reads that wait are counted and their wait checked against ``NUM_ONUS + 11`` cycles from the snapshot.
``pwr_cmd_held_read``       A ``PWR_STATE`` read at N = 2 with 192 of 256 ONUs asleep, its address accepted 0, 2 or 20 cycles after a snapshot, and a ``PWR_CMD`` for the read's ONU written 1, 6 or 40 cycles after the address, before the answer. Every other snapshot is a boundary with a commit. The answer must match the model's settled state with the command pending, and a second read after the walk is compared with the model, which keeps the command pending. The test counts the rounds whose command response came between the address and the answer of a held read, and fails when there are none.
``activity_wakes_short``    The short form of ``activity_wakes`` (below), 4 frames of warm-up and 6 measured.
``wake_all_parked``         All 256 ONUs of port 0 in cyclic sleep with every one of its 1,024 alloc entries parked, each ONU's entries in one RAM half, then woken by requests accepted before one boundary snapshot while the other three ports are overloaded, three rounds. Each round fails unless the probes count 1,024 entries parked before the snapshot and 1,024 returned after it and the model has all 256 ONUs woken in it, and it checks the span of the returns against the walk bound of ``NUM_ONUS + NUM_ALLOCS + 6`` cycles.
``report_plan_profiles``    21 ONUs of port 0 in their aware phase at 2.5G, N = 1: 20 with report slots of 514 words, of which 18 fit the frame, then one with a slot of 6 words. Every map is compared with the model, and the test fails unless a map plans the small slot after the two large slots left out.
``report_plan_overflow``    19 ONUs of port 0 with report slots of 514 words and 3 with slots of 16 words at 2.5G and N = 1, all asleep and then woken at once, so that the report plan of the next boundary overfills the frame. The test prints the report grants after the wakes, and every map is compared with the model.
==========================  ==============================================================

The figures of three of these tests were read from ``make test`` runs on RTL before the
final RTL. The tests passed again on the final RTL in ``.ci/run``, whose printed figures
were not compared with them. In each of the three rounds of ``wake_all_parked``, 1,024
entries were returned, and the wake maps were released 6,926 to 9,945 cycles after their
snapshot with release margins of 21,180 cycles and more, with 0 mismatches. The largest report
region of ``r2_5_sleepers`` took 1,575 of the 9,720 words of the frame, with 0
overcommitted jobs in 20 DBA cycles. Of the 14 reads of ``pwr_state_walk``, 12 were held
until the walk ended, 2 of them accepted in the snapshot cycle and 5 at a boundary with a
commit. They were answered at most 204 cycles after a snapshot without a commit (bound
267) and 1,163 cycles after the read at a boundary with a commit, with 0 mismatches.

==========================  ==============================================================
Test                        What it covers
==========================  ==============================================================
``uc4_fronthaul_short``     Four ports at 10G, full tables, overloaded, 64 calendar entries a port, hints 1 to 20 frames ahead. ``make accept`` runs it as ``accept-ci-uc4_fronthaul_short``, and ``make test`` does not.
``dr5_hint_stale``          Stored hints whose alloc a commit deletes or moves before the target frame.
``dr11_commit_refused``     Commits refused for reasons 1 and 2, then hints of every size with mixed intervals.
``dr16_hint_horizon``       Hints 2 to 16 frames ahead all appear, 17 ahead is refused as too far.
``hint_two_same``           Two hints for one alloc and frame.
``hint_snapshot_edges``     Hints for the next frame accepted at S-1, S and S+1.
``hint_deleted_alloc``      Hints for removed, fixed-interval and dynamic allocs, a port that is off, bad types, counter and ``IRQ_GLB`` clears.
``hint_backpressure``       Heavy hint traffic with random gaps while every boundary copies a calendar.
``hint_reset``              Reset with hints stored, and a hint offered from the first cycle after reset.
``hint_rate_off_store``     Port 0 at N = 1 stores a hint for each of the 15 frames after the map frame, then its rate goes off for one frame and on again, and in a second round from 10G to 2.5G. Every map from the change on must give the low-latency entry its default size, and the maps reach each stored frame's epoch residue modulo 16. On the ``EPOCH_BITS = 9`` build a third round keeps the port off with a ``SYNC`` nominal period of 2,000 cycles and frame syncs at that period until 4 frames before the stored epochs wrap, then writes the nominal period of 53,125 cycles back, and the maps then reach each stored epoch modulo 512. A control round first shows that hints are used while the rate stays. ``make test`` runs it on the two-port harness without the third round, and ``make accept`` on the ``EPOCH_BITS = 9`` build with it. No wrap was run with frames of the nominal period.
``relock_commit``           Ports 0 and 1 at 10G, N = 1, ``SNAPSHOT`` 0, ``SYNC`` period 20,000 and T = 8 with dynamic allocs and traffic. One edge of port 0 comes P + 10 cycles after the one before, after a ``TBL_CMD`` write that changes an SLA entry, and a ``COMMIT`` gets its response two cycles after the own-timed frame start. The late edge comes T + 2 cycles after that start, so it counts one missing edge and one re-lock and starts its frame at once. The snapshot of that frame waits for the spacing, 4,096 cycles after the own-timed one, and the commit applies there. Only the map closed at the own-timed start may be missed, and its marker has ``no_job = 1``, which the harness takes as a skip. Every frame of both ports must have its map or a marker, and every map must match the model. ``make test`` runs it on the two-port harness.
``early_edges``             Port 0 at N = 1 gets 50 edges every 200 cycles, 50 every 3,000 with a ``FRAME_NUM`` write among them and 50 every 4,000, then edges of the nominal period, while ports 1 to 3 run full tables at 2.5 times the frame. Each edge re-locks the port, and frame starts wait for the snapshot spacing, so the jobs of those frames are skipped and marked. The first edge of the nominal period must start its frame in time, and at least one start must have waited for its snapshot. Every frame of every port must have its map or a marker, every map must match the model, and port 0 must send no marker once it is back on its edges. ``make test`` runs the 50 edges of each phase in full, because the three phases together last less than eight frames.
``short_period_skip``       Port 0 at N = 1 with small tables and a ``SYNC`` period of 10,625 cycles, a fifth of the nominal one, so that every fifth boundary of port 0 comes 50 cycles after the common boundary of ports 1 to 3, which run full tables at 2.5 times the frame. Three times every SLA entry of ports 1 to 3 is written and committed again, so that the jobs after their commit copies are long and jobs of port 0 are late and skipped, shown by markers with ``no_job = 1`` that the model follows. Then a ``SYNC`` write and edges of 53,125 cycles come again. The test prints the skips and fails when there is none, when a frame has neither its map nor a marker, when a map differs from the model or when port 0 sends a marker after the period is back.
``late_start_n4``           Port 0 at N = 4 with small tables and a ``SYNC`` period of 10,625 cycles, a quarter of the 42,500 of ports 1 to 3, which run full tables at 2.5 times the frame at N = 1, so that every boundary of port 0 comes 50 cycles after their common boundary. ``SNAPSHOT`` is 0 on every port, and a report for an alloc of port 0, with up to 20,000 words, is sent every 128 cycles so that its later maps carry grants. Six times every SLA entry of ports 1 to 3 is written and committed again, so that the jobs after their commit copies are long and jobs of port 0 start their gather after the first deadline of their cycle, or are skipped at its second snapshot. The maps whose deadlines passed before the start must be covered by markers with ``no_job = 1``, and the later maps of the cycle are sent and compared with the model. The gather start is taken from the fall of ``gather_ready_o`` of port 0's ``gd_est``, and the deadlines of the reference timer up to it must equal the no_job markers of the cycle, unless a deadline lies within 3 cycles of it. The test prints the cycles by their no_job markers, those that started late and ran, those that started after the second snapshot and those skipped. It fails when no cycle started late and ran, when a gather started more than 3 cycles after the second snapshot of its cycle, when a no_job marker follows a frame that the job served, when a frame has neither its map nor a marker, or when a map of any port differs from the model. Reports for the cycle's first frame are accepted after that frame started and before the write-back of a job that started after it, which ``gd_est`` must hold until the write-back lands (``a_record_after_wb``). ``make test`` runs it on the four-port harness with the macro models.
``late_start_n2``           As ``late_start_n4`` at N = 2, so that every second boundary of port 0 comes after the common boundary.
``relock_early_lead``       Port 0 at 10G, N = 1, ``SNAPSHOT`` 9,980, ``SYNC`` period 20,000 and T = 8, with 6 dynamic allocs under traffic and a framer that takes every beat at once. One toggle of ``frame_sync_i`` comes 7,448 cycles after the one before, ahead of the snapshot offset, and the source then keeps its period. Every frame whose toggle comes one period, within T, after the one before must have its map sent whole with its last beat at least 8,500 cycles before that toggle at the pin. The map of the frame that the early edge starts may be missed and marked. ``CNT_RELOCK`` must read 1 and ``CNT_SYNC_MISS`` 0. ``make test`` runs it on the two-port harness.
``relock_after_snapshot``   As ``relock_early_lead`` with the toggle 10,500 cycles after the one before, between the snapshot offset and the deadline count.
``relock_late_commit``      Ports 0 and 1 at 10G, N = 1, ``SNAPSHOT`` 0, ``SYNC`` period 20,000 and T = 8 with dynamic allocs and traffic. In four rounds a toggle of port 0 comes P + T + 2 to P + T + 5 cycles after the one before, so its edge comes after an own-timed start, and a ``TBL_CMD`` write of an SLA entry and a ``COMMIT`` whose response comes 1 to 4 cycles before that start make the commit apply at its boundary. Both ports must keep sending maps, every frame must have its map or a marker, and every frame whose toggle comes one period after the one before must have its map whole at least 8,500 cycles ahead of that toggle. Each round counts one missing edge and one re-lock. ``make test`` runs it on the two-port harness.
``sync_missing_t_plus_1``   Ports 0 and 1 without allocs, ``SYNC`` period 20,000 and T = 2 and T = 5. A toggle is placed so that its edge comes exactly T + 1 cycles after the own-timed start that the reference timer gives. ``STATUS`` [0] and [1] must then read 1, and ``CNT_SYNC_MISS`` and ``CNT_RELOCK`` 1 each. ``make test`` runs it on the two-port harness.
``relock_boundary_n4``      Port 0 at 10G, N = 4, ``SNAPSHOT`` 0, ``SYNC`` period 20,000 and T = 8, with 6 dynamic allocs under light traffic and a framer that takes every beat at once. In two rounds the toggle after the one that starts a boundary frame comes 13 cycles later, and the source then keeps its period. The edge re-locks the port 13 cycles after the boundary snapshot and fires the deadline of the first frame of the cycle before its job has started its gather. Only the map of the frame that the edge starts may be missed. Every frame whose toggle comes one period after the one before must have its map sent whole, matching the model, with its last beat at least 8,500 cycles before that toggle at the pin, and no job may be skipped. At least one re-lock frame must have a marker with ``no_job = 1``, which shows a job that started late and ran, and ``CNT_RELOCK`` must count every round. ``make test`` runs it on the coverage harness for ``c_gather_after_deadline`` of ``gd_top``.
``relock_boundary_n2``      As ``relock_boundary_n4`` at N = 2, with the toggle 11 cycles after the one that starts the boundary frame. ``make test`` runs it on the two-port harness.
``relock_boundary_sweep``   As ``relock_boundary_n4``, with one round for each edge 3, 4, 5, 6, 7, 9, 12, 16, 20, 25, 32, 40, 50 and 60 cycles after the boundary snapshot, at N = 2 on port 0 and N = 4 on port 1 side by side. In the design of this version every re-lock frame had its map missed with ``no_job = 1``, so no gather started within 60 cycles of its post. ``make test`` runs it on the two-port harness, where it takes about 45 s.
``relock_t_plus_1_cycle``   Ports 0 and 1 as in ``relock_boundary_sweep``. In two rounds on each port, at T = 2 and then T = 5, the toggle that would start a boundary frame comes T + 1 cycles late, so that frame starts on the port's own timing with the boundary snapshot, and the edge is missing and re-locks T + 1 cycles after it. The checks of ``relock_boundary_n4`` apply, and ``CNT_SYNC_MISS`` must count every round as well. ``make test`` runs it on the two-port harness.
``relock_before_boundary``  Ports 0 and 1 as in ``relock_boundary_sweep`` with ``SNAPSHOT`` 1,000. In two rounds the toggle after the one that starts a boundary frame comes 999 and then 996 cycles later, ahead of the snapshot offset. The edge fires the boundary snapshot at once, and the re-lock frame starts one cycle later with its deadline. The checks of ``relock_boundary_n4`` apply, and the map of each re-lock frame must be missed with ``no_job = 1``, because its job was posted one cycle before that deadline. ``make test`` runs it on the two-port harness.
``deadline_guard_t15``      One port at 10G, N = 1, ``SYNC`` period 20,000 and T = 15, no allocs. ``SNAPSHOT`` is set so that the map ends from 4 cycles before to 6 cycles after the deadline count of the harness, and at each setting one toggle of ``frame_sync_i`` comes 15 cycles early. A map sent whole must have its last beat at least 8,500 cycles before that toggle at the pin, and every frame must have its map or a marker. A job that the early toggle makes late is skipped, shown by markers with ``no_job = 1`` that the model follows. The test prints each margin and fails unless a map counted on time had its last beat in its deadline cycle or the cycle before. ``make test`` runs it on the two-port harness.
``snapshot_near_deadline``  Port 0 at 10G, N = 1, ``SYNC`` period 20,000 and T = 8 with 16 dynamic allocs under load. ``SNAPSHOT`` is committed at 2, 5 and 9 cycles below the deadline count in turn, each for eight frames with a ``COMMIT`` every third frame and 16 records for one alloc just before each snapshot, and each followed by nine frames at 1,000. A job is then late unless its gather starts within that many cycles of its post, and the records hold the snapshot event in ``gd_est`` past the deadline. Every map must match the model, which follows the skips shown by markers with ``no_job = 1``. The test fails when no job is skipped, or when a marker comes after a return to 1,000. ``make test`` runs it on the two-port harness.
``snapshot_at_deadline``    As ``snapshot_near_deadline``, with ``SNAPSHOT`` committed at the deadline count and 2,000 cycles above it. The deadline then comes in the cycle after the snapshot, before any gather can start, so none of the six frames counted at each of those offsets may have its map sent whole, and at least one must have a marker with ``no_job = 1``. ``make test`` runs it on the two-port harness.
``late_first_frame_n2``     Port 0 at 10G, N = 2, ``SYNC`` period 20,000 and T = 8 with 16 dynamic allocs under load. ``SNAPSHOT`` is committed at 2 and 1 cycles below the deadline count and at it, each for eight frames, so that the first deadline of every cycle comes 2, 1 and 0 cycles after the cycle of the job's post, before the job can start its gather. The job then runs, and the test fails when fewer than one marker with ``no_job = 1`` per cycle, less one, comes at any of the offsets. ``make test`` runs it on the two-port harness.
``snapshot_work``           Ports at 10G with 256 ONUs, 1,024 allocs, 64 calendar entries, discovery windows, ``SNAPSHOT`` 0 and a poll interval of 8 frames, at N = 1, 4, 2 and 1 on ports 0 to 3, with records at 1.6 times the frame. Three times every dynamic ONU is sent to cyclic sleep, every SLA and ONU entry of every port is written again, every dynamic ONU gets a wake, and every port commits at one shared boundary. Probes time each snapshot's commit copy (``copy_done_o``), settling (``pwr_frame_ready_o``), calendar (``dyn_ready_o`` of ``gd_cal``), window placement (``place_done_o``) and sweep (``gather_ready_o`` of ``gd_est`` at a boundary, the first record held behind the marker at other snapshots). The test fails when any of them takes 4,096 cycles (``SnapshotSpacing``) or more after its snapshot, or when a snapshot finds the work of the one before it not done. On the four-port harness without coverage the longest was 3,063 cycles, from the boundary of the commit to ``gather_ready_o`` of port 3. The copies of ports 0 to 3 ended 1,420, 1,554, 1,688 and 1,822 cycles after that boundary, and the two-port harness gave the figures of ports 0 and 1. ``make test`` runs it on the two-port harness, where it takes about 75 s.
``snapshot_work_spaced``    As ``snapshot_work`` with a ``SYNC`` period and edges of 2,000 cycles from the lock, so that the snapshots of every port come exactly 4,096 cycles apart and every map is missed. A report enters the record stream of every port every 64 cycles. The jobs are late at their first deadline, so the sweep of a boundary is not timed. On the four-port harness without coverage no snapshot found the work of the one before it not done, the longest was 2,897 cycles, to ``place_done_o`` of port 3, and the sweep of a snapshot that is not a boundary let the first held record in at most 407 cycles after it. ``make test`` runs it on the two-port harness, where it takes about 60 s.
``short_lock_2000_n1``      Port 0 at 10G, N = 1, ``SNAPSHOT`` 0, 16 dynamic allocs, with a ``SYNC`` period of 2,000 cycles written before the lock and edges every 2,000 cycles. After the first commit a report enters the record stream every 64 cycles, and a ``TBL_CMD`` write of an SLA entry and a ``COMMIT`` must apply at a boundary. The port must not hang or fire an assertion, its snapshots must come in the cycles of the reference timer and at least 4,096 cycles apart, every snapshot must get its map or a marker, and no map may be sent whole, since the deadline count is 0. The snapshots came exactly 4,096 cycles apart and no edge re-locked the port, in the design and in the reference timer, although *Frame timing* in *Gerygone-DBA interface specification* says that every edge re-locks a port whose nominal period is below 4,096. ``make test`` runs it on the two-port harness.
``short_lock_2000_n4``      As ``short_lock_2000_n1`` at N = 4.
``short_lock_200_n1``       As ``short_lock_2000_n1`` with a ``SYNC`` period and edges of 200 cycles.
``short_lock_200_n4``       As ``short_lock_200_n1`` at N = 4.
``short_period_2000_n1``    As ``short_lock_2000_n1``, but the port locks at the nominal period with traffic and then takes a ``SYNC`` write of 2,000 cycles, which lowers the period below the frame count, and edges every 2,000 cycles. The design fires the snapshot of the frame that the write starts two cycles after the cycle in which the write response is first valid, and the reference timer in that cycle, so every later snapshot is two cycles off the reference timer and the boundary of the commit fails the check of ``hint_tready_o``. *Frame timing* in *Gerygone-DBA interface specification* does not give the cycle. The test is listed for ``make test-top-hazard``.
``short_period_2000_n4``    As ``short_period_2000_n1`` at N = 4.
``short_period_200_n1``     As ``short_period_2000_n1`` with a ``SYNC`` period and edges of 200 cycles.
``short_period_200_n4``     As ``short_period_200_n1`` at N = 4.
``backpressure_hold``       One framer holds ``gnt_tready_i`` low for eight frames under overload on all four ports. The markers cover every missed map once and add up to ``CNT_MISS``, at most two buffered beats come before the first marker, and every map sent whole matches the model.
``record_history_window``   Records for frame ``F - 6`` at N = 4, right after the boundary snapshot of a long job and just before the next snapshot. ``make accept`` runs it at half scale on the two-port harness as ``accept-ci-record_history_window``, and ``make test`` does not.
``frame_num_history``       At N = 1, with a stale limit of 4 and equalization delays of one to two frames, ``FRAME_NUM`` renumbers port 0 by +4, +128 and -4 frames, and each renumbering is followed for 8 frames while the records and reports of the frames before it arrive. The test counts those records, the ones inside the history window of the newest cycle and the reports older than the stale limit by the new numbers, and every map is compared with the model. After the renumbering by -4 the reports of the frames before it are ahead of the first new frame and count again one frame later, so it checks that their entries stay active. ``make test`` runs it on the two-port harness. No test measures the table reads of the gather after a renumbering, or renumbers back by less than the age of a stale report that the sweep has not cleared.
``frame_num_recent``        As ``frame_num_history`` with 128 ONUs, and six renumberings of port 0 by -1, -2, -3, -4, -2 and -3 frames, that is to the number of the frame closed by the last snapshot, of the current frame and of the one or two frames before it. Late records of the frames before each renumbering then carry the numbers of the first new frames, and every map is compared with the model, which lands the write-back of each job at its boundary snapshot. ``make test`` runs it on the two-port harness.
``renumber_late_records``   Port 0 at 10G and N = 1 with 16 ONUs of 4 overloaded dynamic allocs, and half of the records sent one or two frames late. ``FRAME_NUM`` is written six times with the number of the current frame or one or two below it, with two frames between the boundary that takes a write and the next write. It runs five fixed seeds, each after a reset, and prints for each the records after a renumbering whose frame bits name a map before it and a map after it, and the records whose update depends on the write-back order. No assertion may fire, every map is compared with the model, and the test fails unless such a record arrived. ``make test`` runs it on the two-port harness.
==========================  ==============================================================

Quiet window and ranging tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============================  ==============================================================
Test                            What it covers
==============================  ==============================================================
``window_model_check``          The model's own maps over 24 random settings of rate, cycle length, profiles, calendars, demand, wakes, windows, ranging and commits, held to the layout and window checkers without the design.
``uc5_windows``                 Four ports at 10G under overload, discovery every 1, 2, 3 and 5 frames with windows of 3,000 to 58,000 words, calendar ONUs with fixed-interval and low-latency allocs, hints and ranging requests. It prints the windows opened, moved and skipped. ``make test`` runs 12 frames and ``make accept`` 200 (``uc5_windows_long``).
``dr13_window_wakes``           A window of 1.5 frames at N = 2 runs into the second frame of each cycle while sleeping ONUs are woken across both frames.
``spill_wakes``                 Ports 0 and 1 at 10G run three phases of 12, 6 and 6 frames with discovery and ranging windows of 37,880 to 62,000 words that run into the next frame, at N = 1 into the next cycle and at N = 2 and 4 inside the cycle. At N = 4 a discovery period of 3 places a window in the last frame of one cycle in three, which runs into the next cycle. Port 0 has a calendar ONU whose slot of 1,950 payload words is due in even frames, so its windows run into odd frames over that slot, and its ranging windows of 37,880 words end inside the slot's words, so that the report region there starts at the end of the calendar region. At each such window, long sleepers are woken two just after the snapshot of the window's frame and two just before the snapshot of the frame it runs into, so that four ONUs compete for report slots there, and one just after that snapshot. Each wake must be accepted within 4 cycles of its snapshot on the side it was aimed at, its ONU must get a grant in the frame it woke in unless the model refused a report slot of that frame, and its first grant must come at most 2 frames after the frame of its acceptance. Every report slot of the frame that a window runs into must start after the window, which is taken from the design's window grant. A phase and port fails without such a window, without a wake on each aim granted in its frame, without a frame that carries the first grants of two woken ONUs, at N = 1 and in the N = 4 discovery phase without a window into the next cycle, or with the windows of 37,880 words without one that ends inside the calendar region. ``make test`` runs it on the two-port harness.
``spill_wakes_full``            The same with one phase of 12 frames at 2.5G, windows of 19,430 words (two frames less 10 words) at N = 1 and N = 2. Such a window is placed only in a frame without planned report slots, and it leaves 10 words of the next frame, less than the report slot of any of its ONUs. A port fails unless a woken ONU met a refused report slot there. The test is listed in ``TOP_TB_KNOWN_FAIL``, because those wakes miss the wake-to-grant bound (see below). ``make test`` runs it on the two-port harness.
``dr14_commit_window``          A commit that adds a calendar entry, requested while a window runs into the next cycle, is held with reason 3 at that boundary and applied at the next.
``r2_2_window_skip``            Windows of 1.5 frames every frame at N = 4 next to a fixed-interval slot are moved or skipped and counted, never shortened, with interrupt event 7.
``window_rules``                At 2.5G and N = 1, discovery windows of 30,000 words every frame and a ranging window run more than a frame into the next cycle, so each is skipped and counted, and the ranging request stays at the head of its queue. Windows of 2,000 words are then committed with a discovery period of 5 frames, then of 2 frames while the countdown is above 1, and then of 0 with two ranging requests, which both get their windows.
``hint_window``                 Hints for frames that a window runs into are used, and each window moves to the frame whose next frame has no due slot under the window.
``hint_window_edge``            A periodic slot at word 0 due in the second frame of each N = 2 cycle, then a low-latency slot at anchor ``a``, with the anchors worked out from the calendar rules and held to the model. Discovery windows from the end of the calendar region run ``s = a`` words into the next frame, so each moves to the second frame and runs into the first frame of the next cycle up to the low-latency slot, and then ``s = a + 1``, so each is skipped. A hint for that frame with a size of 0, 1, 77 or the largest is sent at every boundary. ``CNT_WIN_OPEN``, ``CNT_WIN_MOVED`` and ``CNT_WIN_SKIP`` must rise by one a boundary as each case gives, and every hinted grant is checked. ``make test`` runs it on the two-port harness.
``ranging_traffic``             Ranging on two ports under traffic, a full ranging queue, a request for a sleeping ONU, results of every kind and ``EQD_FIFO`` read back.
``eqd_overflow``                Fourteen ranging results that no read takes fill ``EQD_FIFO``. The delays still change and the lost posts are counted.
``eqd_back_to_back``            Four ONUs (three in ``make test``) are ranged in turn, and two copies of each result are sent back to back on ``rpt`` once the map with the ranging grant has been taken, so that the second meets the first one's delay write in the next cycle. The first is applied and read back from ``EQD_FIFO``, and the second is dropped and counted in ``CNT_RANGING``. It reaches ``gd_qwin_eqd.c_forward``.
``eqd_saturate``                Four ONUs are ranged six times, with offsets of +524,287 words three times and then -524,288 words three times, so that each delay is held at 1,048,575 once and at 0 twice. Every post is read back from ``EQD_FIFO``.
``port_off_on``                 A port at 10G and N = 2 with discovery windows and ranging is turned off by a commit. While it is off it sends no map and opens no window, and records of valid tags, a ranging result and a wake for it are dropped and counted. A ranging request written while it is off gets its window once a commit turns the port on again at 2.5G and N = 4. ``make test`` runs 4 frames at 2.5G and ``port_off_on`` alone 8.
``reset_window``                Reset in mid-traffic with a window open, a register access in the first cycle after reset, then windows again.
``rate_switch_window``          A switch to 2.5G requested while a window runs into the next cycle is held for one boundary.
``window_kind_field``           ONU 255 and ONU 0, both provisioned, are ranged in turn at N = 2 beside a discovery window in the first frame of every cycle. The framer tells the kinds apart by bit 53, and every result is applied and read back from ``EQD_FIFO``.
``window_grant_words``          ``REPORT`` [7:0] 0 with 9 and then 200 window grant words, discovery windows of 1 and 100 words, ranging, and woken ONUs. No report grant is sent, every window grant has ``Wg`` words, the window length is ``OH0 + wire0(Wg)``, and a ``REPORT`` write with [15:8] 0 is refused and changes nothing.
``ranging_frame_load``          At N = 4 ``FRAME_NUM`` writes are made between the boundary that places a ranging window and its map, and after its map. Each write takes effect at the next boundary, each result is applied and read back from ``EQD_FIFO``, and ``CNT_RANGING`` stays 0.
``ranged_onu_n1``               Calendar ONUs and dynamic ONUs are queued for ranging in turn at N = 1, every other pair put to sleep and woken just before the boundary. A request for a calendar ONU gets SLVERR, ``CNT_RANGE_REFUSED`` and ``STATUS`` [11], and that ONU's calendar grants are checked in the next cycle. A ranged dynamic ONU had dynamic grants or a report grant due in the window's frame. The one-burst check covers the ranging grant.
``ranged_onu_n4``               The same at N = 4, where a woken ranged ONU also gets report grants in the other frames of its cycle.
``ranged_onu_commit_n1``        A ranging request for a dynamic ONU is queued, and a commit gives that ONU a calendar entry before its window is placed. The request is refused at the head of the queue with its count and flag, no ranging grant is sent, and the ONU's calendar grants are delivered. N = 1.
``ranged_onu_commit_n4``        The same at N = 4.
``frame_num_cycle``             At N = 4, with calendar entries of intervals 2, 4 and 8 and windows that run into the next frame, ``FRAME_NUM`` is written after each snapshot of the cycle and in the boundary cycle. No grant falls inside a window, every low-latency grant is delivered and every map matches the model.
``commit_parked_reads``         A commit copy writes a parked entry of a sleeping ONU on port 0 and wakes follow. The table reads per active alloc are counted in every frame and printed, and the parks are checked against the bitmap rules. The three frames after the commit read every parked entry again, as *Active-alloc bitmap* in *Gerygone-DBA allocation and packing* states (1,001 to 1,012 entries for 32 to 40 active allocs, 25.30 to 31.50 per active alloc, against 3.33 over the other frames), so the test fails only on the other frames and on parks that differ from the bitmap rules. The ``park_return`` probe does not count this return.
``range_full_edges``            ``RANGE_CMD`` with 8 requests queued gets SLVERR away from the snapshots, in the boundary cycle and the cycle before it, and in the cycle of a snapshot that is not a boundary and the cycles beside it.
``range_full_after_boundary``   ``RANGE_CMD`` with 8 requests queued, accepted 1 to 1,000 cycles after a boundary without a commit and 30 to 3,000 cycles after one with a commit, while the window placement takes the head off the queue and after it. The test prints where the requests were refused and where taken, fails an aim that no request reached, and compares every map with the model.
``range_cmd_at_boundary``       ``RANGE_CMD`` written with an empty queue at N = 2 and answered in the cycle before a boundary and in the boundary cycle, twice each. The boundary at which the design sends each ranging grant is compared with the model's.
``range_cmd_empty_boundary``    The same aims once each, with the ONU that the model ranges at every boundary printed. A request answered in the cycle before a boundary is ranged at that boundary, and one answered in the boundary cycle at the next, and every map is compared with the model.
``window_spill_bound``          Discovery windows at N = 1 that run exactly as many words into the next frame as the anchor of a calendar slot, and one word more, so that the due-slot check of a spill meets its bound on both sides. ``make test`` runs 8 frames.
``eqd_read_edges``              ``EQD_FIFO`` is read in the cycle of a snapshot and of a boundary, empty and with an entry, and in the cycle after a boundary, each read against the model.
``range_hold_longest``          Every SLA, ONU and calendar entry of port 0 (1,024, 256 and 64 entries) is written again and committed at N = 4 with discovery windows every other frame, and a ``RANGE_CMD`` write for a dynamic ONU is accepted in the cycle after the commit's boundary. The test prints the hold from the boundary to the response in cycles, checks the response and the ONU ranged at the next boundary against the model, and reads the ranging result back from ``EQD_FIFO``.
``frame_num_pending``           At 2.5G and N = 1 with a discovery window of 9,800 words every other frame, which runs into the next cycle, ``FRAME_NUM`` writes are answered 6, 3, 2 and 1 cycles before a boundary, in it and one cycle after it, a second write 2 cycles before one that follows a first write, and 4 and 1 cycles before and in a boundary that the window runs into, and one more on the port with its rate off. ``STATUS`` is read back to back from before each write to after the boundary that takes it, with reads aimed at the first cycle after the response, the boundary cycle and the cycles around both boundaries as far as reads three cycles apart reach them, and every 500 cycles between, and bit 17 of every read must match the model. A write to the unlocked port shows no pending bit, and ``FRAME_NUM`` reads the written number in the frame that takes it. ``make test`` runs it on the two-port harness.
``placement_end_late``          Port 0 at N = 4 with 192 dynamic allocs, the calendar of ``frame_num_cycle``, a commit at every boundary that copies every provisioned SLA, ONU and calendar entry, discovery windows of about a frame every third frame that run into the next frame and the next cycle when the first two calendar slots are not due there, and a full ranging queue, while port 1 with 800 overloaded allocs at N = 1 has its boundaries 600 cycles ahead. The test times the end of every placement of port 0 from ``dyn_ready_o`` of ``gd_qwin`` and fails unless one ends 1,000 cycles or more after its boundary, a window runs into the next cycle and a ranging window is placed. Every map is compared with the model. ``make test`` runs 6 cycles on the two-port harness.
``eqd_read_at_post``            At N = 1 with one ranging window a frame, ``EQD_FIFO`` reads are aimed so that a ranging result is posted one cycle before, in and one cycle after the cycle in which the read is taken, with the FIFO empty, holding one entry and holding 8. The probes of the window unit give the cycles of the post and of the pop. Every read is compared with the model, and a read that finds the FIFO empty where the model gives an entry is followed by a read that must give that entry.
==============================  ==============================================================

The model counts a ranging request refused at the head of the queue in the boundary
cycle, and the design during the window placement after it, so ``ranged_onu_commit_n1``
and ``ranged_onu_commit_n4`` read the counters 10,000 cycles after the boundary. A
``RANGE_CMD`` write answered in the boundary cycle of a commit that gives its ONU calendar
entries is tested in the model's self-test and in ``test-cal-cfg``, not at the top level.
In ``make test`` the hold of ``range_full_after_boundary`` ended 15 cycles after a
boundary without a commit and 989 cycles after one with a commit, and
``range_hold_longest`` printed a hold of 2,273 cycles. That test commits port 0 alone, so
commits of other ports at the same boundary were not tried, and it does not show the
longest hold.

On the two-port harness ``spill_wakes`` passed in 44.3 s (2,011,641 cycles). Its six cases
placed 2 to 6 windows each that ran into the next frame, 26 in all, 11 of them into the
next cycle (one at N = 4) and 4 ending inside the calendar region, and every one of the
130 wakes aimed at them met its aim, was granted in the frame it woke in and was first
granted at most 2 frames after the frame of its acceptance, with no map mismatch. No extra
report slot was refused in those frames, so a refusal for want of fill words was not
reached. ``spill_wakes_full`` ran in 25.2 s (1,015,623 cycles) and fails. Its windows fill
the next frame, the design and the model agree on every map, and both refuse the report
slots of that frame as *Report region* in *Gerygone-DBA interface specification* gives. A
wake accepted just after the snapshot of the window's frame is then first granted 3 frames
after the frame of its acceptance (10 of its 25 wakes), against the bound of 2 frames. The
placement rules of *Quiet windows* allow such a window at 2.5G, where ``DISCOVERY``
[31:16] can be longer than two frames, so a window that leaves the next frame no room for
its report slots breaks the bound.

On port 0 of ``uc5_windows`` (a discovery window in every frame, N = 1) every ranging
request is skipped, so that test ranges ONUs on the other ports only. The reads of
``eqd_read_at_post`` have ``rready`` high, and no test holds a read at ``rready`` low
across a post.

Table access tests
~~~~~~~~~~~~~~~~~~

These tests count the est table reads and writes of port 0 in every frame from the
probes, divide them by the active allocs (32 of 1,024 at N = 1, each with fixed words and
traffic, as in ``activity``), print the figures frame by frame and hold each frame to the
target of at most 4 reads per active alloc. The probes count the read enable, the
request and the write select in the cycles of its request of each est RAM half, and every
frame must have as many reads and writes as requests. The gather of the first boundary at
or after a snapshot whose map frame does not follow on is the one exception, and the
tests print its figure apart. The commit copy of that boundary sets every active bit, as
*Active-alloc bitmap* in *Gerygone-DBA allocation and packing* states, and the design
does so at that boundary whether a commit applies there or not. Each test fails when its
case is not reached.

==============================  ==============================================================
Test                            What it covers
==============================  ==============================================================
``renumber_reads``              ``FRAME_NUM`` renumbers the locked port 40 frames up and then 40 frames down, each followed by a commit, after a commit without a renumbering. No idle alloc holds a report. The gather of each boundary that takes a write reads every entry (1,096 and 1,097 reads, 34.25 and 34.28 per active alloc), and the commit copies after it do not. The other frames read 3.26 per active alloc on average and 3.31 at worst. The test fails unless it sees both renumberings and both gathers after them.
``reset_frame_reads``           Two resets of the port with 32 valid allocs, all active, one with the first map frame 1 and one with ``FRAME_NUM`` loaded to 100 before lock, each with a commit after lock. The first snapshot after reset has none before it, and the first commit copy sets the active bits of the 32 valid entries, so every frame is held to the target. The first gather after each reset reads 1,096 entries (34.25 per active alloc), and the test fails on it. It fails as well when the loaded first map frame is 1.
``report_ahead_reads``          The 992 idle allocs get an empty-queue report, and the port is then renumbered 24 frames down, so that their reports are ahead of the map frame. The gather of that boundary reads every entry (34.22 per active alloc), and the entries with a report ahead stay active until the reports count again or the sweep clears them. The test prints the entries ahead in each frame from the model and fails unless some were ahead. 1,008 to 864 entries were ahead over 19 frames, read at 34.06 to 29.62 per active alloc, and the frame in which the reports counted again read 29.41 before the reads fell to 3.25, so the test fails on 20 frames.
``sweep_writes``                The poll sweep at the reset poll interval of 128 frames, which visits 8 entries at every snapshot. A sweep's reads are counted from the snapshot to the gather ready of ``gd_est`` and its writes up to the first read of the gather, because its last 4 writes land after the ready and the write-backs of the job come after its packing. A sweep beside a record is not counted, as records accepted after the snapshot wait for it. Each counted sweep must read its 8 entries and write at most 8. All 12 read and wrote 8, 0.25 writes per active alloc per frame, and the frames read 3.25 per active alloc on average and 3.31 at worst. The test fails unless half the sweeps were counted and one wrote an entry.
``sweep_writes_poll8``          The same at the shortest poll interval of 8 frames, where the sweep visits 128 entries at every snapshot. Each of the 10 counted sweeps read and wrote 128 entries, 4.00 per active alloc per frame. The frames read 6.97 to 7.03 per active alloc before the first polls and 14.72 to 26.72 once the idle allocs are polled, so the test fails on every frame.
==============================  ==============================================================

``make test`` runs the five tests on the two-port harness, and ``reset_frame_reads``,
``report_ahead_reads`` and ``sweep_writes_poll8`` are known failures. The idle allocs of
``report_ahead_reads`` report once through records that the test sends, since in a short
run the sweep polls none of them. No test renumbers the port by more than 40 frames, so
the longest stay of a report ahead, 128 frames, is not measured.

Reprovisioning tests
~~~~~~~~~~~~~~~~~~~~

These tests change the tables and port settings while traffic runs, and each commit is
applied at its port's next cycle boundary.

==================================  ==============================================================
Test                                What it covers
==================================  ==============================================================
``uc6_reprovision``                 All four ports overloaded, with random SLA changes, alloc additions and deletions, ONU profile changes, ONU additions and deletions, rate switches between 2.5G and 10G, N changes, profile changes and calendar changes, each followed by a commit request three times in four. ``make accept`` runs 40 frames as ``accept-ci-uc6_reprovision`` and 500 as ``accept-top-uc6_reprovision``, and ``make test`` does not run it.
``rate_switch_mid_cycle``           A switch to 2.5G and back to 10G, each written in the second frame of an N = 4 cycle. The maps closed after the write keep the old rate, and the next boundary applies the new one.
``deleted_alloc_record``            Records of a deleted alloc, offered in every cycle from S-4 to S+4 of the boundary that applies the deletion. ``CNT_BAD_TAG`` rises by the records accepted from S on.
``table_write_held``                A table command of port 0 posted in the boundary cycle of a port 0 commit is answered only after the copy of the marked and calendar entries, and its entry waits for the next commit. A command of port 1 during the same copy takes as long as one outside a copy.
``sla_write_held``                  An SLA write of port 0 posted in the boundary cycle of a port 0 commit, to the last of the 16 allocs that the copy takes, which raises the alloc's fixed words by 500. It is answered only after the copy, and every map matches the model, which puts the new entry in use at the next commit.
``commit_during_table_command``     A commit requested before a table command of the same port, whose command is taken 400 and then 30 cycles before the boundary. The boundary applies the commit in both cases.
``commit_boundary_writes``          At N = 1 with a commit requested early in every frame, one write a frame changes an SLA entry's fixed words, an ONU entry's profile, the size of an every-frame calendar entry, the guard words of ``PROFILE0`` or the rate in ``PORT_CTRL``. Its response is aimed at the boundary cycle S for each kind, then at S-1 or S+1 for the SLA, ONU and calendar entries, from the write latency measured away from the snapshot. The model puts a write answered before S in that commit and a later one in the next, and every map is compared with it. The test prints the response cycles of each kind and fails a kind that never answered in S.
``boundary_profile_ctrl``           At N = 1 with a commit requested early in every frame, a ``PROFILE0`` write of the guard words and a ``PORT_CTRL`` write of the rate are each aimed at S-1, S and S+1 of the boundary, from the write latency measured away from the snapshot, with up to three attempts an aim. The model puts a write answered before S in that commit and a later one in the next, and every map is compared with it. The test prints the response cycles and fails an aim that no response reached.
``calendar_store_profile``          A calendar write that gives port 0 its first valid entry is answered in the boundary cycle of a commit, so that the entry is stored after the copies, and a ``PROFILE0`` write follows while the copies run. The next commit is judged with the new profile, 12 words of overhead and 9,300 payload words against the 9,720 words of a 2.5G frame, so it applies where the old profile, with 510 words of overhead, would not. ``COMMIT``, the counters and every map are compared with the model.
==================================  ==============================================================

The model counts ``CNT_OVERCOMMIT`` and ``CNT_SHORTENED`` of a cycle at its boundary, and
the design once the cycle's job has run, so ``calendar_store_profile`` reads the counters
half a frame after its last boundary. ``table_write_held`` can only check that a held
table command is answered after the earliest cycle in which the copy could end (one beat
per marked entry and 64 calendar beats after the boundary), because the end of the copy
is not visible at the top. A table command outside any copy took 142 cycles in that test.
``uc6_reprovision`` provisions 24 ONUs with 3 allocs each and one calendar ONU per port,
not full tables, so that 500 frames run in about an hour. It changes no snapshot offset,
poll, stale or discovery register and sends no hints, so low-latency entries get their
default size. Its demand builds up over the first frames through poll grants, and in a
20-frame run 4 to 17 of the 26 maps of each port reached to within 1% of the frame end.

The tests above run in ``make test``, except ``power_states``, ``uc4_fronthaul_short``,
``record_history_window`` and ``uc6_reprovision``, which run only in ``make accept``.
``make test`` runs the 128 top-level tests of ``TOP_TB_CI`` in ``dv/top/test.mk``, each
in a process of its own and side by side, one per core. The 18 of ``TOP_TB_COV`` run on
the four-port harness with coverage, the 95 of ``TOP_TB_TWO`` on the two-port harness,
and the other 15 on the four-port harness with the macro models. ``dr4_wake_all`` and
``uc5_windows`` run again on the harness with the macro models, and ``main_full``,
``main_small`` and ``axil_edges`` on the harness of the layout build, so
``make test-top`` counts 133 runs.
Each run writes its log to ``build/top-tb/tests``, a failed run prints the end of its log,
and ``make test-top`` closes with the count of runs passed and failed.
``uc4_fronthaul`` (200 frames, ``make accept``) runs the
fronthaul case at full length, and ``epoch_wrap`` (``make accept``) runs the wrap test of
the poll sweep for 600 frames on a second harness build with ``EPOCH_BITS = 9``. The
option ``--model-loopback`` checks the harness against the model alone. In that mode the
harness takes hints itself and holds ``tready`` low for a stand-in copy time after each
applied commit, and the calendar checkers see the model's maps and counters.

``make accept`` runs 20 acceptance runs, which CI does not run. The 14 of
``TOP_TB_ACCEPT`` run on a four-port harness without coverage (``build/top-tb-plain``),
each as ``accept-top-NAME``: ``overload_long`` (all four ports at 10G with full tables,
overloaded for 200 frames), ``fairness_a`` and ``fairness_b`` (non-assured and
best-effort shares over 64 DBA cycles at N = 1, 2 and 4, each alloc's and each class's
fill words within 2% of double-precision water-filling or one word, whichever is larger,
with allocs of 1 to 4 words a cycle and best-effort fills left 2 and 13 words, and for
the three worst allocs of each fill the credit before the first checked job and after the
last, which tells the words still owed apart from shares counted short, with every alloc
status-reported, the stale limit of *Report age* in *Gerygone-DBA allocation and packing*
and the demand checker on every port), ``dr12_fec_packed_long``, ``dr3_idle_poll`` at
full length, ``main_full_long``, ``activity`` (32 of 1,024 allocs active per port, enable
activity and table reads per active alloc per frame), ``activity_asleep`` (the same with
the 224 ONUs that carry no active alloc in cyclic sleep), ``activity_wakes`` (the same
with every alloc of the 224 sleeping ONUs holding fixed words, so that the gather parks
them, one wake a frame on every port and each woken ONU sent back to sleep after 3
frames, with the allocs of a woken ONU counted as active while it is awake, and the
parked and returned entries and list reads printed), ``activity_calendar`` (the same with
16 calendar ONUs of 4 entries each on every port and about 30 active dynamic allocs a
port), ``uc4_fronthaul``, ``wake_latency_long`` (``wake_latency`` for 200 frames with 256
ONUs a port), ``uc6_reprovision`` (500 frames) and ``uc5_windows_long``. ``epoch_wrap``
and the wrap round of ``hint_rate_off_store`` run on the ``EPOCH_BITS = 9`` build as
``accept-top-epoch_wrap`` and ``accept-top-hint_rate_off_store``. ``fairness_b`` fails on
this release, which *Known issues* in the README lists. In its 13-word best-effort residue
at N = 4, one of the 240 best-effort allocs got 3 words over 64 cycles against a
water-filling share of 4.00, 1.00 words short, which is about 0.0001 words more than the
one-word allowance, while the class total is exact. Over 64 cycles a member's grants can
stray from its share by its credit range of about a word plus what it was owed before.
``make accept`` also runs the four tests of ``TOP_TB_ACCEPT_CI``, which ``make test`` ran
until their run time of more than about three minutes moved them, each at the scale and on the harness that
``make test`` gave it, as ``accept-ci-NAME``. ``uc6_reprovision`` runs its 40 frames on
the four-port harness with the macro models, beside its 500-frame run, and ``make test``
exercises commits applied at boundaries under traffic with ``commit_boundary_writes``.
``power_states`` runs on the four-port harness with the macro models, and ``make test``
exercises the same rules with ``pwr_state_walk`` at the top level and with ``test-pwr``,
which fails unless it has seen every command in every state. ``uc4_fronthaul_short`` runs
on the same harness, and ``make test`` exercises overloaded ports with calendar ONUs of
fixed-interval and low-latency allocs and their hints with ``uc5_windows``.
``record_history_window`` runs at half scale on the two-port harness, and ``make test``
exercises records for the frames of the history window with ``frame_num_history``.

The 16 runs of ``make accept`` other than the ``accept-ci`` runs gave the figures below
on the RTL of the fourth review of the RTL, before the address alignment fix of
``gd_cfg`` (see *Design review*), and were not run again on the final RTL. *What was run
on release 1.0* in the README says why they stand for it. *Measured results* in the
README gives the figures held to targets.

==================================  ==============================================================
Run                                 Result
==================================  ==============================================================
``overload_long``                   0 mismatches in 800 maps, smallest release margin 24,059 cycles.
``activity_asleep``                 Allocator enable 1.02% and burst builder enable 0.34% to 0.35% of cycles, 0 mismatches.
``activity_wakes``                  308 entries were parked and 360 returned by wakes while measuring, and the parked lists were read 0.09 times per active alloc per frame besides. Allocator enable 1.17% and burst builder enable 0.42% to 0.43% of cycles, wake-to-grant distance at most 2 frames over 96 wakes, 0 mismatches.
``activity_calendar``               16 calendar ONUs of 4 entries on every port, with 16 low-latency entries, and 120 active dynamic allocs over the 4 ports. The active allocs sent fewer records than in ``activity``, 96 to 240 a port over 25 maps. 0 mismatches.
``fairness_a`` and ``fairness_b``   Class totals exact. In the 2-word best-effort residue the worst alloc got 1 word against a share of 0.00. In the 13-word residue at N = 4, 1 of the 240 status-reported best-effort allocs got 3 words against 4.00, 1.00 words short, and ``fairness_b`` fails on it.
``uc4_fronthaul``                   0 mismatches in 815 maps, smallest release margin 17,968 cycles. 10,062 of 10,062 hints sent 2 or more frames ahead appeared in their frame, and 12,424 more were replaced by a later hint for the same frame.
``uc6_reprovision``                 500 frames. 509 maps on each port, 0 mismatches, 1,478 commit requests and 865 versions applied.
``wake_latency_long``               Wakes also in the last cycle before a snapshot and in the snapshot cycle. Of 2,385 wakes, 825 were granted in the frame they named and 1,560 one frame later. 0 mismatches in 836 maps.
``uc5_windows_long``                Windows every 1, 2, 3 and 5 frames of 3,000 to 58,000 words, with ranging requests and hints. 0 mismatches in 816 maps. Windows opened, moved and skipped: 205, 0 and 201 on port 0, 152, 50 and 0 on port 1, 118, 0 and 17 on port 2, and 51, 41 and 40 on port 3, 50 of them running into the next frame.
==================================  ==============================================================

Unit testbenches
----------------

``test-alloc`` drives ``gd_alloc`` as three builds (four ports at full size, one port with
64 ONUs and 256 allocs, and two ports with 16 ONUs and 64 allocs). It plays the
estimation unit and the burst builder, with random gaps and backpressure, and compares
every grant record and job summary with the model's allocation job. Its tests cover
all-fit and overcommitted fills, uneven lanes, the design-review cases DR-9 and DR-10,
shares of 1 to 4 words per job, best-effort fills left 2 to 13 words by non-assured
fills that fit, both fills level-searched over every entry, low capacities that reach
every branch of the level search, random weights, caps and demands with and without
FEC, a queue of jobs from all ports, and stalls. The ``late-job`` tests hold a job past
its port's next boundary, waiting for its own port or in the queue behind a job of
another port (the second only on the builds with two or more ports), with and without a
commit that changes the cycle length, profiles and regions at that boundary. The bench
follows every posted job and expects ``job_late_o`` exactly at a boundary that finds its
port's job waiting, in every test, and the job of that boundary must match the model
with its own settings. The ``late-deadline`` tests hold a job and judge it at a deadline
1, 2 or 3 cycles after its boundary, where its gather cannot have started, and expect
``job_late_o`` there. One cycle after the boundary is the cycle of the post, which a
``SNAPSHOT`` offset at or above the deadline count gives. ``late-deadline-two`` (four-port build) queues jobs of ports 1, 0
and 3 behind a held job of port 2, judges ports 0 and 1 late in one cycle and posts them
again together, and the bench holds every gather start to the order of the posts.

The fairness tests run 64 jobs and compare the grants with double-precision weighted
max-min water-filling of the same capacity and wants. In the DR-9, DR-10, small-share
and residue cases every fill member's total, and each fill class's total, must lie
within 2% of its water-filling total, or within one word when that is more. In
``make test`` runs on RTL before the final RTL, the worst member over 64 jobs was 2.46%
(0.96 words) off at 0.61 words a job in DR-10, at most 0.95% and 0.72 words off at 1 to
4 words a job, 0.37% (2.61 words) off at 11 words a job in DR-10 and 0.11% in DR-9, and
0.99 words off in the 2-to-13-word residues. The class totals were exact. The random
fairness cases start from random credits, so they hold every alloc whose fair share is
at least 4 words per job within 2% and only report the totals. In ``random-15`` of the
one-port build, one word a job went to 18 best-effort allocs whose water-filling share
is 0, up to 7 words over 64 jobs for one of them, as *Grant* in *Gerygone-DBA
allocation and packing* allows. The unit benches are built without ``GD_ASAP7_MACROS``,
and the allocator benches have no option for it.

``test-burst`` drives ``gd_burst`` with grant records from the model's allocation job or
directed ones, and compares every map beat and write-back with the model's packing
function. It also checks overlap, frame ends, contiguity and shortening on its own.
Its power tests give each frame due calendar grants, sleeping ONUs and a report list,
and answer every burst set of the unit with that list. The bench's own reference of
the report region gives the expected calendar mask, report slots, trims, shifts and
history trims. They cover planned and extra slots, best-effort and non-assured trims
with and without FEC, a partial trim, a trim of every fill word, extra slots that do not
fit, and sleeping calendar ONUs. Each power test fails when one of the cases it names is
not reached.

Its window tests add a window grant to some frames of a cycle and set the regions as
*Quiet windows* in *Gerygone-DBA interface specification* states, from the bench's own
layout of calendar slots, planned slots and windows. They cover windows that end inside
their frame, windows that fill a frame to its end (``ds(k) = FL``), windows that run into
the next frame and into the first frame of the next cycle, extra report slots behind a
window, and full frames whose extra slots are all dropped, next to frames with a small
``ds(k)``. The bench checks each window grant's fields and place in the map, ascending
``start`` order, and that no other burst has a word in a window. The window grants of
frames past the cycle's length carry junk, which the unit must not read. ``windows_held``
holds the map stream for 14 frames and offers no grant record meanwhile, so that the
records of a job arrive after the next boundary, when the region inputs already carry the
next cycle's regions. Every other test pulses ``place_done_i`` with the regions in the
cycle after the boundary. ``windows_place_late`` pulses it 3,000 cycles after the
boundary, drives junk regions and window grants before the pulse and from the cycle after
it, and offers the records of each job from 2 to 1,501 cycles after the boundary. It
fails when a record is taken in or before the pulse cycle of its job, or when no record
waited for one, and every map must still equal the model.

Every calendar list and awake bit set of the bench carries the frame tag of its snapshot.
The bench judges each list when the unit takes its first beat, and each map whose list
is gone when a later list is on offer, by the rules of *Frame tags* in *Gerygone-DBA
units*. A map that it judges dropped must come as one truncation marker with its frame,
``grants_sent = 0`` and ``maps_missed = 1``, and its grants are counted as granted in
the job's own checks. ``frame_tags`` tags the awake bits of two maps with the next frame,
puts a list of an earlier frame ahead of one map's own and loses the list of another.
It expects three maps dropped, one list dropped and every other map equal to the model.
The held tests (``held_output`` holds the map stream for 7 frames and ``windows_held`` for
14) take lists and awake bits after later snapshots, so their late maps are dropped in the
same way, 3 and 5 maps on the small build and 3 and 9 on the full build. ``held_output``
also fills all four cycle contexts, so that a boundary skips its cycle. The reference
model does not follow a skipped cycle, so no top-level test skips one. ``late_jobs``
holds back the records of four jobs (of 1, 2 and 4 frames) past the next boundary and
pulses ``job_late_i`` there, as the allocator does for a late job. It expects every map
of those jobs as the marker of a dropped map, with no write-back, and every other map
equal to the model. The bench moves
``onu_awake_tag_i`` when ``pwr_frame_ready_i`` rises, where ``gd_pwr`` moves it when
ready falls, so a map that took its own list across the next snapshot would fail
``a_late_list`` in the bench. No test of ``make test-burst`` reaches this. The bench
leaves window grants out of its one-burst-per-ONU check, which the top-level framer makes
with window grants in every test. Every assertion of the unit is checked through the whole of
every test. The tag checks of ``gd_burst_tag`` hold on a dropped map and fail only on a
map that is sent with a list or awake bits of another frame, or with a list taken after
the next snapshot.

``test-out`` drives ``gd_out_emit`` alone with directed frame events and map beats. A map
dropped before its deadline must give nothing until the deadline and then one marker with
``grants_sent = 0`` and ``maps_missed = 1``, and the next map must be sent whole. A map
dropped after its deadline must give its marker at the deadline, and its late marker from
the burst builder must be taken and dropped. Seven more maps are missed alone at
deadlines 1, 2, 3 and 40 cycles after a boundary snapshot, 1 cycle after a snapshot that
is no boundary, and 40 cycles after a boundary with ``job_wait_i`` or ``cycle_skipped_i``
high. The bench sets ``no_job`` of each marker when the job of the cycle has not started
its gather at the deadline, as *Cycle without a job* states. The allocator posts the job
in the cycle after the boundary and raises ``job_wait_i`` only from the next cycle, so
the bench expects ``no_job = 1`` for the deadline 1 cycle after the boundary although
``job_wait_i`` is low, and ``no_job = 0`` for the later deadlines with both inputs low.
The expected beats come from *Map emission and deadline* and *Cycle without a job* in
*Gerygone-DBA interface specification*. The bench counts no coverage.

A second bench of ``test-out`` drives the whole of ``gd_out`` with a ``frame_sync_i``
toggle pattern for each case and a burst builder that offers one map per snapshot. A
reference frame timer in the bench, written from the edge and event tables of *Frame
timing*, gives the cycle of every frame start, snapshot, boundary, deadline, re-lock pulse
and missing-edge pulse, and the bench compares them in every cycle. In every case it also
checks that snapshots are at least 4,096 cycles apart and that each frame has exactly one
snapshot and then one deadline before the next start. Where *Frame timing* leaves a case
open, the reference takes an edge in the cycle of a held start by the restarted count,
with the held start still firing in that cycle, and the count reaching ``P`` while a start
waits restarts the count and the wait for an edge without starting a frame. The bench
keeps ``job_wait_i`` and ``cycle_skipped_i`` low, as for a job that starts its gather as
soon as it can. Every map that a case expects missed must then have a marker with
``no_job = 1`` exactly when its deadline comes in the cycle after a boundary snapshot.

The 38 cases are these.

* Late edges ``T + 2`` to ``T + 5`` after an own-timed start, with the next snapshot held
  by the spacing, and edges exactly ``T + 1`` after an own-timed start at ``T = 2`` and
  ``T = 5``, which must give both pulses in the cycle of the edge.
* Single early edges at counts from 3 to 15,000, three edges in one frame, a jump of
  43,606 cycles at the nominal period, and early edges 7,448 and 10,500 cycles after an
  on-time edge at ``P = 20,000`` and ``SNAPSHOT`` 9,980, before and after the snapshot.
  The frame must start at each edge, or one cycle after the snapshot that the edge forces,
  and the later deadlines must come at least 8,520 cycles before their edges.
* Two bursts of ten re-lock edges 1 to 50 cycles apart, nominal periods of 200 and 2,000
  for 30 frames, and edges in the cycle of a held start that realign or re-lock again.
* Snapshot offsets of 20,000 and 40,000 at ``P = 20,000``, with and without edges, where
  the snapshot must fire at the frame end and the start one cycle later.
* An early edge at count 10 of frame 2 and of frame 3 of a lock at N = 2, and of frames 4
  and 5 at N = 4, before ``SNAPSHOT`` 1,000. The held start must fire the deadline of the
  forced snapshot one cycle later, and the missed map must have ``no_job = 1`` where that
  snapshot is a boundary (frames 2 and 4) and ``no_job = 0`` where it is not.
* At T = 15 with every edge 15 cycles early, the last beat of each map is offered from 6
  cycles before to 5 cycles after its deadline. A map must be missed exactly when its last
  beat comes in the deadline cycle or later, and every map sent whole must have its last
  beat taken at least 8,500 cycles before the toggle that starts its frame, both with a
  framer that is always ready and with one that takes beats from the deadline on.
* A ``SYNC`` write below the count must fire the open deadline with the next frame start,
  with the map sent whole when its last beat had entered and missed when it had not. A
  write that raises the period from 20,000 to 30,000 after an early edge, and an early
  edge at a period of 8,000, must start their frames at the edges.
* A nominal period of 131,071 with edges one cycle slower must start every frame on the
  port's own timing, one cycle before its edge, which realigns it, while ``P`` stays at
  131,071.

``test-hint`` drives ``gd_hint`` as two builds (four ports and two ports). It plays the
frame timing, the calendar view of every port and the calendar copy, and judges every
accepted hint on its own from the specification's order of reasons, with the state of
its acceptance cycle. It expects the store write or the drop pulse exactly two cycles
later. Its tests cover every drop reason at its bounds and against each later reason,
the lowest of several matching entries, one hint per cycle without gaps, ready during
calendar copies, reset in the middle of a stream, hints at S-1, S and S+1 of a snapshot,
a hint in the boundary cycle against a copy that changes the view and the rate in the
next cycle, two hints that name one frame by its number before and after a renumbering,
and 20,000 random hints against views that change every cycle, with the frames
renumbered at every 64th snapshot. The epoch of each port starts away from its frame
number, so a store write that carries the frame number in place of the epoch fails.

``test-cal-cal`` drives ``gd_cal`` with six random calendars of 20 frames each, random
hints and renumbered frames, and compares every calendar list and stale pulse with the
bench's own slot placement and hint store. It then stores a hint for each of 16
low-latency entries in each of the next 15 frames, twice. The first time every hint is
used in its frame, and the second time the rate goes off after the first of those
frames and on again three frames later. Each time the bench walks on for 65,552 frames,
past the epoch wrap of every stored frame, and fails when a hint is used or counted
again. The bench runs for about 35 s.

``test-cal-cfg`` drives ``gd_cfg`` of one port with 16 ONUs and 64 allocs through its
register port. In each of 30 rounds it writes random profiles, ONU, SLA and calendar
entries sized so that a commit mostly applies, moves a start too far or overflows the
frame, requests a commit, and checks the refusal reason against its own commit check and
the 64 calendar copy beats of an applied commit. Each round then writes ``RANGE_CMD`` for
every ONU and one out of range, some with a full queue, and checks the responses,
``CNT_RANGE_REFUSED``, ``STATUS`` [11] and port event 7. Every third round writes
``RANGE_CMD`` from the boundary cycle on, for an ONU that the commit moves into or out of
the calendar, and the bench fails unless one such write met a moved ONU. After the last
round every table entry is read back. Three cases then run, each in a process of its own
that counts no coverage. ``owed_done`` holds the SLA copy across a second boundary and
expects one ``copy_done_o`` pulse per boundary. ``profile_behind_store`` writes a profile
while a calendar write answered at a boundary waits for its store, and expects the next
commit to be refused for reason 1 with the new profile. ``frame_pending`` makes
``FRAME_NUM`` writes, boundaries and ``STATUS`` reads at random cycles and checks the
load pulse and bit 17 of every read.

``test-cal-top`` builds a one-port ``gd_top`` with 16 ONUs and 64 allocs, commits four
calendar entries (every frame, every second frame, every fourth frame and low-latency) on
three calendar ONUs beside one dynamic ONU, and compares the calendar grants of 20 maps
with grants worked out by hand. It fails unless poll grants of the dynamic ONU follow the
calendar region.

``test-pwr`` drives ``gd_pwr`` with 64 ONUs behind the wake intake of a two-port block,
through a small wrapper that flattens the package types. It plays the frame timing with
short frames of 700 cycles, the commit copies with new port settings and ONU entries,
the calendar region, the register writes, the generation reads and the burst builder's
side of the report list, with random backpressure. A reference model in the bench
settles every frame from the rules of *Power states* in *Gerygone-DBA interface
specification* and plans the report regions by
stepping each timer forward frame by frame. After each settled frame the bench compares
the awake and gather bits, the region starts of a boundary, ``PWR_STATE`` of twelve
random ONUs and the whole report list, and at the end the wake drop, type and routing
counts. It runs 1,200 frames and fails unless it has seen every command in every state,
both phase changes and a wake out of each sleep state, wakes at S-1, S and S+1,
commands at S-2, S-1 and S, commands during a commit copy, a wake and a sleep command
at one boundary, every drop reason, planned slots in each frame of a cycle, one that
does not fit and a later one planned after it, and both planned and extra report grants.

``test-qwin`` drives ``gd_qwin`` alone with 64 ONUs, the ONU count of the layout build.
It plays the frame timing with frames of 320 cycles, the port settings, commit requests
and ``FRAME_NUM`` writes of ``gd_cfg``, the calendar region, due slots and calendar ONUs
of ``gd_cal``, the report plan and awake bits of ``gd_pwr``, the ranging requests, the
ranging marks of ``gd_burst``, the ranging results and the reads of ``EQD_FIFO``. Inputs
that another unit is rebuilding carry junk until their valid signal rises. When
``rep_ready_i`` rises, the bench gives the same inputs to the model's discovery
countdown, ranging head check and window placement (``windows_due`` and
``place_windows``). From ``place_done_o`` to the next boundary it compares the regions,
the window plan, ``win_spill_o``, ``ranged_o`` and ``ranged_onu_o`` with the model, and at
the next boundary the window events of the cycle with the model's counts. It checks that
``place_done_o`` comes in the first cycle of ``dyn_ready_o`` and at most
``N (N + 1) / 2 + 2N + 5`` cycles after ``rep_ready_i``, that ``dyn_ready_o`` is low from
the cycle after a boundary until then, that a placement which has not started by the next
boundary gives no pulse, that ``win_spill_o`` keeps its value through the boundary cycle,
and that ``plan_start_o`` raises frame 0 to a window carried from the last cycle. Each
accepted ranging result goes through the model's delay update (``apply_ranging_result``),
and the bench expects its event one cycle later and the ``EQD_FIFO`` head that *Ranging
results* in *Gerygone-DBA interface specification* gives, with a post lost when 8 entries
were held at the start of its cycle. ``range_full_o``, ``rng_ready_o`` in the cycle of a
mark and ``init_done_o`` after each reset are checked too.

==================  ==================================================================
Test                What it covers
==================  ==================================================================
``n1``              300 boundaries at N = 1, with FEC on and off, discovery windows of every length, ranging and commits that change the settings and the calendar.
``n2``              250 boundaries at N = 2.
``n4``              200 boundaries at N = 4.
``mixed``           300 boundaries whose commits change N and the rate, turn the port off and set discovery periods of up to 9 frames.
``edges``           500 boundaries whose report plans are aimed at both sides of each placement rule: a window that ends at the frame end or one word past it, a window grant that does, a due slot that starts where the spill ends or one word before, a next frame whose report region then ends at the frame end or one word past it, and a spill into the next cycle of a whole frame or one word more.
``commit_sample``   200 boundaries with commit requests and ``FRAME_NUM`` writes answered from two cycles before to two cycles after a boundary, and windows aimed into the next cycle.
``timing``          160 boundaries with frames of 1,200 cycles, calendar copies of up to 700 cycles, and report plans at the earliest cycle or just in time for the placement to end before the next snapshot.
``no_start``        A boundary whose report plan never comes, once with windows off and once with windows on and requests queued, followed by a reset.
``range_queue``     300 boundaries with a ranging queue that is often full, heads refused for a calendar entry or asleep, skipped ranging windows, and requests that wait while no window can open.
``ranging``         Directed marks and results, delays that saturate at either end, results for another frame, for an ONU at or above ``NUM_ONUS``, twice for one grant and while the port is off, a full ``EQD_FIFO`` read in the cycle of a post, then 600 random marks and results on six ONUs.
``reset_sweep``     A reset during a placement with ranging flags and delays set, which the sweep must clear.
==================  ==================================================================

Each test has its own fixed seed, and a random test fails when a case that it aims at was
not reached. You can run one test with ``+test=NAME`` and other seeds with ``+seed=N``.
``make test-qwin`` took 39 s of CPU time on the build machine, 3 s of it for the run and
the rest for the build without a compiler cache. The bench counts no coverage, so
``gd_qwin`` is still counted only in the top-level harness. Frames past the cycle's length
get a report plan inside the frame, because the unit's region assertions check all four
frames. ``range_busy_o`` is not checked.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` side by side, as many at a
time as ``nproc`` gives, and prints each proof's result and wall time. A proof that
fails, stops with an error or ends undecided fails the target. Yosys reads the RTL with
``read_slang`` and ``SYNTHESIS`` defined, which leaves out the RTL's own assertion
macros, because ``read_slang`` takes no implication or sequence operators. Every
property of the proofs is therefore one expression in a checker module of
``dv/formal``, and the macro ``GD_FV_ASSERT`` writes it as ``a |-> b`` for Verilator and
as ``!a || b`` for the formal build. The checkers are bound into the RTL units, so the
proofs and the simulations check the same properties.

Each harness starts in reset and leaves the reset input free after the first cycle,
so every proof also covers a reset at any cycle, with the checker's own state reset
with the unit. The order checks follow one tracked word, request or item with a count
of the items ahead of it. In the formal build the choice of the tracked item is a free
input, so the proof covers every item, and in simulation the checker tracks the next
item whenever it holds none.

Proofs
~~~~~~

==========  ==========================  ==========================================================  ==
Proof       Unit and size               What it proves                                              Engine and depth
==========  ==========================  ==========================================================  ==
fifo-flops  ``gd_fifo``, 4 entries of   Every word leaves in push order with its data, once. The    ABC PDR,
            8 bits                      count, ``in_ready_o`` and ``out_valid_o`` follow the words  unbounded
                                        held.
fifo-ram    ``gd_fifo``, 4 entries of   The same for the form with a RAM and a two-entry output     ABC PDR,
            129 bits, the RAM form      buffer, as simulation builds it.                            unbounded
rpt         ``gd_rpt``, its 64-entry    Every record and ranging result that is kept leaves once,   BMC with ABC, 10
            ingest queue                in order, with its fields, and the marker of every          cycles
                                        snapshot leaves once, behind every beat accepted before
                                        the snapshot cycle and ahead of every later one. No item
                                        leaves that was not owed, and the pending marker count
                                        never overflows.
hint        ``gd_hint``, 2 ports        Every accepted hint has exactly one outcome two cycles      ABC PDR,
                                        later, in order: a store write on its own port with its     unbounded
                                        alloc-ID, target epoch and size, or one drop event.
wake        wake intake                 Every accepted wake request has exactly one outcome in the  ABC PDR,
            ``gd_pwr_wake``, 2 ports    next cycle: a request to its own port with its ONU and the  unbounded
            and 4 ONUs                  port's epoch at acceptance, a drop or a type event, as the
                                        port, the port's rate and the ONU index give.
pwr         ``gd_pwr``, 4 ONUs and 8    Only the transitions of *Power states*: awake to a sleep    BMC with ABC, 24
            allocs                      state only by a command at a boundary for a provisioned     cycles
                                        ONU, into its sleep phase with the length of its entry,
                                        back to awake only by a wake request or an awake command
                                        (or a commit that removes the ONU), a sleep state kept
                                        until a command, and a phase change exactly when the phase
                                        has run its length. The state changes only in a settle
                                        step and is written as settled. The report list of a map
                                        names no ONU that is sleeping outside its aware phase in
                                        the map's frame, the awake bits are the inverse of the
                                        sleeping bits, and the gather bits of a cycle name no
                                        sleeping ONU. A walk starts three cycles after a snapshot
                                        that is not a boundary, and the frame is settled at most
                                        ``NUM_ONUS + 4`` cycles after the walk starts.
burst       burst assembly              No two bursts of a map overlap, the guard, preamble and     BMC with ABC, 34
            ``gd_burst_asm`` with the   delimiter included. Each burst starts at or after word 0,   cycles
            map RAM, 4 ONUs and 8       the grants of one burst are contiguous and of one ONU, no
            allocs, one frame per       grant ends past the frame, every burst behind a window
            cycle, frames of at most    grant starts at or after ``ds(k)``, and every map is a
            63 words, dynamic grants    header with exactly ``grant_count`` grants and the last
            only, with and without FEC  beat on the last.
burst-lead  The same with calendar and  The same properties for the calendar grants, the planned    BMC with
            report lists, windows, FEC  and extra report grants and the window grant of the first   Bitwuzla, 22
            and cycles of 1, 2 and 4    map of a cycle, with and without FEC.                       cycles
            frames, without dynamic
            grants
ctx         ``gd_burst``, 4 ONUs and 8  A cycle context takes the port settings of the cycle after  k-induction of
            allocs                      its boundary, in which the boundary's commit is in use,     depth 5 with
                                        and keeps them unchanged until it is opened again, so that  Yices, unbounded
                                        the packer and the assembly of a cycle read one version.
                                        It takes the region starts and the window plan on the
                                        inputs only in the cycle of a ``place_done_i`` pulse, and
                                        keeps them unchanged until it is opened again.
aligned-    ``gd_cfg_regs`` against     Given the same inputs from reset and word-aligned write     k-induction of
full        its copy from before        addresses, the two copies drive the same value on every     depth 1 with
            unaligned addresses were    output in every cycle, reset included. ``rd_data_o`` and    Yices, unbounded
            refused, 4 ports, 256 ONUs  ``rd_error_o`` are compared in every cycle in which the
            and 1,024 allocs (the       read address has bits 1:0 equal to 0.
            full-size build)
aligned-    The same at 1 port, 64      The same.                                                   k-induction of
pnr         ONUs and 256 allocs (the                                                                depth 1 with
            layout build)                                                                           Yices, unbounded
==========  ==========================  ==========================================================  ==

Assumptions
~~~~~~~~~~~

Each harness keeps the inputs of its unit as the neighbouring units drive them. The
assumptions that are not written as checks on the driving unit are listed here.

* ``rpt``: snapshots are at least 8 cycles apart, and ``gd_est`` and ``gd_qwin`` each
  take an offered item within 3 cycles. In the proof the beats that are not tracked
  carry no payload (only their type), since the unit passes the payload through without
  reading it. The tracked beat carries any payload.
* ``hint``: the epoch of each port equals its map frame, so that the store write
  relates to the hint by equalities. Without this assumption a run was stopped
  undecided after 740 s of CPU time. ``test-hint`` keeps the two apart and checks
  that the target epoch is the stamped epoch plus ``target_frame - M``.
* ``pwr``: the frame events come as ``gd_out`` gives them (the epoch counts snapshots and
  shows the new count in the snapshot cycle, a boundary only with a snapshot), a wake
  request carries the epoch of the cycle before it arrives, as the wake intake stamps it,
  commit copies and ``copy_done_i`` come only between a boundary snapshot and the end of
  the copy, a snapshot comes only once the last frame is settled and its report list and
  copy have ended, a report list starts only in a settled frame, and a generation
  response answers a request. Port settings, commands, wakes and burst bits are free.
* ``burst`` and ``burst-lead``: one cycle context at a time, with its settings held until
  it retires and the packer's pieces written in frame order before it is placed. A cycle
  has 1, 2 or 4 frames (1 in ``burst``), and a frame past the cycle has no pieces and no
  window. A window grant has 1 to 255 words, a discovery grant carries ONU 0xFF, and
  calendar grants and pieces lie inside the frame. Three reductions keep the proofs inside
  their time, and the proofs say nothing outside them: a frame has at most 63 words (the
  specification gives 9,720 or 38,880), guard and preamble are at most 15 words each, and a
  frame has at most 2 pieces. The inputs from ``gd_cal``, ``gd_pwr`` and ``gd_qwin`` and
  the pieces read from the map RAM are assumed through the contract checker
  ``gd_asm_in_sva``, which simulation asserts on what those units send: the calendar
  grants, then the planned report slots, then the window grant, lie in that order without
  overlap and end before ``ds(k)``, the pieces of the frame lie from ``ds(k)`` without
  overlap with contiguous bursts inside the frame, the report list is in ascending ONU
  order, both lists hold their beats until taken, and the awake bits do not change while
  the calendar list is taken. ``burst`` keeps to the dynamic grants, so its calendar and
  report lists are empty and no frame has a window. ``burst-lead`` places no pieces, so
  its maps have no dynamic grants.
* ``fifo-flops`` and ``fifo-ram``: every input is free, except that the words that are
  not tracked carry zero, since the FIFO never reads its data.
* ``ctx``, ``hint`` and ``wake``: every input is free.
* ``aligned-full`` and ``aligned-pnr``: the write address has bits 1:0 equal to 0 in every
  cycle in which ``wr_start_i`` is asserted. The read address and every other input are
  free. The claim that every presented address is aligned, with every output compared
  in every cycle, follows from this one. A run of that stricter form also passed for
  both builds.

Aligned decode
~~~~~~~~~~~~~~

``gd_cfg_regs`` answers an address whose bits 1:0 are not 0 as unmapped (SLVERR, read
data 0 and no write), and gives each port its read enable, which pops ``EQD_FIFO``, from
the same decode. Before that change it decoded such an address as the word that holds
it, and ``gd_cfg`` decoded the port read enable from bits 15:8 alone. ``aligned-full`` and ``aligned-pnr`` show that the change leaves every
word-aligned access as it was, so results measured on the RTL before the change still
hold for runs that make only aligned accesses.

The reference is ``dv/formal/gd_cfg_regs_prev.sv``, a copy of ``gd_cfg_regs`` from before
the change, kept for these proofs only and never built into the design. Its first lines
say so, and it differs from that RTL only in its title and its module name
(``gd_cfg_regs_prev``). You can check the copy against the history with ``git show`` of
the earlier ``rtl/cfg/gd_cfg_regs.sv`` and ``diff``. The harness ``fv_aligned`` drives both
copies from the same inputs. Unlike the other proofs, it has no bound checker and
compares the two copies with immediate assertions. It also asserts that every register
of one copy equals the same register of the other, and that the port of a held write is
inside the port range, which makes the proof inductive at depth 1. Without the range
assertion the one-port proof fails induction, because a waiting port of 1 selects a
``check_current_i`` bit that a one-port build does not have, and each copy may read a
different value for it. The port read enable is compared with the expression that
``gd_cfg`` used before the change, ``rd_start`` and bits 15:8 naming the port, at every
aligned read address. ``port_wr_full_o``, ``port_wr_offset_o`` and ``port_wr_data_o`` are
the same expressions of the inputs in both copies, so Yosys merges them and their
assertions are settled before the solver runs.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* A bounded proof covers only the traces of its depth, counted from the first cycle of
  reset. Cover runs of the same harnesses (``mode cover``, not part of ``make formal``)
  showed what each depth reaches. In 10 cycles ``rpt`` sends the marker of a snapshot
  from cycle 3 and a record behind it from cycle 4, with at most 9 beats accepted. In 24
  cycles ``pwr`` puts an ONU to sleep (cycle 9), ends a report list of a frame in which
  an ONU sleeps outside its aware phase (cycle 14), and changes a phase and wakes a
  sleeping ONU (cycle 17). It does not reach a report grant to an ONU in its aware
  phase. A cover run with the proof's frames of at most 63 words pushed a map of one
  grant in cycle 30 and a map that ends with a second burst in cycle 33, so ``burst``
  runs 34 cycles, in which the first grants of a map can leave. An ABC run of 48 cycles
  did not finish cycle 30 within 15 minutes. In a cover run of ``burst-lead`` the first
  calendar grant, window grant and grant with FEC left in cycle 17, and the first planned
  and extra report grants in cycle 19, so its 22 cycles cover the first map of a cycle and
  a few grants of each kind. A map sends its header about 13 cycles after it starts, and
  the first map ends in cycle 16 at the earliest, so the proof reaches no later map of a
  cycle of 2 or 4 frames. Cycle 22 of ``burst-lead`` did not finish within 5 more minutes
  of Bitwuzla. Runs with the lists, windows, FEC and pieces in one proof did not finish
  cycle 21 within 5 minutes with ABC, Yices or Bitwuzla, and runs with the report lists
  and pieces did not finish cycle 24 within 7 minutes, while the first dynamic grant
  leaves in cycle 30. An earlier form of ``burst`` ran 30 cycles with ABC and cycles 29
  to 33 with Yices as a second proof, which took 461 s of processor time against 147 s
  for one ABC run of 34 cycles.
* The FIFO proofs are at 4 entries, and a PDR run of the 64-entry form was stopped
  undecided. The 64-entry queue of ``gd_rpt`` is proved only to the depth of its bounded
  proof, so no proof fills it.
* ``burst``, ``burst-lead`` and ``ctx`` assume that the calendar list and the awake bits
  carry the frame tag of the map, so no proof reaches a dropped map or a list of an earlier frame.
* ``burst`` and ``burst-lead`` prove the assembly, not the packer that places the pieces.
  No proof covers a dynamic grant in a map with calendar, report or window grants, the
  trims and shifts that extra report slots cause, a later map of a cycle of 2 or 4 frames,
  a window that runs into the next frame, or frames above 63 words. The packer, the
  calendar walk, the report plan and the window placement are held to the contracts above
  in every simulation that builds the unit, and the burst bench and the top-level framer
  check overlap on every map. ``a_fv_win_span`` checks that no burst behind the window
  grant starts before ``ds(k)``, which *Regions* sets to ``w + Lw``, or to ``FL`` for a
  window that runs into the next frame. That ``gd_qwin`` sets ``ds(k)`` so, and the part
  of a window in the next frame, are checked only by the top-level window checker.
* ``ctx`` checks when a context takes its region starts and window plan, not which
  context takes them at a pulse, and not that the pulse comes before the first record
  of the job. ``a_record_after_place`` in ``gd_burst`` and ``a_offer_after_place`` in
  ``gd_top`` check those in simulation.
* ``pwr`` does not cover the report plan's slot positions, ``PWR_STATE`` or the
  settle at a boundary before the copy and the calendar region are in.
* ``aligned-full`` and ``aligned-pnr`` prove ``gd_cfg_regs`` and the port read enable
  that it now drives. They say nothing about an unaligned access. The write hold of
  ``RANGE_CMD`` and the read hold of ``PWR_STATE`` in ``gd_cfg`` still decode bits 7:2
  and ignore bits 1:0, so an unaligned access near those registers can be held, and is
  then answered with SLVERR. ``axil_unaligned`` checks that an unaligned read of
  ``EQD_FIFO`` leaves its entry in the queue.
* No proof covers ``gd_est``, ``gd_alloc``, ``gd_cal``, ``gd_qwin`` or ``gd_out``, and
  no proof covers ``gd_cfg`` beyond ``aligned-full`` and ``aligned-pnr``.

Checks in simulation
~~~~~~~~~~~~~~~~~~~~

``SVA_FLAGS`` in the ``Makefile`` adds the checkers and their ``bind`` statements to the
top-level harness build and to the benches of ``gd_burst``, ``gd_hint`` and ``gd_pwr``, so
every test of ``make test`` that runs those units runs the same checks, with the
contracts of ``gd_asm_in_sva`` as assertions. The allocator and calendar benches are
built without them.

Some invariants of units that no proof covers are checked only by the assertions of the
RTL in simulation: ``a_range_judged_alone`` of ``gd_cfg`` (no ``RANGE_CMD`` write is
judged while a queued request waits), ``a_done_owed_room`` of ``gd_cfg`` (room in the
count of owed ``copy_done_o`` pulses), the check of ``cal_onus_valid_i`` in ``gd_qwin``
when the ranging head is judged, and ``a_event_room`` of the ``gd_est`` snapshot event
FIFO. ``a_job_in_cycle`` and ``a_start_in_cycle`` of ``gd_alloc`` check that no job
waits or starts its gather past the first deadline of its cycle, where a late job is
skipped.
The ``late-job`` tests of ``make test-alloc`` make jobs that late.

``a_record_after_wb`` of ``gd_est`` was never seen to fire. Three scratch faults that let
records pass the write-backs of the newest cycle's job did not make it fire in
``late_demand``, ``record_history_window``, ``main_small`` or ``dr7_aligned_drain``, so no
test run was shown to reach it, and it does not fail on a job whose write-backs never
come.

Results
~~~~~~~

The run below is the ``make formal`` of a ``.ci/run`` on two cores (``taskset -c 0,1``)
beside the other checks, on the RTL before the third review of the RTL (see *Design
review*). Every proof passed, and the target took 265 seconds. The ``ctx`` proof has
taken the region starts and the window plan since, so its time is not that of the
present proof. *Measured results* in the README gives the result of ``make formal`` in
the ``.ci/run`` of release 1.0, and ``make ci`` prints the wall and CPU time of each of
its checks, ``make formal`` among them.

==========  ======  ========
Proof       Result  Time (s)
==========  ======  ========
fifo-flops  PASS    6
fifo-ram    PASS    198
rpt         PASS    18
hint        PASS    22
wake        PASS    2
pwr         PASS    13
burst       PASS    186
ctx         PASS    67
==========  ======  ========

``aligned-full`` and ``aligned-pnr`` were added after that run. In a ``make formal`` run
with ``FORMAL_JOBS=2`` on the RTL with the alignment check, every proof passed, each of
the two took 2 s, and the target took 121 s (213 s of CPU time). Run alone, they take
1.6 s and 1.2 s of CPU time. An earlier form without the register assertions, proved
with ABC PDR, took 30 s and 20 s of CPU time.

``burst-lead`` was added, and ``burst`` was given FEC profiles, after those runs. In a ``make formal``
run with ``FORMAL_JOBS=3`` on the build machine, all 11 proofs passed, and the target took
251 s (454 s of CPU time). ``burst`` took 78 s and ``burst-lead`` 235 s of CPU
time. No two-core run of ``make formal`` was made with these two proofs.

Each proof was also run against a copy of the RTL with one planted fault, which it had
to catch: a read pointer that stands still on a push for ``fifo-flops``, a wrong ONU in
the wake request, a wrong hint size, a wrong ``used`` field of a record, an ONU that
enters sleep in its aware phase, and port settings loaded at every snapshot. Each failed
on the expected assertion (for ``ctx``, ``a_fv_cfg_loaded`` in the base case).
``burst-lead`` failed on ``a_fv_burst_apart`` in cycle 19 with an extra report slot whose
start leaves out the guard. ``fifo-ram`` and ``burst`` were not run against a planted
fault. When the bound checks were added to the simulation builds, ``test-pwr``,
``test-hint``, both ``test-burst`` benches and the 51 top-level tests that ``make
test-top`` then held passed with them at their scales, run in four groups directly from
the harness binary. ``make test-burst`` passed with ``a_fv_win_span`` bound, 33 tests in
each bench, in 277 s (230 s of CPU time), and so did ``window_rules``,
``window_spill_bound``, ``dr12_fec_packed``, ``dr13_window_wakes`` and
``report_plan_profiles``, run directly from the top-level harness without coverage.

For both aligned proofs, each of five changes made the proof fail: a write alignment
check that accepts bits 1:0 of ``01`` (``a_fv_wr_error`` in the base case), the write
assumption removed (``a_fv_wr_error``), the read outputs compared at every read address
(``a_fv_rd_error``), global counters that wrap instead of saturating, and a held write
that waits on the next port. The last two end undecided at depth 1 (``a_fv_glb_count``
and ``a_fv_wait_port`` in the induction step), which fails the target as well.

Coverage
--------

``make coverage`` reports the line and branch coverage of the RTL and the count of every
cover point, from the runs of ``make test``. The builds of ``make test`` are the coverage
builds. Each unit bench and the top-level harness are compiled with ``--coverage-line``,
``--coverage-user`` and the cover binds of ``dv/cover``, through the make variable
``SIM_COVERAGE_FLAGS``, so the figures come from the same runs as the test results.
``make coverage`` runs ``make test`` and then the report. In ``make ci`` it is one of the
six checks and runs after ``make test``, reading only its files (``COV_TEST=`` leaves
``make test`` out). ``make mutants`` and ``make accept`` build without coverage, the
acceptance runs on their own harness in ``build/top-tb-plain``.

Each run writes its own file under ``build/cov`` with ``+verilator+coverage+file+``. A
unit bench writes one file for each model that it builds, and the top-level harness writes
one for each test, named after the test. ``scripts/coverage.py`` merges the files with
``verilator_coverage --write`` into ``build/cov/merged.dat``, reads that database and
prints one table. It writes the uncovered lines and untaken branches of every unit to
``build/cov/report.txt``, and every uncovered line, untaken branch and missed cover point,
one a line with its unit, file, line, source text and count, to ``build/cov/holes.tsv``.

A line is a source line of ``rtl/`` that a line or branch point of Verilator names, and a
branch is one arm of an ``if``, ``else`` or ``case``. Each is counted once over every
instance and every build, and it is hit when any of them reached it. The figures are given
per unit, by the folder under ``rtl/`` (``rtl/lib`` and ``rtl/top`` included), and for the
whole of ``rtl/``. The target is 90% of lines and 90% of branches for each unit and for the
whole.

``make coverage`` fails when an expected coverage file is missing, when a line of the
database cannot be parsed, when a cover point was not hit, when an exclusion row matches
no point, and when a figure is below 90% and is not listed in ``dv/cover/misses.tsv``
with its reason. A listed figure is printed as ``MISSED`` and does not fail the target.
The table is empty. When the target runs ``make test`` first, a failed or crashed test
fails it as well. In ``make ci`` a test that crashes leaves no file, so the report fails
on it. Note that the benches are not rebuilt when only ``SIM_COVERAGE_FLAGS`` changes, so
a bench built without coverage writes no file, and ``make coverage`` then fails on it.

What is counted where
~~~~~~~~~~~~~~~~~~~~~

Every unit bench except ``test-out`` and ``test-qwin`` counts each line and branch that it
builds. The top-level harness counts lines and branches only of the units that have no
bench counting them: ``rtl/cfg``,
``rtl/est``, ``rtl/out``, ``rtl/qwin``, ``rtl/rpt``, ``rtl/lib`` and ``rtl/top``.
``dv/cover/top_scope.vlt`` turns the counters of ``rtl/alloc``, ``rtl/burst``,
``rtl/cal``, ``rtl/hint`` and ``rtl/pwr`` off in that build with ``coverage_off``. Cover
points stay in every build, because ``coverage_off`` leaves cover statements in, so the
count of a point adds up its instances in the benches and in the top-level tests. No build
counts the lines of the bound checks of ``dv/formal`` or of the cover modules
(``dv/cover/coverage.vlt``), which the report leaves out.

Of the top-level tests, only those that ``TOP_TB_COV`` in ``dv/top/test.mk`` names run on
the coverage harness. The others run on the two-port harness when ``TOP_TB_TWO`` names
them, and otherwise on the four-port harness built with the macro models and without
coverage (``build/top-tb-macros``), which runs a test in about 12% more processor time
than the same harness with flip-flop arrays (``main_small`` 51.4 s against 45.8 s, run
side by side) and saves one harness build.
The list holds 15 of the 100 tests. It was chosen from the coverage files of the 27 tests
of an earlier list. The smallest set of them whose merged coverage, with the files of the
unit benches, hits every point that the 27 hit, instance by instance, has 17 tests. Two of
those, ``backpressure_hold`` and ``dr11_commit_refused``, add only 13 points of single
instances (of the map emission of ports 1 and 3, the commit check and the port registers
of ``gd_cfg``) whose lines and branches other instances hit, so they were left out. A
``make coverage`` over the files of the 27 and over those of the 15 gave the same report,
unit by unit and line by line, and the same holes. The tests that never counted coverage
were not in the choice. A test that is added later and reaches new logic
must be added to the list to count. ``frame_num_cycle`` is in it because it alone hits
the cover points of a held, a replaced and a boundary-cycle ``FRAME_NUM`` load.
``early_edges`` and ``sync_missing_t_plus_1`` are in it for the cover points of the held
start, the snapshot spacing, a re-lock while a start waits and an edge ``T + 1`` cycles
after an own-timed start. ``relock_boundary_n4`` is in it for ``c_gather_after_deadline``
of ``gd_top``, a gather that starts after an earlier deadline of its cycle. Those four are
the only tests on the list that were added after the list was chosen, so what the other later tests reach is not counted, for example the return of every parked entry of a port that
``commit_parked_reads`` makes.

The two-port harness built with coverage stops with a segmentation fault in its first
evaluation, in the code that Verilator generates to sample the concurrent assertions, so
the coverage runs stay on the four-port harness. The cause was not found. The two-port
harness without coverage stopped in the same way at a 16-byte aligned load that GCC's
vectorizer had made of a member 8 bytes off that alignment, so the harnesses built
without link-time optimization (the two-port harness and the mutant copies) are compiled
with ``-fno-tree-vectorize``. Why the member is taken to be aligned was not found, and the
coverage build was not tried with the option.

A test runs on the two-port harness (``build/top-tb-two``) when its code drives ports 0
and 1 only and it counts no coverage. The tests of the shared units' arbitration between
more than two ports, and the tests that load every port, stay on four ports. A test moved
there runs other stimulus from the same seed, because the harness draws for two ports
(``dr1_wake_edges`` sent 262 records on port 1 on two ports and 298 on four), and the two
builds are not cycle-identical (``weight_sweep`` ran 662,491 cycles on two ports and
662,498 on four). On the two-port harness a test does not check that ports 2 and 3 stay
quiet, and the shared units arbitrate between two ports only. The harness refuses a port
outside its build when a test uses that port's agents or register addresses, but it sends
hint and wake descriptors for such a port without a check, so ``power_states``, which
sends a wake to port 2, stays on four ports. Nine of the ten mutant rows that need the top
level run tests of the two-port harness, and M070 runs ``late_start_n2`` on the four-port
harness with the macro models.

The rules follow from the cost of the counters. On the four-port harness a coverage run
of ``dr14_commit_window`` took 81.0 s of processor time against 45.3 s without coverage,
1.79 times as long, both run side by side on the loaded machine. In the ``make ci`` in
which every top-level test counted coverage, ``make test`` used 10,238 s of processor time
and the whole run 16,855 s. With the list, and with the three tests added since, it used
7,390 s and the whole run 12,115 s, although the models now include the harness without
coverage.

The harness compiles the code that runs once (construction, the settle at start and the
coverage table) at ``-O0``, because the coverage table of the four-port harness is one
function of 15,726 calls, which took 889 s of compile time at ``-O1`` and 12.5 s at
``-O0``. The code that runs in every cycle is compiled at ``-O2`` with link-time
optimization, together with the Verilator runtime library. The model calls the runtime's
check of the assertion enables, which Verilator 5.052 keeps out of line, for every assertion
in every cycle, and without link-time optimization that call took 14 % of the processor
time of the coverage run of ``table_write_held`` in ``make test``. The harness and the
reference model take about 2 % of a simulated cycle and are compiled at ``-O1``.
``--output-split-cfuncs 3000`` splits the clock-edge function, which with its counters
otherwise kept one compiler process busy for 12 minutes or more.

Exclusions
~~~~~~~~~~

Every exclusion sits in ``dv/cover/exclusions.tsv``, one row per block with its file
pattern, line range, text pattern and reason, and the report counts the lines and branches
that each row takes out. Reachable logic is never excluded. A row may take out only code
that no build of the block can reach, such as the default arm of a case whose items list
every value of its selector, and its reason says why. The table holds one row, the default
arm of the power unit's settle case, whose items list all four values of the 2-bit
``settle_e`` state. It takes out 1 line and 0 branches. The other default arms of state
machines whose enumerations do not fill their width are not excluded and stay in the
holes.

Figures
~~~~~~~

The figures below are from a ``make coverage`` after ``make test`` on the RTL before the
third review of the RTL (see *Design review*), over the 268 files of the unit benches and
the 15 of the top-level tests of ``TOP_TB_COV``. Every unit and the whole reach the 90%
target, no figure is listed as missed, and the target passed. The reviews since changed
the RTL, so these are not the figures of the final RTL. In the ``.ci/run`` on the final
RTL, ``make coverage`` gave 99.3% of the lines and 98.4% of the branches of ``rtl/``,
every unit at least 98.5% of lines and 95.7% of branches, 1 line excluded, all 38 cover
points hit and 64 holes.

=========  ======  ======  =========  ========  ======  ============
Unit       Lines   Hit     Lines (%)  Branches  Hit     Branches (%)
=========  ======  ======  =========  ========  ======  ============
alloc      851     841     98.8       316       310     98.1
burst      929     922     99.2       288       285     99.0
cal        348     345     99.1       124       120     96.8
cfg        1,105   1,097   99.3       290       283     97.6
est        736     725     98.5       178       174     97.8
hint       87      87      100.0      18        18      100.0
lib        94      94      100.0      54        54      100.0
out        286     285     99.7       94        90      95.7
pwr        343     343     100.0      146       146     100.0
qwin       238     236     99.2       90        88      97.8
rpt        37      37      100.0      8         8       100.0
top        4       4       100.0      0         0       100.0
all        5,058   5,016   99.2       1,606     1,576   98.1
=========  ======  ======  =========  ========  ======  ============

Of the 72 holes, 17 lines are default arms of state machines. The others worth knowing
are logic that no test of ``make test`` reaches:

* the return of every parked entry of a port after a commit copy wrote a parked entry
  (``gd_est``), and the copy's hit on a parked entry that starts it;
* the wait of the generation requests of ``gd_est`` that reaches its limit;
* a map dropped at assembly with the map RAM skipping its pieces (``gd_burst_asm`` and
  ``gd_burst_map``);
* the dropped-map marker of ``gd_out_emit``, which only ``make test-out`` reaches, and
  that bench counts no coverage;
* a commit copy owed while another copy runs (``gd_cfg_shadow``);
* a discovery countdown above a discovery period that a commit made shorter
  (``gd_qwin_place``);
* the allocator pass in which no alloc of a fill is above its weight level.

Cover points
~~~~~~~~~~~~

The cover points are SystemVerilog ``cover property`` statements. Those of ``dv/cover`` sit
in bind modules, so that the RTL bodies carry no test code, and the others are the
``GD_COVER`` points of the units. A bind module is bound into every build of ``make test``
that holds its unit, so a count adds up every instance in the unit benches and the
top-level tests. The bind modules cover the corner cases of the test plan as follows.

==============================================  ===============================================================
Cover point                                     Corner case and event
==============================================  ===============================================================
``c_burst_cut_at_frame_end``                    One ONU whose allocs together exceed a frame. The packer places a piece up to the frame end and carries the rest into the next frame.
``c_burst_cut_at_cycle_end``                    The same at the end of the last frame of the cycle, where the record is shortened.
``c_record_deleted_alloc``                      A report for a deleted alloc. A record reaches an est entry that is no longer valid.
``c_record_old_generation``                     A record with an old generation reaches a valid entry, after its alloc was deleted and added again.
``c_rate_write_mid_cycle``                      A port changing rate mid-cycle. A ``PORT_CTRL`` write changes the shadow rate of a running port outside its boundary cycle.
``c_rate_commit``                               The commit that puts the new rate of a running port in use at its boundary.
``c_calendar_grant_beside_window``              A hint colliding with a quiet window. A calendar grant goes out in a map that also carries a window grant.
``c_hint_used``                                 A stored hint sizes a low-latency grant.
``c_hint_stale_at_use``                         A stored hint fails its second check at use.
``c_window_moved``, ``c_window_skipped``        A window moves to a later frame, or finds no frame and is skipped.
``c_window_into_next_cycle``                    A window runs into the first frame of the next cycle.
``c_wake_before_snapshot``                      A wake request in the last cycle before a map is released. A wake is accepted in the cycle before its port's snapshot.
``c_wake_at_snapshot``                          A wake is accepted in its port's snapshot cycle.
==============================================  ===============================================================

Note that ``c_calendar_grant_beside_window`` does not tell a hinted low-latency grant from
a fixed-interval one, because the map assembly does not see the entry's class.
``hint_window`` checks the hinted grants of frames that a window runs into.

The counts of the same run are below. Every point was hit.
``gd_burst.c_record_waits_place`` came with the fourth review of the RTL, so this run
does not count it.
The points of ``gd_out_timing`` came later with the held start and the snapshot spacing
(``c_missing_and_relock``, ``c_start_held``, ``c_snapshot_spaced``, ``c_relock_held``), so
this run does not count them either.

========================================================  ======
Cover point                                               Count
========================================================  ======
``gd_burst.c_cycle_skipped``                              16
``gd_burst_asm.c_map_dropped``                            8
``gd_burst_asm_cover.c_calendar_grant_beside_window``     1,089
``gd_burst_pack_cover.c_burst_cut_at_cycle_end``          2,234
``gd_burst_pack_cover.c_burst_cut_at_frame_end``          517
``gd_cal_walk_cover.c_hint_stale_at_use``                 2,113
``gd_cal_walk_cover.c_hint_used``                         577
``gd_cfg_port_cover.c_rate_commit``                       3
``gd_cfg_port_cover.c_rate_write_mid_cycle``              3
``gd_est_apply_cover.c_record_deleted_alloc``             37
``gd_est_apply_cover.c_record_old_generation``            28
``gd_hint.c_back_to_back``                                35,183
``gd_hint.c_drop``                                        40,371
``gd_hint.c_store``                                       9,245
``gd_out_emit.c_marker_merged``                           8
``gd_out_timing.c_load_held``                             2
``gd_out_timing.c_load_in_boundary_cycle``                1
``gd_out_timing.c_load_replaced``                         1
``gd_out_timing.c_load_taken``                            7
``gd_pwr.c_enter_sleep``                                  9,115
``gd_pwr.c_phase_flip``                                   7,706
``gd_pwr.c_slot_left_out``                                824
``gd_pwr.c_wake_sleeper``                                 5,103
``gd_pwr_wake.c_back_to_back``                            1,879
``gd_pwr_wake.c_drop_burst``                              1
``gd_pwr_wake_cover.c_wake_at_snapshot``                  565
``gd_pwr_wake_cover.c_wake_before_snapshot``              423
``gd_qwin_eqd.c_forward``                                 3
``gd_qwin_eqd.c_post_lost``                               6
``gd_qwin_eqd.c_saturate``                                13
``gd_qwin_place.c_moved``                                 27
``gd_qwin_place.c_skip``                                  34
``gd_qwin_place.c_spill_in_cycle``                        13
``gd_qwin_place.c_spill_next_cycle``                      27
``gd_qwin_place_cover.c_window_into_next_cycle``          12
``gd_qwin_place_cover.c_window_moved``                    27
``gd_qwin_place_cover.c_window_skipped``                  34
========================================================  ======

Gate-level simulation
---------------------

``make gl`` runs the Icarus bench ``dv/gl/gd_gl_tb.sv`` on the synthesized netlist of
the layout build, with the ASAP7 cell models and the macro models of ``rtl/lib/sim``.
Every flip-flop and macro word starts unknown. The bench holds reset for 8 cycles with
every input quiet and checks the control outputs in every cycle from the second cycle of
reset to 1,500 cycles after it.

=====================================  =====================================================
Check                                  Fails when
=====================================  =====================================================
Control outputs known                  An AXI4-Lite ready or valid output, ``irq_o``, a
                                       ``tvalid``, ``tready`` or ``tlast`` is X or Z.
Outputs held low by the sweep          A ready, ``gnt_tvalid_o`` or ``irq_o`` is not low in
                                       the 1,025 cycles after the pin rises.
Register reads after the sweep         ``ID`` does not read its reset value, or bit 0 of
                                       ``STATUS`` is not 1.
=====================================  =====================================================

Every stream input stays quiet, so an unknown that only traffic reaches is not looked for
by ``make gl``.

``make gl-top`` builds the harness of ``make test-top-pnr`` in Verilator against the same
netlist and macro models, and runs ``main_full`` on it (``GL_TOP_TEST`` names another
test). Every grant of every map is compared with the model, as in the RTL runs. Verilator
has two states and starts every flip-flop and macro word from a random value, so this run
checks what the netlist does and ``make gl`` checks that nothing is left unknown. It runs
one seed of each test, and it cannot show an unknown.

Each unit that synthesis kept is verilated alone with ``--lib-create`` into a library and a
wrapper module, and ``gd_top`` is cut from the netlist with its instances renamed to those
wrappers. Verilator's own ``--hierarchical`` build was not used, because its last pass had
not finished after 36 minutes. The flip-flop cells are replaced by
``dv/gl/gd_gl_flops.v``, since the table primitives of the library's sequential cells let
data pass more than one flip-flop on a clock edge in Verilator. With the library's models
the harness failed from the first boundary that applied a commit (``hint_tready_o`` high
in the cycle after it, then maps not complete at their deadlines). ``gd_gl_flops.v`` is
written from the tables of the two flip-flop cells of the netlist, so a mistake in it
would not be found by ``make gl-top``, and ``make gl`` in Icarus uses the library's own
models. ``dv/gl/gd_gl_cells.vlt``
waives the timing checks of the cell models, the timescale that the netlist lacks, and the
circular paths that the unit wrappers show in ``gd_top``. Nothing else is waived.

On the netlist of the final RTL of release 1.0, ``make gl-top`` passed ``main_full`` with
408 grants in 6 maps and none mismatched in 326,218 cycles, and
``make gl-top GL_TOP_TEST=main_small`` passed ``main_small`` with 115 grants in 24 maps and
none mismatched in 1,276,387 cycles. Both figures are those of ``make test-top-pnr`` on
the RTL of the layout build.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row names a one-line fault in
the RTL (old text, new text), its unit, whether the line is control or data logic, and
the target that must catch it. ``scripts/mutants.py draw`` shuffles the lines of every
built unit with ``shuf`` from a fixed random source and takes three per unit. The eleven
units are taken in the order ``gd_cfg``, ``gd_out``, ``gd_rpt``, ``gd_est``, ``gd_alloc``,
``gd_burst``, ``gd_cal``, ``gd_hint``, ``gd_pwr``, ``gd_qwin`` and ``gd_top``. The first unit
and every second one after it get two control lines and one data line, and the others one
control line and two data lines, so that 17 of 33 rows are control. ``make mutants-draw``
draws for every built unit that is short of rows, and
``MUTANT_DRAW_ARGS="--units gd_hint"`` limits the new rows to the units named.
``--files`` limits them further to the lines of the files named, in the same shuffled
order. ``--since REV`` takes only the lines that ``git diff REV`` gives as added or
changed, and ``--count N`` gives each unit N rows in place of three, with the larger half
control for the units that get two control lines of three. With ``--since`` only the rows
whose old text sits on a changed line count against a unit, so the same draw run again
adds nothing. A row holds both its line number and the line where its old text is found,
and lines inside the assertion blocks (``ifndef GD_NO_ASSERT`` or ``SYNTHESIS``) are never
drawn, because a fault in checker logic tests the checker and not the design. The table is
committed before any run, and it only grows. A row can also be
written by hand for logic that no draw reached. It uses the operators of the draw, or
``drop-term`` for a term left out of a condition, and it is committed before it runs, as
a drawn row is. A row leaves it only when its fault does not build or its line is gone,
and such rows are kept in ``dv/mutants/pruned.tsv`` so that a later draw does not take
the same line again. A row whose fault is proved equivalent stays in the table with its
eqy script as its target, and ``make mutants`` runs that proof.

``make mutants`` puts each fault into a copy of the RTL under ``build/mutants`` and runs the
target of its row, one row per core (never more than the 12 GB memory budget allows at
1.5 GB a row). Under ``make -j`` each row takes a job slot of make, so the rows share the
job limit with the other checks. ``MUTANT_ARGS`` passes ``--ids``, ``--jobs``,
``--build-jobs`` and ``--timeout`` to the script. The unchanged RTL is built once per
bench, before the first faulty copy of that bench, and each target is run on it once. A
row whose target fails on the unchanged RTL is not scored, and a row whose bench does not
build from the unchanged RTL counts as ``no-bench``, not as a build error, so that a prune
keeps it.

Every Verilator build compiles through ccache when it is installed, with the cache in
``build/ccache`` and paths taken relative to the tree. A faulty copy therefore compiles
only the C++ files that its fault changed, and takes every other object, the testbench's
among them, from the build of the unchanged RTL. Each tree holds its own copy of ``dv``
rather than a link to it, because ccache resolves a link before it makes a path relative,
and the linked testbench files then matched no object of the main tree. With the copy,
the unchanged RTL of ``build/top-tb-two`` and ``out-tb``, which ``make mutants`` builds
with the options of ``make test``, takes every object from the models that CI builds
first. ``scripts/mutants.py run --ids M014 --target test-top:axil_access`` tries rows against another target without changing the
table or the results, which is how a new target is shown to kill a row before the row
is changed.

Each row finds its line by its old text, so edits elsewhere in the file do not move it.
The match treats every run of spaces as one space, so a statement whose spacing has been
realigned still matches. The row's own line number is tried first. When the old
text occurs more than once in the file and that line does not hold it, the row takes the
occurrence nearest its line number, and a tie counts as gone. The runner prints the line
that it took whenever that differs from the row's line number. A row whose text occurs
more than once must therefore carry the line number of its own occurrence, and that
number is corrected when lines above it are added or removed.

A failed assertion or the cycle watchdog of a testbench is a kill. A build error, a
wall-clock time-out (15 minutes a row after the unchanged RTL is built), an eqy run that
does not end in a proof or a line that is gone is not. A row that survives its test
fails the run unless an item of *Known issues* in the README names it and says that
it survives. Such a row is printed as "survived, listed in the known issues" and counted
apart from the kills, the proofs and the waivers. ``make mutants`` fails unless every row
is killed, proved equivalent, waived or a listed survivor, and it also fails when a tool
that a selected row needs is not on the path, when a waived row is missing from *Known
issues* in the README, or when more than two rows are waived. The run ends with the count
of each result and the line ``mutants: N passed, N failed``, in which a listed survivor
counts as passed. CI runs ``make mutants`` beside ``make test`` once the models of
``make test`` are built. The runner starts the eqy proofs first and the rows of the
top-level harness next, the rows that take longest, so that the short rows of the unit
benches fill the job slots at the end. It prints the processor time of each row and of
each build and run of the unchanged RTL, taken from the make runs with ``wait4``. After each
minute without a line it prints the rows done and the make runs still going.

================================  ============================================================
Target                            What the row runs
================================  ============================================================
``test-alloc``, ``test-burst``    The whole unit testbench, as ``make test`` runs it (also ``test-hint``, ``test-cal`` and ``test-pwr``).
``test-alloc-two``                One bench of a unit testbench (also ``-full``, ``-pnr``, ``test-burst-small``, ``test-burst-full``, ``test-hint-four``, ``test-hint-two``, ``test-cal-cal``, ``test-cal-cfg``, ``test-cal-top``, ``test-out``).
``test-top``                      Every top-level test of ``make test``.
``test-top:NAME``                 One top-level test of ``make test`` at its CI scale, on the four-port harness. It fails for a test that ``make test`` runs on the two-port harness.
``test-top-two:NAME``             One top-level test of ``make test`` at its CI scale, on the two-port harness. It fails for a test that ``make test`` does not run on that harness.
``equivalent:FILE``               The eqy proof ``FILE`` of the faulty copy against the unchanged RTL, which must pass.
``waived``                        Nothing. The row is listed in *Known issues* in the README, with its reason below, and at most two rows may be waived.
================================  ============================================================

Each row runs against the smallest bench that kills it. A faulty copy of the full
top-level harness takes one to two minutes of compiling when ccache finds the objects of
the unchanged RTL, but a fault that renumbers Verilator's temporaries throughout the
model (M015 did) recompiles all of it. The one-port top level of ``test-cal-top`` (16
ONUs, 64 allocs) builds in a fraction of that time, so the rows that it kills run there.
A row that needs a top-level test runs it on the harness that ``make test`` runs it on.
The two-port harness (the tests of ``TOP_TB_TWO``) has about half the generated code of
the four-port one, so a row takes a test of that list when one kills it. The runner
builds ``build/top-tb-two`` for ``test-top-two:NAME`` and ``build/top-tb`` for
``test-top:NAME``, and it checks the name against ``TOP_TB_TWO`` both ways.
Before a row's target was changed, the row was run against the new target with
``scripts/mutants.py run --ids ... --target ...``, on its own:

=====  ======================  ===========================================================
Row    New target              How the new target caught it
=====  ======================  ===========================================================
M001   ``test-cal-cfg``        The assertion ``a_one_shadow_write`` of ``gd_cfg_port``.
M010   ``test-alloc-two``      The assertion ``a_lane_parity`` of ``gd_alloc_gather`` in cycle 10 of each test.
M030   ``test-cal-cfg``        No write response by cycle 5,068.
M031   ``test-cal-cfg``        SLA entry 0 read back after the last round with other data than written, at cycle 711,787.
M040   ``test-cal-cfg``        The write of calendar entry 0 refused at cycle 1,862.
M033   ``test-cal-cal``        The assertion ``a_grants_apart`` of ``gd_cal_walk``.
M014   ``test-cal-top``        A beat of type 14 on ``gnt`` at cycle 99,613.
M015   ``test-cal-top``        The assertion ``a_own_start_at_period`` of ``gd_out_timing``.
M016   ``test-cal-top``        The assertion ``a_marker_event`` of ``gd_est``.
M018   ``test-cal-top``        The assertion ``a_marker_event`` of ``gd_est``.
M034   ``test-cal-top``        A beat of type 14 on ``gnt`` at cycle 152,738.
M041   ``test-cal-cal``        The assertion ``a_sorted`` of ``gd_cal_order``.
M042   ``test-cal-cal``        The assertion ``a_sorted`` of ``gd_cal_order``.
M043   ``dr4_wake_all``        The assertion ``a_return_listed`` of ``gd_est`` at cycle 466,593.
M046   ``test-alloc-two``      The assertion ``a_no_read_at_clear`` of ``gd_alloc_hist`` in cycle 17 of ``all-fit``.
M011   ``test-out``            The marker of frame 5 at its deadline at cycle 47 differs from the expected beat.
M003   ``weight_sweep``        The map of frame 9 of port 0 differs from the model at beat 0 (257 beats seen, 105 expected).
M004   ``weight_sweep``        The assertion ``a_fetch_nonzero`` of ``gd_est_bitmap`` in cycle 15,429.
M017   ``weight_sweep``        The assertion ``a_marker_event`` of ``gd_est`` in cycle 123,191.
M038   ``eqd_saturate``        ``EQD_FIFO`` read 0x8d900000 where the model gives 0x8d9fffff.
M036   ``reset_window``        Register 0x0168 read 1 where the model gives 0, at cycle 801,271.
M043   ``dr13_window_wakes``   The assertion ``a_return_listed`` of ``gd_est`` in cycle 447,840.
=====  ======================  ===========================================================

M003, M004, M011, M017, M036, M038 and M043 survived ``test-cal-top``, and M003, M004,
M014 and M018 survived ``axil_access``, the shortest top-level test. M011 changes the
marker record of ``gd_out_emit``, which ``test-out`` checks on its own. The other six
need the top level, because ``gd_est``, ``gd_rpt`` and ``gd_qwin`` had no bench of their
own when the targets were chosen. ``weight_sweep``, ``reset_window``, ``eqd_saturate`` and ``dr13_window_wakes`` run on
the two-port harness and kill all six there. M043 survived ``r2_5_sleepers`` on that
harness before ``dr13_window_wakes`` killed it, so no row needs the four-port harness.

The rows that changed were measured on their own, before and after the change, with
``/usr/bin/time -f "%U %S"`` around ``scripts/mutants.py run --ids ID --jobs 1
--build-jobs 2``. The runs before the change used the script, table and proofs of the
previous commit in a copy of the tree that shared the compiler cache. Each time includes
the build and run of the unchanged RTL of the row's bench, which the cache mostly served.
The exception is M003 before the change, whose first run also compiled the four-port
harness of the unchanged RTL from an empty cache (617 s), so it was run again (the value
in the table). The machine was shared with a load of 14 to 18, which lengthens the
wall-clock time but not much the CPU time.

=====  ================================  ==========  ==================================  ==========
Row    Target before                     CPU (s)     Target after                        CPU (s)
=====  ================================  ==========  ==================================  ==========
M003   ``test-top:main_small``           144         ``test-top-two:weight_sweep``       84
M004   ``test-top:main_small``           139         ``test-top-two:weight_sweep``       58
M011   ``test-top:truncation_markers``   160         ``test-out``                        14
M017   ``test-top:axil_access``          155         ``test-top-two:weight_sweep``       79
M036   ``test-top:dr14_commit_window``   159         ``test-top-two:reset_window``       94
M038   ``test-top:eqd_saturate``         441         ``test-top-two:eqd_saturate``       169
M043   ``test-top:dr4_wake_all``         185         ``test-top-two:dr13_window_wakes``  96
M019   ``M019.eqy``                      190         ``M019.eqy``, merged buses          50
M024   ``M024.eqy``                      407         ``M024.eqy``, merged and pinned     175
M025   ``M025.eqy``                      410         ``M025.eqy``, merged and pinned     178
M045   ``M045.eqy``                      190         ``M045.eqy``, merged buses          77
M039   ``M039.eqy``                      965         ``M039.eqy``, merged quick nets     828
=====  ================================  ==========  ==================================  ==========

Over these twelve rows the CPU time went from 3,545 s to 1,902 s.

The proofs spent most of their time on partitions of one bit each and on SAT runs that
could not succeed. M019, M024, M025 and M045 now merge the bit partitions of their wide
buses with the ``merge`` rules of a ``[partition]`` section, which cuts their partitions
from 955 to 1,205 each to 61 (M019), 345 (M024), 326 (M025) and 469 (M045). M024 and
M025 also pin the partitions that hold the sort state to PDR by name. SAT failed on each of them after about 5 s of CPU
time, and PDR then proved all 58 of M024 in 25 s in all. A pinned name that a later RTL
change no longer produces only costs time, because such a partition goes through SAT and
then PDR as before. Each script proves a submodule alone, which is valid because the
module holds the faulty line and is the module that the product instantiates, with the
parameters of the full build, as the title line of each script states.

Other partitions were tried and not kept. One partition for all of ``gd_est_apply``
made M019 take 195 s, because a single SAT run over the whole unit is larger than the sum
of the small ones. The words of the register file of ``gd_cal_order`` merged into one
partition made one SAT run of M024 take more than 100 s of CPU time before it was
stopped. One partition for all of ``gd_qwin_place`` left PDR undecided after 5 minutes of
CPU time and was stopped, and a merge of its wide buses into 101 partitions took 554 s of
CPU time before it was stopped at 76 of them.

M039 needs PDR on every partition, because each one holds the placement state. In the run
before the change, PDR proved 130 of its 242 partitions (the bits of 31 nets) in under a
second each, and the start of each solver run cost more than the proof. The script now
merges those 31 nets into one partition, which leaves 113. The other 112 partitions still
take most of the 828 s, so M039 stays the most expensive row. The merged list comes from
one run, and a net that a later RTL change makes hard to prove makes the merged partition
hard as well. M012 was not changed.

The whole table, run once with ``scripts/mutants.py run --jobs 2 --build-jobs 2`` after
these changes but before the merge of M039, took 2,684 s of CPU time and 1,080 s of
wall-clock time, and it ended with ``mutants: 38 passed, 0 failed`` (30 killed, 6 proved
equivalent, 2 waived). The run built the unchanged RTL of every bench once, as ``make
mutants`` does, and M039 took 475 s of its wall-clock time. The whole table was not run
again after the merge of M039, which took that row from 965 s to 828 s when run alone.
The final CI run before these changes gave ``make mutants`` 4,836 s of CPU time, with
eight rows at a time. The results tables further below are from the runs before these
changes and give the targets of that time.

Each partition of M039 holds both copies of the placement state, so PDR proved again in
every partition that the two copies agree outside the count. The PDR strategy of the
script now runs signal correspondence (``scorr`` of ABC) ahead of PDR (``engine abc scorr;
pdr``). It merges the nets of gold and gate that an induction from the initial state
proves equal, which keeps the result sound, and PDR then proves the rest. The merged
list of nets and the 114 partitions were unchanged by that step.

M024, M025 and M039 were then cut again. Each bus keeps all its bits in one partition
(the ``join`` lines of a ``[collect]`` section), the small partitions of the sort control
of ``gd_cal_order`` are merged into one (``sort_control``) that PDR proves after signal
correspondence, and the register file of ``gd_cal_order`` is proved in groups of up to
four words. M024 went from 345 partitions to 78, M025 from 326 to 75 and M039 from 116
to 17. Each row run alone with ``make mutants-run`` at nice 10 on a lightly loaded
machine took 81, 90 and 213 s of CPU time before and 45, 48 and 107 s after. Groups of
8 or 16 register-file words were slower than groups of four, and one partition for all
128 words took 47 s with signal correspondence and did not finish in 300 s without it.
Each row still ends with eqy's full equivalence result, and each failed when its script
was pointed at a fault near its line that is not equivalent.

The figures below were measured on the shared 8-core machine under a load of 15 to 27,
with ``/usr/bin/time -f "%U %S"`` or the process times that eqy and SymbiYosys print. Each
pair except the first was measured side by side or one run after the other. The load
lengthens the wall-clock time about twofold but changes the CPU time much less.

===========================================  ==========  =========  ==================================================
Run                                          Before (s)  After (s)  How it was measured
===========================================  ==========  =========  ==================================================
M039, ``scorr`` ahead of PDR                 883         408        After: CPU time of ``eqy -j 1`` of the script on the faulty copy. Before: the process time of the row in the final ``.ci/run``.
M039, the 14 partitions that both finished   140         51         Sum of the process times that SymbiYosys printed for each partition, both scripts run side by side.
M039, partition ``covered_q`` alone          11.0        4.6        CPU time of ``sby`` on the partition's script.
Unchanged ``top-tb-two`` in a mutant tree    111         13         CPU time of ``make -j2 top-tb-two`` in a tree made as the script makes it, with the compiler cache of the main tree's build, ``dv`` linked before and copied after. 49 of 70 compiles came from the cache before and 70 of 70 after.
===========================================  ==========  =========  ==================================================

The unchanged script was stopped after 14 of its 114 partitions, because beside the new
one it would have taken about an hour and a half of wall-clock time on the loaded
machine, so its full figure is the one of the CI run. The new script was also run on a
copy whose count load in the wait state is stepped the same way, which does change the
outputs. It failed there, with a counterexample from PDR in 89 of its 114 partitions.

Other changes were measured and not kept. One partition for all of ``gd_qwin_place``
with ``scorr`` ahead of PDR was still open after 3 minutes of CPU time in PDR, with 16
of its outputs timed out, and was stopped. Pairs of buses merged into 34 partitions
took 30 s for the two due buses (22 s apart) and 26 s for the two start buses (46 s
apart), and the run was stopped. ``scorr`` ahead of PDR in the ``fifo-ram`` proof took
149 s of CPU time, against 144 s of process time in the final ``.ci/run``. The harness
files of ``build/top-tb-two`` compiled at ``-O1`` instead of ``-O2`` gave 307.7 s of CPU
time for the build against 307.8 s. The harness of the layout build without link-time
optimization took 237 s against 255 s, which is within the spread of the machine and
would give up the run-time gain of the optimization, so both harnesses are built as
before.

The whole table was then run once with ``make JOBS=2 mutants MUTANT_ARGS="--jobs 2
--build-jobs 1 --timeout 1800"``, with a compiler cache that held the main tree's
``build/top-tb-two`` and ``out-tb``, as the cache of CI does when ``make mutants`` starts.
It took 2,654 s of CPU time and 1,535 s of wall-clock time and ended with ``mutants: 38
passed, 0 failed`` (30 killed, 6 proved equivalent, 2 waived). The time-out was raised to
30 minutes a row for this run alone, because the load about doubled the wall-clock time,
and the longest row (M039) took 423 s. The unchanged RTL of ``build/top-tb-two``
compiled for 6.5 s of Verilator's build time in that run, against 273 s in the final
``.ci/run``, and M039 took 524 s of process time with two eqy jobs. The final ``.ci/run``
gave ``make mutants`` 3,205 s of CPU time on two cores pinned with ``taskset``, so the
two totals were not measured under the same conditions.

The six units built first have 15 rows. M005 was pruned before the table was first
committed, and M008 and M020 left it because their faults did not build (each stepped a
case label of the reciprocal table into a duplicate). The draw now steps the value of a
case line instead. M007 left it when the calendar unit was merged, because its old text no
longer occurs. The same-ONU check that it changed now sums the movement of each ONU in a
record of a RAM addressed by the ONU, so no comparison of ONU numbers is left to carry
its fault. M011 left it at the same merge, when the marker default that it changes was
realigned, and it came back in this release. M013 left it when the report region
replaced the map assembly's last-read flag. The last grant of the dynamic region is now
marked by a comparison with the count of pieces left in ``gd_burst_dyn``, which has no
register and so no reset value for the fault to step. The hint intake has
M021 to M023, the calendar M024 and M025 and the power unit M027 to M029, each from one
draw that was committed before its rows ran. M026, the calendar's third row, made a
comparison constant, which lint rejects, so it did not build and was pruned.

A later draw for ``gd_cfg``, ``gd_out`` and ``gd_cal``, limited with ``--files`` to
``gd_cfg_axil``, ``gd_cfg_marks``, ``gd_cfg_shadow``, ``gd_cfg_tables``, ``gd_cal_walk``
and the files of ``gd_out``, gave M030 to M033 and was committed before its rows ran.
M032 gave the idle state of the map emitter the encoding of another state, which does not
build, so it was pruned, and a second draw for ``gd_out`` gave M034.

Once the window unit was built, a draw for ``gd_burst`` and ``gd_qwin`` gave M035 to M038
and was committed before its rows ran. M037 gave the count state of the window placement
the encoding of another state. Verilator's lint of the faulty copy rejects the
overlapping enumeration value, so the row was moved to ``dv/mutants/pruned.tsv`` by hand
without a run of the script, and a second draw for ``gd_qwin`` gave M039. The old text
of M031 occurs twice in ``gd_cfg_tables``. It already did when M031 was drawn from the
first occurrence, the SLA read of a table read command, and once lines above it moved,
the script of that time no longer found its line. It was pruned, and a draw for
``gd_cfg`` limited to the same four files gave M040.

The five rows that eqy proved equivalent (M012, M019, M024, M025 and M039) then left the
table for ``dv/mutants/pruned.tsv`` to save CI time, because their proofs took 2,288 s of
the 4,670 s of row time in the run of that time. A draw for ``gd_alloc``, ``gd_est``,
``gd_cal`` and ``gd_qwin``, the units that were left short, gave M041 to M045 and was
committed before its rows ran. M045 sets ``HOLD_DATA`` of the park register file of the
allocator item pipeline. The pipeline takes the read data only in the cycle after the
read, when held and unheld data agree, and ``dv/mutants/M045.eqy`` proves the row
equivalent on ``gd_alloc_item``. It was moved out the same way, and a second draw for
``gd_alloc`` gave M046. Each of M041, M042, M043 and M046 was killed by its new target.

M044 sets the ranged flag of the window placement at reset. The first report plan that the
placement takes clears the flag, and the gather of ``gd_est``, its only reader, starts
only once the placement is ready after such a plan, so by reasoning the fault cannot
reach an output. No eqy script proves it, because the proof would need ``gd_qwin``,
``gd_alloc`` and ``gd_est`` together. It survived ``reset_window``, which resets the block
in mid-traffic with a window open, and ``ranged_onu_n1``, and it was moved out of the
table without a proof.

None of the nine rows that left in these ways (M011, M012, M019, M024, M025, M031, M039,
M044 and M045) left by the rule of the table, because each fault builds and each line is
still in the design, so all nine came back in this release with their own ids and
faults. M011 keeps its old text, which matches the realigned statement under the
spacing rule above. M031 carries line 321, the SLA read from which it was drawn, and the
other occurrence, at line 326, is the SLA read for a calendar entry. The six proved rows
run their eqy scripts again in ``make mutants``. M044 survived ``reset_window`` again in
this release and is waived, with the waiver that M010 freed (see below). The
rows drawn in place of rows that left (M034, M039, M040 and M041 to M046) stay, because
the table only grows. ``gd_cfg``, ``gd_out``, ``gd_est`` and ``gd_qwin`` therefore have
four rows, ``gd_alloc`` and ``gd_cal`` five, and the table 38 before the six rows of
*Rows for frame tags and dropped maps* below were added. No row's fault text has
been rewritten since it was drawn. The line numbers of M003, M012, M014, M027 to M030,
M035, M036 and M039 were moved with their lines.

The rows that left because their faults did not build were checked again on the RTL of
this release. Each of M008, M020, M026, M032 and M037 was put into a copy of the RTL,
which was then linted with Verilator ``-Wall`` on the full build, as every bench build
does. Each copy still fails (``CASEOVERLAP`` for M008 and M020, ``CMPCONST`` for M026 and
an overlapping enumeration value for M032 and M037), and the unchanged copy passes, so
the five stay in ``dv/mutants/pruned.tsv`` with M007 and M013. This check is a lint run
outside the script, not a run of ``make mutants``.

The results below are from six runs on the RTL of this release before the third review
of the RTL, on the shared 8-core machine while other jobs kept its load between 14 and 34.
A row's time includes the build of its faulty copy, and for the first row of each bench in
a run also the build and run of the unchanged RTL, so the times are longer than on an idle
machine. The six runs together are not one ``make mutants`` over all 38 rows. The whole
table ran in the two runs described above and in the ``make mutants`` of the ``.ci/run``
of release 1.0 on the final RTL, whose result *Measured results* in the README gives.

1. ``scripts/mutants.py run --ids M012 M019 M024 M025 M039 M045 --jobs 2 --build-jobs 1``
   took 1,213 s, and eqy, with two jobs a row, proved all six rows equivalent.
2. ``scripts/mutants.py run --ids M011 M031 M044 --jobs 1 --build-jobs 2`` took 1,690 s.
   ``truncation_markers`` killed M011, and ``axil_access`` killed M031 in 475 s before the
   row moved to ``test-cal-cfg``. M044 survived ``reset_window`` and was printed as
   survived, listed in the known issues.
3. ``make -j2 mutants MUTANT_ARGS="--ids M001 M002 M009 M021 M022 M023 M027 M028 M029 M030
   M031 M033 M035 M040 M041 M042 M046 --jobs 2 --build-jobs 1"`` ran the rows of the unit
   benches with the final configuration bench. It took 689 s and killed all 17 rows.
4. ``scripts/mutants.py run --ids M003 M004 M017 M036 M038 M043 --jobs 1 --build-jobs 2``
   ran the rows of the full top-level harness. It was stopped after 31 minutes, when
   M003, M004, M017 and M036 were killed and M038 and M043 had not run.
5. ``scripts/mutants.py run --ids M006 M010 M014 M015 M016 M018 M034 --jobs 1
   --build-jobs 2`` ran the rows of the one-port top level, with M006 and M010 then
   waived. It took 1,185 s and killed the other five rows.
6. ``scripts/mutants.py run --ids M010 --target test-alloc-two --jobs 1 --build-jobs 1``
   took 196 s and killed M010, which then took that target. M044 became the second waived
   row after runs 1 to 5.

A row marked R in the run column was not run in these six runs. Its result and time are
those of an earlier ``.ci/run`` of this release (for M043, of the run of its own draw), on
the same RTL with the same target and bench.

=====  ========  =======  ==========  ========  ===  =============================================
Row    Unit      Class    Result      Time (s)  Run  Target
=====  ========  =======  ==========  ========  ===  =============================================
M001   gd_cfg    control  killed      59        3    ``test-cal-cfg``
M002   gd_alloc  control  killed      164       3    ``test-alloc-two``
M003   gd_est    data     killed      968       4    ``main_small``
M004   gd_est    control  killed      270       4    ``main_small``
M006   gd_burst  data     waived      0         -    none, see below
M009   gd_burst  data     killed      371       3    ``test-burst-small``
M010   gd_alloc  control  killed      196       6    ``test-alloc-two``
M011   gd_out    data     killed      668       2    ``truncation_markers``
M012   gd_alloc  data     equivalent  13        1    ``equivalent:dv/mutants/M012.eqy``
M014   gd_out    data     killed      501       5    ``test-cal-top``
M015   gd_out    control  killed      203       5    ``test-cal-top``
M016   gd_rpt    control  killed      197       5    ``test-cal-top``
M017   gd_rpt    data     killed      212       4    ``axil_access``
M018   gd_rpt    control  killed      142       5    ``test-cal-top``
M019   gd_est    data     equivalent  154       1    ``equivalent:dv/mutants/M019.eqy``
M021   gd_hint   control  killed      67        3    ``test-hint-four``
M022   gd_hint   data     killed      28        3    ``test-hint-four``
M023   gd_hint   data     killed      32        3    ``test-hint-four``
M024   gd_cal    control  equivalent  325       1    ``equivalent:dv/mutants/M024.eqy``
M025   gd_cal    data     equivalent  340       1    ``equivalent:dv/mutants/M025.eqy``
M027   gd_pwr    data     killed      63        3    ``test-pwr``
M028   gd_pwr    control  killed      32        3    ``test-pwr``
M029   gd_pwr    control  killed      34        3    ``test-pwr``
M030   gd_cfg    control  killed      37        3    ``test-cal-cfg``
M031   gd_cfg    data     killed      41        3    ``test-cal-cfg``
M033   gd_cal    control  killed      65        3    ``test-cal-cal``
M034   gd_out    data     killed      140       5    ``test-cal-top``
M035   gd_burst  control  killed      112       3    ``test-burst-small``
M036   gd_qwin   control  killed      263       4    ``dr14_commit_window``
M038   gd_qwin   data     killed      415       R    ``eqd_saturate``
M039   gd_qwin   data     equivalent  874       1    ``equivalent:dv/mutants/M039.eqy``
M040   gd_cfg    data     killed      40        3    ``test-cal-cfg``
M041   gd_cal    data     killed      35        3    ``test-cal-cal``
M042   gd_cal    control  killed      33        3    ``test-cal-cal``
M043   gd_est    data     killed      270       R    ``dr4_wake_all``
M044   gd_qwin   data     waived      0         -    none, see above
M045   gd_alloc  data     equivalent  219       1    ``equivalent:dv/mutants/M045.eqy``
M046   gd_alloc  data     killed      86        3    ``test-alloc-two``
=====  ========  =======  ==========  ========  ===  =============================================

The four rows of the later draw ran on their own with ``scripts/mutants.py run --ids M030
M031 M033 M034 --jobs 2 --build-jobs 1``, which took 993 s, and all four were killed. They
ran on the RTL of this release without the package change for quiet windows, because the
top-level harness and ``test-cal`` do not build with that change until ``gd_cfg_port`` and
``gd_cal_walk`` take up its new port settings. None of the four lines differs between the
two.

=====  ========  =======  ==========  ========  ===========================================
Row    Unit      Class    Result      Time (s)  Caught by
=====  ========  =======  ==========  ========  ===========================================
M030   gd_cfg    control  killed      347       ``test-cal``
M031   gd_cfg    data     killed      956       ``axil_access``
M033   gd_cal    control  killed      156       ``test-cal``
M034   gd_out    data     killed      489       ``frame_timing``
=====  ========  =======  ==========  ========  ===========================================

M030 leaves the write response of the register port low, and the configuration bench of
``test-cal`` stops at cycle 5,068 with no write response. M033 inverts the issue condition
of the calendar walk and trips the assertion ``a_grants_apart`` of ``gd_cal_walk``. M034
loads the count of frames left in a cycle two too high, and in ``frame_timing`` the map of
frame 2 of port 0 is not complete at its deadline. M031 clears the SLA access flag of the
table unit. It survived ``test-cal``, and it also survived ``sla_write_held``, which was
written for it. In that test the write during the copy was held for 303 cycles against 142
outside a copy, and every map matched the model. ``axil_access`` kills it, because an SLA
entry read back through ``TBL_DATA`` holds other data than the entry written. The
configuration bench of ``test-cal-cfg`` now reads every entry of the three tables back
after its last round and compares it with the words written, which kills M031 there. The
reads come only after the last round, because a read command clears the table unit's
relevance flag of the last write. Reads inside the rounds let M001 survive, since its
kill needs a shadow register write that follows a table write.

The rows of the draws for ``gd_burst``, ``gd_qwin`` and ``gd_cfg`` ran with
``scripts/mutants.py run --ids`` on the RTL of this release. The first run took M035,
M036, M038 and M039, two rows at a time with one compile job each, in 2,062 s. M035
counted as ``no-bench`` in it, because the burst bench did not link the window model
that the reference model now calls, and it ran again on its own once the bench linked
it. M038 survived ``ranging_traffic`` in 1,342 s and ran again on its own against
``eqd_saturate``, which was written for it, with two compile jobs. M040 ran on its own
with two compile jobs. A row's time includes the build of its faulty copy and, for the
first row of each bench in a run, also the build and run of the unchanged RTL.

=====  ========  =======  ==========  ========  ===========================================
Row    Unit      Class    Result      Time (s)  Caught by
=====  ========  =======  ==========  ========  ===========================================
M035   gd_burst  control  killed      172       ``test-burst-small``
M036   gd_qwin   control  killed      1,244     ``dr14_commit_window``
M038   gd_qwin   data     killed      1,031     ``eqd_saturate``
M039   gd_qwin   data     equivalent            see below
M040   gd_cfg    data     killed      252       ``test-cal``
=====  ========  =======  ==========  ========  ===========================================

M035 inverts the empty-count test of the burst assembly, and the assertion
``a_entry_frame`` of ``gd_burst_dyn`` fails in the first job of ``single_onu``. M036 sets
the moved-window event of the placement where the RTL clears it, and ``CNT_WIN_MOVED`` of
port 0 reads 1 where the model gives 0. M038 changes a value of the new equalization
delay from all ones to zero. In ``ranging_traffic`` port 0 got 4 results of the largest
or smallest offset. Each ONU's delay starts from 0 after reset, so one result of the
largest offset takes it only to 524,287, and a delay passes the upper end of its range
only after two such results with no smaller one between them. In the third round of
``eqd_saturate`` ``EQD_FIFO`` shows delays of 0 where the model holds 1,048,575.
M040 clears ``cal_ok`` of the table unit where the RTL sets it, and the configuration
bench of ``test-cal`` fails at cycle 1,862 because the write of calendar entry 0 is
refused.

M039 sets the reset value of ``count_k_q`` of the window placement to all ones. It
survived ``uc5_windows``, in which 41 windows opened on the four ports, 5 of them moved,
17 were skipped, and all 64 maps matched the model. The count is loaded with 0 in the
cycle that leaves the wait state, and only the count state reads it, so the fault cannot
reach an output. ``dv/mutants/M039.eqy`` proves it equivalent. It keeps the count, the
placement state and the nets decoded from that state unmatched, so that every partition
holds the whole state machine, and PDR proves all 469 partitions (6.5 minutes with three
eqy jobs, 1,001 s of process time). Two earlier scripts failed. One matched the decoded
nets, which then entered the state machine's partitions as free inputs, and one left
every internal signal unmatched, which made PDR run on the whole unit for each output bit
and was stopped. The same script run against the count's load in the wait state stepped
the same way, which does change the outputs, fails on 88 of its 469 partitions.

M021 and M023 fail the reason check of ``test-hint-four``, and M023 five more of its
tests. M022, the default of the drop reason, trips the assertion ``a_one_outcome`` of
``gd_hint`` in cycle 16, before the bench's own checks see a wrong reason.

M001, M007 and M011 survived the first run of the whole top-level group. They changed
the calendar check at commit and the marker that closes a map which never started, and no
test reached either. ``calendar_check`` (a commit refused for reason 2 when a 1,000-word
fixed-interval alloc sits ahead of another of the same ONU, and applied when the second
alloc belongs to another ONU) and ``truncation_markers`` (a framer that holds ``tready``
low across two deadlines) were added to ``make test`` and killed them then. M001 now
survives ``calendar_check`` and goes to ``test-cal-cfg``, as the results above state.

Two rows are waived, the most allowed, and *Known issues* in the README lists both. M006
sets the payload flag of the cut size unit of the packer while the unit takes no request.
The flag then travels down the seven-stage size pipeline beside an invalid request, and
the packer reads a result only with its valid bit, seven cycles after a request it made
itself, so no output changes. An eqy proof on the packer with four allocs passed the base
case to depth 10, but its induction step failed with a counterexample that was not
analysed and may come from an unreachable state. A second run at the default parameters
left the cut size unit, its result nets and the piece sizes unmatched and gave PDR the
partitions that SAT could not prove. SAT proved 1,446 of its 1,460 partitions and PDR 3
more, and PDR had not decided the fourth after 34 minutes when the run was stopped, so 11
stay open. In this release a third script read the packer with four allocs through a
wrapper that shows the map entry only with its write, as the map RAM takes it, because
the trim field of the entry follows the size result in every cycle. It left the cut size
unit and the nets that read its result unmatched. SAT with induction of depth 10 proved
1,931 of its 1,943 partitions. The 12 that read the size result failed their induction
step, because the result valid bit feeds the packer's next request, so an induction that
starts from two unequal valid chains keeps them unequal. PDR had not decided the first two
of the 12 after 8 minutes on the shared machine when the run was stopped, and the script
was not kept. M044, the other waived row, is described above.

M010 was waived until this release. It sets the stage-15 valid bit of the allocator's item
pipeline at reset, which sends one item with the pipeline's old contents into the gather
in the first cycle after reset. The gather clear at the start of the first job removes
the item from the sums, which is why the row was waived. The item is also stored in the
work list when its old work bit is set, though. The bench of ``test-alloc-two`` starts
every register without a reset from random values, and the stored item trips the
assertion ``a_lane_parity`` of ``gd_alloc_gather`` in cycle 10 of each of its tests,
because the item's index has the parity of the other lane. ``scripts/mutants.py run --ids
M010 --target test-alloc-two`` killed it in 196 s, and ``test-alloc-two`` is now its
target.

The proofs use the SAT strategy of eqy, and SymbiYosys with Bitwuzla or with the PDR
engine of ABC. M012 (the reset value of the running weight sum of the level scan) is
proved on ``gd_alloc_scan``, which the allocator instantiates without parameters. Every
scan loads the sum at its start, and the valid chain that adds to the sum stays low from
reset until a start. The script leaves the sum, the issue flag and the first two valid
stages unmatched, so that one partition holds the sum and the chain, and PDR proves that
partition with no bound on the wait for a start. Induction of a fixed depth could not,
which is why M012 was waived before. The same script fails when the faulty copy also
resets the issue flag or the second valid stage to 1, so the proof rests on the chain.
M019 (the default
value of a temporary of the est record apply stage) is proved on that module.

M024 and M025 set the reset values of two flags of the calendar sort in ``gd_cal_order``,
the run start flag and the fill side flag, and no test of ``test-cal`` catches them. Both
are proved on ``gd_cal_order``, which ``gd_cal`` instantiates without parameters. Each
script leaves the changed flag and the sort state unmatched, together with the registers
whose partitions PDR found unequal while the flag stood alone (the right-run freshness
flag for M024, the two run heads for M025), so that one partition holds the flag and the
sort control. PDR proves the partitions that SAT leaves open with no bound on the wait
for the first copy. As a control, each script was run on a copy that also resets the
calendar region register to all ones, and PDR found that register's partition unequal,
as it must.

Rows for frame tags and dropped maps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No drawn row reached the frame tag checks of ``gd_burst``, the drop of a map on its tag
or the marker that such a map leaves in ``gd_out``. M047 to M052 were written by hand for
these lines and committed before they ran, which gives ``gd_burst`` seven rows,
``gd_out`` six and the table 44. Each row takes the shortest bench that drops maps on
their tags. ``test-burst-small`` runs ``frame_tags``, ``held_output`` and
``windows_held`` with the rest of the small burst bench, and ``test-out`` checks the
marker of a map dropped before and after its deadline.

=====  ======================  ====  ===========================================================  ====================  ======
Row    File                    Line  Fault                                                        Target                Result
=====  ======================  ====  ===========================================================  ====================  ======
M047   ``gd_burst_tag.sv``     45    A list of an earlier frame is judged to be ahead of the map  ``test-burst-small``  killed
                                     (``!step[FrameTagW-1]`` left out of ``cal_new_o``).
M048   ``gd_burst_tag.sv``     57    The stale flag of a list is followed on the wrong beats      ``test-burst-small``  killed
                                     (``if (first_q)`` inverted), so only the first beat of a
                                     list of an earlier frame is dropped.
M049   ``gd_burst_asm.sv``     448   The map is dropped only on the awake mismatch of an earlier  ``test-burst-small``  killed
                                     beat (``!awake_match`` left out), so a map whose list holds
                                     only its end beat is kept.
M050   ``gd_burst_asm.sv``     456   A dropped map does not skip its pieces in the map RAM        ``test-burst-small``  killed
                                     (``map_skip_o`` 0 in the drop state).
M051   ``gd_out_emit.sv``      148   A dropped-map marker is also sent as a map header            ``test-out``          killed
                                     (``~in_dropped`` left out of ``header_send``).
M052   ``gd_out_emit.sv``      172   The dropped flag is never set, so the frame of a dropped     ``test-out``          killed
                                     map is owed at its deadline.
=====  ======================  ====  ===========================================================  ====================  ======

Each row was run alone with ``make mutants-run MUTANT_ARGS="--ids ID --jobs 1
--build-jobs 2"`` at nice 10 on the shared 8-core machine, and then the six together in
one such run, which built and ran each baseline once. The CPU times below are those that
the runner printed for the row, which cover the build of the faulty copy and its test but
not the baseline. The unchanged ``test-burst-small`` took 33 to 36 s of CPU time in each
run and ``test-out`` under 1 s, and ccache served the baseline builds.

====  ==============  =================  ========================================================================================================================================================
Row   Alone, CPU (s)  Together, CPU (s)  What caught it
====  ==============  =================  ========================================================================================================================================================
M047  42              37                 ``frame_tags``: the maps of frames 6 and 7 came as markers where the model has their headers, with 123 errors in the test.
M048  43              38                 ``frame_tags``: the assertion ``a_cal_tag`` of ``gd_burst_tag`` on the second beat of the list of an earlier frame.
M049  31              20                 ``held_output``: the map of frame 4, which the bench expects dropped, sent its burst bits, and the assertion ``a_awake_tag`` of ``gd_burst_tag`` failed.
M050  19              20                 ``held_output``: the input contract ``c_piece_apart`` of the burst assembly, after the dropped maps of frames 3 and 4 left their pieces in the map RAM.
M051  1               0                  The assertion ``a_dropped_not_sent`` of ``gd_out_emit`` on the marker of frame 5.
M052  1               0                  The assertion ``a_owed_in_order`` of ``gd_out_emit`` when the header of frame 6 met the owed frame 5.
====  ==============  =================  ========================================================================================================================================================

The run of the six took 156 s of CPU time and 156 s of wall-clock time, baselines
included, and ended with ``mutants: 6 passed, 0 failed``. The runner prints whole
seconds, so the rows of ``test-out`` show 0 or 1. No row needed a new test case. The
whole table of 44 rows ran in the ``make mutants`` of the ``.ci/run`` of release 1.0 on
the final RTL, whose result *Measured results* in the README gives. The old text of M050 also occurs
at line 427, the skip of a map whose snapshot can no longer come, so the line number of
M050 must follow its line. The same holds for M039, whose old text is at lines 179 and 182
of ``gd_qwin_place.sv``, and for M031 (see above).

``frame_tags`` offers lists one frame behind or ahead of their map only (``d`` of 15 and
1 in *Frame tags* of *Gerygone-DBA units*), so no test checks where the tag range is
split between a list of an earlier frame and one of a later frame. By reasoning, a fault
that moves that split by a few frames would survive ``test-burst``, and no row tries one.

Rows for the changes since release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL changed after release 1.0 for the frame spacing and the deadline guard, the skip of
a late job, the calendar bit rule with its count RAM and the record hold after a
renumbering. No row was on the new lines, so M053 to M061 were drawn with the command
below and committed before they ran.

.. code-block:: sh

   python3 scripts/mutants.py draw --units gd_out gd_alloc gd_est gd_burst gd_cfg --since 4049733 --count 2

``gd_cfg`` got one new row, because M031 already sits on a changed line (the SLA access of
the table unit now also reads the old entry on a write). The table now has 53 rows, 25 of
them control. ``gd_burst`` has nine, ``gd_out`` eight, ``gd_alloc`` seven, ``gd_est`` six,
``gd_cfg`` and ``gd_cal`` five, ``gd_qwin`` four, and ``gd_rpt``, ``gd_hint`` and
``gd_pwr`` three each.

Each row was run alone with ``scripts/mutants.py run --ids ID --jobs 1 --build-jobs 2
--target T``, first against the narrowest bench that should catch it, at nice 10 on the
shared 8-core machine while layouts ran. The time is the row's wall-clock time as the
runner printed it. It includes the build of the faulty copy and, because each row ran on
its own, the build and run of the unchanged RTL, which ccache mostly served.

====  =================  ====  =======  ==============  =======================================  ========  =================================================================================================================================================
Row   File               Line  Class    Operator        Target                                   Time (s)  What caught it
====  =================  ====  =======  ==============  =======================================  ========  =================================================================================================================================================
M053  ``gd_cfg_tables``  188   control  ``eq-swap``     ``test-cal-cfg``                         22        The assertion ``a_count_holds_old_entry`` of ``gd_cfg_tables`` after round 1.
M055  ``gd_alloc_jobq``  63    control  ``rel-swap``    ``test-alloc-two``                       28        The assertion ``a_head_when_valid`` of ``gd_alloc_jobq`` in ``all-fit``.
M056  ``gd_burst``       200   control  ``eq-swap``     ``test-burst-small``                     79        The assertion ``a_job_expected`` of ``gd_burst_link`` in ``single_onu``.
M057  ``gd_alloc_jobq``  65    data     ``const-step``  ``test-alloc-full``                      42        The assertion ``a_one_head`` of ``gd_alloc_jobq`` in ``queue``.
M058  ``gd_est``         191   data     ``add-sub``     ``test-top-two:snapshot_near_deadline``  59        The assertion ``a_cancel_waits`` of ``gd_est`` at cycle 173,503, see below.
M059  ``gd_est``         182   control  ``and-or``      ``test-cal-top``                         28        A beat of type 14 on ``gnt`` at cycle 99,609.
M061  ``gd_burst``       256   data     ``const-step``  ``test-burst-small``                     99        In ``late_jobs`` a write-back that differs from the model after the late job 1.
M062  ``gd_out_timing``  186   data     ``const-step``  ``test-out``                             42        No re-lock pulse at the late edge ``T + 2`` after an own start (cycle 80,113), against the reference.
M063  ``gd_out_timing``  206   control  ``and-or``      ``test-out``                             42        A frame start and a deadline in cycle 104 that the reference does not give, in the case of a late edge ``T + 2`` after an own start.
====  =================  ====  =======  ==============  =======================================  ========  =================================================================================================================================================

M054 and M060 sat on lines of the frame spacing, which the held start replaced, so their
lines are gone and ``scripts/mutants.py prune`` moved them to ``dv/mutants/pruned.tsv``.
The changed lines of ``gd_out_timing`` then got two rows of their own, drawn and
committed before they ran, with their target set to ``test-out``:

.. code-block:: sh

   python3 scripts/mutants.py draw --units gd_out --files rtl/out/gd_out_timing.sv --since b071490 --count 2

They ran together with ``scripts/mutants.py run --ids M054 M060 M062 M063 --jobs 2
--build-jobs 1``, which gave ``line-gone`` for M054 and M060. The table has 53 rows.

M057 survived ``test-alloc-two`` (11 s), whose two ports never hold two jobs that were
queued in different cycles, so it runs on the four-port bench of ``test-alloc-full``.

M058 survived ``test-top-two:deadline_guard_t15`` (86 s). It changes the count of the
waiting snapshot events whose jobs are late, which changes only when a job is judged late
while its snapshot event still waits in ``gd_est``. ``snapshot_near_deadline`` was written
for it. Late offsets alone make every job late but leave ``gd_est`` the time to take the
marker before the deadline, so the test also sends 16 records for one alloc just before
each snapshot at a late offset. They wait for each other in ``gd_est``, the marker waits
behind them, and the assertion
``a_cancel_waits`` of ``gd_est`` kills M058 at cycle 173,503, at the first boundary at
2 cycles below the deadline count.

``snapshot_at_deadline`` commits a ``SNAPSHOT`` offset at the deadline count. *Frame
timing* then moves the deadline to the cycle after the snapshot, which is the cycle in
which ``gd_alloc`` posts the boundary's job. On the RTL before the fix of RV-29 (*Design
review*) the job was not judged late there, and the assertion ``a_job_in_cycle`` of
``gd_alloc`` stopped the test at the first boundary at that offset.

The nine rows then ran together with their own targets in ``scripts/mutants.py run --ids
M053 M054 M055 M056 M057 M058 M059 M060 M061 --jobs 1 --build-jobs 2``, which built and ran
each baseline once. It took 263 s of wall-clock time and 263 s of CPU time, baselines
included, and ended with ``mutants: 9 passed, 0 failed`` (9 killed). The rows took 2 to
61 s each and 116 s of CPU time together, so they add about two minutes of CPU time to
``make mutants``, and the two new top-level tests about 30 s to ``make test``. The whole
table of 53 rows runs in ``make mutants``, whose result *Measured results* in the README
gives.

Rows for the late-job rule
~~~~~~~~~~~~~~~~~~~~~~~~~~

``gd_top`` raises the late check of ``gd_alloc`` at every snapshot of a port and, at
N = 1, at its deadline, and holds a skip inside a cycle until the next boundary.
``gd_out_emit`` sets ``no_job`` for a deadline in the cycle after a boundary, and
``gd_est`` holds a record of the newest cycle's frames until a late job's write-backs
have landed. ``gd_top`` joined the units of the draw. Rows were drawn on the changed lines
with ``--since 069a744``, one command per unit and file, as below for ``gd_out``.

.. code-block:: sh

   python3 scripts/mutants.py draw --units gd_out --files rtl/out/gd_out_emit.sv --since 069a744 --count 1

M064 and M065 sat on the deadline counter of an earlier form of the ``gd_top`` change,
and M067 on an earlier form of the ``gd_est`` hold. Their lines are gone, so they left the
table for ``pruned.tsv``. Each row was committed before it ran and then given a single
test as its target. M068 survived ``test-top-two:short_lock_2000_n4``, where every map is
missed, so a skip and a job that ran look alike, and ``truncation_markers_n4`` was written
for it.

====  ===============  ====  =======  ==============  =======================================  ======================================================================================
Row   File             Line  Class    Operator        Target                                   What catches it
====  ===============  ====  =======  ==============  =======================================  ======================================================================================
M066  ``gd_out_emit``  197   data     ``and-or``      ``test-out``                             The ``gd_out_emit`` bench: markers with ``no_job = 0`` where the job waits and where the cycle is skipped.
M068  ``gd_top``       402   control  ``and-or``      ``test-top-two:truncation_markers_n4``   Markers with ``no_job = 1`` for maps that the stalled framer missed after the second snapshot of a cycle whose job ran.
M069  ``gd_top``       399   data     ``const-step``  ``test-top-two:truncation_markers_n4``   The same, with the skip held from the first boundary on.
M070  ``gd_est``       882   control  ``and-or``      ``test-top:late_start_n2``               Records held until a write-back, also after a job that was skipped.
====  ===============  ====  =======  ==============  =======================================  ======================================================================================

The kills are those of the ``make mutants`` run in ``.ci/run`` that *Measured results* in
the README gives. The table has 57 rows.
