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
expression, so every proved property is written in one of those forms. The
properties of the FIFO and the stream slice sit in their bound checkers and
are read unchanged by the prover and the simulators. Checker text that the
prover cannot read, such as implications, ``$past`` and shadow queues, is
kept under ``ifndef FORMAL``. A harness in ``dv/formal`` instantiates each
unit, asserts reset in the first cycle and leaves every other input free
unless a table below states an assumption.

``make formal`` runs every job and fails on a failed, undecided or crashed
task, or on a task past its time limit. A proof is unbounded when it was
closed by property-directed reachability (``abc pdr``). A bounded check
(``abc bmc3``) holds only for traces from reset up to its depth, which is
given with it. Each bounded job also runs reach tasks, in which one case of
interest is asserted never to happen. Such a task must fail within the
depth, which shows that the bounded check sees that case.

2. Results
==========

The table lists every job of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 34 14 16 20

   * - Unit
     - Properties
     - Kind
     - Sizes
     - Result
   * - ``ccd_fifo``
     - Occupancy stays in range, ready is up exactly when not full and
       valid exactly when not empty. A watched entry stays inside and
       reaches the head unchanged after exactly the entries ahead of it.
     - unbounded
     - depth 1, 3 and 4, width 4
     - proved
   * - ``ccd_axis_slice``
     - At most two beats are held, ready is up while there is room, valid
       is up exactly when a beat is held and the output holds while stalled.
       A watched beat leaves unchanged after exactly the beats ahead of it.
     - unbounded
     - width 4
     - proved
   * - ``ccd_calendar``
     - see section 3
     - bounded, depth 30
     - section 3
     - no failure within the depth

A watched entry is chosen freely by the prover among all pushes, so the
watched-entry property covers every entry. An entry that is lost,
duplicated or reordered puts a different value at the head when the watched
one is due.

3. Calendar lists
=================

3.1 Sizes
---------

The calendar takes its sizes from the block package. The job writes a copy
of the package with the sizes below into ``build/formal/sizes`` and reads
the calendar sources unchanged. The port count stays at eight, because the
slot plan of the calendar depends on the eight-cycle turn of the port
wheel.

========================  ========  =======
Constant                  Shipped   Proof
========================  ========  =======
``PORTS``                 8         8
``TCONTS``                1,024     4
``TENANTS``               16        2
``TAG_W``                 32        7
``BUCKET_SHIFT``          16        2
``BUCKETS``               64        8
========================  ========  =======

The widths derived from these constants are set to match. The occupancy map
is searched in eight groups at the shipped size and in four at the proof
size. Requests are issued on port 4 only, and the other ports stay idle.
Port 4 is chosen because the initialization sweep ends in its issue cycle.

3.2 Properties
--------------

The harness keeps two shadows of list membership. The response shadow
follows the responses of each port in order. The pipeline shadow follows
the unlink at stage 3 and the link at stage 4. The properties below are
checked in every cycle up to the depth.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - outstanding requests
     - at most one request is held and one is in flight per port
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
   * - node entry matches
     - the node entry read at stage 1 is linked exactly when the node is
       listed, and names its list
   * - unlink of a member
     - only a listed node is unlinked, its neighbours differ from it and are
       on its list
   * - head step
     - a pop or a wait move takes a node with no predecessor
   * - link of a non-member
     - a node is linked only when it is on no list
   * - list end
     - the head or tail that a node is linked to is on the target list

The first five are also concurrent assertions of the calendar checker. The
last five match assertions that the checker makes against its own shadow of
list membership.

3.3 Depth and reach
-------------------

The sweep ends 4 cycles after reset, and port 4 issues in cycles 4, 12, 20
and 28. Depth 30 therefore covers every sequence of up to three operations
on one port, or an insert followed by a select that takes two turns. Longer
sequences are not covered. The reach tasks fail at the frames below, each
within the depth.

=====================================================  =======
Case                                                   Frame
=====================================================  =======
select that finds a node                               28
remove that finds a node                               20
select that may raise and finds nothing                20
reinsert of a listed node                              20
insert that moves a node to another tenant             20
=====================================================  =======

The three calendar rows of the mutant table, which are deliberate test bugs,
were applied by hand to copies of the calendar, and the bounded task of
``make formal`` was run on each copy. No make target repeats these runs.

=====  ===============================================  =============================
Row    Change                                           Result
=====  ===============================================  =============================
M01    ``was_tail`` inverted at stage 3                 list end fails, frame 26
M24    stage 1 link read turned into a write            not found within depth 30
M27    base of a normalize taken from the wrong source  not found within depth 30
=====  ===============================================  =============================

M24 and M27 need more operations on one port than depth 30 allows before
their effect reaches a checked value. An earlier form of the harness,
without the pipeline shadow and with requests on port 0, did not find M01
at depth 32 either.

4. Not proved
=============

The properties below were not proved. Each is checked in simulation only,
by the assertion or testbench check named.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Property
     - Reason
     - Checked instead by
   * - records of one map in ascending start order without overlap
     - The order follows from the regions of the placer, the grant table
       and the packing turns together. A proof of the packer alone needs
       assumptions for the regions, the configuration and the build phases
       that match the placer and the sequencer, and these were not written.
     - ``records_ascending_a`` of the packer checker
   * - every burst carries its profile's overhead
     - as above
     - ``burst_carries_overhead_a`` of the packer checker
   * - allocation budget stays within 0 to 256
     - No harness of the tenant scheduler was built. The budget is tested at
       stage 3 and decremented at stage 5, so a proof also needs the
       assumption that the capacity report never reaches a port while a
       take of that port is in flight.
     - none yet
   * - a surplus dispatch grants 16 words or more or ends a round
     - no harness of the tenant scheduler, as above
     - ``grant_or_round_end_a`` of the tenant scheduler checker
   * - a port's build ends within its bound
     - The sequencer ends a build when every member unit reports done, or
       aborts it at the next sync. The bound depends on the work of the
       member units, chiefly the surplus loop, which was not modelled.
     - the deadline check of the map checker in the top-level tests
   * - calendar lists beyond depth 30
     - Induction does not close on the list memories without further
       invariants, and a deeper bounded check takes longer than the target
       allows.
     - the calendar checker in the calendar unit tests

The bounded calendar check did not find two of the three calendar rows of
the mutant table, as listed in section 3.3.

5. Second simulator
===================

``make test-sim2`` runs the ``top_guaranteed`` test in the second simulator,
in four states, with the checkers of every unit bound. The run is judged
like a test of ``make test``: the exit code, any error or failed assertion
in the log, and the TEST PASSED line.

The second simulator does not read the Verilator configuration files of the
testbench list, so they are left out of its run. It also starts the initial
procedures in another order than Verilator. The order is not defined by the
language, and the test selection now waits for the host driver handle before
it reads it.

The frame sequencer checker first failed in this run, on ``wheel_steps_a``
in the cycle after reset is released, because ``disable iff`` reads the
current reset while ``$past`` returns the value under reset. The assertion
now starts only after a cycle out of reset. The top-level tests of both
simulators bind every unit checker since that change.

The last run of ``make test-sim2`` passed. It compared 64 maps with the
model without a difference. The same run reported a ``unique case`` with no
matching item in ``ccd_ingest_update`` twice before reset, which is a
warning and does not fail it.
