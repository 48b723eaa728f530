Gerygone-DBA units
==================

The block is split into one configuration unit, one shared allocator, and a set of
units per port. Each port has its own frame timing and emission (``gd_out``), record
ingest (``gd_rpt``), demand estimation (``gd_est``), calendar (``gd_cal``) and burst
builder (``gd_burst``) and power states (``gd_pwr``). One hint intake (``gd_hint``)
and one wake intake serve every port, and each port has a window unit (``gd_qwin``).
Every type named here is declared in
``gd_pkg``, and ``gd_top`` connects the units by these names.

.. code-block:: text

   AXI4-Lite --> gd_cfg --(port_cfg, commit copies)--> every port
   rpt[p] --> gd_rpt[p] --> gd_est[p] --(gather items)--> gd_alloc --(grant records)--> gd_burst[p] --> gd_out[p] --> gnt[p]
                               ^                                                            |
                               +----------------(history and credit write-back)------------+
   frame_sync[p] --> gd_out[p] --(frame events)--> every unit of port p and gd_alloc

Every stream between units is valid/ready. A beat moves in a cycle in which both are
high, the payload is stable while valid is high and ready is low, and valid does not
fall before the beat moves. Pulses last one cycle.

Storage wrappers
----------------

Every RAM of the block sits behind ``gd_ram_1rw`` or ``gd_ram_1r1w``. *Memory macros* in
*Gerygone-DBA implementation* says which arrays are held in macros. A RAM wrapper holds
its read data until the next read, in its flip-flop and its macro form alike. A reader
that takes the data in the cycle after the read can clear ``HOLD_DATA``, which saves the
hold register. A ``gd_fifo`` held in a macro keeps a two-entry output buffer in
flip-flops in front of its register file, so its head appears in the same cycles as that
of the flip-flop FIFO.

Frame events
------------

``gd_out`` drives one ``frame_evt_t`` per port. Its four flags are pulses.

=================  ==================================================================
Field              Meaning
=================  ==================================================================
``frame_start``    A new frame starts in this cycle.
``snapshot``       The snapshot of the port's map frame, once per frame.
``boundary``       Set with ``snapshot`` when this snapshot starts a DBA cycle.
``deadline``       The deadline of the map of ``map_frame``.
``map_frame``      Frame closed by the last snapshot, valid from the snapshot cycle on.
``epoch``          Snapshots since reset, valid from the snapshot cycle on. A ``FRAME_NUM`` write does not change it.
``cycle_count``    Boundaries before the last one, valid from the boundary cycle on.
=================  ==================================================================

The frame tag of a snapshot (``frame_tag_t``) is bits 3:0 of ``epoch`` from its
snapshot cycle on. A ``FRAME_NUM`` write does not change it, so units that pair data by
frame compare tags rather than frame numbers.

When a commit applies at a boundary in cycle t, ``gd_cfg`` changes ``port_cfg`` in
cycle t + 1. A unit that needs the new cycle's settings reads them from cycle t + 1 on.
``gd_out`` reloads its frames-left count from ``port_cfg.cycle_len`` in cycle t + 1.

gd_cfg
------

``gd_cfg`` holds the registers, the shadow SLA and ONU tables in single-port RAM, the
shadow calendar in a 1R1W RAM, the written-entry marks, the commit logic and the interrupt
status. It drives the active port configuration ``port_cfg_o`` and, per port, the copy
streams ``sla_copy_o``, ``onu_copy_o`` and ``cal_copy_o``. At every boundary pulse it
sends the marked entries of the port when a commit applies, and then a ``copy_done_o``
pulse, which it sends at every boundary even when nothing was copied. Every boundary gets
exactly one pulse. The pulse of a boundary that comes while a copy of the port runs is sent
once that copy has ended, so the pulses keep the order of the boundaries, and no two pulses
come in consecutive cycles. The owed pulses of a port are counted in 2 bits, so a fourth
such boundary during one copy would lose a pulse, which ``a_done_owed_room`` reports in
simulation. Owed pulses that are still being sent when a later boundary applies a commit
follow the copies of that commit.

When a commit applies at a boundary in cycle t, ``cal_copy_start_o`` pulses in cycle
t + 1. Once the marked entries have been sent, ``gd_cfg`` sends all 64 calendar entries
of the port on ``cal_copy_o`` in index order, one ``cal_copy_t`` per beat, and then
pulses ``cal_copy_done_o``. Each beat carries the entry's ``used`` bit and class as
*Calendar* in *Gerygone-DBA interface specification* defines them, and the fields that
place it, from the shadow state as it stands at the boundary. The ``copy_done_o`` pulse
of that boundary follows the calendar copy. Table commands of the port are held until
both copies have ended.

The commit check of a port runs whenever its shadow calendar, SLA or ONU table or
profiles change. It reads the 64 calendar entries one after another, sums the calendar
region, and keeps per ONU the start movement words of its periodic entries. Reason 2
fails when, for some ONU, the sum over its periodic entries less the last one in slot
order exceeds 256, which is the same as the rule on every periodic entry.

Each port counts, per ONU, the valid shadow SLA entries that name the ONU, in a RAM of
``NUM_ONUS`` counts (``gd_cfg_count``) that its own sweep clears after reset. A ``TBL_CMD``
write of an SLA entry reads the old entry beside the ONU entry of the new one, and
reads the counts of both ONUs before its response. When the entry is stored, it leaves
the count of the old entry's ONU and joins that of the new one, and when both change,
the second count is written in the cycle after the store, before the table unit takes
its next command. An ONU write that changes the calendar bit is refused while the count
of its ONU is not zero. Only the table commands use the counts, one command at a time,
so table reads, the commit check and the commit copies never meet a count that is being
changed.

A ``TBL_CMD`` write that can change the check of its port, a calendar write or a write
to a port with a valid calendar entry, runs the check with the new entry read in place
of the shadow entry, and its response waits for that check. The entry is stored in the
cycle in which the response is valid. When a boundary of the port falls in that cycle,
the entry is stored after the copies of that boundary, so that it goes to the next
commit, and a write to ``TBL_SEL``, ``TBL_DATA0`` to ``TBL_DATA3`` or ``TBL_CMD`` waits
until it is stored. A write to a shadow port register is stored in the same way, in
the cycle in which its response is valid. A profile write that waits for the check is
read by the check from a pending register until then. A profile write waits for the check
when its port has a valid calendar entry, stored or in a calendar write that waits for its
store. The port keeps the check result
of its shadow state as answered writes have made it. While a command or a register
write waits for its check or its store, the commit of a boundary is judged by that kept
result, and it is applied or refused at that boundary.

``sla_copy_t.recip`` is
``floor(2^17 / weight)`` from a constant table. ``REPORT`` [15:8] is carried in
``port_cfg_t.window_words``, and a write that sets it to 0 gets SLVERR like the other
range checks of the port registers. A ``FRAME_NUM`` write gives a
``frame_load_o`` pulse with ``frame_load_value_o`` in the cycle in which its write
response is first valid, and ``gd_out`` decides when the number is taken. ``STATUS``
[17] reads ``frame_pending_i``, the pending register of ``gd_out``. Each bit of
``port_evt_i`` is a pulse that sets its status bit and increments its counter by one. A ``PWR_CMD`` write
gives a ``pwr_cmd_o`` pulse to the port's ``gd_pwr`` in the cycle before its write
response is valid, and ``PWR_STATE`` reads ``pwr_status_i`` of the selected ONU. A read
of ``PWR_STATE`` is held before it starts while ``pwr_status_valid_i`` of its port is
low.
A ``RANGE_CMD`` write that is queued gives a ``range_cmd_valid_o`` pulse in the cycle in
which its write response is first valid. When the hold of ``RANGE_CMD`` writes described
below covers that cycle, the request waits in a register of the port until the hold ends,
so that a request answered in the boundary cycle reaches the queue after the window
placement of that boundary. Further ``RANGE_CMD`` writes of the port are held while a
request waits, so that the queue-full check counts it. A write gets SLVERR
for an ONU at or above ``NUM_ONUS``, then for an ONU whose bit of ``cal_onus_o`` is set,
which counts as a refusal, and then when ``range_full_i`` is high. ``cal_onus_o`` holds
one bit per ONU of each port, set for every ONU with a used entry of the active
calendar. It is cleared by ``cal_copy_start_o`` and rebuilt from the ``used`` bit and ONU
of every beat of the calendar copy, and ``cal_onus_valid_o`` is low from
``cal_copy_start_o`` until ``cal_copy_done_o``. The set is kept in flip-flops,
``NUM_ONUS`` per port (1,024 for the four ports at full size), and the refusal adds a ``NUM_ONUS``-to-1
multiplexer to the write path of ``gd_cfg_port`` and another to the window placement of
``gd_qwin``. A ``RANGE_CMD`` write of a port is held before it starts, from
the port's boundary cycle until its calendar copy has ended, or for two cycles when no
commit applies, and while windows can open also until the window placement of the boundary
has ended, so that every write is judged with a complete set and the queue of the boundary. A read of ``EQD_FIFO`` returns ``eqd_head_i`` with bit 31
set when ``eqd_valid_i`` is high, and pulses ``eqd_pop_o`` in the read cycle, in which
the head is loaded into the read data register, whatever ``rready`` does. It returns 0
and pops nothing when ``eqd_valid_i`` is low. ``commit_pending_o`` is the pending bit of each port, and a pending commit is
held at a boundary where ``win_spill_i`` is high. The hold comes before the check of
reasons 1 and 2, sets ``COMMIT`` [7:4] to 3, and leaves ``COMMIT`` [1],
``CNT_REFUSED`` and the interrupt events alone.

Each port event of ``port_evt_i`` maps to its counter, status bit and interrupt event
as below.

=====================  ======================  ============  ===============
Event                  Counter                 ``STATUS``    Interrupt event
=====================  ======================  ============  ===============
``record_bad_tag``     ``CNT_BAD_TAG``         [6]           6
``record_bad_type``    ``CNT_BAD_TYPE``        [7]           6
``ranging_dropped``    ``CNT_RANGING``         [8]           6
``deadline_miss``      ``CNT_MISS``            [2]           0
``sync_missing``       ``CNT_SYNC_MISS``       [0]           1
``sync_relock``        ``CNT_RELOCK``          [1]           1
``overcommit``         ``CNT_OVERCOMMIT``      [3]           2
``burst_shortened``    ``CNT_SHORTENED``       [4]           3
``commit_done``                                              4
``commit_refused``     ``CNT_REFUSED``         [5]           5
``window_open``        ``CNT_WIN_OPEN``
``window_moved``       ``CNT_WIN_MOVED``
``window_skip``        ``CNT_WIN_SKIP``        [9]           7
``eqd_posted``                                               7
``eqd_lost``           ``CNT_EQD_LOST``        [10]
``range_refused``      ``CNT_RANGE_REFUSED``   [11]          7
=====================  ======================  ============  ===============

A ranging request refused at its write is counted in the same way as
``range_refused``. When it meets a ``range_refused`` pulse from ``gd_qwin`` in one cycle,
``CNT_RANGE_REFUSED`` steps by 2.

The global events come on ``hint_evt_i`` from ``gd_hint``, on ``hint_stale_i`` (one bit
per port) from the ``gd_cal`` units, and on ``wake_evt_i`` (drop, type) from the wake
intake and the ``gd_pwr`` units. Each pulse sets its ``IRQ_GLB``
bit and increments its counter by one. ``HINT_STALE`` counts every port's pulse, so two
ports that drop a stored hint in the same cycle add 2.

gd_out
------

``gd_out`` times the port's frames and drives ``frame_evt_o``. It takes whole maps from
``gd_burst`` on ``map_t*``, one map per frame in frame order, header first and
``map_tlast_i`` on the last beat, and sends them on ``gnt_t*`` through a skid buffer.
It owns the deadline. A map that is not complete at its deadline is cut, and beats of a
map whose deadline has passed are taken and dropped. One marker register per port holds
the marker that waits for the output buffer, and later misses merge into it. While
``cycle_skipped_i`` is high, the frames that reach their deadline belong to a cycle
without a job, and their maps are missed whole without waiting for a header. A miss
while ``cycle_skipped_i`` or ``job_wait_i`` (the port's job has not started its gather,
or was skipped as late) is high sets ``no_job`` in its marker, and so does a miss in the
cycle after a boundary event. The allocator posts the cycle's job in that cycle and
raises ``job_wait_i`` for it only from the next one.
It reports ``MAP_END`` and ``MIN_MARGIN`` through ``map_end_o`` and ``min_margin_o``.

The frame timing (``gd_out_timing``) fires the deadline at ``c == P - 8,520``
(``DeadlineLead`` and ``DeadlineGuard`` of ``gd_pkg``). It starts a frame at every edge
that is on time or re-locks the port, and on its own timing, as *Frame timing* in
*Gerygone-DBA interface specification* states. A start that comes before the snapshot of
the current frame sets a hold flag: the count restarts, the snapshot is forced as soon as
the snapshot spacing allows, and the start follows in the next cycle with the count
running on. A down counter from ``SnapshotSpacing - 1`` keeps the snapshots apart.
Assertions check the spacing, that every start follows its frame's snapshot and deadline,
and that a held start comes in the cycle after its snapshot.

The frame timing numbers the frames. While the port is unlocked, a ``frame_load_i``
pulse loads ``frame_load_value_i`` into the frame number at once. Once the port is
locked, the pulse writes a pending register instead, and a later pulse replaces its
value. In the cycle before a boundary cycle (the cycle that computes the boundary event)
the pending value, or the value of a pulse in that same cycle, becomes the
``map_frame`` of that boundary and is armed for the next frame start, which loads it
into ``frame_num_o``. A pending value is held at a boundary while ``win_spill_i`` is
high, and ``frame_pending_o`` shows the pending register to ``gd_qwin`` and ``gd_cfg``.

===================  ====  ==============================================================
Port                 Dir   Use
===================  ====  ==============================================================
``frame_load_i``     in    ``FRAME_NUM`` write, pulsed in the cycle of its write response.
``win_spill_i``      in    A window of the last cycle runs into the first frame of this one.
``frame_num_o``      out   Number of the current frame, read through ``FRAME_NUM``.
``frame_pending_o``  out   A ``FRAME_NUM`` write waits for a boundary.
===================  ====  ==============================================================

``win_spill_i`` is read one cycle before the boundary cycle in which ``gd_cfg`` reads
it for a held commit. An assertion checks that it does not change between the two
cycles.

A truncation marker on ``map_t*`` in place of a map header stands for a map that
``gd_burst`` dropped, and only its frame is read. When that frame is owed, because the
deadline has passed, the beat is dropped like a late header. Otherwise it is taken
outside the snapshot and deadline cycles, and at the deadline the map is missed whole
as *Map emission and deadline* states, without owing its frame.

gd_rpt
------

``gd_rpt`` takes the ``rpt`` stream into an ingest FIFO. In the snapshot cycle it puts a
marker (``est_rec_t.marker = 1``) behind the beats accepted before that cycle. When the
FIFO is full at the snapshot, ``rpt_tready_o`` stays low until the marker is in. It
drops beats of undefined type and counts them, and passes each ranging result to
``gd_qwin`` on ``rng_o`` in acceptance order with the records. Records and markers go to ``gd_est`` in acceptance order, and
``gd_est`` drops the records of a port whose rate is off, as of the last commit copy,
as bad tags without reading their entries.

gd_est
------

``gd_est`` holds the est entries of the port in two single-port RAMs, one for even and
one for odd alloc indices, the active ONU valid, profile and calendar bits in flops, the
active-alloc and parked-alloc bitmaps in flops, the parked lists, and the port epoch. It applies records,
markers, commit copies, the poll sweep and write-backs as *Gerygone-DBA allocation and
packing* states. After a boundary marker it takes the commit copies until
``copy_done_i``, runs the sweep, and raises ``gather_ready_o`` until ``gather_start_i``
when the boundary posted a job. ``gd_burst`` tells it so with ``job_open_i`` in the
boundary cycle, and the flag waits with the snapshot event for its marker. After a
marker that is not a boundary it runs the sweep alone. The sweep starts once ``gd_pwr``
has settled the frame (``pwr_frame_ready_i``) and marks polls only for ONUs whose bit of
``onu_awake_i`` is 1, so the records behind a boundary marker wait for the settled frame
as well. It keeps the last frame ``L`` of the newest cycle for the traffic
update of each record, taken with the record when it enters the apply pipeline. It
compares the map frame of each snapshot with that of the snapshot before it, and the
next commit copy after a snapshot that does not follow on sets every active bit, as a
raised stale limit does.

On ``gather_start_i`` it first returns the parked entries of every ONU whose bit of
``onu_gather_i`` was 0 at the last ``gather_start_i`` and is 1 now, and keeps
``onu_gather_i`` for the next gather. It then walks each half's active bitmap from the
job's rotation start, reads each entry whose bit is set, forms its demand, clears and
parks bits as the bitmap rule allows (an entry whose live report is ahead of the job's
frame keeps its bit), and sends every work item on lane 0 (even) or
lane 1 (odd) of ``gather_item_o``, each lane in work-list order. ``gather_done_o[h]``
pulses once lane h has sent its last item, or once the walk of half h found none. The item's
``demand`` is ``d`` in payload words. While ``ranged_i`` is high, an entry whose ONU is
``ranged_onu_i`` gives no work item, and its bit is neither cleared nor parked for that
reason. ``gd_qwin`` holds both from its window placement until the next boundary, and
the gather starts only after the placement. It applies ``hist_wb_i`` write-backs with the
job's epoch.

A ``job_late_i`` pulse from ``gd_alloc`` drops the port's job that has not started its
gather. When its marker has been taken, ``gd_est`` clears ``gather_ready_o`` or the job
flag that would raise it, and gives the write-backs the epoch and first frame of the job
before it again. When its snapshot event still waits, a count of waiting events whose
jobs are dropped makes that marker run without a job. No marker then waits for a late
gather, and ``a_late_job_known``, ``a_cancel_waits`` and ``a_no_late_gather`` check the
count and that no gather starts for a dropped job.

``gd_burst`` pulses ``wb_done_o`` with ``wb_done_frame_o``, the first frame of a job,
once the job has been packed and its write-back buffer is empty, so the pulse stands
for that job and every earlier one. ``gd_est`` takes it on ``wb_done_i`` and
``wb_done_frame_i``. A record for one of the ``N`` frames of the newest cycle, when
that cycle posted a job, must enter the apply pipeline after every write-back of that
job, because before the write-back the history reads those frames as 0. Without a
renumbering such a record is accepted only once its frame has started, long after the
write-back of a job that started in time. A job that started its gather after the first
deadline of its cycle can write back after its first frame started, so ``gd_est`` holds
every record for a frame of the newest cycle until ``wb_done_i`` for that job, or until
the job is cancelled as late. After a renumbering to lower numbers a late record of an earlier frame can
carry such a number. ``gd_est`` therefore keeps the last frame ``H`` of the newest job
and holds records after a boundary as *Write-back* in *Gerygone-DBA allocation and
packing* states, from the boundary marker of the job until ``wb_done_i`` for that job.
The held records stay in the ingest FIFO, so ``rpt_tready_o`` can go low until the
write-back has landed. ``a_hold_until_wb`` checks that the hold after a renumbering has
ended by the next snapshot. The hold of a late job can last past snapshots, and their
markers wait behind the held record in the FIFO.
``a_record_after_wb`` checks that no write-back of the newest cycle's job enters the
pipeline after such a record, and ``a_wb_before_done`` that none enters after the pulse
for that job. The pulse comes one or more cycles after the last write-back is taken, so
it does not mark the earliest cycle in which a record may enter.

``gd_est`` answers the generation reads of ``gd_cal`` on ``gen_req_*`` and ``gen_rsp_*``
once it has applied the commit copy of the port's last boundary. A read takes a cycle in
which its RAM half has no other access, and the response follows one cycle later. A read
that has waited four cycles holds new updates of its half until it is served.

Parked lists
~~~~~~~~~~~~

Each half keeps one singly linked list of parked entries per ONU. A head RAM holds the
position of the first entry of each ONU's list, a link RAM holds for each entry the
position of the next one with a valid bit that ends the list, and a flop bit per ONU and
half marks a list that is not empty. An entry goes into a list only when its parked bit
is clear, so it is in at most one list, and it leaves only when the whole list is walked
or emptied. A set of an entry that is parked does not take it out of its list.

A park puts the entry at the front of its ONU's list in two cycles. The head is read
in the cycle of the park, and in the next cycle the old head is written into the
entry's link word and the entry becomes the head. A park of the same ONU in the cycle
before wrote the head while it was read, so its position is taken instead of the read
data. Each lane parks at most one entry a cycle into its own half's lists, so the two
lanes never share a RAM.

The return walk runs between ``gather_start_i`` and the start of the lanes. It visits
the woken ONUs that have a list in ascending order. For each, it reads the heads of both
halves in one cycle and then follows both lists at one entry a cycle, each link read
giving the address of the next, setting the active bit and clearing the parked bit of
each entry. It moves to the next ONU in the cycle after both lists have ended. With
``W`` woken ONUs that have parked entries and ``L(o)`` the longer of the two lists of ONU
``o``, the lanes start at most ``W + sum L(o) + 6`` cycles after ``gather_start_i``,
and never later than ``NUM_ONUS + NUM_ALLOCS + 6`` cycles (1,286 at full size). That
worst case needs every ONU of the port to wake at one boundary with every entry parked.
The walk delays the gather by that much, which is small against the release margin of
the overload runs, and the gather then reads the returned entries once. A
job without a woken ONU that has parked entries starts its lanes in the cycle of
``gather_start_i``. The markers of later snapshots wait while the walk runs, as they
wait for the gather, and no record, sweep mark or copy meets a park or a return on the
RAMs, since the lists are separate from the est entries.

A commit copy of an entry whose parked bit is set marks the port. The next gather then
returns every parked entry at once and empties every list, as a commit that raises the
stale limit does, because the copy may have moved the entry to another ONU.

The parked lists cost the following at full size (256 ONUs, 1,024 allocs) and in the
layout build (64 ONUs, 256 allocs).

======================  ==============================  ==============================
Store                   Full size                       Layout build
======================  ==============================  ==============================
Link RAMs               2 x 512 words x 10 bits, macro  2 x 128 words x 8 bits, macro
Head RAMs               2 x 256 words x 9 bits, macro   2 x 64 words x 7 bits, flops
List bits               512 flops                       128 flops
Woken ONU set and walk  about 400 flops                 about 200 flops
Park pipelines          about 70 flops                  about 60 flops
======================  ==============================  ==============================

The parked bitmap of 1,024 flops and the gather bits of the last gather (256 flops) are
kept from the earlier design. The figures are counted from the RTL, because synthesis
counts only whole units.

gd_alloc
--------

``gd_alloc`` queues a job at every boundary pulse of every port for which ``gd_burst``
opened a context (``gd_top`` clears the boundary flag of the other pulses), lower port first when
two arrive in one cycle, and serves them in that order. For the job at the head it
waits for ``gather_ready_i[p]``, pulses ``gather_start_o[p]``, takes the gather items of
both lanes into its two work lists, and runs the passes of the fills. It sends the grant
records of port p on ``grant_rec_o[p]`` in steps, lane 0 before lane 1 within a step.
``grant_job_last_o[p]`` marks the last beat of the job and carries ``grant_summary_o[p]``.
A job without work items sends that one beat with no lane valid. Overcommit is raised
on ``port_evt_o[p]``. It takes the dynamic region start of each frame of the cycle,
``ds(k)``, on ``dyn_start_i`` from ``gd_pwr`` once ``dyn_ready_i`` is high. Each grant
record carries its fill words ``P(g)`` in ``grant_rec_t.fill``.

The job of a port must start its gather (``gather_start_o``) in a cycle before the next
snapshot of the port, and at N = 1 before the deadline of its frame. A later gather
would find the power states and sweep of a later frame, or, after the next boundary, read
the regions ``ds(k)`` of the next cycle. ``gd_alloc`` judges the job on
``late_check_i``, which ``gd_top`` raises at every snapshot of the port, also a boundary
for which ``gd_burst`` opened no context, and at every deadline when the port's N is 1.
The boundary's commit puts its N on ``port_cfg`` in the cycle after the boundary event,
before the first deadline of the cycle can come. A job that still waits there is late
and is skipped, as *Cycle without a job* in *Gerygone-DBA interface specification*
states. ``gd_alloc`` takes it out of the job queue, drops it in its wait for the port,
or holds back its ``gather_start_o`` pulse when the start falls in that cycle, and it
pulses ``job_late_o[p]`` for ``gd_est`` and ``gd_burst``. A late check in the cycle of
the post also makes the job late. At N = 1, with a ``SNAPSHOT`` offset at or above one
less than the deadline count, the deadline fires in the cycle after the boundary
snapshot, which is that cycle, and the job is then never queued. At N = 2 or 4 a job
that starts after the first deadline runs, and ``gd_out`` drops the map whose deadline
had passed.
``job_wait_o[p]`` is high from the cycle after the post of a job until its gather starts,
in the cycle of a post that is late at once, and from a skip at a deadline until the next
boundary, so that ``gd_out`` marks every frame whose deadline passes before the job
starts, and every frame of a skipped cycle. A skip at a snapshot inside the cycle is held
in ``gd_top`` until the next boundary for the same purpose.

The job queue keeps a valid bit per port and an age matrix, so a port has at most one
queued job, a late job leaves it without a search, and the queue cannot overflow. Jobs
of two ports posted in one cycle are queued lower port first. ``a_job_in_cycle`` checks
that no job waits past its port's boundary, ``a_start_in_cycle`` that no gather starts
in that cycle or later, and ``a_post_after_end`` and ``a_late_once`` that every posted
job is run or skipped exactly once.

A job that starts in time can still write back after the next boundary marker when the
allocator is slow against the port's cycle. After a ``FRAME_NUM`` write, the write-back
of the older of two such jobs that share a first frame number then takes the newer
job's epoch, so the alloc is polled ``N`` frames late. A gather starts before the first
deadline of its cycle, so before the next snapshot, and the sweep of a snapshot inside
the cycle judges its own frame. ``gd_out`` keeps the snapshots of a port at least
``SnapshotSpacing`` (4,096) cycles apart, whatever the nominal period and the edges do.
Without that spacing, snapshots closer than the commit copy, settling and sweep of one
snapshot would overflow the snapshot event FIFO of ``gd_est`` (4 entries, checked by
``a_event_room``), cut a window placement at the next boundary (``a_boundary_idle`` of
``gd_qwin_place``), and, with a commit at that boundary, leave ``gd_est`` waiting in the
sweep of the last boundary for a settling that waits for the new commit copy.

gd_burst
--------

``gd_burst`` opens a cycle context at every boundary while it holds fewer than four, and
drives ``job_open_o`` in that cycle. At a boundary with four contexts held it opens none,
and ``cycle_skipped_o`` stays high until the next boundary that opens one. A
``job_late_i`` pulse marks the newest context late. Its job is passed over as for a
port whose rate is off, and the assembly takes the calendar list of each of its frames
and drops the map as below, so that ``gd_out`` clears the frames that it owes. It takes the
grant records of a job, links them per ONU, packs them into the
frames of the cycle, writes the packed entries with their frame index into the map
RAM, and sends the history and credit write-backs on ``hist_wb_o``. At the snapshot of
each frame of the cycle, and at the boundary snapshot once packing is done, it
assembles that frame's map and sends it to ``gd_out``. It raises
``port_evt_o.burst_shortened`` once for each alloc that lost words. Before the header of a
map, the assembly takes the frame's calendar list, makes a pass over the frame's dynamic
entries and takes the report list, about 1,300 cycles for a frame of about 1,000 grants.

The dynamic region starts ``ds(k)`` on ``dyn_start_i`` and the window grants on
``win_plan_i`` come from ``gd_qwin``, which marks the end of the window placement of each
cycle with a ``place_done_i`` pulse. In the pulse cycle, every context that is held and
has not taken its regions yet takes ``dyn_start_i`` and ``win_plan_i`` once. This is
the context of the newest boundary, unless that boundary was skipped. The taken values
do not change until the context is retired, so a job whose records arrive after the next
boundary, behind an allocator that waits on a blocked port, still packs with the regions
of its own cycle. Packing and assembly read them from the context only.

``grant_rec_ready_o`` stays low for the job of a context that has not taken its
regions, so the first record of a job is taken no earlier than the cycle after the
pulse. The allocator starts a gather only while ``dyn_ready_o`` of ``gd_qwin`` is high,
so at the top level the records of a job always come after the pulse and are not held.
``gd_top`` checks this with ``a_offer_after_place``, which counts the jobs that the
allocator posts for the port and fails when a record or a last beat is offered for a job
that was posted after the latest pulse. It repeats the allocator's rule for posting jobs,
and takes a late job out of the count, so it must change with those rules.
When they come first, as a bench can drive them, they wait on ``grant_rec_ready_o``
and none is lost. A job whose placement has not ended by the next boundary is late and
skipped, and its context takes the placement of the next cycle with the newer context,
which only the job of the newer context reads. ``a_record_after_place``
checks that no record of a job is taken before its context has taken the regions, and
``a_regions_held`` that taken regions and window grants do not change until the
context is opened again. A map holds the calendar grants, the planned
report grants, the window grant of the frame, the extra report slots and the dynamic
grants in that order, which is ascending ``start`` order because the extra slots lie
behind the window. The window grant has kind 3, profile 0, ``burst_first`` 1,
``report_request`` 0, the window field with ``ranging`` set when the plan's
``discovery`` bit is clear, and the ONU, ``start`` and ``size`` of ``win_plan_i``, and it
counts in ``grant_count``. A frame with ``ds(k) = FL``, which a window fills to its end,
gets no dynamic grant and no extra report slot. Packing passes over it to the next frame.

In a frame whose plan holds a ranging window, the beat of the ranging ONU on
``rep_grant_i`` is taken and dropped, so that its planned slot stays empty and it takes
no extra slot. Its calendar grants are not dropped for ranging. The ranging ONU holds no
used calendar entry, because ``gd_cfg`` and ``gd_qwin`` refuse ranging requests for
such ONUs, and an assertion checks that no calendar grant of the frame names it. Its bit of
``onu_burst_o`` stays 0, so a woken ONU stays woken. In the cycle after such a map's
header enters the output buffer, ``rng_mark_o`` gives ``gd_qwin`` the ONU and bits 7:0 of
the header's frame with a ``rng_mark_valid_o`` pulse.

gd_cal
------

``gd_cal`` holds the active calendar of its port in two 1R1W RAMs and the port's hint
store in a third. At a boundary where a commit applies, ``gd_cfg`` sends the port's 64
calendar entries on ``cal_copy_o``, each with the SLA and ONU fields that place it,
and ``gd_cal`` then reads the generation of each used entry's alloc from ``gd_est``
through ``gen_req_o`` and ``gen_rsp_i``. ``gd_est`` answers these reads only after its
own commit copy of that boundary. ``gd_cal`` sorts the entries into map order, computes
the slot anchors and the calendar region once per copy, and drives ``dyn_start_o``,
the calendar region of each frame, and ``cal_due_o``. Word ``r`` of ``cal_due_o`` is the
anchor of the first slot that is due in the frames ``f`` with ``f mod 16 = r``, or
0xFFFF when none is, as *Quiet windows* counts a slot due. ``dyn_ready_o`` is low from the cycle after an applied
boundary until the region is known, and the port's allocation job does not start while
it is low. The sort and placement of a copy take about 840 cycles, which the allocation
job after an applied commit waits for, and the walk of a frame ends about 80 cycles after
its snapshot, which every map header waits for. ``copy_busy_o`` is high from the cycle
after an applied boundary until the copy, the generation reads and the placement have
ended. ``gd_hint`` sees the alloc-ID
and maximum of every used low-latency entry on ``ll_view_o``.

The calendar is kept in three places, each read the way its user needs it.

==================  =============================================  ==========================
Store               Contents                                       Read by
==================  =============================================  ==========================
Slot RAM            Two halves of 64 slots. Each slot holds an     The sort, the placement
                    entry's rank, index, profile, phase and        and the walk, one slot a
                    largest size, and after placement its anchor.  cycle
Entry RAM           Used bit, alloc, generation, phase and         The generation reads and
                    default size of each entry, by entry index     the walk
Flops               Alloc-ID, maximum and low-latency bit of       ``gd_hint`` in parallel,
                    each entry                                     and the walk
==================  =============================================  ==========================

The sort is a merge sort of six passes between the two halves of the slot RAM, one
merged slot every second cycle, and it ends with the map order in half 0. The
placement then reads half 0 in order and writes each slot back with its anchor. Since the
placement meets the slots in ascending anchor order, it also sets each word of
``cal_due_o`` that is still empty to the anchor of the first used entry that is due in
that frame residue, and ``cal_due_o`` is valid with ``dyn_ready_o``. Each
step of the walk reads the slot of the next position one cycle ahead, and then the hint
store word and the entry RAM word of that slot's entry. The initialization sweep also
writes an empty calendar, so a walk before the first copy sends only the end beat.

The hint store has one word per calendar entry and target epoch modulo 16. A word holds
the alloc-ID, the full target epoch and the size, and a flag per word in flops says
that the word holds a hint that has not been taken yet. The target epoch is the
``epoch`` of the snapshot that closes the hint's frame, so a renumbering does not move a
stored hint to another frame. A hint write sets its word's flag. The RAM is cleared by
an initialization sweep after reset, the flags are reset, and the block reports
initialization done only after the sweep.

At each snapshot of a port whose rate is on, ``gd_cal`` walks the 64 entries of the map
frame ``f`` in map order, starting at least 8 cycles after the snapshot cycle and after
any running copy. The snapshot queues the epoch ``e`` and the low 4 bits of ``f``, which
decide the due periodic entries. The walk reads the store word of every entry for
``e``. A word whose flag is set and whose target epoch is ``e`` is used when its entry
is a used low-latency entry with the same alloc-ID and a ``max_size`` of at least its
size. Otherwise it is dropped as stale and ``hint_stale_o`` pulses. Either way the walk
clears the word's flag in the cycle after the read, unless a hint write to the same word
comes in the cycle of the read or the cycle after. Such a write, and a set flag on a
word whose target epoch is not ``e``, belong to the hint for epoch ``e + 16``. They
occur only when the walk runs more than a frame after its snapshot, and the flag is
kept for that epoch. The walk sends the frame's calendar grants to ``gd_burst``
on ``cal_grant_o`` in map order, followed by one beat that ends the list, which it sends
also when the frame has no calendar grant.
Each walk request keeps the frame tag of its snapshot, and every beat of the list, the
end beat included, carries it in ``cal_grant_t.frame_tag``.

In the cycle in which ``port_cfg_i.rate`` differs from its value in the cycle before,
which is the cycle after the boundary cycle ``B`` of an applied commit that changes the
rate, and in the cycle after it, the walk clears every flag of the store, and a hint
write in those two cycles sets no flag. Those writes carry the hints accepted in cycles
``B - 1`` and ``B``, and ``gd_hint`` accepts no hint from ``B + 1`` until the copy has
ended. The walk of the frame that ``B`` closes starts after the copy, so it finds no
flag set before the change. While the rate is off, ``gd_hint`` stores no hint of the
port, so a snapshot whose walk is skipped has no flag to clear.

The flags sit in flops because the store needs two kinds of clear that a 1R1W RAM
cannot give while it takes a hint write in any cycle. The walk clears one word at a
time, and a rate change clears the whole port in one cycle. The walk reads every entry
of every frame of a port whose rate is on, also in a cycle whose job is skipped and for
a map that is later dropped at assembly, so every hint leaves the store in the walk of
its own frame. A clear of the passed residue at each snapshot would also clear the hint
for 16 frames later when a walk runs late, and a whole-store clear at a rate change
alone would keep the hints of walked frames until the epoch wraps. The flags cost 1,024
flops and a 1,024-to-1 read multiplexer per port.

Assertions check that a walk reads the word of every entry, that the port writes no
hint and holds no flag while its rate is off, and that a hint is taken only by the walk
whose epoch, counted past the wrap, is the hint's target and only when it was written
after the last discard. The last two use a count of the epochs and of the discards that
the check keeps beside the design.

``gd_burst`` takes one list for each map that it sends, before the map header. It drops
the calendar grants of an ONU whose bit of ``onu_awake_i`` is 0, without moving any
other grant, and the header's ``grant_count`` counts the grants that it keeps.

Frame tags
~~~~~~~~~~

Every cycle context of ``gd_burst`` keeps the frame tag of each of its snapshots beside
the frame number. Once the assembly of a map has seen ``pwr_frame_ready_i``, it judges
the first beat of each calendar list by ``d = (t - m) mod 16``, where ``t`` is the tag
of the beat and ``m`` the tag of the map.

===========  ====================================================================
``d``        Outcome
===========  ====================================================================
0            The list is the map's own and is taken as usual.
8 to 15      The list is of an earlier frame that has no map. It is taken whole
             and dropped, and the next list is judged in the same way.
1 to 7       The map's own list is gone. The map is dropped, and the list is left
             for the next map.
===========  ====================================================================

The tag range is split in half, so a list up to 8 frames behind its map is told from
one up to 7 frames ahead of it. A list 9 or more frames behind would be judged ahead
and its map dropped. ``gd_cal`` queues at most four walk requests, and
``a_request_room`` fails in simulation before a list falls that far behind.

While a list of the map is taken, ``onu_awake_tag_i`` must equal ``m``. When it does
not, no grant of the list is kept, and the map is dropped after the end beat of the
list. A list of an earlier frame reaches a map after a skipped cycle, for example,
because ``gd_cal`` walks at every snapshot of a port that is on.

A dropped map sends nothing of its own. Its pieces are skipped in the map RAM, and it
gives no ``onu_burst_valid_o`` pulse, no trim and no ranging mark. In its place
``gd_burst`` sends ``gd_out`` one beat with ``map_tlast_o``, a truncation marker with
the frame of the map, ``grants_sent = 0`` and ``maps_missed = 1``. A mismatch needs a
burst builder a whole frame behind its snapshots, and the drop is the specified outcome,
so no assertion fails on it. The checks of ``gd_burst_tag`` and ``gd_burst_asm`` look at
what the map keeps and sends instead.

=====================  ===============================================================
Assertion              Holds that
=====================  ===============================================================
``a_cal_tag``          every beat taken as the map's own carries ``m``
``a_awake_tag``        a map sends its burst bits, and so anything of its own, only
                       when every beat of its own list met ``onu_awake_tag_i = m``
``a_late_list``        a map sends its burst bits only when every beat of its own list
                       was taken before the snapshot that follows the map's own
``a_kept_awake``       a calendar grant is kept only while ``onu_awake_tag_i = m``
``a_awake_settled``    the map enters the list state, and takes a beat of its own list
                       against awake bits tagged ``m``, only while
                       ``pwr_frame_ready_i`` is high
=====================  ===============================================================

``a_late_list`` is the check of the late calendar walk. A commit copy, which starts the
cycle after a boundary snapshot, or a hint for frame ``f + 16``, which ``gd_hint``
accepts only once the map frame of the last snapshot is ``f + 1`` or later, replaces the
entries of frame ``f`` only after the snapshot of ``f + 1``. A list that the walk built
after that was also taken after it. The check takes the snapshots from ``frame_evt_i``
and not from ``onu_awake_tag_i``, so it does not rely on ``gd_pwr`` to move the tag. It
is stricter than the late walk needs, since it also fails if a list built in time but
taken after the next snapshot reaches a sent map. The design drops such a map as well,
because ``gd_pwr`` has moved the awake tag by then.

gd_pwr
------

``gd_pwr`` keeps the power state of every ONU of its port: state, phase, frames left,
woken flag and pending command, in RAM or flops by size, with one bit per ONU in a
sleeping bitmap and a woken bitmap so that its per-frame walk visits only ONUs whose
timers run. It settles the states of frame ``f`` after the snapshot S(f) (after the
commit copy at a boundary), as *Power states* in *Gerygone-DBA interface
specification* states, and then raises ``pwr_frame_ready_o`` until the next snapshot.
``onu_awake_o`` has one bit per ONU for the settled frame, and ``onu_gather_o`` holds
the awake bits of the last boundary for the gather of ``gd_est``.
``onu_awake_tag_o`` is the frame tag of the snapshot whose frame ``onu_awake_o`` shows.
It takes the tag of each snapshot in the cycle after it, when ``pwr_frame_ready_o``
falls, and is valid while ``pwr_frame_ready_o`` is high.

At a boundary it plans the report regions of the cycle. It takes the plan starts
``b(k)`` from ``gd_qwin`` (``cal_start_i``, valid with ``cal_ready_i``) and drives
``dyn_start_o``, the planned report region end ``b(k) + rp(k)`` of each frame of the
cycle, with ``dyn_ready_o``. ``gd_qwin`` places the windows and returns the report
region starts ``rs(k)`` on ``rep_start_i``, from which the report list places the
planned slots of each map.

For each map, ``gd_burst`` sends ``onu_burst_i`` with a ``onu_burst_valid_i`` pulse:
one bit per ONU that has a kept calendar grant or a dynamic grant in the frame.
``gd_pwr`` answers with the frame's report grants on ``rep_grant_o`` in ascending ONU
order, each with its tag, profile and, for a planned slot, its payload start, and then
one beat with ``last`` set that carries no grant. It clears the woken flag of each ONU
with a bit set in ``onu_burst_i``. It reads the generation of each report alloc from
``gd_est`` on a second generation read port.

The wake intake takes the ``wake`` stream for all ports, one beat per cycle, checks
the type and port, stamps each request with the snapshot count of its port at
acceptance, and passes it to that port's ``gd_pwr``, which applies it at the first
snapshot after its stamp. ``wake_evt_o`` pulses drop and type events for ``gd_cfg``.

``gd_burst`` places the report grants and trims the dynamic grants of the frame as
*Report region* states. It sends each trim on ``hist_trim_o`` (alloc index, frame and
words), and ``gd_est`` takes the words off that history slot.

Storage
~~~~~~~

The per-ONU state of ``gd_pwr`` is held as follows.

==================  ===============================  =================================
Store               Contents                         Kind
==================  ===============================  =================================
Timer RAM           state, phase, frames left        ``gd_ram_1r1w``, one word per ONU
Entry RAM           the ONU copy with its lengths    ``gd_ram_1r1w``, one word per ONU
Provisioned bitmap  valid bit of the ONU copy        flops
Sleeping bitmap     ONU in a sleep state             flops
Woken bitmap        woken flag                       flops
Aware bitmap        sleeping and in aware phase      flops
Command bitmaps     pending command and its state    flops, live and captured copy
Wake bitmaps        pending wake                     flops, live and captured copy
Plan bitmaps        planned slot in frame ``k``      flops, one per frame of a cycle
Gather bitmap       awake bits of the last boundary  flops
Settled woken       woken flags at the walk's end    flops
==================  ===============================  =================================

Settling a frame
~~~~~~~~~~~~~~~~

In the snapshot cycle ``gd_pwr`` copies the live command and wake bitmaps into the
captured copies and clears the live wakes. A command reaches ``gd_pwr`` in the cycle
in which its write response is first valid, so one written in that cycle or later is
not captured. A command written after the capture marks its ONU, so that settling
the captured command does not clear the newer one. A wake whose stamp is older than
the port's epoch is set in the captured copy, since it was accepted before the
snapshot and reaches ``gd_pwr`` one cycle after acceptance.

The walk starts three cycles after the snapshot, and at a boundary once
``copy_done_i`` has been seen and ``cal_ready_i`` is high. It visits, in ascending ONU
order, every ONU that is sleeping, has a captured wake, or has a captured command that
applies at this snapshot, and at a boundary every woken ONU too. A two-level search
picks the lowest bit of the visit set each cycle, one group of 16 ONUs and then one
ONU in it. The walk reads both RAMs, settles the ONU in the next cycle and writes its
timer word and bitmap bits back. At a boundary a third stage adds the ONU's report
slot to the plan of each frame ``k`` of the cycle in which it is woken or would be in
its aware phase. That test compares ``k`` with the ends of the next three phases, each
length capped at 4 frames. When the port's rate is off at the start of the walk, no
ONU is visited and the captured wakes return to the live bitmap.

A commit copy that makes an ONU not provisioned clears its sleeping, woken and aware
bits and a command written before the snapshot. Its captured wake is dropped and
counted when the walk reaches it.

``pwr_status_o`` is read from the timer RAM in cycles in which the walk leaves the
read port free, two cycles after ``pwr_sel_i`` changes, with the woken flag from the
settled woken bitmap, which takes the woken bitmap when a walk ends, and the pending
bit from the live command bitmap. ``pwr_status_valid_o`` is high when the value was
read after the last walk ended, for the ONU that ``pwr_sel_i`` still selects, and no
walk is waiting or running. It is low from the cycle after a snapshot until two cycles
after its walk has ended.

Report list
~~~~~~~~~~~

On ``onu_burst_valid_i`` the list unit loads the ONUs that need a report grant (aware
bit, or woken bit without a bit in ``onu_burst_i``) together with the planned ONUs of
the frame, walks them in ascending order with its own two-level search and adds up the
planned slots from the calendar region. It queues each ONU that needs a grant, reads
its report alloc's generation with one read in flight, and sends the grants through a
four-entry FIFO, then the ``last`` beat.

Wake intake
~~~~~~~~~~~

The wake intake (``gd_pwr_wake``) judges a beat in the cycle of acceptance and passes
it to its port one cycle later. A beat whose ONU is at or above ``NUM_ONUS`` is dropped
at acceptance, like a beat for a port that is off. Drops of the intake and of the
``gd_pwr`` walks are added to a counter, which raises ``wake_evt_o[0]`` once a cycle
until it is empty, so that drops of several ports in one cycle are all counted.

gd_qwin
-------

``gd_qwin`` places the quiet windows of its port, keeps the ranging queue and the
equalization delays, and feeds ``EQD_FIFO``. It sits between ``gd_cal`` and ``gd_pwr``
on the region path and between ``gd_pwr`` and the allocation job.

========================  ===  ===================  ==========================================================
Port                      Dir  Type                 Meaning
========================  ===  ===================  ==========================================================
``init_done_o``           out  logic                The delay RAM is cleared
``port_cfg_i``            in   ``port_cfg_t``       Active port settings
``frame_evt_i``           in   ``frame_evt_t``      Frame events of the port
``cal_start_i``           in   ``dyn_starts_t``     Calendar region ``C`` of each frame, from ``gd_cal``
``cal_ready_i``           in   logic                ``cal_start_i`` and ``cal_due_i`` are valid
``cal_due_i``             in   ``cal_due_t``        First due slot start by frame number modulo 16
``plan_start_o``          out  ``dyn_starts_t``     Plan starts ``b(k)``, to ``gd_pwr``
``plan_ready_o``          out  logic                ``plan_start_o`` is valid
``rep_end_i``             in   ``dyn_starts_t``     ``b(k) + rp(k)``, from ``gd_pwr``
``rep_ready_i``           in   logic                ``rep_end_i`` is valid
``onu_awake_i``           in   NUM_ONUS bits        Awake bits as settled at the boundary, from ``gd_pwr``
``commit_pending_i``      in   logic                ``COMMIT`` [0] of the port
``frame_pending_i``       in   logic                A ``FRAME_NUM`` write of the port is pending, from ``gd_out``
``cal_onus_i``            in   NUM_ONUS bits        ONUs with a used entry of the active calendar, from ``gd_cfg``
``cal_onus_valid_i``      in   logic                ``cal_onus_i`` is not being rebuilt by a calendar copy
``rep_start_o``           out  ``dyn_starts_t``     Report region starts ``rs(k)``, to ``gd_pwr``
``dyn_start_o``           out  ``dyn_starts_t``     Dynamic region starts ``ds(k)``
``dyn_ready_o``           out  logic                Windows placed, the allocation job may start
``place_done_o``          out  logic                One-cycle pulse in the cycle in which ``dyn_ready_o`` rises, to ``gd_burst``
``win_plan_o``            out  ``win_plan_t``       Window grant of each frame of the cycle, to ``gd_burst``
``win_spill_o``           out  logic                A window of this cycle runs into the next cycle
``ranged_o``              out  logic                A ranging window is placed in this cycle, for ``ranged_onu_o``
``rng_mark_i``            in   ``rng_mark_t``       ONU and frame bits of a ranging grant's map header, with ``rng_mark_valid_i``
``range_cmd_i``           in   ``onu_t``            ``RANGE_CMD`` write, with ``range_cmd_valid_i``
``range_full_o``          out  logic                The ranging queue holds 8 ONUs
``range_busy_o``          out  logic                The placement that judges the ranging head runs or waits
``rng_i``                 in   ``rng_result_t``     Ranging result, valid/ready stream from ``gd_rpt``
``eqd_head_o``            out  ``eqd_post_t``       Head of ``EQD_FIFO``, with ``eqd_valid_o``
``eqd_pop_i``             in   logic                Pop of ``EQD_FIFO`` by a register read
``port_evt_o``            out  ``port_evt_t``       Window, delay, ranging drop and ranging refusal events
========================  ===  ===================  ==========================================================

``range_busy_o`` is high from the cycle after a boundary while the placement that
judges the ranging head runs, and while it waits for the report plan of a port whose
windows can open. ``gd_cfg`` holds ``RANGE_CMD`` writes of the port meanwhile.
``rep_end_i`` must lie inside its frame for all four frames, including frames past the
cycle length, because ``a_dyn_in_frame`` and ``a_rep_before_dyn`` check every frame.

``plan_start_o`` is ``cal_start_i`` with frame 0 raised to the end of a window that runs
into the cycle, and ``plan_ready_o`` follows ``cal_ready_i``. Once ``rep_ready_i`` is
high after a boundary, a placement engine takes the due windows one at a time and
tries one frame a cycle, as *Quiet windows* in *Gerygone-DBA interface specification*
states, then drives the regions, the window plan and ``win_spill_o`` with
``dyn_ready_o`` until the next boundary. ``ranged_o`` and ``ranged_onu_o`` name the ONU of
the placed ranging window over the same time. Before it searches a frame for the ranging
window, the engine pops a head whose bit of ``cal_onus_i`` is set with a
``range_refused`` pulse, and then a head whose ONU is asleep with a ``window_skip``
pulse. The report plan waits for the calendar of the boundary, so ``cal_onus_i`` is
complete when the head is judged, and an assertion checks ``cal_onus_valid_i`` there. ``gd_cfg`` holds a commit while ``win_spill_o``
was high at the boundary. ``gd_burst`` sends the window grant of frame ``k`` after the
planned report grants of its map and ahead of its extra report slots.

The delay RAM holds one word per ONU: the equalization delay, the ranging flag and the
frame bits of the last ranging grant. It is a ``gd_ram_1r1w`` cleared by an
initialization sweep after reset. A mark from ``gd_burst`` writes the flag and frame of
its ONU. A ranging result reads the word, and one cycle later the update is written
and posted. The ranging queue and ``EQD_FIFO`` are ``gd_fifo`` instances of 8 entries.
The window length and the spill check take the wire size of the window grant words
``Wg`` with the FEC setting of profile 0, from the settings of the cycle.

==================  ==========================================  ===========================
Store               Contents                                    Written by
==================  ==========================================  ===========================
Delay RAM           20-bit delay, ranging flag and frame bits   The sweep, the ranging
                    7:0 of the last ranging grant, by ONU       marks and the results
Ranged flops        valid bit and ONU of the ranging window     The placement engine
                    of the cycle
Ranging queue       ONUs of ``RANGE_CMD`` writes, 8 entries     ``gd_cfg``
``EQD_FIFO``        ONU and new delay, 8 entries                Applied results
Frame flops         ``w``, ``w + Lw``, ``rp``, the spill and    The judge stages, once
                    its next-frame checks of each frame         per boundary
Region flops        ``rs``, ``ds``, the window plan and the     The placement engine
                    taken and covered bits of each frame
==================  ==========================================  ===========================

The placement engine starts when ``rep_ready_i`` rises after a boundary. It takes the
settings of the cycle, steps the discovery countdown one frame a cycle, and then judges
every frame as a window start in three pipeline stages. The stages need no order
because a placed window does not change the plan. They give, for each frame, whether
the window fits, the words ``s`` that it runs into the next frame, and whether that
spill is allowed by the due calendar slots, the next frame's report plan, or the next
cycle's commit. The search then takes the windows in order and tries one candidate
frame a cycle, with only the taken and covered bits of the frames left to check. With
``N`` frames, ``dyn_ready_o`` rises at most ``N (N + 1) / 2 + 2N + 5`` cycles after
``rep_ready_i``, 23 cycles for ``N = 4``. ``place_done_o`` marks the end of the placement.
It is high for one cycle, the first one in which ``dyn_ready_o`` is high after a
boundary, and in that cycle the regions, the window plan, ``win_spill_o`` and
``ranged_o`` already hold their final values for the cycle. A window that runs into the
next frame or into the next cycle does not make the placement longer, since it only
marks the frame that it runs into as covered or raises ``b(0)`` of the next cycle. The
end of the placement is late only when the report plan is, after a calendar copy for
example. A placement that has started ends before the next boundary cycle, which
``a_place_before_boundary`` checks, and a placement that has not started by the next
boundary gives no pulse. The commit bit and ``frame_pending_i`` are
sampled in the cycle after the boundary, and either one keeps the windows of the cycle
out of the next cycle. ``win_spill_o`` keeps the last cycle's value through the boundary
cycle so that ``gd_cfg`` judges the held commit by it and ``gd_out`` the held
``FRAME_NUM`` write. The residue of each frame's due check is counted from the
``map_frame`` of the boundary, which is the number that the frame takes.

A mark from ``gd_burst`` comes from a flop and takes the delay RAM's read port in its
cycle, and ``rng_ready_o`` is low in that cycle. A result accepted while the port is off, or for an ONU out of
range, goes down the same pipeline and leaves as a drop, so that at most one delay
event leaves a cycle. A result that reads the ONU written in the cycle before takes the
written word, because the RAM returns the old word in the cycle of a write. While
``EQD_FIFO`` is empty, ``eqd_head_o`` is zero, since the FIFO storage is not cleared.

gd_hint
-------

``gd_hint`` takes the ``hint`` stream, one hint per cycle. It stamps each hint with
the map frame and the epoch of its port in the cycle of acceptance, compares the alloc-ID with all
64 entries of the port's ``ll_view_i`` in parallel, and either writes the hint into the
port's hint store through ``hint_write_o`` or drops it and pulses the matching bit of
``hint_evt_o``, which ``gd_cfg`` counts and raises in ``IRQ_GLB``. Its latency from
acceptance to the store write is fixed and shorter than the delay with which
``gd_cal`` reads the store after a snapshot, so a hint accepted before a snapshot is
always in the store when that frame is assembled.

=======================  ====  ==================================================================
Port                     Dir   Use
=======================  ====  ==================================================================
``init_done_i``          in    Initialization sweep done. ``hint_tready_o`` is low until then.
``frame_evt_i``          in    ``map_frame`` and ``epoch`` of each port.
``ll_view_i``            in    Alloc-ID and ``max_size`` of every used low-latency entry, per port.
``copy_busy_i``          in    Calendar copy of the port in progress. ``hint_tready_o`` is low.
``port_on_i``            in    The port's rate is not off, from ``port_cfg``.
``hint_write_o``         out   Entry, target epoch, alloc-ID and size of a stored hint.
``hint_write_valid_o``   out   One bit per port, one port at a time.
``hint_evt_o``           out   Drop pulses, bit 0 late, 1 far, 2 unknown, 3 size, 4 type.
=======================  ====  ==================================================================

``gd_hint`` reads ``frame_evt_i``, ``ll_view_i`` and ``port_on_i`` only in the cycle of
acceptance. Each entry's alloc-ID match and its size check against ``max_size`` are
taken in that cycle, so ``gd_cal`` may change ``ll_view_o`` and ``gd_cfg`` may change
``port_cfg`` from the cycle after a boundary on without affecting a hint accepted in the
boundary cycle.

A stored hint's target epoch is the stamped epoch plus ``d = (target_frame - M) mod 2^16``.

A hint accepted in cycle A gives its write or its drop pulse in cycle A + 2 and in no
other cycle, so writes and drops come out in acceptance order. The write has no ready.
``gd_cal`` takes it in any cycle, also while its calendar copy runs, and reads the store
for the frame that a snapshot in cycle S closes no earlier than cycle S + 2. A hint
accepted in cycle S - 1 is then written in cycle S + 1, in time for that read.
