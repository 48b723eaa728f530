Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. They worked concrete cases through the
plan and recomputed its budgets. A second reading of the plan against the requirements
added six cases, and four reviews of the RTL followed once it ran. Each finding below
gives the failing case, its severity or outcome, the fix, the test or run that covers it
with the make target that runs it, and its result on release 1.0.

A top-level test (top) and a unit testbench run in ``make test``. An acceptance run is in
``make accept`` as ``accept-top-NAME``, and a test that left ``make test`` for its run
time is in ``make accept`` as ``accept-ci-NAME``, at its ``make test`` scale. A proof
runs in ``make formal``. The fixes of the second reading went into the specification
before the RTL was written, so "fixed" means that the design was built with the fix.

Results on release 1.0
----------------------

The final RTL of release 1.0 is the RTL after the fixes of the fourth review of the RTL
and the address alignment fix of ``gd_cfg``. The last column of each table gives the
result of the named tests and runs on release 1.0, and the RTL they ran on.

* Every test of ``make test`` (the 93 top-level runs and the unit testbenches) and the 10
  proofs of ``make formal`` passed in a ``.ci/run`` of the final RTL.
* The four ``accept-ci`` runs of ``make accept`` passed on the final RTL.
* The 16 ``accept-top`` runs of ``make accept``, two of them on the ``EPOCH_BITS = 9``
  build, were run on the RTL of the fourth review, before the alignment fix. That fix
  changes only register accesses whose address bits 1:0 are not 0, and the proofs
  ``aligned-full`` and ``aligned-pnr`` show that every word-aligned access is unchanged.
  15 of the 16 passed, and ``fairness_b`` failed (see DR-9).

"Passes" means that every named test passed on the RTL given, and a row names any test
of its own that failed or was not run. *Measured results* in the README gives the figures
of the runs, and *Known issues* the open issues.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result on release 1.0
   * - DR-1
     - A record accepted just before the snapshot waits behind read-modify-writes and is
       applied after the epoch change, so it misses the map that the rule puts it in.
       Hints and wakes at S-1 are judged one snapshot late.
     - serious
     - The snapshot is applied at acceptance by a marker in every input queue, and the
       gather waits for the marker.
     - ``dr1_snapshot_rule`` for records, ``hint_snapshot_edges`` for hints at S-1, S and
       S+1, and ``dr1_wake_edges`` for wakes at S-2, S-1, S and S+1 (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - DR-2
     - Cycle boundaries from the frame number modulo N pack a frame twice when N changes
       from 1 to 4, and a counter load mid-cycle starts a new cycle over packed frames.
     - serious
     - A frames-left count per port, reloaded with the N committed at each boundary. A
       counter load only renumbers.
     - ``frame_timing`` (top, ``make test``), N changed 1, 4, 2 and a frame counter load
     - Passes in ``make test`` on the final RTL.
   * - DR-3
     - An alloc with no demand is never granted, so it can never report.
     - serious
     - Poll sweep with a minimum poll grant after the poll interval.
     - ``dr3_idle_poll`` (top), in ``make test`` at 0.4 of its length and in
       ``make accept`` at full length as ``accept-top-dr3_idle_poll``. The first poll
       grant after an alloc is provisioned can come up to about twice the poll interval
       later, which *Known issues* in the README lists.
     - Passes in ``make test`` on the final RTL and in ``make accept`` on the RTL of the
       fourth review.
   * - DR-4
     - The two-frame wake bound held only for a fixed number of wakes per frame.
     - serious
     - Report grants every frame for woken ONUs until their first dynamic burst, with
       the report region sized per frame (see case 5 of the second reading).
     - ``dr4_wake_all`` and ``wake_latency`` (top, ``make test``) and
       ``wake_latency_long`` (``make accept`` as ``accept-top-wake_latency_long``)
     - The tests of ``make test`` pass on the final RTL. ``wake_latency_long`` passes in
       ``make accept`` on the RTL of the fourth review.
   * - DR-5
     - A hint keyed by calendar entry is applied to the alloc that a later commit puts in
       that entry, and its grant overlaps the next slot.
     - serious
     - The hint keeps its alloc-ID and is checked against the entry at use.
     - ``dr5_hint_stale`` and ``hint_deleted_alloc`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - DR-6
     - A calendar ONU put to sleep keeps its fixed-interval grants.
     - serious
     - Frame assembly masks the due calendar grants of a sleeping ONU and keeps its
       slot reserved.
     - ``dr6_calendar_sleep`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - DR-7
     - The gather walked the live bitmap, so a queue that drains after the snapshot hid
       its alloc from a later port's job.
     - serious
     - The estimation unit only sets bits and only the gather clears them.
     - ``dr7_aligned_drain`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - DR-8
     - Five table reads per active alloc per frame.
     - serious
     - One allocation record per allocation and the active SLA fields in the est entry.
     - ``activity`` (top, ``make accept`` as ``accept-top-activity``), table reads per
       active alloc
     - Passes in ``make accept`` on the RTL of the fourth review.
   * - DR-9
     - One rounding word per alloc regardless of weight gives weight-1 allocs 3.5% over
       their share.
     - serious
     - A fractional credit per alloc carried across cycles.
     - ``dr9`` (allocator testbench, ``test-alloc-full`` in ``make test``), and
       ``fairness_a`` and ``fairness_b`` (top, ``make accept`` as
       ``accept-top-fairness_a`` and ``accept-top-fairness_b``)
     - ``dr9`` passes in ``make test`` on the final RTL, and ``fairness_a`` in ``make
       accept`` on the RTL of the fourth review. ``fairness_b`` fails there. One of 240
       best-effort allocs got 3 words over 64 cycles at N = 4 against a share of 4.00,
       1.00 word short where one word is allowed (by about 0.0001 words), with 0 model
       mismatches. See *Known issues* in the README.
   * - DR-10
     - Iterative water-filling needs a data-dependent number of passes and misses 2%
       within the deadline.
     - serious
     - Level search by a 64-bin log histogram and a 64-sub-bin refine.
     - ``dr10-0`` to ``dr10-2`` (allocator testbench, ``test-alloc-full``) and the random
       fills of every allocator build (``test-alloc``), in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - DR-11
     - A low-latency alloc ahead of a fixed-interval alloc moves its start by up to
       1,800 words.
     - serious
     - Slot order and a commit check of the worst-case start change.
     - ``dr11_commit_refused`` and ``calendar_check`` (top, ``make test``), refusal,
       status and interrupt, then hints of every size with mixed intervals.
       ``uc4_fronthaul_short`` and ``uc4_fronthaul`` (top, ``make accept`` as
       ``accept-ci-uc4_fronthaul_short`` and ``accept-top-uc4_fronthaul``) measure the
       start variation, which slot order makes 0 by construction.
     - The tests of ``make test`` and ``uc4_fronthaul_short`` pass on the final RTL.
       ``uc4_fronthaul`` passes in ``make accept`` on the RTL of the fourth review.
   * - DR-12
     - A burst cut at a frame end can need more parity words than its alloc was given.
     - minor
     - Each spare overhead includes 16 words with FEC, 8 for the extra codeword and 8 for
       the rounding of the first piece to whole codewords, which the plan's 8 missed.
     - ``dr12_fec_packed`` (top, ``make test``) and ``dr12_fec_packed_long`` (``make
       accept`` as ``accept-top-dr12_fec_packed_long``)
     - ``dr12_fec_packed`` passes in ``make test`` on the final RTL, and
       ``dr12_fec_packed_long`` in ``make accept`` on the RTL of the fourth review.
   * - DR-13
     - A window spilling into the next frame covered the report slot that a wake needed.
     - minor
     - In a spill frame the report region follows the window.
     - ``dr13_window_wakes`` (top, ``make test``), a 1.5-frame window at N = 2 with
       sleeping ONUs woken at random times across both frames. ``spill_wakes`` (top,
       ``make test``) runs discovery and ranging windows at 10G and N = 1, 2 and 4 that run
       into the next frame, and aims wakes just after the snapshot of the window's frame
       and just before and after the snapshot of the frame it runs into, with four woken
       ONUs competing there. ``spill_wakes_full`` (top, ``make test``) runs windows at 2.5G
       that fill the frame they run into.
     - ``dr13_window_wakes`` passes in ``make test`` on the final RTL. On the RTL of this
       version ``spill_wakes`` passes, with all 130 aimed wakes granted in the frame they
       woke in and at most 2 frames after acceptance. ``spill_wakes_full`` fails there,
       because a window that fills the next frame leaves no room for report slots, so
       wakes accepted just after the snapshot of the window's frame are first granted 3
       frames later, in the design as in the model. It is in ``TOP_TB_KNOWN_FAIL`` and the
       README's *Known issues*.
   * - DR-14
     - A spilling window was placed before a commit that adds a due slot in that frame.
     - minor
     - Every commit waits while a window runs into its boundary frame (reason 3), and no
       window of that cycle runs into the next one, so the wait is one cycle at most.
     - ``dr14_commit_window`` and ``rate_switch_window`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - DR-15
     - The deadline used the nominal period, and an early sync never re-locked.
     - minor
     - Measured period, re-lock on an off-period edge, 16-cycle guard.
     - ``frame_timing`` (top, ``make test``), periods 100 ppm off, missing edge, phase
       jump
     - Passes in ``make test`` on the final RTL.
   * - DR-16
     - Hints more than eight frames ahead were dropped.
     - minor
     - A 16-frame hint store. Hints beyond it are refused and counted.
     - ``dr16_hint_horizon`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Case
     - Failing case
     - Outcome
     - Fix
     - Test or run
     - Result on release 1.0
   * - R2-1
     - The gather clears the active bit of an alloc whose snapshot demand is zero while a
       record after the snapshot has reported new demand, so the alloc waits for the poll
       sweep.
     - fixed
     - The gather clears a bit only when the live demand is zero as well, and a set
       between the gather's read and its clear wins.
     - ``late_demand`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - R2-2
     - A discovery window shortened at a due slot still invites replies that land on the
       live burst after it.
     - fixed
     - A window is never shortened. It moves to the first place where its full length is
       free, and is skipped and counted when there is none.
     - ``r2_2_window_skip`` and ``uc5_windows`` (top, ``make test``) and
       ``uc5_windows_long`` (``make accept`` as ``accept-top-uc5_windows_long``)
     - The tests of ``make test`` pass on the final RTL. ``uc5_windows_long`` passes in
       ``make accept`` on the RTL of the fourth review.
   * - R2-3
     - A sync edge one cycle after the port started a frame on its own timing starts a
       second frame.
     - fixed
     - An edge within the sync tolerance after an own-timing start realigns the frame
       count without a new frame, and an edge is missing only after the tolerance.
     - ``frame_timing`` (top, ``make test``), an edge one cycle after an own-timing start
     - Passes in ``make test`` on the final RTL.
   * - R2-4
     - Fractional credits released all at once make a fill exceed its capacity, and the
       last burst of the cycle, with its assured words, is cut.
     - fixed
     - A floor pass sums the whole-word grants of the fill before its grant pass, and the
       grant pass deals only the spare words that they leave below the capacity, so the
       rotation of the work list changes who is served first but never the fill's total.
     - fill sums checked against the capacity in every allocator test (``test-alloc``),
       ``big_onu`` (top), and shortening checks in the burst builder testbench
       (``test-burst``), all in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - R2-5
     - A report region sized for every sleeping ONU takes assured capacity and can exceed
       a 2.5G frame.
     - fixed
     - The report region is planned per frame for the report grants due in it. A wake that
       needs room in a packed frame trims best-effort and then non-assured grants.
     - ``r2_5_sleepers`` (top), trims in ``report_trims`` and ``trim_every_fill``
       (``test-burst``), all in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - R2-6
     - A woken calendar ONU gets a second burst in the report region in every frame,
       without end.
     - fixed
     - Its report grant goes in the report region only in frames in which it has no
       calendar grant, and it ends after its first calendar grant, so it never has two
       bursts in a frame.
     - ``r2_6_calendar_wake`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.

Review of the RTL
-----------------

A review of the RTL, once every unit ran at the top level, worked cases through the
landed design and its known issues. Each fault below was fixed in the specification
where the specification was at fault, then in the RTL and the reference model.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Case
     - Failing case
     - Outcome
     - Fix
     - Test or run
     - Result on release 1.0
   * - RV-1
     - A wake returned every parked entry of its port, so the next gather read every busy
       entry of every sleeping ONU and parked them again. A port with a wake at every
       boundary read about as often as before parking.
     - fixed
     - Parked entries are linked in a list per ONU, and a gather returns only the lists
       of the ONUs that woke, one entry a cycle, before its lanes start.
     - ``activity_wakes_short`` (top, ``make test``) and ``activity_wakes`` (``make
       accept`` as ``accept-top-activity_wakes``)
     - ``activity_wakes_short`` passes in ``make test`` on the final RTL, and
       ``activity_wakes`` in ``make accept`` on the RTL of the fourth review. Both pass
       with the harness fix that counts the placement ready probe by its bits. The
       activity check had held that probe to the 10% enable target.
   * - RV-2
     - A ranging grant to ONU 255 carried the same ONU and tag as a discovery grant, so a
       framer could not tell the two apart from the descriptor.
     - fixed
     - Bit 53 of a window grant tells a ranging window from a discovery window, for every
       ONU.
     - ``window_kind_field`` (top, ``make test``), ranging of ONU 0 and ONU 255 beside
       discovery windows
     - Passes in ``make test`` on the final RTL.
   * - RV-3
     - With ``REPORT`` 0 a window grant had size 0.
     - fixed
     - The window grant takes its own size from ``REPORT`` [15:8], which cannot be 0.
     - ``window_grant_words`` (top, ``make test``), ``REPORT`` [7:0] of 0 with windows,
       and a write of ``Wg`` 0 refused
     - Passes in ``make test`` on the final RTL.
   * - RV-4
     - A ``FRAME_NUM`` write inside a cycle dropped the result of a placed ranging grant.
     - fixed
     - The ranging flag takes its frame bits from the header of the map that carries the
       grant.
     - ``ranging_frame_load`` (top, ``make test``), ``FRAME_NUM`` writes before and after
       the window's map
     - Passes in ``make test`` on the final RTL.
   * - RV-5
     - A ranging grant gave its ONU a second burst in a frame.
     - fixed
     - A ranged ONU is left out of its cycle's allocation and gets no report grant in the
       frame of its window. It holds no calendar entry (see RV-8), so it has no calendar
       grant there either.
     - ``ranged_onu_n1`` and ``ranged_onu_n4`` (top, ``make test``), and the one-burst
       check of the framer in every top-level test
     - Passes in ``make test`` on the final RTL.
   * - RV-6
     - At the top, N = 4, 2 of 240 best-effort allocs ended 1.47 words short of
       water-filling over 64 cycles.
     - improved, still missed
     - The fill level has 24 fraction bits, and in ranks 0 to 6 the members that a
       rotated start puts late are served first. One alloc stays outside, 1.00 word
       short where one word is allowed (see DR-9).
     - ``fairness_a`` and ``fairness_b`` (top, ``make accept`` as
       ``accept-top-fairness_a`` and ``accept-top-fairness_b``)
     - ``fairness_a`` passes in ``make accept`` on the RTL of the fourth review, and
       ``fairness_b`` fails there (see DR-9 and *Known issues* in the README).
   * - RV-7
     - ``PWR_STATE`` showed the state of the previous snapshot with the woken and pending
       bits of the new one during the power walk.
     - fixed
     - A read during the walk is answered when the walk has finished.
     - ``pwr_state_walk`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.

Second review of the RTL
------------------------

A later review of the RTL and its known issues found the faults and gaps below. Faults 1
to 3 were fixed in the specification, the RTL and the reference model, each with a test
that failed on the earlier RTL. The others are gaps in the tests and in CI.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Case
     - Failing case
     - Outcome
     - Fix
     - Test or run
     - Result on release 1.0
   * - RV-8
     - A ranged calendar ONU lost its due calendar grants, low-latency ones included, in
       the frame of its ranging window, so not every low-latency grant was delivered while
       windows ran.
     - fixed
     - A ``RANGE_CMD`` write for an ONU that holds a used entry of the active calendar of
       its port gets SLVERR, is counted in ``CNT_RANGE_REFUSED`` and sets ``STATUS`` [11]
       with port event 7. A queued request whose ONU a later commit gives calendar entries
       is refused the same way at the head of the queue. No calendar grant is dropped
       because of ranging.
     - ``ranged_onu_n1``, ``ranged_onu_n4``, ``ranged_onu_commit_n1`` and
       ``ranged_onu_commit_n4`` (top), the rounds of ``test-cal-cfg``, and the framer's
       count of every due low-latency grant, ranged ONUs included, in every top-level
       test, all in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-9
     - A ``FRAME_NUM`` write inside a cycle renumbered the frames after the boundary that
       placed the cycle's windows, so a window that ran into the next frame could cover a
       calendar slot that the new number made due there.
     - fixed
     - A write to a locked port takes effect at the port's next cycle boundary, one cycle
       later when a window of the last cycle runs into the first frame of the new cycle.
       Stored hints are kept by the epoch of their frame.
     - ``frame_num_cycle`` (top), writes in every frame position of an N = 4 cycle and in
       its boundary cycle, ``frame_timing`` and ``ranging_frame_load`` (top), and
       ``test-hint``, all in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-10
     - The calendar grant lists and the awake bits paired with maps by order only, so a
       burst builder a whole frame behind its snapshots took those of the next frame.
     - fixed, tested in the unit testbenches
     - Every list and awake-bit set carries the frame tag of its snapshot. A map whose list
       or awake bits are of another frame is dropped with a truncation marker and missed at
       its deadline. ``a_cal_tag``, ``a_awake_tag`` and ``a_late_list`` fail only if such a
       map sends anything.
     - ``frame_tags``, ``held_output`` and ``windows_held`` (``test-burst``, with every
       assertion on) and ``test-out``, both in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-11
     - A record of the newest cycle applied before that cycle's write-back, and an
       allocation job that starts after its port's next boundary, were excluded by the
       timing rules but checked nowhere.
     - checked
     - ``a_record_after_wb`` (no write-back of the newest job after a record of its cycle)
       in ``gd_est`` and ``a_job_in_cycle`` in ``gd_alloc``.
     - every top-level test, in ``make test`` and ``make accept`` (see RV-25)
     - Every top-level test of ``make test`` passes on the final RTL. In ``make accept``
       every run passes but ``fairness_b``, which fails on the fill words of one alloc
       (see DR-9).
   * - RV-12
     - No test of ``make test`` ran the macro models, so the read timing of the macro tiles
       and the output buffer of the FIFO were simulated only outside CI.
     - fixed
     - ``make test`` runs 17 top-level runs with the macro models.
     - the 12 four-port tests that count no coverage (``main_full`` and ``main_small``
       among them), and ``dr4_wake_all`` and ``uc5_windows`` again, on the full-size
       harness built with ``GD_ASAP7_MACROS``, and ``main_full``, ``main_small`` and
       ``axil_edges`` on the harness of the layout build, all in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-13
     - Cases that the known issues named had no test: a commit copy of a parked entry
       followed by wakes, ``RANGE_CMD`` with a full queue and ``EQD_FIFO`` reads at the
       snapshot and boundary cycles, and the fields of an empty ``EQD_FIFO`` read.
     - tested, one target is missed
     - Tests added. The harness compares every bit of every ``EQD_FIFO`` read. A
       ``RANGE_CMD`` write is held until the window placement of its boundary has ended,
       so a write after the boundary finds the queue that the placement left.
     - ``commit_parked_reads``, ``range_full_edges``, ``range_full_after_boundary`` and
       ``eqd_read_edges`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL. ``commit_parked_reads`` prints the
       missed read target, which *Known issues* in the README lists, and does not fail
       on it.
   * - RV-14
     - A ``.ci/run`` needed about 130 minutes on a 2-core machine, past the 120 minutes of
       CI.
     - run time cut
     - The top-level tests that drive ports 0 and 1 only run on a two-port harness, 15
       instead of 27 count coverage, no separate four-port harness without coverage is
       built, the coverage and macro-model harnesses are optimized at link time, the unit
       benches compile their run-once code at -O0, the burst proof is one ABC run, and
       the mutant rows run on benches and two-port tests. Four top-level tests of more
       than about three minutes of processor time moved to ``make accept``.
     - ``.ci/run`` under ``taskset -c 0,1``, against 120 minutes and 10,000 s of CPU time
     - ``.ci/run`` on two cores of an idle machine passed on the final RTL in 3,862 s
       (64.4 minutes) and 5,697 s of CPU time. An earlier two-core run on the RTL
       of the fourth review took 7,354 s on a loaded machine.

Third review of the RTL
-----------------------

A third review read the commit, the power unit, the burst packing and the window
placement line by line against the specification, and new top-level tests reached cases
that the known issues named. Each fault below has a test that failed on the RTL before
the fix. Two of the disagreements were settled in the specification and the reference
model, because the specification did not give the rule or the cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Case
     - Failing case
     - Outcome
     - Fix
     - Test or run
     - Result on release 1.0
   * - RV-15
     - A ``RANGE_CMD`` write whose response was first valid in the boundary cycle was
       queued in the cycle before, so the window placement of that boundary judged it and
       ranged its ONU one boundary early.
     - fixed
     - ``gd_cfg`` queues a request in the cycle in which its write response is first
       valid. A request answered while its port holds ``RANGE_CMD`` writes waits in a
       register of the port until the hold ends, and further ``RANGE_CMD`` writes of the
       port are held meanwhile. ``a_range_queued_after_hold`` checks that no request is
       queued during the hold.
     - ``range_cmd_empty_boundary`` and ``range_cmd_at_boundary`` (top, ``make test``).
       A write answered one cycle before a boundary is ranged at that boundary, and one
       answered in the boundary cycle at the next.
     - Passes in ``make test`` on the final RTL.
   * - RV-16
     - The reference model stopped the report plan of a frame at the first ONU whose slot
       did not fit, and the design planned every later ONU whose slot still fitted, so
       ``report_plan_profiles`` saw 19 report grants against the model's 18 in every map.
     - settled in the specification
     - *Report region* in *Gerygone-DBA interface specification* states the design's
       reading. An ONU whose slot would end after ``FL`` is left out, and every later ONU
       whose slot still ends at or before ``FL`` is planned after the slots taken so far.
       The model plans the same way, and the RTL is unchanged.
     - ``report_plan_profiles`` and ``report_plan_overflow`` (top), the model's self-test
       (``test-model``) and ``test-pwr``, all in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-17
     - A ``PROFILE0`` to ``PROFILE2`` write did not mark the commit check dirty while a
       calendar write that gave its port its first valid entry waited for its store behind
       the copies of a boundary, so the next commit was judged with the region of the old
       profile.
     - fixed
     - A calendar write that waits for its store counts as a valid entry of its port, so
       the profile write waits for its check. ``a_profile_dirty_with_calendar`` checks it.
     - ``calendar_store_profile`` (top) and the ``profile_behind_store`` case of
       ``test-cal-cfg``, both in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-18
     - A boundary that came while the SLA or ONU copy of the last applied commit still ran
       lost its ``copy_done_o`` pulse, and ``a_done_is_pulse`` allowed a pulse in the cycle
       after a pulse.
     - fixed, tested in the unit testbench
     - ``gd_cfg`` counts the boundaries of each port that are owed a pulse and sends one
       pulse at a time once no copy of the port runs, so every boundary gets exactly one
       pulse in boundary order. ``a_done_is_pulse`` requires a cycle without a pulse after
       every pulse.
     - the ``owed_done`` case of ``test-cal-cfg`` (``make test``)
     - Passes in ``make test`` on the final RTL.
   * - RV-19
     - The reference model posted a ranging result to ``EQD_FIFO`` in the cycle in which
       ``rpt`` accepted it, and the design two cycles later, so a read aimed at the post
       returned an empty FIFO in the design and the entry in the model.
     - settled in the specification
     - *Ranging results* in *Gerygone-DBA interface specification* gives the cycle of the
       post (two cycles after acceptance) and the read cycle of an ``EQD_FIFO`` read, and
       the model follows it. The RTL is unchanged.
     - ``eqd_read_at_post`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - RV-20
     - A ``FRAME_NUM`` renumbering to lower numbers left entries out of the allocation. The
       gather of the first renumbered frame cleared the active bit of an entry whose report
       was ahead of the map frame, and the report counted again one frame later with no
       record or sweep mark to set the bit.
     - fixed
     - The gather keeps the active bit of an entry whose live report is ahead of the job's
       frame, and the commit copy after a snapshot whose map frame does not follow on sets
       every active bit.
     - ``frame_num_history`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.
   * - RV-21
     - No top-level test reached records and reports of frames before a renumbering, the
       longest ``RANGE_CMD`` hold, ``PROFILE0`` and ``PORT_CTRL`` writes answered beside a
       boundary, or a window spill that ends exactly at the first due slot of the next
       frame.
     - tested
     - Tests added.
     - ``frame_num_history``, ``range_hold_longest``, ``boundary_profile_ctrl`` and
       ``window_spill_bound`` (top, ``make test``)
     - Passes in ``make test`` on the final RTL.

Fourth review of the RTL
------------------------

A fourth review read the hint store, the frame tag checks, the write-back check of
``gd_est``, the hand-over of the window placement to ``gd_burst`` and the renumbering
registers, and looked for the cause of the demand gaps of the fairness runs. Each fixed
fault has a test that fails on the RTL before the fix. These are the last fixes of a
review. The address alignment fix of ``gd_cfg`` came after them and completes the RTL of
release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Case
     - Failing case
     - Outcome
     - Fix
     - Test or run
     - Result on release 1.0
   * - RV-22
     - A stored hint stayed in the hint store after its frame. A hint whose frame had no
       calendar list because the port's rate went off before it, and a hint that had been
       used, were used again 65,536 frames later when the epoch wrapped to them, unless a
       later hint for the same entry and residue replaced them. A rate off and on before
       the frame let a hint be used after the rate change.
     - fixed
     - A flag per hint store word in flops. The walk of a frame clears the flag of each hint
       that it takes, used or stale, and a rate change clears every flag of the port in the
       two cycles after its boundary, writes of those cycles included. *Hints* in
       *Gerygone-DBA interface specification* states that a stored hint serves only its
       own frame and is discarded, uncounted, at a rate change.
     - the epoch wrap passes of ``test-cal-cal`` (``make test``), and
       ``hint_rate_off_store`` (top), in ``make test`` without its wrap round and in
       ``make accept`` with it on the ``EPOCH_BITS = 9`` build as
       ``accept-top-hint_rate_off_store``
     - Passes in ``make test`` on the final RTL. The wrap round of
       ``hint_rate_off_store`` passes in ``make accept`` on the RTL of the fourth review.
   * - RV-23
     - ``a_awake_tag`` and ``a_awake_settled`` failed on maps that the design drops as
       specified (late maps, a lost list), so the burst bench switched every assertion off
       for up to five frames.
     - fixed
     - The checks judge the beats that a map keeps and the maps that it sends, and the
       bench no longer switches assertions off.
     - ``test-burst`` (``make test``), every test of both builds with every assertion on
     - Passes in ``make test`` on the final RTL.
   * - RV-24
     - A list that a delayed calendar walk built after a commit copy or a hint replaced its
       entries was checked nowhere.
     - checked
     - ``a_late_list`` in ``gd_burst_tag`` fails if a list taken after the next snapshot
       reaches a map that sends its burst bits.
     - ``held_output`` (``test-burst``) with a scratch fault of the bench's awake tag,
       which fired it, and every test of ``test-burst`` (``make test``)
     - ``test-burst`` passes in ``make test`` on the final RTL. The scratch fault is in
       no make target and was not run on release 1.0.
   * - RV-25
     - ``a_record_after_wb`` took the end of the write-backs from ``wb_done_i``, which
       comes one or two cycles after the last write-back, and failed on a record in
       between.
     - fixed
     - It checks that no write-back of the newest job follows a record of its cycle, and
       ``a_wb_before_done`` that none follows the pulse.
     - every top-level test, in ``make test`` and ``make accept``. No scratch fault was
       found that makes it fire, which *Known issues* in the README lists.
     - Every top-level test of ``make test`` passes on the final RTL, and every run of
       ``make accept`` but ``fairness_b`` (see RV-11). No test is shown to reach the
       case that the check guards.
   * - RV-26
     - ``gd_burst`` had no input for the end of the window placement. It copied the
       regions and window grants into its newest cycle context until the next boundary and
       relied on the allocator's gather waiting for ``dyn_ready_o``, which nothing checked.
     - fixed
     - ``gd_qwin`` pulses ``place_done_o`` in the first cycle of ``dyn_ready_o`` after a
       boundary. Every held context without regions takes them once at the pulse, and
       ``grant_rec_ready_o`` stays low for a job whose context has none.
       ``a_record_after_place`` and ``a_regions_held`` in ``gd_burst``,
       ``a_offer_after_place`` in ``gd_top`` and ``a_place_before_boundary`` and
       ``a_place_done_rise`` in ``gd_qwin_place`` check it.
     - ``windows_place_late`` (``test-burst``), ``placement_end_late`` and the window tests
       (top), all in ``make test``, and the ``ctx`` proof (``make formal``)
     - Passes in ``make test`` and ``make formal`` on the final RTL.
   * - RV-27
     - A ``FRAME_NUM`` write to a locked port waited for a cycle boundary, or one cycle
       later under a window that ran into the new cycle, and no register showed it.
     - fixed
     - ``STATUS`` [17] of the port reads 1 from the cycle after the one in which the
       write's response is first valid until the cycle before the boundary cycle that
       takes the write. Assertions of ``gd_cfg_port`` check it against the write, the
       boundary and the window spill.
     - ``frame_num_pending`` (top) and the ``frame_pending`` case of ``test-cal-cfg``,
       both in ``make test``
     - Passes in ``make test`` on the final RTL.
   * - RV-28
     - At N = 4 a status-reported alloc granted in every cycle under overload showed zero
       demand at some boundaries, in the model and the RTL alike. When its burst of the
       last cycle came in the cycle's last three frames, that report had not arrived, and
       the report counted instead was 7 or 8 frames old, above the reset stale limit of 6.
     - settled in the specification
     - *Report age* in *Gerygone-DBA allocation and packing* gives the largest age of
       such a report, ``N * (ceil(R / N) + 1)`` frames for records accepted R frames late,
       and so the stale limit it needs, 8 at N = 4. The model and the RTL are unchanged,
       so firmware must write 8 at N = 4 in place of the reset value of 6, as *Known
       issues* in the README states. The fairness runs use status-reported allocs with
       the limit that *Report age* gives.
     - ``status_demand_gaps`` (top, ``make test``), and ``fairness_a`` and ``fairness_b``
       (``make accept`` as ``accept-top-fairness_a`` and ``accept-top-fairness_b``)
     - ``status_demand_gaps`` passes in ``make test`` on the final RTL, and ``fairness_a``
       in ``make accept`` on the RTL of the fourth review. ``fairness_b`` fails there
       (see DR-9).

Review of the fixes after release 1.0
-------------------------------------

A review of the fixes after release 1.0 and of the 50G-class mode read the requirements,
the plan and the released specification and worked cases through the change. The
50G-class mode is not built yet, so its findings have no test or run.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Result
   * - DR-17
     - Port 0 at N = 1 re-locks every 4,000 cycles behind full tables on ports 1 to 3.
       Its write-back lands after the next snapshot, at 3,000-cycle frames the deadline
       count is never reached, and at 200-cycle frames the snapshot event FIFO of
       ``gd_est`` overflows. A skip of late jobs alone fixes none of these.
     - serious
     - A frame ends only after its snapshot, and no snapshot of a port fires less than
       4,096 cycles after the one before (*Frame timing*). A job whose gather has not
       started before the first deadline of its cycle is skipped as a cycle without a job
       (*Cycle without a job*).
     - ``early_edges``, ``relock_commit``, ``short_period_skip`` and
       ``deadline_guard_t15`` (top), the frame timing bench of ``test-out``, the
       ``late-job`` tests of ``test-alloc`` and ``late_jobs`` of ``test-burst``, all in
       ``make test``
     - Passes in ``make test``.
   * - DR-18
     - At 10G with FEC a trim for an extra report slot frees words per grant, while a
       burst encoded as one block shrinks by fewer, so a later grant lands on a parity
       word or the burst ends past the frame.
     - serious
     - The trim counts freed words per burst and places every later grant again.
     - Not built: the one-block FEC belongs to the 50G-class mode.
     - None
   * - DR-19
     - An allocation record with 18-bit used words needs 65 bits.
     - minor
     - A narrower field or a record of two beats.
     - Not built: 50G-class mode.
     - None
   * - DR-20
     - The plan put the format version in ``ID``, which software uses to find the block.
     - minor
     - ``VERSION`` steps and ``ID`` keeps its value.
     - Not built: 50G-class mode. ``reset_values`` (top) reads both today.
     - None

Review of the fixed RTL
-----------------------

A review read the RTL and the documents changed by the fixes after release 1.0 (the
frame spacing, the skip of a late job, the calendar bit rule with its count RAM and the
record hold after a renumbering) and pressed their corner cases with unit bench and
top-level cases. Each fixed fault has a test that fails on the RTL before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 22 18 16

   * - Case
     - Failing case
     - Outcome
     - Fix
     - Test or run
     - Result
   * - RV-29
     - With a ``SNAPSHOT`` offset at or above one less than the deadline count, the
       first deadline of a cycle fires in the cycle after the boundary snapshot, the
       cycle in which ``gd_alloc`` posts the job. The job was not yet counted as waiting,
       so it was not judged late, it ran with its maps missed and ``no_job = 0``, and
       ``a_job_in_cycle`` fired.
     - fixed
     - A deadline in the cycle of the post makes the job late at once. It is never
       queued, ``job_late_o`` pulses, and ``job_wait_o`` is high in that cycle, so the
       markers of the cycle have ``no_job = 1``.
     - ``late-deadline-1`` of ``test-alloc``, ``snapshot_at_deadline`` and
       ``snapshot_at_deadline_idle`` (top), in ``make test``
     - Passes in ``make test``.
   * - RV-30
     - A late edge that realigns an own-timed frame measures ``P`` plus the overrun. With
       a nominal period of 131,071 and a source one cycle slower, the sum wrapped to 0 in
       the 17-bit period, so a frame would start in every cycle and ``a_start_spacing``
       fired. The fault predates release 1.0.
     - fixed
     - The sum saturates at 131,071, the largest ``PERIOD``, and *Frame timing* says so.
       Every frame then starts on the port's own timing, one cycle before its edge.
     - The frame timing bench of ``test-out`` (``make test``)
     - Passes in ``make test``.
   * - RV-31
     - The harness timer took the deadline rule of a frame from the ``SNAPSHOT`` offset in
       use in each cycle, so a commit that moved the offset across the deadline count left
       the boundary's own frame without a deadline, and ``MIN_MARGIN`` disagreed.
     - fixed (harness)
     - The timer keeps the rule of the snapshot that the frame used.
     - ``snapshot_at_deadline_idle`` (top, ``make test``)
     - Passes in ``make test``.
   * - RV-32
     - After a re-lock edge before the frame spacing, the frame started only at the
       spacing, so the port's frames, snapshots and deadlines lagged the edges for up to
       6 frames, and the maps of frames whose toggles came on time led them by as little
       as 5,818 cycles, or came after them, without a marker.
     - fixed
     - A re-lock edge starts its frame at the edge. A start that comes before the
       current frame's snapshot forces that snapshot and follows it one cycle later, and
       snapshots keep 4,096 cycles apart (*Frame timing*).
     - ``relock_early_lead``, ``relock_after_snapshot``, ``relock_late_commit``,
       ``relock_commit`` and ``early_edges`` (top), the frame timing bench of
       ``test-out``, all in ``make test``
     - Passes in ``make test``. The smallest lead at the pin is 9,728 cycles.
   * - RV-33
     - An edge exactly ``T + 1`` cycles after an own-timed start counted a re-lock but
       not the missing edge.
     - fixed
     - Both pulses fire in the cycle of that edge, and ``a_sync_pulses_together``
       allows them only there.
     - ``sync_missing_t_plus_1`` (top) and the frame timing bench of ``test-out``, in
       ``make test``
     - Passes in ``make test``.
   * - RV-34
     - A nominal period shorter than one snapshot's commit copy, settling and sweep
       overflowed the event FIFO of ``gd_est``, cut a window placement, or, with a
       commit at the boundary, stopped the port.
     - fixed
     - The snapshot spacing holds every snapshot 4,096 cycles after the one before. The
       longest work of a snapshot measured at the top level is 3,063 cycles.
     - ``snapshot_work``, ``snapshot_work_spaced``, ``short_lock_2000_n1``,
       ``short_lock_2000_n4``, ``short_lock_200_n1`` and ``short_lock_200_n4`` (top),
       in ``make test``
     - Passes in ``make test``. ``short_period_2000_n1``, ``short_period_2000_n4``,
       ``short_period_200_n1`` and ``short_period_200_n4``, which lower the period of a
       locked port, disagree with the harness timer by two cycles (README *Known issues*).
   * - RV-35
     - A re-lock edge soon after a boundary started its frame and fired that frame's open
       deadline before the job could start its gather. The allocator judged every job at
       the first deadline of its cycle, so at N = 2 or 4 the whole cycle was skipped and
       the maps of its later frames, whose deadlines were thousands of cycles ahead, were
       lost. An edge just before the boundary snapshot did the same through the forced
       snapshot, and an edge ``T + 1`` after an own-timed boundary start as well.
     - fixed
     - ``gd_top`` raises the late check at every snapshot of the port and, at N = 1, at
       the deadline. At N = 2 or 4 a job that starts after the first deadline runs, and
       one that has not started by the second snapshot is skipped, because it would find
       the power states and sweep of a later frame. ``gd_out`` drops the map whose
       deadline had passed, and its marker has ``no_job = 1``, also for a deadline in the
       cycle of the post.
     - ``relock_boundary_n4``, ``relock_boundary_n2``, ``relock_boundary_sweep``,
       ``relock_t_plus_1_cycle``, ``relock_before_boundary`` and ``late_first_frame_n2``
       (top), in ``make test``
     - The first five failed on the RTL before the fix. All six pass in ``make test``.
   * - RV-36
     - A job that starts its gather after the first deadline of its cycle writes back after
       that frame has started. A record for the frame could then be applied before the
       write-back, read the frame's history as 0 and fire ``a_record_after_wb``.
     - fixed
     - ``gd_est`` holds a record for a frame of the newest cycle until the write-backs of
       the job have landed, or until the job is skipped, as it does after a renumbering.
     - ``late_start_n4`` and ``late_start_n2`` (top), and ``short_lock_2000_n4``,
       ``short_lock_200_n4`` and ``snapshot_work_spaced``, which stopped on the assertion
       before the hold, in ``make test``
     - Passes in ``make test``.
