.. ==========================================================================
.. design_review.rst  Faults found in the plan and their fixes
.. ==========================================================================

==============================
Changchun-DBA Design Review
==============================

1. Method
=========

The architecture plan was reviewed against the requirements before design
work started. Each fault below was shown with a concrete failing case worked
step by step through the plan, and the plan was fixed. A second reading of
the plan added the cases of section 3. The test column names the make target
and the test that covers the case. Tests that do not pass are in the
known-issues list of the README.

2. First review
===============

The table lists the faults of the first review.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - critical
     - Demand aged to zero after four frames of history. A weight-1 tenant's
       T-CONT was granted about once in 50 frames and can only report inside
       a grant, so most of its backlogged T-CONTs were never served again. A
       T-CONT that reported zero once was locked out the same way.
     - Demand is the report less an accumulator of every grant since the
       report, so it never ages to zero. A T-CONT that got no grant for the
       poll interval is polled with the minimum grant, reserved in admission.
     - ``make test``: ``top_all_granted`` (a known failure, which stops at
       its first map past the deadline), ``top_stale_report``
   * - DR-2
     - critical
     - One port-wide quantum under the 256-allocation cap left the frame half
       full at a small quantum, and missed the 1% fairness window at a large
       one.
     - Two grains. The tenant dispatch grain sets fairness, and a per-tenant
       round of up to ``max_alloc`` sets allocation size. At the cap only
       T-CONTs that need a new allocation are set aside.
     - ``make test``: ``top_full_load``
   * - DR-3
     - critical
     - A residual under 16 words at a tenant's head gave a dispatch below the
       minimum grant that charged nothing, so the same tenant won forever. A
       tenant with 7 max-rate tokens did the same.
     - A round takes a tail under 16 words. Nothing under 16 words enters the
       scheduler. A tenant under 16 tokens is not a candidate. Every dispatch
       grants 16 words or more, or ends a round.
     - ``make test``: ``tenant_sched`` (residuals of 64k+1 to 64k+15
       words, a max rate leaving under 16 tokens), progress assertion in the
       tenant scheduler's checker
   * - DR-4
     - critical
     - A split reserve of one overhead per region was too small. A 31-word
       allocation H+30 words before a region cannot be split, so H+30 words
       sat idle, and 17 regions pushed bursts past the frame end. Admission
       left the reserve out.
     - The largest overhead plus 31 words is reserved per region in the
       capacity, in the quiet-window decision and in admission. An assertion
       checks that no burst passes word 38,879.
     - ``make test``: ``packer`` (the H+30 case, 16 regions with a quiet
       window), ``host`` (admission at exactly full)
   * - DR-5
     - major
     - The fixed words of a placed fronthaul T-CONT were both a region and a
       guaranteed grant, so the T-CONT was granted twice.
     - A T-CONT served by a region gets nothing else in that frame.
     - ``make test``: ``top_fronthaul``
   * - DR-6
     - major
     - Placements, a quiet window and splits were outside the 256 cap, so a
       map could hold 290 allocations.
     - The budget deducts guaranteed allocations, polls, two per region and
       two for a placed quiet window. Admission checks the same count.
     - ``make test``, map checker of every top-level test, ``packer``,
       ``top_quiet_window``
   * - DR-7
     - major
     - With a commit every frame, writes made after a commit but before its
       sync were swept into it.
     - A commit closes the port's shadow until the flip or rejection and the
       copy-forward are done. Writes meanwhile are refused ``BUSY``.
     - ``make test``: ``host``, ``top_reconfig``
   * - DR-8
     - major
     - Copy-forward cleared the dirty bit of a moved T-CONT before the pass saw
       it, so the T-CONT stayed in its old tenant's calendar and was granted
       against its old ONU's report.
     - The pass compares the active entry with the tenant, ONU and weights
       recorded in the T-CONT's own state.
     - ``make test``: ``top_reconfig``, ``top_move_report``,
       ``top_move_idle``
   * - DR-9
     - major
     - A weight raised from 1 to 64 moved a finish tag behind the current
       bucket, and find-first reached it 63 buckets later.
     - A key before the calendar base is filed in the base bucket with its
       exact key. "Behind" and "beyond the horizon" are separate wrap-safe
       tests.
     - ``make test``: ``calendar``, ``tcont_sched``,
       ``top_weight_raise``
   * - DR-10
     - major
     - Only idle T-CONT tags were clamped. An idle tenant's tag fell half the
       range behind virtual time and then looked ahead of it.
     - Every idle tenant's start tag is clamped to the port virtual time at
       each boundary.
     - ``make test``: ``tenant_sched`` (a tenant waking after a tag wrap)
   * - DR-11
     - major
     - The dispatch count left out round ends and rate cuts, so the surplus
       phase came too close to the deadline.
     - Recounted to 1,744 dispatches at one per turn, with a grain of at least
       32 words and the calendar selection kept off the dispatch loop by the
       one-ahead next T-CONT.
     - ``make test``: ``top_full_load`` (last record cycle of each port),
       ``top_all_granted`` and ``top_worst_case`` (rounds of 80 and 32
       words), idle-turn bound in the tenant scheduler's checker. The two
       short-round tests fail and are in the known-issues list of the
       README.
   * - DR-12
     - minor
     - One TREADY on the grant stream stops every port, not one.
     - The Interface Specification, sections 4.4 and 18, states that a stall
       stops every packer and that a sync arriving during it is an overrun.
     - ``make test``: ``top_backpressure_overrun``
   * - DR-13
     - minor
     - Grants under 16 words came from a tenant with few tokens and from a
       small assured bucket.
     - A tenant under 16 tokens is not a candidate, and an assured grant under
       16 words waits in its bucket.
     - ``make test``, map checker of every top-level test

3. Second review
================

The table lists the cases of the second reading. Each case failed on the
plan and was fixed as shown.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-14
     - critical
     - A T-CONT reporting 10 words without a fixed component waited for an
       assured grant of 16, got no surplus, and was never polled because a
       poll needed zero demand, so its ONU could never report again. A
       non-reporting T-CONT locked up the same way with a zero estimate.
     - A poll is due for any T-CONT that the pass gives no grant and no
       surplus, once its grant age reaches the poll interval, reporting or
       not. A fully used grant raises the estimate of a non-reporting T-CONT.
     - ``make test``: ``top_stale_report``, ``top_small_demand``
   * - DR-15
     - major
     - A tenant at its maximum rate kept the port virtual time at its start
       tag, so no other tenant was eligible and the surplus phase ended with
       the frame mostly unused.
     - The virtual-time floor is taken over candidates only, and a tenant
       below 16 tokens is not a candidate. A rate-limited tenant is clamped
       to virtual time at the next boundary.
     - ``make test``: ``tenant_sched``
   * - DR-16
     - major
     - With the budget spent, a best-effort T-CONT without an allocation at
       the head of a tenant's calendar made the tenant sit out in every frame,
       although another of its T-CONTs already held an allocation.
     - A T-CONT taken without an allocation when the budget is zero is set
       aside for the rest of the phase, and the tenant takes its next one.
     - ``make test``: ``tenant_sched``
   * - DR-17
     - major
     - Minimum-rate dispatches bypass tag order but are charged to the start
       tag, so a small-weight tenant's tag ran ahead until the wrap-safe
       comparison inverted after some 460 frames.
     - After a minimum-rate dispatch the start tag is limited to virtual time
       plus one ``max_alloc`` at the tenant's weight.
     - ``make test``: ``tenant_sched``
   * - DR-18
     - major
     - The T-CONT level served by finish tag alone, so one weight-64 T-CONT
       among 64 weight-1 T-CONTs took some 63 rounds in a row.
     - Each tenant has a wait calendar by start tag and a ready calendar by
       finish tag, with its own virtual time, and entries move to ready as the
       tenant virtual time passes their bucket.
     - ``make test``: ``calendar``, ``tcont_sched``
   * - DR-19
     - major
     - A quiet window on a port with 256 guaranteed allocations made a map of
       258 records, because admission left the window out of its count.
     - Admission keeps two allocations for a quiet window and the allocation
       it may split, and a placed window takes two from the budget.
     - ``make test``: ``host``, ``top_quiet_window``

4. Review of later changes
==========================

Five changes made after the second reading were reviewed in the same way:
the round-end take with the early calendar select, the packer's early read
of its region and cursor, the grant table's phase rule after an overrun, the
snapshot copy after an overrun, and the abort of a surplus phase before its
first turn. The table lists the cases found. DR-22 was found when DR-21 was
worked through the RTL. No case was found in the snapshot copy.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-20
     - critical
     - The plan skipped the MOVE check of a select when "the base bucket" was
       occupied, nothing was filed ahead of it and the virtual time was
       behind the wait base. A tenant whose only other T-CONT left, with a
       weight-1 T-CONT far ahead in its wait calendar, then sat out in every
       frame, and an entry filed ahead of the wait base was passed over.
     - The plan now names the wait calendar and every condition of the
       skip, including a select that may raise the virtual time on an empty
       ready calendar, as the RTL has them. Since the late list (DR-36) the
       entries filed behind the wait base are those of its late list, and
       an occupied late list refuses the skip.
     - ``make test``: ``top_review_select_wait``,
       ``top_review_select_order``, and the cover points
       ``cover_calendar_raise_refuses_skip`` (``top_cover_set_aside``) and
       ``cover_calendar_late_refuses_skip`` (``top_full_load``)
   * - DR-21
     - critical
     - The plan's close ended only open rounds. When the last dispatch of a
       phase queued the promotion of the next T-CONT, the close would either
       miss that round or run before the take, leaving T-CONTs outside every
       calendar.
     - The plan now states that the close starts only when the T-CONT
       scheduler holds no work of the port, so a queued take is carried out
       first, as the RTL does.
     - ``make test``: ``top_review_close_take``, and the cover points
       ``cover_close_take_queued`` and ``cover_close_after_take``
       (``top_full_load``)
   * - DR-22
     - major
     - A take issued in the turn that saw an abort was marked pending two
       cycles later, after the port had left the surplus phase. It survived
       the close, and the next build started by carrying it out ahead of the
       tenant-level choice.
     - The tenant scheduler issues no take in a turn that sees an abort.
       ``take_within_surplus_a`` checks that no take is pending outside the
       surplus phase.
     - ``make test``: ``tenant_sched``, whose abort scenario fails the
       assertion on the earlier RTL
   * - DR-23
     - major
     - The surplus budget counted one dispatch per turn. With 15 assured and
       49 allocation-less weight-64 T-CONTs in each tenant, each take sets
       aside a chain of T-CONTs one select at a time, and the chains, their
       overflow filings and the close take several thousand port turns.
     - None in this release. The plan states the limit of its budgets, and
       the deadline miss is a known issue.
     - ``make test``: ``top_review_chain_budget`` and
       ``top_review_chain_budget_aligned``, known failures
   * - DR-24
     - minor
     - The plan let the grant table refuse an allocation in "an abort
       cycle", which read literally would drop an assured allocation of
       another port that arrived in the abort cycle of the overrunning one.
     - The plan names the abort of the allocation's own port, as the RTL
       does.
     - ``make test``: ``top_backpressure_overrun`` compares the maps of the
       other ports with the model across each overrun. The exact cycle is
       not forced.
   * - DR-25
     - minor
     - The plan did not describe the packer's early read of its region and
       cursor, so a cursor moved by a burst cut at a region in one turn
       could not be checked against the read for the next.
     - The plan now states that the read comes one cycle before the port's
       turn, four cycles after the last write of its previous turn.
     - ``make test``: ``packer``, ``top_merge_frame_end``

5. Review of the per-port surplus plan
======================================

The plan of the per-port surplus phase (Microarchitecture, sections 2.1,
2.2, 3.7 and 5) and a proposed change of the T-CONT start rule (Interface
Specification, sections 13.3, 13.4 and 20) were reviewed against the
requirements and the specification before the RTL of the set-aside chain
and the background close was written. Both are in this revision. Full-load cases at a round and grain of
32 words, a spent budget, whole tenants set aside, calendar wrap and
overflow, cuts by an early sync, commits that change weights or tenants, and
ports in different phases were worked through, partly by hand and partly
with a small executable model of sections 13.1 to 13.5. The table lists the
cases found. DR-34 was found later, when the full-load sweep was compared
with the model.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-26
     - critical
     - The plan counted no turns for the insert and the select of a round
       end, but the calendar issues one step per port turn and a tenant
       cannot end a round while its own select is in flight. With one
       tenant of 1,024 equal T-CONTs at a round and grain of 32 words each
       dispatch takes three turns, about 4,600 turns in a build, and with
       16 tenants about 2,637 turns, of which 1,580 dispatch nothing.
     - Requests are queued per port, a take of a known next T-CONT does not
       wait for the rest of the port, a tenant waiting for its select does
       not stop the port, the set-aside chain runs inside the calendar and
       the close runs during the packing phase. The loop from a round end
       to the next select answer still takes two to three turns of the
       port, so a port whose only backlogged tenant ends a round at every
       dispatch still waits for it. A calendar that carries the insert and
       the select in one turn would remove that wait. With one tenant of
       1,024 T-CONTs that each drain in one 32-word round, the port has no
       other tenant to serve, and builds still miss the deadline. The
       README gives the measured last records at every round and grain. A
       two-round look-ahead was planned later and reviewed (section 13,
       DR-84 to DR-87), and is not built.
     - ``make test``: ``top_sweep_r32_g32``, ``top_worst_case``,
       ``top_review_late_drain`` (known failure)
   * - DR-27
     - critical
     - Every base move of a calendar whose overflow list is not empty walks
       the whole list, one step per entry, including the entries it leaves
       in place. With two weight-64 T-CONTs and 1,000 weight-1 T-CONTs
       whose start tags are 2^23 ahead of ``v[t]``, a frame takes about
       17,000 walk steps.
     - Not fixed in this revision. A second level of 64 horizon-wide spans,
       each walked when the base enters it, was planned and reviewed before
       any RTL and not adopted. With the horizon sliding from the base, a
       move through the buckets could pass keys held in the next span and
       file them late in filing order rather than key order, and keys
       ``2^28`` or more ahead shared a span with nearer ones, so a lookup
       could take over a hundred steps. An aligned wheel of buckets, span
       lists and block lists was planned later, reviewed and corrected
       (section 13, DR-80 to DR-83), and is built in this revision. Its
       walk is bounded per filing and not per build (DR-82), and one select
       can still outlast the deadline (DR-88).
     - ``make test``: ``top_review_overflow_walk``, which on the wheel met
       the deadline on every map (Test Plan, section 5, DR-94), and
       ``top_review_overflow_spike``. ``make test-long``:
       ``model_overflow_walk``
   * - DR-28
     - critical
     - A commit that moves every backlogged T-CONT of one port to another
       tenant pushes a removal and an insertion per visit. The port's
       request queue fills, and because pass updates of all ports arrive in
       one queue, every port's pass slows to one visit per two turns.
     - An insertion already unlinks a linked node, whatever tenant's list
       holds it, so a move is one insert under the new tenant. With at most
       one request per pass update and one visit per port turn, a port's
       request queue cannot fill in the pass phase, and the shared queue of
       pass updates is never held (Microarchitecture, section 3.7).
     - ``make test``: ``calendar`` (an insert of a node linked under another
       tenant), ``tcont_sched``, and a top-level commit that moves every
       backlogged T-CONT of one port to another tenant, with the pass time
       of every port checked
   * - DR-29
     - major
     - The plan's allocation bit had no write path for a T-CONT that gets a
       guaranteed allocation and stays in its calendar, and bits written
       from a cut build's late work could land after the boundary clear.
     - The chain is to read the grant table's own per-T-CONT allocation
       flags, which take an allocation only in its source's phase and never
       in an abort cycle, and which the packer's query also answers from.
     - ``make test``: ``top_review_chain_budget``,
       ``top_review_chain_budget_aligned``, ``top_cover_set_aside``, and
       ``packer``, which checks the exported flags against the query
       answers
   * - DR-30
     - major
     - "Inside the horizon" in the overflow filing of the Interface
       Specification, section 13.3, can be read as a signed distance below
       ``64 * 2^16`` or as the range from the base upward, and the two
       readings give different ``v[t]`` after a raise.
     - The specification states the signed reading, which the model and the
       RTL already used.
     - None, a change of wording
   * - DR-31
     - major
     - The close files set-aside T-CONTs again in set-aside order, and their
       keys fall behind the ready base, so each goes to the head of the base
       bucket and the close builds a stack. With one tenant of 1,024
       weight-1 T-CONTs at a 32-word round, about half the T-CONTs get no
       service for over 100 frames.
     - Keys behind the base go to the end of a late list, taken first filed
       first (DR-36). Filing the last set-aside first was tried and
       withdrawn (DR-35).
     - ``make test``: ``top_all_granted``
   * - DR-32
     - minor
     - A close still running at the next sync would meet the boundary clamp,
       the statistics snapshot and an abort of the new build.
     - The close runs during the packing phase, the boundary work of the
       next build starts only after it, and an abort leaves it to run to its
       end. ``boundary_after_close_a`` checks that the boundary never meets
       a running close.
     - ``make test``: ``tenant_sched``, ``top_backpressure_overrun``
   * - DR-33
     - minor
     - The plan ran the set-aside chain on any select made with the budget
       spent, which would set aside a next T-CONT chosen one round ahead.
     - Only the select of a take (the tenant has no current T-CONT) runs the
       chain, and ``aside_answer_in_select_a`` checks that a set-aside
       answer belongs to such a select.
     - ``make test``: ``tcont_sched``, ``calendar``
   * - DR-34
     - critical
     - Found while the full-load sweep was compared with the model at a round
       of 128 words. When capacity ran out while a tenant's round-end take
       was still open (a take sent with the round end, or the rest of a
       set-aside chain waiting for the tenant's next win), the surplus phase
       closed at once. The next T-CONT went back ahead of the set-aside
       ones and the chain stopped part way, so later maps differed from the
       specification's (88 of 112 maps in ``top_sweep_r128_g4096``). The
       release RTL has the same close, where deadline misses hid it.
     - Before it closes a phase without an abort, the tenant scheduler holds
       the port for each tenant whose take is open until the take has made
       a T-CONT current. ``take_done_at_close_a`` checks that no take is
       open at such a close.
     - ``make test``: ``top_sweep_r128_g4096``

6. Review of the order of owed T-CONTs
======================================

The filing of keys behind a calendar's base was reviewed twice with only the
requirements, the Interface Specification and the plan. The first review
worked the rule that files set-aside T-CONTs last set aside first, with a
small executable model of sections 12 to 13.5 at a round and grain of 32
words over up to 200 frames, and showed that it did not hold. The rule of
the late list (Interface Specification, section 13.3) came from that review.
The second review worked the late list through the plan of the calendar
(Microarchitecture, section 5) step by step before its RTL was written.
The table lists what both found.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-35
     - critical
     - Filing the set-aside T-CONTs last set aside first, the proposed fix of
       DR-31, reverses them again when the calendar is empty at the close,
       because the first filing sets the base and the rest go to the tail
       of their bucket. With 1,024 weight-64 T-CONTs that each drain in one
       32-word round and a budget of 256, the review's model left 512 of them
       never granted in 60 frames. A full-load run of the RTL with that rule
       granted 5,938 of 8,192 backlogged T-CONTs in 8 frames.
     - The rule was not adopted. Set-aside T-CONTs are filed again in the
       order in which they were set aside, and keys behind the base go to
       the late list (DR-36), whose order does not depend on how the base
       was set.
     - ``make test``: ``top_all_granted``, ``top_review_late_drain``
   * - DR-36
     - critical
     - The head of the base bucket behaved as a stack within a phase as
       well. With eight weight-64 T-CONTs of one tenant and a budget of 2 in
       one frame, the six set aside came back behind the base, and in the
       next frame two of them alternated for about 600 rounds each while
       the other four got nothing. DR-31 is the same fault at the close.
     - A key before the base goes to the end of the calendar's late list,
       which is taken before every bucket, first filed first. The base does
       not move while the late list holds an entry. The review's model then
       gave the six T-CONTs 6,464 to 6,496 words each in that frame.
     - ``make test``: ``top_review_late_owed``, ``calendar``
   * - DR-37
     - major
     - The specification did not say whether ``W[t]`` counts a set-aside
       T-CONT, and the two readings give different maps. It also did not fix
       the order of the set-aside T-CONTs filed again at the close, which
       with the late list decides the next frame's service.
     - A set-aside T-CONT leaves ``W[t]`` until it is filed again at the
       close, in the order in which it was set aside, which is what the
       model and the RTL did.
     - ``make test``: ``top_review_chain_budget``, ``tcont_sched``
   * - DR-38
     - major
     - Taking a node out of a list and filing it again in the same list, now
       common because a pass update can move an owed T-CONT's key while it
       stays behind the base, reads the list word before the removal has
       written it, so a stale tail would be used.
     - The calendar merges a removal and a filing into one list in a single
       step, and the unit test checks reinserts at the head, the tail and
       the only entry of a late list.
     - ``make test``: ``calendar``
   * - DR-39
     - major
     - The specification moves the base whenever the first entry is looked
       up, including by a wait check that finds its entry not due. If such a
       check left the base in place, later keys would be filed against the
       old base and go to buckets instead of the late list.
     - A wait check that finds its entry not due writes the moved base as
       well, and the calendar unit test has the case.
     - ``make test``: ``calendar``
   * - DR-40
     - major
     - A commit in every frame that toggles every weight of one tenant
       between 1 and 2 refiles every T-CONT in the pass in visit order. The
       review's model gave a longest wait of 48 frames under the old rule
       and 32 with the late list.
     - Partly fixed. A T-CONT in a late list now keeps its place when a pass
       update refiles it into the same calendar (DR-52), and the close puts
       unserved T-CONTs back at the head of the late list (DR-50). With the
       budget spent, the model's longest wait of a toggled T-CONT over 200
       frames fell from 84 frames to 8, against 5 for a steady tenant. The
       specification gives no bound for the wait, and the T-CONTs refiled
       into buckets still go in visit order. Listed as a known issue.
     - ``make test``: ``top_review_weight_toggle``. ``make test-long``:
       ``top_review_weight_toggle_long``, ``model_weight_toggle``
   * - DR-41
     - major
     - Found when ``top_all_granted`` first ran past its deadline checks,
       with every map equal to the model. With T-CONTs of weight 32 and the
       allocation budget spent in every frame, 5,458 of 8,192 backlogged
       T-CONTs were granted in 8 frames. A calendar bucket spans 512 words
       of such a T-CONT's service, and the T-CONTs served in a frame go back
       into the bucket during the phase, ahead of the set-aside T-CONTs
       filed at the close, so the same T-CONTs are taken first again in the
       next frame. The wait stays within the bucket term of the Test Plan's
       lag bound.
     - The close puts the set-aside, next and unserved current T-CONTs back
       at the head of the late list of their ready calendar, whatever their
       keys, so they come before the T-CONTs served in the phase (section 9).
     - ``make test``: ``top_all_granted``. ``make test-long``:
       ``top_all_granted_w32``

7. Review of the allocation count
=================================

A measurement of the surplus phase at a round and grain of 32 words showed
where the turns of a late build went. With 1,024 T-CONTs of one tenant that
each drain in one round and a budget of 256, one select with the budget
spent set aside 766 T-CONTs, one per port turn, and the close filed 768 back
while the next frame's boundary waited. In the mixed sweep at the same
setting 653 of 3,122 calendar steps of the late build were set-asides. A
tenant none of whose calendar entries holds an allocation now sits out at
once when the budget is spent (Interface Specification, section 13.3, step
1), which the T-CONT scheduler decides from an allocation count per tenant
(Microarchitecture, section 3.7). The plan was reviewed with only the
requirements, the Interface Specification and the plan, by working cases
through them before the RTL was written. The table lists what was found.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-42
     - major
     - With a budget of one and a reservation of tenant 0 not yet settled,
       tenant 1, with no allocation in its calendars, selects without
       ``spent`` and takes its first entry X out of the calendar. Tenant 0's
       reservation then spends the budget, and tenant 1 sits out keeping X,
       which the close files behind the rest. The specification has tenant 1
       sit out with X in place and ``v[t]`` unchanged.
     - A select for a tenant whose allocation count is zero, as a command or
       as the take of a round end, is sent only once the budget is sure to
       be left or spent. Such a round end comes without a take otherwise.
     - ``make test``: ``tenant_sched``, a directed case with an unsettled
       reservation, and the checker assertion ``zero_count_select_sure_a``
   * - DR-43
     - major
     - A list holds A, C, D and E, of which only C holds an allocation, and
       the budget is spent. The take sets A aside and takes C, the
       look-ahead select makes D the next T-CONT, C drains and the tenant
       sits out keeping D. The close files D and A behind E, so A, the most
       owed, is served third in the next frame, where the old rule served it
       first.
     - The close puts A and then D back at the head of the late list, ahead
       of E, which restores the old order (section 9).
     - ``make test``: ``top_review_spent_hold``, set-asides made before
       the count reaches zero and a kept next T-CONT, every map compared
       with the model. ``make test-long``: the model's lag runs
   * - DR-44
     - major
     - Clearing the count at the boundary lets a round end that is in the
       pipeline when an overrun arrives, or a visit of a cut pass, add one
       after the clear, so the count stays above zero with no entry holding
       an allocation, and the tenant sets aside where it should sit out.
     - The count of a port is cleared when its pass phase starts, after the
       close of the cut phase, and the pass clears ``alloc`` of a visit whose
       allocation it drops after an abort.
     - Checker ``ccd_alloc_count_sva``, bound in every top-level and
       scheduler unit simulation: at each read the count equals the calendar
       entries of the tenant that hold an allocation flag. ``make test``:
       ``tenant_sched``, aborts with a round end in flight and in the pass
   * - DR-45
     - minor
     - The plan claimed that a port without guaranteed allocations spends
       no turn on set-asides. With T-CONTs of weight 64 holding 64 surplus
       words at a 32-word round, each T-CONT served goes back to the wait
       calendar with an allocation, and the next spent select sets aside
       every ready entry before reaching one.
     - The bound ``S <= 1,024 - A`` stays in the budget of section 2.1, and
       the claim is limited to ports whose served T-CONTs leave at the end
       of their round.
     - ``make test``: ``top_review_late_drain`` (known failure), whose
       T-CONTs hold 64 saved words once they have waited a frame, so the
       T-CONTs served first go back to the calendar with an allocation and
       the spent select still sets aside the 767 ahead of them
   * - DR-46
     - minor
     - A select that set every T-CONT aside also raised ``v[t]`` through the
       wait calendar, and the close filed them into the ready calendar.
       Under step 1 they stay in the wait calendar and ``v[t]`` is not
       raised, which the specification did not say.
     - The specification states that step 1 raises no ``v[t]``.
     - None, a statement of the rule
   * - DR-47
     - minor
     - The plan did not give the count's width, its second update path for
       a found answer of another tenant in the cycle of a stage-7 write, the
       turns of a take answered on a zero count, that this answer is
       outstanding until given, or that the pass updates of a port are
       applied before its first take.
     - Section 3.7 gives each of them, and section 2.2 the turns.
     - ``make test``: ``tcont_sched``, ``tenant_sched``

The count was built as planned and every map of ``make test`` equals the
model under the new rule. It did not remove the late-drain miss that
prompted it. In ``top_review_late_drain`` the T-CONTs served first hold 64
saved words and go back to their calendar holding an allocation, so the
frame that misses still sets aside 767 T-CONTs (DR-45), and the maps of frame
4 still miss the deadline on every port, the latest at 35,233 cycles. Later frames set aside 512,
256 and then none. The single-tenant dispatch, four port turns at a round of
32 words, remains the other cost (DR-26).

8. Review of the tenant move
============================

A tenant move was planned as one calendar insert under the new tenant in
place of a removal and an insertion, so that a pass update pushes at most one
request (DR-28). The change was reviewed with only the requirements, the
Interface Specification and the plan, by working cases through them before
the RTL was changed. The table lists what was found.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-48
     - major
     - The plan did not say where an unlink finds the tenant and calendar of
       its node. T-CONT 7 is alone in bucket 5 of tenant 2's ready calendar
       and moves to tenant 3, whose ready calendar holds only X in bucket 5.
       A same-list or empty-calendar test that compares only the bucket
       would take the same-list path, lose X, reset tenant 3's base and
       leave tenant 2's bucket pointing at node 7.
     - The node entry holds the tenant and calendar of its node, the unlink
       takes them from it, the same-list and empty-calendar tests compare
       them, and such a step writes the registers of two calendars
       (Microarchitecture, section 5.3).
     - ``make test``: ``calendar``, directed moves of the head, tail, middle
       and only node of a bucket, late list and overflow list to another
       tenant whose calendar is empty or holds the same bucket
   * - DR-49
     - minor
     - If the close of a surplus phase gave its phase done while its last
       inserts were still queued, the port's request queue could hold four
       requests when the next pass starts. In the pass one request arrives
       and one leaves per turn, so the backlog never drains and the first
       pass updates fail the room check and hold the shared queue.
     - The close gives its phase done only when every request it pushed has
       been answered (Microarchitecture, section 3.7).
     - Checker assertion ``pass_finds_room_a`` in every simulation that
       binds the T-CONT scheduler checker

9. Review of the close filings
==============================

The close of a surplus phase was changed to file the set-aside and next
T-CONTs into the late list of their ready calendar, to remove the order
faults of DR-41 and DR-43. The change was reviewed with only the
requirements, the Interface Specification and the plan, by working cases
through them before the RTL was changed. The first plan appended them at
the end of the late list. The table lists what was found, and the plan was
fixed as given before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-50
     - major
     - Appended filings can land behind entries already in the late list.
       With A, C, D and E all in a ready late list and the case of DR-43,
       the close gives E, A, D. With T-CONTs of weight 32 at a 32-word
       round, a served T-CONT whose new key is still behind the base goes
       to the end of the late list during the phase, and the close's
       filings queue behind it, so the same T-CONTs are served first again.
     - The close puts its T-CONTs at the head of the late list, one at a
       time in the reverse of the order in which they were taken out, so
       the list begins with them in that order.
     - ``make test``: ``calendar``, head filings into an empty calendar,
       behind an occupied late list and with a key ahead of the base.
       ``top_review_spent_hold``, the order of DR-43. ``make test-long``:
       ``top_all_granted_w32``
   * - DR-51
     - major
     - A current T-CONT whose round received no words was filed by key at
       the close. With bucket 3 holding R and S, A current with next B,
       A's round ends on capacity and goes back as R, S, A, B is promoted
       and R becomes next, and the phase closes. B is filed behind A,
       which was served in the phase, though B has the smallest finish tag.
     - A current T-CONT whose round received no words is put back at the
       head of the late list with the set-aside and next T-CONTs, between
       them.
     - ``make test``: ``tcont_sched``, a close with an unserved current
       T-CONT, and every map of the top-level tests compared with the model
   * - DR-52
     - major
     - A pass update that changes a weight removes and inserts its T-CONT
       again. A T-CONT in the late list whose weight toggles between 32 and
       31 in every commit goes to the end of the list in every pass, and
       with 48 entries ahead of it and 16 takes per frame it is never
       served while the commits go on. The start-tag window does the same
       to a T-CONT that stays more than a frame behind ``v[t]``.
     - A T-CONT in a late list that a pass update removes and inserts again
       into the same calendar of the same tenant keeps its place.
     - ``make test``: ``calendar``, reinserts of the head, a middle node and
       the tail of a late list. Checker assertion
       ``late_reinsert_in_place_a``
   * - DR-53
     - major
     - An overrun that cuts a surplus phase while a select with the budget
       spent is setting T-CONTs aside cleared the allocation flags that the
       select reads. The chain then set aside every entry of the ready
       calendar and raised ``v[t]`` through the wait calendar, up to about
       2,046 turns with the close, while the next boundary waited.
     - The allocation flags of a port are held from the abort until its
       pass phase starts, so the chain ends as it would have in an uncut
       phase. The grant table's allocations are still cleared at the abort.
     - ``make test``: ``packer``, the flags held from an abort until the
       pass phase starts. ``tenant_sched``, an abort during a set-aside
       chain, against the testbench's own calendar model
   * - DR-54
     - minor
     - The specification said that a T-CONT that became eligible during a
       round is served at most one round late. Behind a late list of 48
       entries and 16 takes per frame it waits about three frames.
     - The statement names the late list ahead of such a T-CONT.
     - None, a statement of the rule


10. Review of the tenant charge
===============================

A run of the model over 200 frames at a round and grain of 32 words showed
the tenant lag passing the bound of the requirements from frame 110, with
no tenant sitting out. The charge ``INC(q, w[t])`` rounds down, so a
tenant whose weight divides 4,096 unevenly (40, 48, 56 or 63) was charged
0.024% less than its words and ran ahead of the others by about 0.7 words a
frame. The start tag is now charged exactly with a carried remainder, and
the finish tag is taken over the smaller of the grain and ``max_alloc``
(Interface Specification, sections 13.2 and 13.5). The change was reviewed
with only the requirements, the Interface Specification and the plan before
the RTL was changed. The table lists what was found.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-55
     - major
     - A backlogged tenant of weight 63 with ``r[t] = 32`` gets a commit
       that sets its weight to 16. No rule cleared the remainder, so it
       stood above the new weight and the next charge of 32 words was two
       units too large.
     - A flip that changes a tenant's weight clears its remainder.
     - ``make test``: ``tenant_sched``, a weight change with a remainder
       above the new weight, and checker assertion that the remainder stays
       below the weight
   * - DR-56
     - major
     - Nothing showed that the exact charge meets the lag bound. With a
       32-word ``max_alloc`` a dispatch can take 47 words, and section 20
       bounded the lag by one grain per competing tenant.
     - Section 20 states the WF2Q+ bound of one dispatch of ``l + 15``
       words, when it is within the requirements' bound, and that the
       model's lag runs measure the rest.
     - ``make test-long``: ``model_lag_soak``, ``model_lag_soak_r32_g32``
       and the sweep settings of the model's lag runs
   * - DR-57
     - minor
     - The rules depended on a strict "before" of tags, which section 13.1
       did not define, and on equal tags, for which the outcome was not
       stated.
     - Section 13.1 defines it, and equal tags keep ``S[t]`` and ``r[t]``.
     - None, a statement of the rule
   * - DR-58
     - minor
     - A dispatch decided in the turn before an overrun still charges its
       tenant, and the specification said nothing of the tenant tags after
       a cut surplus phase.
     - Section 4.4 states that they are not specified, as for the T-CONTs
       that a cut build visited.
     - None, listed with the cuts of the surplus phase in the README
   * - DR-59
     - minor
     - The plan gave no stage offsets for the new charge, whose quotient,
       remainder and clamp must land before the port's next turn reads
       ``S[t]``, and gave the remainder's factor as six bits where a weight
       of 64 needs seven.
     - The Microarchitecture gives the widths, and the stages are given
       with the RTL (section 2.3).
     - ``make synth SYNTH_BUILD=tenant_sched``

11. Review of the dispatch limit and the budget reserve
=======================================================

The model's lag runs exceeded the tenant bound at a round of 1,024 words
and a grain of 4,096, where a dispatch was a whole round, and in the builds
whose allocation budget left tenants without any allocation. Two rules were
proposed, a dispatch limit ``D`` and a budget reserve for needy tenants
(Interface Specification, sections 13.2, 13.3 and 13.5). They were reviewed
with only the requirements, the Interface Specification and the plan before
the RTL was changed. The rows from DR-64 come from a second reading of the
written rules, with the model's lag runs of them. The table lists what was
found.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-60
     - major
     - With ``max_alloc`` 32 and ``HMAX`` 0 the proposed limit
       ``max(16, floor((max_alloc + HMAX) / 2) - 15)`` gave dispatches of 16
       words, twice the dispatches of a build at a 32-word round, and the
       turn count of the surplus phase was not done again.
     - ``D`` is never below 32 words, so no setting dispatches more than a
       grain of 32 does at the same round (Microarchitecture, section 2.1).
     - ``make test``: ``top_sweep_r32_g32`` for the last record at the
       smallest round
   * - DR-61
     - major
     - ``max_alloc + HMAX`` below 62 is legal, and the proposal gave no
       tenant bound there.
     - Section 20 derives the bound for ``max_alloc + HMAX`` of 94 or more,
       names the settings below it, and says why no dispatch of 32 words
       or more can give a proof there. The check keeps the requirements'
       limit at every setting.
     - ``make test-long``: ``model_lag_soak_r32_g32`` measures a setting
       outside the derivation
   * - DR-62
     - major
     - With a budget below the needy tenants (six allocations for eight
       tenants in ``model_lag_soak_budget6``) no rule gives each an
       allocation. At ``B = N`` a holder whose last T-CONT with an allocation
       leaves the scheduler mid-phase has nothing left to take.
     - Needy marks are set once, when the phase starts, and a tenant is
       not marked again. ``B - N`` then changes only through the takes of
       unmarked tenants, which a marked take cannot undo. A sit-out by step 1
       of a take, from either case, sets ``PORT_FLAGS.BUDGET_SHORT``, and
       the bound of section 20 is not given for such a build. The admission
       check is unchanged, so no legal configuration is refused.
     - ``make test``: ``tenant_sched``, a holder refused by the reserve and
       a needy tenant taking the last allocations. ``make test-long``:
       ``model_lag_soak_budget16`` and ``model_lag_soak_budget6``
   * - DR-63
     - minor
     - A commit that changes ``HMAX``, ``grain`` or ``max_alloc`` changes
       ``D`` and ``l``, and the proposal did not say when the tenant finish
       tags take the new ``l``.
     - ``D`` and ``l`` are formed from the active generation in every
       turn, the boundary turns included, and ``F[t]`` is formed again for
       every tenant at each boundary.
     - ``make test``: ``tenant_sched``, a commit that changes the limit
   * - DR-64
     - major
     - At a round and grain of 48 words with every overhead 48 words, ``D``
       is 33, so every 48-word round leaves a rest of 15 and is taken whole,
       while the finish tag counted 33 words. The model's T-CONT lag grew
       past its bound from frame 81, where the rules before kept it within.
     - ``l`` is ``max_alloc`` when ``D + 15`` reaches it and ``D``
       otherwise, the first dispatch of a full round. Section 20 takes the
       largest dispatch as ``min(D, max_alloc) + 15`` apart from ``l``.
     - ``make test``: ``tenant_sched``, the limit scenario. The model's lag
       run at this setting is to be repeated
   * - DR-65
     - major
     - The reserve holds one allocation per needy tenant once in a phase.
       A needy tenant whose reserved T-CONT drains before the tenant's share
       of the phase sits out, so the bound can still fail with a budget at
       or above the marks.
     - Not changed. Section 13.3 and section 20 state the case, which sets
       ``BUDGET_SHORT`` and lies outside the derivation. A reserve that
       marks a tenant again is not specified.
     - ``make test``: ``tenant_sched``, the reserve scenario, whose needy
       tenants drain their one T-CONT and set the flag
   * - DR-66
     - major
     - Two marked tenants with a zero count and ``B = 1`` could both select
       while the marked flag ``B > O`` counted only round ends, and the
       second select would take an entry that the rule leaves in place.
     - Not a fault. A take sent as a command holds the port until it
       promotes or sits out, so a second command take is not decided while
       the first may still reserve. Microarchitecture, section 2.2, now
       says so.
     - ``make test``: ``tenant_sched``, the unsure-select and reserve
       scenarios, against the model
   * - DR-67
     - minor
     - A tenant whose last T-CONT left with the budget spent sat out by
       step 1 and set ``BUDGET_SHORT`` although nothing was left to it, and
       neither the clear of the flag nor a phase cut before its first turn
       was stated.
     - Only a step-1 sit-out of a tenant with a next T-CONT or calendar
       entries sets the flag. The flag is cleared in the first turn of each
       surplus phase, and a phase cut before that turn leaves the register.
     - ``make test``: ``tenant_sched``, the flag after every build against
       the model, and ``host`` for the register
   * - DR-68
     - minor
     - The dispatch count ``C / 32 + A`` of Microarchitecture, section 2.1,
       fails for a 48-word round cut at 32 words, whose two pieces average
       24 words.
     - The count is ``C / 24 + A + 17``, and the section compares the
       densest case with a 32-word round and says that no top-level run
       measures its deadline.
     - ``make test-long``: ``model_lag_soak_r48_g48_h0`` prints the
       dispatches of a build
   * - DR-69
     - minor
     - At an even ``max_alloc + HMAX`` the derived bound meets the limit
       with almost no margin for the rounding of ``V``, and the Test Plan,
       section 6.3, still gave the figures and reasons of the rules before.
     - Section 20 states the margin and that the rounding of ``V`` is not
       covered. The Test Plan, section 6.3, gives the model-only lag runs
       under the limit and the reserve, and says which run the new ``l``
       of DR-64 changes.
     - ``make test-long``: the model-only lag runs

12. Review of the overrun cut
=============================

The Interface Specification left the state of a build cut in its pass or
surplus phase unspecified, so the model could not follow an overrun there
and no top-level test made one. Section 4.4 now gives that state as a replay
of the specification's steps up to a cut point named by the phase and three
counts, which ``PORT_CUT`` reports. The abort path of the RTL was read
against the replay before it was changed, and the changed specification was
then reviewed against the rest of the Interface Specification and the
Microarchitecture. The table lists what both readings found.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-70
     - major
     - A fault in the abort path of the pass or the surplus phase would go
       unseen, because the state it leaves was not specified and the host
       could not tell where a build was cut.
     - Section 4.4 defines the state for each phase, and the new register
       ``PORT_CUT`` gives the phase, the visits, the takes of step 3 and the
       dispatches of the cut build.
     - ``make test``: ``host`` (reset value, read, write ignored),
       ``top_backpressure_overrun`` (packing phase). No top-level test cuts
       the pass or the surplus phase yet, so nothing yet compares a replayed
       cut with the maps that follow it.
   * - DR-71
     - major
     - A round end sent without a take, because the budget was not yet sure,
       was followed by an abort in the next turn. The tenant scheduler closed
       at once and the take was never made, so the next T-CONT went back
       alone, while a replay makes the take at the round end, promotes the
       next T-CONT, selects a new one and puts both back.
     - An abort closes the phase as running out of candidates does. The port
       is held for every take that is open, and the close follows.
     - ``make test``: ``tenant_sched``, and ``take_done_at_close_a`` now
       also after an abort
   * - DR-72
     - major
     - With one tenant, a dispatch whose remainder carries leaves ``S[t]``
       one unit after ``V``. A following turn whose command slot was still
       busy wrote ``V = S[t]`` without dispatching, and an abort in the next
       turn left ``V`` one unit ahead of the replay, which raises ``V`` only
       in an iteration that takes or dispatches.
     - ``V`` is written only in a turn that starts a take or sends a
       dispatch. In an uncut phase the dispatch turn that follows raised
       ``V`` to the same value, so uncut maps do not change.
     - ``make test``: ``tenant_sched``, checker assertion that ``V`` moves
       only with a take or a dispatch
   * - DR-73
     - minor
     - A dispatch decided in the abort cycle reached the grant table after
       the boundary clear and was dropped without setting its T-CONT's
       allocation flag. With the budget spent, a take that finished after the
       abort could then set aside that T-CONT, which holds an allocation in
       the replay.
     - The grant table sets the allocation flag for a surplus request that
       it drops after an abort, up to the start of the next pass.
     - ``make test``: ``packer``
   * - DR-74
     - minor
     - The counts of a cut build settle up to three cycles after the abort,
       and the overrun interrupt could be raised before ``PORT_CUT`` was
       written.
     - The sequencer writes ``PORT_CUT`` four cycles after the abort and
       sends the overrun event after the write.
     - ``make test``: ``host``, checker assertion that ``PORT_CUT`` moves
       only in its write cycle
   * - DR-75
     - major
     - A cut in the boundary phase leaves the decision on a pending commit,
       and the tenant steps of the boundary, to the cut build or to the new
       one, depending on the cycle of the sync. The sequencer set
       ``DECIDED`` from the bank's done alone, and a single tenant run that
       merges both builds' steps keeps ``r[t]`` where the replay clears it
       (a weight changed by one flip and changed back by the next).
     - ``PORT_CUT.DECIDED`` is set when the bank had decided for the cut
       build, whose tenant steps then run with its tables before those of
       build ``k``. Section 4.4 leaves the state unspecified when a further
       commit is decided at sync ``k`` or the close before the cut build is
       still running when build ``k`` decides.
     - None, no test cuts the boundary phase
   * - DR-76
     - major
     - A round end sent without a take made its take in a later turn, which
       counted in ``TAKES`` and wrote ``V`` as a take of step 3. The
       register then showed a take that the replay never makes, and ``V``
       was ahead of it. The same held for a round-end take answered on a
       zero allocation count, which the tenant repeats in a turn of its own
       before it sits out.
     - Only the first take of a tenant in a phase counts and writes ``V``,
       marked by one bit per port and tenant. After an abort the port is
       held for such a take and then closes.
     - ``make test``: ``tenant_sched``, checker assertions
       ``takes_once_per_tenant_a`` and ``vtime_with_take_or_dispatch_a``
   * - DR-77
     - major
     - A visit issued in the abort cycle of a cut pass inserts its T-CONT
       through the pass pipeline, the operation queue and the T-CONT
       scheduler. The new build's tenant steps could start ten cycles after
       the sync and read the tenant as idle, setting ``S[t] = V``, while the
       replay applies the visit first.
     - The tenant scheduler starts its boundary work only when no pass of the
       port runs or drains and the T-CONT scheduler is idle for the port. Its
       first form still cleared the boundary request in a turn that this
       wait held back, so the build after a pass cut never started and its
       map missed the deadline. The request is now kept until the boundary
       work starts.
     - ``make test``: ``tenant_sched`` (``count_abort``), and
       ``top_early_sync_pass`` once the early-sync tests are merged
   * - DR-78
     - minor
     - Section 4.4 gave two values of ``K[t]`` for a build cut before its
       surplus phase, because section 13.2 read ``K[t]`` at the end of the
       previous surplus phase, and the pass row named build ``k-2``, which
       does not exist for the first build after reset.
     - Section 13.2 reads ``K[t]`` as the previous build left it, and 4.4
       gives that value for each case and names the build before or the
       reset.
     - None, a statement of the rule
   * - DR-79
     - minor
     - ``PORT_CUT`` showed the counts of the build before a boundary cut. A
       phase done in the sync cycle was reported as the phase it ended. The
       replay's stopping point left out a take that sits its tenant out. The
       statistics of a cut build, a read that meets the write of
       ``PORT_CUT``, the cycle of the abort, and the start index, ingest and
       quiet window of a cut pass or capacity step were not stated.
     - The sequencer sends zero for the counts of a phase not reached and
       the phase after one that ends with the sync. Sections 4.4, 15, 16 and
       19 of the Interface Specification and 2.4 of the Microarchitecture
       state the rest.
     - ``make test``: ``host``; checker assertion ``cut_phase_known_a``

13. Review of the calendar plan
===============================

Three changes were planned to bring every map within 34,000 cycles of its
sync in the cases of DR-26 and DR-27 and at a round of 32 words with few
T-CONTs a tenant, and each plan was reviewed against the requirements and
the Interface Specification before its RTL was written. The first two
change the order of selection that the Interface Specification, section
13.3, defines, and the third changes only the steps of the calendar.

The first is an aligned calendar wheel, and the Interface Specification,
section 13.3, and the Microarchitecture, section 5, now define it. The 64
buckets of a calendar hold only keys in the span of 2^22 units that holds
its base. The overflow list holds every key past the end of that span, the
horizon, and is kept in order of span and block, as 32 span lists for the
other spans of the base's block of 2^27 units and 16 block lists for later
blocks. A base move that leaves the span walks one span or block list, and
every entry walked moves into a bucket or a span list, so an entry is walked
at most twice for each filing. The revision before it walked the whole
overflow list at every base move and left most of it in place. The wheel
is built in this revision with the fixes of DR-80 to DR-83 below, and its
walk is still not bounded within one select (DR-88).

The second is a two-round look-ahead. Each tenant holds up to two T-CONTs
chosen ahead, so that a round end no longer waits for the select that the
round end before it queued. A count of the turns of the late builds of
DR-26, made on an instrumented copy of the testbench that is not part of
the project, found the calendar idle in a large part of the surplus turns
while the tenant waited for its select, so faster calendar steps alone do
not meet the deadline there.

A revised look-ahead plan answered DR-84 to DR-87. A round continued only
while its finish tag was before that of every T-CONT chosen ahead, the
queued insert and select of a round end carried ``v[t]`` as it stood at the
round end, selects still open completed before the put-backs of the close,
and the selects of a round start stopped at two or at the first that found
none. A second review of that plan found DR-95 to DR-97. The plan was then
built and run, and it made the case that it was meant for later (DR-98).
It is therefore not part of this revision, whose Interface Specification
keeps one next T-CONT, and DR-84 to DR-87 and DR-95 to DR-98 stay open
with it.

The third is the riding wait move. A count of the port 2 build of frame 4
of ``top_review_r32_tenants``, made on an instrumented copy of the
testbench, found the calendar issuing a step in 3,391 of that port's 3,755
surplus turns. Of its 1,060 selects, 365 carried a wait check that stood
back for a due entry, and 333 MOVE steps found the next wait entry not due
after such a stand-back. A check that finds its entry due now moves it in
the same step, and the check rides again after a move (Microarchitecture,
section 5.3). The order of grants is unchanged. The same build then took
2,738 calendar steps instead of 3,427, and on seed 1 every map of the case
met ``DEADLINE``. Seeds 3, 4, 5 and 10 still miss it (Test Plan,
section 5).

The table lists the faults that the reviews found in the plans. Each fix is
to be made in the plan before its RTL, and those of DR-80 to DR-83 are now
in the documents. A second review, of the documents of the wheel, found
DR-88 to DR-93, and DR-88 stays open as a known issue. DR-94 records a
check of a test case that the wheel changed. A review of the documents of the
riding wait move found DR-99 to DR-104.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-80
     - major
     - A base move to a span list walks the list into the buckets of the new
       span and then returned the head of the base bucket. With the base at
       ``5 * 2^22 + 60 * 2^16``, no bucket occupied and span list 6 holding
       only ``6 * 2^22 + 3 * 2^16 + 7``, the base moved to ``6 * 2^22``,
       whose bucket is empty, and the lookup found no entry, so a take
       would sit its tenant out while it is backlogged. Left at the span
       base, the base also sent later keys of buckets 1 and 2 into buckets
       where the present rule files them late.
     - After a walk the lookup goes on, to the first occupied bucket of the
       new span or, after a block walk that filed nothing into span 0, to
       the next span walk, and the base is left at that bucket (Interface
       Specification, section 13.3, Microarchitecture, section 5.3).
     - ``make test``: ``calendar`` (span walk, then the first bucket);
       checker assertions ``base_move_to_first_bucket_a`` and
       ``normalize_to_first_list_a``
   * - DR-81
     - major
     - Sixteen block lists of 2^27 units cover 2^31 units, and a key less
       than 2^31 ahead of the base can lie in the block that has the list
       index of the base's own block. With the base at ``0x0001_0000`` the
       key ``0x8000_0000`` is ahead of it and goes to block list 0, which a
       lookup counting up from the base's block finds first, so the base
       stays and the walk files the key into block list 0 again.
     - The block search counts up from the list after the base's block and
       takes the list of the base's own index last, as block ``B + 16``,
       which is the only block that list can hold (Interface Specification,
       section 13.3).
     - ``make test``: ``calendar`` (own block list last), cover point
       ``cover_calendar_own_block``; checker assertion
       ``normalize_to_first_list_a``
   * - DR-82
     - major
     - The bound of two walks per insertion holds over builds, not within
       one. A build that files 1,020 keys of one span into its span list
       and ends before the base reaches that span leaves the whole walk to
       the first select of the next build, which then takes 1,020 turns of
       the port, and a pass update that leaves the entries in place adds
       none of its own.
     - The Microarchitecture, section 5.4, states the bound as it is: two
       walks for each filing over time, at most ``2N + 2m`` entries in one
       select, and for a build twice its filings plus 2,048, which does not
       by itself keep a build within the deadline. The spike of 1,020 equal
       keys costs 1,020 turns of one select in a span list and 2,040 in a
       block list, and a top-level test measures it against the deadline.
       The walk is not bounded within a select, which DR-88 lists as a
       known issue.
     - ``make test``: ``top_review_overflow_spike`` and
       ``top_review_overflow_walk``, each with every map held to
       ``DEADLINE`` and listed as a known failure until the wheel passes
       them, and ``calendar`` (spike)
   * - DR-83
     - major
     - The requirements name the calendar structure: 64 buckets per tenant,
       with tags past the horizon in an overflow list. The plan replaces
       the overflow list by span and block lists.
     - The Interface Specification, section 13.3, and the Microarchitecture,
       section 5, describe the span and block lists as the overflow list
       kept in order of span and block. The horizon is the end of the
       base's span, so tags on both sides of it are keys in the buckets and
       keys in span or block lists, and the corner case of the requirements
       is a calendar holding both while its base moves across spans,
       blocks and the wrap of the tag range (DR-90).
     - ``make test``: ``top_calendar_wrap`` and ``calendar``, cover points
       ``cover_calendar_wrap``, ``cover_calendar_span_walk``,
       ``cover_calendar_block_walk`` and ``cover_calendar_tag_wrap``
   * - DR-84
     - critical
     - A round end continues its T-CONT while ``f[i]`` is before the ``f``
       of the next T-CONT, which the look-ahead chose a round earlier. With
       T-CONTs ``i``, ``j`` and ``x`` of weight 64 and ``h`` of weight 1 in
       one tenant at a round of 32 words, ``j`` owed 2,000,000 tag units
       and ``x`` eligible after the first dispatch, ``j`` continues for
       1,040 rounds against ``h``'s ``f`` and ``x`` waits 64 dispatches
       (2,048 words) longer than today, where the plan claimed one round of
       ``max_alloc + 15`` words.
     - A round continues only while ``f[i]`` is before the least ``f`` of
       the T-CONTs chosen ahead, or the second is selected again when a
       round continues, and the T-CONT bound of the Test Plan is derived
       for the rule chosen.
     - None, the plan is not built. ``make test-long``: the model lag
       runs of the Test Plan, section 6.3, are to judge it.
   * - DR-85
     - critical
     - The insert and select queued at a round end run after the next
       dispatch of the same tenant has raised ``v[t]``. A wait head with
       ``s = v[t] + 400`` stays in the wait calendar in the specification's
       select and moves to the ready calendar in the queued one, and an
       insert with ``s[i] = v[t] + 300`` goes to the ready calendar instead
       of the wait calendar.
     - The queued insert and select carry ``v[t]`` as it stood at the round
       end, with a checker assertion that they use it.
     - None, the plan is not built
   * - DR-86
     - major
     - The plan left open a select still pending when the phase closes or
       is cut. A cancelled select leaves its entry in its bucket behind the
       entries of the late list, while the put-back of a completed one puts
       it at the head, so the next phase's order depends on the choice.
     - Pending selects complete before the put-backs of the close, and the
       duration of the close is bounded with its walks included.
     - None, the plan is not built
   * - DR-87
     - minor
     - "While the tenant has fewer than two T-CONTs chosen ahead, one is
       selected" never ends when a select finds none. A sit-out by step 1
       did not say what becomes of the second T-CONT. A worked case counted
       one select where the rule gives two, and the order table misstated
       the present rule for a key filed to the overflow list before a
       nearer key of its bucket.
     - Selects stop once two are held or one finds none, and a sit-out
       keeps both T-CONTs chosen ahead and puts them back at the close.
       The cases and the table are corrected.
     - None, wording
   * - DR-88
     - major
     - One select can walk and move more than a surplus phase has turns.
       With one tenant of weight-1 T-CONTs at a round of 38,880 words and a
       ``max_rate`` of 0, T-CONTs 0 to 1,019 take finish tags of
       ``0x08CA_0000`` in the first build, all T-CONTs leave in the second,
       T-CONT 1,023 alone sets the wait base to ``0x0001_0000`` in the
       third, and after a commit raises ``max_rate`` the fourth pass files
       the 1,020 equal keys into block list 1 of that wait calendar (Test
       Plan, section 5, which also says why the review's three builds do
       not reach this state). The first take is
       one select of a block walk, a span walk, 1,020 wait moves and a
       ``POP``, about 3,064 turns (24,512 cycles). The bound of DR-82
       allows it, and allows a select that also walks the moved entries
       through the lists of the ready calendar again. The calendar unit
       test answers the select over 1,000 such keys in turn 3,003 of its
       port.
     - Not fixed in this revision. The Microarchitecture, section 5.4,
       states that a single select may take more turns than a frame. The
       top-level case of this state meets ``DEADLINE``, its map of the
       fourth build ending 33,173 cycles after its sync, but no bound keeps
       every build within it. Walking ahead in idle turns or splicing a
       walked list whose keys share a bucket would bound it, and neither is
       planned yet. Listed as a known issue.
     - ``make test``: ``calendar`` (the wait spike),
       ``model_overflow_mass``, and ``top_review_overflow_mass``, with every
       map held to ``DEADLINE``
   * - DR-89
     - minor
     - The Test Plan's unit case for DR-80 expected a key of bucket 2 of
       span 6, filed after the select, to go to the late list. With nothing
       else in the calendar the select empties it, and the key then sets
       the base and goes to bucket 2.
     - The case keeps one key in span list 9, so that the calendar is not
       empty and the late filing follows from the rules.
     - ``make test``: ``calendar`` (span walk, then the first bucket)
   * - DR-90
     - minor
     - ``cover_calendar_wrap`` counts a block search that passes list 15,
       which a move from block 15 to block 16 reaches without crossing
       2^32, so no point covered the wrap of the tag range that DR-83
       names.
     - ``cover_calendar_tag_wrap`` counts a base whose block number
       (``cb >> 27``) decreases, by a ``NORMALIZE`` or by an insertion into
       an empty calendar.
     - ``make test``: ``calendar`` (a base near 2^32 with keys past the
       wrap), cover point ``cover_calendar_tag_wrap``
   * - DR-91
     - minor
     - The Microarchitecture, section 5.2, gave the planner's timing
       (+232.9 ps at 3.215 ns) as met, while the wheel adds logic to L1 and
       L2 and the run was not repeated.
     - The run was repeated on the wheel's RTL, and section 5.2 gives its
       figure, +357.9 ps at 3.215 ns.
     - ``make synth SYNTH_BUILD=calendar``
   * - DR-92
     - minor
     - The Test Plan dropped the known failure of
       ``top_review_overflow_walk`` and listed ``top_review_overflow_spike``
       as a plain test, while the Design Review kept the first as a known
       failure and the wheel is not built.
     - Both cases are listed as known failures until the wheel is built
       and passes them.
     - None, wording
   * - DR-93
     - minor
     - The Microarchitecture, section 5.4, said that no step ever files an
       entry into a coarser list than the one it left, while a pass update
       can move a bucket entry to a block list.
     - The sentence is about ``WALK`` steps, and the other filings are
       counted as filings in the bound.
     - None, wording
   * - DR-94
     - minor
     - ``top_review_overflow_walk`` failed on the wheel on its own check, a
       build that walks 1,000 entries or more in two or more walks, which
       was the symptom of DR-27. Every map met the deadline (latest 15,527
       cycles of 41, every map equal to the model), and the model walked
       212 entries in one walk, because every walked entry leaves its list.
     - The check asks instead that the load file 500 keys or more into span
       and block lists and that some build walk one of them, which the
       failing run reached (914 filings, one walk of 212). The failing run
       is kept in the Test Plan, section 5.
     - ``make test``: ``top_review_overflow_walk``, which passes with the
       new check
   * - DR-95
     - major
     - A round start of the revised plan selected a second T-CONT only
       after a take by a select. With 64 T-CONTs of weight 64 in one tenant
       at a round of 32 words, the selects of round ends 62 and 63 of each
       cycle of 2,048 tag units find none, the round at ``v[t] = 2,048``
       continues with one select, and the tenant then holds one T-CONT
       chosen ahead for good, so its round ends wait for their selects as
       with one next T-CONT. A script of the T-CONT level found one T-CONT
       held at 83% of the round ends with 1,024 T-CONTs of weight 64 in one
       tenant.
     - Every round start selects while fewer than two are held and stops
       at the first select that finds none. Not in this revision.
     - None, the look-ahead is not in this revision
   * - DR-96
     - major
     - No budget showed that a round of 32 words meets 34,000 cycles with
       the look-ahead. At ``C = 38,880`` and ``A = 256`` the 1,471 round
       ends need 2,942 calendar steps, 23,536 cycles at one step per port
       turn, which with the pass, the capacity step, the statistics turns
       and the packing phase ends after 34,000 cycles. Selects that find
       none add a step each, and a tenant of two equal T-CONTs has one at
       about every second round end.
     - Open. With the look-ahead working as planned the calendar's one step
       per port turn becomes the limit, so the deadline at a round of 32
       words at the largest capacity needs more calendar steps per turn
       as well.
     - None, the look-ahead is not in this revision
   * - DR-97
     - minor
     - The revised plan said that a T-CONT that became eligible during a
       round is served at most two rounds late. With ``j`` of weight 64 owed
       131,072 tag units, ``h1`` and ``h2`` of weight 1 chosen ahead and
       ``x`` of weight 64 eligible after the first dispatch, ``j`` continues
       for about 64 rounds while two are held and no select is made, and
       ``x`` waits about 62 rounds.
     - The exception is to be stated with the rule, and the T-CONT bound of
       the Test Plan, section 2.3, lists it as outside its conditions.
     - None, wording of a plan that is not in this revision
   * - DR-98
     - major
     - The look-ahead as built made ``top_review_r32_tenants`` later on
       seed 1, not earlier. With the error limit raised, every port 2 build
       of frames 4 to 12 was cut by the next sync and the map of frame 13
       ended 40,368 cycles after its sync, where one next T-CONT leaves 8 of
       96 maps late with the latest at 38,840 cycles. The other seven ports
       met 34,000 cycles, and all 87 maps compared with the model of the
       look-ahead were equal to it. Port 2 holds 33 T-CONTs in 6 tenants.
       The cause was not measured. Suspected are the look-ahead selects,
       which may not raise ``v[t]`` and so find none more often in small
       tenants, each at the cost of a calendar step, and round ends that
       hold the port until every queued look-ahead select is answered.
     - Open. The look-ahead is not in this revision. A count of port 2's
       builds on an instrumented copy of the testbench, not part of the
       project, found round ends held for a select down from about 1,500 to
       about 150 a build, but turns in which the tenant scheduler sends
       nothing up from 440 to 1,190 to about 2,350 of about 3,750, and
       selects that find none up from about 100 to about 330. A later
       count with one next T-CONT split the idle turns of that build by
       cause and led to the riding wait move instead (section 13).
     - ``make test``: ``top_review_r32_tenants`` (passes with one next
       T-CONT and the riding wait move), ``make test-long``:
       ``top_review_r32_tenants_seed10`` (known failure)
   * - DR-99
     - minor
     - The plan of the riding wait move kept the spike figures of the
       revision before it. The select over 1,000 equal keys in a block list
       of the wait calendar stood back once after its raise, so it answered
       in turn 3,004 against a limit of 5,008, and the plan gave both
       figures beside the new bound ``7 + 3m + w``, which gives 5,007.
     - The spike was run again on the riding move, and the Microarchitecture,
       section 5.4, the Test Plan and DR-88 give turn 3,003 and limit
       5,007.
     - ``make build/test/calendar/result`` (spike, wait calendar)
   * - DR-100
     - minor
     - The plan said that a due riding check leaves the ready base where it
       was. With the ready calendar empty, a select that may not raise and
       due wait entries ``W1`` at ``3 * 2^22 + 5 * 2^16`` and then ``W2``
       at ``3 * 2^22 + 2 * 2^16``, the check rides on an ``EMPTY``. Taken
       literally, the text leaves the base at 0 and files ``W1`` into span
       list 3, where the Interface Specification, section 13.3, sets the
       base to the bucket of ``W1`` and files ``W2`` late.
     - The step writes no base move of a ready lookup and sets the ready
       base as any filing into an empty calendar does (Microarchitecture,
       sections 5.3 and 5.4, ``check_due_moves_entry_a``).
     - ``make build/test/calendar/result`` (riding wait moves, two due
       entries behind an ``EMPTY``)
   * - DR-101
     - minor
     - Two checker rows read a riding ``POP`` as a ``POP`` after it became
       a ``MOVE``. With the ready late list ``[A]`` and a due wait head
       ``W``, the step moves ``W`` and leaves ``A``, which
       ``late_head_taken_first_a`` read literally would flag, and a ready
       base bucket that is empty with a due ``W`` gives a step that writes
       no ready base, which ``base_bucket_empty_before_move_a`` read as a
       write would flag.
     - The Microarchitecture, section 5.4, states that the lookup rows judge
       the lookup the step was planned with and the write rows judge what
       the step did from cycle 4 on.
     - ``make build/test/calendar/result`` and ``calendar_soak`` with the
       calendar checker bound
   * - DR-102
     - minor
     - The cost paragraph named the number of due moves ``k``, which the
       same section uses for the cost of a select.
     - The sentence uses ``m``: a select with ``m`` due moves whose checks
       all ride and no walk costs ``m + 1`` steps after its ``START``.
     - ``make build/test/calendar/result`` (riding wait moves, step counts)
   * - DR-103
     - minor
     - A cover point table row was pasted into the prose of the Test Plan,
       section 6.1, and the sentence named only one of the two new cover
       points.
     - The sentence names ``cover_calendar_check_moves`` and
       ``cover_calendar_check_rides_again`` and says that ``make coverage``
       has not counted either.
     - None, wording
   * - DR-104
     - minor
     - The plan kept the synthesis slack of the revision before the riding
       move, although it adds the filing position of the checked entry to
       cycle 3 and a choice between two schedules to every access from
       cycle 4 on. It also still said that no RAM enable depends on the
       comparison, where the enables of cycles 4 to 6 do, through the
       registered choice.
     - The figures of section 5.2 are marked as those of the revision
       before, and section 5.3 says that no RAM enable or address of
       cycles 0 to 3 depends on the comparison. Section 5.2 gives the slack
       measured with the riding move, +118.6 ps.
     - ``make synth SYNTH_BUILD=calendar``
