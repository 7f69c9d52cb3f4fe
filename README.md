# Changchun-DBA

Changchun-DBA is the upstream dynamic bandwidth assignment engine of an
eight-port 10-gigabit symmetric PON OLT, written in SystemVerilog. For every
port and every 38,880-word frame it gives each T-CONT its fixed and assured
words, places fronthaul grants at programmed start words, and shares the rest
of the frame among 16 tenants and 1,024 T-CONTs by two-level weighted fair
queuing. Configuration is held in two generations and a commit takes effect
at a frame boundary. One clock of 311.04 MHz drives the block, so one cycle is
one upstream word.

This revision builds on release 1.0. Its calendar requests are queued per
port, the chain of set-asides of a spent allocation budget runs inside the
calendar, the close of a surplus phase finishes every open take and runs
during the packing phase, keys behind a calendar's base wait in a late list
taken first filed first, and a T-CONT that stays backlogged keeps its finish
tag as its next start tag. Once the allocation budget is spent, a tenant none
of whose calendar entries holds an allocation sits out at once instead of
setting each of them aside, and a T-CONT moved to another tenant costs one
calendar request, so the pass updates of the ports never wait for each other.
At the close of a surplus phase the T-CONTs that it took out of a calendar
without serving them go back at the head of the late list, in the order in
which they were taken out, and a pass update leaves a late entry in its
place. A tenant's start tag is charged exactly, with the remainder of the
division by its weight carried. A tenant's dispatch is limited to about half of
`max_alloc` plus the largest overhead, and once the budget is spent the
allocations left are held back for tenants that hold none. A build cut by an
overrun leaves a state that the model replays from the counts in `PORT_CUT`.
A map whose last record is queued in the cycle of a sync is finished, and
no unit's work for a cut build ends a phase of the next build. Every module
that `ccd_top` instantiates is synthesized and laid out with the parameters
of its instance, under port budgets that add up to one period between
units, and the release of reset is timed. The calendar keeps its overflow
list as span and block lists of an aligned wheel, so a base move walks one
list and moves every entry it walks, and a select whose wait check finds its
entry due moves that entry in the same step. Section 6 states what release
1.0 covers and which of its figures were measured again.

## 1. Block diagram

The diagram shows the units and the main flow of records between them.

```
 frame_sync[7:0] ---> ccd_frame_seq (port wheel, build phases, overrun)
                               |
 s_axis_report --> ccd_report_ingest --demand--> ccd_sla_engine (the pass)
                        ^                          |        |        |
                        | grant history            |        |        v
                        |                          |        |   ccd_tcont_sched <--> ccd_calendar
 s_axis_hint ----> ccd_placer --regions-----------+        |        ^
                        |   capacity, budget               |        v
                        +-------------------------> ccd_tenant_sched
                                                           |        |
                                         guaranteed grants v        v surplus dispatches
                                                        ccd_packer
                                                           |
 m_axis_grant <------------------------------------- ccd_map_writer
 s_axil <--> ccd_regs <--> ccd_cfg_bank (two generations, admission, commit)
                      <--> ccd_stats (live and snapshot counters)
```

## 2. Features

Each feature below is built and runs at the top level. The tests named in
parentheses exercise it. Names that begin with `top_` are top-level tests,
whose map checker compares every record of every port-map with the
reference model and checks the map rules, and the others are unit tests.

- Interfaces. Reports and received-word counts, hints and grants are 64-bit
  AXI4-Stream records tagged by port. The host uses 32-bit AXI4-Lite with
  indirect table access, and the register header is `sw/ccd_regs.h`. Each
  port has its own frame sync, and the map of frame k+1 is built during
  frame k.
- Sizes. Eight ports, each with 256 ONUs, 1,024 T-CONTs, 16 tenants, four
  burst profiles, 16 placements, at most 256 allocations per map and a
  minimum grant of 16 words.
- Eight ports on one port wheel, each with its own build phases and overrun
  handling, in which no allocation of a cut build reaches the next map and
  no take of a cut surplus phase reaches the next build
  (`top_backpressure_overrun`, `packer`, `tenant_sched`). A map whose last
  record is queued in the cycle of the next sync is closed once and is no
  overrun (`top_sync_last_record`, `packer`). A build cut in any phase leaves
  the state that the model replays from the counts in `PORT_CUT`
  (`top_early_sync_boundary`, `top_early_sync_pass`,
  `top_early_sync_capacity`, `top_early_sync_surplus`,
  `top_early_sync_packing`, `tenant_sched`, `frame_seq`). Reset in
  mid-traffic on every interface, and accesses in the first cycles after it
  (`top_reset_traffic`, `top_reset_short`, `top_cover_reset_phases`). The
  checkers judge a look-back only over cycles after the reset release, and
  the stream slice keeps its ready low in reset (`axis_slice`).
- Report ingest with the occupancy table, the four-frame grant history and
  the accumulator of grants since a report, stale and moved reports, the
  utilization estimate of non-reporting T-CONTs and polls (`top_guaranteed`,
  `top_stale_report`, `top_small_demand`, `top_move_report`,
  `top_occupancy_bound`).
- The SLA pass with fixed, assured, non-assured and best-effort token
  buckets per T-CONT, and tenant minimum and maximum rates
  (`top_guaranteed`, `tenant_sched`).
- Two-generation configuration tables with dirty bitmaps, copy-forward and
  discard. A hardware admission check confirms that fixed plus assured plus
  overhead, polls, placements and minimum rates fit each port, a rejected
  commit leaves the old generation running, and each accepted commit governs
  exactly the second frame after it (`top_reconfig`, `top_tenant_delete_long`,
  `host`).
- Tag rebasing at a commit. The pass refiles every T-CONT whose weight or
  tenant changed at a visit that leaves surplus demand, without resetting
  virtual time (`top_weight_raise`,
  `top_reconfig`, `top_move_idle`).
- Two-level WF2Q+ scheduling. Each port's tenants are chosen by a 16-way
  comparator tree on eligible head tags with the port's virtual time. Inside
  each tenant, T-CONTs have start-time eligibility and finish-time order,
  with their own virtual time, a wait and a ready calendar, a one-round
  look-ahead and a pipelined reciprocal-weight multiply in place of a divide.
  A tenant's start tag is charged by an exact division with a carried
  remainder, formed by a constant-table multiply, so no tenant runs ahead
  through rounding. A backlogged T-CONT starts each round at its finish
  tag, and the pass
  holds every start tag within a frame's words of its tenant's virtual time.
  A dispatch limit keeps two dispatches within the tenant lag bound where
  a dispatch of 32 words allows it, and a budget reserve holds one
  allocation for each tenant marked needy at the start of the surplus
  phase, with `PORT_FLAGS.BUDGET_SHORT` set when a tenant still went short
  (`top_budget16`, `tenant_sched`, `model`).
  An allocation budget with set-aside keeps every map within 256 records.
  Once the budget is spent, the calendar sets aside the T-CONTs without an
  allocation on the way to a tenant's next T-CONT, one per port turn, from
  the grant table's allocation flags. The close puts the set-aside, next
  and unserved current T-CONTs back at the head of their ready late list,
  so they come first in the next frame in the order in which they were
  taken out (`top_full_load`, `top_weight_raise`, `top_review_select_wait`,
  `top_review_close_take`, `top_review_chain_budget`,
  `top_review_spent_hold`, `top_all_granted`, `calendar`, `tcont_sched`,
  `tenant_sched`).
- Calendar queue. Each tenant's calendars have 64 buckets with find-first
  occupancy maps and linked lists in a shared 8,192-node memory, a late list
  for keys behind the base and the close's put-backs, taken before every
  bucket, in which a pass reinsert keeps its place, an overflow list past
  the horizon, and wrap-safe comparisons. The buckets hold the aligned span
  of the base, and the overflow list is kept in order of span and block as
  32 span lists and 16 block lists, so a base move walks one list and moves
  every entry it walks. The check of the first wait entry rides on the step
  that answers a select, and a due entry is moved in that step. Each port
  has its own request channel and queues, so no port's calendar work waits
  on another port's (`top_calendar_wrap`, `top_review_overflow_spike`,
  `top_review_overflow_mass`, `top_review_r32_tenants`,
  `top_review_late_owed`, `calendar`, `tcont_sched`).
- Fixed placements every frame or every Nth frame at programmed start words,
  and cooperative placements granted from hints that arrive by their
  deadline, with late hints counted (`top_fronthaul`). Quiet windows placed
  in the largest gap without cutting fixed or assured service, or deferred
  and flagged (`top_quiet_window`).
- Packing of each ONU's allocations into one burst with its profile's
  overhead, split around reserved regions, never past the frame end
  (`packer`, `top_merge_frame_end`).
- Map writer sending each port's records in start order, the last with
  TLAST, an empty-map record for a map without grants and an abort record
  for a cut one, and feeding the grant history (`top_guaranteed`,
  `top_backpressure_overrun`).
- Statistics of granted, surplus and unmet words, starved frames, late
  hints, drops, stale reports, overruns and commits, with a snapshot at each
  accepted commit that holds exactly the counts at the accepting sync. The
  register block has interrupts and indirect access (`host`,
  `top_malformed`, `top_stats_snapshot_long`, `top_stats_snapshot_stall`).
- Verification. A module-based testbench runs in Verilator's timing mode
  with bus-functional models of a framer that turns ONU queues into reports
  after a programmable round trip, a hint source, a host that reconfigures
  through tasks, and a map checker. The reference model is a SystemVerilog
  package written from the interface specification that predicts every
  grant record bit for bit. A fluid two-level GPS reference measures the lag
  of every tenant and T-CONT behind its share in the full-load and
  weight-raise tests. Every unit has bound
  assertion checkers, and the small-size proofs run in SymbiYosys.

## 3. Documents

The documents below describe the block. The file of each is given beside
its title.

| Document | File | Content |
| --- | --- | --- |
| Interface Specification | `doc/interface.rst` | ports, records, registers and every scheduling rule, exact enough for a reference model |
| Microarchitecture | `doc/microarchitecture.rst` | port wheel, build phases, channels between units, memories |
| Design Review | `doc/design_review.rst` | faults found in the plan and in later changes, their fixes and the tests that cover them |
| Test Plan | `doc/test_plan.rst` | map checks and surplus lag bounds, coverage rules, exclusions, cover points and the directed coverage cases |
| Proofs | `doc/proofs.rst` | proofs at small sizes, their depths, what is not proved, the second simulator |
| Register header | `sw/ccd_regs.h` | registers for software |
| Tools | `tools/README.rst` | which tool runs each step, tool versions, layout and equivalence results |

## 4. Building and testing

The flow tools are named only under `tools/`. The other steps use Verilator,
slang, Verible and SymbiYosys. The make targets are listed below.

| Command | What it does |
| --- | --- |
| `bash .ci/run` | installs what is missing (a compiler cache included), then `make test mutants formal lint elab` in one parallel call and `make coverage` after it |
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | synthesis elaboration check, with no latch, loop, undriven or multiply driven net allowed |
| `make test` | unit and top-level tests on fixed seeds, every unit checker bound, random initial state, line and user coverage collected |
| `make coverage` | line and branch coverage of the shipped RTL and every cover point, from the data of the last `make test` |
| `make mutants` | each row of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy and run against its test |
| `make formal` | proofs of `dv/formal` and one top-level test in the second simulator |
| `make formal-deep` | the calendar list check at a greater depth, outside CI |
| `make test-long` | full-length top-level runs, outside CI because of their simulation time |
| `make synth SYNTH_BUILD=name` | slow-corner synthesis and timing of one build at 3.215 ns |
| `make pnr`, `make pnr.name` | layout of every module that `ccd_top` instantiates, or of one, from `syn/config.mk` and `syn/ccd_top.sdc`, then equivalence of the routed netlist |
| `make gate-sim`, `make gate-reset` | `top_merge_frame_end` over six frames on the synthesized block netlist in the second simulator, and reset from an unknown state |

The block is far past the size that the layout flow takes in one piece, so it
is laid out unit by unit from one config and one SDC. The wiring between the
units is not laid out.

## 5. Measured results

This revision moves a due wait entry in the calendar step whose check finds
it (Design Review, section 13), and adds the mass move case of DR-88 at the
top level. The order of grants is unchanged, and the reference model gained
only counters.
`make test`, `make mutants`, `make formal`, `make lint`, `make coverage` and
CI ran on it, with `top_sweep_r32_g32_mix_long` of `make test-long` and the
32-word tenant case on seeds 1 to 10 (Test Plan, section 5). The calendar
was laid out again (`make pnr.calendar`), and the whole block was
synthesized and run as a netlist (`make synth`, `make gate-sim`,
`make gate-reset`). The other units' layouts are of earlier revisions,
whose RTL of those units is unchanged. The model lag runs were not
repeated, since the model's grants did not change, and neither were the
other `make test-long` runs.

Each figure below names the make target that measured it. Figures of
`make test`, `make coverage`, `make mutants`, `make formal`, `make synth`
and CI were measured on this revision. Figures marked (revision before)
were measured on the revision before the tenant dispatch limit, and those
marked (release 1.0) on that release, and were not repeated. The last two
revisions change the build sequencing (a sync in the cycle of a map's last
record, the work of a build cut by an overrun, and the configuration bank's
done of a cut decision), the counts of a surplus phase cut before its first
take, the stream slice, the look-back of the checkers after a reset, timing
details of the T-CONT scheduler, the calendar and the tenant scheduler, the
unit builds and port budgets, the seeding of the top-level tests and the
reference model's pass update of a T-CONT without surplus demand. The
`FIGURE` lines of the use-case tests below were not compared with those of
the revision before. The tests print their
figures on lines that start with `FIGURE`. The first table gives the
figures of the use cases of the requirements.

| Use case | Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- | --- |
| One, full load | last record of every map after its sync, round of 1,024 words | at most 34,000 cycles | 14,356 cycles, latest of 1,688 maps, every map equal to the model (revision before) | `make test-long` (`top_full_load_soak`, 200 frames) |
| One, full load | granted words plus overhead | at least 99% of the frame | 99.856% (lowest of 1,600 measured maps) (revision before) | `make test-long` (`top_full_load_soak`) |
| One, full load | non-assured words against the weighted share, weights 1 to 64 | within 1% | 0.206% (largest over every port and tenant, 200 frames) (revision before) | `make test-long` (`top_full_load_soak`) |
| One, full load | tenant and T-CONT lag over 200 frames | tenant at most 1,072 words, T-CONT within the Test Plan's bound | tenant 96.8 words, T-CONT 2,739.3 words against a bound of 5,940.8 (revision before) | `make test-long` (`top_full_load_soak`) |
| One, full load | tenant lag behind its fluid share | at most one allocation plus one overhead (1,072 words) | 75.1 words, and 1,149.8 words of T-CONT lag against a bound of 6,062.7 | `make test` (`top_full_load`, 4 frames) |
| One, full load | last record with a commit in every frame, 19 settings of round (32 to 38,880 words), grain (32 to 4,096 words) and mix, eight ports, 1,024 backlogged T-CONTs and 256 allocations a port | at most 34,000 cycles | 18 of 19 settings met it with every map equal to the model, latest 26,738 cycles (round and grain of 32 words), see the table below. At a round and grain of 32 words with heavy and light T-CONTs a map ended late (section 7) (revision before) | `make test-long` (`top_sweep_*_long`, 32 measured frames each) |
| One, full load | the same at CI length, six settings | at most 34,000 cycles | every map equal to the model and on time in all six: 26,178 cycles at a round and grain of 32 words, 20,362 at 80 and 64, 15,702 at 128 and 4,096, 17,778 at 1,024 and 32, 14,860 at 1,024 and 64 with the mix, and 9,442 at 38,880 and 4,096, each the latest of 112 maps, on this revision (the tenant dispatch limit cuts the dispatches at 80 and 64 to 49 words and at 128 and 4,096 to 73) | `make test` (`top_sweep_*`, 3 measured frames each) |
| One, full load | last record at the smallest round and grain with a commit in every frame, and with long set-aside chains | at most 34,000 cycles | 25,794 cycles, latest of 112 maps at a round and grain of 32 words, and 20,708 cycles with 48,640 set-asides in the chain test, and 25,002 cycles over 600 maps in the 64-frame run (revision before) | `make test` (`top_worst_case`, `top_review_chain_budget`), `make test-long` (`top_worst_case_long`) |
| One, full load | every backlogged T-CONT granted, T-CONTs of weight one, round of 80 words | every T-CONT in 8 frames | 8,192 of 8,192 in 8 frames, each within the order bound of 7 maps, and 8,192 of 8,192 in 128 frames at a round of 1,024 words (`top_all_granted_long`, revision before). With T-CONTs of weight 32, 8,192 of 8,192 in 8 frames, where the revision before granted 5,458 (`top_all_granted_w32`, `make test-long`) | `make test` (`top_all_granted`) |
| Two, reconfiguration | each commit governs exactly the second frame after it | every commit | 1,536 of 1,536 accepted commits (release 1.0) | `make test-long` (`top_reconfig_long`, 200 frames, a commit in every frame) |
| Two, reconfiguration | no untouched T-CONT misses an assured word | every map | 104,482 T-CONT maps checked (release 1.0) | `make test-long` (`top_reconfig_long`) |
| Two, reconfiguration | no grant names a disabled T-CONT | every map | 3,584 maps of T-CONTs under a deleted tenant (release 1.0) | `make test-long` (`top_reconfig_long`) |
| Two, reconfiguration | an oversubscribing commit is rejected with the old generation intact | every one | 64 rejected, old generation kept (release 1.0) | `make test-long` (`top_reconfig_long`) |
| Three, fronthaul | fixed grants on their programmed start words | every frame | 300 placements checked, 357 maps equal to the model (revision before) | `make test-long` (`top_fronthaul_long`, 40 frames) |
| Three, fronthaul | timely hints granted in full, late hints counted | every hint | 223 timely in full, 56 late counted (revision before) | `make test-long` (`top_fronthaul_long`) |
| Four, occupancy | no grant beyond the report less grants since it plus fixed | every grant | 79,248 grants checked, 16,216 at the bound, 2,720 polls (release 1.0) | `make test-long` (`top_occupancy_bound_long`, 100 frames) |
| Five, quiet windows | window placed, or deferred and flagged | every request | 1 placed at the largest gap, 2 deferred and flagged, 186 maps equal to the model (revision before) | `make test-long` (`top_quiet_window_long`, 24 frames) |
| Corner | calendar wrap, tags on both sides of the horizon | reached and checked | 29 overflow insertions, 12 bucket wraps, 4 tag wraps, 953 maps equal to the model (revision before) | `make test-long` (`top_calendar_wrap_long`, 120 frames) |
| Corner | tenant deleted with T-CONTs in the calendar | reached and checked | 64 queued at the deletion, no word while deleted, 18,944 after its return, 233 maps equal to the model (revision before) | `make test-long` (`top_tenant_delete_long`, 30 frames) |
| Corner | report in the frame its T-CONT moves | reached and checked | 564 words before, none after, 4 stale, 185 maps equal to the model (revision before) | `make test-long` (`top_move_report_long`) |
| Corner | merged burst that would cross the frame end | reached and checked | 108 words least room, 10 splits, 185 maps equal to the model (revision before) | `make test-long` (`top_merge_frame_end_long`) |
| Corner | weight raised from 1 to 64 on the tenant holding the head tag | reached and checked | the tenant took 93.5% of the next three maps, 233 maps equal to the model (revision before) | `make test-long` (`top_weight_raise_long`, 30 frames) |
| Guaranteed service | every map equal to the model, round trips of one to three frames | every map | 1,600 maps and 167,040 records equal over 200 frames (release 1.0) | `make test-long` (`top_guaranteed_long`) |
| Statistics | snapshot rows equal to the model, commit every frame | every word | 0 of 34,816 words differ over 64 frames (release 1.0), and 0 of 8,704 with the stream stalled over 16 frames (revision before) | `make test-long` (`top_stats_snapshot_long`, `top_stats_snapshot_stall_long`) |

The full-length sweep (`make test-long`, `top_sweep_*_long`) gave the
latest last records below, each over 344 maps of eight ports with 32
measured frames, 1,024 backlogged T-CONTs a port and a commit in every
frame, every map equal to the model. The run was made once on the revision
before this one.

| Round (words) | Grain 32 | Grain 64 | Grain 4,096 | Mix of heavy and light T-CONTs |
| --- | --- | --- | --- | --- |
| 32 | 26,738 | 25,530 | 25,794 | late map at grain 32, section 7 |
| 80 | 23,186 | 20,906 | 19,990 | |
| 128 | 20,130 | 17,254 | 17,138 | 18,982 at grain 32, 15,750 at grain 64 |
| 1,024 | 18,010 | 14,164 | 11,118 | 15,140 at grain 64 |
| 38,880 | 18,366 | 14,378 | 9,642 | |

In the same run, `top_worst_case_long`, `top_all_granted_long` and
`top_full_load_soak` passed, and `top_all_granted_w32` failed under the close
rule of that revision, granting 5,458 of 8,192 backlogged T-CONTs. The
model-only lag runs of the Test Plan, section 6.3, were repeated on this
revision. A later run on that revision passed
`top_calendar_wrap_long`, `top_fronthaul_long`, `top_quiet_window_long`,
`top_tenant_delete_long`,
`top_move_report_long`, `top_merge_frame_end_long`, `top_weight_raise_long`
and `top_stats_snapshot_stall_long`, each with every map equal to the
model, and their figures above are from it. The other 11 full-length runs of
`make test-long` were not run on that revision. On this revision, which charges the tenant start tag exactly, the model-only
lag runs gave the figures of the Test Plan, section 6.3, and no other
full-length run was made, `top_review_move_all_long` included. On release 1.0 the 22
full-length runs other than the sweep were run once, and 19 of 22 passed
with every map equal to the model, `top_reconfig_long` with 1,697 maps and
174,913 records.

The second table gives the checks of the whole design.

| Check | Target | Measured | Make target |
| --- | --- | --- | --- |
| Line coverage of the shipped RTL | at least 90% | 98.97% (5,279 of 5,334 lines) | `make coverage` |
| Branch coverage of the shipped RTL | at least 90% | 98.54% (2,095 of 2,126 arms) | `make coverage` |
| Cover points of the Test Plan | every one | 72 of 72 | `make coverage` |
| Tests | every one passes | 79 of 81 pass, and `top_review_late_drain` and `model_lag_budget56` fail as listed in section 7, each ending as listed | `make test` |
| Mutants (deliberate test bugs) killed | every one, at most two waived | 28 of 30, M07 and M25 waived | `make mutants` |
| Proof jobs | every job passes | 6 of 6. FIFO, stream slice and tenant selection are proved unbounded. The calendar lists with their late lists, its per-port queue and progress bound, and the packer record order have no failure within depth 30, and the allocation budget and dispatch size none within depth 46. | `make formal` |
| Second simulator, `top_guaranteed` with every checker | pass | passed in the CI run | `make formal` (runs `make test-sim2`) |
| Worst setup slack of the whole block, 3.215 ns, slow corner | 0 ps or more | +20.9 ps (1,233,381 cells, 261,763 registers), in the tenant scheduler's charge division, whose RTL is unchanged (+102.1 ps on the revision before), worst recovery slack +2,766.7 ps, layout estimate met with 11 ps | `make synth SYNTH_BUILD=top` |
| Layout of the units | every module that `ccd_top` instantiates | 14 of 14 under the present constraints (the calendar on this revision, with +231.45 ps of setup slack at the slow corner and +29.11 ps of hold slack at the fast corner, and the other 13 on earlier revisions, whose RTL of them is unchanged), each with every net routed, no router violation, no negative setup, hold, recovery or removal slack at the slow and the fast corner, and its routed netlist proved equal to its RTL (Tools, section 6) | `make pnr.<build>` |
| Netlist from an unknown state leaves reset with every control output known | pass | passed, 20,014 cycles, on the netlist of this revision | `make gate-reset` |
| Top-level test on the synthesized block netlist | pass | passed on the netlist of this revision, `top_merge_frame_end` on port 0 over six frames, 41 maps equal to the model, 1,527 s of wall time | `make gate-sim` |
| CI, `bash .ci/run` on eight cores | about 30 minutes | 53 min 35 s and 239 CPU-minutes, exit 0, in a clean clone with an empty home folder, on eight cores shared with the netlist simulation and other runs for its first half, so the target is not met | `.ci/run` |
| CI, `bash .ci/run` on two cores | well within 120 minutes | 2 h 6 min 31 s and 246 CPU-minutes, exit 0, on the revision before this one, pinned to two cores of a machine whose other cores ran other work, so the target is not met (section 7). This revision was not measured on two cores | `.ci/run` |

The eight-core CI time was measured in a clean clone with an empty home
folder with GNU time (`/usr/bin/time -v bash .ci/run`).

The slack of each unit synthesized on its own is given below, each from
`make synth SYNTH_BUILD=name` under the present port budgets (Tools,
section 6), the calendar on this revision and every other unit on the
revision of its last layout, whose RTL of that unit is the present one. These figures are not comparable with those of
earlier revisions, which gave every port of a unit a fifth of the period.
Every unit but the reset synchronizer, which has no recovery check, also
meets recovery, by +2,012 ps or more. Layout figures of each
unit are in Tools, section 6.

| Unit | Build | Worst setup slack (ps) |
| --- | --- | --- |
| `ccd_axis_slice` | `axis_slice` | +670.9 |
| `ccd_calendar` | `calendar` | +118.6, with the riding wait move (+357.9 before it), on the path from `seq_wheel_port` to the planner's select context, layout estimate met with 1 ps |
| `ccd_cfg_bank` | `host_cfg_bank` | +366.2, layout estimate -16 (section 7) |
| `ccd_cfg_read_share` | `cfg_read_share` | +114.9 |
| `ccd_frame_seq` | `frame_seq` | +86.7 |
| `ccd_map_writer` | `map_writer` | +104.6 |
| `ccd_packer` | `packer` | +127.7 |
| `ccd_placer` | `placer` | +572.0 |
| `ccd_regs` | `host_regs` | +609.3 |
| `ccd_report_ingest` | `report_ingest` | +291.8 |
| `ccd_reset_sync` | `reset_sync` | +522.4 |
| `ccd_sla_engine` | `sla_engine` | +176.2, layout estimate -4 (section 7) |
| `ccd_stats` | `host_stats` | +406.8 |
| `ccd_tcont_sched` | `tcont_sched` | +102.6 |
| `ccd_tenant_sched` | `tenant_sched` | +32.2 |

The synthesis figures come from netlists with wire loads from area. The
tenant scheduler's worst path ran from the packer's query answer into its
stage-5 charge register, because synthesis formed the grants of both
answers with one shared compare and subtraction and put the answer in front
of them. The two grants are now kept apart, and the answer only chooses
between them.

## 6. Release 1.0

Release 1.0 has every feature of section 2, and no known issue below is a
data corruption or a hang. On the release 1.0 revision `make synth` of the
whole block met 3.215 ns at the slow corner, every one of the twelve units
passed `make pnr.<build>` (every net routed, no router violation, no
negative setup or hold slack at the slow and the fast corner, and its
routed netlist proved equal to its RTL), and the synthesized block netlist
passed `make gate-sim` and `make gate-reset`. The wiring between the units
is not laid out.

This revision and the one before it change the calendar, the T-CONT
scheduler, the tenant scheduler, the pass engine's scheduler operation, the
grant table's allocation flags, the reference model and the Interface
Specification, sections 4.4, 13.1 to 13.5 and 20.
`make synth` of the whole block meets 3.215 ns on this revision (section
5). The layout of the changed units and the netlist runs were not repeated,
so their figures are those of release 1.0.

This revision removes faults of the revision before it. A sync in the cycle
in which the map writer took the last record of a map was taken as an
overrun, so the map was closed twice, by its TLAST record and by an abort
record, and an overrun was counted (`top_sync_last_record`). A sync that
cut a build in its boundary or capacity phase let work of the cut build end
a phase of the next build, so the tenant scheduler dispatched during
packing and the next map lost records (`top_early_sync_boundary`,
`top_early_sync_capacity`). A reset of one to five cycles in mid-traffic
fired a checker that looked back across the reset (`top_reset_short`), and
the stream slice accepted beats in reset (`axis_slice`). A surplus phase
cut before its first take now makes no counts, as the Interface
Specification states (section 4.4).

This revision also removes faults of release 1.0. A surplus phase that ran
out of capacity while a tenant's round-end take was still open closed at
once, so the take's chain of set-asides stopped part way and later maps
differed from the specification's (Design Review, DR-34). Keys behind a
calendar's base were filed at the head of the base bucket, so T-CONTs owed
service were taken last filed first, and some went without service for
tens of frames (DR-31, DR-36). No test of the release reached either,
because every build that could reach them overran first. A commit that
moved every backlogged T-CONT of one port to another tenant slowed the pass
of all eight ports to one visit per two turns (DR-28). With the moves now one
calendar request each, `top_review_move_all` ends every pass of the move
builds at 8,360 cycles, within the budget of 8,450, where the earlier RTL
ended them at 16,520 cycles.

This revision removes three order faults and a broken invariant. The close
filed set-aside T-CONTs by key behind the T-CONTs served in the phase, so
with T-CONTs of weight 32 and the budget spent in every frame the same
T-CONTs were served first again, and only 5,458 of 8,192 backlogged
T-CONTs were granted in 8 frames (DR-41). `top_all_granted_w32` now grants
all 8,192. After a tenant sat out on a zero allocation count, the most owed
T-CONT was served third (DR-43), and `top_review_spent_hold` now checks the
order in every map. A pass update that changed a weight moved a late entry
to the end of its list (DR-52). With every weight of one tenant toggled
between 1 and 2 in every frame and the budget spent, the model's longest
wait of a toggled T-CONT fell from 84 frames to 8 (`model_weight_toggle`).
The rounded charge of a tenant's start tag let tenants whose weights divide
4,096 unevenly run ahead, so the model alone broke the tenant lag bound of
the requirements at a round and grain of 32 words (140.3 words against 80
over 200 frames). With the exact charge it stays at 34.9 words
(`model_lag_soak_r32_g32`). An overrun that cut a set-aside chain cleared
the allocation flags that the chain read, so it set aside a whole calendar
(DR-53), and the flags are now held until the pass.

On the revision before this one, the deadline was met in 18 of the 19
settings of the full-length sweep, from a round and grain of 32 words to a
round of 38,880 words, with eight ports at full load and a commit in every
frame, and that revision gave the same last records at the six settings of
`make test`. This revision gave the same at four of them and shorter or
longer ones where the dispatch limit cuts the dispatches (section 5). It is
still missed at a round and grain of 32 words when most dispatches end a
round with a select to wait for, with one tenant or with light T-CONTs, and
on some seeds with few T-CONTs a tenant. The known issues are listed below
with their figures.

## 7. Known issues

The issues below are known in this revision, each with its reason and best
figure. Tests listed here still run in `make test` or `make test-long`. Each is
listed with the checker, port and frame of its first failure, and is
reported as a known failure without failing CI only when it ends there.

| Issue | Reason and best figure |
| --- | --- |
| Deadline missed with one tenant draining at a 32-word round (`top_review_late_drain`) | With every T-CONT of a port in one tenant at a round and grain of 32 words, every dispatch ends a round. The select of its take is queued behind the insert of the finished T-CONT, and the calendar issues one step of a port in each turn, so the tenant dispatches once in four port turns. When the budget is spent, the 256 T-CONTs served first are back in the wait calendar holding an allocation, and one select sets aside the 767 ready T-CONTs ahead of them and moves the 256, one step per turn (1,027 turns). The map of frame 4 misses 34,000 cycles on every port, latest 35,225 cycles, and later maps are on time (a run with the error limit raised, `make build/test/top_review_late_drain/result` with `SIM_ARGS=+verilator+error+limit+10000000`; the test stops at the first failure). A count of that build on an instrumented copy of the testbench estimates that a select queued ahead of the insert would save about 512 turns, but the finished T-CONT could then not be chosen as the next, which changes the order of the Interface Specification, section 13, and is not planned. A choice of two T-CONTs ahead was built once and made `top_review_r32_tenants` later (Design Review, DR-26, DR-45, DR-98). |
| Deadline missed at a 32-word round with light T-CONTs (`top_sweep_r32_g32_mix_long`) | In the full-length sweep at a round and grain of 32 words with heavy and light T-CONTs, `build_within_deadline_a` fails on the port 0 map of frame 4, the first after the queues are primed, and the run stops there. Three quarters of the T-CONTs hold 32 to 80 words, so most dispatches end a round. A run of that build on the revision before this one, with its turns counted, found the calendar busy in 93% of port 0's surplus turns: the insert and select of round ends took 62% of them, set-asides 21% and wait moves 9%, one calendar step per port turn. On this revision the full-length run fails in the same way, on the same map (`make test-long`), and the riding wait move did not bring that map within the deadline. The other 18 settings of the full-length sweep met the deadline on the revision before the dispatch limit (section 5). |
| Walk and move of one select not bounded (Design Review, DR-82, DR-88) | The calendar's overflow list is kept as span and block lists, so a base move walks one list and moves every entry it walks, and an entry is walked at most twice for each filing. The walk is still not bounded within one select. With 1,020 equal keys in one span list a select walks 1,020 entries, and in a block list 2,040. `top_review_overflow_spike` measures the first at the top level, and its latest map ends 21,644 cycles after its sync. With 1,020 equal keys in a block list of a wait calendar, one select walks 2,040 entries and moves all 1,020 to the ready calendar, about 3,064 port turns. `top_review_overflow_mass` builds that state at the top level, and the map of that build ends 33,173 cycles after its sync, 827 cycles inside the deadline, every map equal to the model. The calendar unit test answers that select over 1,000 such keys in turn 3,003 of its port (`make build/test/calendar/result`). The bound of the Microarchitecture, section 5.4, also allows a select that walks the moved entries again through the ready calendar's lists, which would take longer, and no test builds that state. The overflow walk case of DR-27 meets the deadline on every map (`top_review_overflow_walk`, latest 15,527 cycles of 41 maps, every map equal to the model). |
| Deadline missed at a 32-word round with few T-CONTs a tenant on some seeds (`top_review_r32_tenants_seed10`) | Every port holds 30 to 60 reporting T-CONTs in 2 to 8 tenants at a round and grain of 32 words, with queues that grow by 2,000 to 4,000 words a frame, and the first syncs of the ports are 4,200 cycles apart. On seed 1, which `make test` runs, every one of the 96 maps meets the deadline, the latest at 33,968 cycles. Of seeds 1 to 10, seeds 3, 4, 5 and 10 leave 6, 2, 3 and 11 maps late on one or two ports, with latest finished maps of 35,250, 35,968, 34,079 and 37,857 cycles, every map equal to the model (Test Plan, section 5). The port is calendar-bound: in the late build of seed 1 before the riding wait move the calendar issued a step in 3,391 of 3,755 turns, and the riding move took 689 steps off that build. Seed 10 runs in `make test-long` as a listed known failure, ending at `build_within_deadline_a` on the port 3 map of frame 4. |
| Wait after weight changes (Design Review, DR-40, `top_review_weight_toggle`) | A commit that changes the weights of a tenant's T-CONTs refiles each of them by its new key in the pass, in visit order. With every weight of one tenant toggled between 1 and 2 in every frame, the model's longest wait of a toggled T-CONT over 200 frames is 1 frame with the budget open and 8 frames with it spent, against 5 for a steady tenant (`model_weight_toggle`, `make test-long`). Late entries now keep their place (DR-52), which brought the spent case down from 84 frames. The specification gives no bound for this wait. |
| Tenant lag where `max_alloc + HMAX` is below 94 words (`model_lag_soak_r32_g32_h0`, `model_lag_soak_r32_g32_h8`, `model_lag_soak_r48_g48_h0`) | The tenant lag bound of the requirements is derived for `max_alloc + HMAX` of 94 words or more (Interface Specification, section 20). Below that, a dispatch of 32 words is already more than half the bound, and a smaller dispatch limit would double the dispatches of a 32-word round. The model alone (200 frames, `make test-long`) reaches a tenant lag of 34.4 words against 32 with no overhead and 43.5 against 40 with an overhead of 8 words at a round of 32. At a round of 48 with no overhead the tenant lag holds (35.4 against 48) but the T-CONT lag reaches 2,891.1 against 1,950.3 with set-asides in every frame. The rules before the dispatch limit gave the same or larger lags at these settings. The dispatch limit brought `model_lag_soak_r1024_g4096` within the bound (609.3 words against 1,072, was 1,275.7). |
| T-CONT lag with heavy and light T-CONTs at a 32-word round (`model_lag_soak_r32_g32_mix`) | The allocation budget is spent in every frame and T-CONTs are set aside, which is outside the conditions of the Test Plan's T-CONT bound. The model alone exceeds that bound from frame 112 and reaches 4,482.5 words against 2,331.8 for T-CONT 393 (`make test-long`). Its tenant lag stays at 41.1 words against 80. |
| Lag with a small surplus budget (`model_lag_soak_budget16`, `model_lag_soak_budget6`) | With assured words on 240 or 250 T-CONTs of tenants 0 to 7, the surplus phase has 16 or 6 allocations. The budget reserve for needy tenants (Interface Specification, section 13.3) keeps the tenant lag of the 16-allocation run within 80 words (43.3 in the model over 200 frames, 34.2 at the top level over 18 frames in `top_budget16_long`), with `BUDGET_SHORT` clear. Its T-CONT lag still reaches 19,428.0 words against 2,068.4 in the model, because T-CONTs are set aside in every frame, which is outside the conditions of the Test Plan's T-CONT bound. With 6 allocations for 8 needy tenants no rule can give each tenant an allocation, `BUDGET_SHORT` is set in every build, and the model's tenant lag reaches 3,572.2 words against 80. The admission check does not refuse such a configuration. |
| Tenant lag whenever a build sets `BUDGET_SHORT` (`model_lag_budget56`, `model_lag_soak_budget56`) | The tenant lag bound of the requirements does not hold in a build that sets `BUDGET_SHORT`, and the Interface Specification derives none there (sections 13.3 and 20). The budget reserve marks a needy tenant once in a phase. A tenant whose T-CONTs carry less than its share of a phase uses its one reserved allocation, is not marked again, and sits out once the budget is spent, while the other tenants take its share through allocations they already hold. This happens at budgets well above the number of needy tenants too, and the admission check does not refuse such a configuration. With assured words on 200 T-CONTs of tenants 0 to 7, which leaves 56 allocations, and 300 T-CONTs of 16 to 80 words a frame at random weights in tenants 8 to 11, every build sets `BUDGET_SHORT`. The model alone exceeds the bound of 1,048 words from the first measured map, and tenant 10 lags by 5,239.6 words after four maps (`model_lag_budget56`, `make test`). Over 200 frames the lag grows with the run to 477,788.2 words (tenant 11), and the T-CONT lag reaches 18,870.5 words against 5,555.3 (`model_lag_soak_budget56`, `make test-long`). |
| Boundary cuts left open | Early syncs cut builds in every phase and the model replays each cut build from `PORT_CUT` (Interface Specification, section 4.4). The state that a build cut in its boundary phase leaves is not specified when a further commit is decided at the next sync, or when the close of the cut build is still running as the next build decides (Design Review, DR-75). |
| Token debits of a cut build | A T-CONT that the pass visited in a build cut by an overrun keeps the debits of its buckets, although no map is sent, as the Interface Specification allows (section 4.4). A T-CONT with 16 or more assured words per frame is refilled in full the next frame. One with fewer, which saves across frames to reach a grant, can lose what it saved. |
| Mutants M07 and M25 are waived | M07 exchanges the flop and macro builds of one memory, which no test can tell apart by function. M25 changes only the cost that ranks macro tilings, so the behaviour is unchanged. |
| Checks are bounded | The calendar lists and the packer record order have no failure within depth 30, and the allocation budget and dispatch size none within depth 46. `make formal-deep` checks the calendar to depth 33, within which a hand run of the M24 copy failed, and M27 was not found within depth 34. The tenant scheduler check never reaches a second build. That a port's build ends within its bound is checked only in simulation (`build_within_deadline_a`). See the Proofs document, sections 3 to 6. |
| Wiring between units | The units are laid out one by one, and the wiring between them is not laid out. See Tools, section 6. |
| Netlist test | The synthesized block simulates at 60 to 150 cycles a second in the second simulator, so the netlist test is one port over six frames (`top_merge_frame_end`), not a full eight-port test. |
| FIFO ready in reset | `ccd_fifo` raises its upstream ready whenever it is not full, in reset too, unlike the stream slice, whose ready is a register that reset clears. Every FIFO of the block is written only by logic under the same reset, so no entry is lost, but a FIFO placed behind a port of another reset domain would take a transfer in reset. |
| CI time on two cores | `bash .ci/run` pinned to two cores, in a clean clone with an empty home folder, took 2 h 6 min 31 s and 246 CPU-minutes (exit 0) on the revision before this one, while the other six cores of the machine ran other work. That is past the 120 minutes allowed. About 135 CPU-minutes of it are test runs, nearly all of them top-level tests that take 170 to 380 s each whatever their frame count (a sweep test spends its first 224,090 cycles configuring the block through the register bus, with 49,838 host accesses), and 22 are the build of the top-level testbench. This revision adds `top_review_overflow_mass` and `model_overflow_mass` to `make test`, and its eight-core run took 239 CPU-minutes, so on two cores it would need about 120 minutes at best. It was not measured on two cores, and no test was taken out of the suite. |
| Unit synthesis estimates | `make synth SYNTH_BUILD=host_cfg_bank` and `make synth SYNTH_BUILD=sla_engine` meet the clock in their netlist timing (+366.2 and +176.2 ps), but the synthesis tool's layout estimate misses by 16 ps (from `u_small.placement_active_q` to `cfg_all_placement`) and by 4 ps (the register of `sla_pck_alloc` to its port), so both runs fail. Their routed layouts meet setup with +218.22 and +249.09 ps at the slow corner (`make pnr.host_cfg_bank`, `make pnr.sla_engine`). The pass engine's estimate met before its operation output took 0.30 of the period instead of 0.35. |
| Memory area | An ingest entry is 350 bits, so each port needs eight 256x256 macros for it. |
| Module size | `ccd_top` is about 810 lines of wiring, past the guide of about 600 lines, and is left whole. |
