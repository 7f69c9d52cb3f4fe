.. ==========================================================================
.. test_plan.rst  Changchun-DBA coverage plan and cover points
.. ==========================================================================

==============================
Changchun-DBA Test Plan
==============================

1. Verification of the block
============================

The block is checked by unit tests of each unit and by a top-level testbench
of ``ccd_top``. The top-level testbench drives the frame syncs, the report and
hint streams and the register port through bus-functional models, and a map
checker compares every grant record with the reference model written from the
Changchun-DBA Interface Specification. Every top-level test therefore checks
every map it receives, whatever else it is built to reach.

Coverage measures how much of the shipped RTL these tests exercise. It is
taken from the simulator over the whole CI test suite, unit and top-level
tests together, and it is judged by ``make coverage`` after ``make test``.
The targets are given in the table below.

=====================  ===========  ==========================================
Measure                Target       Counted over
=====================  ===========  ==========================================
Line coverage          90% or more  files of ``rtl/ccd_top.f`` and the wrappers
Branch coverage        90% or more  the same files
Cover points           every one    the points of section 4
=====================  ===========  ==========================================

The checkers under ``rtl/sva`` and the simulation models of the memory macros
are not counted. Code that no test elaborates, such as a generate branch that
no build selects, produces no coverage point and is not counted either.

2. Map checks
=============

2.1 Checks
----------

The map checker reads every port-map on the grant stream. The model of each
build is given the same syncs, reports, hints and host writes as the block,
and the checker compares each record of the map with the model's prediction.
The checks are listed in the table below. Those from guaranteed service
down are made only on maps that were not cut by an overrun, and only in the
tests that turn them on, whose traffic gives them a meaning.

=========================  ===========================  ==========================================
Check                      Made in                      Rule
=========================  ===========================  ==========================================
Model comparison           every test                   every record equals the model's record
Record rules               every test                   kinds, order, fields and frame edge of
                                                        the records, one map per build
Deadline                   every test                   map ends within ``DEADLINE`` cycles of
                                                        its sync while ``TREADY`` stayed high
Guaranteed service         most tests                   fixed words, and assured words of a
                                                        backlogged T-CONT
Fixed placements           tests with placements        fixed placement on its start word
Timely hints               tests with hints             hint granted in full at its placement
Occupancy bound            ``top_occupancy_bound``      no T-CONT above its demand bound, polls
                                                        aside
Surplus lag                ``top_full_load``,           tenant and T-CONT lag within the bounds
                           ``top_weight_raise``,        of section 2.3
                           ``top_budget16``
=========================  ===========================  ==========================================

2.2 Fluid reference
-------------------

The surplus lag is measured against a fluid two-level GPS. The words that
count at both levels are the surplus words of a T-CONT without a region,
which are its granted words less its guaranteed grant ``fixed + a``
(Changchun-DBA Interface Specification, section 10.3). A tenant's words are
the sum over its T-CONTs.

For each map the surplus words of all tenants are shared among the
backlogged tenants by tenant weight. The fluid words of each tenant are then
shared among its T-CONTs that have surplus demand, by water filling with the
rules of the T-CONT level (sections 10.4 and 13.3). A T-CONT takes its
``NA`` words at ``weight_na`` and then its ``BE`` words at ``weight_be``,
and it is never given more than ``NA + BE`` words in a frame. Fluid words
and granted words are summed per tenant and per T-CONT from the map at which
the test starts the reference, and the lag is the fluid sum less the granted
sum. A positive lag means the T-CONT is behind its share. A map whose T-CONT
shares do not add up to their tenant's fluid words, or to the tenant's
surplus demand when that is smaller, fails the check.

2.3 Lag bounds
--------------

A backlogged tenant must not lag its fluid share by more than
``max_alloc + HMAX`` words, the bound of the requirements. The
Changchun-DBA Interface Specification, section 20, derives it for runs with
``max_alloc + HMAX`` of 94 or more, in which every backlogged tenant stays a
candidate, no build sets ``BUDGET_SHORT``, every minimum rate is zero and no
commit changes a weight, ``grain``, ``max_alloc`` or an overhead. The check
applies the same limit at every setting, and a lag above it fails the test
whether or not these conditions held. The failure message names the builds
of the run that set ``BUDGET_SHORT`` and says when ``max_alloc + HMAX`` is
below 94.

A T-CONT must not lag its two-level fluid share ``F`` by more than

``max_alloc + HMAX + grain + 15 + 3 * (max_alloc + 15) + 32 * w
+ (max_alloc + 15) * W / (65,536 - W) + 0.002 * F``

words, where ``w`` is the larger of the T-CONT's two class weights and ``W``
the largest total weight ``W[t]`` of its tenant over the run. With the reset
port parameters (``max_alloc`` 1,024, ``grain`` 64) and ``HMAX`` of 48
words, a T-CONT of weight 64 in a tenant whose total weight reaches 2,560,
as in the full-load plan, has a bound of 6,358.2 words plus 0.2% of ``F``.
The terms come from the rules of the Changchun-DBA Interface Specification
as listed in the table below.

==========================  ===========================  ====================================================
Term                        Words                        Reason
==========================  ===========================  ====================================================
Tenant lag                  ``max_alloc + HMAX``         The tenant's words trail its fluid share by at most
                                                         the tenant bound. The T-CONT's part of that shortfall
                                                         is its weight ratio in the tenant, at most all of it.
Tenant lead at start        ``grain + 15``               A tenant wins only with ``S[t] <= V`` and a dispatch
                                                         is at most ``grain`` words, or 15 more when it ends a
                                                         round (13.5), so it is at most one dispatch ahead
                                                         when the reference starts.
Round in service            ``max_alloc + 15``           The T-CONT level is WF2Q+ over rounds that are not
                                                         preempted. A round is at most ``max_alloc`` words, or
                                                         15 more when the rest would be below 16 (13.3).
Look-ahead round            ``max_alloc + 15``           The next T-CONT is chosen when a round starts, so a
                                                         T-CONT that becomes eligible during a round is served
                                                         at most one round late (13.3).
T-CONT lead at start        ``max_alloc + 15``           A round starts only with ``s[i] <= v[t]``, so a T-CONT
                                                         is at most one round ahead when the reference starts.
Ready calendar bucket       ``16 * w``                   Entries of a bucket of 2^16 units are taken in
                                                         insertion order, so a T-CONT whose key is at or after
                                                         the calendar base can be selected after others whose
                                                         finish tags are up to one bucket later. A bucket is
                                                         16 words at weight one (13.3).
Wait calendar bucket        ``16 * w``                   An entry leaves the wait calendar only behind the
                                                         first entry of its bucket, so a T-CONT can become
                                                         eligible up to one bucket late (13.3).
Late tenant virtual time    ``(max_alloc + 15) * W /     ``v[t]`` loses less than one unit per dispatch of at
                            (65,536 - W)``               least 16 words, a fraction below ``W / 65,536`` of
                                                         its increment, so it reaches a waiting T-CONT's start
                                                         tag late. The words served meanwhile lengthen the
                                                         wait in turn, which gives the factor
                                                         ``W / (65,536 - W)`` of a round (section 20).
Tag rounding                ``0.002 * F``                Each charge is within 0.1% of exact (section 20), and
                                                         the shares of two T-CONTs drift by at most the sum of
                                                         their errors.
==========================  ===========================  ====================================================

In brief, the derivation runs as follows. A T-CONT that stays backlogged
starts each round at the finish tag of the one before (13.3), so its start
tag grows by exactly its words over its weight, to within the rounding term.
Over any stretch in which a tenant's T-CONTs stay backlogged with fixed
weights, the words of a T-CONT then differ from its weight ratio of the
tenant's words by its weight times the distance of its tag behind the
weighted mean of the tenant's tags. That distance is what the terms from
round in service to late tenant virtual time bound. A T-CONT that is
eligible is selected before any T-CONT with a later finish tag, except for
the round in service and the look-ahead round chosen before it became
eligible, and except for one bucket of each calendar. None of these terms
depends on the length of the run, because a delay moves no tag and the
words owed stay owed until they are served. The tenant terms are then added
as the tenant's own lag and lead, passed down whole. The burst overhead adds
no T-CONT term, because it is taken from the capacity and the fluid shares
only the words that were granted. A round cut by the end of the surplus
phase is charged with the words it served (13.3), so the frame edge adds no
term either.

The bound holds under the conditions below. The full-load and weight-raise
plans are built to meet them, and the checker prints what each run met
(section 6.2).

* No T-CONT is set aside under a spent allocation budget (13.3). A T-CONT set
  aside gets nothing for the rest of the phase, whatever its share. It keeps
  its tags, so the words it missed stay owed, but when it is served again
  depends on the budget of later frames, which the bound does not cover.
* The window of the pass (13.4) moves no tag during the run, since a moved
  start tag gives up words owed or taken.
* Every tenant has a minimum rate of zero, since the minimum-rate rule lets a
  tenant run ahead of its weight (13.5).
* The T-CONTs of a tenant keep their surplus demand and class weights, and
  none reaches the end of its ``NA`` words in the fluid. The weight ratio of
  the tenant-lag term is then fixed over the run.
* ``W[t]`` stays at or below 32,768, which keeps the late-virtual-time term
  within one round.

Two rules of the specification are not part of the bound. A key before the
base of a calendar goes to the late list (13.3), whose entries are taken
first filed first, whatever their keys. A T-CONT whose finish tag fell
behind the base, because it is owed words, can then be selected after other
late T-CONTs with later finish tags. The close of a surplus phase puts the
T-CONTs it took out of a ready calendar and did not serve back at the head
of that late list, also whatever their keys (13.5), so they are taken first
in the next frame, ahead of the other late entries and of bucket entries with
earlier finish tags. A pass update that would reinsert a T-CONT into the
calendar whose late list holds it leaves it in its place there (13.4). A lag
above the bound can come from these rules as well as from a fault.

The checker counts the set-asides, the window moves and the tenants whose
T-CONT weights or demand varied. A lag above the bound fails the test
whether or not the conditions held, and the failure message names the
set-asides and window moves since the reference started. A total weight
above 32,768 fails the check.

2.4 Model-only lag runs
-----------------------

The lag of the reference model alone is measured by ``ccd_model_lag_tb``,
without the RTL. It drives the model with the stimulus of the full-load
test: the full-load plan on all eight ports, committed at frame 0, the
first occupancy of every queue sent port by port on one stream after two
frames, and then an occupancy report of 1,000,000 words from every T-CONT
granted in a map, taken one to three frames later as set by its ONU. It
checks every map from frame 13 on against the fluid reference and the two
bounds above, with the accounting of the map checker, and fails when a
tenant or a T-CONT is over its bound or the model reports an error. With
``+mix`` it takes the heavy and light T-CONTs of the ``_mix`` sweep tests
(section 5). With ``+assured=N`` only the first ``N`` T-CONTs of tenants 0
to 7 keep 64 assured words, so that the guaranteed allocations leave
``256 - N`` allocations of the budget to the surplus phase and tenants 8 to
15 hold none. With ``+assured=250`` the eight tenants marked as needy
(Interface Specification, section 13.3) find six allocations, so two of them
sit out in every build, ``BUDGET_SHORT`` is set, and the tenant bound is
outside the conditions of its derivation. The run is kept to measure the
lag there. With ``+light=N`` the first ``N`` T-CONTs without assured words
move to tenants 8 to 11 in turn, each with 16 to 80 non-assured words a
frame at random weights, and every other T-CONT without assured words is
disabled. With ``+assured=200 +light=300`` the guaranteed allocations leave
56 allocations, and ``BUDGET_SHORT`` is set in every build. With
``+overhead=N`` every burst profile has an overhead of ``N`` words. A
failure line names its check (``tenant_lag_bound``, ``tcont_lag_bound``,
``fluid_fill`` or ``weight_limit``) with the port and frame. The testbench also prints the surplus dispatches of a build and the
builds that set ``BUDGET_SHORT``. The runs are listed in the table below.

================================  =============  =============  ======  ==================  =================
Run                               Round (words)  Grain (words)  Frames  T-CONTs             Target
================================  =============  =============  ======  ==================  =================
``model_lag``                     1,024          64             24      full-load plan      ``make test``
``model_lag_r32_g32``             32             32             24      full-load plan      ``make test``
``model_lag_soak``                1,024          64             200     full-load plan      ``make test-long``
``model_lag_soak_r32_g32``        32             32             200     full-load plan      ``make test-long``
``model_lag_soak_r32_g32_mix``    32             32             200     heavy and light     ``make test-long``
``model_lag_soak_r1024_g4096``    1,024          4,096          200     full-load plan      ``make test-long``
``model_lag_soak_r64_g4096``      64             4,096          200     full-load plan      ``make test-long``
``model_lag_soak_r48_g48``        48             48             200     full-load plan      ``make test-long``
``model_lag_soak_r32_g32_h0``     32             32             200     ``+overhead=0``     ``make test-long``
``model_lag_soak_r32_g32_h8``     32             32             200     ``+overhead=8``     ``make test-long``
``model_lag_soak_r48_g48_h0``     48             48             200     ``+overhead=0``     ``make test-long``
``model_lag_soak_budget16``       32             32             200     ``+assured=240``    ``make test-long``
``model_lag_soak_budget6``        32             32             200     ``+assured=250``    ``make test-long``
``model_lag_budget56``            1,024          64             24      ``+assured=200``,   ``make test``
                                                                        ``+light=300``,
                                                                        ``+overhead=24``
``model_lag_soak_budget56``       1,024          64             200     as above            ``make test-long``
================================  =============  =============  ======  ==================  =================

2.5 Cut maps
------------

A map closed by an abort record is compared record by record with the
model's map up to the abort, so the records queued before the cut must be a
prefix of the model's map (Changchun-DBA Interface Specification, section
4.4). In the tests that turn on the cut replay, the testbench reads
``PORT_CUT`` of the port 16 cycles after the abort record and gives the
phase and counts to the model. The model then runs the cut build again from
the copy of its state taken at the sync that started it, up to the cut
point, ends its surplus phase there if it had started one, files the records
sent as the grant history of the frame, and runs the build after the cut
again. The next map of the port is held until the replay is in, and is then
compared with the new prediction. The checker fails a map cut before its
packing phase that sent any record before the abort, and a map of the port
that ends before the replay. In the other tests a map cut with ``TREADY``
high leaves the later maps of its port to the record rules alone.

The replay itself is checked against the model in the model's self-test
(``model``). A replay of a packing cut, and one of a surplus cut at the
dispatches and takes of the whole phase, must give the same next map and
statistics as the plain rerun with the corrected grant history.

2.6 Directed cases of the model
-------------------------------

A model-only test checks the calendar rules of the Changchun-DBA Interface
Specification, section 13.3, on the model's own functions, with every
expected value worked out by hand from the rules.
``model_calendar`` files keys into one calendar and takes its first entries
one by one, and checks for each the list it was filed to, the entry found,
the base after the lookup and the entries the lookup walked. It runs in
``make test``, and its cases are given in the table below.

=====================================  =========================================================
Case                                   Content
=====================================  =========================================================
``model_calendar``, span walk into an  base at ``5 * 2^22 + 60 * 2^16`` and one key in span list
empty bucket (Design Review, DR-80)    6. The lookup walks the list and goes on to bucket 3, and
                                       keys of buckets 1 and 2 of span 6 filed next, with the
                                       calendar not empty, go to the late list
``model_calendar``, block walk then    one key of block 2, span 3 and bucket 1, found with two
span walk                              walk steps
``model_calendar``, key 16 blocks      base at ``0x0001_0000`` with keys ``0x8000_0000``,
ahead (DR-81)                          ``0x7800_0005`` and ``0x1800_0000``, found in the order
                                       of their blocks with the list of the base's own index
                                       last, and the same with a base inside block 3 and a
                                       second key of block 19 filed after the base moved
``model_calendar``, boundaries         keys one unit on each side of the end of span 0 and of
                                       block 0
``model_calendar``, tag wrap           base ``0xFFFF_0000`` with keys behind it, in its bucket and
                                       past ``2^32`` in blocks 0 and 1
``model_calendar``, spike (DR-82)      1,020 equal keys in one span list, all walked by one
                                       lookup and then found in filing order
``model_calendar``, removal and        removal of the head, a middle entry, the tail and the
put-back                               only entry of span and block lists, and put-backs at the
                                       head of the late list beside occupied span and block lists
=====================================  =========================================================

The figures of the model's overflow walk runs were printed on this
revision by ``make build/test/model_overflow_walk/result`` and
``make build/test/model_overflow_walk_equal/result``, and are given in the
table below. ``model_overflow_walk`` and ``model_overflow_walk_equal`` run
the backlogged plans of section 5 on the model alone for 24 builds.

===============================  ==================================================================
Run                              Figure
===============================  ==================================================================
``model_overflow_walk``          119 entries walked in 24 builds, at most 16 in one build and 9 in
                                 one select, 1,107 insertions into span and block lists
``model_overflow_walk_equal``    1,036 entries walked in the first build and none after, 1,020 of
                                 them in one select
===============================  ==================================================================

On the revision before the wheel ``model_overflow_walk`` walked 109,833
entries over the same 24 builds and 12,086 in its first build with the list.

3. Line and branch coverage
===========================

3.1 Collection
--------------

``make coverage`` needs every test of ``make test`` built with line and user
coverage, each run writing ``coverage.dat`` into the test's folder under
``build/test``. Line coverage raises the warning on circular combinational
logic in the calendar's look-ahead stage, so a coverage build must turn that
warning off. ``make coverage`` reads the data of the last run of every test
and fails when the data of any test is missing, or older than a source file
that the test's build reads.
It merges the data and writes a report, a merged database and an lcov file
into ``build/coverage``.

A test that fails ends in a fatal error, and the simulator then writes no
coverage data. A test listed as a known failure is reported as not merged
and does not fail the target, so its lines count only where other tests
reach them. A test that passed the run but was not judged a pass, for
example on an error line in its log, is merged and listed in the report.

3.2 Counting rules
------------------

The simulator gives coverage points, each with a source file, a line, a
column, a kind and the set of source lines that the point spans. Points of
one source position are summed over instances and tests, so a module counts
once however often it is instantiated. The rules below turn the points into
lines and branches.

* A line is a source line spanned by at least one point. It is covered when
  every point that spans it was hit at least once.
* A branch is each arm of a decision: the taken and the not-taken arm of an
  ``if`` (the not-taken arm counts even without an ``else``), each arm of an
  ``if``-``else if`` chain, each item of a ``case`` including ``default``,
  and both arms of a conditional operator. A ``case`` without a ``default``
  has no arm for the values it does not list.
* The percentage is the number of covered lines or arms over all lines or
  arms of the counted files, less the exclusions.

3.3 Exclusions
--------------

Exclusions sit in ``dv/coverage/ccd_cover_exclusions.txt``, one line range
of one file per row, each with its reason. An exclusion removes every point
and line in its range. A row without a reason, or one that matches no point,
fails ``make coverage``.

4. Cover points
===============

4.1 Collection
--------------

Cover properties in bound modules under ``dv/coverage`` collect the points.
They are bound into ``ccd_top`` for what the block's ports and the channels
between units show, and into a unit for an event that only the unit sees.
The simulator writes the hit count of each property into the coverage data,
and ``make coverage`` sums them over instances and tests. A point that was
never hit fails the target and is listed by name.

The points are counted in the top-level tests and in the calendar unit
test, which binds the calendar's points as well. The other unit tests do
not read the cover modules. A reinsert within a late list, a block walk
followed by a span walk in one lookup and a base move of 16 blocks need
calendar states that the top-level plans do not build, and the calendar
unit test's directed cases and random stream reach them. The tables below name, for each point, the
test planned to reach it. Which points were hit, and how often, is reported
by ``make coverage`` alone.

4.2 Register interface
----------------------

Each result code is counted when the write response of an ``IND_CMD`` or
``CMD`` write is given with that code in ``IND_STATUS`` or ``CMD_RESULT``.

===========================  ===========================================  ===========================
Point                        Event                                        Planned test
===========================  ===========================================  ===========================
``cover_result_ok``          access done with ``OK``                      every top-level test
``cover_result_busy``        access refused with ``BUSY``                 ``top_reconfig``
``cover_result_bad_table``   access refused with ``BAD_TABLE``            ``top_cover_host``
``cover_result_bad_index``   access refused with ``BAD_INDEX``            ``top_cover_host``
``cover_result_bad_value``   access refused with ``BAD_VALUE``            ``top_cover_host``
``cover_result_slverr``      read or write response ``SLVERR``            ``top_cover_host``
===========================  ===========================================  ===========================

4.3 Commits
-----------

The table lists the commit outcomes of the Changchun-DBA Interface
Specification, section 8.

===========================  ===========================================  ===========================
Point                        Event                                        Planned test
===========================  ===========================================  ===========================
``cover_commit_accepted``    a commit passes admission and flips          ``top_reconfig``
``cover_commit_rejected``    a commit fails admission                     ``top_reconfig``
``cover_commit_discarded``   a ``DISCARD`` done with ``OK``               ``top_reconfig``
===========================  ===========================================  ===========================

4.4 Requests that meet
----------------------

The points below follow the rows of the Changchun-DBA Interface
Specification, section 19, in its order. Each point counts the meeting, and
the checks of the test judge the outcome.

===============================  ==============================================  ===========================
Point                            Meeting                                         Planned test
===============================  ==============================================  ===========================
``cover_meet_commit_sync``       ``COMMIT`` write in the cycle of its port's     ``top_cover_host``
                                 sync
``cover_meet_hint_sync``         hint two frames ahead in the cycle of its       ``top_cover_host``
                                 port's sync
``cover_meet_report_pass``       report of a T-CONT within 16 cycles of the      top-level tests with
                                 pass reading that T-CONT's demand               reports
``cover_meet_report_sync``       report in the cycle of its port's sync          ``top_cover_host``
``cover_meet_report_repeat``     second report of one kind, T-CONT and stamp     top-level tests with
                                                                                 reports
``cover_meet_write_commit``      indirect write refused ``BUSY`` while its       ``top_reconfig``
                                 port's commit or copy is open
``cover_meet_cmd_ind_cmd``       ``CMD`` and ``IND_CMD`` writes of one port in   ``top_reconfig``
                                 turn, within 64 cycles
``cover_meet_sync_init``         sync during the initialization sweep            ``top_reset_traffic``
``cover_meet_read_reset``        read accepted within 4 cycles of ``rst_n``      ``top_reset_traffic``
                                 rising
``cover_meet_ind_init``          indirect access refused ``BUSY`` during the     ``top_cover_host``
                                 sweep
``cover_meet_stream_reset``      report or hint offered within 4 cycles of       ``top_reset_traffic``
                                 ``rst_n`` rising
``cover_meet_quiet_pending``     ``QUIET`` refused ``BUSY`` while one is         ``top_quiet_window``
                                 pending
``cover_meet_stats_snapshot``    statistics read of a port whose snapshot is     ``top_cover_host``
                                 being copied
``cover_meet_ports_interleave``  record of one port while another port's map     top-level tests with
                                 is open                                         several ports
===============================  ==============================================  ===========================

4.5 Scheduling, regions and packing
-----------------------------------

The points below are bound into the unit that decides the event.

=========================================  ==============================================  ===========================
Point                                      Event                                           Planned test
=========================================  ==============================================  ===========================
``cover_head_weight_change``               weight of the enabled tenant with the first     ``top_weight_raise``
                                           start tag changes at a flip
``cover_calendar_wrap``                    a NORMALIZE moves a base to a block whose list  ``calendar``
                                           index is at or below that of the old base
                                           block
``cover_calendar_span_walk``               a WALK files a span list entry into a bucket    ``top_calendar_wrap``
``cover_calendar_block_walk``              a WALK files a block list entry into a span     ``calendar``
                                           list
``cover_calendar_normalize_twice``         a span NORMALIZE follows a block walk in the    ``calendar``
                                           same lookup
``cover_calendar_own_block``               a NORMALIZE moves a base 16 blocks ahead, to    ``calendar``
                                           the block list of its own index
``cover_calendar_tag_wrap``                a base moves to a lower block number            ``calendar``
                                           (``cb >> 27``), across the wrap of the tag
                                           range, by a NORMALIZE or by an insertion into
                                           an empty calendar
``cover_set_aside``                        T-CONT set aside under a spent allocation       ``top_review_chain_budget``
                                           budget
``cover_zero_count_next_kept``             a take answered on a zero allocation count      ``top_review_spent_hold``
                                           while the tenant keeps its next T-CONT
``cover_zero_count_no_next``               a take answered on a zero allocation count      ``top_cover_set_aside``
                                           for a tenant without a next T-CONT
``cover_pack_split``                       allocation split at a reserved region           ``top_fronthaul``
``cover_pack_frame_end``                   allocation placed whole up to word 38,879,      ``top_full_load``
                                           the last of the frame
``cover_quiet_placed``                     quiet window placed                             ``top_quiet_window``
``cover_quiet_deferred``                   quiet window deferred                           ``top_quiet_window``
``cover_calendar_raise_refuses_skip``      a select that may raise the virtual time on an  ``top_cover_set_aside``
                                           empty ready calendar keeps the wait MOVE check
``cover_calendar_raise_to_wait``           that MOVE check raises the virtual time to the  ``top_cover_set_aside``
                                           first wait entry
``cover_calendar_late_refuses_skip``       an occupied wait late list keeps the wait       ``top_full_load``
                                           checks while ``v[t]`` is behind the wait base
``cover_calendar_late_entry_due``          the late head that such a check or MOVE finds   ``top_full_load``
                                           is due
``cover_calendar_late_pop_over_bucket``    a POP takes the late head while the ready base  ``top_full_load``
                                           bucket is occupied
``cover_calendar_late_reinsert``           a reinsert into the calendar whose late list    ``calendar``
                                           holds its node leaves the node in place
``cover_calendar_several_ports_queued``    requests of two or more ports held in their     ``top_review_close_take``
                                           calendar queues at once
``cover_calendar_every_port_queued``       requests of all eight ports held at once        ``top_review_close_take``
``cover_calendar_queue_full``              a port's calendar queue full                    ``top_full_load``
``cover_calendar_several_ports_taken``     requests of two or more ports taken in one      ``top_full_load``
                                           cycle
``cover_calendar_move_with_base``          a wait MOVE that carries a base move            ``top_full_load``
``cover_calendar_pop_with_base``           a POP that carries a base move                  ``top_full_load``
``cover_calendar_check_and_pop``           a POP that carries the check of the first wait  ``top_full_load``
                                           entry, which is not due
``cover_calendar_check_and_empty``         an EMPTY answer that carries that check         ``top_review_close_take``
``cover_calendar_check_moves``             a POP or EMPTY whose wait check finds its       ``top_full_load``
                                           entry due and moves it in its place
``cover_calendar_check_rides_again``       a wait check that rides on the closing step     ``calendar``
                                           after a riding check of the same select
                                           moved its entry
``cover_close_take_queued``                a surplus phase ends while a take of the last   ``top_full_load``
                                           dispatch is queued
``cover_close_after_take``                 the close puts back the T-CONT that such a      ``top_full_load``
                                           take made current, with nothing served
``cover_abort_take_queued``                an abort closes a surplus phase while a take    ``top_early_sync_surplus``
                                           is queued
=========================================  ==============================================  ===========================

An allocation whose placement from the cursor would pass word 38,879 cannot
occur in a correct build. The capacity keeps the largest overhead plus 31
words for every region, so every allocation fits in the frame, and a split
allocation that passed the frame end would leave words that fit nowhere
after its region. The packer checker asserts that no allocation is dropped
at the frame end. The frame-end point therefore counts the tightest case
that can occur, a frame filled up to its last word.

4.6 Inputs, stream and builds
-----------------------------

The points below count the input records, the grant stream and the build
phases that a reset meets.

===================================  ==============================================  ===========================
Point                                Event                                           Planned test
===================================  ==============================================  ===========================
``cover_hint_timely``                hint kept for its target frame                  ``top_fronthaul``
``cover_hint_late``                  hint counted late                               ``top_fronthaul``
``cover_hint_far_ahead``             hint dropped for a target past four frames      ``top_fronthaul``
``cover_poll``                       poll granted by the pass                        ``top_stale_report``
``cover_report_stale``               report or count stale by age                    ``top_stale_report``
``cover_report_moved``               report or count stale by a move or disable      ``top_move_report``
``cover_grant_backpressure``         grant record held by a low ``TREADY``           ``top_backpressure_overrun``
``cover_overrun``                    sync before the previous build finished         ``top_backpressure_overrun``
``cover_reset_boundary``             reset with a port in its boundary phase         ``top_cover_reset_phases``
``cover_reset_pass``                 reset with a port in its pass phase             ``top_cover_reset_phases``
``cover_reset_capacity``             reset with a port in its capacity phase         ``top_cover_reset_phases``
``cover_reset_surplus``              reset with a port in its surplus phase          ``top_cover_reset_phases``
``cover_reset_packing``              reset with a port in its packing phase          ``top_cover_reset_phases``
===================================  ==============================================  ===========================

A reset counts for the phases that the ports were in when ``rst_n`` fell,
and only after an earlier reset was released, because the first reset meets
the random initial state.

5. Directed cases
=================

The directed cases below reach points that the other top-level tests do not.
Each runs in ``make test`` and compares every map with the reference model
like any other top-level test.

=============================  ================================================================
Test                           Content
=============================  ================================================================
``top_cover_host``             an indirect read during the sweep, each refusal code and
                               ``SLVERR``, statistics reads during the snapshot copy, a commit,
                               a timely hint and a report each in the cycle of the port's sync,
                               a repeated report and a report that meets the pass
``top_cover_reset_phases``     reset while a port is in each build phase in turn, then
                               guaranteed service checked against the model
``top_cover_set_aside``        250 T-CONTs with 16 fixed words and 12 backlogged surplus
                               T-CONTs, each in a tenant of its own, so that the budget of 6
                               records runs out and the other 6 get no words in every frame
=============================  ================================================================

The sync-cycle cases time their write, hint or report from the testbench's
sync counter, and each fails when none of three tries lands in the sync
cycle. A report is offered only when the framer has no other record to
offer in that cycle. The reset case waits for each phase cycle by cycle, and
fails when a phase is not reached within two frames.

The expected result codes of ``top_cover_host`` follow the Changchun-DBA
Interface Specification, sections 16 and 17, and are checked both against
the host model and against the code that the case names for each access.
The set-aside case counts, in every map from two frames after traffic starts,
the surplus T-CONTs that received words, and fails unless the count equals
the budget left by the fixed grants (``MAX_RECORDS`` less 250). A tenant of
this case whose only T-CONT has no allocation once the budget is spent sits
out and keeps that T-CONT in its calendar (Interface Specification, section
13.3, step 1). The case therefore sets a T-CONT aside only on a design
without that step, and on one with it the set-aside cover point is left to
``top_review_chain_budget``.

Two review cases follow a tenant after the allocation budget is spent
(Interface Specification, section 13.3). A take then sets aside the T-CONTs
without an allocation that come before a calendar entry holding one, and the
tenant sits out as soon as no entry of its calendars and not its next T-CONT
holds an allocation, keeping those T-CONTs in place. This sit-out is called
a hold below. The model counts, for each tenant, its set-asides, its holds
that kept at least one T-CONT, and the T-CONTs kept at the last hold. Both
cases sample these counts for tenant 0 with each map the model predicts, so
every measured build gives its own set-asides, holds and kept T-CONTs. The
late-drain case judges these counts from its second measured build, because
the map before its first may be sent before the sampling starts. The plans
and checks are given in the table below.

=========================  ========================================  ========================================
Test                       Plan                                      Checks in every measured build
=========================  ========================================  ========================================
``top_review_spent_hold``  tenant 0 holds 4 T-CONTs with 16 assured  the budget is 2, at least one T-CONT is
                           and 128 non-assured words at weight 64,   set aside, tenant 0 holds once and keeps
                           and 24 without assured words with 64      at least one T-CONT, set-asides and kept
                           non-assured words, at weight 64 and 1 in  T-CONTs add up to 22, every assured
                           turn, 250 fixed T-CONTs of tenant 1       T-CONT gets surplus words and exactly 2
                           leave a budget of 2, 6 measured frames    others get words, and the next map
                                                                     grants the first T-CONTs the close put
                                                                     back
``top_review_late_drain``  1,024 T-CONTs of tenant 0 at weight 64    set-asides and kept T-CONTs add up to
                           with 32 non-assured words, rounds and     the T-CONTs the budget did not reach,
                           grain of 32 words, no guaranteed          at most one hold, at least one hold over
                           allocation, 8 measured frames             the run, no T-CONT waits 8 maps or more
=========================  ========================================  ========================================

In ``top_review_spent_hold`` the two takes that spend the budget drain two
weight-64 T-CONTs. The assured T-CONTs then sit behind the other weight-64
T-CONTs, which are set aside, and ahead of the weight-one ones, whose finish
tags are 64 times further out and which are kept. The maps must also equal
the model's. On a design that sets the kept T-CONTs aside the budget of the
next builds reaches other T-CONTs, and the maps differ from the model's.

The close then puts the kept next T-CONT and the set-aside T-CONTs back at
the head of tenant 0's ready late list, one at a time from the next T-CONT
to the first set aside, so that the list starts with the set-aside T-CONTs
in the order in which they were set aside (Interface Specification, section
13.5, and Design Review, DR-43 and DR-50). Each measured map after the first
must therefore grant, with its budget of 2, the first two T-CONTs without
assured words in that order. A map gives its bursts in ONU order, so it
shows which T-CONTs were granted but not the order in which they were
taken, and the case takes the order left by each close from the model,
sampled with the budget. A second check needs no model: a T-CONT without
assured words drains in its round and leaves, so when the close put back at
least two such T-CONTs none of the two granted in a map was granted in the
map before. The case prints
``FIGURE review_spent_hold_order`` with the map pairs checked.

In ``top_review_late_drain`` a T-CONT that saved up two rates keeps 32 words
after its first round and returns to its calendar holding an allocation, so
the takes after it set aside every T-CONT ahead of it. The tenant is held
only in a build in which no served T-CONT came back, and in the other builds
all 768 T-CONTs that the budget did not reach are set aside. The case
therefore checks the sum of the two counts in each build rather than the
absence of set-asides. Its wait check on the maps sent is unchanged. On the
present revision the run stops at the deadline check before its measured
maps (section 6.1), so these checks have not yet been reached.

``top_all_granted`` loads all eight ports with a plan in which each tenant
holds T-CONTs in proportion to its weight, so that every T-CONT is owed
about the same words a frame. The round is set so that the least owed
T-CONT is owed two rounds over the measured frames, 8 in ``make test`` and
in ``top_all_granted_w32``, which gives every T-CONT a weight of 32. The
test fails when a backlogged T-CONT is not granted in the measured frames,
and prints ``FIGURE all_granted_backlogged_granted``. On a port whose every
measured map holds ``MAX_RECORDS`` allocations, so that the budget was spent,
it also checks the order bound. With ``N`` backlogged T-CONTs and ``A`` the
fewest T-CONTs without fixed or assured words granted in a measured map,
every backlogged T-CONT must be granted within the first
``ceil(N / A) + 1`` measured maps, because the close puts each tenant's
set-aside, unserved current and next T-CONTs back at the head of its late
list, ahead of the rest, and its allocations go round its T-CONTs. A run
shorter than the bound fails, and a port whose budget was left in some map
is named in the log and not held to the bound. The test prints ``FIGURE all_granted_order_bound``. The bound is not held over
every window of a run, and the test counts only from the start of its
measurement. A T-CONT whose finish tag crosses into the next bucket of its
calendar while it is served is taken only once the bucket of the base is
empty, so between two of its grants it can wait longer than one turn of its
tenant's late list.

``top_budget16`` loads all eight ports with the full-load plan at a round
and grain of 32 words, with 64 assured words on the first 240 T-CONTs of
tenants 0 to 7 and none on any other, the setting of
``model_lag_soak_budget16`` (section 2.4). The guaranteed allocations leave
16 records of the budget to the surplus phase, and tenants 8 to 15 hold no
guaranteed allocation, so the reserve of the Interface Specification,
section 13.3, must give each of them one. The test checks the tenant and
T-CONT lag of every map, reads ``PORT_FLAGS`` of every port in every
measured frame and fails when ``BUDGET_SHORT`` is set, and fails when the
model's budget is not 16. It measures 4 frames in ``make test`` and 18 in
``top_budget16_long``, and prints ``FIGURE budget16_lag``.

The tenant move case, ``top_review_move_all``, loads all eight ports with
the full-load plan of the sweep tests below at the reset round of 1,024
words, and every port takes an accepted commit in every frame. On port 0
every other commit moves all 1,024 backlogged T-CONTs to the next tenant, and
the move commits take them out and back in turn. The commits between them
move one ONU to the next burst profile, as in the sweep. Each build right
after a move therefore visits 1,024 T-CONTs whose tenant has changed
(Design Review, DR-28). The syncs of the eight ports fall within eight
cycles, so that the pass of every port runs alongside the pass that carries
the moves. The case measures 4 frames in ``make test`` and 32 in
``top_review_move_all_long``, and its checks are given in the table below.

====================================================  =================================
Check                                                 Limit
====================================================  =================================
end of the pass phase after its sync, every port and  8,450 cycles (Microarchitecture,
every measured build, with the moves or without       section 2)
last record after its sync, every map measured        ``DEADLINE``
measured builds of port 0 with the moves              at least one
====================================================  =================================

The pass end is the cycle in which the sequencer's phase of the port leaves
the pass phase, and a pass that does not go on to the capacity phase fails
the case. The phase is read inside the block, so the case fails on a netlist.
Every measured build is held to the budget because the budget is given for
every build at full load with a commit in every frame. The case prints
``FIGURE review_move_all_pass`` with the latest pass end in the builds with
the moves, port by port, and in the other builds, and
``FIGURE review_move_all_last_record`` with the latest last record.

The figures of ``make build/test/top_review_move_all/result`` are given in
the table below, on the present revision, where a tenant move is one
calendar insert, and on the revision before it, where a move was a removal
and an insertion. On both every map matched the model's, and no measured
frame went without a commit. ``top_review_move_all_long`` has not been run.

==========================================  ===========  ===============
Measured builds                             Present      Revision before
==========================================  ===========  ===============
2 builds with the moves, ports 0 to 3       8,360        16,520
2 builds with the moves, ports 4 to 7       8,360        16,504
2 builds without the moves, every port      8,360        8,360
Latest last record                          13,872       22,016
==========================================  ===========  ===============

The pass ends and last records are in cycles after the sync, and the revision
before failed the pass check in all 16 passes of the move builds.

The idle move case, ``top_move_idle``, changes the tenant and weights of
T-CONTs while they have no surplus demand, which the pass does not record
(Interface Specification, sections 9.4 and 13.4). On port 0, tenant 0 holds
eight movers and 56 backlogged T-CONTs, and tenant 1 holds 16 backlogged
T-CONTs at twice the tenant weight. Every T-CONT has weight 1 and a round of
1,024 words, and the poll budget is zero. Each mover reports 1,024 words once,
and the first surplus build serves every mover in one round, ahead of the
backlogged T-CONTs of equal tags, because the movers come first in the
pass. The commit for the next build, in which the movers have no surplus
demand, moves six of them to tenant 1 and raises both weights of four of
them to 2. The commit after it moves four of them back to tenant 0 and two
on to tenant 2, and every mover reports 64 words for that build. A mover
back under tenant 0 is then still recorded under tenant 0, so step 4 of
section 13.4 restarts it from its own finish tag, about 575 words at weight
1 ahead of the tenant's virtual time, and it waits for that virtual time. A
pass that recorded the tenant at every visit would restart it at the
virtual time and grant it in the map of its return.

The case samples the model after every build of port 0. For each mover it
keeps the tenant and weights of its last build with surplus demand and its
finish tag after that build, and notes every later build without surplus
demand whose entry differs from them. When the mover has surplus demand
again it is counted in one of the rows of the table below. A finish tag is
ahead when it is after the tenant's virtual time as the build before the
return left it.

==========================================  ============
Count                                       Check
==========================================  ============
back under the tenant it last ran under     printed
back, with its finish tag ahead             at least one
moved on to another tenant                  at least one
weights changed, tenant kept                at least one
==========================================  ============

The tag comparison uses only builds in which the rule of the present
revision and the rule that records at every visit leave the same tags, so
the count does not depend on the model's rule. Every map is compared with
the model's, and the case prints ``FIGURE move_idle`` with the counts and
``FIGURE move_idle_wait`` with the maps from the return of each mover back
under tenant 0 to its first grant. It runs 12 frames in ``make test``.

The figures of ``make build/test/top_move_idle/result`` on the present
revision are given in the table below. Every map matched the model's.

================================================  ========================
Figure                                            Present revision
================================================  ========================
movers back under tenant 0, finish tag ahead      4 of 4
largest lead of a finish tag                      575.3 words at weight 1
movers moved on to tenant 2                       2
movers with new weights under tenant 0            2
maps from the return to the first grant           3 for each mover back
================================================  ========================

The weight toggle case, ``top_review_weight_toggle``, commits on every port
in every frame a plan that changes both class weights of every T-CONT of
tenant 0 between 1 and 2 and leaves the other tenants as they are, so every
pass removes each of those T-CONTs and inserts it again (Interface
Specification, section 13.4, step 3, and Design Review, DR-40). Tenant 0 and
tenant 1 each hold 32 backlogged T-CONTs on ONUs of their own, tenant 1 at a
steady weight of 2, with a round of 128 words and a grain of 64 words and no
poll. The guaranteed load of the two halves of the block is given in the
table below.

=========  ===============================  ======  ==================================
Ports      Guaranteed load                  Budget  Surplus phase
=========  ===============================  ======  ==================================
0 to 3     8 fixed T-CONTs of 3,360 words   248     about 12,000 words, about one
                                                    round for each surplus T-CONT
4 to 7     240 fixed T-CONTs of 112 words   16      about 9,800 words, budget spent
=========  ===============================  ======  ==================================

On ports 0 to 3 the 64 surplus T-CONTs cannot spend the budget, so every
backlogged T-CONT can be granted in every frame. For every backlogged
T-CONT of both tenants the case measures the longest run of consecutive
measured maps without a grant, in the maps sent and in the model's maps,
and prints the longest of each tenant with its T-CONT and the first frame of
the run as ``FIGURE review_weight_toggle_open`` and
``FIGURE review_weight_toggle_spent``. No limit is set on the wait in this
revision. The case fails when a measured frame had no commit, a measured
map was not built under weights that differ from those of the map before,
a measured map was cut, the model set a T-CONT aside on ports 0 to 3, or a
build of ports 4 to 7 had a budget other than 16. It measures 3 maps in
``make test`` and 40 in ``top_review_weight_toggle_long``.
``ccd_model_review_tb`` drives the model alone with the same plans and
commits for 200 frames (``model_weight_toggle`` in ``make test-long``).

The overflow walk case, ``top_review_overflow_walk``, runs on port 0 the
load of Design Review, DR-27, as a port meets it in service. Tenant 0, with
a ``max_rate`` of 65,535 words, holds two T-CONTs of weight 64 and 1,020 of
weight 1, all reporting, each with 16 to 3,000 non-assured and up to 1,000
best-effort words a frame drawn from the seed. Each queue starts empty,
grows by up to 4,000 words a frame and is reported after every map. The
round is 38,880 words, the grain 64 words, no poll is given, and every
burst profile has 32 words of overhead. The syncs are a frame apart, the
grant stream never stalls, and the other ports hold no T-CONT. A weight-1
T-CONT is filed with the key ``INC(L, 1) = 4,096 L`` for its round ``L``
(Interface Specification, sections 10.1 and 13.3), so a round of more than
1,024 words puts its key past the span of the base (``2^22``), into a span
list, and one of more than 32,768 words can put it into a block list. Each
base move into a new span or block walks one of these lists.

The model counts the ``NORMALIZE`` steps and the entries they walk. The
case prints, for every build of port 0, the model's walk steps, its walks
and the entries left in the span and block lists of tenant 0 at the end of
the build (``FIGURE review_overflow_walk_build``), and the last record of
every map as it ends (``FIGURE review_overflow_walk_map``), because a map
past the deadline stops the run. It fails unless the model filed 500 keys
or more into span and block lists over the run and some build walked one
of them, which shows that the load still reaches the overflow list. Every
map is compared with the model and held to ``DEADLINE``. It runs 4 frames
on seed 1 in ``make test``.

Before the wheel this check asked for a build that walked 1,000 entries or
more in two or more walks, which was the symptom of DR-27. On the wheel
every walked entry leaves its list, so this load walks far less, and the
old check failed while every map met the deadline (the table below). The
check was changed for that reason, and the run that failed the old check
is the one given below (Design Review, DR-94).

The overflow spike case, ``top_review_overflow_spike``, measures the worst
single walk of Design Review, DR-82, against the deadline. It runs the
backlogged plan of the review on port 0: the two weight-64 T-CONTs have
2,048 non-assured words a frame, every weight-1 T-CONT has 8,192, the round
is 2,048 words, and every queue is backlogged. The weight-64 T-CONTs are
T-CONTs 0 and 1, which the pass visits first, so their keys set the base
of the empty ready calendar. All weight-1 T-CONTs then get equal finish
keys, ``2^23`` past their equal start tags, so the pass files all 1,020 of
them into one span or block list and one select walks them all.
The case prints the longest walk of one select in the model
(``FIGURE review_overflow_spike_walk``) and the last record of every map
(``FIGURE review_overflow_spike_map``). It fails unless a select walked
1,000 entries or more, which also fails it when the pass order set the
base elsewhere and no list formed, and every map is compared with the
model and held to ``DEADLINE``. It runs 6 frames on seed 1 in
``make test``.

The mass move case, ``top_review_overflow_mass``, measures the wait side of
the same spike (Design Review, DR-88). It runs on port 0 one enabled tenant
in which every T-CONT has weight 1, with a round of 38,880 words and a
grain of 4,096 words, and the other ports idle. The tenant's ``max_rate``
is 0, so nothing is dispatched until a commit raises it. The reports of
the four builds are given below.

1. T-CONTs 0 to 1,019 report 36,000 words and T-CONT 1,023 reports 16.
   Their finish tags stand at ``INC(36,000, 1)`` and ``0x0001_0000``, and
   all go to the ready calendar, because their start tags equal ``v[t]``.
2. Every T-CONT reports 0, so all leave the calendars with their tags.
3. T-CONT 1,023 alone reports 16. Its start tag is now ``0x0001_0000``,
   after ``v[t] = 0``, so it goes to the wait calendar and sets its base
   in block 0.
4. A commit raises ``max_rate`` to 65,535 before this build, T-CONTs 0 to
   1,019 report 36,000 words and T-CONT 1,023 reports 0. The pass files
   T-CONTs 0 to 1,019 into block list 1 of the wait calendar and removes
   T-CONT 1,023.

The first take of the fourth build is then one select with a block walk, a
span walk and 1,020 wait moves, about 3,064 turns of the port. The three
builds of the review do not reach this state. There, the first filing of
T-CONT 1,023 has a start tag equal to ``v[t]`` and goes to the ready
calendar, so the wait calendar is still empty when the pass files T-CONTs
0 to 1,019, and the first of them sets its base, so all go to one bucket.
The case prints
the model's walk and move counts of that select
(``FIGURE review_overflow_mass_select``) and the last record of every map
(``FIGURE review_overflow_mass_map``). It fails unless a select walked 2,000
entries or more and moved 1,000 or more, and every map is compared with the
model and held to ``DEADLINE``. It runs 7 frames on seed 1 in ``make test``.
``model_overflow_mass`` in ``make test`` runs the same four builds on the
model alone and requires the select of the fourth build to walk 2,040
entries and move 1,020.

``ccd_model_review_tb`` runs the model alone on the backlogged plan of the
review (``model_overflow_walk`` in ``make test-long``). Its two weight-64
T-CONTs have 2,048 non-assured words a frame and the n-th weight-1 T-CONT
has ``1,088 + 60 n``, so every weight-1 key lies from ``2^22 + 2^18`` to
``INC(38,880, 1)`` ahead of its start tag. With the same plan at a round of
2,048 words and every weight-1 T-CONT at 8,192 words, all weight-1 keys are
equal (``model_overflow_walk_equal`` in ``make test-long``), which is the
spike case on the model alone.

The calendar unit test holds the cases of the wheel, each followed by the
selects that take every entry, with the order of the answers, the base and
the registers compared with its model. They are given in the table below.

=======================================  ===================================================
Case                                     Content
=======================================  ===================================================
span walk, then the first bucket         base at ``5 * 2^22 + 60 * 2^16``, no bucket
(DR-80)                                  occupied, span list 6 holding only
                                         ``6 * 2^22 + 3 * 2^16 + 7`` and span list 9 one
                                         key. The select takes the span 6 entry and the
                                         base ends at ``6 * 2^22 + 3 * 2^16``. The span 9
                                         key keeps the calendar from being empty, so a
                                         key of bucket 2 of span 6 filed next goes to the
                                         late list
own block list last (DR-81)              base at ``0x0001_0000`` with keys ``0x8000_0000``
                                         and ``0x1000_0000``. The second is found first, in
                                         block list 2, and the first, in block list 0,
                                         only when nothing else is left. By then the base
                                         is in block 2, so a second case files
                                         ``0x8000_0000`` alone beside the base entry, in
                                         the ready and the wait calendar, and the search
                                         reaches it at the base block's own index
block walk, then a span walk             one select whose first lookup walks a block list
                                         into two span lists and then the first of them
                                         into buckets
filing order through a walk              a key filed into a bucket after a span walk comes
                                         behind the walked entries of that bucket
spike                                    1,000 equal keys in one span list, in one block
                                         list, and in one block list of the wait calendar
                                         whose select raises ``v[t]`` and moves them all.
                                         One select walks them, and its answer comes
                                         within the bound of the Microarchitecture,
                                         section 5.4
walk during a chain                      a spent select whose passes walk a span list
                                         between set-asides
riding wait moves                        three due entries in the wait base bucket behind
                                         an occupied ready calendar and a fourth not due,
                                         answered in the fourth step after the ``START``.
                                         Two due wait entries with the ready calendar
                                         empty and a select that may not raise ``v[t]``.
                                         The ``EMPTY`` moves the first and sets the ready
                                         base, the riding check of the next ``POP`` files
                                         the second against that base, and the ``POP``
                                         after it answers the first. A due head of the
                                         wait late list while ``v[t]`` is behind the wait
                                         base. A spent select whose second pass moves a
                                         due entry by its riding check. Each case counts
                                         the steps of its port from the ``START`` to the
                                         final answer against ``m + a + 1``
=======================================  ===================================================

The 32-word tenant case, ``top_review_r32_tenants``, loads all eight ports
at a round and grain of 32 words. Each port draws from the seed its own plan
of 30 to 60 reporting T-CONTs in 2 to 8 tenants, a fifth of them with 8 to
160 assured words, with up to 3,000 non-assured and 3,000 best-effort words
a frame and random tenant and T-CONT weights, within admission. Each queue
starts empty, grows by 2,000 to 4,000 words a frame and is reported after
every map. The burst overheads are 24 to 48 words, each port takes a commit
before its traffic starts, the syncs are a frame apart with the first syncs
of the ports 4,200 cycles apart, and the grant stream never stalls. Every
map is compared with the model and held to ``DEADLINE``, and the case
prints the latest last record as ``FIGURE review_r32_tenants_last_record``.
It runs 12 frames on seed 1 in ``make test``.

The waits of the weight toggle case are given in the table below, in maps,
from ``make build/test/top_review_weight_toggle/result`` and from
``make build/test/model_weight_toggle/result``, both run on this revision
with the dispatch limit and the budget reserve. The longest wait of each
tenant is given over the four ports of each half. In the top-level run the
maps sent gave the same waits as the model's and every map matched the
model's. ``top_review_weight_toggle_long`` was not run on this revision.

===================================  ====  =============  =============  ===========================
Run                                  Maps  Open ports     Spent ports    Longest wait, spent ports
                                           (toggled,      (toggled,
                                           steady)        steady)
===================================  ====  =============  =============  ===========================
``top_review_weight_toggle``         3     1, 0           3, 3           port 4, T-CONT 0, the whole
                                                                         run
``model_weight_toggle``              200   1, 0           8, 5           port 4, T-CONT 0, maps of
                                                                         frames 66 to 73
===================================  ====  =============  =============  ===========================

On the spent ports the model set aside 37,492 T-CONTs in the 200 frames of
``model_weight_toggle`` and held no tenant. The specification states no
bound on this wait, so neither run checks one.

On the revision before the calendar wheel, whose base moves walked the
whole overflow list, the overflow walk case was run with
``make build/test/top_review_overflow_walk/result``, once as listed and once
with ``SIM_ARGS=+verilator+error+limit+10000000``, which lets the run go on
past the deadline check. The last record of every map of port 0 in the
second run is given in the table below.

=========  ==================================================================
Map frame  Last record after the sync
=========  ==================================================================
2          8,543 cycles
3          8,543 cycles
4          none, cut by the next sync and closed by an abort record
5          none, cut by the next sync and closed by an abort record
6          none, cut by the next sync and closed by an abort record
7          none by the end of the run, 84,575 cycles after the sync, with
           no later sync
=========  ==================================================================

The maps of frames 2 and 3 precede the first pass with demand. The model's
build of the map of frame 4, the first with the overflow list, walks 32,038
entries in 39 base moves and ends with 741 entries in the ready overflow
list. ``build_within_deadline_a`` fails on that map 34,000 cycles after its
sync (452,734 ns), where the run as listed stops. The model does not replay
the cut builds in this case, so the later maps are checked by the rules
only. On the backlogged plan the model alone (``model_overflow_walk``, 24
builds) walks 12,086, 8,964 and 7,900 entries in its first three builds
with the list, 109,833 over the 24 builds, and its lists hold 1,000 entries
or more through every base move of its first build. These runs are of the
rules before the wheel, and none of them has been repeated on the wheel.

On the wheel, the three cases below were run once on seed 1, each with
``make build/test/NAME/result``, against the reference model of the wheel.
Every map that each run compared was equal to the model, and every map met
``DEADLINE``.

================================  ==========  ========================================================
Case                              Result      Figures
================================  ==========  ========================================================
``top_review_overflow_walk``      fails its   latest last record 15,527 cycles (map of frame 6), of 41
                                  own check   maps. The model walked 212 entries in one list over 6
                                              builds, so no build walked 1,000 or more in two or more
                                              walks, and the case's check of that fails
``top_review_overflow_spike``     passes      longest walk of one select 1,020 entries, in the build
                                              of the map of frame 4, whose last record came 21,644
                                              cycles after its sync, the latest of 57 maps
``top_calendar_wrap``             passes      5 filings into span or block lists and 3 base moves
                                              into another span in 10 frames, no block search past
                                              list 15 and no wrap of a start tag
================================  ==========  ========================================================

The overflow walk case still reaches its load, with 914 filings into span
and block lists and one walk of 212 entries, but the wheel walks far less
than the 1,000 entries that its old check asked for. With the new check
the case passes on the same figures, with every map equal to the model. The calendar wrap case reaches no block search wrap and no tag wrap in its 10
frames, so ``cover_calendar_wrap`` and ``cover_calendar_tag_wrap`` are
planned on the calendar unit test, and ``top_calendar_wrap_long`` was not
run on the wheel. ``top_review_overflow_mass`` was run on seed 1 with the
plusargs of its ``make test`` entry. The model's select in the build
of the map of frame 7 walked 2,040 entries in two lists and moved 1,020
entries to the ready calendar, no other build walked or moved any, and that
map ended 33,173 cycles after its sync, the latest of 65 maps, all equal to
the model and within ``DEADLINE``. The other maps of port 0 ended 8,541 to
8,677 cycles after their syncs. The
calendar unit test's spike cases were run with
``make build/test/calendar/result`` and passed. Each files 1,000 equal keys
and answers the select that walks them in the turn of its port given in
the table below, against the limit of the Microarchitecture, section 5.4.

=======================================  ==========  ======
Spike                                    Turn        Limit
=======================================  ==========  ======
one span list of the ready calendar      1,002       1,007
one block list of the ready calendar     2,003       2,007
one block list of the wait calendar,     3,003       5,007
every entry raised and moved
=======================================  ==========  ======

The 32-word tenant case was run on seeds 1 to 10 on this revision, with
the plusargs of its ``make test`` entry and the error limit raised as
above. The late maps of each seed over the 96 maps of its 12 frames are
given in the table below. Every map of every seed was equal to the model.

====  =================  =================  ================================
Seed  First late map     Late or cut maps   Latest finished map after its
                                            sync
====  =================  =================  ================================
1     none               0                  33,968 cycles
2     none               0                  31,147 cycles
3     port 4, frame 7    6                  35,250 cycles
4     port 2, frame 4    2                  35,968 cycles
5     port 1, frame 4    3                  34,079 cycles
6     none               0                  30,866 cycles
7     none               0                  29,881 cycles
8     none               0                  29,091 cycles
9     none               0                  32,648 cycles
10    port 3, frame 4    11                 37,857 cycles
====  =================  =================  ================================

In each failing seed the late maps are those of one or two ports. Seed 1
meets ``DEADLINE`` with 32 cycles to spare, and seed 10 is run as
``top_review_r32_tenants_seed10`` in ``make test-long``, listed as a known
failure. On the revision before the riding wait move (Microarchitecture,
section 5.3), seeds 1 to 6, 9 and 10 failed, with latest finished maps of
34,507 to 38,840 cycles.

The sweep tests below run the full load of the first use case of the
requirements at each round (``max_alloc``) and grain of the sweep, both in
the ranges of the port entry (Changchun-DBA Interface Specification, section
7.6). Each uses the full-load plan on all eight ports: 1,024 backlogged,
reporting T-CONTs, 64 of them with 64 assured words, 16 tenants with weights
1 to 64 and ONUs spread over the four burst profiles, so that the allocation
budget of 256 records is spent in the surplus phase when the rounds are
short. Every port takes an accepted commit in every frame, which moves one
ONU to the next burst profile and keeps the weights and demands of the
plan. With ``_mix`` a quarter of each tenant's T-CONTs are heavy, at weight
64 with 8,192 non-assured words a frame, and the rest light, at weights 1
to 4 with 48 to 80 non-assured words a frame.

Each test compares every map with the model and holds every map to
``DEADLINE`` cycles, from the first map with demand on. After ten frames of
load it measures 3 frames in ``make test`` and 32 in the ``_long`` run of
``make test-long``. ``make test`` runs six settings (rounds of 32, 80 and
128 words at grains of 32, 64 and 4,096 words, 1,024 words at a grain of 32
and with the mix at 64, and 38,880 words at 4,096), and ``make test-long``
runs all of them, to keep CI within its budget on two processors. Each test
fails when a measured frame had no commit, when a measured map fills less
than 99% of the frame, or, over 64 frames or more,
when a tenant's surplus words are more than 1% off its weighted share. It
prints the latest last record after its sync over the maps since the
measurement began, as ``FIGURE sweep_r<round>_g<grain>[_mix]_last_record``,
with the lowest utilization and, where judged, the share error. The
setting at a round and grain of 32 words with the mix misses the deadline on
the first map after the queues are primed, and is listed as a known failure
in ``dv/tests.mk``.

==================================  =============  =============  =================================
Test, and its ``_long`` run         Round (words)  Grain (words)  T-CONTs
==================================  =============  =============  =================================
``top_sweep_r32_g32``               32             32             full-load plan
``top_sweep_r32_g64``               32             64             full-load plan
``top_sweep_r32_g4096``             32             4,096          full-load plan
``top_sweep_r80_g32``               80             32             full-load plan
``top_sweep_r80_g64``               80             64             full-load plan
``top_sweep_r80_g4096``             80             4,096          full-load plan
``top_sweep_r128_g32``              128            32             full-load plan
``top_sweep_r128_g64``              128            64             full-load plan
``top_sweep_r128_g4096``            128            4,096          full-load plan
``top_sweep_r1024_g32``             1,024          32             full-load plan
``top_sweep_r1024_g64``             1,024          64             full-load plan
``top_sweep_r1024_g4096``           1,024          4,096          full-load plan
``top_sweep_r38880_g32``            38,880         32             full-load plan
``top_sweep_r38880_g64``            38,880         64             full-load plan
``top_sweep_r38880_g4096``          38,880         4,096          full-load plan
``top_sweep_r32_g32_mix``           32             32             heavy and light
``top_sweep_r128_g32_mix``          128            32             heavy and light
``top_sweep_r128_g64_mix``          128            64             heavy and light
``top_sweep_r1024_g64_mix``         1,024          64             heavy and light
==================================  =============  =============  =================================

The early-sync tests below give every port one sync closer to the one
before than ``DEADLINE``, as a faulty framer would, so that the sync cuts
the port's build in a chosen phase. Each test runs the full-load plan on all
eight ports with the cut replay of section 2.5 turned on. From the port's
last map before the cut it takes the cycles from the sync to the first
record (``first``) and to the last record (``last``), and places the early
sync of port ``p`` at the offset given in the table. The capacity phase ends
by cycle 8,500 at full load (Microarchitecture, section 2), and the first
record comes after the surplus phase. ``+shift`` moves every offset by that many cycles, so that
the ``_shift`` runs of ``make test-long`` cut at other points. After the
cuts each test runs 8 frames on every port, and every map of those frames
is compared with the model.

==========================  ================================  =============================================
Test                        Plan                              Early sync of port ``p``, cycles after its sync
==========================  ================================  =============================================
``top_early_sync_pass``     full-load plan                    ``2,000 + 700 * p``
``top_early_sync_surplus``  full-load plan at a round and     ``8,500 + (first - 8,500) * (p + 1) / 9``
                            grain of 32 words
``top_early_sync_packing``  full-load plan                    ``first + (last - first) * (p + 1) / 10``
==========================  ================================  =============================================

Each test fails when an early sync cuts no build or cuts another phase than
the one planned, when ``PORT_CUT`` does not read zero before the cuts, gives
counts out of range or other than the phase allows, has ``DECIDED`` clear
after the boundary phase, or changes before the next overrun, and when a
packing cut gives other dispatch and take counts than the model's whole
surplus phase. The model must replay every cut it is
given without error. The overrun counter of each port must equal its aborted
maps, which must be one, and ``IRQ_STATUS.OVERRUN`` must match the model.
With only ``OVERRUN`` enabled, ``irq`` must be low before the cuts, high
after them and low once the cause is cleared. The statistics, flags and
interrupt causes of every port are then compared with the model as in every
test. The surplus test runs at short rounds so that most turns end a round
and a take is often queued when the abort comes. It counts the closes that
an abort started while a take was queued (``cover_abort_take_queued``),
prints them as ``FIGURE early_sync_take_queued`` and fails when there are
none. A surplus phase cut before its first take makes no counts
(Changchun-DBA Interface Specification, section 4.4), and the capacity
sweep below cuts some surplus phases there.

The early-sync sweeps below cut the builds of port 0 once a frame, with the
other ports never syncing, so that the port's phases take the time they take
when it runs alone. Each draws a plan of 60 to 400 enabled T-CONTs in 1 to
8 tenants with random service, within admission, and random queues. The syncs are ``DEADLINE`` apart, and each early sync cuts the build
that the sync before it started. The cut replay of section 2.5 is on, so the
map of the build after every cut, and of the frames after the sweep, is
compared with the model. No commit is pending at any cut, because the
Changchun-DBA Interface Specification (section 4.4) leaves open the state
after a boundary cut when a commit is decided at the next sync. The early
syncs of each sweep are given in the table below. The ``_every`` run is part
of ``make test-long``.

=================================  =============================================
Test                               Early sync
=================================  =============================================
``top_early_sync_boundary``        48, 50, ..., 76 cycles after the sync
``top_early_sync_boundary_every``  48 to 77 cycles after the sync
``top_early_sync_capacity``        -2 to 12 cycles from the start of the
                                   capacity phase of the build before
=================================  =============================================

Each sweep fails when an early sync cuts no build, when no cut of the sweep
is in the phase that it names, or when the aborted maps, the cuts read, the
model's replays and the overrun counter differ from the number of early
syncs. The capacity sweep takes the start of the capacity phase from the
sequencer's phase inside the block, so it does not run on a netlist.

``top_sync_last_record`` meets the end of a build with a sync. Port 0 alone
runs 12 to 20 T-CONTs of one tenant with 100 to 120 fixed words each, one
record each, with syncs 34,007 cycles apart. The grant stream stops 100
cycles after every sync and starts again a lead of some cycles before the
next one. The period is one less than a multiple of the eight cycles of the
port wheel, so a lead one less than in the frame before keeps the release
in its place on the wheel and moves the sync one cycle closer to it. The
last record of the map is then queued one cycle later against the sync in
each frame, and stepping the lead down one a frame from a finished map to a
cut one passes the frame in which it is queued in the sync cycle. That map
is finished (Interface Specification, sections 4.4 and 16). The sweep starts
at a lead of 60 and moves by steps of 1 plus a multiple of 8, which keep the
wheel phase, to two frames before the lead at which the first finished map
puts its last record at the sync. In every frame the map must close once,
and an abort record, a rise of the overrun counter, the ``OVERRUN`` cause
and ``PORT_FLAGS.OVERRUN`` must come together or not at all. ``PORT_CUT``
must then read a packing cut, and must keep its value in a frame without an
abort record. The sweep stops two cut maps after the last finished one and
fails unless it saw both. The map checker itself fails any record of a
frame whose map has already closed.

``top_reset_short`` asserts ``rst_n`` five times, for 1 to 5 cycles in turn,
each 2,000 to 5,000 cycles after a sync of a random port while all eight
ports run 64 T-CONTs with a random ``TREADY``. Each reset is asserted just
after an edge at which the pass asked for a demand, a signal inside the
block, and on a netlist at the random point alone. After each the
testbench waits for ``INIT_DONE``, writes the tables, starts traffic and
runs three frames, and then compares the registers, flags, statistics and
interrupt causes of every port with the model, as well as every map.

6. Results
==========

6.1 Coverage
------------

``make coverage`` prints the line and branch percentages, the exclusions with
their reasons and the hit count of every cover point, and writes the missed
lines and arms into its report. Every cover point that no test hits fails
the target, and no point is waived.

The figures below were measured by ``make coverage`` in one run of
``.ci/run`` on this revision, over the data of every test of ``make test``.
The two tests that ended in a listed known failure,
``top_review_late_drain`` and ``model_lag_budget56``, wrote no coverage
data and are not counted.

=====================  ===========  ==========================================
Measure                Target       Measured
=====================  ===========  ==========================================
Line coverage          90% or more  98.97% (5,279 of 5,334 lines)
Branch coverage        90% or more  98.54% (2,095 of 2,126 arms)
Cover points           every one    72 of 72 hit
=====================  ===========  ==========================================

The hits of each cover point in the same ``make coverage`` run, summed over
the tests, are given in the table below.

=======================================  ============
Point                                            Hits
=======================================  ============
``cover_set_aside``                           519,500
``cover_calendar_raise_refuses_skip``          14,019
``cover_calendar_raise_to_wait``               14,019
``cover_calendar_late_refuses_skip``           55,052
``cover_calendar_late_entry_due``               8,183
``cover_calendar_several_ports_queued``     3,122,543
``cover_calendar_every_port_queued``          352,357
``cover_calendar_queue_full``               4,107,029
``cover_calendar_several_ports_taken``         66,161
``cover_calendar_move_with_base``               6,512
``cover_calendar_pop_with_base``                5,575
``cover_calendar_check_and_pop``              250,520
``cover_calendar_check_and_empty``             20,148
``cover_calendar_check_moves``                 80,155
``cover_calendar_check_rides_again``           63,142
``cover_calendar_late_pop_over_bucket``       568,774
``cover_calendar_late_reinsert``                2,617
``cover_calendar_span_walk``                   14,104
``cover_calendar_block_walk``                   6,053
``cover_calendar_wrap``                           453
``cover_calendar_own_block``                        4
``cover_calendar_tag_wrap``                     9,601
``cover_calendar_normalize_twice``                559
``cover_calendar_chain_found``                 20,936
``cover_calendar_chain_empty``                  6,465
``cover_calendar_chain_aside_again``          488,404
``cover_hint_timely``                              70
``cover_hint_far_ahead``                            6
``cover_report_stale``                         11,696
``cover_report_moved``                             17
``cover_pack_split``                               75
``cover_pack_frame_end``                          333
``cover_poll``                                    165
``cover_meet_stats_snapshot``                       9
``cover_close_take_queued``                       668
``cover_abort_take_queued``                         2
``cover_close_after_take``                        841
``cover_zero_count_next_kept``                     48
``cover_zero_count_no_next``                       74
``cover_head_weight_change``                       25
``cover_result_ok``                           357,940
``cover_result_busy``                              42
``cover_result_bad_table``                          2
``cover_result_bad_index``                          1
``cover_result_bad_value``                          2
``cover_result_slverr``                             2
``cover_commit_accepted``                         779
``cover_commit_rejected``                           8
``cover_commit_discarded``                          8
``cover_meet_commit_sync``                          1
``cover_meet_hint_sync``                            1
``cover_meet_report_pass``                        573
``cover_meet_report_sync``                          1
``cover_meet_report_repeat``                        5
``cover_meet_write_commit``                        40
``cover_meet_cmd_ind_cmd``                        836
``cover_meet_sync_init``                            1
``cover_meet_read_reset``                          59
``cover_meet_ind_init``                             1
``cover_meet_stream_reset``                         4
``cover_meet_quiet_pending``                        1
``cover_meet_ports_interleave``                58,017
``cover_hint_late``                                48
``cover_quiet_placed``                              9
``cover_quiet_deferred``                            9
``cover_grant_backpressure``                  328,020
``cover_overrun``                                  80
``cover_reset_boundary``                            3
``cover_reset_pass``                               10
``cover_reset_capacity``                            1
``cover_reset_surplus``                             4
``cover_reset_packing``                             3
=======================================  ============

The directed cases took the wall times below in that run, on an eight-core
machine that also ran other jobs.

=============================  ==========
Test                           Wall time
=============================  ==========
``top_cover_host``             81 s
``top_cover_reset_phases``     67 s
``top_cover_set_aside``        54 s
=============================  ==========

6.2 Surplus lag
---------------

The lag figures below were printed by the tests named.
``make build/test/top_full_load/result`` was run on this revision, with the
dispatch limit and the budget reserve. ``top_weight_raise`` was run on the
revision before them with ``make build/test/top_weight_raise/result``, and
not repeated. The soak was run on an earlier revision, with the close rule
that filed set-aside and next T-CONTs at the end of the late list, in one
run of ``make build/test/top_full_load_soak/result`` with the settings of
``make test-long``, and was not repeated. ``top_budget16`` and
``top_budget16_long`` were run on this revision. Each T-CONT limit is the
bound of section 2.3 for the T-CONT with the largest lag. Every run
compared every map with the model and reported no varied tenant and no
fluid words above the T-CONTs' demand. The runs other than the budget runs
reported no set-aside.

==========================  =====  ================  ==================  ==================================
Test                        Maps   Tenant lag        T-CONT lag          T-CONT with the largest lag
                                   (limit)           (limit)
==========================  =====  ================  ==================  ==================================
``top_full_load``           59     75.1 (1,072)      1,149.8 (6,062.7)   port 5, tenant 14, T-CONT 654
``top_weight_raise``        66     221.9 (1,072)     1,323.2 (6,096.2)   port 0, tenant 3, T-CONT 211
``top_full_load_soak``      1,627  96.8 (1,072)      2,739.3 (5,940.8)   port 5, tenant 10, T-CONT 506
``top_budget16``            25     32.3 (80)         390.5 (2,030.2)     port 3, tenant 14, T-CONT 14
``top_budget16_long``       137    34.2 (80)         1,752.6 (2,033.0)   port 3, tenant 14, T-CONT 14
==========================  =====  ================  ==================  ==================================

The budget runs set T-CONTs aside in every frame (14,468 and 81,460
set-asides), which is outside the conditions of the T-CONT bound, and no
build set ``BUDGET_SHORT``. The T-CONT lag of T-CONT 14 grows with the run,
as in ``model_lag_soak_budget16``, where it exceeds the bound from frame 33
(section 6.3), so a longer run is expected to fail the T-CONT check.

On release 1.0, whose end of a round started the next at
``max(f[i], v[t])``, ``top_full_load_soak`` exceeded the T-CONT bound of
that time, with a largest lag of 4,710.8 words that grew with the run. The
present rule keeps the service owed (Interface Specification, section
13.3), and the soak now stays within the bound over 200 frames.
``top_full_load_long`` and ``top_weight_raise_long`` were not run on this
revision.

6.3 Surplus lag of the reference model
--------------------------------------

The figures below were printed on this revision by the model-only runs of
section 2.4, each measured by ``make build/test/<run>/result`` and all part
of ``make test-long``. The model follows the Changchun-DBA Interface
Specification, sections 13.2 to 13.5, with the dispatch limit ``D``, the
finish tag over the first dispatch of a full round, the budget reserve for
the tenants marked as needy and the ``BUDGET_SHORT`` flag. The limits are
the bounds of section 2.3. The sit-outs count the backlogged tenants that
sat out, and in these runs each of them was a hold that kept a T-CONT. The
runs were repeated with the calendar's span and block lists, and every
figure of the table was the same.

=================================  =====  ================  ===================  =========================  ===========  ========  =============
Run                                Maps   Tenant lag        T-CONT lag           T-CONT with the            Set-asides   Sit-outs  Window moves
                                          (limit)           (limit)              largest lag
=================================  =====  ================  ===================  =========================  ===========  ========  =============
``model_lag_soak``                 1,600  88.5 (1,072)      1,923.6 (5,943.1)    port 0, tenant 10,         0            0         0
                                                                                 T-CONT 58, frame 166
``model_lag_soak_r32_g32``         1,600  34.9 (80)         2,120.2 (2,327.4)    port 0, tenant 9,          875,888      0         0
                                                                                 T-CONT 777, frame 212
``model_lag_soak_r32_g32_mix``     1,600  41.1 (80)         4,482.5 (2,331.8)    port 0, tenant 9,          156,024      0         0
                                                                                 T-CONT 393, frame 158
``model_lag_soak_r1024_g4096``     1,600  609.3 (1,072)     2,181.9 (9,966.6)    port 0, tenant 10,         0            0         0
                                                                                 T-CONT 314, frame 78
``model_lag_soak_r64_g4096``       1,600  56.1 (112)        939.8 (6,388.7)      port 0, tenant 7,          673,360      0         0
                                                                                 T-CONT 295, frame 200
``model_lag_soak_r48_g48``         1,600  52.9 (96)         1,126.2 (2,276.3)    port 0, tenant 7,          767,528      0         0
                                                                                 T-CONT 679, frame 206
``model_lag_soak_r32_g32_h0``      1,600  34.4 (32)         2,129.8 (1,871.2)    port 0, tenant 10,         937,488      0         0
                                                                                 T-CONT 954, frame 178
``model_lag_soak_r32_g32_h8``      1,600  43.5 (40)         2,084.8 (2,288.9)    port 0, tenant 9,          930,728      0         0
                                                                                 T-CONT 841, frame 207
``model_lag_soak_r48_g48_h0``      1,600  35.4 (48)         2,891.1 (1,950.3)    port 0, tenant 10,         851,392      0         0
                                                                                 T-CONT 762, frame 166
``model_lag_soak_budget16``        1,600  43.3 (80)         19,428.0 (2,068.4)   port 0, tenant 14,         603,368      0         372,688
                                                                                 T-CONT 14, frame 212
``model_lag_soak_budget6``         1,600  3,572.2 (80)      19,099.9 (2,067.7)   port 0, tenant 14,         569,736      3,184     378,632
                                                                                 T-CONT 14, frame 212
``model_lag_soak_budget56``        1,600  477,788.2         18,870.5 (5,555.3)   port 0, tenant 11,         0            6,368     0
                                          (1,048)                                T-CONT 443, frame 212
=================================  =====  ================  ===================  =========================  ===========  ========  =============

The dispatches of a build and the builds with ``BUDGET_SHORT`` in the same
runs are listed in the table below.

=================================  ====================  ====================  ======================
Run                                Dispatches a build    Dispatches a build    Builds with
                                   (mean)                (most)                ``BUDGET_SHORT``
=================================  ====================  ====================  ======================
``model_lag_soak``                 490.6                 495                   0
``model_lag_soak_r32_g32``         882.0                 895                   0
``model_lag_soak_r32_g32_mix``     910.2                 960                   0
``model_lag_soak_r1024_g4096``     61.9                  62                    0
``model_lag_soak_r64_g4096``       878.9                 896                   0
``model_lag_soak_r48_g48``         588.8                 600                   0
``model_lag_soak_r32_g32_h0``      1,087.0               1,087                 0
``model_lag_soak_r32_g32_h8``      1,043.0               1,046                 0
``model_lag_soak_r48_g48_h0``      1,446.2               1,448                 0
``model_lag_soak_budget16``        663.3                 667                   0
``model_lag_soak_budget6``         651.0                 653                   1,600
``model_lag_soak_budget56``        391.5                 398                   1,600
=================================  ====================  ====================  ======================

``model_lag_soak``, ``model_lag_soak_r32_g32``,
``model_lag_soak_r1024_g4096``, ``model_lag_soak_r64_g4096`` and
``model_lag_soak_r48_g48`` pass. At a grain of 4,096 words the dispatch
limit is 521 words at a round of 1,024 and 41 words at a round of 64, so a
tenant no longer takes a whole round ahead of the others.
``model_lag_soak_r1024_g4096`` exceeded the tenant bound with 1,275.7 words
before the limit and now stays at 609.3 words. At a round of 48 words with
overheads up to 48 the limit is 33 words, and the tail rule still takes
each round in one dispatch.

The other seven runs fail and are listed as known failures in the
``Makefile``:

* ``model_lag_soak_r32_g32_mix`` keeps the tenant bound, but a T-CONT of
  tenant 9 exceeds its T-CONT bound from frame 112 and the largest lag
  reaches 4,482.5 words against 2,331.8. The run sets T-CONTs aside in
  every frame, which is outside the conditions of the bound (section 2.3).
* ``model_lag_soak_r32_g32_h0`` and ``model_lag_soak_r32_g32_h8`` have
  ``max_alloc + HMAX`` of 32 and 40 words, below the 94 words from which
  the tenant bound is derived. Their tenant lag exceeds the bound, from
  frame 13 with up to 34.4 words against 32 and from frame 83 with up to
  43.5 words against 40. The T-CONT lag of the first also exceeds its bound
  from frame 174.
* ``model_lag_soak_r48_g48_h0`` keeps the tenant bound at 35.4 words
  against 48, below 94 words as well. The limit of 32 words cuts each
  48-word round into dispatches of 32 and 16 words, which doubles the
  dispatches of a build. T-CONTs are set aside in every frame, and the
  T-CONT lag exceeds its bound from frame 97.
* ``model_lag_soak_budget16`` leaves 16 allocations to the surplus phase.
  The reserve gives each of tenants 8 to 15, which hold no guaranteed
  allocation, one of them, so no tenant sits out, ``BUDGET_SHORT`` stays
  clear and the tenant lag is 43.3 words against 80. The allocations are
  still spent early in every frame and T-CONTs are set aside, so the T-CONT
  lag exceeds its bound from frame 33 and grows with the run.
* ``model_lag_soak_budget6`` leaves 6 allocations for the 8 tenants marked
  as needy, so two of them sit out in every build and ``BUDGET_SHORT`` is
  set in all of them. Both bounds are exceeded by far, and the lag grows
  with the run.
* ``model_lag_soak_budget56`` leaves 56 allocations, and tenants 8 to 11
  hold only T-CONTs of 16 to 80 words a frame. Each uses its one reserved
  allocation and sits out once the budget is spent, so ``BUDGET_SHORT`` is
  set in every build. The tenant lag exceeds the bound from frame 13 and
  grows with the run, and the T-CONT lag exceeds its bound from frame 70.

The other settings of the sweep of section 5 (rounds of 32, 80, 128, 1,024
and 38,880 words at grains of 32, 64 and 4,096 words) were run once for 200
frames with ``+round`` and ``+grain`` set, outside make, on the model with
the exact tenant charge but before the close put-back and the kept
reinsert and before the dispatch limit, so no target repeats them and
their figures are not of this revision. All twelve that no run above
covers passed. The closest tenant margins were at a grain of 4,096 words,
112.8 words against 128 at a round of 80 and 159.2 words against 176 at a
round of 128.

6.4 Early syncs
---------------

The early-sync tests of section 5 were run on this revision, each by
``make build/test/<test>/result``, and all three passed. Their figures are
given in the table below.

==========================  ================================  ===============  =========================
Test                        Cuts read from ``PORT_CUT``       Maps compared    Run time (CPU)
==========================  ================================  ===============  =========================
``top_early_sync_pass``     8 in the pass, 231 to 843 visits  137, none        196 s
                                                              differs
``top_early_sync_surplus``  8 in the surplus phase, 94 to     138, none        203 s
                            794 dispatches, 14 or 16 takes,   differs
                            2 with a take queued
``top_early_sync_packing``  8 in the packing phase, 490       128, none        198 s
                            dispatches and 16 takes each      differs
==========================  ================================  ===============  =========================

The pass test found a fault in the first revision with ``PORT_CUT``. The
build started by an early sync after a pass cut sent no record, and
``build_within_deadline_a`` failed on port 0 about 34,160 cycles after that
sync. The tenant scheduler's boundary request is now kept until its
boundary work can start, and the test passes.

The ``_shift`` runs of ``make test-long`` were each run once by
``make build/test/<run>/result``, except ``top_early_sync_surplus_shift401``,
which was run on the same build with the same arguments, and all four
passed. They are listed in the table below.

=====================================  =====================================  ===============
Run                                    Cuts read from ``PORT_CUT``            Maps compared
=====================================  =====================================  ===============
``top_early_sync_pass_shift5``         8 in the pass, 232 to 844 visits       137, none
                                                                              differs
``top_early_sync_surplus_shift3``      8 in the surplus phase, 94 to 794      138, none
                                       dispatches, 2 with a take queued       differs
``top_early_sync_surplus_shift401``    8 in the surplus phase, 142 to 843     138, none
                                       dispatches, 1 with a take queued       differs
``top_early_sync_packing_shift3``      8 in the packing phase                 128, none
                                                                              differs
=====================================  =====================================  ===============

A run shifted by 1,111 cycles placed the early sync of port 7 at 23,433
cycles, which cut the packing phase although the port's first record came
at 24,050 cycles, and the run failed on that check alone. The packing phase
therefore starts more than 600 cycles before the first record, and the
offset rule of section 5 keeps the surplus cuts below that point only for
small shifts. That run was replaced by the 401-cycle run.
