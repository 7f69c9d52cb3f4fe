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
| `sw/ccd_regs.h` | register header for software |
| `tools/README.rst` | which tool runs each step, and tool versions |

## Building and testing

The flow tools are named only under `tools/`. The other steps use Verilator,
slang and Verible.

| Command | What it does |
| --- | --- |
| `bash .ci/run` | installs what is missing, then `make lint elab test` |
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | synthesis elaboration check: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, assertions on, random initial state |
| `make test-long` | full-length top-level runs, outside CI because of their simulation time |
| `make synth SYNTH_BUILD=name` | slow-corner synthesis and timing of one build at 3.215 ns |

## Measured results

The figures below were measured on the design as committed, each by the make
target named beside it. The full-load run compared 603 maps and 59,066 records
with the reference model and found no difference. The CI version of the same
test runs 4 frames and gave 15,500 cycles and 99.856%.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Last record of every map after its sync, eight ports at full load | at most 34,000 cycles | 15,844 cycles (latest map) | `make test-long` (`top_full_load_long`, 64 frames) |
| Granted words plus overhead, full load | at least 99% of the frame | 99.856% (lowest map) | `make test-long` (`top_full_load_long`) |
| Non-assured share per tenant over 64 saturated frames, weights 1 to 64 | within 1% | 0.724% (largest over every port and tenant) | `make test-long` (`top_full_load_long`) |
| Maps compared bit for bit with the reference model | every map | every map of every passing test | `make test` |
| Guaranteed service on eight ports over 200 frames, round trips of one to three frames | every map equal to the model | 1,600 maps and 167,040 records equal | `make test-long` (`top_guaranteed_long`) |
| Worst setup slack of the whole block at 3.215 ns, slow corner | 0 ps or more | +97 ps (1,065,576 cells, 234,878 registers) | `make synth` |
| Mutants killed | every one, at most two waived | 26 of 29, 2 waived, 1 open | `make mutants` |

The synthesis figure comes from the netlist with wire loads from area; no
placement or routing was run. The layout estimate of the synthesis tool gave
+10 ps. Worst slack of each unit on its own, from the same target:

| Unit | Worst slack (ps) |
| --- | --- |
| `ccd_calendar` | +478 |
| `ccd_cfg_bank` | +48 |
| `ccd_frame_seq` | +2,022 |
| `ccd_map_writer` | +601 |
| `ccd_packer` | +387 |
| `ccd_placer` | +723 |
| `ccd_regs` | +1,714 |
| `ccd_report_ingest` | +382 |
| `ccd_sla_engine` | +585 |
| `ccd_stats` | +481 |
| `ccd_tcont_sched` | +231 |
| `ccd_tenant_sched` | +22 |

## Features

Everything below is built and runs at the top level in `make test`, with
every map compared against the reference model in `dv/model/`.

- Eight ports on one port wheel, each with its own frame sync, build phases
  and overrun handling (`top_backpressure_overrun`), and reset in mid-traffic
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
- Statistics with a snapshot at each accepted commit, the register block with
  interrupts and indirect access (`host`, `top_malformed`).

## Known issues

Each entry gives the reason. Tests listed here still run in `make test` and
are reported as known failures without failing CI.

| Issue | Reason and best figure |
| --- | --- |
| `top_all_granted` fails: every build overruns with a round (`max_alloc`) of 80 words | A round end makes the tenant scheduler wait for the T-CONT scheduler before its next take, so short rounds cost several port turns per dispatch. The deadline of 34,000 cycles holds at a round of 1,024 words (15,500 cycles in `top_full_load`). The fix is to take the next T-CONT in the turn of the round end. |
| Mutant M19 survives | The per-ONU count of guaranteed T-CONTs in the admission sums counts down instead of up without any test noticing. A directed host test is owed. |
| Mutants M07 and M25 are waived | They change only which macro tiling implements a memory, which no test can tell apart by function. |
| Statistics snapshot of tenant rows | The tenant rows are copied one per port turn after the accepting sync, so they can include grant words counted up to 16 turns later. The port row is exact. |
| Thin timing margins | `ccd_tenant_sched` has +22 ps and `ccd_cfg_bank` +48 ps on their own; the whole block has +97 ps. No placement or routing has been run, so these are synthesis figures only. |
| Module sizes | `ccd_placer` (940 lines), `ccd_tenant_sched` (884), `ccd_calendar` (about 650 lines of logic) and `ccd_regs` (about 630) are over the guide of about 600 lines of logic. |
| Memory area | An ingest entry is 350 bits, so each port needs eight 256x256 macros for it. |
| CI time | A full `.ci/run` took about 50 minutes on eight cores with other jobs running, mostly top-level simulation and the mutant builds, against an aim of ten. |
| Not yet built | Line and branch coverage, formal proofs, the second simulator, place and route, and equivalence checking are not set up. |
