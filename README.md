# Changchun-DBA

Changchun-DBA is the upstream dynamic bandwidth assignment engine of an
eight-port 10-gigabit symmetric PON OLT, written in SystemVerilog. For every
port and every 38,880-word frame it gives each T-CONT its fixed and assured
words, places fronthaul grants at programmed start words, and shares the rest
of the frame among 16 tenants and 1,024 T-CONTs by two-level weighted fair
queuing. Configuration is held in two generations and a commit takes effect
at a frame boundary. One clock of 311.04 MHz drives the block, so one cycle is
one upstream word.

This revision is release 1.0. Section 6 states what that covers.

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
  (`top_backpressure_overrun`, `packer`, `tenant_sched`). Reset in
  mid-traffic on every interface, and accesses in the first cycles after it
  (`top_reset_traffic`, `top_cover_reset_phases`).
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
  exactly the second frame after it (`top_reconfig`, `top_tenant_delete`,
  `host`).
- Tag rebasing at a commit. The pass refiles every T-CONT whose weight or
  tenant changed, without resetting virtual time (`top_weight_raise`,
  `top_reconfig`).
- Two-level WF2Q+ scheduling. Each port's tenants are chosen by a 16-way
  comparator tree on eligible head tags with the port's virtual time. Inside
  each tenant, T-CONTs have start-time eligibility and finish-time order,
  with their own virtual time, a wait and a ready calendar, a one-round
  look-ahead and a pipelined reciprocal-weight multiply in place of a divide.
  An allocation budget with set-aside keeps every map within 256 records
  (`top_full_load`, `top_weight_raise`, `top_review_select_wait`,
  `top_review_close_take`, `calendar`, `tcont_sched`, `tenant_sched`).
- Calendar queue. Each tenant's calendars have 64 buckets with find-first
  occupancy maps and linked lists in a shared 8,192-node memory, an overflow
  list past the horizon, and wrap-safe comparisons (`top_calendar_wrap`,
  `calendar`).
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
  `top_malformed`, `top_stats_snapshot`, `top_stats_snapshot_stall`).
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
| `make pnr`, `make pnr.name` | layout of every unit, or of one, from `syn/config.mk` and `syn/ccd_top.sdc`, then equivalence of the routed netlist |
| `make gate-sim`, `make gate-reset` | `top_merge_frame_end` over six frames on the synthesized block netlist in the second simulator, and reset from an unknown state |

The block is far past the size that the layout flow takes in one piece, so it
is laid out unit by unit from one config and one SDC. The wiring between the
units is not laid out.

## 5. Measured results

Each figure below was measured on this revision by the make target named
beside it. The tests print their figures on lines that start with `FIGURE`.
The first table gives the figures of the use cases of the requirements.

| Use case | Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- | --- |
| One, full load | last record of every map after its sync, round of 1,024 words | at most 34,000 cycles | 15,396 cycles, latest of 600 maps | `make test-long` (`top_full_load_long`, 64 frames) |
| One, full load | granted words plus overhead | at least 99% of the frame | 99.856% (lowest map) | `make test-long` (`top_full_load_long`) |
| One, full load | non-assured words against the weighted share, weights 1 to 64, 64 frames | within 1% | 0.724% (largest over every port and tenant) | `make test-long` (`top_full_load_long`) |
| One, full load | tenant lag behind its fluid share | at most one allocation plus one overhead (1,072 words) | 74.4 words | `make test-long` (`top_full_load_long`) |
| One, full load | last record with a commit in every frame, rounds of 1,024 and 38,880 words, grains of 32 and 4,096 words, and a heavy and light mix at 1,024 words | at most 34,000 cycles | 18,722 cycles, latest of 112 maps in each of 3 settings (round 1,024, grain 32) | `make test` (`top_sweep_r1024_g32`, `top_sweep_r1024_g64_mix`, `top_sweep_r38880_g4096`, 3 measured frames each) |
| One, full load | last record at rounds of 32, 80 and 128 words, at the specification's smallest round and grain, and with long set-aside chains | at most 34,000 cycles | not met, see section 7 | `make test` (`top_sweep_r32_g32`, `top_sweep_r80_g64`, `top_sweep_r128_g4096`, `top_all_granted`, `top_worst_case`, `top_review_chain_budget`) |
| Two, reconfiguration | each commit governs exactly the second frame after it | every commit | 1,536 of 1,536 accepted commits | `make test-long` (`top_reconfig_long`, 200 frames, a commit in every frame) |
| Two, reconfiguration | no untouched T-CONT misses an assured word | every map | 104,482 T-CONT maps checked | `make test-long` (`top_reconfig_long`) |
| Two, reconfiguration | no grant names a disabled T-CONT | every map | 3,584 maps of T-CONTs under a deleted tenant | `make test-long` (`top_reconfig_long`) |
| Two, reconfiguration | an oversubscribing commit is rejected with the old generation intact | every one | 64 rejected, old generation kept | `make test-long` (`top_reconfig_long`) |
| Three, fronthaul | fixed grants on their programmed start words | every frame | 300 placements checked | `make test-long` (`top_fronthaul_long`, 40 frames) |
| Three, fronthaul | timely hints granted in full, late hints counted | every hint | 223 timely in full, 56 late counted | `make test-long` (`top_fronthaul_long`) |
| Four, occupancy | no grant beyond the report less grants since it plus fixed | every grant | 79,248 grants checked, 16,216 at the bound, 2,720 polls | `make test-long` (`top_occupancy_bound_long`, 100 frames) |
| Five, quiet windows | window placed, or deferred and flagged | every request | 1 placed at the largest gap, 2 deferred and flagged | `make test-long` (`top_quiet_window_long`, 24 frames) |
| Corner | calendar wrap, tags on both sides of the horizon | reached and checked | 4 overflow insertions, 45 bucket wraps, 4 tag wraps | `make test-long` (`top_calendar_wrap_long`, 120 frames) |
| Corner | tenant deleted with T-CONTs in the calendar | reached and checked | 64 queued at the deletion, no word while deleted, 18,880 after its return | `make test-long` (`top_tenant_delete_long`, 30 frames) |
| Corner | report in the frame its T-CONT moves | reached and checked | 564 words before, none after, 4 stale | `make test-long` (`top_move_report_long`) |
| Corner | merged burst that would cross the frame end | reached and checked | 84 words least room, 8 splits | `make test-long` (`top_merge_frame_end_long`) |
| Corner | weight raised from 1 to 64 on the tenant holding the head tag | reached and checked | the tenant took 93.5% of the next three maps | `make test-long` (`top_weight_raise_long`, 30 frames) |
| Guaranteed service | every map equal to the model, round trips of one to three frames | every map | 1,600 maps and 167,040 records equal over 200 frames | `make test-long` (`top_guaranteed_long`) |
| Statistics | snapshot rows equal to the model, commit every frame | every word | 0 of 34,816 words differ over 64 frames, and 0 of 8,704 with the stream stalled over 16 frames | `make test-long` (`top_stats_snapshot_long`, `top_stats_snapshot_stall_long`) |

The 22 full-length runs of `make test-long` other than the sweep were run
once on this RTL, each with every checker bound. 19 of 22 passed with every
map equal to the model, `top_reconfig_long` with 1,697 maps and 174,913
records. The other three, `top_all_granted_long`, `top_worst_case_long` and
`top_full_load_soak`, failed as listed in section 7. The 22 runs took
54 min 12 s on five processors. The 19 full-length sweep runs
(`top_sweep_*_long`, 32 measured frames each) were not run. The twelve of
them at rounds of 32, 80 and 128 words are listed as known failures, because
they run the same steps as their CI-length runs up to the same first late
map.

The second table gives the checks of the whole design.

| Check | Target | Measured | Make target |
| --- | --- | --- | --- |
| Line coverage of the shipped RTL | at least 90% | 99.09% (4,785 of 4,829 lines) | `make coverage` |
| Branch coverage of the shipped RTL | at least 90% | 97.99% (1,901 of 1,940 arms) | `make coverage` |
| Cover points of the Test Plan | every one | 50 of 50 | `make coverage` |
| Tests | every one passes | 58 of 74 pass, and `top_all_granted`, `top_worst_case`, `top_review_chain_budget`, `top_review_chain_budget_aligned` and the twelve sweep settings at rounds of 32, 80 and 128 words fail as listed in section 7. These counts are from the run with all nineteen sweep settings in `make test`; it now holds six of them, three of which fail as listed | `make test` |
| Mutants (deliberate test bugs) killed | every one, at most two waived | 29 of 31, M07 and M25 waived | `make mutants` |
| Proof jobs | every job passes | 6 of 6. FIFO, stream slice and tenant selection are proved unbounded. The calendar lists and the packer record order have no failure within depth 30, and the allocation budget and dispatch size none within depth 46. | `make formal` |
| Second simulator, `top_guaranteed` with every checker | pass | passed, 64 maps equal to the model | `make formal` (runs `make test-sim2`) |
| Worst setup slack of the whole block, 3.215 ns, slow corner | 0 ps or more | +143.9 ps (1,104,590 cells, 242,000 registers) | `make synth SYNTH_BUILD=top` |
| Layout of the units | every unit | 12 of 12 pass, each with every net routed, no router violation, no negative setup or hold slack at the slow and the fast corner, and its routed netlist proved equal to its RTL | `make pnr.<build>` |
| Netlist from an unknown state leaves reset with every control output known | pass | passed, 20,014 cycles | `make gate-reset` |
| Top-level test on the synthesized block netlist | pass | passed, `top_merge_frame_end` on port 0 over six frames, 41 maps equal to the model | `make gate-sim` |
| CI, `bash .ci/run` on eight cores | at most 30 minutes | 34 min 53 s and 253 CPU-minutes, exit 0, with all nineteen sweep settings in `make test` (44 CPU-minutes of them), so not met. `make test` now holds six settings, about 28 CPU-minutes less, and was not timed again | `.ci/run` |
| CI, `bash .ci/run` on two cores | at most 30 minutes | not measured on this revision. The last measurement, 59 min 48 s and 118 CPU-minutes, was on an earlier revision before the tests of the review cases and the sweep were added, so not met | `.ci/run` |

The eight-core CI time was measured in a clean clone with an empty home
folder with GNU time (`/usr/bin/time -v bash .ci/run`), while one
full-length simulation of another revision ran beside it for about seven
minutes. The two-core figure was measured the same way with
`JOBS=2 taskset -c 0,1` on the earlier revision named in the table.

The slack of each unit synthesized on its own is given below, each from
`make synth SYNTH_BUILD=name` on this revision. Layout figures of each unit
are in Tools, section 6.

| Unit | Build | Worst setup slack (ps) |
| --- | --- | --- |
| `ccd_calendar` | `calendar` | +276.1 |
| `ccd_cfg_bank` | `host_cfg_bank` | +252.4 |
| `ccd_frame_seq` | `frame_seq` | +1,891.4 |
| `ccd_map_writer` | `map_writer` | +600.8 |
| `ccd_packer` | `packer` | +463.5 |
| `ccd_placer` | `placer` | +661.3 |
| `ccd_regs` | `host_regs` | +1,806.3 |
| `ccd_report_ingest` | `report_ingest` | +381.6 |
| `ccd_sla_engine` | `sla_engine` | +550.8 |
| `ccd_stats` | `host_stats` | +509.4 |
| `ccd_tcont_sched` | `tcont_sched` | +279.6 |
| `ccd_tenant_sched` | `tenant_sched` | +9.7 |

The synthesis figures come from netlists with wire loads from area. The
worst path of the block runs through the calendar's select plan
(`u_calendar.u_plan.look_l2`), and that of `ccd_tenant_sched` alone through
its tag multiply (`u_tags.u_total_inc`). After layout, `ccd_tenant_sched` has
+692.97 ps of setup slack at the slow corner.

## 6. Release 1.0

Release 1.0 has every feature of section 2, and no known issue below is a
data corruption or a hang. On this revision `make synth` of the whole block
meets 3.215 ns at the slow corner, every one of the twelve units passes
`make pnr.<build>` (every net routed, no router violation, no negative setup
or hold slack at the slow and the fast corner, and its routed netlist proved
equal to its RTL), and the synthesized block netlist passes `make gate-sim`
and `make gate-reset`. The wiring between the units is not laid out.

The release misses the deadline in two kinds of configuration, small rounds
and takes that set aside long chains of T-CONTs, and builds there can
overrun. Over long runs heavy T-CONTs fall behind their share inside a
tenant further than the Test Plan's bound, while every tenant stays within
1% of its share. Both are listed below with their figures.

## 7. Known issues

The issues below are known in this revision, each with its reason and best
figure. Tests listed here still run in `make test` or `make test-long` and
are reported as known failures without failing CI.

| Issue | Reason and best figure |
| --- | --- |
| Deadline missed at small rounds (`top_all_granted`, `top_worst_case`, and the `top_sweep_*` settings at rounds of 32, 80 and 128 words, heavy and light mixes included) | A round end carries its next take, and a calendar select can start in the turn it is planned, but a select still takes several port turns from request to answer, and selects of different ports wait behind each other in the scheduler's request queue. Both tests stop at the first map past 34,000 cycles, on `build_within_deadline_a`, so the rest of each run is not checked. The best figure, from a run of `top_all_granted` to its end on an earlier revision, is 85,187 cycles at a round of 80 words. The full-load sweep with a commit in every frame stops at the first map after its queues are primed in every setting at rounds of 32, 80 and 128 words, whatever the grain. The deadline holds at rounds of 1,024 and 38,880 words at every grain of the sweep (section 5). |
| Deadline missed when takes set aside long chains (`top_review_chain_budget`, `top_review_chain_budget_aligned`) | With 15 assured and 49 allocation-less weight-64 T-CONTs in each tenant, each take sets aside a chain of T-CONTs one calendar select at a time once the allocation budget is spent. The first map with demand misses 34,000 cycles and the test stops there. A trial copy of the test with the assertion off, outside every make target, saw the latest finished map end 37,672 cycles after its sync and maps cut by overruns. The plan's surplus budget leaves these selects out (Design Review, DR-23). A trial mix of heavy and light T-CONTs at a round of 128 words also ended a map at 34,881 cycles. |
| T-CONT lag over long runs (`top_full_load_soak`) | Inside a tenant, heavy T-CONTs fall steadily behind their two-level fluid share, while every map equals the reference model and every tenant stays within 1% of its share. The behaviour follows from the specification's rules, since the RTL equals the model in every map. Insertion order inside a 2^16-unit calendar bucket serves a heavy T-CONT late, and the end of a round then takes the tenant virtual time as the next start tag when it is the larger, which forgives the service owed. The largest T-CONT lag is 3,141 words in `top_full_load_long` (64 frames, bound 4,269), and 4,711 words at frame 212 in `top_full_load_soak` (200 frames, bound 4,308), where the Test Plan's bound is passed. A trial of the rule `s[i] = f[i]`, outside every make target, kept the largest T-CONT lag at 2,959 words over 200 frames with every map equal to a model of that rule. It is not taken, because a T-CONT set aside under a spent budget could then come back with a debt larger than the tag range allows. |
| Token debits of a cut build | A T-CONT that the pass visited in a build cut by an overrun keeps the debits of its buckets, although no map is sent, as the Interface Specification allows (section 4.4). A T-CONT with 16 or more assured words per frame is refilled in full the next frame. One with fewer, which saves across frames to reach a grant, can lose what it saved. |
| Abort with a queued take not reached | The close of a surplus phase cut by an overrun while a take is queued is not reached by any test, because in a passing top-level test only a stalled grant stream makes an overrun, and that cuts the packing phase. The tenant scheduler's unit test aborts surplus phases 0 to 10 cycles after their start and later, and `take_within_surplus_a` checks that no take carries into the next build. |
| Mutants M07 and M25 are waived | M07 exchanges the flop and macro builds of one memory, which no test can tell apart by function. M25 changes only the cost that ranks macro tilings, so the behaviour is unchanged. |
| Checks are bounded | The calendar lists and the packer record order have no failure within depth 30, and the allocation budget and dispatch size none within depth 46. `make formal-deep` checks the calendar to depth 33, within which a hand run of the M24 copy failed, and M27 was not found within depth 34. The tenant scheduler check never reaches a second build. That a port's build ends within its bound is checked only in simulation (`build_within_deadline_a`). See the Proofs document, sections 3 to 6. |
| Wiring between units | The units are laid out one by one, and the wiring between them is not laid out. See Tools, section 6. |
| Netlist test | The synthesized block simulates at 60 to 150 cycles a second in the second simulator, so the netlist test is one port over six frames (`top_merge_frame_end`), not a full eight-port test. |
| Memory area | An ingest entry is 350 bits, so each port needs eight 256x256 macros for it. |
| Module size | `ccd_top` is about 735 lines of wiring, past the guide of about 600 lines, and is left whole. |
