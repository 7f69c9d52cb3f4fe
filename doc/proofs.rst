.. ==========================================================================
.. proofs.rst  Formal proofs and the second simulator
.. ==========================================================================

=====================================
Changchun-DBA Proofs
=====================================

1. Method
=========

The proofs run in SymbiYosys, which reads the SystemVerilog through slang.
Its reader takes immediate assertions and clocked assertions of one
expression, so every formal property is written in one of those forms. The
bound checkers hold these forms under ``ifdef FORMAL`` beside their
concurrent assertions, which the simulators check. Checker text that the
prover cannot read, such as implications, ``$past`` and shadow queues, is
kept under ``ifndef FORMAL``. A harness in ``dv/formal`` instantiates each
unit, asserts reset in the first cycle and leaves every other input free
unless a table below states an assumption. Configuration that changes only
between builds (the Interface Specification, section 8) is held in a
register that only holds itself, so it takes one free value for the whole
trace.

Some jobs cut part of the unit with ``cutpoint``. A cut output takes a free
value in every cycle, so a property that holds with the cut also holds for
the unit as built. Where a cut part must still keep a rule, the harness
assumes that rule, and the rule is proved on the part by its own job.

``make formal`` runs every SymbiYosys job. A proof task must pass, a
bounded task must find no failure within its depth, and a reach task must
fail within its depth. The target fails when a task ends otherwise, is
undecided or crashes, or when a job runs past its time limit of 1,200 s. A
proof is unbounded when property-directed reachability (``abc pdr``) closes
it. A bounded check (``abc bmc3``) holds only for traces from reset up to
its depth, which is given with it, and finds no failure within that depth
rather than proving the property. Each bounded job also runs reach tasks, in
which one case of interest is asserted never to happen. Such a task fails
within the depth, which shows that the bounded check sees that case.

2. Results
==========

The table lists the six jobs of ``make formal`` with their results. The
time of a job is the wall-clock time of its longest task in the run of
``make formal`` inside one ``.ci/run`` on the present RTL, on an eight-core
machine shared with other work. In that run the six jobs took 4 min 31 s in
all and the second simulator run of section 7 took 38 s.

.. list-table::
   :header-rows: 1
   :widths: 14 36 14 14 12 10

   * - Unit
     - Properties
     - Kind
     - Sizes
     - Result
     - Time
   * - ``ccd_fifo``
     - Occupancy stays in range, ready is up exactly when not full and
       valid exactly when not empty. A watched entry stays inside and
       reaches the head unchanged after exactly the entries ahead of it.
     - unbounded
     - depth 1, 3 and 4, width 4
     - proved
     - 5 s
   * - ``ccd_axis_slice``
     - At most two beats are held, ready is low in reset and up while
       there is room from the first edge after release, valid is up exactly
       when a beat is held and the output holds while stalled. A watched
       beat leaves unchanged after exactly the beats ahead of it.
     - unbounded
     - width 4
     - proved
     - 1 s
   * - ``ccd_calendar``
     - see section 3
     - bounded, depth 30
     - section 3
     - no failure within the depth
     - 4 min 19 s
   * - ``ccd_packer``
     - see section 4
     - bounded, depth 30
     - section 4
     - no failure within the depth
     - 1 min 13 s
   * - ``ccd_tenant_select``
     - Every request is answered three cycles later. A winner is one of the
       candidates of its request, and there is a winner exactly when there
       is a candidate.
     - unbounded
     - shipped
     - proved
     - 26 s
   * - ``ccd_tenant_sched``
     - see section 5
     - bounded, depth 46
     - section 5
     - no failure within the depth
     - 3 min 8 s

The watched-entry properties of the FIFO and the stream slice are made by
one checker, ``ccd_watch_order_sva``, which both unit checkers instantiate.
A watched entry is chosen freely by the prover among all pushes, so the
property covers every entry. An entry that is lost, duplicated or
reordered puts a different value at the head when the watched one is due.

Five faults were applied by hand to copies of the FIFO and the slice, and
both the proof and the unit tests were run on each copy. They are
deliberate test bugs, and no make target repeats these runs. The table
gives the result of each.

=====  ==============================================  ==============================  ======================================
Fault  Change                                          Proof                           Unit tests
=====  ==============================================  ==============================  ======================================
F1     FIFO storage written on valid, not on push      ``watch_in_order_a`` fails      ``fifo`` and ``fifo_single`` fail
F2     FIFO read pointer never wraps                   ``watch_in_order_a`` fails      ``fifo`` and ``fifo_even`` fail
S1     slice output takes its two sources swapped      ``watch_in_order_a`` fails      ``axis_slice`` fails
S2     slice output valid drops a held skid beat       ``watch_in_order_a`` fails      ``axis_slice`` fails
S3     ready and take from skid valid, high in reset   ``ready_low_in_reset_a`` fails  ``axis_slice`` fails
=====  ==============================================  ==============================  ======================================

3. Calendar lists
=================

3.1 Sizes
---------

The calendar takes its sizes from the block package. The job writes a copy
of the package with the sizes below into ``build/formal/sizes/calendar``
and reads the calendar sources unchanged. The port count stays at eight,
because the slot plan of the calendar depends on the eight-cycle turn of the
port wheel.

========================  ========  =======
Constant                  Shipped   Proof
========================  ========  =======
``PORTS``                 8         8
``TCONTS``                1,024     4
``TENANTS``               16        2
``TAG_W``                 32        7
``BUCKET_SHIFT``          16        1
``BUCKETS``               64        4
``SPANS``                 32        2
``BLOCKS``                16        4
========================  ========  =======

The widths derived from these constants are set to match. At both sizes the
bucket, span and block fields fill the tag below its top bit, so the 16
block lists of 2^27 units cover half the tag range as the 4 block lists of
2^4 units do at the proof size. Each calendar has the buckets, the span
lists, the block lists and a late list, which gives 11 lists per calendar
and 44 list words per port at the proof size, against 113 and 3,616 at the
shipped size. The occupancy map is searched in eight groups at the shipped
size and in two at the proof size. Requests are issued on port 4
only, and the other ports stay idle. Port 4 is chosen because the initialization sweep ends in its issue cycle.
The memory banks of the seven idle ports are cut, and the harness asserts
that no stage of the pipeline and no response ever names an idle port. The
allocation flags from the grant table are free in every cycle, so a select
made with the budget spent may set aside any entry that it takes. The
``late`` field of a request is free on an insert of a node that is in no
list when its step issues, which is how the close sends it, and clear
otherwise.

3.2 Properties
--------------

The harness keeps two shadows of list membership for the request port. The
response shadow follows the responses in order. The pipeline shadow follows
the unlink at stage 3 and the link at stage 4. The properties below are
checked in every cycle up to the depth.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - idle ports
     - no response, stage 3 operation, link or neighbour write names an
       idle port
   * - outstanding requests
     - at most two requests are queued and one is in flight per port
   * - port turn used
     - a turn of the request port with a request queued or under way issues
       a step of that port
   * - update in one turn
     - the oldest insert, reinsert or remove of the port is answered in the
       turn in which it became the oldest
   * - select bound
     - the oldest select is answered within ``7 + 6a + 3m + w`` turns of
       the port, with ``a`` set-aside answers, ``m`` moves, those of riding
       wait checks included, and ``w`` span and block entries walked
   * - update finds member
     - an insert, reinsert or remove finds the node exactly when it is in a
       list
   * - remove from own tenant
     - a removed node was listed under the tenant of the response
   * - select takes member
     - a selected node was listed under the selecting tenant
   * - raising select finds node
     - a select that may raise the virtual time finds a node exactly when
       the tenant has one
   * - set-aside answer
     - a set-aside answer is a found answer of a select, and the select is
       still under way in its cycle
   * - late insert
     - an insert with ``late`` links its node into the ready late list of
       its tenant
   * - late reinsert
     - an insert of a node in a late list whose target is that calendar
       neither unlinks nor links it
   * - node entry matches
     - the node entry read at stage 1 is linked exactly when the node is
       listed, and names its list by kind (bucket, span, block or late) and
       index
   * - unlink of a member
     - only a listed node is unlinked, its neighbours differ from it and are
       on its list
   * - head step
     - a pop or a wait move takes a node with no predecessor
   * - link of a non-member
     - a node is linked only when it is on no list
   * - list end
     - the head or tail that a node is linked to is on the target list

The outstanding requests, update, remove, select and raising select
properties are also concurrent assertions of the calendar checker, and the
late insert and late reinsert properties are parts of ``close_filed_late_a``
and ``late_reinsert_in_place_a``. The last five match assertions that the checker makes against its own shadow of
list membership.

3.3 Depth and reach
-------------------

The sweep ends 4 cycles after reset, and port 4 issues in cycles 4, 12, 20
and 28. Depth 30 therefore covers every sequence of up to three operations
on one port, or an insert followed by a select that takes two turns. Longer
sequences are not covered. The reach tasks of ``make formal`` fail at the
frames below, each within the depth.

=====================================================  =======
Case                                                   Frame
=====================================================  =======
select that finds a node                               20
remove that finds a node                               20
select that may raise and finds nothing                20
reinsert of a listed node                              20
insert that moves a node to another tenant             20
wait check that finds its entry due and moves it       16
pop that carries a wait check of an entry not due      24
set-aside answer of a spent select                     20
spent select that sets one aside and ends empty        28
insert filed into a late list                          9
pop or wait move of a late head                        16
reinsert that keeps its node in a late list            16
late insert ahead of an occupied late list             18
=====================================================  =======

A walk needs an entry filed into a bucket, a second filed into a span or
block list, the first taken and a select whose ``NORMALIZE`` starts the
walk, which is more operations on one port than depth 33 allows. No walk
is therefore a reach case, and the rules of the wheel are checked in
simulation by the calendar checker (Microarchitecture, section 5.4) and the
calendar unit test's directed cases (Test Plan, section 5).

The three calendar rows of the Mutant table, which are deliberate test bugs,
were applied by hand to copies of the calendar, and the bounded task was run
at depth 30 on each copy, with the banks of the idle ports cut. No make
target repeats these runs. The table gives the result of each.

=====  ===============================================  =============================
Row    Change                                           Result
=====  ===============================================  =============================
M01    ``was_tail`` inverted at stage 3                 fails, frame 26
M24    stage 1 link read turned into a write            not found within depth 30
M27    base of a normalize taken from the wrong source  not found within depth 30
=====  ===============================================  =============================

M24 and M27 need more operations on one port than depth 30 allows before
their effect reaches a checked value. Two further hand runs, outside every
make target, looked deeper. The bounded task on the M24 copy, run to depth
48, failed at frame 32 after 7 min 13 s, so depth 33 finds M24. The bounded
task on the M27 copy found no failure up to depth 34 in 16 min and was
stopped there.

``make formal-deep`` runs the bounded task alone at depth 33. It is kept
out of ``make formal`` because of its run time. On the revision before the
calendar wheel, with the late list, it found no failure within depth 33, in
12 min 16 s of wall time and 7 min 26 s of process time on a machine shared
with other jobs, and it has not been run on the wheel. On the wheel, at the
sizes above, ``make formal-proofs`` passed all six jobs, and the bounded
task of the calendar found no failure within depth 30 in 4 min 26 s of wall
time and 3 min 5 s of process time on a shared machine. Its reach tasks
failed at the frames of the table above. The hand runs of the Mutant rows
above were made on the calendar before the late list and were not repeated.

4. Packer record order
======================

4.1 Sizes and cuts
------------------

The job reads the packer and its grant table with the sizes below, from a
copy of the package in ``build/formal/sizes/packer``. The node and ONU
memories of the grant table and the storage of its request queues are cut,
so every ONU entry and allocation node that the packing engine reads is
free. The rest of the table runs on free allocation requests. The order of
the records is then checked for whatever the table memories hold.

========================  ========  =======
Constant                  Shipped   Proof
========================  ========  =======
``PORTS``                 8         8
``TCONTS``                1,024     4
``ONUS``                  256       32
``PLACEMENTS``            16        1
========================  ========  =======

With one placement a port has two region slots, enough for a placement and
a quiet window.

4.2 Assumptions
---------------

The harness assumes the rules below of the placer and the sequencer.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - regions
     - free for each port and held for the whole trace, at most the slot
       count, in ascending order without overlap, ending inside the frame
   * - allocation region
     - its payload starts the overhead of its profile after the region
       start, and its words end at the region end
   * - quiet window
     - its payload starts at the region start
   * - packing start
     - a port starts packing only when its previous map was sent or aborted
   * - packing phase
     - the phase of a port is packing while the port packs, except in the
       cycle of an abort
   * - packing ports
     - only ports 0 and 1 pack, so that the check reaches three turns of a
       port, and the two take adjacent slots of the wheel and share the
       output register
   * - profiles
     - free and held for the whole trace

Aborts, the grant stream ready and the build numbers are free.

4.3 Properties
--------------

Both properties are made by ``ccd_map_order_sva``, which is bound at the
packer in the top-level tests and read by the harness. The checker follows
the end of the last record of each open map, and an abort or the last record
of a map closes it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``map_records_ascending_a``
     - every record of a map other than the empty-map record starts at or
       after the end of the record before it
   * - ``map_burst_overhead_a``
     - the first piece of each burst starts at least its profile's overhead
       after the end of the record before it

The reach tasks of ``make formal`` fail at the frames below, each within the
depth.

=====================================================  =======
Case                                                   Frame
=====================================================  =======
first piece of a burst after another record            28
quiet window after another record                      28
last record of a map that is not empty                 20
=====================================================  =======

A piece that follows another piece of the same burst takes four turns of
its port to be sent. A hand reach run for it, outside every make target,
found none within depth 32. Such pieces are therefore not covered by the
bounded check.

5. Tenant scheduler
===================

5.1 Sizes and cuts
------------------

The job reads the tenant scheduler with ``TENANTS`` at 2 and every other
size as shipped, from a copy of the package in
``build/formal/sizes/tenant_sched``. The winner selection is cut, because
its comparator trees are built for sixteen tenants. The harness assumes the
rule that ``ccd_tenant_select`` proves at full size. Each request is
answered three cycles later, a winner is one of the candidates of its
request, and there is a winner exactly when there is a candidate. The tag
unit is cut too, so tags, virtual times and finish tags are free.

5.2 Assumptions
---------------

The harness assumes the rules below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - port configuration
     - free and held for the whole trace, grain from 32 to 4,096 and
       ``max_alloc`` at least 32
   * - profiles and ``HMAX``
     - free and held, no profile overhead above the port's ``HMAX``
   * - tenant configuration
     - free and held
   * - capacity report
     - the budget is at most ``MAX_RECORDS``, and the report reaches a port
       only while its tenant sequence waits or idles

The phases, aborts, the pass, the allocation queries and every signal of
the T-CONT scheduler are free.

5.3 Properties
--------------

The properties are the proof forms of the tenant scheduler checker.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``grant_or_round_end_f``
     - a surplus dispatch grants 16 words or more, or ends a round
   * - ``budget_range_f``
     - the allocation budget of every port stays within 0 to 256
   * - ``budget_no_underflow_f``
     - the budget spent in a cycle never exceeds the budget
   * - ``idle_turns_bounded_f``
     - a port has at most ``TENANTS + 1`` surplus turns in a row without a
       dispatch while the T-CONT scheduler holds no work of it

The reach tasks of ``make formal`` fail at the frames below, each within the
depth.

=====================================================  =======
Case                                                   Frame
=====================================================  =======
dispatch that does not end a round                     44
reservation taken by another T-CONT                    45
=====================================================  =======

A reservation is opened only by a round end that reserves for the next
T-CONT, so the second case also shows such a round end. A port reaches its
surplus phase after five turns at the earliest, and its first dispatch
leaves stage 5 at frame 44. Depth 46 therefore covers the first surplus
turn of the earliest ports and no later one. The end of a surplus phase,
a second build and configuration commits are not reached. A hand run of the
same harness to depth 64, outside every make target, found no failure
within that depth in 5 min 26 s. That depth covers the second surplus turn
of every port.

Because no second build is reached, the check does not cover a reservation
that is still open when a surplus phase ends. Such a reservation is cleared
only when its tenant next shows a current T-CONT, which may be in the next
build, after the capacity report has set a new budget.

6. Not proved
=============

The properties below were not proved. Each is checked in simulation only,
by the assertion or testbench check named.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Property
     - Reason
     - Checked instead by
   * - record order and burst overhead beyond depth 30, and with more than
       two packing ports
     - In a hand run outside every make target, property-directed
       reachability did not close within ten minutes on the packer harness.
       A deeper bounded check takes longer than the CI time target allows.
     - ``map_records_ascending_a`` and ``map_burst_overhead_a`` in the
       top-level tests and the packer unit test
   * - allocation budget and dispatch size beyond depth 46
     - In a hand run outside every make target, property-directed
       reachability did not close within fifteen minutes on the tenant
       harness.
     - ``budget_range_a`` and ``grant_or_round_end_a`` of the tenant
       scheduler checker
   * - a port's build ends within ``DEADLINE`` cycles of its sync
     - The bound depends on the work of every unit of a build, chiefly the
       surplus loop, and holds only for the whole block.
     - ``build_within_deadline_a`` of ``ccd_build_bound_sva``, bound at the
       top level, and the deadline check of the map checker
   * - calendar lists beyond depth 30, or 33 in ``make formal-deep``
     - Induction does not close on the list memories without invariants
       that tie them to the membership shadow, and these are not written. A
       deeper bounded check takes longer than the CI time target allows.
     - the calendar checker in the calendar unit tests
   * - the exact tenant charge and its remainder
     - The tenant harness leaves out the tag unit, and the proof front end
       does not take the checker's implications.
     - ``ccd_tenant_charge_sva``, bound in the tenant scheduler unit test
       and at the top level, which compares each charge with a division of
       its own and keeps the remainder below the weight

``build_within_deadline_a`` counts from each accepted sync of a port until
its build is done and the TLAST record of the port has then been
transferred, and fails when that takes more than ``DEADLINE`` cycles. A
build during which the grant stream was stalled is not judged, because the
deadline holds only for a stream that is never stalled.

7. Second simulator
===================

``make test-sim2``, which ``make formal`` runs beside the proofs, runs the
``top_guaranteed`` test in the second simulator with four-state values and
the checkers of every unit bound, ``ccd_map_order_sva`` and
``ccd_build_bound_sva`` included. The run is judged like a test of
``make test`` by its exit code, any error or failed assertion in the log,
and the TEST PASSED line.

The second simulator does not read the Verilator configuration files of the
testbench list, so they are left out of its run. It also starts the initial
procedures in another order than Verilator. The order is not defined by the
language, so the test selection waits for the host driver handle before it
reads it.

The frame sequencer checker holds ``wheel_steps_a`` off until one cycle
after reset is released. In that first cycle ``disable iff`` reads the
current reset while ``$past`` returns the value under reset, so without
the hold-off the assertion fails in the second simulator. The top-level
tests of both simulators bind every unit checker.

In both simulators ``disable iff`` covers only the cycles of an attempt,
so a ``$past`` of a property judged in a single cycle can reach past a
short reset to a value sampled before it. Every checker property with such
a look-back of ``n`` cycles compares with the sampled value only once ``n``
cycles have passed since reset was released. Before that the history is
taken as idle, so a response that has no request after the release still
fails. A look-back to the first cycle of a longer attempt, as in
``a |=> $stable(b)``, needs no such guard, because a reset during the
attempt disables it.

``make test-sim2`` passes, with 64 maps equal to the model and no violation
of a ``unique case``.
