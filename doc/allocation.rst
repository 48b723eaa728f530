Gerygone-DBA allocation and packing
===================================

This document fixes, to the bit, how a port turns allocation records into demand, how
each allocation job shares a DBA cycle among the allocs of the port, and how the grants
are grouped into bursts and packed into frames. The reference model implements these
rules directly, and the RTL must give the same grants in every case. All arithmetic is
on unbounded non-negative integers unless a width is stated. ``floor``, ``ceil`` and
``log2`` have their usual meanings, ``x >> k`` is ``floor(x / 2^k)``, and ``sat(x)`` is
``max(x, 0)``.

Word conversions
----------------

For an ONU whose burst profile has FEC enabled, a payload of ``x`` words occupies
``W(x) = x + 8 * ceil(x / 54)`` wire words, and ``P(w) = sat(w - 8 * ceil(w / 62))`` is
a payload that fits in ``w`` wire words. It is not always the largest one (``P(63)`` is
47), and every unit uses this formula as it stands. Without FEC both are the identity.
``W(P(w)) <= w`` holds for every ``w``. The hardware forms ``ceil(x / 54)`` and
``ceil(w / 62)`` with a constant multiply and a correction step.

The burst overhead of profile ``r`` is ``OH(r) = guard(r) + preamble(r)``. The spare
overhead of a port is ``SP = max over its three profiles of (guard + preamble + 16 * fec)``.
Sixteen words cover the parity codeword that a cut alloc adds and the words lost when
the first piece of a cut alloc is rounded down to whole codewords.

The est entry
-------------

Every alloc entry of a port has one est entry. It holds the active SLA fields, the
demand state in a live copy and a snapshot copy, and the write-back state.

=================  ======  ===================================================================
Field              Bits    Meaning
=================  ======  ===================================================================
SLA fields         90      valid, alloc_id, onu, fixed, assured, maximum, elig, weight, est_mode, timing
gen                4       Generation, part of the tag
recip              18      ``floor(2^17 / weight)``, 0 when weight is 0
rep_valid          1       A report has been received (live and snapshot copy)
occ                20      Last reported occupancy in words (live and snapshot copy)
rep_frame          8       Frame of the last report (live and snapshot copy)
tm                 24      Traffic estimate in words per frame with 4 fraction bits (live and snapshot copy)
snap_epoch         EB      Epoch at which the snapshot copy was taken
hist               8 x 16  Payload words granted in each of the last eight frames
hist_last          8       Frame of the newest history slot
credit             10      Fill credit, two's complement in 1/256 words
last_grant_epoch   EB      Epoch of the last job that packed words for this alloc
poll_pending       1       The poll sweep found the alloc due for a poll grant
=================  ======  ===================================================================

History slot ``k`` holds the frame ``fr`` with ``fr mod 8 = k`` and ``fr`` in
``(hist_last - 8, hist_last]``, frames taken modulo 256. The granted words of frame
``f`` are ``hist[f mod 8]`` when ``(hist_last - f) mod 256 < 8`` and 0 otherwise. The
in-flight words after frame ``f`` are the sum of the slots whose frame ``fr`` has
``(fr - f) mod 256`` between 1 and 127.

Epoch and snapshot
~~~~~~~~~~~~~~~~~~

Each port has a 16-bit epoch ``E``. At every snapshot the port closes its inputs, and
once every record accepted before the snapshot has been applied, ``E`` increments by
one. When a record is applied to an entry whose ``snap_epoch`` differs from ``E``, the
live demand state is first copied into the snapshot copy and ``snap_epoch`` is set to
``E``. A job reads the snapshot copy of an entry when ``snap_epoch`` equals the job's
epoch, and the live copy otherwise. The demand that a job sees is therefore the state
after the records accepted before its snapshot, whatever was applied since.

An est entry's ``snap_epoch`` and ``last_grant_epoch`` count modulo ``2^EB``, with
``EB`` the parameter ``EPOCH_BITS`` of ``gd_top`` (16 by default, 9 to 16). Every
comparison and difference of an entry's epoch with ``E`` is taken modulo ``2^EB``, and
the bits above ``EB`` are ignored. The poll sweep
refreshes both fields, so that ``(E - snap_epoch) mod 2^EB`` never exceeds 128 and
``(E - last_grant_epoch) mod 2^EB`` never exceeds 256 (see *Poll sweep*). Every result
is then the one that unbounded epochs give, for every ``EB`` from 9 to 16. A build with
``EPOCH_BITS = 9`` reaches the wrap of the stored epochs after 512 frames instead of
65,536, and is how a test reaches it. The product build keeps 16 bits.

Applying a record
~~~~~~~~~~~~~~~~~

A record with tag ``(g, i)``, frame ``f``, report bit, occupancy ``o`` and used words
``u`` is applied to est entry ``i`` as follows.

1. If the entry is invalid or its ``gen`` differs from ``g``, the record is dropped and
   counted. Nothing else changes.
2. The snapshot copy is taken if ``snap_epoch`` differs from ``E``.
3. If the report bit is set, and either ``rep_valid`` is 0 or
   ``(f - rep_frame) mod 256 < 128``, then ``occ = o``, ``rep_frame = f`` and
   ``rep_valid = 1``. An older report is ignored.
4. ``L`` is the last frame ``(F + N - 1) mod 256`` of the port's newest DBA cycle
   whose boundary snapshot came before the record was accepted. ``h`` is the granted
   words of frame ``f`` when ``(L - f) mod 256 < 8``, and 0 otherwise (also before the
   port's first boundary). The traffic estimate becomes
   ``t1 = tm - (tm >> 3) + 2 * u``, and then ``t2 = t1 + (t1 >> 2) + 16`` when ``h > 0``
   and ``u >= h``, or ``t2 = t1`` otherwise. ``tm = min(t2, 2^24 - 1)``.
5. The entry's active bit is set.

Commit copy
~~~~~~~~~~~

The copy of an SLA entry writes the SLA fields and ``recip``. When the copy changes the
entry's valid bit or alloc-ID, ``gen`` increments modulo 16, both demand copies and the
whole write-back state are cleared, ``snap_epoch`` becomes ``E`` and
``last_grant_epoch`` becomes ``E``. The copy of a valid entry sets its active bit. A
commit that raises the port's stale limit sets every active bit of the port once the
copy is done, because reports that had gone stale can count again.

Poll sweep
~~~~~~~~~~

Each port keeps a sweep pointer, 0 after reset. At every snapshot, after the epoch
change and the commit copy, the sweep visits ``V = max(1, NUM_ALLOCS >> poll_interval)``
entries from the pointer on, and the pointer advances by ``V`` modulo ``NUM_ALLOCS``.
Each visited entry is handled in these steps, whether it is valid or not.

1. When ``snap_epoch`` differs from ``E``, the snapshot copy is taken as in step 2 of
   *Applying a record*.
2. An entry that is valid, has dynamic timing, belongs to a valid ONU that is awake in
   the frame this snapshot closes (as settled at this snapshot) and has
   ``poll_pending = 1`` or ``(E - last_grant_epoch) mod 2^EB >= 2^poll_interval`` gets
   ``poll_pending = 1`` and its active bit set.
3. When ``(E - last_grant_epoch) mod 2^EB >= 128``, ``last_grant_epoch`` becomes
   ``(E - 128) mod 2^EB``.
4. A valid entry whose live report no longer counts, because ``rep_valid = 1`` and
   ``(F - rep_frame) mod 256`` exceeds the stale limit (``F`` being the map frame of
   this snapshot), gets ``rep_valid = 0``.

``V`` is at least ``NUM_ALLOCS / 128``, so the sweep passes every entry at least once
in 128 snapshots, whatever poll intervals are committed. A stale report is cleared long
before its 8-bit frame number could wrap and make it count again. Steps 1 and 3 keep the
stored epochs within the bounds of *Epoch and snapshot* and change no result. The copy
of step 1 holds the state after every record accepted before this snapshot, which is
what a job of this epoch reads in either copy. Every poll interval is at most 128
frames, so a distance of 128 or more makes the poll rule true whether it is kept or
clamped.

A test of the wrap uses a build with ``EPOCH_BITS = 9`` and one port at N = 1 with
these two allocs, and compares every map with the model for 600 frames.

* A traffic-monitored alloc gets one record with ``used`` of 400 words in the first
  frame and none after it, so its live ``tm`` is not its snapshot copy's. Without step
  1 the job of the epoch 512 snapshots later reads the old copy and grants nothing.
* A status-reported alloc whose ONU entry is invalid for its first 520 frames is then
  made valid by a commit. The model finds it due for a poll at its next sweep visit.
  Without step 3 its epoch distance has wrapped to a few frames and the poll is late.

Demand
------

A job of port p starts at a cycle boundary. It has epoch ``E``, first frame ``F`` (the
map frame of the boundary snapshot), cycle length ``N`` and job number ``K``, the count
of earlier boundaries of the port since reset. It uses the port registers and tables as
they stand after the boundary's commit.

For each valid est entry with dynamic timing whose ONU is valid and awake, the job
forms the demand ``d`` from the copy of the demand state that it reads. Awake means
awake at the boundary snapshot as the power states are settled there (see *Power
states* in *Gerygone-DBA interface specification*). The entries of a sleeping ONU are
not work items, and the gather leaves every field of them unchanged. It may park them
(see *Active-alloc bitmap*).

* Status-reported (``est_mode = 0``). The report counts when ``rep_valid = 1`` and the
  age ``(F - rep_frame) mod 256`` is at most the stale limit. Then
  ``d = sat(occ - inflight(rep_frame))``, and otherwise ``d = 0``.
* Traffic-monitored (``est_mode = 1``). ``d = (tm >> 4) * N``.

``d`` is capped at ``2^19 - 1``. The entry's grant parts are then, in payload words:

==========  ==================================================================
Part        Value
==========  ==================================================================
fixed       ``fx = fixed``
assured     ``a = min(sat(d - fx), assured)``
fill want   ``fw = min(sat(d - fx - a), maximum - fixed - assured)``, and 0 when elig is 0
poll        ``min(poll_size, maximum)`` when ``poll_pending = 1`` and ``fx + a + fw = 0``, and 0 otherwise
==========  ==================================================================

An entry with a non-zero part is a work item of the job. The job's ONU set is the set
of ONUs that have a work item.

Report age
~~~~~~~~~~

A status-reported alloc that is granted in every cycle sends a report in every cycle,
from whichever frame of the cycle its burst was packed into. Its demand drops to 0 for a
cycle whenever its newest report is older than the stale limit at the boundary, however
full its queue, so it gets no assured or fill words in that cycle. You should therefore
set ``STALE`` to at least the largest age that such a report reaches.

When every record of a frame ``f`` is accepted before the snapshot S(f + R + 1), the
records of frame ``F - R`` and later can still be missing at the boundary of a job with
first frame ``F``. If the alloc's burst in the cycle that holds frame ``F - R`` came at
or after that frame, the newest report counted is that of the cycle before it, which can
be from its first frame. The age then reaches ``N * (ceil(R / N) + 1)`` frames. With
records that reach the port within three frames of the start of their frame
(``R = 3``), the limit must be at least 4 at N = 1, 6 at N = 2 and 8 at N = 4, so the
reset value of 6 is too small at N = 4. At N = 4 the largest limit, 8, covers records
that are accepted up to four frames late (``R = 4``).

Capacity
~~~~~~~~

With ``FL`` the frame length of the port's rate and ``ds(k)`` the start of the dynamic
region in frame ``F + k`` (the calendar region plus the planned report region, see
*Report region* in *Gerygone-DBA interface specification*), the capacity of the cycle
in wire words is

``C = sat(sum over k < N of (FL - ds(k)) - sum over the ONU set of OH(profile) - (N - 1) * SP)``.

The guaranteed words are ``G = sum over work items of (W(fx) + W(a) + W(poll))``, each
converted with the FEC setting of the item's ONU. When ``G > C`` the job is overcommitted:
the overcommit is counted and raised, and both fills get capacity 0. Otherwise the
non-assured fill gets ``C - G``.

Fills
-----

The non-assured fill runs first, over the work items with elig 1 and ``fw > 0``. The
best-effort fill then runs over the work items with elig 2 and ``fw > 0``, with the
capacity that the non-assured fill left, ``Cna - Una``, where ``Una`` is the sum of the
non-assured grants in wire words. In a fill with capacity ``Cc`` each member ``i`` has
the want ``w = W(fw)`` in wire words, its weight ``wt`` and ``recip``.

All fit
~~~~~~~

When the sum of the wants is at most ``Cc``, every member is granted ``g = w`` and its
credit becomes 0.

Level search
~~~~~~~~~~~~

Otherwise the fill finds a level for its whole capacity, ``Cl = Cc``. Each member has the
scaled want level ``t = w * recip``, with ``e = floor(log2 t)``, ``m`` the bit ``e - 1``
of ``t``, and bin ``b = min(63, 2e - 8 + m)``. Every member has ``t >= 514``, so its bin
is at least 10.
Bin ``b`` has the lower edge ``Edge(b) = 2^e + m * 2^(e-1)`` with ``e = (b + 8) >> 1``
and ``m = (b + 8) mod 2``.

1. Histogram. For each bin, ``HW[b]`` is the sum of the wants and ``HF[b]`` the sum of
   the weights of its members. ``Ftot`` is the sum of all weights.
2. Bin scan. For ``b`` from 0 to 63, ``Wb(b)`` is the sum of ``HW`` below ``b``,
   ``Fa(b) = Ftot - (sum of HF below b)`` and
   ``S(b) = Wb(b) + ((Edge(b) * Fa(b)) >> 17)``. ``b*`` is the largest ``b`` with
   ``S(b) <= Cl``. When there is none, ``Wsat = 0`` and ``Fabove = Ftot`` and step 3 is
   skipped. When ``b* < 10``, ``Wsat = Wb(b*)`` and ``Fabove = Fa(b*)`` and step 3 is
   skipped.
3. Refine. With ``e`` the exponent of ``b*``, each member of bin ``b*`` falls in
   sub-bin ``k = (t - Edge(b*)) >> (e - 7)``, from 0 to 63. ``SW[k]`` and ``SF[k]`` sum
   its wants and weights. For ``k`` from 0 to 63, ``Ws(k) = Wb(b*) + (sum of SW below k)``,
   ``Fs(k) = Fa(b*) - (sum of SF below k)`` and
   ``S'(k) = Ws(k) + (((Edge(b*) + k * 2^(e-7)) * Fs(k)) >> 17)``. ``k*`` is the largest
   ``k`` with ``S'(k) <= Cl``, which exists because ``S'(0) = S(b*)``. Then
   ``Wsat = Ws(k*)`` and ``Fabove = Fs(k*)``.
4. Level. When ``Fabove = 0`` every member is granted as in *All fit*. Otherwise, with
   ``X = Cl - Wsat``, ``z = floor(log2 Fabove)`` and the 18-bit reciprocal
   ``R = floor(2^(z+17) / Fabove)``, the level with 24 fraction bits is
   ``L24 = ((X * R) << 8) >> (z + 1)``. It is kept to 16 significant bits:
   ``q = sat(bitlen(L24) - 16)`` and ``Lm = L24 >> q``. The level per unit of weight
   can be far below one word. With 13 words over a weight of about 50,000, for example,
   it is about 2^-12, and 16 fraction bits would leave it 5 significant bits and count
   every share about 5% low. With 24 fraction bits a member's share is exact to within
   2^-16 words.
5. Second level. Unless step 4 granted as in *All fit*, one pass over the members finds
   those that the first level fills, the members with ``w <= ((Lm * wt) << q) >> 24``.
   ``Wfull`` is the sum of their wants and ``Fopen`` the sum of the weights of the
   others. Step 4 runs again with ``X = Cc - Wfull`` and ``Fabove = Fopen``, and its
   ``Lm`` and ``q`` are the level of the fill. ``Fopen`` is never 0, because the wants
   exceed ``Cc``.

The first level is at most the water-filling level, so every member that it fills is
filled at the water-filling level too, and the second level lies between the two. It
gives the open members the words that the full members above ``Wsat`` leave unused,
which the sub-bin width would otherwise hand out one word per member.

Grant
~~~~~

Each member's share with 24 fraction bits is ``s = (Lm * wt) << q``, from a 16 by 16
multiply, with ``fl = s >> 24`` and the top eight fraction bits ``fr = (s >> 16) mod 256``.
A member with ``w <= fl`` is full. Every other member is open, and its floor grant is
``fl``. The floor grant of a full member is ``w``.

The credit ``c`` of a member, as the job reads it, is a signed 10-bit number in 1/256
words, from -512 to 511, and ``clamp(x) = min(max(x, -512), 511)``. An open member is
owed ``o = c + fr``, from -512 to 766, and has the rank

=====  ==============================  ==========================================
Rank   Condition                       Meaning
=====  ==============================  ==========================================
0      ``o >= 448``                    Owed at least 1.75 words
1      ``384 <= o < 448``              Owed at least 1.5 words
2      ``320 <= o < 384``              Owed at least 1.25 words
3      ``256 <= o < 320``              Owed at least one word
4      ``192 <= o < 256``              Owed at least 0.75 words
5      ``128 <= o < 192``              Owed at least half a word
6      ``0 <= o < 128``                Owed less than half a word
7      ``o < 0``                       Ahead of its share
=====  ==============================  ==========================================

The fill grants in two passes over the work lists, both in the work-list order below.
An open member of ranks 0 to 6 is late when an open member of the same fill ahead of it
in its pipeline has a higher position ``j``. Since each pipeline starts at the job's
position ``Rot``, the late members are its open members below ``Rot`` whenever it also
has an open member at ``Rot`` or above. A member of rank 7 is never late.

1. Floor pass. ``F`` is the sum of the floor grants of all members, ``n0`` to
   ``n6`` count the open members of ranks 0 to 6, and ``m0`` to ``m6`` count the late
   open members of ranks 0 to 6. The spare budget is
   ``B = Cc - F``. It holds the fractions of the open members and whatever the level
   leaves below the capacity. ``B`` is never negative, because the second level is at
   most the water-filling level.
2. Budget split. The spare words are dealt to the ranks in order,
   ``Br = min(B - B0 - ... - B(r-1), nr)`` for ``r`` from 0 to 6, and
   ``B7 = B - B0 - ... - B6``. Of the words of rank ``r``, the members that are not late
   may take ``Er = sat(Br - mr)`` for ``r`` from 0 to 6, so that the late members of the
   rank are served first, and ``E7 = B7``.
3. Grant pass. The members are taken one at a time, step by step, pipeline 0 before
   pipeline 1 within a step, and both pipelines draw on the one budget. A full member is
   granted ``g = w`` and its credit becomes 0. A late open member of rank ``r`` takes a
   spare word when ``Br > 0`` at its turn, and one that is not late when ``Er > 0``.
   Then ``Br = Br - 1``, ``Er = Er - 1`` when the member is not late, ``g = fl + 1`` and
   ``c = clamp(o - 256)``. Otherwise ``g = fl`` and ``c = clamp(o)``, so a member
   refused for lack of budget keeps its whole fraction for a later job.

An open member has ``fl < w``, so ``g <= w`` for every member, and the fill grants at
most ``F + B = Cc``. A fill over its capacity grants its whole capacity whenever it has
at least ``B`` open members. Ranks 0 to 5 serve the members that are owed at least half
a word, the most owed first, and ranks 6 and 7 take the words that truncation of the
level and of the fractions leaves. When a fill is short of spare words, the members
refused are the least owed, so no member's debt grows while others are served ahead of
it, and each member's grants follow its shares to within about a word.

Within each of ranks 0 to 6, the late members are served before the others, so the
members of a rank in one pipeline are served in the order of their positions from
position 0, whatever the job's start position. Because the start position changes from
job to job, a member served early in one round of spare words would otherwise often be
served late in the next, and when a few words a job are shared among hundreds of
members, its grants over 64 jobs would stray up to one and a half words from its share.
Rank 7 is dealt in step order, because a fixed order there would give its first member
a word ahead of its share in every job until its credit reached the clamp.

Words of ``B`` that no member takes stay in the fill's capacity. Those of the
non-assured fill reach the best-effort fill, whose capacity ``Cna - Una`` counts only
the words granted. Those of the best-effort fill are not granted. Nothing else is
carried from one fill to the next. A best-effort member whose water-filling share is 0,
because the non-assured fill is over its capacity, can therefore still get the words
that the non-assured fill leaves. That happens only when the non-assured fill has fewer
open members than spare words, as with one open member whose share is above about
32,768 words, where the 16 significant bits of the level leave it a few words short.
The fill's grant ``g`` is in wire words, and its payload is ``P(g)``. A fill that is all
fit sets the credit of every member to 0. Work items that are in no fill keep their
credit.

Work-list order
~~~~~~~~~~~~~~~

The entries of a port are split by index parity into two pipelines of ``H = NUM_ALLOCS / 2``
entries each, entry ``i`` at position ``j = i >> 1`` of pipeline ``i mod 2``. Each job
starts both pipelines at position ``Rot = bitrev(K mod H)``, the bit reversal over
``log2 H`` bits, and takes the work items in the order of ``(j - Rot) mod H``. The grant
records of the job leave in steps. Step ``s`` carries the ``s``-th work item of pipeline
0 and then the ``s``-th work item of pipeline 1, when they exist.

Grant record
~~~~~~~~~~~~

Every work item yields one grant record with the payload
``gp = fx + a + poll + P(g)``, where ``g`` is 0 for an item in no fill. A fill member's
record also carries its new credit, as the 10-bit two's complement pattern.

The record also carries its fill words ``P(g)`` apart, so that frame assembly can tell
the fill words of each placed piece (see *Report region* in *Gerygone-DBA interface
specification*).

Packing
-------

The port packs the grant records of the job into the frames ``F`` to ``F + N - 1``. The
dynamic region of frame ``F + k`` runs from ``ds(k)`` to ``FL``.

Grouping
~~~~~~~~

The records with ``gp > 0`` are grouped by ONU, each ONU's records in grant record
order. The ONUs that have such records are taken in the order of
``(onu - Q) mod NUM_ONUS``, with ``Q = bitrev(K mod NUM_ONUS)`` over ``log2 NUM_ONUS``
bits.

Placement
~~~~~~~~~

A cursor starts at frame ``k = 0`` and word ``pos = ds(0)``. Each ONU, with overhead
``OH`` of its profile, is placed as one or more bursts.

1. Open a burst. The room is ``FL - pos``, and the first record can get ``P(FL - pos - OH)``
   payload words (``FL - pos - OH`` without FEC). When that is 0 or less, move the cursor
   to the next frame, ``k = k + 1`` and ``pos = ds(k)``, and try again. When ``k`` reaches
   ``N``, the rest of this ONU's records and every later ONU's records are shortened:
   their remaining words are not placed, and each alloc that lost words is counted once.
2. Place records. The burst's payload starts at ``cur = pos + OH``. Each remaining record
   with ``r`` words left needs ``W(r)``. When ``cur + W(r) <= FL`` the record is placed
   whole at ``cur`` and ``cur = cur + W(r)``. Otherwise the piece ``P(FL - cur)`` (or
   ``FL - cur``) is placed at ``cur`` when it is not 0, the record keeps the rest, and
   the burst ends. The cursor moves to the next frame and step 1 opens a new burst
   there.
3. When every record of the ONU is placed, ``pos = cur``.

Each placed piece becomes one dynamic grant of frame ``F + k`` with the alloc's tag, the
ONU, its profile, ``start = cur``, ``size`` the piece's payload, ``report_request = 1``
and ``burst_first`` set on the first piece of each burst. Within a frame the grants are
in placement order, which is ascending start order.

Because ``C`` already takes off one overhead per ONU and ``N - 1`` spare overheads, and
at most one burst is cut or moved at each frame end, a job that is not overcommitted
never shortens a burst.

Write-back
~~~~~~~~~~

After packing, every grant record with ``gp > 0`` or a new credit is written back into
its est entry. With ``pk[k]`` the words placed in frame ``F + k`` and ``last = (F + N - 1) mod 256``:

* Each history slot whose frame ``fr`` in ``(last - 8, last]`` has ``(fr - F) mod 256 < N``
  gets ``pk[fr - F]``. Each other slot whose frame is newer than the old ``hist_last``,
  that is ``(fr - hist_last) mod 256`` between 1 and 127, gets 0. Other slots keep their
  value. ``hist_last = last``.
* ``credit`` takes the record's new credit when it carries one.
* When the sum of ``pk`` is not 0, ``last_grant_epoch = E`` and ``poll_pending = 0``.

Frame numbers in the history are the numbers that the frames of the cycle take, which
are fixed at the boundary because a ``FRAME_NUM`` write takes effect at a boundary only.
After a renumbering the slots of older frames keep their old numbers, and the rules
above compare them with the new ones by their difference modulo 256.

The write-back of a job that starts in time lands after its packing and before the next
snapshot of the port. A record accepted after the job's boundary snapshot is applied as if the write-back
had landed at that snapshot. Without a renumbering, step 4 of *Applying a record* gives
the same ``h`` before and after the write-back of its alloc for every frame up to
``F - 1``, so the record is applied at once. Before the write-back, a frame more than
``8 - N`` frames older than ``F`` is still in the history, and the condition on ``L``
reads it as 0. After the write-back its slot holds a frame of the new cycle, and the
history reads it as 0. Frames that are at most ``8 - N`` frames older than ``F`` read
the same slot value before and after. A record for a frame of the new cycle itself is
accepted only after that frame has started. The write-back follows the packing that the
map of frame ``F`` waits for, and the est takes write-backs ahead of records, so the
write-back has landed long before.

A job that starts its gather after the first deadline of its cycle (see *Cycle without a
job* in *Gerygone-DBA interface specification*) can write back after the first frame of
its cycle has started. The port therefore holds a record for a frame of the cycle of its
newest job until every write-back of that job has landed, or until the job is skipped.
A held record stays ahead of the events behind it, also past a snapshot, so it still
belongs to the inputs of the map that it would have reached without the hold, and the
result is the one that this section gives.

After a renumbering to lower numbers this is not so. A late record of a frame before the
renumbering can carry the number of a frame of the new cycle, whose slot the write-back
fills with ``pk``, or of a frame whose slot the write-back keeps while ``hist_last``
moves back, and ``h`` then differs before and after the write-back. The port therefore
keeps ``H``, the last frame ``(F + N - 1) mod 256`` of a job. The first job of the port
sets it, and each later job replaces it by its own last frame when that frame is newer,
that is when ``(F + N - 1 - H) mod 256 < 128``. When a job's first frame ``F`` has
``(H - F) mod 256 < 128``, with ``H`` as it stood before that job, the records accepted
after the job's boundary snapshot wait until every write-back of the job has landed.
Without a renumbering ``F`` is newer than ``H`` unless the port has run no job for 128
frames or more, so records wait only after a renumbering or such a gap, and waiting
changes no result. A port whose rate is off drops its records and holds none.

A test of this rule runs one port at N = 4 with a traffic-monitored alloc that is
granted in every frame, with a maximum well above its demand so that its grant follows
``tm``. Right after the boundary snapshot of a cycle with first frame
``F``, it sends a record for frame ``F - 6`` with ``report_valid = 0`` and ``used``
equal to the words granted in frame ``F - 6``. The model applies no boost (``h = 0``),
and the grants of that alloc in the next cycle must match it. The same record sent just
before the next snapshot, after the write-back, must give the same grants.

A job that is skipped for want of a burst builder context, or because it is late (see
*Cycle without a job* in *Gerygone-DBA interface specification*), has no gather, no
fill and no write-back. A late job leaves no epoch for write-backs, so the write-back of
the job before it still takes that job's epoch. The epoch change, commit copy and
sweep of the boundary take place as at every boundary, and the skipped job's active
and parked bits, history, credits, ``last_grant_epoch`` and ``poll_pending`` keep their
values.

Active-alloc bitmap
-------------------

Each port keeps one active bit and one parked bit per alloc entry. An entry whose
parked bit is set is in the parked list of one ONU. Records, the sweep and the commit
copy set active bits as stated above, and a set leaves the parked bit as it is. Only the
job's gather clears active bits, and it visits only entries whose active bit is set.

An entry is idle when it is not valid with dynamic timing, or when it has no fixed
words, zero demand in its live copy as well as in the copy the gather read, no pending
poll, and no live report ahead of the job's frame. A live report is ahead when
``rep_valid = 1`` and ``(F - rep_frame) mod 256`` is 128 or more. The gather handles
each entry that it visits as follows.

=====================================  ===============================================
Entry                                  Outcome
=====================================  ===============================================
Idle                                   Active bit cleared
Not idle, ONU sleeping in the job      Parked: active bit cleared, and when the parked
                                       bit is clear, parked bit set and the entry put
                                       in its ONU's list
Not idle, ONU awake in the job         Active bit kept
=====================================  ===============================================

An entry that received a record, sweep mark or commit copy between the gather's read
and the clear keeps its active bit and is not parked. A set and a clear or park of one
entry in one cycle leave its active bit set, and the entry is not put in a list.

The parked entries of an ONU return at the start of a gather. When an ONU of the port
that was asleep at the port's last gather is awake at this one, each entry of its list
gets its active bit set and its parked bit cleared before the walk of the gather
begins, and the list is emptied. A wake, a command to the awake state and a commit copy
that makes a sleeping ONU not provisioned all return the entries this way. A commit
copy that writes an entry whose parked bit is set may have moved the entry to another
ONU, so the next gather returns every parked entry of the port instead. A commit that
raises the stale limit sets every active bit, clears every parked bit and empties every
list. The commit copy of a boundary does the same when the map frame of a snapshot
since the last commit copy was not one more, modulo 256, than that of the snapshot
before it, because a renumbering to lower numbers can make a stale report count again.

An entry whose active bit is clear is therefore idle or parked. An idle entry is not a
work item, and it stays so until a record, sweep mark or commit copy sets its bit. A
report that was neither counting nor ahead at the clear is more than the stale limit
and less than 128 frames old, and without a renumbering it would count again only after
its age wraps, more than 128 snapshots later. The sweep visits the entry before that
and clears the report as stale. A report that is ahead can count again in a later frame
without any record, so its entry stays active until the report counts or the sweep
clears it. Without a renumbering a report is ahead only while it is stale and waits for
the sweep, at an age from 128 to the stale limit plus 128 frames, and its entry stays
active only when a record, a sweep mark or a commit copy has set its bit in that time. A parked entry's ONU has been asleep at every gather since the entry was
parked, because its waking would have returned the entry, so it is not a work item
either. The grants of every job equal those of a gather that visits every entry. An
entry of a sleeping ONU costs one read when the ONU falls asleep and one more read at
the first gather after that ONU wakes. An entry that is set while it is parked, for
example by a late record, costs one read at the next gather, which clears its active
bit again and leaves it in its list.

Frame assembly
--------------

The map of frame ``F + k`` is assembled at the snapshot that closes it, or, at the
boundary snapshot, as soon as packing is done. It holds the due calendar grants, the
planned report grants, the window grant, the extra report slots and the dynamic grants
of that frame, in that order.
The calendar grants of ONUs that sleep in the frame are left out, and the report grants
and the trimming of dynamic grants for extra report slots follow *Report region* in
*Gerygone-DBA interface specification*. A trimmed grant's ``x`` words are taken off
history slot ``(F + k) mod 8`` of its alloc when that slot still holds frame ``F + k``.
The trims of every frame of a cycle, frame ``F`` included, are taken off after the
write-back of the cycle's job, which has put the frames of the cycle into the history.
The map header carries the frame number that the port gives the frame at that snapshot.
