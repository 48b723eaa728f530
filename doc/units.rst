Gerygone-DBA units
==================

The block is split into one configuration unit, one shared allocator, and a set of
units per port. Each port has its own frame timing and emission (``gd_out``), record
ingest (``gd_rpt``), demand estimation (``gd_est``), calendar (``gd_cal``) and burst
builder (``gd_burst``). One hint intake (``gd_hint``) serves every port. The power
state (``gd_pwr``) and window (``gd_qwin``) units are not built yet. Every type named here is declared in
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
``epoch``          Snapshots since reset, valid from the snapshot cycle on.
``cycle_count``    Boundaries before the last one, valid from the boundary cycle on.
=================  ==================================================================

When a commit applies at a boundary in cycle t, ``gd_cfg`` changes ``port_cfg`` in
cycle t + 1. A unit that needs the new cycle's settings reads them from cycle t + 1 on.
``gd_out`` reloads its frames-left count from ``port_cfg.cycle_len`` in cycle t + 1.

gd_cfg
------

``gd_cfg`` holds the registers, the shadow SLA and ONU tables in single-port RAM, the
shadow calendar in flops, the written-entry marks, the commit logic and the interrupt
status. It drives the active port configuration ``port_cfg_o`` and, per port, the copy
streams ``sla_copy_o`` and ``onu_copy_o``. At every boundary pulse it sends the marked
entries of the port when a commit applies, and then a ``copy_done_o`` pulse, which it
sends at every boundary even when nothing was copied. ``sla_copy_t.recip`` is
``floor(2^17 / weight)`` from a constant table. A ``FRAME_NUM`` write gives a
``frame_load_o`` pulse with ``frame_load_value_o``. Each bit of ``port_evt_i`` is a
pulse that sets its status bit and increments its counter by one.

gd_out
------

``gd_out`` times the port's frames and drives ``frame_evt_o``. It takes whole maps from
``gd_burst`` on ``map_t*``, one map per frame in frame order, header first and
``map_tlast_i`` on the last beat, and sends them on ``gnt_t*`` through a skid buffer.
It owns the deadline. A map that is not complete at its deadline is cut, and beats of a
map whose deadline has passed are taken and dropped. One marker register per port holds
the marker that waits for the output buffer, and later misses merge into it. While
``cycle_skipped_i`` is high, the frames that reach their deadline belong to a cycle
without a job, and their maps are missed whole without waiting for a header.
It reports ``MAP_END`` and ``MIN_MARGIN`` through ``map_end_o`` and ``min_margin_o``.

gd_rpt
------

``gd_rpt`` takes the ``rpt`` stream into an ingest FIFO. In the snapshot cycle it puts a
marker (``est_rec_t.marker = 1``) behind the beats accepted before that cycle. When the
FIFO is full at the snapshot, ``rpt_tready_o`` stays low until the marker is in. It
drops beats of undefined type and ranging results (while ``gd_qwin`` is not present)
and counts them. Records and markers go to ``gd_est`` in acceptance order, and
``gd_est`` drops the records of a port whose rate is off, as of the last commit copy,
as bad tags without reading their entries.

gd_est
------

``gd_est`` holds the est entries of the port in two single-port RAMs, one for even and
one for odd alloc indices, the active ONU valid, profile and calendar bits in flops,
the active-alloc bitmap in flops, and the port epoch. It applies records, markers,
commit copies, the poll sweep and write-backs as *Gerygone-DBA allocation and packing*
states. After a boundary marker it takes the commit copies until ``copy_done_i``, runs
the sweep, and raises ``gather_ready_o`` until ``gather_start_i`` when the boundary
posted a job. ``gd_burst`` tells it so with ``job_open_i`` in the boundary cycle, and the
flag waits with the snapshot event for its marker. After a marker that is not a boundary
it runs the sweep alone. It keeps the last frame ``L`` of the newest cycle for the
traffic update of each record, taken with the record when it enters the apply pipeline.

On ``gather_start_i`` it walks each half's bitmap from the job's rotation start, reads
each entry whose bit is set, forms its demand, clears bits as the bitmap rule allows,
and sends every work item on lane 0 (even) or lane 1 (odd) of ``gather_item_o``, each
lane in work-list order. ``gather_done_o[h]`` pulses once lane h has sent its last item,
or once the walk of half h found none. The item's ``demand`` is ``d`` in payload words.
It applies ``hist_wb_i`` write-backs with the job's epoch.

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
on ``port_evt_o[p]``. The dynamic region starts ``dyn_start_i`` are 0 while the regions
ahead of it are not built.

gd_burst
--------

``gd_burst`` opens a cycle context at every boundary while it holds fewer than four, and
drives ``job_open_o`` in that cycle. At a boundary with four contexts held it opens none,
and ``cycle_skipped_o`` stays high until the next boundary that opens one. It takes the
grant records of a job, links them per ONU, packs them into the
frames of the cycle, writes the packed entries with their frame index into the map
RAM, and sends the history and credit write-backs on ``hist_wb_o``. At the snapshot of
each frame of the cycle, and at the boundary snapshot once packing is done, it
assembles that frame's map and sends it to ``gd_out``. It raises
``port_evt_o.burst_shortened`` once for each alloc that lost words.

gd_cal
------

``gd_cal`` holds the active calendar of its port in flops and the port's hint store in
a 1R1W RAM. At a boundary where a commit applies, ``gd_cfg`` sends the port's 64
calendar entries on ``cal_copy_o``, each with the SLA and ONU fields that place it,
and ``gd_cal`` then reads the generation of each used entry's alloc from ``gd_est``
through ``gen_req_o`` and ``gen_rsp_i``. It computes the slot anchors, the slot order
and the calendar region once per copy. It drives ``dyn_start_o`` for ``gd_alloc`` and
``gd_burst``, raises ``copy_busy_o`` from the cycle after an applied boundary until the
copy has ended, and gives ``gd_hint`` the alloc-ID and maximum of every used
low-latency entry on ``ll_view_o``. For each frame that ``gd_burst`` assembles it
gives the number of calendar grants and then the grants in map order, with the size of
each low-latency entry from the hint store, and pulses ``hint_stale_o`` for every
stored hint dropped at use.

gd_hint
-------

``gd_hint`` takes the ``hint`` stream, one hint per cycle. It stamps each hint with
the map frame of its port in the cycle of acceptance, compares the alloc-ID with all
64 entries of the port's ``ll_view_i`` in parallel, and either writes the hint into the
port's hint store through ``hint_write_o`` or drops it and pulses the matching bit of
``hint_evt_o``, which ``gd_cfg`` counts and raises in ``IRQ_GLB``. Its latency from
acceptance to the store write is fixed and shorter than the delay with which
``gd_cal`` reads the store after a snapshot, so a hint accepted before a snapshot is
always in the store when that frame is assembled.
