.. ==========================================================================
.. microarchitecture.rst  Changchun-DBA microarchitecture
.. ==========================================================================

===================================
Changchun-DBA Microarchitecture
===================================

1. Organization
===============

One set of logic serves the eight ports through a port wheel. The frame
sequencer runs a free counter ``seq_wheel_port`` that steps 0 to 7 once per
cycle, and the cycle in which it equals ``p`` is the issue cycle of port
``p``. A unit issues at most one operation of port ``p`` in that cycle. The
next operation of the same port is issued eight cycles later, so a
read-modify-write of per-port state that completes within eight cycles needs
no bypass.

Every per-port table is split into eight banks, one per port, and each bank
belongs to exactly one unit. An operation issued for port ``p`` owns bank
``p`` for the eight cycles that follow and may make several accesses to it
at fixed cycle offsets. Each unit documents its slot plan in its own source.

The units are listed in the table below.

======================  ==============================================================
Module                  Holds
======================  ==============================================================
``ccd_frame_seq``       wheel, frame counts, build phase per port, overrun
``ccd_report_ingest``   report FIFO, ingest table (reports, history, accumulator)
``ccd_sla_engine``      the pass, SLA state table (buckets, recorded values)
``ccd_cfg_bank``        two-generation tables, dirty maps, admission sums, commit
``ccd_tcont_sched``     T-CONT tag table, rounds, pass updates, current and next
``ccd_calendar``        node memory, bucket, span, block and late lists, occupancy maps
``ccd_tenant_sched``    tenant tags, virtual time, tokens, the dispatch loop
``ccd_placer``          hints, regions of each frame, quiet windows, capacity step
``ccd_packer``          grant table, ONU lists, packing
``ccd_map_writer``      output FIFO, grant stream, history feed, build timing
``ccd_stats``           live and snapshot counters
``ccd_regs``            AXI4-Lite slave, registers, interrupts
======================  ==============================================================

2. Build phases
===============

``ccd_frame_seq`` steps each port through the phases of ``ccd_pkg::phase_e``.
Each phase starts with a one-cycle ``seq_all_phase_start[p]`` and ends when
every unit that takes part has pulsed its done signal for that port. The
phases are listed below with their work and the units whose done pulses end
them.

==========  ============================================  ======================
Phase       Work                                          Done from
==========  ============================================  ======================
BOUNDARY    flip, tenant clamps, regions, input fences    cfg, tns, plc, ing
PASS        one visit per T-CONT                          sla
CAPACITY    quiet window, capacity and budget             plc
SURPLUS     dispatch loop                                 tns
PACKING     bursts and records                            pck
==========  ============================================  ======================

A sync starts the boundary phase at once when the port is idle. The
configuration bank first decides the flip, which takes 10 to 17 cycles, or up
to about 50 while a commit's admission check is still running. The report
ingest, the placer and the tenant scheduler read the active tables in their
boundary work, so the sequencer gives them a late boundary start
(``seq_all_phase_start_late[p]``) in the cycle of the bank's boundary done.

The packer gives its done in the cycle in which the map writer takes the
last record of the map. A sync in that cycle therefore finds the map
finished, as the Interface Specification, sections 4.4 and 16, requires. The
other done signals are registered and come one cycle after the last write of
their work (section 2.4).

A sync that finds the port in another phase is an overrun. The sequencer
pulses ``seq_all_abort[p]``, and every unit brings its per-port work to a
consistent stop before it gives its boundary done for the new build. The
tenant scheduler closes its surplus phase as an uncut phase closes once
capacity or candidates run out. It starts no first take of a tenant and no
dispatch after the turn that sees the abort, holds the port for each take
that is still open, the take of a round end sent without one included
(section 2.2), and then hands the close to the T-CONT scheduler, which ends
the open rounds and puts the rest back. The packer stops queuing records,
and the map writer queues the abort record. A surplus phase cut before the
tenant scheduler's first turn in it is not started.

A registered done in the abort cycle reports work of the cut build that
ended in the sync cycle (section 2.4), and the sequencer counts no done in
that cycle. After the abort cycle no unit gives a done for work of the cut
build. Work that an abort meets either stops or runs to its end without a
done, as listed below.

======================  ======================================================
Unit                    Work of the cut build after the abort
======================  ======================================================
``ccd_cfg_bank``        a decision made in the sync cycle or the abort cycle
                        runs to its end, a flip included, without a done
``ccd_report_ingest``   the open fence closes
``ccd_sla_engine``      the pass drains its pipeline and stops
``ccd_tenant_sched``    boundary steps run to their end, the surplus phase
                        closes and sends its statistics, without a done
``ccd_placer``          a boundary job runs to its end without a done, the
                        placement fetch and the capacity step stop
``ccd_packer``          packing stops, an offered record is withdrawn
======================  ======================================================

The bank knows a cut decision by the boundary start that follows it, and
gives no done for it, because the sequencer would count that done as the new
build's decision and give the late start before the new build has decided.
The bank's next decision comes at least ten cycles after the abort. Every
decision, with or without a done, pulses ``cfg_seq_decided[p]`` two cycles
after it, and the sequencer takes ``DECIDED`` from that pulse (section 2.4).
A unit takes a late start in the abort cycle as the new build's, although
the sequencer gives none there. Tenant steps count as the build's own only
when the build's late start came before they began and no abort came since.
A boundary request of a cut build that the tenant scheduler has not yet
served is served together with the new build's request when that comes
first. Otherwise its steps run as the cut build's, and the new build's steps
follow them. The placer opens no placement fetch for a late start that came
before the abort.

The abort comes in the first cycle of the new boundary phase, and the grant
table clears the port's allocations in that cycle, and keeps the
allocation flags that the calendar reads until the pass phase starts
(section 5.1). Work of the cut build
that is already in a pipeline still completes, so that the scheduler state
stays consistent, and its allocations must not reach the new build. The pass
drops the allocation and the tenant beat of every visit that finishes after
its pass was cut. A surplus dispatch decided before the abort still reaches
the packer within one wheel turn of it. The grant table therefore takes an
allocation only in the phase of its source, pass or surplus, and never in the
abort cycle of the allocation's own port, and drops the rest.

The budgets below are given in cycles from the sync, for eight ports at full
load with a commit in every frame. They hold at rounds (``max_alloc``) of
1,024 words and more. The surplus phase at smaller rounds is counted in
section 2.1 and does not fit them.

==========  =========================  =========
Phase       Rate per port              Ends by
==========  =========================  =========
BOUNDARY    16 placements, fences      200
PASS        one T-CONT per turn        8,450
CAPACITY    fixed                      8,500
SURPLUS     see section 2.1            26,500
PACKING     one piece per turn         28,800
drain       one record per cycle       30,900
==========  =========================  =========

2.1 Surplus phase
-----------------

The surplus phase of a port runs on that port's turns. The tenant scheduler
decides at most one dispatch per turn (section 2.2), the T-CONT scheduler
queues the calendar requests of each port in a queue of that port
(section 3.7), and the calendar takes each port's requests on a channel of
its own and issues one step of a port in each turn of that port (section 5).
In the surplus phase no work of one port waits on another port's. The pass
updates of all ports still arrive in one queue (section 3.7).

The work of a build and port is listed below with its cost in port turns,
with ``C`` the capacity at the start of the phase (at most 38,880 words) and
``A`` the allocations that receive surplus words (at most 256).

=================================  ==========================  ===================================
Work                               Count                       Port turns
=================================  ==========================  ===================================
dispatches                         ``M <= C / 24 + A + 17``    one each
round end that does not continue   at most ``M``               two calendar steps (insert, select)
set-asides once the budget is      ``S <= 1,024 - A``          one calendar step each, inside the
spent                                                          select of the take (section 5.3)
moves, base moves and walks        section 5.4                 one step each
close                              ``32 + S`` inserts          one step each, during the packing
                                                               phase
=================================  ==========================  ===================================

The count of dispatches holds for every dispatch limit ``D`` (Interface
Specification, section 13.2), because ``D`` is never below 32 words. A round
shorter than ``max_alloc`` is the last round of its T-CONT, so at most ``A``
rounds are short, and each is one dispatch of at least 16 words. A round of
``max_alloc`` words or more is one dispatch of at least 32 words, or
pieces of ``D`` words and a last piece of 16 words or more. The pieces of
such a round average at least 24 words, and the worst case is a 48-word
round cut by a ``D`` of 32 into 32 and 16 words. A dispatch cut by
``K[t]`` without ending its round stops its tenant, and one cut by the
capacity ends the phase, which adds at most ``TENANTS + 1``. At a given
round, a larger ``D`` cuts each round into no more pieces than a grain of
32 words does, so the sweep at a grain of 32 words gives the most
dispatches of each round. The densest case has one round end for every
two dispatches, so a build of 48-word rounds cut at 32 words needs about
1,620 dispatches and 810 round ends. That is fewer port turns than a build
of 32-word rounds, whose 1,215 dispatches each end a round with two
calendar steps. These counts follow from the rules. The model gives 1,446.2
dispatches a build on average and 1,448 at most at a round and grain of 48
words with every overhead zero (``model_lag_soak_r48_g48_h0``, capacity
about 34,700 words), twice the 725 of the rules before the limit at a grain
of 48. No top-level run measures the last record at a 48-word round, so
that this setting meets the deadline is not shown.

Once the budget is spent, a take of a tenant none of whose calendar entries
holds an allocation ends at once with the tenant sitting out (Interface
Specification, section 13.3, step 1), and nothing is set aside. A select
therefore sets aside only T-CONTs that it meets before an entry with an
allocation, and the allocation count of section 3.7 gives the T-CONT
scheduler this rule without a calendar step. ``S`` is still ``1,024 - A`` at
worst. With T-CONTs of weight 64 that hold 64 surplus words each at a round
of 32 words, every T-CONT served in its first round goes back to the wait
calendar with an allocation, and the next select with the budget spent sets
aside every ready entry before it reaches one of them.

At a round of 1,024 words or more a round spans several dispatches, so its
two calendar steps run in turns in which the tenant dispatches, and the
phase needs about one turn per dispatch plus the set-aside chains. At a
round and grain of 32 words every dispatch ends a round, and the calendar
needs two of the port's turns per round end. A tenant whose take waits for
its select does not stop the port, which goes on with other tenants, so the
turns of a build are about ``M`` plus the calendar steps of the tenants that
are waiting when no other tenant can dispatch. With ``C = 38,880`` and
``A = 256`` the round ends need up to 2,942 calendar steps and a set-aside
chain of ``S`` T-CONTs ``S`` steps. A tenant that has no entry with an
allocation left sits out in the turn of its take, so a port in which every
T-CONT that receives surplus words leaves at the end of its round spends no
turn on set-asides. The close puts the set-aside, next and unserved
current T-CONTs back after the surplus done, while the packing phase runs,
and must end before the boundary work of the next build (section 2.2). The
latest last record of each setting, measured at full load with a commit in
every frame, is in the README.

2.2 Surplus port turn
---------------------

In the surplus phase the tenant scheduler makes one decision for a port in
each wheel turn, at stage 3 of its pipeline, from the winner of the tenant
selection of stages 0 to 2. A winner without a current T-CONT holds the port
for its take, and the held tenant then stands in for the winner until the
take is done. A round end sent without a take holds the port in the same way.
The decision is the first row of the table below whose condition holds.

=====================  =========================================================
Decision               Condition
=====================  =========================================================
Finish a take          the phase would close while a tenant has no current
                       T-CONT and the take of its round end is still open
Close                  no candidate tenant, capacity below the minimum grant
                       plus the largest overhead, or an abort
Dispatch               the winner has a current T-CONT and the T-CONT
                       scheduler's command slot is free
Release                the held tenant has a current T-CONT again
Wait                   the tenant's round end or select is not yet answered,
                       its take still sits in the command slot, or a round end
                       sent without a take holds the port and the T-CONT
                       scheduler is not yet idle for the port
Sit out, zero count    the tenant's take was sent on a zero allocation count
                       and has been answered, its next T-CONT kept
Take the next T-CONT   the tenant has a known next T-CONT, the command slot is
                       free and the budget is sure to be left or sure to be
                       spent
Sit out                the tenant's select has answered that no T-CONT was
                       found, or the tenant has no T-CONT left
Select                 the command slot is free, and the budget is sure to be
                       left or sure to be spent or the tenant's allocation
                       count is not zero
=====================  =========================================================

The take of a round end belongs to that round end, but a take sent with the
round end, and the rest of a set-aside chain, run in later turns while the
port goes on with other tenants. When capacity or candidates run out first,
or an abort comes, the port is held for each tenant whose take is still open, and the phase
closes only after every such take has made a T-CONT current. Such a take
runs with the budget spent or already reserved, and nothing of its tenant
changes in between, so it gives the result it would have given at the round
end. The checker asserts that no take is open when a phase closes
(``take_done_at_close_a``).

A held port is never closed before its take is done. A take of the next
T-CONT promotes it.
When the allocation budget is sure to be spent and the T-CONT holds no
allocation, the take sets it aside instead and asks one select with ``spent``
set in ``cal_req_t``. The calendar sets aside each T-CONT without an
allocation that the select meets (section 2.1), and the T-CONT scheduler
carries out each such answer as a set-aside of its own. The tenant waits only
for the final answer. A select made for a take while the budget is sure to be
spent carries ``spent`` as well, and so does the select of a take that a round
end carries when it sets aside or selects.

The budget that a take may use depends on the tenant's needy mark
(Interface Specification, section 13.3). ``ccd_tenant_budget`` holds the
marks in 16 bits per port. They are set in the first turn of the surplus
phase for every candidate whose allocation count is zero, which is final
then because the phase starts only with the T-CONT scheduler idle for the
port (section 3.7). A mark is cleared at stage 5 by the reservation of a
promotion of its tenant, in the cycle in which the same reservation lowers
the budget, and all marks are cleared when the next surplus phase starts.
A marked tenant has had no current T-CONT in the phase, so it has no round
end in flight, and every open reservation of a round end belongs to an
unmarked tenant. Each port therefore keeps two pairs of flags, registered
from the next values of the budget ``B``, of the open reservations ``O``
of round ends and of the number of marks ``N``, as listed below. A take
sent as a command holds the port until it promotes or sits out, so no
other command take of the port is decided while it may still reserve, and
``O`` needs to count only the round ends.

==============  ========================  ==========================
Taker           Budget sure to be left    Budget sure to be spent
==============  ========================  ==========================
marked          ``B > O``                 ``B == 0``
unmarked        ``B > O + N``             ``B <= N``
==============  ========================  ==========================

A marked reservation lowers ``B`` and ``N`` together, so for an unmarked
taker only the open reservations can lower the budget it may use, and
both of its flags are as sure as those of a marked taker. Stage 3 chooses
the pair by the mark of the tenant of the turn and carries it to the take
of a round end at stage 4. Stage 5 reads the pair of the same tenant again
for the ``spent`` flag of the command and for the zero-count answer, as it
read the one flag of the port before. The turn never sees a mark that its own tenant may still clear,
because a tenant with a reservation in flight sends no take.

A per-port flag is cleared in the first turn of each surplus phase and set
at stage 3 by a sit-out of a tenant that the T-CONT scheduler still reports
as backlogged, which is a sit-out on a zero allocation count with a next
T-CONT kept or calendar entries left. The take of a round end that the
T-CONT scheduler answers at once on a zero count leaves its tenant without
a current T-CONT, and its next win takes again and sits out by the row for
a zero count. The close turn writes the flag to
``PORT_FLAGS.BUDGET_SHORT``. A surplus phase cut before its first turn has
no close turn and leaves the register as it was.

A select, whether a command of its own or the take of a round end, is sent
for a tenant whose allocation count is zero only once the budget is sure to
be left or sure to be spent, because step 1 of the take depends on the
budget for such a tenant and a select made earlier would take a T-CONT out
of its calendar that the specification leaves in place. A round end of such a
tenant that comes while the budget is not sure is sent without a take. The
count of a tenant can change only through its own round ends and selects,
which the rules above keep in order, so the count that the tenant scheduler
sees for a tenant with no round end or select in flight is final.

A take made while the budget is sure to be spent first looks at the
tenant's allocation count (section 3.7). When the count is zero and the take
would set aside the next T-CONT or select, the T-CONT scheduler answers at
once that no T-CONT was found, sends nothing to the calendar and keeps the
next T-CONT, and the tenant sits out. A take of a next T-CONT that holds an
allocation is a promotion and does not look at the count. The tenant
scheduler records the zero flag of the take when it sends it, because a
kept next T-CONT would otherwise look like one still to be taken.

A surplus phase starts its first turn only once the T-CONT scheduler is idle
for the port, so that every pass update of the port has reached the counts
(section 3.7). This wait is part of the phase and costs a few turns at most,
because the pass is done once its last visit has entered the T-CONT
scheduler.

A select is queued behind the port's earlier calendar requests, which the
calendar carries out in order, so its answer is final. A T-CONT found is
taken in the next turn, and with ``spent`` set it always holds an allocation
and takes no budget. No T-CONT found makes the tenant sit out. A select
therefore does not wait for the T-CONT scheduler to be idle for the port. A
sit-out without a select is decided only for a tenant with no T-CONT left in
the scheduler or the calendar and no request in flight, which is exact for
the same reason.

A round end sent without a take still holds the port until the T-CONT
scheduler is idle for it, because nothing else shows whether that round has
continued. The tenant is then released, takes its next T-CONT, selects, or
sits out with the calendar occupancy final.

The turns for which a take holds the port are given below, counted from the
turn of the take's decision to the turn that completes it, with ``k`` the
cost of the select in calendar steps (section 5.4), one step for each T-CONT
set aside on its way, and ``A`` the steps of the port's earlier requests
still to issue. The figures follow from the pipeline offsets of the two
schedulers and the calendar and were not measured.

============================================  ===============================
Take                                          Turns holding the port
============================================  ===============================
promotion                                     1
set-aside or select, T-CONT found             ``A + k + 3``, the last one
                                              being the promotion
set-aside or select, no T-CONT found          ``A + k + 3``, the last one
                                              being the sit-out
set-aside or select, allocation count zero    3, the last one being the
                                              sit-out
round end sent without a take                 until the port is idle, and one
                                              more
============================================  ===============================

A turn sends nothing to the T-CONT scheduler in the following cases:

* the winner's round end waits for its look-ahead select, because the take
  sent with a round end depends on the next T-CONT;
* the command slot still holds the port's previous command;
* the tenant's own round end, take or select is not yet answered;
* a round end sent without a take waits for the port to be idle;
* a tenant sits out, the held tenant is released, or the phase closes.

Only the last case is left to the tenant scheduler alone. While the T-CONT
scheduler is idle for the port, a surplus phase has at most ``TENANTS + 1 +
E`` turns that send nothing, where ``E`` is the number of round ends sent
without a take in that phase. Each tenant sits out at most once or is held
once for its open take at the end of the phase, one turn closes the phase,
and each such round end whose T-CONT continues costs one release turn. The tenant scheduler checker asserts this bound in every
simulation (``phase_idle_turns_bounded_a``), and asserts that no more than
``TENANTS + 1`` such turns come in a row (``idle_turns_bounded_a``). The other
turns wait for the T-CONT scheduler or the calendar, so their number follows
the calendar's answer time and the length of the set-aside chains.

The close turn hands the close of the phase to the T-CONT scheduler
(``SCHED_END_PHASE``) without waiting for the port to be idle. The T-CONT
scheduler starts the close once the port's command slot, pipeline, request
queue and set-aside answers have settled, so a take queued by the last
dispatch is still carried out before the close ends the rounds. The tenant
scheduler sends its 16 statistics beats in the next 16 turns of the port and
then gives its surplus done, so the packing phase runs while the close goes
on. The statistics beats, the grant table, the packer and the map writer take
nothing from the T-CONT scheduler or the calendar, so the close cannot change
them. The tenant scheduler starts its boundary work for the next build only
after the T-CONT scheduler's phase done for the close, and gives its boundary
done after that work, so the pass never meets a calendar still being closed.

An abort that arrives while the close runs leaves the close to run to its
end, and drops the done pulse of the statistics beats when they are still
being sent. The boundary work of the new build waits for the close as above,
so the next pass reads the same scheduler state as after an uncut close.

2.3 Tenant charge
-----------------

A dispatch charges its tenant's start tag by ``floor(n / w[t])`` with
``n = 4,096 * q + r[t]``, and keeps ``n mod w[t]`` as the new remainder
(Interface Specification, section 13.5). The remainder is six bits per port
and tenant, held in registers beside ``S[t]``. The quotient is formed by a
multiply with a table of 64 constants, ``M[w] = ceil(2^(25 + e) / w)`` with
``e = ceil(log2(w))``, and a shift of ``25 + e``. The table is built at
elaboration. The quotient is exact for every ``n`` below ``2^25``, because
``M[w] * w`` exceeds ``2^(25 + e)`` by less than ``w``, which is at most
``2^e``, so the error of the product stays below one part in ``w`` of a
unit. A ``q`` of at most 4,111 words keeps ``n`` below ``2^25``. The
remainder is the low six bits of ``n`` less the quotient times ``w[t]``,
with ``w[t]`` in seven bits and ``M[w]`` in 26. The low six bits of ``n``
are ``r[t]`` itself, because ``4,096 * q`` has none, so only a six-bit
product of the quotient's low bits and ``w[t]`` is needed.

The charge runs in ``ccd_tenant_tags`` beside the increment of ``V``, in
the stages of the port turn listed below. Stage 0 of the port's next turn
reads ``S[t]`` eight cycles after the turn's own stage 0, which is the cycle
after the stage-7 write, so the charge cannot take a further stage.

=====  ===================================================================
Stage  Work
=====  ===================================================================
4      ``M[w]`` and ``e`` from the table, ``r[t]`` read for the winner
5      ``q * M[w]`` as two 13-by-13-bit products, and ``r[t] * M[w]``
6      sum of the three products and shift by ``25 + e``
7      new ``r[t]``, ``S[t]`` plus the quotient, clamp, and the write
=====  ===================================================================

The clamp of the minimum-rate rule compares as before, with the quotient in
place of the rounded increment. It wins only when its tag is strictly
before the charged one, and then also clears ``r[t]``.

The boundary work clears ``r[t]`` wherever it moves ``S[t]`` to ``V``, and
for a tenant whose weight differs from the weight held at the previous
boundary. Each tenant's weight is held for that purpose in six bits per port
and tenant. The flip is decided before the tenant scheduler's boundary
start, so the held weight is the old one and the configuration the new one.
A dispatch reads the remainder as zero while the two weights differ, so
``r[t]`` stays below ``w[t]`` even for a dispatch that a surplus phase cut
by an overrun might still make between the flip and the boundary.

The dispatch limit ``D`` is not held in a register of its own. It is
formed at stage 2 of every turn from ``grain``, ``max_alloc`` and ``HMAX``
of the active generation, which change only at a flip, and is registered
for stage 3 beside the overheads of the profiles. The boundary turns form
it in the same way after the flip has been decided, so the boundary
product takes the ``l`` of the new generation. Stage 3 uses it in place
of ``grain`` for the first cut of a dispatch and passes it on with the
turn. The finish tag ``F[t] = S[t] + INC(l, w[t])`` takes its increment
from the product formed at the boundary, over ``l``, which the grant stage
forms from the ``D`` of the turn as ``max_alloc`` when ``D + 15`` reaches
it and ``D`` otherwise. Every boundary forms the product again for each
tenant, so a flip that changes ``D`` or ``l`` changes every finish tag
there. The rounded tenant increment of the tag unit is formed for that
boundary product only.

2.4 Cut counts
--------------

The state that a cut build leaves is given by its phase and three counts
(Interface Specification, section 4.4). Each count is kept by the unit that
makes the work it counts. The abort comes in the cycle after the sync, and
four cycles after the abort the sequencer sends the phase, ``DECIDED`` and
the counts with ``seq_reg_cut_write[p]``, and the register block stores them
as ``PORT_CUT``. The counts are listed below.

==============  ====================  ==========================================
Count           Kept in               Moves
==============  ====================  ==========================================
``VISITS``      ``ccd_sla_engine``    at each issue of a visit, cleared when a
                                      pass begins
``TAKES``       ``ccd_tenant_sched``  at stage 3, in a turn that starts the
                                      first take of a tenant in the phase
``DISPATCHES``  ``ccd_tenant_sched``  at stage 5, for each dispatch sent to the
                                      T-CONT scheduler
==============  ====================  ==========================================

The tenant counts are cleared in the first boundary turn of a build and at
the start of a surplus phase. A phase whose last done comes in the sync
cycle is taken as ended, and the phase after it is sent. So is a phase whose
last owed done is a registered one that comes in the abort cycle, because
the work it reports ended in the sync cycle. The sequencer records at the
sync which member units still owe their done for that reason. It sends zero
for a count of a phase that the cut build did not start, also when the cut
is sent in the phase after the one it met, so a cut in the boundary phase
never shows the counts of the build before it. ``DECIDED`` is set for every
phase after the boundary, and for a boundary cut when the configuration
bank's done for the cut build came up to the sync cycle, or its decision
pulse in the four cycles after it. A decision of the cut build is made in
the abort cycle at the latest and pulses two cycles later, and the bank's
next decision comes no earlier than ten cycles after the abort.

A visit issued up to the abort cycle finishes its buckets and its scheduler
update, and only its allocation and tenant beat are dropped (section 2), so
``VISITS`` counts every visit whose updates the cut build applied. The pass
stops issuing in the cycle after the abort, and the count is then final. A
poll granted by such a visit moves the start index ``s`` when the cut pass
has drained, as in an uncut pass. The report ingest applies the rules of a
visit only to the entry it visits, and a record stays fresh until a visit
uses it, so an entry that the cut pass did not visit is used by the next
build as if the cut build had not run. The capacity step of a cut build
reports nothing, so a quiet window is neither placed nor deferred by it.

The pass updates of a cut pass can still be in the pass pipeline, the
operation queue or the T-CONT scheduler when the new build's boundary
starts. The tenant scheduler therefore starts its boundary work only when
the pass engine has no pass of the port running or draining
(``sla_tns_pass_busy[p]``) and the T-CONT scheduler is idle for the port, so
its tenant steps read the backlog that the replay reads. In an uncut build
both hold at the boundary already.

A turn decided at stage 3 in the abort cycle does not yet see the abort, so
its take or dispatch is made. Its dispatch reaches stage 5 two cycles later,
and both counts are final three cycles after the abort. Later turns start no
first take and no dispatch. A take already started runs to its end, and so
does the take of a round end that is still open, because the phase closes
only once every take has made a T-CONT current or made its tenant sit out.
This work comes after the abort but belongs to takes and dispatches already
counted, which is what the replay of section 4.4 of the Interface
Specification expects.

A take of a tenant that has already had its first take in the phase belongs
to one of its round ends, even when it runs in a turn of its own, for
example after a round end sent without a take or a round-end take answered
on a zero allocation count. Each port keeps one bit per tenant that marks
the first take, so such a take neither counts in ``TAKES`` nor moves ``V``.
The tenant scheduler writes ``V`` only in a turn that starts the first take
of a tenant or sends a dispatch. A turn that waits on a settling round end
or a busy command slot, or whose dispatch stage 4 holds back, writes
nothing. Such a turn would otherwise raise ``V`` to the smallest start tag of
the candidates without an iteration of the specification to match it, which
a later dispatch turn hides in an uncut phase but a cut leaves in place.

A dispatch decided before the abort reaches the grant table after the
port's boundary clear and is dropped, but its T-CONT holds an allocation in
the replayed phase. The grant table therefore still sets the T-CONT's
allocation flag for such a dispatch until the pass of the new build starts,
so a take that finishes after the abort reads the flag that the replay
reads.

3. Channels between units
=========================

Signals are named ``source_destination_meaning``. ``all`` as a destination
means a broadcast. Per-port vectors are indexed by port. A channel with only
a valid is accepted in every cycle by its receiver. Message types are those
of ``ccd_pkg``.

3.1 Sequencing
--------------

The frame sequencer drives the signals below to every unit, and each unit
returns its own done signals.

===============================  =====  =========  ==========================================
Signal                           Width  From       Meaning
===============================  =====  =========  ==========================================
``seq_wheel_port``               3      seq        current wheel port
``seq_all_init_done``            1      seq        every unit has swept its tables
``seq_all_frame[p]``             16     seq        frame count, the stamp of input transfers
``seq_all_build[p]``             16     seq        ``k`` of the build in progress
``seq_all_phase[p]``             3      seq        phase of the build
``seq_all_phase_start[p]``       1      seq        pulse, a phase begins
``seq_all_phase_start_late[p]``  1      seq        as above, boundary after the flip decision
``seq_all_abort[p]``             1      seq        pulse, overrun
``seq_reg_overrun[p]``           1      seq        ``PORT_FLAGS.OVERRUN``
``seq_reg_cut_write[p]``         1      seq        pulse, ``PORT_CUT`` is written
``seq_reg_cut[p]``               32     seq        ``PORT_CUT`` value, with the write
``cfg_seq_decided[p]``           1      cfg        pulse, a decision, with or without a done
``sla_seq_visits[p]``            11     sla        visits issued in the build
``sla_tns_pass_busy[p]``         1      sla        a pass of the port runs or drains
``tns_seq_takes[p]``             5      tns        takes in step 3 in the build
``tns_seq_dispatches[p]``        12     tns        dispatches in the build
``X_seq_init_done``              1      each unit  the unit has swept its tables
``X_seq_done[p]``                1      each unit  pulse, the unit finished this phase
===============================  =====  =========  ==========================================

The frame count of port ``p`` changes in the cycle after its sync, so a
transfer stamped with ``seq_all_frame[p]`` in the sync cycle takes the count
before the sync, as the Interface Specification, section 4.2, requires.

3.2 Configuration
-----------------

The configuration bank exports the active generation of the small tables as
registers, and answers T-CONT reads with a fixed latency of three cycles. The
pass reads every T-CONT in its pass phase, and the placer reads the T-CONT of
each enabled placement in its boundary phase. ``ccd_cfg_read_share`` merges
the two requesters onto the bank's one read port and returns each answer to
the unit that asked. Both issue only in their port's wheel cycle and in
different phases, so they never meet. The signals of the pass and of the
active generation are listed below.

==============================  ===========  ===========================================
Signal                          From         Meaning
==============================  ===========  ===========================================
``sla_cfg_tcont_req_valid``     sla          read the active T-CONT entry
``sla_cfg_tcont_req_port``      sla          port
``sla_cfg_tcont_req_index``     sla          T-CONT index
``cfg_sla_tcont_rsp_valid``     cfg          three cycles after the request
``cfg_sla_tcont_rsp_entry``     cfg          ``tcont_cfg_t``
``cfg_sla_tcont_rsp_profile``   cfg          profile of the entry's ONU
``cfg_all_tenant[p][t]``        cfg          ``tenant_cfg_t``, active
``cfg_all_profile[p][j]``       cfg          ``profile_cfg_t``, active
``cfg_all_placement[p][n]``     cfg          ``placement_cfg_t``, active
``cfg_all_port[p]``             cfg          ``port_cfg_t``, active
``cfg_all_hmax[p]``             cfg          largest overhead of the port
``cfg_all_flip[p]``             cfg          pulse, the active generation changed
==============================  ===========  ===========================================

Placement lookups from the hint path use ``cfg_all_placement`` directly.
The placer's read requests are ``plc_cfg_tcont_req_*`` and its answers
``cfg_plc_tcont_rsp_*``.

3.3 Pass and scheduler
----------------------

The pass feeds the two schedulers and the packer, and the T-CONT scheduler
drives the calendar, through the signals below.

=====================================  ===========  ===========================================
Signal                                 From         Meaning
=====================================  ===========  ===========================================
``sla_tcs_op_valid``, ``_ready``       sla, tcs     ``pass_op_t``
``sla_tcs_op``                         sla          one per visited T-CONT, ``alloc`` set
                                                    when the visit made a guaranteed
                                                    allocation
``sla_tns_pass_valid``                 sla          per T-CONT with a grant or surplus
``sla_tns_pass_port``                  sla          port
``sla_tns_pass_tenant``                sla          tenant
``sla_tns_pass_guaranteed``            sla          guaranteed words of the T-CONT
``sla_tns_pass_surplus``               sla          surplus demand of the T-CONT
``sla_pck_alloc_valid``                sla          guaranteed allocation
``sla_pck_alloc``                      sla          ``alloc_req_t``
``tcs_cal_req_valid[p]``, ``_ready``   tcs, cal     ``cal_req_t``, one channel per port
``cal_tcs_resp_valid``                 cal          ``cal_resp_t``
``cal_tcs_occupied[p][t]``             cal          tenant has calendar entries
=====================================  ===========  ===========================================

The tenant scheduler and the T-CONT scheduler exchange their own signals.
A dispatch that ends a round carries the take that follows when the T-CONT
does not continue (promote the next T-CONT, set it aside, or select), and
the T-CONT scheduler queues that take itself, so that only the tenant whose
round ended waits for it. Allocation budget reserved by such takes is
tracked until they settle. A T-CONT that may leave the scheduler with no
sure successor still holds the port until its take is answered, because its
tenant may have to sit out.

Section 5 describes how the calendar carries out these requests.

The tenant scheduler closes a surplus phase, at its end or at an abort, only
when the T-CONT scheduler holds no work of the port: no command, no queued
take or follow-on select, no round end in its pipeline and no calendar answer
outstanding. A take queued by the last dispatch of the phase is therefore
carried out before the close ends the rounds.

The tenant scheduler sends dispatches to the packer on
``tns_pck_alloc_valid`` and ``tns_pck_alloc`` (``alloc_req_t``), and asks
whether a T-CONT or an ONU already holds an allocation with
``tns_pck_query_valid``, ``_port``, ``_tcont`` and ``_onu``. The packer
answers one cycle later on ``pck_tns_query_tcont_has`` and
``pck_tns_query_onu_has``, with allocations created up to the cycle of the
query included.

The answers reach the tenant scheduler at its stage 4, after the packer's
share of the period. Stage 4 forms the grant for each answer of the ONU
query, a dispatch size and a round end, from its own register alone, and
the answer only chooses between the two on their way into the stage-5
charge register, as it chooses between no overhead and the profile's. The
two grants are kept nets (``keep`` in ``ccd_tenant_grant``), because
synthesis otherwise formed them with one shared compare and subtraction and
put the answer in front of those, which missed the clock.

3.4 Regions and packing
-----------------------

The signals below carry the regions of each build, the capacity step, the
map records and the grant history.

=================================  ===========  ==========================================
Signal                             From         Meaning
=================================  ===========  ==========================================
``plc_all_region[p][n]``           plc          ``region_t``, ascending ``region_start``
``plc_all_region_count[p]``        plc          regions of the build, 0 to 17
``pck_plc_alloc_count[p]``         pck          allocations after the pass
``pck_plc_alloc_words[p]``         pck          their words
``pck_plc_overhead_words[p]``      pck          overhead of the ONUs holding them
``plc_tns_cap_valid[p]``           plc          pulse, capacity step done
``plc_tns_capacity[p]``            plc          capacity ``C`` (17 bits)
``plc_tns_budget[p]``              plc          allocation budget ``B`` (9 bits)
``pck_map_rec_valid``, ``_ready``  pck, map     ``map_rec_t``
``map_ing_hist_valid``             map          ``hist_update_t``
=================================  ===========  ==========================================

The region list holds placement and hint regions from the boundary phase
and, after the capacity step, a placed quiet window. It is stable from then
until the next boundary. The packer reads it in its packing phase.

The packer reads the next region, the cursor and the words left of a port in
the cycle before that port's turn, from its own register copy of the port
wheel one port ahead, and holds them in registers for the turn. The last
write of the port's previous turn lands at its offset 3, four cycles
earlier, so a cursor moved to a region's end by a burst cut at that region
is already the one read, with the region after it.

3.5 Host side
-------------

The register block passes indirect accesses and commands to the
configuration bank and the statistics, and quiet-window requests to the
placer. Each is a request with a done pulse and a result code
(``ccd_pkg::result_e``). Every ``CMD`` write carries the stamp of its port.
Events for interrupts and statistics are one-cycle pulses with a port, one
per source and cycle. The events and their sources are listed below.

=============================================  =======================================
Events                                         Source
=============================================  =======================================
``ing_evt_dropped``, ``ing_evt_stale``         report ingest
``plc_evt_dropped``, ``plc_evt_late``          placer (hints)
``plc_evt_quiet_placed``, ``_quiet_deferred``  placer
``seq_evt_overrun``, ``seq_evt_build``         frame sequencer
``cfg_evt_commit_done``, ``_commit_rejected``  configuration bank
=============================================  =======================================

The map writer sends each queued grant record's words and tenant to the
statistics, and the tenant scheduler sends, at the end of each surplus
phase, one beat per tenant with its surplus words, unmet words and a starved
flag.

``PORT_FLAGS`` takes ``LAST_ACCEPTED`` and ``LAST_REJECTED`` from the commit
events, ``QUIET_DEFERRED`` from ``plc_reg_quiet_deferred[p]`` and
``OVERRUN`` from ``seq_reg_overrun[p]``, which is set by an overrun and
cleared when the next build finishes. The register block stores
``seq_reg_cut[p]`` as ``PORT_CUT`` when ``seq_reg_cut_write[p]`` is high,
four cycles after the abort (section 2.4). The sequencer sends the overrun
event to the statistics and the interrupt causes in the port's wheel cycle
after that write, so a host that answers the interrupt reads the new value.

3.6 Statistics snapshot
-----------------------

The port counters of ``ccd_stats`` are registers. Each sync of port ``p``
captures them five cycles after the sync, when the drops and late hints of
every record transferred up to the sync cycle have been counted and none
after it. Report drops reach the statistics two cycles after the transfer
and hint events three, and the statistics delay the report drops by one
cycle so that both line up. Build and overrun events are delayed by three
cycles so that they always count after the capture of their own sync.
``cfg_all_flip[p]`` then writes the capture into the snapshot.

The tenant counters sit in the counter RAM with small accumulators that are
folded in one tenant per wheel turn. No tenant count of build ``k`` can
arrive before its pass has ended, and the counts of build ``k-1`` have all
arrived when the boundary phase ends. After a flip, the first fold of each
tenant row after the boundary phase also writes the row into the snapshot,
which takes 16 wheel turns. When sync ``k`` is an overrun, the copy starts
in the cycle after the flip instead. An overrun that cuts a surplus phase
makes the tenant scheduler close that phase and send its 16 tenant beats
before its boundary work, which would hold the copy past its limit. These
beats of the cut build may arrive while the copy is open. The checker of the
statistics asserts that no other tenant count does.

3.7 T-CONT scheduler request queues
-----------------------------------

The T-CONT scheduler holds one calendar request queue per port, and the
head of the queue of port ``p`` drives the request channel of that port.
The signals of one port are listed below. Answers come back on the shared
``cal_tcs_resp_valid`` and ``cal_tcs_resp``, one per cycle, and are matched
to their port by the port field.

================================  ====  ==============================================
Signal                            From  Meaning
================================  ====  ==============================================
``tcs_cal_req_valid[p]``          tcs   the queue of port ``p`` is not empty
``tcs_cal_req[p]``                tcs   ``cal_req_t`` at the head, port field ``p``
``tcs_cal_req_may_raise[p]``      tcs   the select at the head may raise ``v[t]``
``cal_tcs_req_ready[p]``          cal   the head of port ``p`` is taken, never
                                        depends on a valid
================================  ====  ==============================================

Every request is pushed by an operation of its port, at most two per
operation, in the order below. The select of a promote, set-aside or select
command is pushed at stage 1, because it needs only the tenant and ``v[t]``,
and every other request at stage 7. The select of a take made with the budget
spent carries ``spent`` (section 2.2), which the table marks. The two requests
of one operation are written in the same cycle, so both are queued by the next
issue cycle of the port and neither waits for another operation.

================================  ===========================================
Operation                         Requests, in order
================================  ===========================================
pass update, tenant changed       one insert under the new tenant, which
                                  unlinks the node from the old tenant's
                                  calendar, or a remove from the old tenant
                                  when no surplus demand is left
pass update, otherwise            one insert, reinsert or remove, or none
round end that continues          the look-ahead select, when the tenant has
                                  no next T-CONT
round end that does not continue  the insert when 16 words or more remain,
                                  then the select of the take it carries,
                                  spent for a set-aside or select take, or
                                  none when spent and the count is zero
promote                           the look-ahead select
set aside                         the select, spent, or none when the
                                  allocation count is zero
select                            the select, spent when the command says so,
                                  or none when spent and the count is zero
set-aside answer                  none
close of a surplus phase          one insert per current T-CONT whose
                                  round received words and that keeps 16
                                  words or more, then one late insert per
                                  next T-CONT, per current T-CONT whose
                                  round received none, and per set-aside
                                  T-CONT, the last set aside first
================================  ===========================================

The tags of a pass update are formed by the tag unit between stages 2 and
5. When the update leaves its T-CONT in a calendar, the unit also holds the
start tag within ``INC(FRAME_WORDS, wc[i])`` of ``v[t]``, with the bound
taken from a table of the 64 weights that is built at elaboration. The edges
of the window are formed at stage 3 and compared with the start tag at stage
4, and a moved start tag receives its new finish tag at stage 5 like any
other. An update that would otherwise push no request then pushes one
reinsert, so that a T-CONT in a late list keeps its place there (Interface
Specification, section 13.4) and any other is unlinked and filed again
(section 5.3). No pass update pushes more than one request.

A round end that keeps its T-CONT writes the finish tag of the round as the
new start tag, and the new finish tag is formed at stage 6. The continue
test compares the new start tag with the charged ``v[t]`` at stage 6 and
the new finish tag with that of the next T-CONT at stage 7.

The T-CONT scheduler keeps an allocation count ``N[p][t]`` per port and
tenant, the number of the tenant's calendar entries that hold an allocation
in the build, in 11 bits. The allocation flags of a port and its counts
are both cleared when its pass phase starts. By then the close of the
previous surplus phase has ended, because the boundary work waits for it,
and every operation of a cut pass has left the pipeline, so no change from
the previous build can land after the clear.
The pass sets ``alloc`` only for a visit whose allocation it sends to the
grant table, and clears it for a visit whose allocation it drops after an
abort. The operations below change the count at stage 7, and a found answer
can change the count of another tenant of the same port in the same cycle,
so the count has two update paths.

================================  ===========================================
Operation                         Change of ``N[p][t]``
================================  ===========================================
pass update                       +1 for the tenant that holds the T-CONT in
                                  a calendar after the update, when ``alloc``
                                  is set
round end that does not continue  +1 when the T-CONT is inserted, except at
                                  the close
found answer of a select          -1 when the answer's ``has`` is set
================================  ===========================================

A T-CONT visited by the pass held no allocation before its visit, because
the flags were cleared when the pass started, so a removal by a pass update
never lowers the count. An entry with an allocation gets it in the pass or
in a round, and a round ends only at a dispatch, so a round end that inserts
its T-CONT always adds one. No allocation flag of a calendar entry changes
during the surplus phase, since only a current T-CONT receives words. The
filings of the close change no count, because no take reads a count between
the close and the clear at the next pass. Each count keeps a registered zero
flag, which the take reads and which goes to the tenant scheduler as
``tcs_tns_count_zero[p][t]``.

A set-aside command, a select command with ``spent`` set, and the take of a
round end that would set aside or select with ``spent`` set read the count of
their tenant. A command reads it in the cycle it enters the command slot, and
the tenant scheduler records the same flag in that cycle, so that it sits the
tenant out when the answer comes. The round end reads it at stage 7 after
adding its own insert, so only a round end whose T-CONT leaves the scheduler
can read zero. When it is zero, the operation pushes no request, sets nothing
aside, keeps the next T-CONT, and gives the tenant scheduler a final empty
answer for the take in the cycle after stage 7, as the calendar's answer of an
empty select would. Until that answer is given it counts as an answer
outstanding, for the idle report and for the close.

No take of a surplus phase may read the count before every pass update of the
port has been applied at stage 7. The pass gives its done only once the
T-CONT scheduler has taken its last visit at stage 0, which is seven cycles
short of stage 7, and only the capacity step of the placer lies between the
two phases. The tenant scheduler therefore leaves its wait for the surplus
phase only once the T-CONT scheduler reports the port idle, which also means
that the calendar has carried out every request of the pass. The tenant
scheduler sends a take that reads the count only when no round end or select
of the tenant is in flight, so no change of the count is pending for the
tenant when it is read.

The sizes of a queue are given below.

=================================  =====
Item                               Value
=================================  =====
entries per port                   4
requests pushed per operation      0 to 2
free entries needed at stage 0     2
set-aside answers held per port    4
=================================  =====

An operation of port ``p`` enters stage 0 only in the issue cycle of ``p``,
and the previous operation of ``p`` leaves stage 7 in the cycle before. The
room check at stage 0 therefore looks only at the queue of ``p`` and needs
two free entries. No operation of ``p`` is at stage 7 while another is at
stage 1, so a queue takes pushes from one stage at a time. When it fails, the slot of ``p`` goes unused for one wheel
turn and no other port's slot is touched. A dispatch that does not end its
round pushes nothing and is never held.

A select with ``spent`` set may be answered several times. Each answer with
``aside`` set is held in a queue of the port and carried out by a set-aside
answer operation in a later slot of the port, ahead of a held command. The
operation reads the T-CONT's tag entry at stage 1, puts the T-CONT on the
set-aside list of the port in answer order, and takes its weight out of
``W[t]`` at stage 7, exactly as a set-aside command does. It pushes no
request, so it needs no room in the request queue. The calendar answers at
most one link per turn of the port and each operation takes one slot of the
port, so the queue does not grow. Such an answer is not counted
as the answer of a request, and only the final answer clears the tenant's
select in flight and sets its next T-CONT. Because a select waits for the
final answer, the tenant has no current T-CONT while the chain runs and no
charge can read ``W[t]`` before the last set-aside answer operation has
written it.

A round-end dispatch that does not continue carries out its take in its
own operation. It reads the tag entry of the next T-CONT at stage 3, between
its own read at stage 1 and its write at stage 7, and at stage 7 makes that
T-CONT current or sets it aside, clears the next T-CONT and queues the
select behind its insert. The tenant scheduler ends a round with a take only
when no select of that tenant is in flight, so the next T-CONT cannot change
between stage 0 and stage 7.

The close of a surplus phase is handed over before the port has settled.
The phase-end sequence of the port first waits until the port holds no
command, no operation between stages 0 and 7, no request unanswered and no
set-aside answer. Only then does it go through four passes over the
port. It ends the rounds of the current T-CONTs that received words, then
files the next T-CONTs, then the current T-CONTs whose rounds received no
words, and then drains the set-aside list from its tail. The inserts of the
last three passes carry ``late`` in ``cal_req_t``, which puts the node at
the head of the late list of the ready calendar (section 5.3). A tenant's
set-asides were always taken out of its calendar before its current T-CONT,
and that before its next T-CONT, so putting them at the head in the reverse
order leaves the late list in the order in which they were taken out. A
held command is not replaced by the close command. The T-CONT scheduler
reports the port idle to the tenant scheduler only when all of these are
clear and no close is running. The close gives its phase done only when
every request that it pushed has been answered, so the request queue of the
port is empty when the next pass starts.

A round received words when the ``served`` count of its round state is not
zero, so the close keeps no flag of its own for it. The unserved current
T-CONT is put back by a restore operation, which clears the current T-CONT
at stage 0 and files the tag entry unchanged at stage 7. The set-aside list
of a port is one RAM written at its tail. A register holds the address of
the last entry beside the tail pointer, so the drain reads the last T-CONT
set aside first without a decrement on the memory address.

The commands, set-aside answers, set-aside lists, phase-end sequences and
request counts are all held per port, so no state of one port waits on
another. Two shared
paths remain. The pass updates arrive from the pass in one queue in wheel
order, and a pass update that found its port's request queue full would hold
that queue head and delay the pass updates of every port by one wheel turn.
This cannot happen. A pass update pushes at most one request, the pass gives
a port at most one update per turn of the port, and in the pass phase the
calendar takes a request of the port in every turn in which one is queued,
since no select, set-aside answer or close of the port runs then. The queue
of a port therefore holds at most two requests in the pass phase, and the
room check never fails. A tenant move costs one request for this reason: an
insert unlinks a linked node from whatever list holds it, that of another
tenant included (section 5.3). The calendar answers one request per cycle
over all ports.

4. Memories
===========

Tables over 4,096 bits are ``ccd_ram_sp`` or ``ccd_ram_1r1w`` instances, one
per port, and map to the ASAP7 macros. The table below gives the plan per
port.

==========================  =======  =========  =================================
Table                       Entries  Bits       Owner
==========================  =======  =========  =================================
T-CONT configuration        1,024    208        cfg (both generations)
ONU configuration           512      2          cfg
ingest state                1,024    350        ing
SLA state                   1,024    about 110  sla
tag table                   1,024    about 110  tcs
calendar nodes              1,024    about 90   cal
calendar list heads, tails  3,616    20         cal
grant table                 1,024    about 40   pck
statistics                  33       128        sts (live tenants, snapshot)
==========================  =======  =========  =================================

Tenant, profile, placement and port tables, tenant scheduler state,
calendar occupancy maps and hints are registers.

5. Calendar
===========

``ccd_calendar`` holds the ready and wait calendars of every tenant of every
port, as the Interface Specification, section 13.3, defines them. Node
entries, node links and list words sit in per-port RAM banks, and the
occupancy maps, late flags and bases of the calendars are registers. The
unit carries out each request of the T-CONT scheduler as a series of steps,
and issues at most one step of port ``p`` in each issue cycle of port ``p``.
A select made once the allocation budget is spent also runs the chain of
set-asides of its take, reading the allocation flags of the grant table.

Each calendar has 113 lists, which are the 64 buckets, 32 span lists, 16
block lists and the late list. The span and block lists together are the
overflow list of the specification, kept in order of span and block, and
the unit never holds that list as one chain. A list is doubly linked
through the node links, and its list word holds its head and tail. A list
word is read only while its list is marked occupied, so the list word bank
needs no initialization. The node entry holds the tenant and calendar of
its node and names its list by a kind (bucket, span, block or late) and an
index of 6 bits, which is 0 for the late list. The lists of tenant ``t``
and calendar ``c`` (0 for ready, 1 for wait) of one port are placed as
given below.

=============  =========================================  ===================  =================
List           Entries                                    Occupied when        List word address
=============  =========================================  ===================  =================
bucket ``b``   keys of the base's span in bucket ``b``    ``map[b]`` is set    ``{t, c, b}``
span ``s``     keys of the base's block in span ``s``,    ``spans[s]`` is set  ``2048 + {t, c, s}``
               past the horizon
block ``k``    keys of later blocks whose block number    ``blocks[k]`` is     ``3072 + {t, c, k}``
               is ``k`` modulo 16                         set
late           keys behind the base, close filings        ``late`` is set      ``3584 + {t, c}``
=============  =========================================  ===================  =================

The list word bank of a port therefore has 3,616 words of 20 bits. Its RAM
wrapper takes two macros of 2,048 words for that depth, where 2,112 words
took nine of 256, and both shapes are in the macro list of the layout.

The registers of one calendar are listed below, 129 bits in all. A calendar
is empty when ``map``, ``spans``, ``blocks`` and ``late`` are all clear.
``cal_tcs_occupied[p][t]`` is set while either calendar of tenant ``t`` is
not empty, one cycle after the registers.

============  ====  ===================================
Register      Bits  Meaning
============  ====  ===================================
``map``       64    bucket ``b`` is occupied
``spans``     32    span list ``s`` is occupied
``blocks``    16    block list ``k`` is occupied
``late``      1     the late list is occupied
``base``      16    ``cb`` without its low 16 bits
============  ====  ===================================

Bits 15 to 11 of ``base`` are the block of the base, bits 10 to 6 its span
and bits 5 to 0 its bucket. Outside a walk, no bit of ``map`` below the base
bucket and no bit of ``spans`` at or below the base span is set. During a
walk of a span list, the bit of the walked list is that of the base span
until the walk empties it.

The first list of a calendar is its late list when ``late`` is set, and its
base bucket otherwise. The first entry of the calendar is the head of its
first list, after any base move of section 5.3.

5.1 Requests
------------

Every port has its own request channel, and the answers of all ports share
one channel. The signals are listed below.

============================  ==============  ====  ==========================================
Signal                        Type            From  Meaning
============================  ==============  ====  ==========================================
``tcs_cal_req_valid[p]``      1 bit           tcs   request of port ``p`` is valid
``tcs_cal_req[p]``            ``cal_req_t``   tcs   the request, with ``port`` equal to ``p``
``tcs_cal_req_may_raise[p]``  1 bit           tcs   the select may raise ``v[t]``
``cal_tcs_req_ready[p]``      1 bit           cal   the queue of port ``p`` has room
``cal_tcs_resp_valid``        1 bit           cal   an answer is valid
``cal_tcs_resp``              ``cal_resp_t``  cal   the answer, with its port
``cal_tcs_occupied[p][t]``    1 bit           cal   tenant ``t`` has calendar entries
``pck_cal_tcont_has[p][i]``   1 bit           pck   T-CONT ``i`` holds an allocation
============================  ==============  ====  ==========================================

A request of port ``p`` is taken in a cycle in which both
``tcs_cal_req_valid[p]`` and ``cal_tcs_req_ready[p]`` are asserted, and
several ports can be taken in the same cycle. The valid stays asserted with
the request unchanged until the request is taken. The ready of a port is
deasserted during the initialization sweep and while the queue of the port
is full, and never depends on any valid.

Each port has a queue of two requests. Two are enough to hold the insert of
a round end and the select behind it while a select of the same port is
under way. Requests of one port are carried out and answered in the order in
which they were taken. An answer leaves in cycle 7 after the issue cycle of
its port, so two answers never meet.

The ``late`` field of an insert is set only by the close of a surplus phase,
for a set-aside, next or unserved current T-CONT, whose node is never linked
(section 3.7).
The ``spent`` field of a select is set by the T-CONT scheduler when the
select is made for a take while the allocation budget is sure to be spent.
An insert, reinsert, remove or select answers once. A select with ``spent``
set answers once for each T-CONT that it sets aside, and then once more with
its final answer. The answers of a select are listed below.

============  =========  ===========  ==========================================
Answer        ``found``  ``aside``    Meaning
============  =========  ===========  ==========================================
set aside     1          1            ``tcont`` left the calendar without an
                                      allocation, and the select goes on
final, found  1          0            ``tcont`` is the T-CONT of the take
final, empty  0          0            the tenant has no T-CONT to take
============  =========  ===========  ==========================================

Every answer carries the ``v[t]`` of the select, raised when a wait move of
the select raised it. A found answer also carries ``has``, the allocation
flag of its T-CONT as the ``POP`` read it, which the T-CONT scheduler uses
for its allocation count (section 3.7). Requests of the port that were taken after a select
wait until its final answer.

``pck_cal_tcont_has`` is the grant table's register of the T-CONTs that hold
an allocation in the build, per port. A bit is set in the cycle after the
grant table takes an allocation of the T-CONT, from the pass or a surplus
dispatch, and every bit of a port is cleared when its pass phase starts,
and not at an abort. A set-aside chain that an abort finds under way is
completed before the close, and with the flags cleared it would set aside
every entry of its ready calendar and then raise ``v[t]`` through the wait
calendar. Held until the pass, the flags give the chain the same end as
in an uncut phase. It is the bit that the packer gives on
``pck_tns_query_tcont_has`` in the cycle in which it answers a query of
that T-CONT, and the bit from which the grant table decides that an
allocation opens a new T-CONT. The tenant scheduler queries only in its
surplus turns and the grant table takes allocations only in the pass and
surplus phases, so holding the flags from the boundary to the pass changes
neither. An allocation taken in the cycle of the pass start sets its bit
over the clear and counts as a new T-CONT.

5.2 Port turn
-------------

The issue cycle of port ``p`` is the cycle in which ``seq_wheel_port``
equals ``p``. In that cycle the unit issues one step of port ``p``, taken
from the first source below that has one:

1. the next step of a select of port ``p`` that is under way, which the
   planner chose in cycles 5 to 7 of the previous turn of the port;
2. the request at the head of the queue of port ``p``;
3. a request of port ``p`` taken in this cycle while its queue is empty,
   which passes the queue.

An insert, reinsert or remove is one step. A select issues a START, which
opens the select context with its tenant, ``v[t]``, raise flag and spent
flag, and stays under way until its final answer. A select
that was already at the head of its queue in cycle 5 of the previous turn,
while no select of the port was under way, is planned in that turn instead,
and its first planned step issues in place of the START.

Stage ``sN`` of a step runs ``N`` cycles after its issue cycle. The bank of
port ``p`` belongs to the step of port ``p`` for the eight cycles that
follow its issue cycle, and the table below gives the cycles in which each
RAM is accessed. Every access of a step falls within those eight cycles, so
the next step of the same port reads what the previous step wrote without a
bypass.

===========  ==================================  ===================
RAM          Reads                               Writes
===========  ==================================  ===================
node entry   1, and 2 for a wait check           6
prev link    1                                   3 or 4, 6
next link    1, and 2 for a wait check           3, 4, 6
list word    0 for a wait check, 3, 4, and 7     5, 6
             for the planner
===========  ==================================  ===================

The calendar registers are written at the end of cycle 4 and read in cycle 1
by the step and in cycle 5 by the planner. The allocation flag of the node of
a step is read from ``pck_cal_tcont_has`` in cycle 1. The planner reads the
head of the list that the next step starts from in cycle 7, which is the
late list, a bucket, a span list or a block list, and the word arrives in
the issue cycle of that step.

The planner registers the late flag of each calendar at L1 beside its map.
At L2 the flag adds one level of selection to the head address and to the
``NORMALIZE`` decision. The wheel adds the shift of ``spans`` and the
rotation of ``blocks`` to L1, and two find-firsts and the new base of a
``NORMALIZE`` to L2. With them and the riding wait move of section 5.3,
``make synth SYNTH_BUILD=calendar`` meets 3.215 ns at the slow corner with
a worst setup slack of +118.6 ps, on the path from the input
``seq_wheel_port`` to the planner's select context. The worst path between
registers runs from the stage 3 register to the stage 4 register, through
the choice between the two forms of a checking step, with +514.5 ps. The
revision before the riding move gave +357.9 ps on the same input path, and
a cleanup of that revision that keeps its behaviour gave +94.3 ps, so the
slack of that path moves by more than 250 ps between netlists of the same
logic.

A ``POP`` or ``EMPTY`` that carries the check of the first wait entry
``W`` compares the start key of ``W`` with ``v[t]`` in cycle 3, and from
cycle 4 on it is either its own step or the ``MOVE`` of ``W``. The choice
is registered at the end of cycle 3, and no RAM enable or address of
cycles 0 to 3 depends on it. The accesses of such a step are listed below,
with ``n`` the node of the ``POP``, ``X`` the entry behind the unlinked
node, ``T`` the tail of the ready list that ``W`` is filed into and ``L``
the first wait list.

=====  ==========================================  ==========================================
Cycle  ``W`` not due (``POP`` or ``EMPTY``)         ``W`` due (``MOVE`` of ``W``)
=====  ==========================================  ==========================================
0      list word of ``L`` read                      same read
1      entry and links of ``n`` read, registers     same reads
       read
2      entry and next link of ``W`` read            same reads
3      old list word of ``n`` read, comparison      same read, comparison, and the filing
                                                    position of ``W`` against the ready base
4      prev link of ``X`` written, ready base       prev link of the entry behind ``W`` and
       move and map bit written (``POP``)           next link of ``W`` written, target list
                                                    word read, wait and ready registers
                                                    written
5      old list word of ``n`` written               list word of ``L`` written
6      entry of ``n`` written                       entry of ``W``, prev link of ``W``, next
                                                    link of ``T`` and target list word written
=====  ==========================================  ==========================================

``W`` heads ``L``, so it has no prev link, and its next link is read in
cycle 2, when the next link bank is otherwise idle. The old word of ``L``
is the word read in cycle 0, held with the step, because the list word read
of cycle 3 names the list of ``n`` before the comparison is known. Nothing
else of port ``p`` writes that word between cycles 0 and 5. The ride
conditions of section 5.3 leave ``L`` occupied, so the move of ``W`` carries
no wait base move, and it files ``W`` against the ready registers read in
cycle 1, which the step does not change when ``W`` is due. The filing
position of ``W`` is therefore formed in cycle 3 from the node entry read
in cycle 2, in parallel with the comparison, where a ``MOVE`` forms it in
cycle 2.

One step per turn is issued. An insert with the planner's read can take
five of the eight cycles of the list word bank, and a second step of the
same port would have to read what the first writes in cycles 4 to 7, which
needs a bypass that this revision does not have. The unit instead folds the
work of two select steps into one, as section 5.3 describes.

5.3 Steps
---------

The steps and what each does are listed below.

=============  ====================================================  ======
Step           Effect                                                Answer
=============  ====================================================  ======
``INSERT``     unlinks the node if it is linked, then files it       yes
``REMOVE``     unlinks the node if it is linked                      yes
``START``      opens the select context                              no
``NORMALIZE``  moves the base of one calendar to the start of the     no
               span or block of its first occupied span or block
               list, and starts a walk of that list
``WALK``       takes one entry off the walked list and files it      no
               against the new base
``MOVE``       moves the first wait entry to the ready calendar, or  no
               ends the wait checks of the select
``POP``        removes the first ready entry and answers it          found
``EMPTY``      answers that no T-CONT was found                      none
=============  ====================================================  ======

An unlink takes the tenant, calendar and list of the node from its node
entry, so an ``INSERT`` under one tenant of a node linked under another
unlinks it from the other tenant's list, and the same-list and empty-calendar
tests compare the tenant and calendar as well as the list. Such a step writes
the registers of two calendars in cycle 4. Its answer names the new tenant,
and ``found`` is set because the node was linked. The calendar checker
asserts that the step leaves the base of the calendar it unlinks from
(``foreign_unlink_keeps_base_a``), and its list checks compare the maps and
flags of both calendars. The unit testbench moves the head, a middle node,
the tail and the only node of a bucket, a late list, a span list and a
block list to a tenant whose calendar is empty or holds one entry in the
list of the same number, and compares the registers of both tenants and their select order
with its model.

An ``INSERT``, a ``MOVE`` and a ``WALK`` file their node by its key ``x`` in
the calendar as it stands after the node is unlinked. An ``INSERT`` goes to
the ready calendar when its start key is at or before ``v[t]``, or when it
carries ``late``, and to the wait calendar otherwise. The list is chosen as
given below. The node is put at the head of the late list when the insert
carries ``late``, and appended at the tail of its list otherwise.

===============================================  =================  ===================
Condition                                        List               Base
===============================================  =================  ===================
``late`` is set and the calendar is empty        late, head         set to ``x >> 16``
``late`` is set                                  late, head         kept
the calendar is empty                            bucket of ``x``    set to ``x >> 16``
``x`` is behind the base                         late               kept
``x >> 22`` equals ``base >> 6``                 bucket of ``x``    kept
``x >> 27`` equals ``base >> 11``                span of ``x``      kept
otherwise                                        block of ``x``     kept
===============================================  =================  ===================

The bucket of ``x`` is ``(x >> 16) mod 64``, its span ``(x >> 22) mod 32``
and its block ``(x >> 27) mod 16``. Whether ``x`` is behind the base is
taken from ``(x >> 16) - base`` in 16 bits, read as a signed number, which
is the signed reading of the specification because no key is ``2^31`` or
more from ``cb``. The span and block tests compare the upper 10 and 5 bits
of ``x`` with those of the base, and are used only for a key that is not
behind it. An append reads the target list word in cycle 4 when the list is
occupied, writes the next link of the node in cycle 4, and links the node
behind the old tail in cycle 6. A filing at the head of the late list is
the mirror of an append. It reads the late list word in cycle 4 when the
list is occupied, writes the prev link of the node in cycle 4, and links the
node ahead of the old head in cycle 6. A filing sets the map bit or flag
of its list, and an unlink that empties a list clears it.

A reinsert of a node that is in a late list, into the same calendar of the
same tenant, leaves the node where it is (Interface Specification, section
13.4). The step writes no link, no list word and no register, and gives its
answer. It still writes the node entry in cycle 6 with the new keys, because
a later wait check, ``MOVE`` or answer reads them there. The outcomes in a
late list are given below.

=============================  ========  ===================
Late list before               Reinsert  Late list after
=============================  ========  ===================
``[X, N]``                     ``N``     ``[X, N]``
``[N, X]``                     ``N``     ``[N, X]``
``[X, N, Y]``                  ``N``     ``[X, N, Y]``
=============================  ========  ===================

A node can also be filed into the list that already holds it, when its new
key falls in the same bucket, span or block. The step unlinks and appends in
one pass over the list word. The unlink would write the old list word in
cycle 5, after the append has read the same word in cycle 4, so in this
case the old word is not written. The append takes the old head from the
node's next link when the node was the head, and the old tail from its
prev link when the node was the tail, and writes the one list word in
cycle 6. A node that was alone in its list finds the list empty and
becomes its only entry. The outcomes in a bucket are given below.

=============================  ========  ===================
Bucket before                  Reinsert  Bucket after
=============================  ========  ===================
``[X, N]``                     ``N``     ``[X, N]``
``[N, X]``                     ``N``     ``[X, N]``
``[X, N, Y]``                  ``N``     ``[X, Y, N]``
``[N]``, other lists occupied  ``N``     ``[N]``
=============================  ========  ===================

When the calendar holds nothing but ``N``, it is empty once ``N`` is
unlinked, so ``N`` goes to the bucket of its key and sets the base, as an
insert into an empty calendar does.

A ``POP`` of a select with ``spent`` set looks at the allocation flag of the
entry it removes. When the flag is set, or the select is not spent, the
``POP`` gives the final answer. When the flag is clear, the entry is unlinked
as by any ``POP`` and answered as set aside, and the select starts again at
the wait checks, with its raise flag and its ``v[t]``, raised if a ``MOVE``
raised it. The ``POP`` writes the restart into the select context in cycle 3,
before the planner reads the context in cycle 5, so the first step of the
next pass issues in the next turn of the port. A set-aside thus ends one pass
and begins the next without a ``START``, and a ``POP`` whose wait check
finds its entry due moves that entry and sets nothing aside.

A ``MOVE`` moves the entry when its start key is due, or when the select may
raise ``v[t]`` and the ready calendar is empty, in which case ``v[t]`` rises
to that key. When neither holds, the entry stays and the wait checks of the
select end.

A ``MOVE`` or ``POP`` takes the head of the first list of its calendar.
When ``late`` is set, this is the head of the late list. The base then stays
where it is, whatever the buckets, span lists and block lists hold, and no
``NORMALIZE`` is planned for that calendar.

When ``late`` is clear and the base bucket is empty, the base moves by the
rules below, taken in order.

=================================  ==========================================  ===============
Calendar registers                 Base move                                   Step
=================================  ==========================================  ===============
some bit of ``map`` set            the first occupied bucket counting up       carried by the
                                   from the base bucket                        ``MOVE`` or
                                                                               ``POP``
``map`` clear, ``spans`` not       ``{base[15:11], s, 6'd0}`` for the first    ``NORMALIZE``,
clear                              set bit ``s`` above the base span           then a walk
``map`` and ``spans`` clear,       ``{base[15:11] + j, 5'd0, 6'd0}`` for the   ``NORMALIZE``,
``blocks`` not clear               least ``j`` from 1 to 16 whose bit          then a walk
                                   ``(base[14:11] + j) mod 16`` is set
=================================  ==========================================  ===============

A base move within the span is carried by the ``MOVE`` or ``POP`` that takes
the first entry, which writes the new base at the end of cycle 4. No bucket
below the base bucket is occupied, so the find-first on the map rotated to
the base bucket never wraps. A base move to a new span or block is a
``NORMALIZE``, which writes the new base at the end of its cycle 4 and
names the head of the list to be walked. Each following ``WALK`` takes the
head of that list, since the entry before it has left, and the walk ends
with the entry that has no next link. The planner then looks at the
calendar again. After a span walk some bucket is occupied, so the next
``MOVE`` or ``POP`` takes the first of them and carries the base move to
it when the base bucket is empty. After a block walk that filed every entry
into span lists, a second ``NORMALIZE`` follows for the first of those
spans.

The planner shifts ``spans`` down by the base span and rotates ``blocks``
by the base block in L1, beside the rotation of ``map``, and finds the first
set bit of each in L2, where the new base of a ``NORMALIZE`` is formed from
the base and the found index. The search of ``spans`` begins above the base
span, and that of ``blocks`` at the block after the base block and ends at
the base block's own index, which can only hold keys 16 blocks ahead.

The base move belongs to the lookup of the first entry and not to its
removal, so a ``MOVE`` that finds its entry not due and leaves it in the
wait calendar still writes the new base. For example, with the wait base at
0, bucket 0 empty and one wait entry at ``3 * 2^16``, a select with
``v[t] = 2^16`` issues a ``MOVE`` that leaves the entry and moves the base
to ``3 * 2^16``. Keys ``2 * 2^16 + 5`` and ``2^16 + 5`` filed after it go to
the late list in that order. A ``POP`` whose wait check finds its entry due
carries the ``MOVE`` of that entry instead of its own lookup, so it writes
no ready base move.

Each ``WALK`` files its entry against the base that the ``NORMALIZE``
wrote, by the filing table above. An entry of a span list has the base's
span, so it goes to a bucket. An entry of a block list has the base's block,
so it goes to a bucket or a span list. The base is the start of that span or
block, so no walked entry is behind it, and none is filed into the list
being walked. Every ``WALK`` therefore unlinks its entry, and a walk of
``e`` entries takes exactly ``e`` steps.

A ``POP`` or ``EMPTY`` can also carry the check of the first wait entry. The
step then reads the head of the first wait list in its issue cycle and that
node's entry and next link in cycle 2, and compares its start key with
``v[t]`` in cycle 3. The planner names that list in the step, so the address
of the list word does not wait for the registers in the issue cycle. If the
entry is not due, the step completes as a ``POP`` or ``EMPTY`` and the wait
checks end. If it is due, the step becomes the ``MOVE`` of that entry. It
unlinks the entry from its wait list, files it into the ready calendar by
its key and gives no answer, and the select continues as it would after
that ``MOVE``. The step writes no base move of a ready lookup, and it sets
the ready base only as any filing into an empty calendar does. A step that
carries a check unlinks its node in cycle 4 instead of cycle 3, so that no
RAM enable or address of cycles 0 to 3 depends on the comparison (section
5.2).

The planner chooses the steps of a select in the order of the selection
rules. A walk under way continues first. While the wait checks are open,
the wait calendar gets a ``NORMALIZE`` when its late list and every bucket
are empty and a span or block list is occupied, and a ``MOVE`` otherwise,
unless the check can ride on the closing step. The ready calendar then
gets a ``NORMALIZE`` under the same condition, and the select ends with a
``POP``, or with an ``EMPTY`` when the ready calendar is empty. After a
check that moved its entry, the planner looks at both calendars again, so
the next check rides again while the conditions below hold.

The wait check rides on the closing ``POP`` or ``EMPTY`` when all of the
following hold:

* the first list of the wait calendar is occupied, which is the late list
  when ``late`` is set and the base bucket otherwise;
* the select cannot raise ``v[t]`` to the entry, because it may not raise it
  or the ready calendar is not empty;
* the ready calendar needs no ``NORMALIZE``.

The wait checks of a select are skipped when all of the following hold,
because no wait entry can then be due and ``v[t]`` cannot be raised to one:

* ``late`` of the wait calendar is clear and its base bucket is occupied,
  so the first wait entry has a key in the bucket of the base;
* ``v[t]``, as of the request, is behind the wait base bucket by less than
  half the tag range;
* the select is not one that may raise ``v[t]`` while the ready calendar is
  empty. A select may raise it when its tenant has no current T-CONT, which
  is a select or set-aside take, and not a promotion or the look-ahead
  select of a round start.

An entry of the wait late list can be due while ``v[t]`` is behind the wait
base, so an occupied wait late list always keeps the checks.

5.4 Cost and progress bound
---------------------------

An insert, reinsert or remove costs one step. A select costs

``k = s + n + w + m + c + 1``

steps, with the terms given in the table below.

======  ==================================================================
Term    Steps
======  ==================================================================
``s``   1 for the ``START``, 0 when the select was planned ahead
``n``   ``NORMALIZE`` steps, at most ``2m + 4``
``w``   span and block list entries walked, over every walk of the select
``m``   wait entries moved to the ready calendar by a ``MOVE`` or by a
        riding check, each raise included
``c``   1 when a ``MOVE`` finds the first wait entry not due, else 0
``1``   the closing ``POP`` or ``EMPTY``
======  ==================================================================

A lookup of the first entry of a calendar needs at most two ``NORMALIZE``
steps, one for a block and one for a span of that block, since after a span
walk a bucket is occupied. The wait calendar is looked up at the start of
the wait checks and after each move, and the ready calendar once, which
gives the limit on ``n``. Every ``NORMALIZE`` starts the walk of an
occupied list, so ``n`` is also at most ``w``. A select therefore costs at
most ``7 + 3m + w`` steps.

A select that needs no walk, moves no wait entry and finds the first wait
list occupied, or the wait calendar empty, costs two steps, the ``START``
and the closing step, or one when it was planned ahead. A select queued
behind the insert of a round end by cycle 5 of the insert's turn is planned
ahead, so the pair then takes two turns of the port, whether or not the
ready base moves and whether or not the first wait entry is checked. A wait
calendar whose first list is empty costs a ``MOVE`` with the base move, and
``c`` is then 1 when that entry is not due. A due entry whose check rides
costs one step, so a select with ``m`` due moves whose checks all ride and
no walk costs ``m + 1`` steps after its ``START``.

The late list adds no step and no term. Its head is taken by the ``MOVE`` or
``POP`` that would otherwise take the head of the base bucket, and a filing
into it is an append or, for an insert with ``late``, a filing at its head,
one step either way. No ``WALK`` files into it.

A select with ``spent`` set that sets ``a`` T-CONTs aside makes ``a + 1``
passes over the calendars, each a select without its ``START``. Its cost is
the sum of the costs of its passes and one ``START``,

``k = s + n + w + m + c + a + 1``

with ``n``, ``w``, ``m`` and ``c`` now summed over the passes. The
limits above hold for each pass, so ``n`` is at most ``2m + 4a + 4``,
``c`` is at most ``a + 1``, and a spent select costs at most
``7 + 6a + 3m + w`` steps. A pass that
needs no walk and no ``NORMALIZE``, and whose wait checks are skipped or
ride on its closing step and find no due entry, is its ``POP`` or ``EMPTY``
alone. A chain whose passes are all of this kind costs one turn per
set-aside and one for the final answer, after the ``START`` or without it
when the select was planned ahead, and its answers leave the unit exactly
one turn apart.

Each turn of port ``p`` with a request of port ``p`` under way or queued
issues a step of port ``p``, and no other port takes part in that choice.
A request of port ``p`` is therefore answered in cycle 7 of the
``(A + k)``-th turn of port ``p``, counted from the first turn of the port
at or after the cycle in which the request was taken, whatever the other
ports do. ``k`` is the cost of the request and ``A`` the steps still to
issue for the requests of port ``p`` taken before it, of which there are at
most two, one under way and one queued.

The walk term ``w`` is bounded per filing rather than per select. Every
``WALK`` moves its entry from a block list to a span list or a bucket, or
from a span list to a bucket, and no ``WALK`` ever files an entry into a
coarser list than the one it left. Other filings can (a pass update may
move a bucket entry to a block list), but each of them is counted as a
filing. An entry filed into a block list is
therefore walked at most twice before it is filed again, one filed into a
span list at most once, and one filed into a bucket or the late list never.
The walks of any stretch of time are at most twice the filings (inserts,
reinserts and wait moves) of that stretch, plus twice the entries that its
start finds in span and block lists. A port holds at most 1,024 nodes, so
those entries add at most 2,048 steps.

This bound holds over time and not within one select or one build. The
walks that a build defers, because its base never reaches a span or block,
fall to the selects of the next build, and one lookup walks a whole list
however long it is. A select walks at most ``2N + 2m`` entries, where ``N``
is the number of entries in the span and block lists of its tenant when it
starts, so ``w`` is at most 2,048 plus twice the wait moves of the select.
1,020 T-CONTs of one tenant filed with equal keys put all of them in one
span list, which one select walks in 1,020 turns of the port (8,160
cycles), or in one block list, which one select walks twice in 2,040 turns
(16,320 cycles), since the block walk files them all into one span list
and the lookup goes on to that span. When those entries are in the wait
calendar and all due after the walks, the same select also moves each of
them to the ready calendar, one ``MOVE`` per entry. With 1,020 such entries
in one block list of the wait calendar, a select costs about 3,064 turns
(24,512 cycles), within its own bound of ``7 + 3m + w``. The calendar
unit test answers such a select over 1,000 equal wait keys in turn 3,003 of
its port, against the limit of 5,007 that the bound gives it
(``make build/test/calendar/result``). The limits of
this section allow a single select more turns than a frame holds, and the
surplus phase of its port waits for it.

Over a build, the walks are at most twice its filings plus 2,048. With up
to 1,024 pass updates and two filings at each round end, that is several
thousand turns, more than the turns of a surplus phase within the deadline.
The bound therefore does not keep a build within 34,000 cycles of its sync,
and a mass walk and move in one select takes most of a build's time. The mass
move of Design Review, DR-88, ends its map 33,173 cycles after its sync, and
a select that also walks the moved entries again through the ready
calendar's lists would take longer. Whether the spike, the mass move and a
sustained walk load meet the deadline is measured at the top level by
``top_review_overflow_spike``, ``top_review_overflow_mass`` and
``top_review_overflow_walk`` (Test Plan, section 5).

The calendar checker asserts this bound for the oldest request of each port,
with turns counted from the cycle in which it became the oldest, up to its
final answer. The assertions are listed below, with ``a``, ``m`` and ``w``
counted from the answers and the steps.

==================================  ===========================================
Assertion                           Rule
==================================  ===========================================
``update_answered_in_one_turn_a``   an insert, reinsert or remove is answered
                                    within one turn
``select_answered_within_bound_a``  a select is answered within
                                    ``7 + 6a + 3m + w`` turns
``check_due_moves_entry_a``         a ``POP`` or ``EMPTY`` whose check finds
                                    its entry due unlinks exactly that entry
                                    from its wait list, files it into the
                                    ready calendar and gives no answer, and
                                    it writes no base move of a ready lookup
                                    while a filing into an empty ready
                                    calendar still sets the ready base
``check_step_completes_a``          a ``POP`` or ``EMPTY`` that carries a check
                                    either answers or moves the checked entry
``aside_planned_ahead_a``           the select is still under way in the cycle
                                    of a set-aside answer, so its next step is
                                    planned in that turn
``aside_from_spent_select_a``       a set-aside answer is a found answer of a
                                    select with ``spent`` set
``turn_never_idle_a``               a port with work never lets its turn pass
                                    without a step
==================================  ===========================================

The list checks of the calendar checker count every list of the 113 of a
calendar as a list of its own, and compare each bit of ``map``, ``spans``
and ``blocks`` and the flag ``late`` with the size of its list. The
assertions of the base moves and walks are listed below.

====================================  ===========================================
Assertion                             Rule
====================================  ===========================================
``maps_clear_behind_base_a``          no bit of ``map`` below the base bucket and
                                      no bit of ``spans`` below the base span is
                                      set, and the bit of the base span only
                                      while a walk of that calendar is under way
``normalize_with_buckets_clear_a``    a ``NORMALIZE`` is issued only for a
                                      calendar whose ``late`` and ``map`` are
                                      clear and whose ``spans`` or ``blocks``
                                      are not
``normalize_to_first_list_a``         the base that a ``NORMALIZE`` writes is the
                                      start of the first occupied span above
                                      the base span, or when no span list is
                                      occupied, of the first occupied block
                                      counting up from the block after the base
                                      block, and the walk starts at the head of
                                      that list
``walk_only_after_normalize_a``       a ``WALK`` is issued only in a walk that a
                                      ``NORMALIZE`` of the same select, port and
                                      calendar started, and its entry lies in
                                      the list of the base's span or block
``walk_leaves_list_a``                every ``WALK`` unlinks its entry and files
                                      it into a bucket, or from a block list
                                      into a bucket or a span list, and never
                                      into the late list
``filed_by_position_a``               a filing without ``late`` into a calendar
                                      that keeps its base goes to the list that
                                      the filing table gives for its key
====================================  ===========================================

The assertions of the late list are listed below. Those that name the
lookup of a ``MOVE`` or ``POP`` (``late_head_taken_first_a`` and
``base_bucket_empty_before_move_a``) judge the lookup that the step was
planned with, which a ``POP`` whose check finds its entry due has made
as well. Those that name the writes judge what the step did from cycle 4
on, so such a ``POP`` is judged as the ``MOVE`` of its wait entry.

===================================  ============================================
Assertion                            Rule
===================================  ============================================
``late_head_taken_first_a``          a ``MOVE`` or ``POP`` of a calendar with
                                     ``late`` set takes the head of its late
                                     list and carries no base move
``late_head_keeps_base_a``           such a step writes no base of that
                                     calendar, while a wait ``MOVE`` into an
                                     empty ready calendar still sets the ready
                                     base
``late_filed_behind_base_a``         a filing without ``late`` into a
                                     calendar that keeps its base goes to the
                                     late list exactly when its key is behind
                                     that base
``close_filed_late_a``               an ``INSERT`` with ``late`` finds its
                                     node unlinked, goes to the head of the
                                     late list of the ready calendar, and
                                     sets the base only when that calendar
                                     was empty
``late_reinsert_in_place_a``         a reinsert of a node in a late list into
                                     the same calendar of the same tenant
                                     writes no link, list word or register
``filed_list_one_kind_a``            a filed node names a span below 32, a block
                                     below 16, or the late list with index 0
``normalize_with_late_clear_a``      a ``NORMALIZE`` is issued only for a
                                     calendar with ``late`` clear
``base_bucket_empty_before_move_a``  a ``MOVE`` or ``POP`` carries a base move
                                     exactly when ``late`` is clear and the base
                                     bucket is empty
``base_move_to_first_bucket_a``      the carried base is that of the first
                                     occupied bucket counting up from the old
                                     base
``base_move_written_a``              a ``MOVE`` or ``POP`` that carries a base
                                     move writes it at the end of cycle 4,
                                     whether or not its entry moves, unless
                                     the ``POP`` became the ``MOVE`` of a due
                                     wait entry
===================================  ============================================

The calendar proof harness carries the bound, the planned next step and the
idle turn check for one port, and its list shadow holds each bucket, span
list, block list and late list as a list of its own. It lets ``late`` be set only on an ``INSERT`` of a node
that is in no list when the step issues, as the close sends it. The
calendar unit testbench checks that the answers of a chain whose passes need
only their ``POP`` or ``EMPTY`` come exactly one turn apart, also behind an
insert of the same tenant. Its directed cases file into a late list by an
insert and a reinsert, and reinsert the head, the tail, a middle
node and a lone node of a late list, which keep their places, and a lone
node of a bucket. They put nodes at the head of the ready late list by
inserts with ``late``: into an empty calendar, ahead of entries filed behind
the base, with keys ahead of the base and past the horizon, several in a
row, and beside occupied buckets, span lists and block lists, each followed
by the
selects that take them in order. A late node whose new start key is after
``v[t]`` moves to the wait calendar. The directed cases also check a wait
late head both not due and due while ``v[t]`` is behind the wait base, and
leave a wait entry not due after a base move, with later keys filed behind
the moved base. Further directed cases move due wait entries by riding checks, on a
``POP`` and on an ``EMPTY``, from a bucket and from the late list, and in
the second pass of a spent select, and count the steps of the select
against ``m + a + 1`` after its ``START``, with ``a`` its set-asides. The random stream sends inserts with
``late`` for nodes that are in no list. The cases of the span and block walks are listed in
the Test Plan, section 5.
