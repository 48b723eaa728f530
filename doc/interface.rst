Gerygone-DBA interface specification
====================================

Gerygone-DBA builds the upstream bandwidth map of up to four XGS-PON ports. It takes
allocation records from the upstream deframer of each port, mobile scheduling hints and
ONU wake requests, and it gives each port's framer one map of grant descriptors per
125 us frame. Firmware provisions it through a 32-bit AXI4-Lite slave. This document is
what you see at the ports and registers of the top level ``gd_top``. The arithmetic of
demand estimation, allocation and packing is fixed to the bit in *Gerygone-DBA
allocation and packing*, and the unit boundaries are in *Gerygone-DBA units*.

All quantities of upstream time are counted in words. A word is 32 bits of the upstream
line, so a 125 us frame holds 38,880 words at 9.95328 Gb/s and 9,720 words at
2.48832 Gb/s. Times inside the block are counted in clock cycles.

Parameters
----------

=================  =======  ==========================================================
Parameter          Default  Meaning
=================  =======  ==========================================================
``NUM_PORTS``      4        Number of PON ports, 1 to 4.
``NUM_ONUS``       256      ONUs per port, a power of two from 4 to 256.
``NUM_ALLOCS``     1024     Alloc entries per port, a power of two from 8 to 1,024.
``EPOCH_BITS``     16       Bits of the epochs that an est entry compares, 9 to 16. Every value gives the same results, and a small one lets a test reach the epoch wrap quickly.
=================  =======  ==========================================================

Field widths in descriptors and registers do not change with the parameters. An index
at or above the parameter is out of range.

Ports
-----

There is one clock and one active-low asynchronous reset. Every stream is AXI4-Stream
with 64-bit ``tdata``. One beat carries exactly one descriptor, so streams have no
``tkeep`` and only the grant stream has ``tlast``.

=========================  ====  =========  ==============================================
Port                       Dir   Width      Description
=========================  ====  =========  ==============================================
``clk_i``                  in    1          Clock, nominally 425 MHz.
``rst_ni``                 in    1          Asynchronous reset, active low.
``s_axil_awaddr_i``        in    16         AXI4-Lite write address (byte address).
``s_axil_awprot_i``        in    3          Ignored.
``s_axil_awvalid_i``       in    1
``s_axil_awready_o``       out   1
``s_axil_wdata_i``         in    32
``s_axil_wstrb_i``         in    4          Byte strobes, see *Register access*.
``s_axil_wvalid_i``        in    1
``s_axil_wready_o``        out   1
``s_axil_bresp_o``         out   2          OKAY (0) or SLVERR (2).
``s_axil_bvalid_o``        out   1
``s_axil_bready_i``        in    1
``s_axil_araddr_i``        in    16
``s_axil_arprot_i``        in    3          Ignored.
``s_axil_arvalid_i``       in    1
``s_axil_arready_o``       out   1
``s_axil_rdata_o``         out   32
``s_axil_rresp_o``         out   2          OKAY (0) or SLVERR (2).
``s_axil_rvalid_o``        out   1
``s_axil_rready_i``        in    1
``irq_o``                  out   1          Level, OR of the enabled interrupt status bits.
``frame_sync_i``           in    P          One toggle per downstream frame and port.
``rpt_tdata_i``            in    P x 64     Allocation records and ranging results.
``rpt_tvalid_i``           in    P
``rpt_tready_o``           out   P
``gnt_tdata_o``            out   P x 64     Map headers, grants and truncation markers.
``gnt_tvalid_o``           out   P
``gnt_tready_i``           in    P
``gnt_tlast_o``            out   P          Set on the last beat of every map.
``hint_tdata_i``           in    64         Mobile scheduling hints for all ports.
``hint_tvalid_i``          in    1
``hint_tready_o``          out   1
``wake_tdata_i``           in    64         Wake requests for all ports.
``wake_tvalid_i``          in    1
``wake_tready_o``          out   1
=========================  ====  =========  ==============================================

P is ``NUM_PORTS``. Per-port vectors are packed arrays with port 0 in the lowest slice.

Reset
-----

``rst_ni`` is asserted asynchronously and released through a reset synchronizer, so the
logic leaves reset two cycles after the pin rises. After that the block clears its
shadow and active tables with an initialization sweep of 1,024 cycles. Until the sweep
has finished, ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``, every
``rpt_tready_o``, ``hint_tready_o`` and ``wake_tready_o`` are held low, and
``gnt_tvalid_o`` and ``irq_o`` are low. Bit 0 of ``STATUS`` reads 1 once the sweep is
done. There is one clock domain and one reset, so no part of the block is reset alone.

After reset every register holds its reset value, every table entry is invalid, every
port is off, and every port is unlocked. A port stays unlocked, issues no frame events
and emits no map until it sees its first ``frame_sync_i`` edge. Edges of ``frame_sync_i``
before the initialization sweep has finished are ignored.

Descriptor formats
------------------

Bits 63:60 of every beat hold the descriptor type. A beat whose type is not one that the
stream carries is dropped and counted. Reserved fields are sent as zero and ignored on
receipt.

======  ========================  ===========================
Type    Descriptor                Stream
======  ========================  ===========================
0x1     Allocation record         ``rpt``
0x2     Ranging result            ``rpt``
0x3     Hint                      ``hint``
0x4     Wake request              ``wake``
0x8     Map header                ``gnt``
0x9     Grant                     ``gnt``
0xE     Truncation marker         ``gnt``
======  ========================  ===========================

A tag names an alloc entry and its generation. It is 14 bits, the generation in bits
13:10 and the alloc index in bits 9:0. Each grant carries the tag of its alloc entry, and
the deframer returns it in the allocation record, so the block needs no search by
alloc-ID on the upstream side.

Allocation record (type 0x1), one for every allocation received by the deframer:

=======  ===============  ==================================================================
Bits     Field            Meaning
=======  ===============  ==================================================================
63:60    type             0x1
59       reserved
58       report_valid     The allocation carried a buffer occupancy report.
57:44    tag              Tag of the grant that the allocation answered.
43:36    frame            Bits 7:0 of the number of the frame in which the allocation was sent.
35:16    occupancy        Reported buffer occupancy in words, valid when report_valid is 1.
15:0     used             Words of the allocation that carried data (not idle words).
=======  ===============  ==================================================================

Ranging result (type 0x2):

=======  ===========  ===========================================================
Bits     Field        Meaning
=======  ===========  ===========================================================
63:60    type         0x2
59:52    onu          ONU index.
51:44    frame        Bits 7:0 of the frame number of the ranging grant.
43:20    reserved
19:0     offset       Signed arrival offset in words, measured by the deframer.
=======  ===========  ===========================================================

Hint (type 0x3):

=======  ==============  ==========================================================
Bits     Field           Meaning
=======  ==============  ==========================================================
63:60    type            0x3
59:58    port            Port number.
57:56    reserved
55:42    alloc_id        Alloc-ID that the hint names.
41:32    reserved
31:16    target_frame    Frame number in which the grant is wanted.
15:0     size            Payload words wanted in that frame.
=======  ==============  ==========================================================

Wake request (type 0x4):

=======  ========  ======================
Bits     Field     Meaning
=======  ========  ======================
63:60    type      0x4
59:58    port      Port number.
57:56    reserved
55:48    onu       ONU index.
47:0     reserved
=======  ========  ======================

Map header (type 0x8), the first beat of every map:

=======  ============  ===================================================
Bits     Field         Meaning
=======  ============  ===================================================
63:60    type          0x8
59:58    port          Port number.
57:56    reserved
55:40    frame         Number of the frame that the map describes.
39:24    grant_count   Number of grant beats that follow.
23:0     reserved
=======  ============  ===================================================

Grant (type 0x9):

=======  ===============  ==================================================================
Bits     Field            Meaning
=======  ===============  ==================================================================
63:60    type             0x9
59:58    kind             0 dynamic, 1 calendar, 2 report, 3 window (discovery or ranging).
57:56    profile          Burst profile of the ONU, 0 to 2.
55       burst_first      This grant opens a burst. Guard, preamble and delimiter precede it.
54       report_request   The ONU is asked for a buffer occupancy report in this allocation.
53:40    tag              Tag of the alloc entry. A window grant carries its window field here.
39:32    onu              ONU index. A discovery grant carries 0xFF.
31:16    start            Word offset in the frame where the allocation's payload starts.
15:0     size             Payload words of the allocation.
=======  ===============  ==================================================================

In a window grant (kind 3), bits 53:40 hold the window field in place of a tag. A framer
tells a ranging grant from a discovery grant by bit 53 alone. A discovery grant carries
ONU 0xFF, and a ranging grant carries its ONU.

=======  ===============  ==================================================================
Bits     Field            Meaning
=======  ===============  ==================================================================
53       ranging          1 in the grant of a ranging window, 0 in the grant of a discovery window.
52:40    reserved
=======  ===============  ==================================================================

Truncation marker (type 0xE), the last beat of one or more maps that missed their
deadline (see *Map emission and deadline*):

=======  ============  ===================================================================
Bits     Field         Meaning
=======  ============  ===================================================================
63:60    type          0xE
59:58    port          Port number.
57:56    reserved
55:40    frame         Number of the newest frame whose map the marker covers.
39:24    grants_sent   Grant beats of that map that were sent before the cut.
23:17    reserved
16       no_job        A covered map was missed before the job of its cycle started.
15:0     maps_missed   Maps that the marker covers, 1 to 65,535.
=======  ============  ===================================================================

Burst layout
~~~~~~~~~~~~

A burst is the guard time, then the preamble and delimiter of the ONU's burst profile,
then the payload of its allocations back to back. With FEC enabled in the profile, each
allocation's payload of ``x`` words occupies ``wire(x) = x + 8 * ceil(x / 54)`` words on
the line. Without FEC ``wire(x) = x``. A burst whose first grant starts at word ``s``
therefore occupies the words from ``s - guard - preamble`` up to the end of its last
allocation, ``start + wire(size)`` of the last grant. Bursts of one map never overlap,
the guard included, and no burst crosses the frame end. Within a burst the grants are
contiguous: each grant after the first starts where the previous one's ``wire(size)``
ends.

Frame timing
------------

Each port times its frames from its ``frame_sync_i`` input, which toggles once per frame
and may come from another clock. The input passes a two-flop synchronizer and an edge
detector. The edge time is the cycle that follows the third rising clock edge at which
the new level of ``frame_sync_i`` is sampled, and a frame that starts on an edge has
``c = 0`` in that cycle. The port counts
the cycles since its current frame started (the frame count ``c``) and keeps a measured
period ``P``, which starts at the nominal period of the ``SYNC`` register. A ``SYNC`` write
that changes the nominal period replaces ``P`` with it at once, whatever was measured. ``T`` is the
sync tolerance of the same register.

==================================  ============================================================
Edge or count                       What happens
==================================  ============================================================
First edge while unlocked           The port locks, and frame 0 (or the loaded number) starts.
Edge with ``P - T <= c <= P``       A new frame starts at the edge. ``P`` becomes the cycles since the previous edge when that edge started or realigned the previous frame.
``c`` reaches ``P`` with no edge    A new frame starts on the port's own timing, and the port waits ``T`` cycles for the edge.
Edge within ``T`` after such start  The frame count restarts at 0 at the edge. No new frame, number or event. ``P`` becomes the cycles since the previous edge, at most 131,071, when that edge started or realigned the frame before.
No edge within ``T`` after it       The edge is missing. ``STATUS.sync_missing`` is set and counted in the cycle in which ``c`` is ``T + 1``.
Edge with ``T <= c < P - T``        The port re-locks. ``STATUS.sync_relock`` is set and counted in the cycle of the edge, and ``P`` is not changed. A new frame starts at the edge.
==================================  ============================================================

An edge inside the first ``T`` cycles of a frame that started or was realigned on an
edge is also a re-lock edge. An edge ``T + 1`` cycles after a start on the port's own
timing is both: the edge is missing and the port re-locks, so both bits are set and both
counters count in the cycle of that edge.

A frame ends only after its snapshot. When a frame is due to start, by an edge, by ``c``
reaching ``P`` or by a re-lock, and the snapshot of the current frame (below) has not
fired, the frame count restarts at 0 all the same, the snapshot fires in that cycle or as
soon as the snapshot spacing allows, and the new frame starts in the cycle after the
snapshot, with the count running on from the edge or from ``P``. Its deadline fires with
that start, so its map is missed and marked. An edge while
such a start waits is taken by the table, counted from the restarted count: it can realign
the count or re-lock the port again, which restarts the count, but it starts no further
frame. The first frame after lock has no snapshot before it and starts at once.

No snapshot fires less than 4,096 cycles (``SnapshotSpacing`` of ``gd_pkg``) after the
previous snapshot of the port. A snapshot due earlier fires in the first cycle that the
spacing allows. The spacing exceeds the longest commit copy, settling and sweep of one
snapshot, so every snapshot of a port finds the work of the one before it done, whatever
the edges and the nominal period do.

A re-lock therefore keeps the port's frames on the edges. When the source jumps, only the
frame that the jump cuts short and the map of the frame that its edge starts are affected:
that map is missed and marked unless its last beat had entered the output buffer before
the edge. The maps of the frames after it are timed from their own edges. This holds
at every N: a job whose gather has not started when the edge fires that map's deadline
runs on for the later frames of its cycle (see *Cycle without a job*). The period
follows a source that is slower or faster than ``P`` by up to ``T`` cycles a frame, so the
reset tolerance of 8 cycles covers a source 100 ppm off the nominal period (5.3 cycles).
Each event below fires in the cycle in which ``c`` equals its time, unless the snapshot
spacing or a waiting start moves it as above. Every frame start increments the frame
number by one, modulo 2^16, except at a frame that takes a written number.
Firmware sets the frame number through ``FRAME_NUM``. A write only renumbers frames.
It changes no timing, and it never moves a cycle boundary, because the frames-left count
places the boundaries.

Three events per frame are derived from the frame count of frame ``n``. Each fires at most
once per frame, even when a late edge restarts the count.

==================  ==============================  ======================================================
Event               Time in frame n                 What happens
==================  ==============================  ======================================================
Snapshot S(n+1)     ``c == snapshot_offset``        The inputs of the map of frame n+1 are closed.
Cycle boundary      at S(n+1) when frames left = 0  A pending commit is applied, frames left is reloaded with N - 1, and an allocation job for frames n+1 to n+N is posted.
Deadline D(n+1)     ``c == P - 8,520``              The last beat of the map of frame n+1 must have been accepted.
==================  ==============================  ======================================================

The deadline comes 8,500 cycles (20 us) and a guard of 20 cycles before the end of the
period. The guard covers an edge 15 cycles early (the largest ``T``), the three cycles from
the ``frame_sync_i`` toggle to the edge, and a last beat that waits in the output buffer.
A map that is not missed therefore has its last beat taken at least 8,501 cycles before
the toggle that starts its frame on time, when the framer takes every beat that is offered
from the deadline on (``make test-out`` measures this lead at ``T = 15``). A snapshot
offset at or above the deadline count moves the deadline to the cycle after the snapshot.

A frame that ends before its deadline count, after a re-lock or a ``SYNC`` write that
lowers the nominal period below the count, fires a deadline that is still open in the cycle
of the next frame start, so the map is missed unless its last beat had already entered the
output buffer, and a snapshot due at count 0 comes one cycle later. Since a frame ends only
after its snapshot, every frame has exactly one snapshot and one deadline, in that
order, whatever the ``SNAPSHOT`` offset. An offset at or above ``P``
fires the snapshot at the frame end as above, so every map is then missed.

Any nominal period is accepted. The requirements fix 53,125 cycles a
frame. With a nominal period below 8,521 the deadline count is 0 and every map is missed.
With one below 4,096 the snapshot spacing holds every frame start, so each frame lasts
about 4,096 cycles. Neither stops the port.

The frames-left count is 0 after reset, so the first snapshot after lock is a cycle
boundary. At other snapshots it counts down by one. N is the DBA cycle length of the
port, 1, 2 or 4 frames, as committed. A new N that is committed at a boundary applies to
the cycle that starts at that boundary.

Loading the frame number
~~~~~~~~~~~~~~~~~~~~~~~~

The frames of one DBA cycle are numbered at its boundary, so that the window placement,
the calendar walk, the hint check and the maps of the cycle all use the same frame
numbers. A ``FRAME_NUM`` write to a locked port therefore takes effect at the port's next
cycle boundary. The boundary cycle is the snapshot cycle of a boundary.

* A write whose response is first valid in a cycle before the boundary cycle is taken at
  that boundary. A write whose response is first valid in the boundary cycle or later
  waits for the next boundary.
* The snapshot of the boundary that takes a write with the value ``W`` closes the map of
  frame ``W``. The frame that starts after that boundary takes the number ``W``, and the
  frames after it count up from there. The frame in which the boundary falls keeps its
  number.
* A write is pending from the cycle after the one in which its response is first valid
  until the boundary that takes it. A second write before that boundary replaces the
  first, and the value of the last one is taken.
* At a boundary into whose first frame a window of the last cycle runs, a pending write
  is held and taken at the next boundary, as a commit is (see *Commit*). It is then
  pending in the cycle after that boundary, so no window of the new cycle runs into the
  cycle after it, and the write is taken one cycle later at the latest.
* A port whose rate is off has its frames and boundaries once locked, and it takes a
  write at its next boundary in the same way.
* When a commit that changes N applies at the boundary that takes a write, the cycle
  that starts there has the new N and its frames are numbered ``W`` to ``W + N - 1``.

While the port is unlocked, a write loads the number at once, and the first edge starts
the frame with the loaded number. The port is unlocked until the cycle in which its
first frame starts, so a write whose response is first valid in that cycle or later is
pending.

Bit 17 of the port's ``STATUS`` register, ``frame_pending``, shows a pending write. It
is a level, not a sticky bit, and a write to ``STATUS`` does not change it. A read
returns the bit as it stands in its read cycle, the cycle after the one in which its
address is accepted. A read of ``STATUS`` is never held, so a read whose address
is accepted in cycle ``a`` returns the bit of cycle ``a + 1``.

* For a write to a locked port whose response is first valid in cycle ``t``, the bit
  reads 1 in every cycle from ``t + 1`` up to and including the cycle before the
  boundary cycle of the boundary that takes the write. It reads 0 from that boundary
  cycle on, unless a later write is pending.
* When the boundary cycle is ``t + 1``, that boundary takes the write and the bit never
  reads 1 for it.
* At a boundary that holds the write because a window runs into the new cycle, the bit
  reads 1 in the boundary cycle and after it, also for a write whose response is first
  valid in the cycle before that boundary cycle. It reads 0 from the boundary cycle
  of the next boundary, which takes the write.
* A second write while the bit reads 1 keeps it at 1 without a break, and the boundary
  that takes the last value clears it. A write whose response is first valid in the
  boundary cycle that takes an earlier write waits for the next boundary, so the bit
  reads 0 in that boundary cycle and 1 from the cycle after it.
* A write to an unlocked port loads the number at once and never sets the bit. A write
  whose response is first valid in the cycle in which the first frame starts, or later,
  is pending and sets the bit as above.
* A port whose rate is off shows the bit in the same way as a port whose rate is on.
* The bit reads 0 after reset, and a reset drops a pending write. No register resets
  one port, so nothing else clears the bit.

A read whose address is accepted in or after the cycle in which the write's response is
first valid, and which returns 0 in bit 17, shows that the boundary that takes the write
has come. The frame that starts after that boundary has the written number. Between
that boundary cycle and the frame start ``FRAME_NUM`` still reads the number of the
current frame.

A read of ``FRAME_NUM`` returns the number of the current frame. It shows a written
number from the start of the frame that takes it, and it never shows a pending write.

Every unit of the port follows the numbers of the maps. The calendar due check and the
window placement use the number of each frame of the cycle, counted from the boundary
(see *Calendar* and *Quiet windows*), and the map header carries it. Stored hints keep
the frame that they were accepted for (see *Hints*). The ranging flag keeps the frame
bits of the header that carried its grant (see *Ranging results*). The grant history of
each alloc and the report age hold frame numbers as the maps carried them, so frame bits
from before a renumbering are compared with the new numbers as they stand.

Snapshot rule
~~~~~~~~~~~~~

A beat accepted on ``rpt``, ``hint`` or ``wake`` in a cycle before the snapshot cycle of
its port belongs to the inputs of the map that the snapshot closes. A beat accepted in
the snapshot cycle or later does not. The rule applies at acceptance, whatever the depth
of the queues behind the port. The first map built from a record accepted before S(n+1)
is the map of frame n+1 when S(n+1) is a cycle boundary, and the map of the next cycle
otherwise.

Map emission and deadline
~~~~~~~~~~~~~~~~~~~~~~~~~

The map of frame n+1 is emitted after S(n+1), once its allocation and packing are done.
It is a map header, then ``grant_count`` grants in ascending ``start`` order, with
``gnt_tlast_o`` on the last beat (on the header when there are no grants).

When the deadline D(n+1) passes before the last beat of the map entered the port's output
buffer, the map is missed. The port stops the map, sets ``STATUS.deadline_miss``, raises interrupt event 0,
adds one to ``CNT_MISS`` and owes the framer a truncation marker for it. A map whose
header had not been sent is missed whole, and its beats are dropped when they arrive.
Grants that were not sent are lost, and the history of their allocs keeps them as
granted. ``CNT_MISS`` therefore counts missed maps, never markers.

A map is built only from the calendar grants and the power states of its own frame. When
the burst builder of a port falls so far behind its snapshots that those are no longer
there, it does not send the map. That map is missed at its deadline like a map whose
header was not sent, with the same status bit, interrupt event, count and marker
(``grants_sent = 0``, ``no_job = 0``). Its grants stay in the history as granted. This
needs a burst builder a whole frame behind, which the timing rules exclude.

Truncation markers
~~~~~~~~~~~~~~~~~~

A marker waits in the port until the output can take it, and it goes out ahead of any
later map. When a map is cut after its header was sent, its marker follows the grants
that were sent, so the framer sees the header, ``grants_sent`` grants and the marker
with ``gnt_tlast_o``. A map that is missed whole gets a marker with
``grants_sent = 0``.

A miss that occurs while an earlier marker is still waiting is merged into that marker.
The waiting marker takes the ``frame`` and ``grants_sent`` of the newer miss, its
``maps_missed`` grows by one (it stays at 65,535 once there), and its ``no_job`` bit is
the OR of both. A marker with ``maps_missed = m`` and ``frame = f`` covers the maps of
the last ``m`` frames up to and including ``f``. No map is sent between the maps that a
marker covers, because no header passes a waiting marker. The framer can therefore rely
on these rules.

* Every missed map is covered by exactly one marker, and the ``maps_missed`` fields of
  the markers add up to the increase of ``CNT_MISS``.
* A map that is sent whole is covered by no marker.
* A framer that takes every beat when it is offered gets one marker per missed map,
  each with ``maps_missed = 1``.

A marker stops waiting when it enters the two-beat output buffer of the port. While the
framer holds ``gnt_tready_i`` low, that buffer holds at most two beats of the map or
marker it had taken, and every later miss is merged into one waiting marker. How a run
of misses is split between markers depends on where the hold started within the output
buffer, so a test checks the rules above rather than a marker count.

Cycle without a job
~~~~~~~~~~~~~~~~~~~

The job of a DBA cycle is skipped in two cases.

* The burst builder of a port holds the packed grants of at most four DBA cycles, each
  from its boundary until every map of the cycle has been taken by the output. At a
  boundary at which it still holds four cycles, the job of the new cycle is skipped and
  no job is posted.
* A posted job is late when its gather has not started in a cycle before the next
  snapshot of its port, or, in a cycle of one frame, before the deadline of that frame,
  which comes first. At N = 2 or 4 that snapshot is the second of the cycle, so the job
  may start after the first deadline, and later it would find the power states and the
  sweep of a later frame. A late job is skipped in the cycle of that snapshot or
  deadline. It leaves the allocator's queue, or the allocator drops it while it waits
  for its port, and no unit of the port waits for it.

A skipped job gives no grant, and the allocator and the other ports' jobs are not held
up. The port's state changes as *Gerygone-DBA allocation and packing* states for a
skipped job, so the demand of every alloc is kept for the next job. The job number
``K`` of later jobs still counts the skipped boundary. The boundary that finds a job
late posts its own job as usual, so the port runs normally again from the first job
that starts in time, with no reset.

A map whose deadline passes while the job of its cycle has not started its gather is
missed at that deadline, counted in ``CNT_MISS`` and raised as above. Its marker has
``grants_sent = 0`` and ``no_job = 1``, unless it is merged into a marker that is still
waiting, which then has ``no_job = 1`` as well. This holds for every frame of a skipped
cycle, and at N = 2 or 4 also for the first frame of a cycle whose job starts late. Such
a job runs as usual. The map of its first frame is dropped when it arrives, and its
grants stay in the history as granted, as for any missed map. The maps of the later
frames of its cycle are built and sent by the rules above. A re-lock edge that starts a
frame soon after a boundary, before the job could start, therefore loses only the map of
that frame. A marker with ``no_job = 1`` shows that the job of its frame's cycle had not
started its gather by the frame's deadline. When each marker covers one map, the
job was skipped if every frame of its cycle has such a marker, and it started late
otherwise. A merged marker carries the OR of the bits of its misses, so it does not tell
the two apart. A job that starts before the
first deadline of its cycle never gives one.

The output takes or drops every beat of a map by the map's deadline, and every deadline
of a cycle comes before the next boundary. A port whose jobs end before its next
snapshot (see *Write-back* in *Gerygone-DBA allocation and packing*) therefore holds at
most one earlier cycle at a boundary, whatever the framer does, and framer backpressure
never skips a job. A skip for want of a context needs jobs that end after the next
snapshot, which is outside the timing rules, or a burst builder run alone against a
stream that is never drained.
A late job needs a job queue or a settling of the port that is slower than the time
from the boundary to the second snapshot of the cycle (the deadline at N = 1), for example four ports with full tables under
overload at a short nominal period, or a snapshot offset close to the deadline count. A
reference model need not follow a skip for want of a context. The top-level tests that
start every job before its first deadline check that no marker has ``no_job = 1``. The burst builder bench
checks both skips, and the allocator bench checks which jobs are late.

Framer backpressure
~~~~~~~~~~~~~~~~~~~

A framer may hold ``gnt_tready_i`` low for any time. Only its own port is affected, and
every job of the port runs as usual. Every map whose deadline passes during the hold is
missed, and its grants stay in the history as granted, so the port's est state and the
maps of every later job equal the reference model's. A top-level test of this rule
holds ``gnt_tready_i`` of one port low for eight frames of 53,125 cycles, with all four
ports at 10G, full tables and overload, and then releases it. It expects the following.

* The maps of the other three ports match the model bit for bit throughout.
* When the hold ends, the held port sends at most two beats that were in its output
  buffer, then markers by the rules above with ``no_job = 0``, whose ``maps_missed``
  add up to the increase of ``CNT_MISS`` and to the number of maps that were not sent
  whole (at least seven).
* Every map of the held port whose header is sent after the hold matches the model bit
  for bit, including the maps of the next DBA cycle.
* No assertion fires, and ``STATUS.deadline_miss`` is set.

A port whose rate is off emits no maps, posts no jobs, and drops every record that it
accepts as an unknown tag.

Register access
---------------

Registers are 32 bits wide and word aligned. Writes to a register with ``wstrb`` other
than ``0xF`` are accepted and ignored with an OKAY response. Reads and writes of an
address that is not in the map get SLVERR whatever ``wstrb`` is, and a read then returns
zero. Bits that a register does not define read 0 and are ignored on write. A read of a
WO register returns 0, and a write to an RO register is ignored with an OKAY response.
The write address and write data channels are independent, and the slave takes a write
when it has both. One write and one read can be in progress at once, and they are
independent of each other.
A write's response follows its effect, so a read issued after a write response sees the
written value.

Registers marked *shadow* are copied into use at the port's next cycle boundary after a
commit request. A read of a shadow register returns the value written, not the value in
use. Registers marked *live* take effect at once.

Global registers
~~~~~~~~~~~~~~~~

=========  ================  ======  ==============================================================
Offset     Name              Access  Fields
=========  ================  ======  ==============================================================
0x0000     ``ID``            RO      0x47444241
0x0004     ``VERSION``       RO      0x00010000
0x0008     ``CONFIG``        RO      [3:0] NUM_PORTS, [15:4] NUM_ONUS, [31:16] NUM_ALLOCS
0x000C     ``STATUS``        RO      [0] initialization done
0x0010     ``IRQ_STATUS``    RW1C    bit 8p + e for port p and event e, see below
0x0014     ``IRQ_ENABLE``    RW      same layout, reset 0
0x0018     ``IRQ_GLB``       RW1C    [7:0] global events, see *Global interrupts*
0x001C     ``IRQ_GLB_EN``    RW      [7:0] same layout, reset 0
0x0020     ``TBL_SEL``       RW      [3:0] table, [9:8] port, [25:16] index
0x0024     ``TBL_CMD``       WO      1 reads the entry into ``TBL_DATA``, 2 writes ``TBL_DATA`` into the entry
0x0030     ``TBL_DATA0``     RW      entry word 0
0x0034     ``TBL_DATA1``     RW      entry word 1
0x0038     ``TBL_DATA2``     RW      entry word 2
0x003C     ``TBL_DATA3``     RW      entry word 3
0x0040     ``HINT_LATE``     RC      hints dropped because their target snapshot had closed
0x0044     ``HINT_FAR``      RC      hints 16 or more frames after the map frame
0x0048     ``HINT_UNKNOWN``  RC      hints for an alloc-ID that is not a low-latency calendar alloc
0x004C     ``HINT_SIZE``     RC      hints above the alloc's maximum
0x0050     ``HINT_STALE``    RC      stored hints dropped at use
0x0054     ``HINT_TYPE``     RC      beats of another type on ``hint``, or with a port out of range
0x0058     ``WAKE_DROP``     RC      wake requests for an ONU that is not provisioned
0x005C     ``WAKE_TYPE``     RC      beats of another type on ``wake``, or with a port out of range
=========  ================  ======  ==============================================================

Interrupt events, per port: 0 deadline miss, 1 sync missing or re-lock, 2 overcommit,
3 burst shortened, 4 commit applied, 5 commit refused, 6 record dropped, 7 equalization
delay posted, window skipped or ranging request refused. A status bit is set by the event and cleared by writing 1. ``irq_o``
is the OR of ``IRQ_STATUS & IRQ_ENABLE`` and ``IRQ_GLB & IRQ_GLB_EN``. When an event and a clearing write hit the same
bit in one cycle, the bit stays set.

Registers marked RC are cleared by a write of any value, and a read does not clear them.
Counters marked RC saturate at 0xFFFFFFFF, and an event in the cycle of the clearing
write is counted after the clear.

Port registers
~~~~~~~~~~~~~~

Port p occupies 0x0100 + 0x100 * p. Access to the block of a port at or above
``NUM_PORTS`` gets SLVERR.

=======  =====================  ======  =======  =========================================================================
Offset   Name                   Access  Reset    Fields
=======  =====================  ======  =======  =========================================================================
0x00     ``PORT_CTRL``          shadow  0        [1:0] rate (0 off, 1 2.5G, 2 10G), [5:4] cycle length (0 N=1, 1 N=2, 2 N=4)
0x04     ``COMMIT``             RW      0        write [0]=1 requests a commit. Read: [0] pending, [1] last refused (set by a refusal, cleared when a later commit applies), [7:4] last refusal reason, [31:16] commits applied
0x08     ``FRAME_NUM``          live    0        [15:0] number of the current frame. A write to a locked port numbers the frame after its next cycle boundary (see *Loading the frame number*).
0x0C     ``SNAPSHOT``           shadow  0        [15:0] snapshot offset in cycles
0x10     ``SYNC``               live    see      [16:0] nominal period (reset 53,125), [27:24] tolerance T (reset 8)
0x14     ``PROFILE0``           shadow  0        [7:0] guard words, [15:8] preamble and delimiter words, [16] FEC
0x18     ``PROFILE1``           shadow  0        same
0x1C     ``PROFILE2``           shadow  0        same
0x20     ``POLL``               shadow  0x0407   [3:0] poll interval as a power of two of frames (3 to 7), [15:8] poll grant words
0x24     ``STALE``              shadow  6        [3:0] stale limit in frames (1 to 8). At N = 4 the reset value lets reports go stale between grants (see *Report age* in *Gerygone-DBA allocation and packing*).
0x28     ``DISCOVERY``          shadow  0        [15:0] discovery period in frames (0 off), [31:16] window length in words
0x2C     ``REPORT``             shadow  0x0404   [7:0] report grant words, [15:8] window grant words ``Wg`` (1 to 255)
0x30     ``STATUS``             RW1C    0        sticky: [0] sync missing, [1] sync re-lock, [2] deadline miss, [3] overcommit, [4] burst shortened, [5] commit refused, [6] record bad tag, [7] record bad type, [8] ranging result dropped, [9] window skipped, [10] equalization delay lost, [11] ranging request refused. RO level: [16] locked, [17] ``FRAME_NUM`` write pending (see *Loading the frame number*)
0x34     ``PERIOD``             RO      53,125   [16:0] measured period P
0x38     ``MAP_END``            RO      0        [16:0] cycles from the snapshot to the last beat of the last completed map
0x3C     ``MIN_MARGIN``         RC      0x1FFFF  [16:0] smallest slack at the deadline over completed maps since the last write, in cycles. The slack is taken to the deadline as it fires, after any realign or re-lock, and a map counts at its deadline. Write clears to 0x1FFFF.
0x40     ``CNT_BAD_TAG``        RC      0        records dropped for an index out of range, an invalid entry or an old generation
0x44     ``CNT_BAD_TYPE``       RC      0        beats of an undefined type on ``rpt``
0x48     ``CNT_RANGING``        RC      0        ranging results dropped (no ranging grant of that ONU and frame waits for one, or the port is off)
0x4C     ``CNT_MISS``           RC      0        maps missed at their deadline, one per map
0x50     ``CNT_SYNC_MISS``      RC      0        missing sync edges
0x54     ``CNT_RELOCK``         RC      0        re-locks
0x58     ``CNT_OVERCOMMIT``     RC      0        cycles whose guaranteed grants exceeded the capacity
0x5C     ``CNT_SHORTENED``      RC      0        allocs whose grant was cut at packing
0x60     ``CNT_REFUSED``        RC      0        commits refused
0x64     ``CNT_WIN_OPEN``       RC      0        windows placed
0x68     ``CNT_WIN_MOVED``      RC      0        windows placed in a later frame than their own
0x6C     ``CNT_WIN_SKIP``       RC      0        windows skipped, and ranging requests dropped for a sleeping ONU
0x70     ``CNT_EQD_LOST``       RC      0        equalization delay updates not posted because ``EQD_FIFO`` was full
0x74     ``CNT_RANGE_REFUSED``  RC      0        ranging requests refused because their ONU holds a used entry of the active calendar, at the write or at the head of the queue
0x80     ``PWR_CMD``            WO      none     [7:0] ONU, [9:8] state (0 awake, 1 doze, 2 cyclic sleep, 3 watchful sleep). An ONU at or above ``NUM_ONUS`` gets SLVERR.
0x84     ``PWR_STATE``          RW      0        write [7:0] selects an ONU. Read [7:0] the ONU, [9:8] its state, [10] aware phase, [11] woken, [12] command pending, [31:16] frames left in its phase including the last settled frame (0 when awake). With an ONU at or above ``NUM_ONUS`` selected, [7:0] reads back the ONU and the other fields are undefined. A read waits while the port settles a snapshot.
0x88     ``RANGE_CMD``          WO      none     [7:0] ONU to range. Queued for a ranging window. An ONU at or above ``NUM_ONUS``, an ONU that holds a used entry of the active calendar, or a full queue of 8 gets SLVERR (see *Windows due*).
0x8C     ``EQD_FIFO``           RO      none     [31] valid, [27:20] ONU, [19:0] new equalization delay in words. A read of a valid entry pops it. With [31] clear the other bits read 0. Holds 8 entries.
=======  =====================  ======  =======  =========================================================================

A write to ``PORT_CTRL`` with a reserved rate or cycle code, to ``POLL`` with an
interval outside 3 to 7, to ``STALE`` with a limit outside 1 to 8, or to ``REPORT`` with
``Wg`` of 0 gets SLVERR and changes nothing.

A read of ``PWR_STATE`` whose address is accepted while the port settles the power
states of a snapshot is answered when the settling has finished, so that every field
comes from one snapshot. *Power states* gives the rule and the longest wait.

Tables
------

Firmware writes only shadow tables. It selects an entry with ``TBL_SEL`` and moves the
entry through ``TBL_DATA0`` to ``TBL_DATA3`` with ``TBL_CMD``. The response to the
``TBL_CMD`` write is returned once the command is done. A write command that names an
index out of range, or whose entry breaks a provisioning rule below, gets SLVERR and
leaves the entry unchanged. A read command with an index out of range gets SLVERR and
leaves ``TBL_DATA`` unchanged. A ``TBL_CMD`` write of a value other than 1 or 2, or one
whose ``TBL_SEL`` names a table above 2 or a port at or above ``NUM_PORTS``, gets SLVERR
and changes nothing. Every written entry is marked, and the marks are copied into the
active tables by the next commit of its port.

======  ========  ==========  ==================================================
Table   Name      Entries     Contents
======  ========  ==========  ==================================================
0       SLA       NUM_ALLOCS  Service level of one alloc entry
1       ONU       NUM_ONUS    ONU provisioning
2       CAL       64          Calendar entries
======  ========  ==========  ==================================================

SLA entry:

=======  ==========  ===========  ====================================================
Word     Bits        Field        Meaning
=======  ==========  ===========  ====================================================
0        13:0        alloc_id     Alloc-ID, used by hints and reported to firmware
0        23:16       onu          ONU index
0        24          valid        Entry provisioned
0        26:25       elig         0 none, 1 non-assured, 2 best-effort
0        27          est_mode     0 status-reported, 1 traffic-monitored
0        29:28       timing       0 dynamic, 1 fixed-interval, 2 low-latency
1        17:0        fixed        Fixed payload words per DBA cycle
1        31:24       weight       Weight of the fill, 1 to 255
2        17:0        assured      Assured payload words per DBA cycle
3        17:0        maximum      Maximum payload words per DBA cycle
=======  ==========  ===========  ====================================================

SLA rules for a valid entry: onu below ``NUM_ONUS``; maximum not zero; fixed plus
assured at most maximum; elig and timing not 3; weight not zero when elig is not 0;
timing dynamic exactly when the shadow ONU entry is not a calendar ONU; elig 0, fixed 0
and assured 0 when timing is not dynamic. An invalid entry may hold any value.

ONU entry:

=======  ==========  ===============  ==================================================
Word     Bits        Field            Meaning
=======  ==========  ===============  ==================================================
0        0           valid            ONU provisioned
0        2:1         profile          Burst profile, 0 to 2
0        3           calendar         Calendar ONU, carries only calendar allocs
0        17:8        report_alloc     Alloc index used for report, ranging and wake grants
0        25:24       reserved
1        15:0        doze_frames      Frames of the sleep phase in doze
1        31:16       sleep_frames     Frames of the sleep phase in cyclic and watchful sleep
2        15:0        aware_frames     Frames of the aware phase in doze and cyclic sleep
=======  ==========  ===============  ==================================================

ONU rules: profile not 3; report_alloc below ``NUM_ALLOCS``; the calendar bit changes
only while the shadow entry is invalid before the write and no valid shadow SLA entry of
the port names the ONU.

The timing rule of the SLA entry and the calendar rule of the ONU entry together keep
every valid SLA entry dynamic exactly when its ONU is not a calendar ONU, whichever of
the two entries is written last, so no commit applies a state in which a calendar ONU
carries a dynamic alloc or a dynamic ONU a calendar alloc. The write that would break
the rule is refused with SLVERR: an SLA entry whose timing does not match the calendar
bit of the shadow ONU entry, whatever that entry's valid bit, or an ONU entry that
changes the calendar bit while a valid shadow SLA entry names the ONU. To move an ONU
between dynamic and calendar service, write every SLA entry that names it invalid (or
give it another ONU) and the ONU entry invalid, then write the ONU entry with the new
calendar bit, and then the SLA entries again.

Calendar entry (per port):

=======  ==========  ===============  ==================================================
Word     Bits        Field            Meaning
=======  ==========  ===============  ==================================================
0        9:0         alloc            Alloc index of a fixed-interval or low-latency alloc
0        16          valid            Entry in use
0        26:24       interval         Service interval as a power of two of frames, 0 to 4
1        15:0        fixed_size       Payload words when due (fixed-interval)
1        19:16       phase            Due when (frame number mod 2^interval) equals phase
2        15:0        default_size     Low-latency payload words without a hint
2        31:16       max_size         Low-latency maximum payload words
=======  ==========  ===============  ==================================================

Calendar rules: alloc below ``NUM_ALLOCS``; interval at most 4; phase below
2^interval; default_size at most max_size; an entry whose alloc has a valid low-latency
shadow SLA entry has interval 0. The ONU and calendar rules apply to every written
entry, valid or not.

Commit
------

A write of 1 to ``COMMIT`` bit 0 sets the port's commit pending bit. The commit is
applied at the first cycle boundary of the port that comes strictly after the cycle in
which the write response is first valid. A request is pending from the cycle after the
one in which its write response is first valid. A request made while a commit is pending
is merged with it.

At the boundary the port checks the shadow state. If the check passes, the shadow port
registers are copied into use in the boundary cycle, and then every marked SLA and ONU
entry of the port is copied into the active tables. The marks are cleared as the
entries are copied. The port's allocation job for the new cycle waits for the copy. If
the check fails, nothing is copied, the marks stay, the pending bit clears, and
``COMMIT`` reports the refusal with its reason.

====  ==========================================================================
Code  Refusal reason
====  ==========================================================================
1     Calendar and report regions do not fit the frame at the new rate
2     A fixed-interval alloc's start could move by more than 256 words
3     A window of the port runs into the first frame of the new cycle
====  ==========================================================================

Reason 1 is not judged when the new rate is off. When reasons 1 and 2 both hold, the
reason is 1.

A commit meets reason 3 before the check of reasons 1 and 2. It is not refused but
held: it stays pending, ``COMMIT`` [7:4] reads 3 until the next hold or refusal while [1] keeps its value, and it is
not counted in ``CNT_REFUSED`` and raises no event. It is judged again at the next
boundary. The hold keeps a commit from putting a due calendar slot, a new rate or a new
frame length under a window that is already open, and *Quiet windows* keeps the wait
to one cycle. The copy of an SLA entry whose alloc-ID or valid bit changes increments the
entry's generation (modulo 16) and clears its demand state, so a late record that
carries the old tag fails the tag check.

While the copy of port p runs, a ``TBL_CMD`` write to a table of port p is held, and its
response follows the copy. The written entry is marked and waits for the next commit.
A ``TBL_CMD`` of another port is not held.

Requests that meet
------------------

==========================================================  ===========================================================================
Case                                                        Outcome
==========================================================  ===========================================================================
Commit write response valid in the cycle of the boundary    Applied at the next boundary, not this one.
Table write during the commit copy of its port              Held until the copy ends, then marked for the next commit.
Table or shadow register write response in boundary cycle   Taken by the next commit, not the one applied at that boundary.
Two table writes to one entry before a commit               The last one is committed.
AXI4-Lite read and write of one register at once            Free order. The read returns the old or the new value.
Event and W1C clear of the same status bit                  The bit stays set.
Record and its entry's commit copy at one boundary          Records accepted before the snapshot, then the epoch change, then the copy, then later records.
Two hints for one alloc and one frame                       The later accepted one replaces the earlier one, also when a renumbering between them names the frame by two numbers.
Hint accepted in the snapshot cycle of its target frame     Dropped as late.
Hint accepted in the cycle before that snapshot             Used in that frame.
Hint stored, then a commit removes or moves its alloc       Dropped as stale at use. The entry gets its default size.
Hint and the calendar copy of its port                      Judged against the old calendar in the boundary cycle, held until the copy ends after it.
Hint accepted in the boundary cycle of a rate change        Judged with the old rate. When stored, it is discarded at that boundary, neither used nor counted.
Stored hint and a rate change before its frame              Discarded at the boundary of the change, neither used nor counted.
Stored hint and a map of its frame dropped at assembly      Used or dropped as stale by the calendar grants of its frame, and never used later.
Wake request and sleep command pending at one snapshot      The wake wins and the command is dropped. A command written after that snapshot stays pending.
Two power commands for one ONU before a boundary            The last one written replaces the earlier one.
Wake request accepted in the last cycle before a snapshot   The ONU is awake from that snapshot and gets a grant in that frame.
Wake request and a commit copy that removes its ONU         The wake is judged after the copy, so it is dropped and counted.
Commit pending while a window runs into the next cycle      Held at that boundary (reason 3). No window of the new cycle runs into the cycle after it.
``RANGE_CMD`` write response valid in the boundary cycle    Judged with the calendar before that boundary's commit, and judged again at the head of the queue at the next boundary.
``RANGE_CMD`` write during the calendar copy of its port    Held until the copy ends, then judged with the new calendar.
``RANGE_CMD`` write with 8 queued, after a boundary         Held until the window placement has ended, then judged with the queue that the placement left.
Commit gives a queued ranging ONU calendar entries          Refused at the head of the queue at the first boundary with that calendar, counted in ``CNT_RANGE_REFUSED``.
Two ranging results for one ranging grant                   The first one is applied, the second is dropped and counted.
``PWR_STATE`` read accepted in the cycle before a snapshot  Answered within 4 cycles with the state settled at the snapshot before.
``PWR_STATE`` read accepted while its snapshot settles      Answered when the settling has finished, every field of that snapshot and [12] as pending at the answer.
``PWR_CMD`` written while settling, then ``PWR_STATE``      The read shows the command pending. The settling does not clear it.
Post in the read cycle of an ``EQD_FIFO`` read              The read returns and pops the old head. The post is lost when 8 entries were held before the read.
Hint for a frame that a window would cover                  The hint is used. Low-latency slots are due in every frame, so the window never covers them.
``FRAME_NUM`` write response valid in the boundary cycle    Taken at the next boundary, not this one. ``STATUS`` [17] reads 1 from the cycle after it.
``FRAME_NUM`` write response valid before the boundary      Taken at that boundary unless a window into the new cycle holds it. When the response is first valid in the cycle before the boundary cycle, ``STATUS`` [17] never reads 1 for it.
Two ``FRAME_NUM`` writes before a boundary                  The last one is taken.
``FRAME_NUM`` write while the port is unlocked              Loaded at once. The first edge starts the loaded number. ``STATUS`` [17] stays 0.
``FRAME_NUM`` write and a window into the new cycle         Held at that boundary and taken at the next one. No window of the new cycle runs into the cycle after it. ``STATUS`` [17] reads 1 until the boundary cycle of the next boundary.
``FRAME_NUM`` write between a window placement and its map  Taken at the next boundary, so the map carries the number that the placement used, and the result matches.
Hint accepted while a ``FRAME_NUM`` write is pending        Judged with the map frame before the renumbering and used in the frame that it names in that numbering.
Stored hint and a renumbering before its frame              Used in the frame it was accepted for, which then has another number.
Ranging result after a renumbering                          Matched by the frame bits of the header that carried the grant, so it is applied.
==========================================================  ===========================================================================

Demand, allocation and packing
------------------------------

Each alloc entry keeps its demand from the allocation records of its alloc. At each cycle
boundary the port's allocation job grants fixed words in full, assured words up to the
demand, and a poll grant to allocs that are due for one, and then shares the rest of the
cycle's capacity among the non-assured allocs and then the best-effort allocs by
weighted max-min fairness. The grants are grouped into one burst per ONU, packed into the
frames of the cycle, and emitted frame by frame. Every step is fixed to the bit in
*Gerygone-DBA allocation and packing*.

The overcommit of a cycle and the allocs whose grants were cut at packing are counted in
``CNT_OVERCOMMIT`` and ``CNT_SHORTENED``, with their status bits and events, once the
cycle's allocation job and its packing have run. That is after the boundary and before
the next snapshot of the port, and a cycle whose job is skipped counts neither.

A record is checked when it is applied. It is dropped and counted in ``CNT_BAD_TAG``
when its alloc index is at or above ``NUM_ALLOCS``, its entry is invalid or its generation
differs from the entry's. A record of a
port whose rate is off is dropped the same way. A beat of a type other than 0x1 or 0x2
on ``rpt`` is dropped and counted in ``CNT_BAD_TYPE``. A ranging result is passed to the
window unit of its port, which applies it or drops and counts it as *Quiet windows*
states.

Calendar, hints, power states and windows
-----------------------------------------

The frame timeline of a port has four regions in this order: the calendar region from
word 0, the report region, a quiet window when one is open in the frame, and the
dynamic region to the frame end. Frame assembly takes the due calendar grants, the
planned report grants, the window grant, the extra report slots (which lie in the dynamic
region) and the dynamic grants in that order. A window that runs past
the frame end continues from word 0 of the next frame, over reserved calendar slots
that are not due there, and that frame's report region starts after it.

Calendar
~~~~~~~~

At a boundary where a commit of the port applies, the port takes its active calendar
from the shadow calendar, the shadow SLA and ONU tables and the shadow profiles as
they stand at that boundary. The calendar stays in use until the next applied commit
of the port. A calendar entry is *used* when it is valid, the SLA entry of its alloc is
valid with timing fixed-interval or low-latency, and that entry's ONU is valid and a
calendar ONU. An entry that is not used takes no room and gets no grant.

Each used entry has a class and a largest size:

=============  =============================================  ==============
Class          Entries                                        Largest size
=============  =============================================  ==============
constant       fixed-interval with interval 0                 ``fixed_size``
periodic       fixed-interval with interval 1 to 4            ``fixed_size``
low-latency    low-latency                                    ``max_size``
=============  =============================================  ==============

Every calendar ONU with at least one used entry has one slot in every frame. The
slots lie in ascending ONU order from word 0, each at an anchor that is the sum of the
sizes of the slots before it. A slot's size is the burst overhead (guard plus preamble
and delimiter) of the ONU's profile plus ``wire(largest size)`` of each of its used
entries, with the FEC setting of that profile. The calendar region is the sum of the
slot sizes, and it is the same in every frame of the cycle. The slot order of an ONU's
entries is the constant entries, then the periodic entries by ascending interval, then
the low-latency entries, with ties in ascending entry index.

A used entry is due in frame ``f`` when ``f mod 2^interval`` equals its phase, where
``f`` is the port's frame number. A low-latency entry is due in every frame. Its size in
frame ``f`` is ``fixed_size`` for a fixed-interval entry. For a low-latency entry it is
the size of the stored hint for frame ``f`` when there is one that is still good (see
*Hints*), and ``default_size`` otherwise. A due entry whose size is 0 gets no grant.

In each frame the due entries of one slot with a size above 0 form one burst. Its first
grant starts at the slot's anchor plus the burst overhead and has ``burst_first`` set,
and each later grant starts where the previous one's ``wire(size)`` ends. Calendar
grants have kind 1, ``report_request`` 0, the ONU's profile and the tag of the alloc
entry (its generation as the est entry holds it after the commit copy, and its index).
They come first in the map, slot by slot in ascending ONU order and in slot order
within a slot. A slot with no due entry stays empty and its words are not used by
other grants.

The commit check refuses a commit whose calendar region does not fit the frame at the
committed rate (reason 1), and one in which, for some periodic entry, the sum of
``min(wire(largest size), 257)`` over the periodic entries ahead of it in its slot
exceeds 256 (reason 2). Because constant entries come first and low-latency entries
last, the start of every fixed-interval grant then moves by at most 256 words from one
due frame to the next whatever the hints and the dynamic load. The check uses the same
shadow state as the copy.

Hints
~~~~~

Hints arrive on the ``hint`` stream, one descriptor per beat. A hint is judged against
the state of its port in the cycle in which it is accepted: the map frame ``M`` (the
frame whose snapshot was the last one at or before that cycle) and the active calendar.
With ``d = (target_frame - M) mod 2^16``, it is dropped and counted in the first of
these registers that applies:

==================  =========================================================================
Counter             Hint dropped because
==================  =========================================================================
``HINT_TYPE``       its type is not 0x3, or its port is at or above ``NUM_PORTS``
``HINT_UNKNOWN``    its port is off, or no used low-latency entry of the port has its alloc-ID
``HINT_LATE``       ``d = 0`` or ``d >= 2^15``, so the target's snapshot has closed
``HINT_FAR``        ``16 <= d < 2^15``
``HINT_SIZE``       its size is above the entry's ``max_size``
==================  =========================================================================

Otherwise it is stored for its entry (the lowest-numbered used low-latency entry with
its alloc-ID) and target frame, with its alloc-ID, replacing any hint stored for that
entry and frame. The target frame of a stored hint is the frame that comes ``d``
frames after the frame of ``M``. With the default snapshot offset of 0, a hint accepted in frame ``n``
may therefore name frames ``n + 2`` to ``n + 16``, and one for frame ``n + 1`` is late
once the snapshot of frame ``n + 1`` has passed. Each drop raises global interrupt event
0 to 4 (see *Global interrupts*).

The port keeps one hint per used low-latency entry and frame for the next 15 frames
after ``M``. When the map of frame ``f`` is assembled, the stored hint of each due
low-latency entry for frame ``f`` is used when the entry is still used, still holds the
hint's alloc-ID, and its ``max_size`` is at least the hint's size. A stored hint that
fails this check is dropped, counted in ``HINT_STALE`` and raises global event 5, and
the entry gets its default size. The check covers every hint stored for frame ``f``,
also one whose entry is no longer a used low-latency entry after a commit. A hint
accepted in a cycle before the snapshot cycle of its target frame is in use for that
frame. The ``hint`` stream holds ``tready`` low while the logic behind it is in reset,
and from the cycle after a boundary at which a commit of any port applies until that
port's calendar copy has ended, so no hint is judged against a calendar that is being
copied. A hint accepted in the boundary cycle itself is judged against the calendar
before the copy.

A stored hint serves the map of its own frame and no other. The port builds the
calendar grants of a frame at every snapshot while its rate is on, also for a frame of
a DBA cycle whose job is skipped and for a map that is later dropped at assembly or
missed at its deadline. That step takes each stored hint of the frame out of the store,
whether it is used or dropped as stale, so it is never used or counted again, also not
when the frame numbers wrap. The port builds the grants of a frame before its next
snapshot when it keeps the timing rules. When it builds them more than a frame late,
which needs jobs outside the timing rules (see *Cycle without a job*), a hint for the
same entry and the frame 16 frames later may replace the frame's hint first, and the
replaced hint is then neither used nor counted. A rate change at a boundary that comes
before such a late walk also discards the hints of the walk's frame, although that
frame's snapshot came before the boundary.

At the boundary at which an applied commit changes the port's rate, to off, from off or
between 2.5G and 10G, the port discards all of its stored hints. Every hint of the port
accepted in or before that boundary cycle is discarded, also one accepted in the
boundary cycle itself, which is judged with the old rate. None of them is used in the
frame that the boundary closes or in any later frame. A discarded hint is counted in no
register and raises no event. The next hint of the port is accepted after the copy of
that commit, as above, and is judged with the new rate. While the rate is off, every
hint of the port is dropped as unknown. A port whose rate is off therefore holds no
stored hint, and a hint is never used after its port's rate went off or changed, whether
or not its frame had a map. A commit that keeps the rate discards nothing, and its
stored hints are checked at use as above.

The judgement uses the port's state in the cycle of acceptance alone: its map frame,
whether its rate is off, and each calendar entry's alloc-ID and ``max_size``. A rate
change or a calendar copy that starts in a later cycle does not change it. A hint
accepted in cycle A is stored, or counted with its ``IRQ_GLB`` bit set, at the end of
cycle A + 2, so its counter reads the new value from cycle A + 3 on. Hints are
stored and counted in the order in which they were accepted, at one hint per cycle.

A hint names its frame by the numbering in force in the cycle of acceptance, and a
pending ``FRAME_NUM`` write changes no judgement before its boundary. A hint accepted in
a cycle before the boundary cycle of the boundary that takes the write is judged with
the map frame ``M`` of the old numbering, and one accepted in the boundary cycle or later
with the new map frame ``W``. A stored hint keeps its target frame across the
renumbering. It is used, or dropped as stale, in the map of the frame that comes ``d``
frames after the frame of ``M``, whatever number the write gives that frame, and it is
not used in a later frame that takes its ``target_frame`` number. Two hints for one
entry that name the same frame in the two numberings replace each other. A hint source
that names frames by the written number before the boundary cycle that takes the write
therefore has its hints dropped as late or too far, or stored for another frame.

Global interrupts
~~~~~~~~~~~~~~~~~

Events that belong to no port set bits of ``IRQ_GLB``: 0 hint late, 1 hint too far,
2 hint unknown, 3 hint oversized, 4 hint of a bad type or port, 5 stored hint stale,
6 wake request dropped, 7 wake request of a bad type or port. ``IRQ_GLB`` is RW1C like
``IRQ_STATUS``, and ``IRQ_GLB_EN`` enables its bits.
Bits 31:8 of both registers read 0 and are ignored on write. Each event also
increments its counter, ``HINT_LATE`` to ``WAKE_TYPE``, by one. Stored hints of two
ports that are dropped as stale in the same cycle count 2 in ``HINT_STALE`` and set
bit 5 once.

Power states
~~~~~~~~~~~~

Each ONU of a port is awake, in doze, in cyclic sleep or in watchful sleep. An ONU in
one of the three sleep states is *sleeping*. A sleeping ONU alternates between a sleep
phase, in which it gets no grant, and an aware phase, in which it gets one report grant
in every frame. The phase lengths in frames come from the ONU's active entry:

===============  ================  ================
State            Sleep phase       Aware phase
===============  ================  ================
doze             ``doze_frames``   ``aware_frames``
cyclic sleep     ``sleep_frames``  ``aware_frames``
watchful sleep   ``sleep_frames``  1
===============  ================  ================

A length of 0 counts as 1. The length of a phase is taken from the active entry when
the phase starts. An ONU that is not provisioned is awake. A command for it is pending
until the snapshot that drops it, the next boundary for a sleep command.

A power command is written to ``PWR_CMD``. The port keeps one pending command per ONU,
and a later command for the ONU replaces it. A command is pending at the snapshot S(f)
when its write response was first valid in a cycle before the snapshot cycle. A wake
request is pending at S(f) when it was accepted in a cycle before the snapshot cycle,
as the snapshot rule states.

The power state of every ONU of a port in frame ``f`` is settled at S(f), after the
commit copy when S(f) is a boundary at which a commit applies, in three steps.

1. Wake. An ONU with a pending wake request or a pending command to the awake state
   becomes awake, and its pending command is dropped. When it was sleeping, it is
   *woken* from frame ``f`` on.
2. Commands. When S(f) is a cycle boundary, each pending command to a sleep state
   applies. The ONU enters that state in its sleep phase, frame ``f`` is the first frame
   of the phase, and it is no longer woken. A command for an ONU that is not
   provisioned at S(f) is dropped. A pending command to a sleep state waits for the
   next boundary otherwise.
3. Timers. Every other sleeping ONU moves on by one frame. When its phase has run for
   its length, frame ``f`` is the first frame of its other phase.

A commit copy that makes an ONU not provisioned puts it in the awake state, not woken
and without a pending command. The wake requests for an ONU that is not provisioned at
S(f) are dropped in step 1, counted once in ``WAKE_DROP`` however many are pending, and
raise global event 6. A wake request whose ONU index is at or above ``NUM_ONUS``, or
that is accepted while its port is off, is dropped, counted and raised the same way at
acceptance, once for each request. Drops of several ports are counted one a cycle, so
``WAKE_DROP`` can rise a few cycles after the snapshot or the acceptance that dropped
the request. A drop at a snapshot is counted before the next snapshot of the port.
The states of a port whose rate is off are not settled, and its pending
commands and wake requests wait.

``PWR_STATE`` shows the selected ONU's state, aware phase, frames left and woken flag
as settled at the last snapshot. An ONU that is woken therefore reads woken until the
next snapshot, even when a grant in the frame ends its woken state. Bit [12] shows
whether a command for the ONU is pending when the read is answered. The port settles
the states of a snapshot from the snapshot cycle until it has visited every ONU that
the snapshot changes, one ONU a cycle. The visits start 3 cycles after the snapshot,
and at a boundary once the commit copy of the port has ended and the calendar region
of the new cycle is known. A read whose address is accepted from the snapshot cycle
until the settling has finished is answered when it has finished, at most
``NUM_ONUS + 8`` cycles (264 at full size) after the visits start. A read accepted outside
a settling is answered within 4 cycles, and one accepted before the snapshot cycle gets
the states of the snapshot before. A port whose rate is off settles no state, but it
holds reads in the same way from each snapshot until its walk, which visits no ONU, has
ended.

A woken ONU stops being woken after the first frame in which it has a calendar grant
or a dynamic grant, and when it enters a sleep state. A map that is dropped at assembly
and the maps of a cycle without a job give no grant, so they end no ONU's woken state.

Allocation and calendar grants of sleeping ONUs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The allocation job of a cycle leaves out every ONU that is sleeping at the boundary
snapshot: its alloc entries are not work items, and their demand, credit and pending
polls keep their values. No command can put an ONU to sleep inside a cycle,
so a job never covers an ONU that sleeps in one of its frames. The due calendar grants
of an ONU that is sleeping in the frame are dropped at assembly, and its slot stays
reserved and empty, without moving any other grant.

Ranged ONUs
~~~~~~~~~~~

An ONU whose ranging window is placed at a cycle boundary is *ranged* in that cycle.
The allocation job of the cycle leaves the ranged ONU out as it leaves out a sleeping
ONU. Its alloc entries are not work items, and their demand, credit and pending polls
keep their values. The entries are not parked or cleared for this, so they stay in the
active bitmap, and the poll sweep marks their polls as for any awake ONU. A ranged ONU
never holds a used entry of the active calendar, because a ranging request for such an
ONU is refused at its ``RANGE_CMD`` write or at the head of the queue (see *Windows
due* and *Placement*), so it has no calendar grant in any frame of its cycle. No
calendar grant is ever dropped because of ranging. In the frame of the window start the
ranged ONU gets no report grant, and a woken ONU stays woken. The ranging grant is
therefore the only burst of the ranged ONU in the frame of its window. In the other
frames of the cycle it gets report grants as usual.

Report grants
~~~~~~~~~~~~~

A report grant has kind 2, the ONU's profile, ``burst_first`` 1, ``report_request`` 1,
the tag of the ONU's ``report_alloc`` (with the generation that the est entry holds)
and ``REPORT`` words. It forms a burst of its own. In frame ``f`` a provisioned ONU gets
one report grant when

* it is sleeping and in its aware phase in frame ``f``, or
* it is woken and has no calendar grant and no dynamic grant in frame ``f``.

A ranged ONU gets no report grant in the frame of its window start (see *Ranged ONUs*).
A calendar ONU gets its report grant in the report region like a dynamic ONU, and only
in frames in which it has no calendar grant, so no ONU ever has two bursts in a frame,
window grants included. With ``REPORT`` [7:0] of 0 no report grant is given and no room
is planned. Window grants do not depend on that field.

Report region
~~~~~~~~~~~~~

At each cycle boundary S(F) the port plans the report region of every frame ``F + k``
of the new cycle. The planned set of frame ``F + k`` holds every provisioned ONU that,
as settled at S(F), is woken, or is sleeping and would be in its aware phase in frame
``F + k`` when no wake request came. The report slot of an ONU has ``OH + wire(REPORT)``
words, with the guard, preamble and delimiter ``OH`` and the FEC setting of its profile.
The plan of frame ``F + k`` starts at ``b(k)``, which is the
calendar region ``C``, except that ``b(0)`` is ``max(C, s)`` when a window of the last
cycle runs ``s`` words into frame ``F``. The planned slots lie in ascending ONU order
from ``b(k)``. An ONU whose slot would end after the frame end ``FL`` is left out of the
plan, and every later ONU whose slot still ends at or before ``FL`` is planned after the
slots taken so far. The planned region ``rp(k)`` is the sum of the planned slots. The
windows of the cycle are then placed (see *Quiet windows*), and they set the report
region start ``rs(k)`` and the dynamic region start ``ds(k)`` of each frame. In a frame
without a window, ``rs(k) = b(k)`` and ``ds(k) = rs(k) + rp(k)``. The allocation and the
packing of the cycle use ``ds(k)``.

When frame ``F + k`` is assembled, an ONU that gets a report grant and has a planned slot
in that frame gets it in its slot, with ``start`` at the slot's start plus ``OH``. The
slots lie in plan order from ``rs(k)``. A
planned slot whose ONU gets no report grant stays empty. An ONU that gets a report
grant and has no planned slot (it was woken after the boundary, or did not fit) gets an
*extra* slot. The extra slots lie in ascending ONU order from ``ds(k)``, and the dynamic
grants of the frame move later to make room, as follows.

Let ``e`` be the end of the last dynamic grant of the frame (``start + wire(size)``), or
``ds(k)`` when the frame has none. Each dynamic grant has trimmable words
``t = min(size - 1, u)``, where ``u`` is the number of its payload words that come from
the fill of its grant record. The fill words of a record are the last ``P(g)`` words of
its payload ``gp`` (see *Grant record* in *Gerygone-DBA allocation and packing*), and a
grant that holds the record's payload words ``o`` to ``o + size - 1`` has
``u = max(0, min(size, o + size - (gp - P(g))))``. ``TB`` is the sum of
``wire(size) - wire(size - t)`` over the grants of best-effort allocs (elig 2), and
``TN`` the same sum over the grants of non-assured allocs (elig 1). Extra slots are
given in ascending ONU order while their sum ``E`` stays at most
``(FL - e) + TB + TN``. The first ONU that does not fit, and every later one, gets no
report grant in this frame and stays woken.

The words needed are ``T = max(0, E - (FL - e))``. Best-effort grants are trimmed first,
then non-assured grants, each class in ascending start order, with a running need ``R``
that starts at ``T`` for the best-effort grants and at ``max(0, T - TB)`` for the
non-assured grants. A grant of that class is trimmed by ``x = min(t, R)`` payload words,
which frees ``wire(size) - wire(size - x)`` words, and ``R`` falls by the words freed, to
no less than 0. Every dynamic grant of the frame then keeps its order and its
``burst_first``, has ``size - x`` words, and starts at its old start plus ``E`` less the
words freed by the grants before it in the frame. Grants within a burst stay contiguous,
the gaps between bursts keep their length, and the last burst ends at or before ``FL``.
Only fill words are trimmed, so fixed, assured and poll words are never cut. Each
trimmed grant takes its ``x`` words off its alloc's grant history for frame ``F + k``.

Wake requests
~~~~~~~~~~~~~

Wake requests arrive on the ``wake`` stream, one descriptor per beat. A beat whose type
is not 0x4, or whose port is at or above ``NUM_PORTS``, is dropped, counted in
``WAKE_TYPE`` and raises global event 7. The stream takes one beat per cycle. It holds
``tready`` low while the logic behind it is in reset, and may hold it low while its
queue is full. Several wake requests for one ONU that are pending at one snapshot act as
one. A wake request for an ONU that is awake and not woken only drops its pending
command. A wake request for a sleeping or woken ONU accepted before S(f) gives the ONU a
grant in frame ``f`` (a report grant, a calendar grant, a dynamic grant or, for a ranged
ONU in the frame of its window, its ranging grant) unless its extra slot does not fit,
which needs a frame with fewer fill words than the report slots that the frame lacks.
With ``REPORT`` [7:0] of 0 the wake gives no report grant.

Quiet windows
~~~~~~~~~~~~~

A quiet window is a span of the upstream timeline in which no grant is sent except the
one window grant at its start, so that ONUs whose distance is not yet known can answer
in it. A *discovery* window invites every unregistered ONU. A *ranging* window asks one
ONU queued with ``RANGE_CMD``. Both have the length ``Lw = max(L, OH0 + wire0(Wg))``,
where ``L`` is ``DISCOVERY`` [31:16], ``Wg`` is the window grant words of ``REPORT``
[15:8], and ``OH0`` and ``wire0`` are the overhead and the wire size of burst profile 0.
No window opens while ``L`` is 0 or the port is off.

Windows due
^^^^^^^^^^^

The port keeps a discovery countdown ``c``, 0 after reset. At each cycle boundary, with
``D`` the discovery period of ``DISCOVERY`` [15:0] as committed, ``c`` is first set to
``D - 1`` when it is larger. Then, for each frame ``F + k`` of the new cycle in order, a
discovery window is due in that frame when ``c`` is 0, and ``c`` becomes ``D - 1`` when
it was 0 and ``c - 1`` otherwise. While ``D`` or ``L`` is 0 or the port is off, no
discovery window is due and ``c`` stays 0. The head of the ranging queue is due in the
first frame of every cycle. A ``RANGE_CMD`` request takes part at a boundary when its
write response was first valid in a cycle before the boundary cycle, as a power command
does at a snapshot.

A ``RANGE_CMD`` write with ``wstrb`` of ``0xF`` is judged by these checks in order, and
the first one that applies decides:

1. When the ONU is at or above ``NUM_ONUS``, the write gets SLVERR.
2. When the ONU holds at least one used entry of the port's active calendar (see
   *Calendar*), the write gets SLVERR and the request is *refused*. The refusal is
   counted in ``CNT_RANGE_REFUSED``, sets ``STATUS`` [11] and raises port event 7.
3. When the ranging queue holds 8 requests, the write gets SLVERR.
4. Otherwise the request is queued and the write gets OKAY.

Only check 2 counts, sets a status bit or raises an event. A write refused by check 2 is
refused whatever the queue holds. The calendar that judges a write is the one active in
the cycle in which its response is first valid, where the calendar of an applied commit
counts from the cycle after its boundary cycle. A write whose response is first valid
in the boundary cycle is therefore judged with the calendar before that boundary's
commit, and it takes part at the next boundary, where check 2 is made again at the head
of the queue (see *Placement*). From the boundary cycle until the calendar copy of a
commit applied at that boundary has ended, and in the boundary cycle and the cycle after
it when no commit applies, a ``RANGE_CMD`` write of the port is held, and its response
follows the hold, so every write whose response is first valid after the boundary cycle
is judged with the calendar of that boundary. While windows can open (``L`` not 0 and
the port on), the hold also lasts until the window placement of the boundary has ended,
so a write whose response is first valid after the boundary cycle finds the queue
without a head that the placement took off, and a request queued after the boundary is
never judged at it. The hold delays only the response, as for a ``TBL_CMD`` write
during a copy (see *Commit*).

Placement
^^^^^^^^^

The windows of a cycle are placed at its boundary, after the commit and the report
plan, one at a time: the discovery windows in frame order, then the ranging window of
the queue head. Each frame holds at most one window start, and a frame that a window
runs into holds none. A frame that a window of the last cycle runs into is taken
already. A window is never shortened. A window due in frame ``F + n`` tries the frames ``F + j`` for ``j = n`` to
``N - 1`` in order, and is placed in the first one that is free and where it fits.

In frame ``F + j`` the window starts at ``w = b(j) + rp(j)``, the end of the planned
report region, and ends at ``w + Lw``. It fits without more when ``w + Lw <= FL``. It
may instead run ``s = w + Lw - FL`` words into the next frame when all of these hold:

* the window grant ends in its own frame, ``w + OH0 + wire0(Wg) <= FL``;
* no calendar slot that is due in the next frame starts before ``s``. A slot is due
  when its ONU has a used entry that is due in that frame, whatever its size, so the
  slots of low-latency entries are due in every frame. The active calendar of this
  boundary decides, also for the first frame of the next cycle;
* when the next frame is in this cycle, it is free and ``max(C, s) + rp(j + 1) <= FL``;
* when the next frame is in the next cycle, ``s <= FL`` and neither a commit nor a
  ``FRAME_NUM`` write of the port is pending in the cycle after the boundary.

A window that fits nowhere in the cycle is skipped. A skipped discovery window sends
no grant. A skipped ranging window stays at the head of the queue for the next cycle.
Each skip is counted in ``CNT_WIN_SKIP``, sets ``STATUS`` [9] and raises port event 7.

The head of the ranging queue is judged before its window is searched, in this order:

1. When its ONU holds at least one used entry of the calendar active at this boundary,
   after this boundary's commit when one applies, the request is refused. It is taken
   off the queue without a window, counted in ``CNT_RANGE_REFUSED`` (not in
   ``CNT_WIN_SKIP``), sets ``STATUS`` [11] and raises port event 7.
2. When its ONU is provisioned and sleeping as settled at the boundary, the request is
   taken off the queue without a window and counted as a skip.

In both cases no ranging window is placed in the cycle and no ONU is ranged, and the
next request waits for the next boundary. A request is judged only while windows can
open (``L`` not 0 and the port on), so a request that waits in the queue while they
cannot is judged at the first boundary at which they can. Each placed window is
counted in ``CNT_WIN_OPEN``, and in ``CNT_WIN_MOVED`` as well when ``j`` differs from
``n``. The ranging window is the one moved when a discovery window takes its frame.

The counts, status bits and events of the placement, a refusal or skip of the ranging
head included, are made after the boundary cycle and before the next snapshot of the
port.

Regions
^^^^^^^

A placed window sets the regions of its frames. In the window's frame ``F + j``,
``rs(j) = b(j)``, and ``ds(j) = w + Lw`` when it fits in the frame or ``FL`` when it runs
into the next frame. In a next frame ``F + j + 1`` of the same cycle,
``rs(j + 1) = max(C, s)`` and ``ds(j + 1) = rs(j + 1) + rp(j + 1)``, so the report region
of that frame follows the window and keeps its planned slots in order. A window that
runs into the next cycle sets ``b(0)`` of that cycle to ``max(C, s)``. The extra report
slots of a frame start at its ``ds(k)``, after the window, and a frame that a window
fills to its end has no room for them.

Window grants
^^^^^^^^^^^^^

Each placed window sends one grant of kind 3 in the map of its frame ``F + j``, after
the planned report grants and before the extra report slots and the dynamic grants, so
that the grants stay in ascending ``start`` order. It has profile 0, ``burst_first`` 1,
``report_request`` 0, ``start = w + OH0`` and ``size = Wg``, whatever ``REPORT`` [7:0]
is, 0 included. Its window field (see *Descriptor formats*) has ``ranging`` 1 for a
ranging window and 0 for a discovery window, with the reserved bits 0. A discovery grant
carries ONU 0xFF, and a ranging grant carries its ONU. The map of a frame that a window
runs into carries nothing for the window. No other grant of either
frame has a word in ``[w, w + Lw)`` of the timeline. Firmware keeps profile 0 as the
profile of discovery and ranging.

Ranging results
^^^^^^^^^^^^^^^

The port keeps, per ONU, an equalization delay of 20 bits (0 after reset) and a flag
with the frame bits 7:0 of the ONU's last ranging grant. The flag is set when the header
of the map that carries the ranging grant is built, and it takes bits 7:0 of the
``frame`` field of that header. A ``FRAME_NUM`` write takes effect at a cycle boundary
only, so the header of the window's frame carries the number that the placement gave
that frame. A write taken at a later boundary does not change the flag, and a result
that arrives after that renumbering still matches by the frame bits of its grant's
header. Until the header is built the flag keeps what it held. A header is built also for a map that is later missed at
its deadline, and no flag is set for a map that is never built, as in a cycle without a
job. A ranging result on ``rpt`` whose ONU has the flag set with the same frame bits is
applied: the equalization delay becomes ``eqd + offset`` (offset signed), held to 0 to
``2^20 - 1``, the flag clears, and ``{ONU, new delay}`` is posted to ``EQD_FIFO`` with
port event 7. When ``EQD_FIFO`` holds 8 entries, the delay is still updated, the post is
lost, counted in ``CNT_EQD_LOST`` and sets ``STATUS`` [10] without port event 7. A ranging result that does
not match, or that arrives while the port is off, is dropped, counted in
``CNT_RANGING`` and sets ``STATUS`` [8] with port event 6. A new ranging grant to an ONU
replaces the frame bits of the one before.

A result goes through the ingest queue of its port in acceptance order with the records,
so it waits for every record accepted ahead of it on the port, and records wait while the
port holds them after a boundary. A result accepted on ``rpt`` in cycle ``t`` is therefore
posted, or lost and counted when ``EQD_FIFO`` is full, at the earliest in cycle ``t + 2``.
When it is accepted in a cycle before a boundary cycle, it is posted or lost
before the header of the map that the boundary closes is offered on ``gnt``, so before
that map's deadline unless the map is missed whole. No earlier bound is specified, and
the read rules below count from the cycle of the post.
The read cycle of an ``EQD_FIFO`` read
is the cycle after the one in which its address is accepted. The read takes the head as
it stands at the start of its read cycle and pops it in that cycle, whatever ``rready``
does, and the read data then waits on the read data channel. The head holds every post
of the cycles before the read cycle and none of the read cycle. A post in the read cycle
finds the entries held before the read, so with 8 held it is lost although the read
pops the old head. A read that finds the FIFO empty pops nothing.

Commits and windows
^^^^^^^^^^^^^^^^^^^

A commit that is pending at a boundary into whose first frame a window of the last
cycle runs is held (reason 3, see *Commit*). The windows placed at that boundary do not
run into the next cycle, because the held commit is pending in the cycle after the
boundary, so the commit applies at the next boundary at the latest. A pending ``FRAME_NUM``
write is held and taken in the same way (see *Loading the frame number*). A commit that
applies at a boundary never meets an open window, and the windows of its cycle are
placed with its calendar and its rate.
