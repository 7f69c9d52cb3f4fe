.. ==========================================================================
.. interface.rst  Changchun-DBA interface and behaviour specification
.. ==========================================================================

==========================================
Changchun-DBA Interface Specification
==========================================

1. Description
==============

Changchun-DBA computes the upstream bandwidth map of eight 10-gigabit
symmetric PON ports. It takes buffer-occupancy reports, received-word counts
and fronthaul hints as 64-bit records, and it sends grant records that an
outside framer encodes into the standard bandwidth map. One clock of
311.04 MHz drives the block, so one cycle carries one 32-bit upstream word
and an upstream frame is 38,880 words long.

Each port has 256 ONUs, 1,024 T-CONTs and 16 tenants. Every frame the block
gives each backlogged T-CONT its fixed and assured words, places fronthaul
grants at their programmed start words, and divides the rest of the frame
among tenants and then among each tenant's T-CONTs by weighted fair queuing.
Configuration is held in two generations and a commit takes effect at a frame
boundary without disturbing service.

This document specifies everything that can be seen at the ports and
registers. The rules are exact, so a reference model written from this
document predicts every grant record bit for bit.

1.1 Sizes and constants
-----------------------

The constants below are used throughout.

=====================  ========  ===========================================
Name                   Value     Meaning
=====================  ========  ===========================================
``PORTS``              8         PON ports
``TCONTS``             1,024     T-CONTs per port
``ONUS``               256       ONUs per port
``TENANTS``            16        tenants per port
``PROFILES``           4         burst profiles per port
``PLACEMENTS``         16        fronthaul placements per port
``FRAME_WORDS``        38,880    words in an upstream frame
``MIN_GRANT``          16        smallest allocation in words
``MAX_RECORDS``        256       records in one port-map
``DEADLINE``           34,000    cycles from a sync to the end of its map
``HINT_AHEAD``         4         furthest frame a hint may target
``TAG_WIDTH``          32        bits of a scheduling tag
``TAG_FRAC``           12        fraction bits of a tag
``BUCKET_SHIFT``       16        tag bits below a calendar bucket
``BUCKETS``            64        calendar buckets per tenant and calendar
=====================  ========  ===========================================

2. Ports
========

The ports of ``ccd_top`` are listed in the table below. All are synchronous
to ``clk`` except ``rst_n``.

========================  =====  ======  ==============================================
Port                      Dir    Width   Description
========================  =====  ======  ==============================================
``clk``                   in     1       311.04 MHz clock
``rst_n``                 in     1       asynchronous reset, active low
``frame_sync``            in     8       one-cycle pulse per port at each frame start
``s_axis_report_tvalid``  in     1       report stream valid
``s_axis_report_tready``  out    1       report stream ready
``s_axis_report_tdata``   in     64      report record (section 5.1)
``s_axis_report_tid``     in     3       port of the record
``s_axis_hint_tvalid``    in     1       hint stream valid
``s_axis_hint_tready``    out    1       hint stream ready
``s_axis_hint_tdata``     in     64      hint record (section 5.2)
``s_axis_hint_tid``       in     3       port of the hint
``m_axis_grant_tvalid``   out    1       grant stream valid
``m_axis_grant_tready``   in     1       grant stream ready
``m_axis_grant_tdata``    out    64      grant record (section 6)
``m_axis_grant_tid``      out    3       port of the record
``m_axis_grant_tuser``    out    16      frame number of the map
``m_axis_grant_tlast``    out    1       last record of a port-map
``s_axil_awvalid``        in     1       AXI4-Lite write address valid
``s_axil_awready``        out    1       write address ready
``s_axil_awaddr``         in     12      write byte address
``s_axil_wvalid``         in     1       write data valid
``s_axil_wready``         out    1       write data ready
``s_axil_wdata``          in     32      write data
``s_axil_wstrb``          in     4       write strobes
``s_axil_bvalid``         out    1       write response valid
``s_axil_bready``         in     1       write response ready
``s_axil_bresp``          out    2       write response (OKAY or SLVERR)
``s_axil_arvalid``        in     1       read address valid
``s_axil_arready``        out    1       read address ready
``s_axil_araddr``         in     12      read byte address
``s_axil_rvalid``         out    1       read data valid
``s_axil_rready``         in     1       read data ready
``s_axil_rdata``          out    32      read data
``s_axil_rresp``          out    2       read response (OKAY or SLVERR)
``irq``                   out    1       level interrupt
========================  =====  ======  ==============================================

The streams follow AXI4-Stream rules. A transfer takes place in a cycle in
which TVALID and TREADY are both high. The AXI4-Lite port follows AXI4-Lite
rules and ignores ``awprot`` and ``arprot``, which it does not have. A write
with ``s_axil_wstrb`` other than ``4'hF`` updates only the enabled bytes of a
read-write register. The slave accepts one read and one write at a time, and
a read and a write presented in the same cycle are both accepted, the read
returning the value before the write. The slave accepts the address and data
of a write in one cycle, and a ``CMD`` write is stamped in that cycle
(section 4.2).

3. Clock, reset and initialization
==================================

The block has one clock domain. ``rst_n`` is asserted asynchronously and
released through a synchronizer, so the block leaves reset two cycles after
``rst_n`` rises. A reset clears every register, counter, queue and table of
the block, including both configuration generations. There is no other reset.

While reset is asserted, every TREADY, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` is low, and every TVALID,
``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` is low.

After reset an initialization sweep writes the reset value into every table.
It takes at most 1,200 cycles. During the sweep:

* the AXI4-Lite port answers register accesses from the first cycle after
  reset, and an indirect access completes with status ``BUSY``;
* a ``CMD`` write is refused with ``BUSY``, or with ``BAD_VALUE`` for an
  unknown operation;
* ``s_axis_report_tready`` and ``s_axis_hint_tready`` stay low;
* a frame sync advances the port's frame count but starts no build.

When the sweep ends, ``STATUS.INIT_DONE`` is set and interrupt cause
``INIT_DONE`` is raised. The input streams then accept records and the next
sync of each port starts that port's first build.

The reset values of the tables are all zeros except the port parameters of
section 7.6.

4. Frames and builds
====================

4.1 Frame count
---------------

Each port keeps a 16-bit frame count, zero after reset. A cycle in which
``frame_sync[p]`` is high is a sync of port ``p`` and increments the count of
port ``p``. The sync that sets the count to ``k`` starts frame ``k`` and
starts build ``k``, which produces the map of frame ``k+1``. Frame numbers
wrap at 65,536, and every comparison of two frame numbers is made on their
16-bit difference taken as a signed number.

Syncs of one port must be at least ``DEADLINE`` cycles apart. The ports need
not be in phase with one another.

4.2 Ordering against a sync
---------------------------

Every input transfer is stamped with the frame count of its port in the
cycle of the transfer. A transfer in the same cycle as a sync of its port is
stamped with the count before that sync, and so is ordered before the sync.
This applies to report records, hints, and AXI4-Lite writes to ``CMD``. The
ordering is kept whatever the internal latency of the block.

4.3 What a build reads
----------------------

Build ``k`` of port ``p`` reads:

* the configuration generation active after the flip, if any, at sync ``k``
  (section 8);
* for every T-CONT and each record kind, the newest report record accepted
  with a stamp before ``k`` (section 9);
* the timely hints for frame ``k+1``, which are those stamped before ``k``
  (section 11.2);
* a quiet-window request made before the sync (section 11.3);
* the grant history of the maps of frames ``k`` and earlier.

4.4 Deadline and overrun
------------------------

A build is finished when the last record of its map has been queued for the
grant stream. With the grant stream never stalled, the last record of every
map is transferred within ``DEADLINE`` cycles of its sync, with all eight
ports syncing in any phase and in frames with a commit. ``PORT_BUILD``
reports the cycle of the TLAST transfer less the cycle of the sync for the
last finished map of each port.

A sync of port ``p`` that arrives before build ``k-1`` of that port is
finished is an overrun. The records of the unfinished map that are already
queued are still sent. No further record of it is queued, an abort record
(section 6.3) with TLAST closes it at once, and build ``k`` starts. An
overrun is counted, is recorded in ``PORT_CUT`` (section 16) and raises
interrupt cause ``OVERRUN``.

The cut build leaves a state that a replay of the steps of this
specification gives exactly. It is taken to have done those steps in their
order up to a cut point, to have ended its surplus phase there if it had
started one (section 13.5, last paragraphs), and to have done nothing after
it. The cut point is given by the phase of the build at the sync, by
``DECIDED`` for a cut in the boundary phase, and by the three counts below,
all of which ``PORT_CUT`` holds.

==============  ==============================================================
Count           One unit
==============  ==============================================================
``VISITS``      a pass visit, which applies to one T-CONT the rules of
                sections 9.2 to 9.5 and steps 10.1 to 10.5 for the build
``DISPATCHES``  an iteration of section 13.5 that dispatches (steps 4 to 7),
                with the take that its round end makes at once (section 13.3)
``TAKES``       an iteration of section 13.5 that makes a take in step 3,
                whether the take makes a T-CONT current or the tenant sits out
==============  ==============================================================

The pass makes its visits in the order of section 10, so ``VISITS`` names
the T-CONTs visited. An iteration of the surplus phase that takes in step 3
and then dispatches counts once in each of ``TAKES`` and ``DISPATCHES``. The
replay of a cut surplus phase runs its iterations from the start of the phase
and stops at the first point at which it has made ``DISPATCHES`` dispatches
and ``TAKES`` takes. That point lies after step 7 of an iteration and the
take of its round end, after step 3 of an iteration whose tenant sat out, or
after step 3 of an iteration whose take made a T-CONT current and whose
dispatch was not reached. Every step 1 that the replay makes belongs to an
iteration it counts, so ``V`` is raised only by the iterations that took or
dispatched. The take that a round end makes belongs to that round end's
dispatch and never counts in ``TAKES``, so ``TAKES`` is at most the number
of tenants.

The state that a cut leaves in each phase is given in the table below.

==========  ==================================================================
Phase       State left by the cut build
==========  ==================================================================
BOUNDARY    No visit and no surplus phase. When ``DECIDED`` is set, the cut
            build made its commit decision, its steps of section 13.2 are
            made with the tables of that decision, and build ``k`` makes its
            own decision and steps after them. Otherwise build ``k`` makes
            the decision and the steps alone. The state is not specified when
            a further commit is decided at sync ``k``, or when the close of
            the surplus phase before the cut build is still running when
            build ``k`` decides.
PASS        The first ``VISITS`` visits in visit order. The other T-CONTs
            keep every value of sections 9 and 10 as the build before, or
            the reset, left it, so a record that was new for build ``k-1``
            is new for build ``k``. A poll granted in a visit moves ``s`` as in section 10.
            There is no capacity step and no surplus phase.
CAPACITY    The whole pass. A pending quiet-window request is neither placed
            nor deferred and stays pending. There is no surplus phase.
SURPLUS     The whole pass and capacity step, and the surplus phase up to the
            cut point, which the end of the phase follows. A phase cut before
            its first iteration has ``DISPATCHES`` and ``TAKES`` zero, puts
            nothing back and makes no counts of section 15.
PACKING     The scheduler state of the whole build, as if the map had been
            sent whole. ``G(k)`` counts the records queued (section 6.4).
==========  ==================================================================

The end of a cut surplus phase is that of an uncut one. Every current T-CONT
whose round received words ends its round, and the T-CONTs that the phase
took out and left unserved are put back at the head of the late list in the
order of section 13.5. The next boundary reads ``K[t]`` as the cut build left it.
That is ``max_rate`` less the words of its dispatches when the cut build made
its steps of section 13.2, and the value left by the build before it
otherwise. A cut in the pass, capacity
or surplus phase queues no grant record, so ``G(k)`` is zero for every
T-CONT of the port (section 6.4).

5. Input records
================

5.1 Report stream
-----------------

Each transfer on ``s_axis_report`` is one record. TID gives the port. The
fields are given in the table below.

========  ===========  ==================================================
Bits      Field        Meaning
========  ===========  ==================================================
63:60     kind         1 occupancy report, 2 received-word count
59:44     frame        frame in which the ONU sent the burst
43:32     tcont        T-CONT index, 0 to 1,023
31:24     reserved     ignored
23:0      value        occupancy in words (kind 1), words received (kind 2)
========  ===========  ==================================================

An occupancy report carries the T-CONT's queue in words after the burst of
frame ``frame`` has been sent. A received-word count carries the words the
upstream framer received in the T-CONT's allocations of frame ``frame``.
Only the low 16 bits of the value of a received-word count are used, and a
larger value is taken as 65,535.

A record is dropped, counted and raises interrupt cause ``DROPPED`` when its
kind is not 1 or 2, its T-CONT index is 1,024 or more, or its frame is after
its stamp. The stream holds TREADY low during reset and initialization and
otherwise accepts at least one record every eight cycles.

5.2 Hint stream
---------------

Each transfer on ``s_axis_hint`` is one hint. TID gives the port. The
fields are given in the table below.

========  ===========  ==================================================
Bits      Field        Meaning
========  ===========  ==================================================
63:60     kind         3
59:44     frame        target frame
43:32     tcont        T-CONT index, 0 to 1,023
31:16     reserved     ignored
15:0      words        words wanted in the target frame
========  ===========  ==================================================

Let ``e`` be the hint's stamp and ``d = frame - e``. The hint is checked as
follows, in this order:

1. A kind other than 3 or a T-CONT index of 1,024 or more drops the hint.
2. ``d`` of 1 or less makes the hint late. A late hint is counted, raises
   interrupt cause ``LATE_HINT`` and is otherwise ignored, so the T-CONT
   gets its ordinary service.
3. ``d`` above ``HINT_AHEAD`` drops the hint.
4. The hint is dropped unless the active generation holds an enabled
   cooperative placement for the T-CONT that is due in the target frame
   (section 11.1), and ``MIN_GRANT <= words <= placement words``.

A dropped hint is counted and raises interrupt cause ``DROPPED``. A hint
that passes is timely and is kept for its target frame. A later timely hint
for the same placement and target frame replaces it. A hint in the cycle of
the sync that starts build ``frame - 1`` has ``d = 2`` and is timely.

6. Grant stream
===============

6.1 Grant record
----------------

Each transfer on ``m_axis_grant`` carries one record. TID is the port, TUSER
the frame number of the map, and TLAST marks the last record of a port-map.
The fields of the record are given in the table below.

========  ===========  ==================================================
Bits      Field        Meaning
========  ===========  ==================================================
63:62     kind         0 grant, 1 quiet window, 2 empty map, 3 abort
61:59     port         port, equal to TID
58:57     profile      burst profile of the ONU (grant), else 0
56:47     tcont        T-CONT index (grant), else 0
46:33     alloc_id     Alloc-ID of the T-CONT, or of the quiet window
32:17     start        first payload word of the allocation
16:1      size         words granted (grant), window length (quiet)
0         first        1 on the first allocation of a burst
========  ===========  ==================================================

The burst that carries an allocation with ``first`` set starts with its
profile's overhead in the words just before ``start``. A quiet-window record
has ``start`` at the first word of the window and ``first`` clear. An
empty-map record and an abort record have every field zero except ``kind``
and ``port``.

6.2 Map order
-------------

The records of one port-map are sent in ascending ``start`` order, and the
map ends with TLAST. Records of different ports interleave in any order. A
map holds at most ``MAX_RECORDS`` records. A map with no grant and no quiet
window holds one empty-map record.

6.3 Abort record
----------------

An overrun closes the unfinished map with one abort record carrying TLAST.
The records before it are a prefix of the map that the build would have sent.

6.4 Grant history
-----------------

The grant history of a T-CONT for frame ``j``, written ``G(j)``, is the sum
of the ``size`` fields of the grant records (kind 0) of that T-CONT in the
map of frame ``j`` that were queued for the grant stream. It is zero for
frames whose map did not name the T-CONT and for every frame before the
initialization sweep ended.

7. Configuration tables
=======================

Every table exists per port in two generations, active and shadow. Builds
read only the active generation. The host writes only the shadow, through
the indirect registers of section 17, and may read either. A table entry is
held in up to four 32-bit data words, ``DATA0`` to ``DATA3``, with the
layouts below. Bits not listed read as zero and are ignored on write.

7.1 T-CONT table (table 0, index 0 to 1,023)
--------------------------------------------

The T-CONT entry holds the service level of one T-CONT in the fields below.

=======  =======  ==============  ==========================================
Word     Bits     Field           Meaning
=======  =======  ==============  ==========================================
DATA0    15:0     fixed           fixed words every frame, 0 or 16 to 65,535
DATA0    31:16    assured         assured words per frame
DATA1    15:0     nonassured      non-assured words per frame
DATA1    31:16    besteffort      best-effort words per frame
DATA2    13:0     alloc_id        Alloc-ID sent in grant records
DATA2    21:14    onu             ONU index
DATA2    25:22    tenant          tenant index
DATA2    26       enable          T-CONT enabled
DATA2    27       reporting       1 status reporting, 0 non-reporting
DATA3    5:0      weight_na       non-assured weight minus one
DATA3    13:8     weight_be       best-effort weight minus one
=======  =======  ==============  ==========================================

A write with ``fixed`` from 1 to 15 is refused with status ``BAD_VALUE``.

7.2 ONU table (table 1, index 0 to 255)
---------------------------------------

The ONU entry holds the burst profile of one ONU.

=======  =======  ==============  ==========================================
Word     Bits     Field           Meaning
=======  =======  ==============  ==========================================
DATA0    1:0      profile         burst profile of the ONU
=======  =======  ==============  ==========================================

7.3 Tenant table (table 2, index 0 to 15)
-----------------------------------------

The tenant entry holds the enable, weight and rates of one tenant.

=======  =======  ==============  ==========================================
Word     Bits     Field           Meaning
=======  =======  ==============  ==========================================
DATA0    0        enable          tenant enabled
DATA0    13:8     weight          tenant weight minus one
DATA1    15:0     min_rate        minimum words per frame
DATA1    31:16    max_rate        maximum surplus words per frame
=======  =======  ==============  ==========================================

7.4 Burst profile table (table 3, index 0 to 3)
-----------------------------------------------

The profile entry holds the burst overhead of one profile.

=======  =======  ==============  ==========================================
Word     Bits     Field           Meaning
=======  =======  ==============  ==========================================
DATA0    7:0      overhead        burst overhead in words
=======  =======  ==============  ==========================================

The largest overhead of the four profiles of a port is written ``HMAX``.

7.5 Placement table (table 4, index 0 to 15)
--------------------------------------------

A placement reserves a fixed position in the frame for one T-CONT. Its
entry holds the fields below.

=======  =======  ==============  ==========================================
Word     Bits     Field           Meaning
=======  =======  ==============  ==========================================
DATA0    15:0     start           first payload word
DATA0    31:16    words           fixed words, or the largest hint
DATA1    9:0      tcont           T-CONT served
DATA1    16       enable          placement enabled
DATA1    17       cooperative     1 words come from hints, 0 fixed words
DATA1    26:24    period_log      period of 2 to the power period_log frames
DATA1    23:18    reserved        ignored
DATA2    7:0      phase           due frames, see section 11.1
=======  =======  ==============  ==========================================

A write with ``words`` below 16 and ``enable`` set is refused with status
``BAD_VALUE``. At most one enabled placement may name a T-CONT, and the
admission check does not test this. With two, the regions and grants of that
T-CONT are not specified.

7.6 Port parameters (table 5, index 0)
--------------------------------------

The port entry holds the parameters below, with their reset values.

=======  =======  ==============  =========  ==================================
Word     Bits     Field           Reset      Meaning
=======  =======  ==============  =========  ==================================
DATA0    15:0     grain           64         tenant dispatch grain, 32 to 4,096
DATA0    31:16    max_alloc       1,024      round length, 32 to 38,880
DATA1    7:0      poll_interval   16         frames without a grant before a poll
DATA1    15:8     poll_budget     4          polls per frame, 0 to 64
=======  =======  ==============  =========  ==================================

A write with a field outside its range is refused with status ``BAD_VALUE``.
A ``poll_interval`` of 0 is taken as 1.

8. Commit
=========

8.1 Commit and flip
-------------------

A host write of ``CMD`` with operation ``COMMIT`` closes the port's shadow.
From then until the flip or rejection and, after a flip, the copy-forward are
done, every indirect write to that port and every further ``COMMIT`` or
``DISCARD`` of that port is refused with status ``BUSY``.
``STATUS.COMMIT_PENDING[p]`` is set from the commit to the flip or
rejection, and ``STATUS.COPY_BUSY[p]`` during copy-forward.

At the next sync of the port (the first sync after the commit, in the sense
of section 4.2) the admission check of section 8.2 runs on the shadow. If it
passes, the shadow becomes the active generation for build ``k`` started by
that sync, so a commit made in frame ``k-1`` governs the map of frame
``k+1``. The commit is counted as accepted, ``PORT_FLAGS.LAST_ACCEPTED`` is
set, and interrupt cause ``COMMIT_DONE`` is raised. The statistics snapshot
of the port is taken at the same sync and holds the counters as they stood
just before it (section 15).

If it fails, the old generation stays active, the shadow keeps its edits,
the commit is counted as rejected, ``PORT_FLAGS.LAST_REJECTED`` is set, and
interrupt cause ``COMMIT_REJECTED`` is raised. The shadow opens again.

A commit is decided within 2,000 cycles of its sync. By then
``STATUS.COMMIT_PENDING[p]`` is clear, ``LAST_ACCEPTED`` or ``LAST_REJECTED``
is set and the interrupt cause is raised.

After a flip, every entry that was written since the previous flip or discard
is copied from the new active generation into the new shadow. Copy-forward
ends within 20,000 cycles. Then the shadow equals the active generation and
opens again.

8.2 Admission check
-------------------

The check is made over the shadow generation of one port. With ``Aeff`` of
a T-CONT equal to ``max(assured, 16)`` when ``assured`` is above zero and
zero otherwise, the following sums are formed:

* ``GW``, the sum of ``fixed + Aeff`` over enabled T-CONTs;
* ``GN``, the number of enabled T-CONTs with ``fixed`` or ``assured`` above
  zero (guaranteed T-CONTs);
* ``OW``, the sum over ONUs that hold at least one guaranteed T-CONT of the
  overhead of the ONU's profile;
* ``PW``, ``poll_budget * (16 + HMAX)``;
* ``RW``, the sum over enabled placements of ``words + 2 * HMAX + 31``;
* ``RN``, the number of enabled placements;
* ``MW``, the sum of ``min_rate`` over enabled tenants.

The commit passes when all of the following hold:

* ``GW + OW + PW + RW + MW <= FRAME_WORDS``;
* ``GN + poll_budget + 2 * RN + 2 <= MAX_RECORDS``;
* every enabled placement has ``start >= HMAX`` and
  ``start + words <= FRAME_WORDS``;
* the ranges ``[start - HMAX, start + words)`` of the enabled placements do
  not overlap.

The term ``+ 2`` keeps room for a quiet window and the allocation it may
split.

8.3 Discard
-----------

A ``CMD`` write with operation ``DISCARD`` copies the active generation over
every shadow entry written since the last flip or discard. The copy takes
the same time as copy-forward, during which ``STATUS.COPY_BUSY[p]`` is set
and indirect writes are refused with status ``BUSY``.

9. Demand
=========

9.1 Records in use
------------------

For each T-CONT and each record kind, build ``k`` uses the newest record of
that kind accepted with a stamp before ``k``. The newest record is the one
accepted last, whatever its frame. A record is new at the first build that
uses it. Records of a kind that the T-CONT's ``reporting`` bit does not
select are ignored. Such a record is no longer new after the build that
finds it.

9.2 Reporting T-CONTs
---------------------

Each T-CONT keeps a report ``(occ, r)``, an accumulator ``acc`` and a move
mark ``m`` (section 9.4). In build ``k``, when the occupancy report in use
is new:

* if the move mark is held and ``r < m``, it is stale and is ignored, and
  the report held is unchanged;
* if ``r < k - 4`` it is stale, and the T-CONT holds no valid report;
* otherwise the report becomes ``(occ, r)`` and
  ``acc = G(r+1) + ... + G(k)``.

A stale report is counted and raises interrupt cause ``STALE``. When the
report in use is not new, or is stale under the move mark, ``acc`` grows by
``G(k)``. The demand is ``max(0, occ - acc)`` for a valid report and zero
otherwise. ``acc`` and ``occ`` saturate at 2^24 - 1.

9.3 Non-reporting T-CONTs
-------------------------

Each non-reporting T-CONT keeps an estimate ``est``, zero after reset. In
build ``k``, when the received-word count ``(u, r)`` in use is new:

* if ``r < k - 3``, or the move mark is held and ``r < m``, it is stale
  and counted as in 9.2;
* else if ``G(r)`` is zero it is ignored;
* else if ``u >= G(r)`` then ``est = min(u + floor(u / 2) + 16, 65535)``;
* else ``est = u``.

The demand of a non-reporting T-CONT is ``est``.

9.4 Moves and disabled T-CONTs
------------------------------

Every T-CONT records its ONU at every visit, and its tenant and weights only
at a visit that leaves surplus demand (section 10.4). A T-CONT that is
disabled, holds a region or has no surplus demand therefore keeps the tenant
and weights it last ran with. Build ``k`` compares them with the active
entry. A T-CONT whose ONU differs has moved. Its report becomes invalid,
``acc`` and ``est`` become zero and it takes the move mark ``m = k + 1``. A
T-CONT that is disabled gets the same treatment in every build in which it
is disabled. A move mark is dropped in the first build ``k`` with
``m < k - 4``, because every report it would reject is then rejected by the
history rule as well, and no T-CONT holds a move mark after reset. The move
rules of 9.2 and 9.3 are applied after this treatment, so a report of the
build's own frame or earlier is stale in the build that finds the move. The
comparison is with the recorded values, so it does not depend on when
copy-forward runs.

9.5 Grant age
-------------

Each T-CONT keeps ``age``, zero after reset. In build ``k``, ``age`` becomes
zero if ``G(k)`` is above zero and otherwise grows by one, saturating at 255.

10. The pass
============

Build ``k`` visits every T-CONT of the port once. It visits them in the
order ``s, s+1, ..., 1023, 0, ..., s-1``, where ``s`` is zero after reset and
becomes, after a build that granted a poll, the index after the last T-CONT
polled in that build. For the T-CONT visited it does the steps below in
order. Let ``T`` be the T-CONT, ``t`` its tenant, and ``D`` its demand from
section 9.

10.1 Buckets
------------

``T`` keeps an assured bucket ``BA``, a non-assured bucket ``BN`` and a
best-effort bucket ``BB``, all zero after reset, and the values ``GP``
(planned words) and ``NP`` (non-assured offer) from the previous build.

1. Charge. With ``S = max(0, G(k) - GP)`` and ``n = min(S, NP)``,
   ``BN = BN - n`` and ``BB = max(0, BB - (S - n))``.
2. Refill. ``BA = min(BA + assured, DA)`` with ``DA = max(assured, 16)`` when
   ``assured`` is above zero and zero otherwise.
   ``BN = min(BN + nonassured, 2 * nonassured)``,
   ``BB = min(BB + besteffort, 2 * besteffort)``.

A T-CONT that is disabled or whose tenant is disabled has all three buckets,
``GP`` and ``NP`` set to zero instead, gets no grant in the frame, and is
removed from the scheduler. Steps 10.2 to 10.5 are skipped for it.

10.2 Region service
-------------------

If ``T`` holds a region in frame ``k+1`` (section 11), it gets nothing else
in that frame. ``GP`` is the region's words and ``NP`` is zero, the T-CONT
is removed from the scheduler, and steps 10.3 to 10.5 are skipped.

10.3 Guaranteed grant
---------------------

``a = min(BA, D)``, and ``a = 0`` if that is below ``MIN_GRANT``.
``BA = BA - a``. The guaranteed grant is ``g = fixed + a``.

A poll is due when ``g`` is zero, the surplus demand of 10.4 is zero, and
``age >= poll_interval``. A due poll is granted, making ``g = MIN_GRANT``,
while fewer than ``poll_budget`` polls have been granted in this build, and
otherwise waits.

When ``g`` is above zero the T-CONT gets an allocation of ``g`` words in the
frame (section 14), and ``g`` counts against its tenant's minimum rate.

10.4 Surplus demand
-------------------

``rest = D - a``. ``NA = min(rest, BN)``, ``BE = min(rest - NA, BB)``. The
surplus demand is ``NA + BE`` if that is at least ``MIN_GRANT`` and zero
otherwise, in which case ``NA`` and ``BE`` are set to zero. ``GP = g`` and
``NP = NA``.

10.5 Scheduler update
---------------------

The T-CONT scheduler is updated as in section 13.4.

11. Reserved regions
====================

11.1 Placements
---------------

An enabled placement is due in frame ``f`` when the low ``period_log`` bits
of ``f`` equal the low ``period_log`` bits of ``phase``. At the boundary of
build ``k`` each enabled placement due in frame ``k+1`` whose T-CONT is
enabled with an enabled tenant gives a region:

* a fixed placement gives a region of ``words`` words;
* a cooperative placement gives a region of ``h`` words when a timely hint
  of ``h`` words is held for it and frame ``k+1``, and no region otherwise.

The region occupies ``[start - H, start + words)``, where ``H`` is the
overhead of the profile of the T-CONT's ONU and ``words`` the region's words.
It appears in the map as one grant record at ``start`` with ``first`` set.
Its words count in the T-CONT's grant history and statistics.

11.2 Hints
----------

A timely hint for frame ``f`` is used by build ``f - 1`` and then discarded.
A timely hint for frame ``k+1`` has a stamp of ``k - 1`` or earlier, so it
was accepted before the sync that starts build ``k``.

11.3 Quiet windows
------------------

The host requests a quiet window for a port with ``QW_FRAME``, ``QW_PARAM``
and a ``CMD`` write with operation ``QUIET``. The request takes ``QW_FRAME``
and ``QW_PARAM`` as they stand at the ``CMD`` write. One request per port
can be pending. A further ``QUIET`` for that port is refused with status
``BUSY`` unless its length is zero, and a ``QUIET`` of length zero cancels
the pending request.

Build ``k`` considers a pending request whose frame is ``k+1`` or earlier.
The gaps of the frame are the word ranges between consecutive regions and
between the frame edges and the regions. The window is placed when:

* the largest gap is at least the window length, and
* the capacity ``C0`` of section 12 is at least ``length + HMAX + 31``.

A placed window starts at the first word of the largest gap (the earliest
of equal gaps). It appears in the map as one quiet-window record, the
request is no longer pending, and interrupt cause ``QUIET_PLACED`` is raised.
Otherwise the request stays pending for the next build, the deferral is
counted and interrupt cause ``QUIET_DEFERRED`` is raised. No fixed or
assured word is ever cut for a window.

12. Capacity and allocation budget
==================================

After the pass, let ``RN`` be the number of regions from placements and
hints, ``RW`` the sum of their lengths including overhead, ``GN`` the number
of guaranteed allocations (polls included), ``GW`` their words and ``OW``
the sum of the overheads of the ONUs that hold a guaranteed allocation. Then

``C0 = FRAME_WORDS - RW - RN * (HMAX + 31) - GW - OW``

``B0 = MAX_RECORDS - GN - 2 * RN``

A placed quiet window of length ``L`` takes ``L + HMAX + 31`` from the
capacity and 2 from the budget. The results are the capacity ``C`` and the
allocation budget ``B`` at the start of the surplus phase.

13. Surplus scheduling
======================

13.1 Tag arithmetic
-------------------

Tags are 32-bit unsigned numbers with 12 fraction bits. One tag unit is
1/4,096 word at weight one. Addition wraps. Tag ``a`` is at or before tag
``b``, written ``a <= b``, when ``(b - a) mod 2^32`` is below 2^31, and
``a`` is before ``b`` when ``a <= b`` and the two differ. ``max`` and
``min`` of tags use this order, and ``max`` returns the first argument when
the two are equal.

The reciprocal table holds, for ``n`` from 1 to 1,023,
``RECIP(n) = floor((2^20 + floor(n / 2)) / n)`` in 21 bits. The increment
for ``q`` words at a total weight ``W`` is

``INC(q, W) = (q * RECIP(W >> e)) >> (8 + e)``

where ``e`` is the number of bits of ``W`` above ten
(``e = max(0, bitlength(W) - 10)``) and ``INC(q, 0) = 0``.

Weights in the tables are stored minus one, and every weight below is the
stored value plus one.

13.2 Tenant level
-----------------

The port keeps a virtual time ``V``. Each tenant ``t`` keeps a start tag
``S[t]``, a charge remainder ``r[t]`` below ``w[t]`` and, for the current
frame, max-rate tokens ``K[t]``, the minimum rate left ``MIN[t]`` and a
sit-out flag. Its finish tag is ``F[t] = S[t] + INC(l, w[t])``, where
``w[t]`` is the tenant's weight. ``D`` is the dispatch limit of the port,

``D = min(grain, max(32, floor((max_alloc + HMAX) / 2) - 15))``

and ``l`` is the first dispatch of a round of ``max_alloc`` words, which is
``max_alloc`` when ``D + 15 >= max_alloc`` and ``D`` otherwise. A round
that ``D`` would leave with a rest of 1 to 15 words is taken in one
dispatch (section 13.5, step 4), so ``l`` counts it whole. The limit keeps
two dispatches within the tenant lag bound of section 20 wherever a
dispatch of 32 words allows it. ``D`` and ``l`` are formed from
the active generation at the boundary of each build, and ``F[t]`` is formed
again from ``S[t]`` for every tenant at that boundary, so a commit that
changes ``grain``, ``max_alloc`` or the overhead of a burst profile moves
every finish tag at its flip and no earlier. Tenant tags, remainders and
``V`` are zero after reset.

At the boundary of each build, before the pass:

* a tenant newly enabled by the flip gets ``S[t] = V`` and ``r[t] = 0``;
* a tenant without backlogged T-CONTs, or whose ``K[t]`` as the previous
  build left it is below 16, gets ``S[t] = V`` and ``r[t] = 0`` when
  ``S[t]`` is before ``V``, and keeps both otherwise;
* a tenant whose weight after the flip differs from its weight before it
  gets ``r[t] = 0``, so that ``r[t]`` stays below ``w[t]``, and a tenant
  whose entry the commit wrote with the same weight keeps ``r[t]``;
* ``K[t] = max_rate`` and the sit-out flag is cleared.

After the pass, ``MIN[t] = max(0, min_rate - g_t)``, where ``g_t`` is the sum
of the guaranteed grants of the tenant's T-CONTs in this build.

A tenant is backlogged when it has a current T-CONT, a next T-CONT or any
T-CONT in its calendars (section 13.3). The candidates are the enabled
tenants that are backlogged, have ``K[t] >= 16`` and are not sitting out.
``WC`` is the sum of the weights of the candidates.

13.3 T-CONT level
-----------------

Each tenant keeps a tenant virtual time ``v[t]``, the total weight ``W[t]``
of its backlogged T-CONTs, a current T-CONT with its round, a next T-CONT,
and two calendars: the ready calendar ordered by finish tag and the wait
calendar ordered by start tag. Each T-CONT ``i`` keeps a start tag ``s[i]``,
a finish tag ``f[i]``, and its non-assured and best-effort surplus ``na[i]``
and ``be[i]``. All are zero after reset.

The weight of ``i`` for a round is ``weight_na`` when ``na[i]`` is above
zero and ``weight_be`` otherwise, written ``wc[i]``. Its round length is
``L[i] = min(max_alloc, na[i] + be[i])``, or ``na[i] + be[i]`` when that
would leave less than 16 words.

A T-CONT is inserted into its tenant's ready calendar with key ``f[i]`` when
``s[i] <= v[t]``, and into the wait calendar with key ``s[i]`` otherwise.

Calendar. Each calendar has a base ``cb``, a multiple of 2^16, 64 buckets,
a late list and an overflow list. The buckets hold only keys in the span of
``cb``, which is the aligned range of 2^22 units that holds it (keys ``x``
with ``x >> 22 = cb >> 22``), and the horizon is the end of that span.
Bucket ``b`` holds the keys of its span with ``(x >> 16) mod 64 = b``. The
overflow list holds every key past the horizon and is kept in order of span
and block, as 32 span lists and 16 block lists. The block of ``cb`` is the
aligned range of 2^27 units that holds it. Span list ``s`` holds the keys
of that block with ``(x >> 22) mod 32 = s``, and block list ``k`` holds the
keys of later blocks with ``(x >> 27) mod 16 = k``. Every list keeps its
entries in the order in which they were filed.

A key ``x`` is filed into a calendar that is not empty as given below, where
``x`` is before ``cb`` when ``x - cb``, taken as a signed number, is below
zero. The first rule that applies is used.

1. ``x`` is before ``cb``: the end of the late list.
2. ``x >> 22 = cb >> 22``: the end of bucket ``(x >> 16) mod 64``.
3. ``x >> 27 = cb >> 27``: the end of span list ``(x >> 22) mod 32``.
4. Otherwise: the end of block list ``(x >> 27) mod 16``.

An insertion into an empty calendar first sets ``cb`` to ``x`` with the low
16 bits cleared, so its entry goes to a bucket. The T-CONTs that a surplus
phase took out of a ready calendar and gives back unserved at its end
(section 13.5) are the exception. Each is put at the head of the late list
of its ready calendar whatever its key, and one put into an empty calendar
sets ``cb`` first as above.

The first entry of a calendar is the head of the late list when that list
is not empty, and then ``cb`` does not move. Otherwise, when the first entry
is looked up and the bucket of ``cb`` is empty, ``cb`` moves by the first
of the rules below that applies, and the lookup repeats until the bucket of
``cb`` is occupied or the calendar is empty.

1. Some bucket is occupied. ``cb`` moves to the base of the first occupied
   bucket counting up from the bucket of ``cb``. No bucket below that of
   ``cb`` is ever occupied, so the move stays within the span.
2. A span list is occupied. ``cb`` moves to the start of the span of the
   first occupied span list ``s``, ``(cb >> 27) * 2^27 + s * 2^22``, and
   that span list is walked. No span list at or below that of ``cb`` is
   ever occupied, so the move is forward within the block.
3. Otherwise, with ``B = cb >> 27``, ``cb`` moves to the start of block
   ``B + j``, ``(B + j) * 2^27`` taken modulo 2^32, for the least ``j`` from
   1 to 16 whose block list ``(B + j) mod 16`` is occupied, and that block
   list is walked. The block list of ``cb``'s own index is thus searched
   last, and it can hold only keys of block ``B + 16``.

A walk takes every entry off the walked list, in list order, and files it
as an insertion would file it against the new ``cb``. Every entry of a
walked span list goes to a bucket, and every entry of a walked block list to
a bucket or a span list, so no entry stays in the walked list and none goes
to the late list. When the lookup ends, the first entry is the head of the
bucket of ``cb``. The base of bucket ``b`` is ``(cb >> 22) * 2^22 + b * 2^16``. Removal takes
an entry out of its list and never moves ``cb``.

The late list holds the entries whose keys fell behind the base and the
T-CONTs that a phase gave back unserved. Both are owed service, so they come
before every bucket. Entries filed at the end of the list are taken first
filed first, and those put at its head come before them. A key is never
``2^31`` from ``cb`` or more, because tags stay within the range of section
20.

Selection. Selecting a T-CONT for tenant ``t`` is done as follows:

1. While the wait calendar is not empty and the key of its first entry is
   at or before ``v[t]``, its first entry moves to the ready calendar with
   key ``f[i]``.
2. If the tenant has no current T-CONT, the ready calendar is empty and
   the wait calendar is not, ``v[t]`` becomes the larger of ``v[t]`` and
   the key of the first entry of the wait calendar, and step 1 is repeated.
   A tenant with a current T-CONT skips this step.
3. The first entry of the ready calendar is removed and selected. If the
   ready calendar is empty, no T-CONT is selected.

Budget reserve. When the surplus phase starts, every candidate tenant none
of whose calendar T-CONTs holds an allocation in this frame is marked as
needy. A tenant keeps its mark until it reserves an allocation (step 4
below), also when it stops being a candidate, and every mark is cleared when
the phase ends. With ``N`` the number of marked tenants, the budget that a
take of tenant ``t`` may use is

``Bt = B`` when ``t`` is marked, and ``Bt = max(0, B - N)`` otherwise.

Taking a T-CONT. When tenant ``t`` has no current T-CONT, a T-CONT is taken
by the steps below.

1. If ``Bt`` is zero, the tenant has no next T-CONT that holds an allocation
   in this frame, and no T-CONT in its calendars holds one, the tenant sits
   out for the rest of the phase. Its next T-CONT, if it has one, stays its
   next T-CONT.
2. The tenant's next T-CONT is taken if it has one, which clears the next
   T-CONT, and otherwise one is selected. If none is found, the tenant sits
   out for the rest of the phase.
3. If the T-CONT has no allocation in this frame and ``Bt`` is zero, it is
   set aside for the rest of the phase and the take starts again at step 1.
   A T-CONT set aside is in no calendar, so its ``wc[i]`` leaves ``W[t]``
   until it is filed again at the end of the phase.
4. If it has no allocation and ``Bt`` is above zero, ``B`` falls by one,
   which reserves its allocation, and the tenant's mark is cleared. The
   T-CONT becomes current.

A T-CONT holds an allocation in this frame when the pass gave it a
guaranteed allocation (a poll included) or a surplus dispatch gave it words.
A reserved allocation that receives no words is not returned to ``B``.

The reserve changes ``B - N`` only through the takes of unmarked tenants,
because a marked tenant's reservation lowers ``B`` and ``N`` together, and
an unmarked tenant reserves only while ``B - N`` is at least one. When the
marks at the start of the phase are no more than ``B``, ``B`` therefore stays
at or above ``N`` to the end of the phase, and a marked tenant never finds
``Bt`` zero. When they are more than ``B``, some marked tenants find it zero
and sit out by step 1. The reserve holds one allocation for each needy
tenant once in a phase. A tenant that loses its last T-CONT with an
allocation during the phase, a needy tenant whose reserved T-CONT runs out
of demand among them, is not marked again and uses ``max(0, B - N)``, so
it can also sit out by step 1. A sit-out by step 1 of a tenant that still
has a next T-CONT or a T-CONT in its calendars sets ``BUDGET_SHORT`` in
``PORT_FLAGS`` (section 16), and the tenant lag bound of section 20 is not
given for such a build. A sit-out of a tenant with no T-CONT left sets
nothing, because the tenant is no longer backlogged. The admission check
does not count tenants (section 8.2).

Step 1 keeps a tenant whose T-CONTs can no longer receive words from setting
each of them aside. Its calendar entries stay where they are, and it raises
no ``v[t]``. The T-CONTs that it set aside before step 1 applied and the
next T-CONT that it keeps are put back at the end of the phase at the head
of the late list of its ready calendar (section 13.5), ahead of every entry
that stayed and in the order in which they were taken out.

Rounds. When a T-CONT becomes current, or continues as current, its round
is ``R = L[i]`` at weight ``wr = wc[i]`` with ``served = 0``. Then, if the
tenant has no next T-CONT, one is selected as its next T-CONT.

End of a round. ``f[i] = s[i] + INC(served, wr)``. If ``na[i] + be[i]`` is
below 16, the T-CONT leaves the scheduler, ``W[t]`` falls by ``wr`` and the
tenant has no current T-CONT. Otherwise ``s[i] = f[i]``,
``f[i] = s[i] + INC(L[i], wc[i])`` and ``W[t]`` changes by
``wc[i] - wr``. Then, if ``s[i] <= v[t]`` and either the tenant has no next
T-CONT or ``f[i]`` is before the next T-CONT's ``f``, the T-CONT continues as
current with a new round. Otherwise it is inserted and the tenant has no
current T-CONT.

A T-CONT that stays backlogged therefore starts each round at the finish tag
of the one before. Words it is owed because it was selected late stay owed,
and words it took early stay charged, so the errors of selection do not add
up over a run.

When the tenant has no current T-CONT after a round ends, one is taken at
once. The next T-CONT is thus chosen one round ahead, which keeps the
calendar selection off the dispatch loop, and a T-CONT that became eligible
during a round is served at most one round late, behind the T-CONTs in the
late list of its ready calendar.

13.4 Pass updates
-----------------

In step 10.5 of the pass, with ``NA`` and ``BE`` from 10.4:

1. ``na[i] = NA`` and ``be[i] = BE``.
2. If the surplus demand is above zero and the tenant differs from the
   recorded one, the T-CONT is removed from the old tenant's calendar if it
   is in one, ``s[i] = v[new tenant]``, ``f[i] = s[i] + INC(L[i], wc[i])``
   and it is inserted in the new tenant's calendar.
3. Otherwise, a T-CONT in a calendar is removed if the surplus demand is
   zero. Else if a weight differs from the recorded one, it is removed,
   ``f[i] = s[i] + INC(L[i], wc[i])`` and it is inserted again. Else it
   stays where it is with its tags.
4. Otherwise, for a T-CONT in no calendar with surplus demand above zero,
   ``s[i] = max(f[i], v[t])``, ``f[i] = s[i] + INC(L[i], wc[i])``, and it is
   inserted.
5. A T-CONT in a calendar after these steps is held inside a window around
   ``v[t]`` of ``d = INC(FRAME_WORDS, wc[i])``. If ``s[i]`` is before
   ``v[t] - d`` it becomes ``v[t] - d``, and if it is after ``v[t] + d`` it
   becomes ``v[t] + d``. A T-CONT whose ``s[i]`` changes gets
   ``f[i] = s[i] + INC(L[i], wc[i])`` and is removed and inserted again.
6. A T-CONT in no calendar after these steps gets ``f[i] = max(f[i], v[t])``
   with the tenant it is recorded under.

When step 3 or step 5 removes a T-CONT that is in a late list and inserts
it again into the same calendar of the same tenant, it keeps its place in
that late list instead. A commit that changes weights in every frame
therefore cannot keep an owed T-CONT from the head of the list.

A T-CONT removed from the scheduler by 10.1 or 10.2 also gets
``f[i] = max(f[i], v[t])`` with the tenant it is recorded under, so that no
idle tag falls out of range while it is away.

The window of step 5 bounds the debt and the credit that a T-CONT can bring
back. It applies to a T-CONT set aside in the previous surplus phase, which
returned to its calendar with its tags unchanged, and to one inserted by
step 2 or step 4 after being idle. It also bounds the debt that the rounding
of ``v[t]`` (section 20) can build up in a T-CONT that stays backlogged. A
T-CONT is moved by the window only when it is owed, or has taken ahead, more
than a frame of words at its weight. The window costs two tag comparisons
per visit, and a removal and an insertion in a calendar when it moves a tag.

``W[t]`` always equals the sum of ``wc[i]`` over the T-CONTs of ``t`` that
are in a calendar, current or next.

13.5 Dispatch
-------------

The surplus phase repeats the steps below until it ends. It ends when the
capacity ``C`` is below ``16 + HMAX`` or there is no candidate.

1. ``V = max(V, min of S[t] over the candidates)``.
2. If a candidate has ``MIN[t]`` above zero, the winner is the one of those
   with the smallest ``F[t]``. Otherwise the winner is the candidate with
   ``S[t] <= V`` and the smallest ``F[t]``. Ties go to the lower tenant
   index.
3. If the winner has no current T-CONT, one is made current (13.3). If none
   can be, the tenant sits out and the step ends.
4. Let ``i`` be the current T-CONT and ``H`` the overhead of its ONU's
   profile if the ONU holds no allocation in this frame yet, else zero.
   ``q0 = min(D, R, K[t], C - H)``. If ``R - q0`` is from 1 to 15, the
   dispatch takes ``q = R`` when ``K[t] >= R`` and ``C - H >= R``, and
   otherwise takes ``q = q0`` and ends the round. Otherwise ``q = q0``.
5. If ``i`` has no allocation in the frame, it gets the one reserved for
   it. If its ONU held no allocation, ``C`` falls by ``H``. The allocation
   grows by ``q``, and ``C``, ``K[t]`` and ``R`` fall by ``q``.
   ``MIN[t] = max(0, MIN[t] - q)``. ``served`` grows by ``q``.
   ``na[i]`` falls by ``min(q, na[i])`` and ``be[i]`` by the rest.
6. With ``n = 4,096 * q + r[t]``, ``S[t] = S[t] + floor(n / w[t])`` and
   ``r[t] = n mod w[t]``. If the winner came from the minimum-rate rule and
   ``V + INC(max_alloc, w[t])`` is before the new ``S[t]``, ``S[t]`` becomes
   that value and ``r[t] = 0``. When the two are equal, ``S[t]`` and
   ``r[t]`` are kept.
   ``v[t] = v[t] + INC(q, W[t])``. ``V = V + INC(q, WC)``, with ``WC`` as it
   stood in step 1.
7. If ``R`` is zero or step 4 ended the round, the round ends.

At the end of the phase every tenant's current T-CONT whose round received
words ends its round, and is inserted when 16 words or more remain. The
other T-CONTs that the phase took out of the tenant's ready calendar are
then put back unserved, each with its tags unchanged, at the head of the
late list of that calendar (section 13.3). They are put there one at a
time, the next T-CONT first, then the current T-CONT if its round received
no words, then every T-CONT set aside, from the last set aside to the
first. A T-CONT put into an empty calendar sets ``cb`` first. Each
set-aside T-CONT adds its ``wc[i]`` back to ``W[t]``.

The late list then begins with the set-aside T-CONTs in the order in which
they were set aside, followed by the current and the next T-CONT. This is
the order in which the phase took them out of the calendar, ahead of every
entry that stayed, so they come first in the next phase in that order
unless a pass update moves them (section 13.4). A reserved allocation that
received no words gives no record.
A T-CONT can hold at most one allocation in a frame, and its guaranteed and
surplus words merge into it.

14. Packing
===========

The allocations of a frame are grouped by ONU. Within an ONU they are kept
in the order in which they were created. The pass creates allocations in
visit order, and the surplus phase creates them in dispatch order. ONUs are
packed in ascending index, each as one burst when no region is in the way.

The packer keeps a cursor, starting at word 0, and the regions (placements,
hints and a quiet window) in ascending start order. For each ONU with
allocations, with ``H`` its profile's overhead and ``rs`` the start of the
next region at or after the cursor (``FRAME_WORDS`` if none):

1. If ``H`` plus the words of the remaining allocations fit in
   ``rs - cursor``, the burst is placed with its overhead first and the
   allocations back to back after it. The cursor moves to the end of the
   burst.
2. Otherwise allocations are placed after the overhead while whole ones
   fit. For the first that does not fit, with ``room`` the words left before
   ``rs`` and ``a`` its size, ``p = min(room, a - 16)``. If ``p >= 16`` the
   allocation is split into ``p`` words, placed now, and ``a - p`` words,
   which stay first in the remaining list. If nothing was placed, no
   overhead is placed either. The region's record is emitted, the cursor
   moves to the region's end, and the remaining allocations of the ONU form
   a new burst with its own overhead, starting again at step 1.

Regions left after the last ONU are emitted in order. Every allocation piece
gives one grant record. Its ``start`` is its first payload word, and
``first`` is set on the first piece of each burst. No burst ends after word
``FRAME_WORDS - 1``.

15. Statistics
==============

Each port keeps the live counters below. Every counter wraps, a tenant
counter at 32 bits and each field of the port row at its own width. At each
accepted commit the live counters of the port are copied into its snapshot.
Both are read through the indirect tables of section 17.

The counters of each tenant (index 0 to 15) are listed below.

=======  ===================  ===============================================
Word     Counter              Counts
=======  ===================  ===============================================
DATA0    granted_words        words of every grant record of its T-CONTs
DATA1    surplus_words        words given by surplus dispatches
DATA2    unmet_words          surplus demand at the pass less surplus words
DATA3    starved_frames       frames with surplus demand and no surplus word
=======  ===================  ===============================================

The counters of the port (index 16) are listed below.

=======  =======  ===================  ======================================
Word     Bits     Counter              Counts
=======  =======  ===================  ======================================
DATA0    31:0     frames               builds started
DATA1    15:0     overruns             overruns
DATA1    31:16    late_hints           late hints
DATA2    15:0     dropped              dropped report records and hints
DATA2    31:16    stale                stale reports and counts
DATA3    7:0      commits_accepted     accepted commits
DATA3    15:8     commits_rejected     rejected commits
DATA3    23:16    quiet_deferred       deferred quiet windows
DATA3    31:24    quiet_placed         placed quiet windows
=======  =======  ===================  ======================================

The counts of a build are made by the end of its surplus phase, and the
count of a grant record in ``granted_words`` when the record is queued. A
live read includes every count made 140 cycles or more before its
``IND_CMD`` write, and may include later ones. The copy of the snapshot is
complete 400 cycles after the sync of the accepted commit, and a read during
the copy may return the old or the new value of each word.

The snapshot of a commit accepted at sync ``k`` holds exactly the counts
made before that sync:

* the grant records queued for the maps of the builds before ``k``, and the
  surplus, stale and quiet-window counts of those builds;
* the drops and late hints of the report records and hints transferred up
  to and including the cycle of the sync (section 4.2);
* the builds, overruns and commits of the earlier syncs.

The build started by sync ``k``, an overrun at sync ``k`` and the accepted
commit itself are not included. When an overrun at sync ``k`` cuts build
``k-1`` before its surplus phase has ended, which counts of that build the
snapshot holds is not specified.

A build cut by an overrun counts as follows. It counts in ``frames`` and its
overrun in ``overruns``. Its visits count their stale reports and counts, and
the records it queued count in ``granted_words``. A build cut in the
boundary, pass or capacity phase adds no ``surplus_words``, ``unmet_words``
or ``starved_frames``. A build cut in the surplus phase after at least one
take or dispatch adds them as at the end of an uncut phase, with the surplus
demand of its whole pass and the words of the dispatches it made. Whether a
build cut in the surplus phase with ``TAKES`` and ``DISPATCHES`` both zero
adds them is not specified. A build cut in the packing phase adds them in
full.

16. Registers
=============

The register map is given in the table below. Addresses are byte offsets.
An access to an address not listed completes with ``SLVERR`` and has no
effect. A write to a read-only register completes with ``OKAY`` and has no
effect. Write-only registers read as zero.

=========  ===============  ======  ===========================================
Offset     Name             Access  Description
=========  ===============  ======  ===========================================
0x000      ID               RO      ``0x43434401``
0x004      CAPS             RO      ports 7:0, tenants 15:8, T-CONTs 31:16
0x008      STATUS           RO      see below
0x00C      IRQ_STATUS       RW1C    interrupt causes, sticky
0x010      IRQ_ENABLE       RW      interrupt enables, reset 0
0x014      CMD              WO      port 2:0, operation 5:4
0x018      CMD_RESULT       RO      result code of the last ``CMD`` write
0x020      IND_ADDR         RW      indirect address, see section 17
0x024      IND_CMD          WO      1 read, 2 write
0x028      IND_STATUS       RO      result code of the last indirect access
0x030      IND_DATA0        RW      indirect data word 0
0x034      IND_DATA1        RW      indirect data word 1
0x038      IND_DATA2        RW      indirect data word 2
0x03C      IND_DATA3        RW      indirect data word 3
0x040      QW_FRAME         RW      quiet window frame 15:0
0x044      QW_PARAM         RW      length 15:0, Alloc-ID 29:16
0x100+16p  PORT_FRAME(p)    RO      frame count of port ``p``
0x104+16p  PORT_BUILD(p)    RO      cycles of the last finished map
0x108+16p  PORT_FLAGS(p)    RO      see below
0x10C+16p  PORT_CUT(p)      RO      the last overrun of port ``p``, see below
=========  ===============  ======  ===========================================

``STATUS`` holds ``INIT_DONE`` in bit 0, ``COMMIT_PENDING[7:0]`` in bits
15:8, ``COPY_BUSY[7:0]`` in bits 23:16 and ``QUIET_PENDING[7:0]`` in bits
31:24.

``PORT_FLAGS`` holds ``LAST_ACCEPTED`` in bit 0, ``LAST_REJECTED`` in bit 1,
``QUIET_DEFERRED`` in bit 2 (the last decision deferred the window),
``OVERRUN`` in bit 3 (the last build ended in an overrun) and
``BUDGET_SHORT`` in bit 4. Each commit decision sets one of
``LAST_ACCEPTED`` and ``LAST_REJECTED`` and clears the other.
``BUDGET_SHORT`` is written when a surplus phase ends, and is set when a
tenant that still had a next T-CONT or a T-CONT in its calendars sat out in
that phase by step 1 of a take (section 13.3). Its value after a surplus
phase cut by an overrun is not specified. It raises no interrupt.

``PORT_CUT`` gives the phase and the counts of the build that the last
overrun of the port cut (section 4.4). It is zero after reset, is written
five cycles after the sync of each overrun of its port, and holds until the
next one. A read that meets the write returns the old value. The OVERRUN
cause of that overrun is raised after the write, and ``PORT_FLAGS.OVERRUN``
is set in the cycle after the sync, before it. A count of a phase that the
cut build did not reach is zero, so a cut in the boundary phase gives zero
counts, and a cut in the pass or capacity phase gives zero ``TAKES`` and
``DISPATCHES``. A phase whose work ends in the cycle of the sync counts as
ended, and the cut is reported in the phase after it. Its fields are listed
below.

=======  ==============  ====================================================
Bits     Field           Value
=======  ==============  ====================================================
2:0      ``PHASE``       0 no overrun since reset, 1 ``BOUNDARY``, 2 ``PASS``,
                         3 ``CAPACITY``, 4 ``SURPLUS``, 5 ``PACKING``
3        ``DECIDED``     the cut build had made its commit decision, always
                         set for a cut after the boundary phase
14:4     ``VISITS``      pass visits made, 0 to 1,024
19:15    ``TAKES``       takes in step 3 of section 13.5, 0 to 16
31:20    ``DISPATCHES``  surplus dispatches made, 0 to 2,430
=======  ==============  ====================================================

A tenant takes in step 3 at most once in a phase, because after that take it
has a current T-CONT until it sits out. Every dispatch grants 16 words or
more, so a phase makes at most ``FRAME_WORDS / 16`` dispatches.

The operations of ``CMD`` are 1 ``COMMIT``, 2 ``DISCARD`` and 3 ``QUIET``.
Other values are refused with ``BAD_VALUE``.

The interrupt causes are listed below. A cause is raised within 64 cycles of
its event. ``irq`` is high in the cycle after any bit of
``IRQ_STATUS & IRQ_ENABLE`` is set, and low in the cycle after none is.

=====  ==================  =================================================
Bit    Cause               Raised when
=====  ==================  =================================================
0      INIT_DONE           the initialization sweep has ended
1      OVERRUN             a port overran
2      COMMIT_DONE         a commit was accepted
3      COMMIT_REJECTED     a commit was rejected
4      DROPPED             a report record or hint was dropped
5      STALE               a stale report or count was used
6      LATE_HINT           a late hint arrived
7      QUIET_PLACED        a quiet window was placed
8      QUIET_DEFERRED      a quiet window was deferred
9      REFUSED             an indirect access or command was refused
=====  ==================  =================================================

17. Indirect access
===================

``IND_ADDR`` selects an entry. It holds the index in bits 9:0, the port in
bits 14:12, the table in bits 19:16 and, for reads of configuration tables,
the generation in bit 24 (0 shadow, 1 active). A write of 1 to
``IND_CMD`` reads the entry into ``IND_DATA0`` to ``IND_DATA3``. A write of
2 writes ``IND_DATA0`` to ``IND_DATA3`` into the shadow entry. Bits 1:0 of
``IND_CMD`` give the operation and the other bits are ignored, and 0 and 3
are refused with ``BAD_VALUE`` before any other code. The write response of
``IND_CMD`` is given when the access is done, which takes at most 64 cycles,
and ``IND_STATUS`` then holds its result code.

The tables are 0 to 5 as in section 7, 8 for the live statistics and 9 for
the statistics snapshot (index 0 to 16, read only). The result codes of an
access are listed below.

======  ==============  =====================================================
Code    Name            Meaning
======  ==============  =====================================================
0       OK              done
1       BUSY            initialization, commit or copy-forward in progress
2       BAD_TABLE       no such table, or a write to a read-only table
3       BAD_INDEX       index outside the table
4       BAD_VALUE       field outside its range
======  ==============  =====================================================

A refused access changes nothing and raises interrupt cause ``REFUSED``.
When several codes apply, the first in the order ``BUSY``, ``BAD_TABLE``,
``BAD_INDEX``, ``BAD_VALUE`` is given. A ``CMD`` write with an unknown
operation gets ``BAD_VALUE`` before any other code.
``CMD_RESULT`` uses the same codes.

18. Errors
==========

Every error is counted, sets a sticky cause in ``IRQ_STATUS`` and can raise
the interrupt. The table below gives the action taken on each error.

=============================================  ===============================
Condition                                      Action
=============================================  ===============================
record of unknown kind, T-CONT out of range    dropped (5.1, 5.2)
record frame after its stamp                   dropped (5.1)
report older than the history or a move        stale, zero demand (9.2)
hint after its target build started            late, ordinary service (5.2)
hint too far ahead, not placed, too large      dropped (5.2)
grant stream stalled                           packer and map writer stall
sync before the previous build finished        overrun (4.4)
commit failing admission                       rejected (8.1)
indirect write during commit or copy           refused with ``BUSY`` (17)
unmapped AXI4-Lite address                     ``SLVERR`` (16)
=============================================  ===============================

19. Requests that meet
======================

The table gives the outcome wherever two requests can meet on one address or
resource.

==============================================  ==================================
Requests                                        Outcome
==============================================  ==================================
commit and sync of its port in one cycle        commit before the sync, flips now
hint and the sync starting its build            hint before the sync, timely
report and the pass visiting its T-CONT         report used by the next build
report and sync in one cycle                    report before the sync
two records of one kind, T-CONT and stamp       the later one is used
indirect write and commit of one port           bus order, write refused after
``CMD`` and ``IND_CMD`` writes                  bus order
sync during initialization                      counted, no build
register read in the first cycle after reset    answered
indirect access during initialization           refused with ``BUSY``
stream transfer in the first cycle after reset  not accepted, TREADY low
quiet request while one is pending              refused with ``BUSY``, or cancels
                                                it at length zero
statistics read during the snapshot copy        old or new value per word
``PORT_CUT`` read and its write in one cycle    old value
records of different ports on the grant stream  order free
==============================================  ==================================

20. Arithmetic bounds
=====================

Rounding. A tenant's start tag is charged exactly. The remainder ``r[t]``
carries the fraction of a unit that a division by ``w[t]`` leaves, so after
any number of dispatches ``S[t]`` has grown by the sum of ``4,096 * q / w[t]``
less ``r[t] / w[t]``, which is below one unit. A charge rounded down in every
dispatch, as ``INC`` rounds, would let a tenant whose weight divides 4,096
unevenly run ahead of the others by a fixed fraction of its words, about
0.7 words a frame for a weight-63 tenant at full load, and its lead over a
long run would pass the tenant lag bound of the requirements. The dividend
``n`` is below ``2^25``, because ``q`` is at most 4,111 words. The finish
tag ``F[t]`` uses ``INC`` and is formed again from ``S[t]``, and the clamp
of the minimum-rate rule replaces ``S[t]`` and clears ``r[t]``, so the
rounding of neither accumulates.

Tenant lag. The bound of the requirements, ``max_alloc + HMAX`` words
behind the fluid share, is derived here for a tenant ``t`` over a run of
builds in which all of the following hold:

1. ``max_alloc + HMAX`` is 94 or more;
2. every backlogged tenant is a candidate through each surplus phase, so no
   tenant's ``K[t]`` falls below 16 and no tenant sits out while it still
   has T-CONTs (a build that sets ``BUDGET_SHORT``, section 16, breaks this
   condition);
3. every ``MIN[t]`` is zero;
4. no commit changes a weight, ``grain``, ``max_alloc`` or an overhead, and
   ``t`` stays backlogged.

Let ``Q = min(D, max_alloc) + 15``, the largest dispatch (section 13.5,
step 4), which is never less than ``l``. With
exact charges, ``S[t]`` grows by exactly ``q / w[t]`` for each dispatch
of ``t``, to within the remainder of less than one unit. ``V`` grows by
``q / WC`` for every dispatch and can also move forward to the least start
tag, and ``WC`` is fixed by condition 2. The fluid share of ``t`` over the
run is ``w[t] / WC`` of the words dispatched, which is ``w[t]`` times the
growth of ``V`` less its forward moves. The lag of ``t`` at the end of the
run is therefore at most ``w[t] * (V - S[t])`` at the end plus
``w[t] * (S[t] - V)`` at the start.

The second term is the lead of ``t`` when the reference starts. A tenant is
served only with ``S[t] <= V``, after which ``S[t]`` grows by
``q / w[t]`` while ``V`` grows by ``q / WC`` and never falls, so the term is
below ``Q * (1 - w[t] / WC)``. The first term is the lag of a session that
stays backlogged under WF2Q+, at most one dispatch of ``Q`` words. That
bound is taken from the analysis of WF2Q+ and not derived again here, and
it was not checked for finish tags over ``l`` where a dispatch can differ
from ``l`` by up to 15 words. The lag is therefore below ``2 * Q`` words.

When ``floor((max_alloc + HMAX) / 2) - 15`` is 32 or more, ``D`` is at
most that value and ``2 * Q <= max_alloc + HMAX``. Otherwise ``D`` is 32,
``Q`` is 47 and ``2 * Q`` is 94, which is condition 1. At an even
``max_alloc + HMAX`` the margin is only ``Q * w[t] / WC``, and the terms
set aside below are not covered by it. The settings that
condition 1 leaves out are those with ``max_alloc + HMAX`` of 93 or less,
for example a round of 32 to 45 words with an overhead of 48. A dispatch
there is at least 32 words whenever the round allows it, because a limit
below 32 would double the dispatches at a 32-word round and overrun the
port turns of the surplus phase (Microarchitecture, section 2.1), and two
dispatches of 47 words exceed the bound. The derivation gives no bound
there. The requirements' bound stays the limit of every lag check at every
setting (Test Plan, section 2.3), and the model's lag runs measure the
margin at a round of 32 words. The model exceeds the bound at some of
these settings, for example at a round and grain of 32 words with every
overhead zero (Test Plan, section 6.3, ``model_lag_soak_r32_g32_h0``), and
the limit does not change the dispatches there.

The derivation does not cover the rounding of ``V``, which ``INC`` makes
up to one unit slow per dispatch, or a build with ``BUDGET_SHORT`` set. The reserve of section 13.3
keeps ``BUDGET_SHORT`` clear whenever the tenants marked at the start of
the phase are no more than ``B`` and no tenant loses its last T-CONT with an
allocation during the phase. A reserve that marks a tenant again is not
specified, so a needy tenant whose one reserved T-CONT carries less than its
share of a phase falls outside the derivation.

``INC`` is within 0.1% of ``q / w`` for ``w`` at most 64 and ``q`` at least
16, because the reciprocal of such a weight is within 0.003% of exact and
the truncation loses less than one unit. A T-CONT tag grows by ``INC(served, wr)`` with ``wr`` at most
64, and every round that charges words serves at least 16, so the same 0.1%
holds for each T-CONT charge.

Tenant virtual time. ``v[t]`` grows by ``INC(q, W[t])``, where ``W[t]`` can
reach 65,536 (1,024 T-CONTs at weight 64). Above 1,023 the weight loses its
``e`` low bits before the reciprocal is looked up, which makes the increment
up to 0.2% too large, and the reciprocal of ten bits is within 0.05%. The
final shift loses less than one unit per dispatch. A dispatch is at least 16
words, so the loss is less than ``W[t] / 65,536`` of the exact increment, and
``v[t]`` can run either fast or slow. Its error moves no T-CONT's share
directly, because each T-CONT is charged by its own tags. A fast ``v[t]``
makes T-CONTs eligible early, and they are still served in the order of
their finish tags. It also adds the same debt to every backlogged T-CONT,
which the window of section 13.4 bounds. A slow ``v[t]``
makes a T-CONT in the wait calendar eligible late, by less than
``W[t] / (65,536 - W[t])`` of its wait. The delay does not carry into the
next round, because a T-CONT keeps its tags and selection raises ``v[t]`` to
the first start tag when no T-CONT is eligible.

Tag range. ``V`` advances by at most ``INC(q, 1)`` per dispatch, which is
4,096 units per word, so by less than ``2^28`` in one frame. A backlogged
tenant's start tag is at most one dispatch of ``l + 15`` words and one
``max_alloc`` ahead of ``V`` after the minimum-rate clamp, and is behind
``V`` by at most the service it is owed, which WF2Q+ bounds by one such
dispatch per competing tenant.
An idle or rate-limited tenant is clamped to ``V`` at every boundary. The
pass holds the start tag of every T-CONT in a calendar within
``INC(FRAME_WORDS, wc[i])`` of its tenant's ``v[t]``, which is under ``2^28``
units, and clamps the finish tag of an idle T-CONT to ``v[t]``. In the
surplus phase that follows, ``v[t]`` advances by less than ``2^28``, and a
round starts only with ``s[i] <= v[t]`` and adds at most
``INC(38,895, 1)``, also under ``2^28``, to the tags. Every live tag
therefore stays within ``2^29`` of its virtual time, well inside half the
range of ``2^31``.

No search. A dispatch compares 16 tenant tags held in registers. Finding the
first entry of a calendar is a find-first on the occupancy of its buckets,
span lists or block lists. Every entry that a walk takes moves to a bucket
or a span list, so an entry is walked at most twice for each filing, and
the wait-to-ready moves handle each entry once per filing. Their work is
therefore bounded by the filings, although a single lookup can walk a whole
span or block list.
