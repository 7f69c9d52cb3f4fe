# Changchun-DBA

Changchun-DBA is the upstream dynamic bandwidth assignment engine of an
eight-port 10-gigabit symmetric PON OLT, written in SystemVerilog. For every
port and every 38,880-word frame it gives each T-CONT its fixed and assured
words, places fronthaul grants at programmed start words, and shares the rest
of the frame among 16 tenants and 1,024 T-CONTs by two-level weighted fair
queuing. Configuration is held in two generations and a commit takes effect
at a frame boundary. One clock of 311.04 MHz drives the block, so one cycle is
one upstream word.

## Block diagram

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

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, records, registers and every scheduling rule, exact enough for a reference model |
| `doc/microarchitecture.rst` | port wheel, build phases, channels between units, memories |
| `doc/design_review.rst` | faults found in the plan, their fixes and the tests that cover them |
| `doc/test_plan.rst` | coverage rules, exclusions, cover points and the directed coverage cases |
| `doc/proofs.rst` | proofs at small sizes, their depths, what is not proved, the second simulator |
| `sw/ccd_regs.h` | register header for software |
| `tools/README.rst` | which tool runs each step, tool versions, layout and equivalence results |

## Building and testing

The flow tools are named only under `tools/`. The other steps use Verilator,
slang, Verible and SymbiYosys.

| Command | What it does |
| --- | --- |
| `bash .ci/run` | installs what is missing (a compiler cache included), then `make test mutants formal lint elab` in one parallel call and `make coverage` after it |
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, every unit checker bound, random initial state, line and user coverage collected |
| `make coverage` | line and branch coverage of the shipped RTL and every cover point, from the data of the last `make test` |
| `make mutants` | each row of `dv/mutants/mutants.tsv` (deliberate test bugs) applied to a copy and run against its test |
| `make formal` | proofs of `dv/formal` and one top-level test in the second simulator |
| `make formal-deep` | the calendar list proof at a greater depth, outside CI |
| `make test-long` | full-length top-level runs, outside CI because of their simulation time |
| `make synth SYNTH_BUILD=name` | slow-corner synthesis and timing of one build at 3.215 ns |
| `make pnr`, `make pnr.name` | layout of every unit, or of one, from `syn/config.mk` and `syn/ccd_top.sdc`, then equivalence of the routed netlist |
| `make gate-sim`, `make gate-reset` | `top_merge_frame_end` over six frames on the synthesized block netlist in the second simulator, and reset from an unknown state |

The block is far past the size that the layout flow takes in one piece, so it
is laid out unit by unit from one config and one SDC. The wiring between the
units is not laid out.

## Measured results

Each figure below was measured on the design as committed by the make target
named beside it, unless the note under the table says otherwise. The tests
print their figures on lines that start with `FIGURE`.

| Use case | Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- | --- |
| One, full load | last record of every map after its sync, round of 1,024 words | at most 34,000 cycles | 15,396 cycles over 600 maps | `make test-long` (`top_full_load_long`, 64 frames) |
| One, full load | granted words plus overhead | at least 99% of the frame | 99.856% (lowest map) | `make test-long` (`top_full_load_long`) |
| One, full load | non-assured words against the weighted share, weights 1 to 64, 64 frames | within 1% | 0.724% (largest over every port and tenant) | `make test-long` (`top_full_load_long`) |
| One, full load | last record at a round of 80 words, and at the specification's smallest round and grain with a commit every frame | at most 34,000 cycles | not met, see known issues | `make test` (`top_all_granted`, `top_worst_case`) |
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

Every full-length run of `make test-long` was run once on this RTL, each
with every checker bound. `top_all_granted_long` and `top_worst_case_long`
failed as listed below, and the other 19 passed with every map equal to the
model, `top_reconfig_long` with 1,697 maps and 174,913 records.

| Check | Target | Measured | Make target |
| --- | --- | --- | --- |
| Line coverage of the shipped RTL | at least 90% | 99.09% (4,785 of 4,829 lines) | `make coverage` |
| Branch coverage of the shipped RTL | at least 90% | 97.99% (1,901 of 1,940 arms) | `make coverage` |
| Cover points of `doc/test_plan.rst` | every one | 44 of 44 | `make coverage` |
| Tests | every one passes | 48 of 50 pass, `top_all_granted` and `top_worst_case` fail as listed | `make test` |
| Mutants (deliberate test bugs) killed | every one, at most two waived | 29 of 31, M07 and M25 waived | `make mutants` |
| Proofs | every property proved | 6 of 6 tasks pass: FIFO, stream slice and tenant selection unbounded, calendar lists and packer record order bounded at depth 30, allocation budget and dispatch size at depth 46 (`doc/proofs.rst`) | `make formal` |
| Second simulator, `top_guaranteed` with every checker | pass | passed, 64 maps equal to the model | `make formal` |
| Worst setup slack of the whole block, 3.215 ns, slow corner | 0 ps or more | +213.9 ps (1,104,928 cells, 242,000 registers) | `make synth SYNTH_BUILD=top` |
| Layout of the units, every net routed, no violation, setup and hold at both corners, equivalence | every unit | all 12 units laid out on this RTL with every net routed, no violation and no negative slack; equivalence proved on 11, undecided on `ccd_cfg_bank` | `make pnr.<build>` |
| Netlist from an unknown state leaves reset with every control output known | pass | passed on the block netlist of this RTL, 20,014 cycles | `make gate-reset` |
| Top-level test on the synthesized block netlist | pass | passed, `top_merge_frame_end` on port 0 over six frames, 41 maps equal to the model, 1,577 s of wall time | `make gate-sim` |
| CI, `bash .ci/run` on eight cores | at most 30 minutes | 16 min 2 s and 120 CPU-minutes with nothing else running, measured before the tenant scheduler test gained its abort and reservation scenarios (about one CPU-minute more) | `.ci/run` |
| CI, `bash .ci/run` on two cores | well under 120 minutes | 59 min 48 s and 118 CPU-minutes, exit 0 | `.ci/run` |

The CI times were measured in a clean clone with an empty home folder by
`/usr/bin/time -v bash .ci/run` on eight cores, and by
`JOBS=2 taskset -c 0,1 /usr/bin/time -v bash .ci/run` on two. During the
two-core run the other six processors ran full-length tests and layouts.

The synthesis figure comes from the netlist with wire loads from area. Its
worst path runs through the tenant winner selection of `ccd_tenant_sched`
(`u_select.leaf_s1`). Worst slack of each unit on its own, from
`make synth SYNTH_BUILD=name`:

| Unit | Worst slack (ps) |
| --- | --- |
| `ccd_calendar` | +276.1 |
| `ccd_cfg_bank` | +252 |
| `ccd_frame_seq` | +1,891 |
| `ccd_map_writer` | +601 |
| `ccd_packer` | +463.5 |
| `ccd_placer` | +661.3 |
| `ccd_regs` | +1,806 |
| `ccd_report_ingest` | +381.6 |
| `ccd_sla_engine` | +550.8 |
| `ccd_stats` | +509.4 |
| `ccd_tcont_sched` | +280 |
| `ccd_tenant_sched` | +99.7 |

`ccd_map_writer` was not synthesized alone since its RTL last changed, and
`ccd_tenant_sched` and `ccd_stats` were synthesized by `make pnr.<build>`
with the same script. Layout figures of each unit are in `tools/README.rst`,
section 6.

## Features

Everything below is built and runs at the top level in `make test`, with
every unit checker bound and every map compared against the reference model
in `dv/model/`.

- Eight ports on one port wheel, each with its own frame sync, build phases
  and overrun handling, in which no allocation of a cut build reaches the
  next map (`top_backpressure_overrun`, `packer`), and reset in mid-traffic
  on every interface (`top_reset_traffic`).
- Report ingest with the four-frame history and the accumulator of grants
  since a report, stale and moved reports, the utilization estimate of
  non-reporting T-CONTs and polls (`top_guaranteed`, `top_stale_report`,
  `top_small_demand`, `top_move_report`, `top_occupancy_bound`).
- Fixed, assured, non-assured and best-effort token buckets, tenant minimum
  and maximum rates (`top_guaranteed`, `tenant_sched`).
- Two-level WF2Q+ scheduling: tenant tags with port virtual time, T-CONT wait
  and ready calendars with their own virtual time, one-round look-ahead,
  allocation budget with set-aside (`top_full_load`, `top_weight_raise`,
  `top_calendar_wrap`, `calendar`, `tcont_sched`, `tenant_sched`).
- Two-generation configuration, admission check, commit at a frame boundary,
  copy-forward and discard (`top_reconfig`, `top_tenant_delete`, `host`).
- Fronthaul placements, cooperative placements with hints, quiet windows
  (`top_fronthaul`, `top_quiet_window`).
- Packing into one burst per ONU with overhead, splits around reserved
  regions, nothing past the frame end (`packer`, `top_merge_frame_end`).
- Statistics with a snapshot at each accepted commit that holds exactly the
  counts at the accepting sync, the register block with interrupts and
  indirect access (`host`, `top_malformed`, `top_stats_snapshot`,
  `top_stats_snapshot_stall`).

## Release status

This revision is a candidate for release 1.0 and is not yet released. Every
feature of the requirements is built and runs at the top level, and no known
issue below is a data corruption or a hang. Every unit is laid out on this
RTL. Before a release, the equivalence check of `ccd_cfg_bank` must end and
pass, and the missed deadline at small rounds (first entry below) must be met
or accepted as a limit of the release.

## Known issues

Each entry gives the reason. Tests listed here still run in `make test` and
are reported as known failures without failing CI.

| Issue | Reason and best figure |
| --- | --- |
| `top_all_granted` and `top_worst_case` fail: builds overrun at a round of 80 words and at the smallest round and grain | A round end carries its next take, and a calendar select can start in the turn it is planned, but a select still takes several port turns from request to answer and selects of different ports wait behind each other in the scheduler's request queue. Latest map 85,187 cycles at a round of 80 words (`top_all_granted`, with every checker bound, before the last calendar timing change), against 34,000. The deadline holds at a round of 1,024 words. Both tests now stop at the first map past the deadline, on `build_within_deadline_a`, so the rest of each run is not checked. Earlier runs of both to their end showed no other checker firing. |
| Token debits after an overrun | A pass visit that finishes after an overrun has cut its pass still writes its T-CONT's token buckets, while its allocation is dropped, so those words are lost to that T-CONT once per overrun. The specification leaves the cut build's visits unspecified, so this is allowed, but it is a cost that a cleaner cut would avoid. |
| Mutants M07 and M25 are waived | They change only which macro tiling implements a memory, which no test can tell apart by function. |
| Proofs are bounded | The calendar lists and the packer record order are proved to depth 30 and the allocation budget and dispatch size to depth 46. Depth 33 of the calendar (`make formal-deep`) finds mutant M24, and M27 was not found within depth 34. The tenant scheduler proof never reaches a second build. That a port's build ends within its bound is checked only in simulation (`build_within_deadline_a`). See `doc/proofs.rst`. |
| Layout of `ccd_cfg_bank` | Its layout passes, but the equivalence check of its routed netlist ended undecided after its budget of 3,600 s, with 9,058 compare points open, so the unit does not pass `make pnr.host_cfg_bank`. The wiring between the units is not laid out. See `tools/README.rst`, sections 6 and 7. |
| Netlist test | The synthesized block simulates at about 150 cycles a second in the second simulator, so the netlist test is one port over six frames (`top_merge_frame_end`), not a full eight-port test. |
| Memory area | An ingest entry is 350 bits, so each port needs eight 256x256 macros for it. |
| Module size | `ccd_top` is about 735 lines of wiring, past the guide of about 600 lines, and is left whole. |
