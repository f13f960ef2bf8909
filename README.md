# Balsam-OBB

Balsam-OBB is an order-by-order level-2 book builder for 2,048 instruments.
It takes one normalized market-data message every two cycles at 533 MHz,
keeps 64 price levels per side, publishes the best 32 on a level-change
stream, and hands the best bid and offer to a risk gate on the same die, both
as a stream and through a two-cycle read port.

```
            +-----------+   +--------+   +--------+   +---------+   +--------+
 s_msg ---->| ob_ingress|-->| ob_hzd |-->| ob_otab|-->| ob_hot  |-->| ob_pub |--> m_bbo
            | seq check,|   | issue  |   | bucket |   | engines |   |        |--> m_depth
            | hash, FIFO|   | frames,|   | RMW,   |-->| ob_cold |-->| merge, |<-> BBO read port
            | checks    |   | credits|   | CAM    |   | rows    |   | table  |
            +-----+-----+   +---+----+   +---+----+   +---------+   +--------+
                  |             ^            ^          ob_side, ob_rank
            +-----+-----+   +---+----+   +---+---------------+   in both
            | ob_idir   |   | ob_migr|   | ob_rebuild        |
            | directory |   | replay |   | walk, ob_rescan   |
            +-----------+   +--------+   +-------------------+
 s_csr <--> ob_csr (configuration, status, reject counters, irq)
```

## Features

- AXI4-Stream message input, 256-bit beats, with a per-channel sequence
  check on 16 channels, a 512-entry FIFO drained at up to one message per
  cycle, and the reject checks of the specification (reserved type, stale
  sequence, instrument, enable, price band, tick size without a divider,
  quantity, snapshot state).
- A check stage that takes a message every cycle with instrument-state
  forwarding, so a backlog left by a stall drains at the rated input.
- Issue frames: every operation reaches the book four cycles after it
  issues, whichever order-table bank it reads, so one instrument can take
  every message at one every two cycles.
- Order table of 16,384 buckets of 16 ways in two single-port banks, with a
  keyed hash, whole-bucket forwarding and a 256-entry overflow CAM.
- Eight hot engines, each holding both sides of one instrument as 64-cell
  sorted arrays in flops with parallel compare, shift and two update units,
  and records one cycle ahead of the cold path. The engines and the cold
  path share one side datapath (compare, update and shift, kept and beyond
  rules) and one record formatter, so both paths give the same records.
- Cold book path with 64 levels per side in row RAM and row forwarding, so
  back-to-back messages to one instrument never stall.
- Migration of instruments between the cold path and the engines under
  traffic, at EPOCH markers and at APPLY: the messages of a moving
  instrument wait in a 16-entry replay queue while both sides of its book
  are copied, and are replayed in order on the new path. Once the copy is
  written the check stage holds the instrument until the queue has drained,
  so a migration ends whatever share of the messages its instrument takes.
  MIGR_STATUS, MIGR_COUNT and MIGR_WORST give the status and the worst
  duration and stall.
- A boundary price per side that keeps every beyond order outside the kept
  levels, and a background refill of sides that fall below 32 kept levels
  with beyond orders: a scan of the CAM and one lap of both order-table
  banks into a 64-entry sorted refill array, with changes during the scan
  counted exactly once, then fills that append the best beyond levels as
  FILL records. RESCAN_STATUS, RESCAN_COUNT and RESCAN_ABORT give the
  status.
- Level-change records that rebuild the published 32 levels exactly, BBO
  records with stale, crossed, locked and depth-incomplete flags, and a BBO
  read port that returns both sides of one update.
- Stale kept until a clean snapshot after a gap or a DISABLED reject.
- Shadow and active instrument directory switched by epoch markers in the
  stream.
- CLEAR and SNAP_BEGIN in constant time through incarnations. A cleared
  instrument reuses its own ways at once, and a 16-entry lap table fed from
  a pending set over every instrument lets the background walk free the
  rest, so no CLEAR or SNAP_BEGIN waits for table space.
- CAM occupancy and its high mark (OCCUPANCY, CAM_HWM).
- Counters of accepted messages by type (48 bits, read low word first, with
  the high bits taken into COUNT_HIGH by that read so the two never tear),
  of rejects by reason, of gaps by channel and of integrity faults, each
  group cleared on its own by COUNT_CLEAR, with an event in the cycle of
  the clear counted after it. The orders held by the order table
  (ORDER_COUNT) and the stale instruments (STALE_COUNT, summed 64 flags per
  cycle).
- Integrity-fault status with the first faulting instrument and its cause
  (level overflow or underflow, beyond-counter overflow or underflow, a key
  found in a bucket and in the CAM), a W1C status register, an enable
  register and a level-sensitive `irq`.

## Documents

- The interface specification (in `doc/`) gives the ports, formats, rules and
  registers, fully enough to verify from.
- The microarchitecture notes describe the pipeline and the internal
  interfaces.
- The design review lists the faults found in the plan and the tests that
  cover them.
- The protocol models describe the Murphi models of migration and of the
  rebuild rescan, their rules and their counterexamples (`make model`).
- The register header for software is in `sw/`.

## Running

The test command is `make ci`, which runs the lint, elaboration, unit-bench,
top-level and unit-bench mutant targets side by side. `.ci/run` calls it on
a clean clone, and installs make, g++, python3 and ccache from Debian's
packages where they are missing. The top-level testbench verilates the hot
engine once, as a library that holds its bound checker, and places that
library at all eight engines (`dv/tb/run_tests.sh`), so its verilation no
longer grows with the number of engines.

Every test task of the top-level testbench is inlined into the coroutines
of its test process, about 11 MB of C++ in one file. That file is compiled
without optimization and every other file at `-O1` (`BUILD_OPT`). Verilator
also writes into that file functions that run every cycle, among them the
calls into the engine library, so the runner moves every function of it that
is not a coroutine into a file of its own, which compiles at `BUILD_OPT`.
At `-O1` the coroutine file compiled for over 11 minutes of CPU time without
finishing. Every
Verilator build of one build folder shares one ccache, so a bench mutant
compiles only the files that its changed line touches. For the same reason
the builds keep Verilator's C++ files apart (`--output-groups 0`) and the
bench scripts name their sources relative to the root.

Tests come in two tiers, marked in the last column of `dv/tb/tests.txt`.
The ci tier holds every directed test, every target measurement and the
first seed of each random test, and `make ci` runs it, with each unit bench
in its smallest configuration (the top-level tests run every unit at full
size). The regress tier
holds the further seeds of the random tests, `rate_uniform` and
`rate_hot`, which are the runs of `rate_uniform_latency` and
`rate_hot_latency` without their latency check, and the full sweeps of
`rescan_fill_race` and `rescan_abort_fills` (the ci tier runs fewer steered
trials of each, `+TRIALS`). `make regress` runs both
tiers and every seed of the unit benches. The runners size themselves with
`nproc`, and `BUILD_JOBS` caps the jobs of one runner.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation view of the full, pnr and formal builds |
| `make elab` | Yosys reads the whole design with the RAM macros as black boxes and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit benches of ob_otab (with ob_rebuild), ob_side, ob_cold, ob_hot, ob_migr, ob_pub and ob_rescan in their ci tier, then the ci tier of `dv/tb/tests.txt` with every bound checker, one simulation per core |
| `make regress` | every configuration and seed of the unit benches and both tiers of `dv/tb/tests.txt` (outside CI) |
| `make mutants` | the 30 one-line faults of the mutant table (`dv/mutants/mutants.tsv`), each in its own copy of `rtl/` and `dv/` against the test of its line, after that test has passed unchanged, then the counts of killed, proved, waived and surviving mutants |
| `make mutants-unit` | the same for the lines tested by a unit bench or by an eqy proof, each bench in its ci tier and stopped at its first failing test. `make ci` runs it after the unit benches, whose pass stands for its bench baselines |
| `make coverage` | the ci tier of `dv/tb/tests.txt` once in a coverage build, then the merged line and branch figures of `rtl/` and the test plan's cover points, gated (outside CI) |
| `make test-migr` | target (c) at full length, 1,000 migrations in each traffic mix (outside CI) |
| `make formal` | the SymbiYosys proofs of `formal/` in the formal configuration, two at a time (below) |
| `make model` | the Murphi models of migration and of the rebuild rescan with rumur, each under five minutes (outside CI) |
| `make synth` | stock OpenROAD-flow synthesis of the full configuration for ASAP7 in parts, linked and timed as one design by OpenSTA (outside CI, see Synthesis) |
| `make synth-pnr` | the same for the layout configuration (outside CI) |
| `make synth-hot` | the same for one hot engine (`ob_hot_engine`) of the layout configuration alone (outside CI) |
| `make synth-unit UNIT=m CFG=full\|pnr\|pnr_reduced` | the same for one module alone at the chosen size (outside CI) |
| `make pnr` | stock OpenROAD-flow layout of the units of the layout configuration, one after another, and the table of their reports (outside CI) |
| `make pnr-unit UNIT=m` | the same for one unit, with `CFG=pnr_reduced` at the reduced layout size (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices, a C++ compiler, and for
synthesis OpenROAD-flow-scripts in `$FLOW_HOME` with its ASAP7 platform.

## Coverage

`make coverage` runs the ci tier in a coverage build of the top-level
testbench (`COVERAGE=1` of `dv/tb/run_tests.sh`), and every test writes its
own data file beside its log, so no test is run a second time for
coverage. `verilator_coverage` merges the files and annotates the sources
(`build/coverage/report/`), and `dv/coverage/report.py` gives the figures
per unit and gates them. The target fails when a test fails, when a test
that passed wrote no data file, when the line or the branch figure of
`rtl/` is below 90%, or when a cover point of the test plan is never hit.
`COV_TESTS` runs named tests in place of the ci tier, and `COV_TOGGLE=1`
adds toggle coverage, which is reported and not gated.

We count a line or branch point once per source point, hit when any
instance hit it. Every exclusion stands in `dv/coverage/exclude.vlt` with
its reason. The testbench and the checkers are left out, and the hot engine
is measured by no point, because its library is built without coverage (its
counts came out in the billions for a test of 14,000 cycles). The modules
that the engine shares with the cold path are measured on the cold path.

The cover points of the test plan are the cover properties whose label
starts with `p_`, in `ob_plan_chk` (bound at the top), `ob_book_chk`,
`ob_migr_chk` and `ob_outq_chk`. They are reported by name, merged over the
instances of one path.

| cover points | what is hit |
|---|---|
| `p_cold_<type>`, `p_hot_<type>` | an accepted message of each of the ten types issued to the cold path and to an engine |
| `p_reject_<reason>` | a reject record on `m_depth` with each of the eleven reasons |
| `p_modify_across_32`, `p_modify_across_64` | a MODIFY on the cold path that moves an order between the kept levels and the beyond counters and leaves the side at 31 or 32 levels, or at 63 or 64 levels (a push counts there too) |
| `p_exec_after_insert` | an EXECUTE of the whole order issued in the cycle after the ADD of that order |
| `p_delete_unknown` | a DELETE rejected as UNKNOWN |
| `p_snap_inflight` | a SNAP_BEGIN issued within four cycles of a message of its instrument |
| `p_clear_migrating` | a CLEAR of the instrument that is migrating |
| `p_epoch_inflight` | an EPOCH issued within four cycles of another message |
| `p_book_crossed`, `p_book_locked` | an `m_bbo` record with the crossed flag and one with the locked flag |
| `p_bucket_cam_full` | an ADD rejected as TABLE_FULL, which is given only when its bucket and the overflow CAM are both full |
| `p_migr_bind`, `p_migr_unbind` | the copy of a migration to an engine and of one back to the cold path |
| `p_refill_fills`, `p_refill_clear`, `p_refill_snap_begin`, `p_refill_book_reset`, `p_refill_migration`, `p_refill_full_side`, `p_refill_no_beyond` | a refill ended by its last fill, by a CLEAR, by a SNAP_BEGIN, by a book reset, a refill open while its instrument migrates, and a refill ended because the side keeps 64 levels or has no beyond order |
| `p_fault_<cause>` | an integrity fault of each of the five causes of the `FAULT` register, on either path |
| `u_pub.u_depth_q` and `u_pub.u_bbo_q` `p_full_backpressure` | `m_depth` and `m_bbo` held by `tready` while their queue is full |

Some points are weaker than the plan's wording. `p_exec_after_insert` does
not check that the EXECUTE empties the best level, `p_snap_inflight` and
`p_epoch_inflight` take a message issued in the last four cycles as in
flight, and the two MODIFY points exist on the cold path alone, because the
engines have no bound book checker. A migration does not end a refill
(interface specification, Rebuild), so `p_refill_migration` is hit by a
refill that is open while its instrument migrates.

`make coverage` has not yet run the whole ci tier. The figures below are
from one coverage build and 48 runs of 44 ci-tier tests (the short directed
tests, every seed of `rand_reset`, `rand_mix` and `rand_mix_hot`,
`fifo_fill`, `migr_clear`, `rescan_abort_clear`, `rescan_abort_snap` and
`fault_irq`), all passing, merged as `make coverage COV_TESTS=...` merges
them. The long rate, rescan, migration and counter tests were not run with
coverage, so the figures of the whole tier are still to come.

| figure | result | target |
|---|---|---|
| lines of `rtl/` | 528 of 549, 96.2% | 90% |
| branches of `rtl/` | 839 of 886, 94.7% | 90% |
| cover points of the test plan not hit | 7 (Known issues) | none |
| CPU time of the 43 runs that also ran in a plain build of the same sources | 1,224 s with coverage, 1,025 s without | |

The runs without coverage were those of another `make test-top` run of the
same sources on other cores of the shared machine, so the ratio (about 1.2)
is only a guide. Toggle coverage has not been measured. These runs were
made before the latest changes to `rtl/` were merged, and the coverage
build has not been run on them.

## Configurations

The configuration is chosen at build time by a define, and one `syn/config.mk`
and one SDC (`syn/ob_top.sdc`) serve both synthesized configurations.

| define | instruments | levels | buckets | CAM | lap table | use |
|---|---|---|---|---|---|---|
| none | 2,048 | 64 | 16,384 x 16 | 256 | 16 | product, `make synth`, top-level tests |
| `OB_CFG_PNR` | 256 | 64 | 1,024 x 16 | 16 | 8 | layout (two hot engines), `make synth-pnr` |
| `OB_CFG_PNR` and `OB_CFG_PNR_REDUCED` | 256 | 4 (2 published) | 1,024 x 16 | 16 | 8 | layout of the units past 40,000 cells, `CFG=pnr_reduced` |
| `OB_CFG_FORMAL` | 2 | 4 | 4 x 4 | 2 | 2 | proofs and unit benches |

The pnr configuration scales the CAM and the lap table of the purge state
with the bucket count. `make synth-pnr` synthesizes it in parts and times it
whole (see Synthesis), and `make pnr` lays it out unit by unit (below), because its netlist is far above the
40,000 cells that one layout run can take.

RAM arrays over 4,096 bits are mapped onto the PDK's fakeram7 and
fakeregfile macros by the wrappers `ob_ram_1rw` and `ob_ram_1r1w`. Smaller
arrays stay in flops.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| sustained rate, 200,000 messages uniform over 2,048 instruments, one every two cycles | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high-water mark 0 in each half | `make test` (`rate_uniform_latency`, the run of `rate_uniform` with its latency check) |
| sustained rate, 60% of 200,000 messages on one instrument bound to an engine, the rest uniform | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high-water mark 0 in each half | `make test` (`rate_hot_latency`, the run of `rate_hot` with its latency check) |
| one instrument taking every message, 20,000 messages, buckets in alternating banks | no backpressure | `s_msg_tready` low in 0 cycles on the cold path and on an engine | `make test` (`one_inst_rate`, `one_inst_rate_hot`) |
| cold path, last beat to `m_bbo_tvalid`, 200,000 uniform messages | at most 24 cycles | mean 14.53, 99th percentile 15, worst 15 cycles | `make test` (`rate_uniform_latency`) |
| cold path, the 40% of `rate_hot` not on the engine | at most 24 cycles | mean 14.59, 99th percentile 16, worst 16 cycles | `make test` (`rate_hot_latency`) |
| hot path, last beat to `m_bbo_tvalid`, the 60% of `rate_hot` on the engine | at most 14 cycles | mean 13.64, 99th percentile 14, worst 14 cycles | `make test` (`rate_hot_latency`) |
| hot and cold path, 20,000 messages | at most 14 and 24 cycles | worst 13 hot, 14 cold | `make test` (`latency_hot`, `latency_cold`) |
| lap of a scan with the input quiet, last message of the trigger to the first and the last of 40 FILL records | at most 2,239,376 cycles | 41,054 and 41,288 cycles | `make test` (`rescan_full_side`) |
| lap of a scan at the `rate_hot_latency` traffic, BUSY rising to BUSY falling, 6 scans | at most (2 x 8,192 + 16 + 66) x 136 = 2,239,376 cycles | mean 62,818, worst 64,222 cycles, `s_msg_tready` low in 0 cycles | `make test` (`rate_rescan_latency`) |
| hot and cold path latency at the `rate_hot_latency` traffic with refills open | at most 14 and 24 cycles | hot mean 13.52, 99th percentile 14, worst 15 (missed, 4 of 10,042 records); cold mean 14.46, 99th percentile 16, worst 17 | `make test` (`rate_rescan_latency`) |
| purge burst, a gap and then snapshots of the 128 instruments of its channel | no wait for table space | `s_msg_tready` low in 0 cycles, 4,353 messages in 8,761 cycles, worst latency 15 cycles | `make test` (`purge_burst`) |
| gap recovery | no wait for table space | input stall 0 cycles | `make test` (`gap_recovery`) |
| target (c) at CI length: 204 migrations at 68 EPOCH markers on random instruments, uniform and 60%-hot mixes at one message every two cycles | each done within 4,096 cycles, each stall at most 32 cycles, no mismatch | worst duration 67 cycles, worst stall 14 cycles, `s_msg_tready` low in 0 cycles, no mismatch | `make test` (`migr_target`) |
| migration of an instrument that takes every message, then 90% of them, 8 migrations each, FIFO empty at each marker | each done within 4,096 cycles, each stall at most 32 cycles | worst duration 64 cycles, worst stall 29 cycles (MIGR_WORST), FIFO high-water mark 13 after a marker, `s_msg_tready` low in 0 cycles | `make test` (`migr_busy_inst`) |
| target (c) at full length, 1,000 migrations uniform (373 markers) and 1,003 at 60% on one instrument (330 markers), on the RTL with the start rule of the migration (commit 8b3ec16) | as above | worst duration 67 cycles uniform and 92 cycles 60%-hot, worst stall 0 and 15 cycles, `s_msg_tready` low in 0 cycles, no mismatch, 743,116 cycles in all | `make test-migr` (its command run as the testbench binary with `+MIGRATIONS=1000`) |
| target (d): 65,536 live orders with IDs that collide under the hash with its key at zero, random key | within Theorem 1's bound, (eh/d)^d e^-h = 3.789e-5 at h = 4, d = 16, so 2.48 entries expected | mean CAM occupancy 0.000 over 979 polls, CAM_HWM 0, no TABLE_FULL | `make test` (`cam_theorem`) |
| the same IDs with the key at zero | must overflow | CAM_HWM 256, mean occupancy 256, 10,330 TABLE_FULL rejects | `make test` (`cam_theorem_zero`) |
| lint of the full configuration, Verilator part | | 62 s of CPU time | `make lint-full` |
| mutants with a unit bench or a proof, 20 of the 30 lines | every mutant killed or proved equivalent, at most two waived | killed 18, proved 1 (m11), survived 1 (m29) in the run of the whole set; m29 is killed by the rescan bench since `inc_after_clear` also counts aborts (that one line run alone on the bench). m17 and m28 sit on the statements that replaced their lines (table header) | `make mutants-unit` |
| mutants of the units without a unit bench, 10 lines on top-level tests | as above | m03 and m05 killed in `smoke`, whose baseline passed in the layout configuration (1,745 s on two cores). The other eight not run | `make mutants` |

## Synthesis

`make synth-pnr` and `make synth` run the stock OpenROAD flow for ASAP7 from
`syn/config.mk` and `syn/ob_top.sdc`, and OpenSTA times the netlist at the
slow corner before placement, on data pins. Paths from the reset ports are
left out, because a reset is one unbuffered net to every flop until
placement.

slang gives every instance a module of its own, so one run of ob_top would
map each hot engine again. Both targets therefore synthesize the block in
parts: every unit of ob_top alone, the engine once below ob_hot, the CAM once
below ob_otab, and ob_top itself with its units as black boxes. OpenSTA links
the part netlists into the whole block and times it as one design, so paths
between units are timed as in a single run, and the report fails if a black
box is left after the link. ABC maps every part against the clock period
alone, as in a hierarchical run of the flow. Parts take the flow's speed
script, except ob_rescan at both sizes and ob_cam at full size, which take
its area script, because the speed script did not finish on the refill
array (over 40 minutes of CPU time) or on the 256-entry CAM (over 27
minutes). With `RESUME=1` a finished part whose RTL commit and status match
the current ones is kept.

| figure | target | `make synth-pnr` | `make synth` |
|---|---|---|---|
| RTL commit | | e305060 (the RTL of 861370a) | not run as a whole |
| standard cells | | 1,060,862 | |
| macros | | 403 | |
| area of standard cells and macros (um2) | | 133,249 and 225,652 | |
| worst setup slack (WNS) | 0 ps or more | +152.1 ps (into ob_rescan, below) | |
| total negative slack (TNS) | 0 ps | 0 ps | |
| Yosys wall time of all parts, peak memory of the largest | | 65 minutes pinned to one core of the shared machine, 0.95 GB (ob_cold) | |
| OpenSTA link and report, wall time and peak memory | | 6 minutes, 4.2 GB | |

The worst path ending in each unit of the linked layout configuration
(`make synth-pnr`, commit e305060) is given below. ob_hot holds both
engines.

| unit | cells | macros | slack (ps) | levels | worst path |
|---|---|---|---|---|---|
| ob_rescan | 134,849 | 2 | +152.1 | 42 | `park_inst` of ob_migr through the park compare of ob_check and the issue pick of ob_hzd to the fill grant, then through the scan clear to `valid_reg` of the refill array |
| ob_hot | 413,414 | 0 | +245.2 | 34 | `index_shift_reg` of an engine's ask lane to `res_depth` |
| ob_ingress | 23,288 | 2 | +282.8 | 31 | `i1_beat_reg` to `c0_bucket_reg` of ob_check |
| ob_cold | 294,119 | 328 | +356.4 | 31 | `index_shift_reg` of the side lane to `out_chg1` |
| ob_csr | 13,524 | 0 | +358.6 | 29 | `res_valid` of an engine to the reject counters |
| ob_hzd | 40,181 | 0 | +364.9 | 31 | `c2_term1_reg` of ob_check (tick reject) to `iss_op` |
| ob_rebuild | 16,103 | 0 | +506.5 | 33 | `park_inst` of ob_migr to the walk request row |
| ob_idir | 39,551 | 12 | +559.9 | 25 | `c1_first_reg` of ob_check to the address of directory copy B |
| ob_otab | 68,369 | 36 | +656.9 | 5 | `t3_we_reg` to the enable of a bucket macro |
| ob_migr | 1,424 | 0 | +977.5 | 19 | `park_inst` to the engine binding |
| ob_pub | 16,037 | 23 | +1,012.1 | 6 | `m_depth_tready` to the depth queue count |
| ob_top (ports) | 3 | 0 | +1,067.2 | 6 | `book_rst` of ob_csr to `s_msg_tready` |

The grant of a fill comes from the issue pick, and in that run it reached
the clear of the collect queue through the next-state logic of the rescan,
although it only moves a scan from its probe to the probe's book stage.
Commit b912ffa decodes the clear and the scan end from the state before the
grant. ob_rescan was synthesized again on that commit as its part of `make
synth-pnr` (`make -C syn part PART=ob_rescan PART_CFG=pnr`), and OpenSTA
linked it with the other parts of the e305060 run through `syn/report.tcl`,
as the parts report of the target does. Only ob_rescan differs between the
two commits. The block then has +196.4 ps at worst, inside ob_rescan
(`change_count_reg` of the collect queue through the array update to the
cutoff key, 42 levels), with 135,092 cells in ob_rescan, and the report
lists no path that starts in ob_migr, ob_check or ob_hzd down to +302.5 ps.
The engine (+245.2 ps) and the directory read into the C2 partial products
of ob_check (+288.5 ps) come next. `make synth-pnr` has not been run whole
on b912ffa.

The full size has only been run unit by unit. The rows of commit e305060 are
parts of a `make synth` run pinned to one core, which was stopped during its
part ob_otab, so ob_otab, ob_cam, ob_cold, ob_rescan and the engine have no
figure from it. Each part is timed alone through `syn/report.tcl`, as `make
synth-unit UNIT=m CFG=full` times it, with the SDC's port delay (a fifth of
the period) on every port, so a path that crosses the module is timed there
only in part. The ob_cam row is a run of `make synth-unit` on earlier RTL.
Register to register is the worst path that starts and ends at a register or
macro of the module.

| module | commit | cells | macros | worst setup slack | register to register | make target |
|---|---|---|---|---|---|---|
| ob_pub | e305060 | 26,921 | 79 | -1,418.9 ps from `hres_valid` to the write address of a BBO table macro (7 levels), TNS -794,481 ps | -1,143.3 ps from `skid_valid_reg` to the same pin (6 levels) | `make synth` (its part) |
| ob_ingress | e305060 | 23,563 | 2 | +14.6 ps from `cfg_hash_key` (the key register of ob_csr in place) through the hash to the FIFO prefetch data (31 levels), an input path of the unit run; +145.9 ps from `dir_rd_entry` (directory RAM of ob_idir) to the C2 partial products | +277.8 ps from `i1_beat_reg` to the FIFO prefetch data (31 levels) | `make synth` (its part) |
| ob_hzd | e305060 | 40,313 | 0 | +284.2 ps from `chk_op` to `fill_req_ready` (20 levels), an input-to-output path of the unit run | +545.6 ps from `iss_op` to the depth credits (25 levels) | `make synth` (its part) |
| ob_idir | e305060 | 282,402 | 10 | +298.3 ps from `stg_index` to `dir_pending_bit` (21 levels), an input-to-output path of the unit run | +579.9 ps from `cmd_index_reg` to the enable of a copy A macro (20 levels) | `make synth` (its part) |
| ob_csr | e305060 | 17,680 | 0 | +498.4 ps from `rec_kind` to the reject counters (18 levels), an input path of the unit run | +710.8 ps from `aw_addr_reg` to the message counters (20 levels) | `make synth` (its part) |
| ob_migr | e305060 | 9,318 | 0 | +613.1 ps from `hot_inst` to `migr_pending` (11 levels), an input-to-output path of the unit run | +1,018.5 ps from `unbind_mask_reg` to the age counter (20 levels) | `make synth` (its part) |
| ob_rebuild | e305060 | 105,505 | 0 | +785.3 ps from `dec_op` to the pending set (14 levels), an input path of the unit run | +808.0 ps from `alloc_inst` to the purge mask (23 levels) | `make synth` (its part) |
| ob_cam, area script | a56266e, whose CAM RTL is unchanged at e305060 | 473,358 | 0 | +80.4 ps from `wr_index` to `hit_slot` (29 levels), an input-to-output path of the unit run | +511.1 ps | `make synth-unit UNIT=ob_cam CFG=full` |

The negative slack of ob_pub comes from fan-out alone. Every bit of the
write address and data of the BBO table (2,048 entries in 64
fakeregfile_128x64 macros) is driven to all 64 macros by one gate, with
about 400 fF on the worst of them. ABC maps every such net against the
platform's load of 3.9 fF (`ABC_LOAD_IN_FF`), so nothing in synthesis sizes
or buffers that gate, and it alone takes about 2.6 ns. The same happens to
any net that fans out to many macros, so the bucket macros of ob_otab and
the row macros of ob_cold, which have not been synthesized at full size, can
show it too. It is not fixed. A fix in the RTL would register the table
write once per macro row and forward that write to a read of the next cycle,
so that the read port keeps its rule, and it was not attempted. In the
layout configuration the table has 8 macros and ob_pub keeps +1,012.1 ps.
The Yosys part of ob_idir took 72 minutes (1,612 s of CPU time, 0.93 GB,
with the run stopped for about 26 minutes while another part ran on its
core), ob_rebuild 11 minutes (0.40 GB), and the other parts above 1 to 3
minutes each.

ob_ingress, ob_hzd, ob_idir, ob_csr, ob_migr and ob_rebuild have no negative
slack, and their input paths are timed with the full port delay. In place,
`cfg_hash_key` comes from a register of ob_csr and `dir_rd_entry` from a RAM
macro through the copy select, both earlier than the port delay assumes, and
in the layout configuration no path into ob_ingress has less than +282.8 ps
in place. `make synth` has no whole-block figure, so the paths between units
at full size are not timed.

## Formal proofs

`make formal` runs the SymbiYosys proofs in `formal/`, one `.sby` file per
proof, in the formal configuration (`OB_CFG_FORMAL`). Each proof reads the
RTL through the slang front end of Yosys into a wrapper that instantiates
the unit, drives every input freely within the input rules listed below,
and states its properties as clocked assertions of one expression over
registered state. Every proof is unbounded, by k-induction in smtbmc, and
the depth given is the induction length. A proof passes only
when sby ends with PASS, so a counterexample, an undecided induction step,
an error or a time-out (`FORMAL_TIME`, 1,800 s of wall time) fails the target. Two proofs
run at a time (`FORMAL_JOBS`).

| proof | unit | property | depth | CPU time | SVA twin |
|---|---|---|---|---|---|
| `side_shape` | ob_side | every result row is packed from level 0, strictly sorted best first with no price twice, with every empty level all zero, and `out_kept` counts its valid levels | 6 | 25 s | `a_side_sorted`, `a_side_contiguous`, `a_side_empty_zero`, `a_side_kept` (ob_book_chk) |
| `hot_shape` | ob_hot_engine | both sides of a bound engine stay in that shape through every message, fill and load | 6 | 12 s | `a_hot_bid_sorted`, `a_hot_ask_sorted` (ob_hot_chk) |
| `side_orders` | ob_side | the orders of the side after an operation (kept counts and beyond count) are those before it, plus the order the decision adds, less the one it removes, unless the side faults | 5 | 21 s | `a_side_conserve` (ob_book_chk) |
| `side_qty_fill` | ob_side | the same for the quantity, on fills | 5 | 3 s | `a_side_conserve` |
| `side_qty_add` | ob_side | the same, on decisions that only add | 5 | 69 s | `a_side_conserve` |
| `side_qty_sub` | ob_side | the same, on decisions that only remove or reduce | 5 | 13 s | `a_side_conserve` |
| `side_qty_same` | ob_side | the same, on a MODIFY that keeps its price, for quantities below 4 | 5 | 9 s |  `a_side_conserve` |
| `side_qty_move` | ob_side | the same, on a MODIFY to another price, for quantities below 4 | 5 | 612 s |  `a_side_conserve` |
| `path_retire` | ob_otab, ob_cold, ob_hot | a message or fill issued to the cold path gets exactly one result (a record, or for a fill a record or none) 7 cycles after issue, one issued to an engine 6 cycles after, and no result comes in any other cycle, so every result comes far inside the 39 cycles after issue that ob_retire_chk allows | 12 | 33 s | `a_res_timing` (ob_flow_chk), `a_cold_retire` and `a_hot_retire` (ob_retire_chk), `a_hot_res_timing` (ob_hot_chk) |

CPU times are the process times that sby reports, from one run of `make
formal`, 797 s in all and 17.5 minutes of wall time on a shared machine
whose load stood near 20 on its eight cores. `side_qty_move` took 612 s of
that and ran alone for most of the wall time, so `FORMAL_TIME` is 1,800 s.
Every proof runs yices, except the base cases of the two MODIFY classes,
which run bitwuzla because in yices they did not end within 15 minutes at
quantities below 16.

Each proof but the two MODIFY classes was also run once by hand on a copy
of the RTL with one planted fault, and failed there:

| proof | planted fault | result |
|---|---|---|
| `path_retire` | none result of a fill inverted in ob_hot_engine | counterexample 10 steps from reset |
| `side_orders` | count of a pushed level left out of the beyond count | counterexample |
| `side_qty_add` | quantity of a pushed level replaced by the added quantity | counterexample |
| `side_qty_fill` | beyond quantity reduced by the sub quantity in place of the fill's | counterexample |
| `side_qty_sub` | beyond sub quantity left out | counterexample |
| `side_shape` | insert position of ob_side_update taken from one compare vector bit | counterexample |
| `hot_shape` | the same fault | induction step fails (the base case ends before a load and a fill reach the storage) |

No proof found a fault in the RTL.

### Input rules

Each wrapper assumes what the units around it guarantee. Where an assertion
checks a rule in simulation, it is named beside the rule.

- `ob_side_props`: a row in shape at A1 (the side's own earlier results,
  `a_side_sorted` and its neighbours at the cold path's output), no order
  change on a fill, one order on every adding decision (read from the
  decisions of ob_otab, not asserted), and an appending fill into a side
  with a free level that brings at least one order at a price behind every
  kept level (`a_side_fill_behind`, ob_book_chk). The quantity proofs also
  take a sub that removes the last order of a level to carry the whole
  quantity of that level (`a_level_value`, ob_level_chk), and the MODIFY
  classes take a decision with both a sub and an add to move exactly one
  order, as the MODIFY of ob_otab does (read from its code, not asserted).
- `ob_hot_props`: the bus rules of ob_hot_chk (`a_hot_spacing`,
  `a_hot_load_alone`, `a_hot_bind_free`, `a_hot_op_bound`), loads in shape,
  one order on every adding decision and the fill rule above
  (`a_hot_fill_behind`, ob_hot_chk). Engine 0 is taken, because an engine
  uses its number only to match the path field and the load engine.
- `ob_path_props`: the frame rules of ob_hzd (`a_iss_read_once`,
  `a_iss_bank_once`, `a_iss_row` and `a_iss_inst_spacing` of ob_flow_chk),
  no issue before both init walks end, a path field that names the cold path
  or an engine, and the operation formats of ob_hzd, ob_migr, ob_rescan and
  ob_check (walk visits on the table only, copies on the rows only, a fill
  on the rows exactly when it is cold, no row use by a message on an engine).
  `a_walk_format` of ob_hzd_chk and `a_hot_no_row` of ob_ingress_chk check
  the first and the last of these, and the others are read from the code.
  The phase is driven as ob_hzd drives it. One helper assertion
  (`p_late_frame`) ties the late frame of the rules to the one ob_otab
  holds.

### Small values in the sums

The side only compares and moves prices. A run with prices of any width
therefore has a twin with the same order and equalities among its at most
nine prices (four levels, sub, add, fill, boundary and the zero of empty
levels) below 16, so the conservation proofs take prices below 16 without
loss. Counts and quantities are added, so that argument does not hold for
them, and at full width the solvers did not finish the sums:

- `side_orders` at full width was stopped unfinished after about 10
  minutes in yices, and again with counts below 64 after 400 s.
- The quantity proof of every operation at once was stopped unfinished
  after 10 minutes in yices and about 7 minutes in bitwuzla, and with the
  small values below after about 10 minutes in bitwuzla.

The conservation proofs therefore hold for counts below 4 per level (beyond
count below 16) and quantities below 16 per level (beyond quantity below
64), and the two MODIFY classes for quantities below 4 (beyond quantity
below 16), because at 16 neither base case ended within 15 minutes. Carries into the upper bits of the level and beyond adders are checked
only in simulation, by `a_side_conserve`. The side keeps no state from one
operation to the next, so the quantity proof is split by operation class,
and a proof of one class covers that class in any mix.

### Not proved

- Quantity conservation between the order table and the levels of a book is
  proved only per operation on one side, from the decision of ob_otab to the
  levels. That the levels of every book equal the live orders of the order
  table, across both paths, migrations and rescans, is checked in
  simulation by ob_level_chk and not proved.
- The cold path's row RAMs and row forwarding are not in any proof, so the
  shape proof of the cold side assumes that the row it is given is the last
  one written.
- No proof covers migration or the rebuild (walk, purge table, rescan and
  fills). That they lose or duplicate no update is argued by the Murphi
  models of `make model` and checked in simulation by ob_migr_chk,
  ob_rebuild_chk, ob_rescan_chk and ob_refill_chk. ob_rescan is not shown to
  meet the fill rule that the side and engine proofs assume.
- `path_retire` covers the issue bus to the result buses. The step from a
  result bus into the output queues (ob_pub's one-entry skid) is checked by
  ob_pub_chk in simulation, and the time a message waits in the FIFO before
  issue is not bounded by any proof.

## CI cost

`.ci/run` was first run on a clean clone with an empty HOME, pinned to two
cores (`taskset -c 0,1`), on commit 24a8af5 (2026-12-20), while other
builds ran on the remaining six cores of the machine. It passed in 5,569 s
(92.8 minutes) against the limit of 100. Its parts, from the logs of that
run:

| part | CPU seconds | wall time |
|---|---|---|
| unit benches, ci tier, without optimization (`make test-unit`) | 854 | 11.4 minutes, beside the top-level build |
| bench mutants after the unit benches, 20 lines (`make mutants-unit`) | | 21.9 minutes, beside the top-level build and tests |
| top-level testbench build, verilation of the engine library and of the rest | 84 and 34 | 29 minutes from the start of `.ci/run` to the testbench binary |
| top-level tests of the ci tier, 111 runs (`make test-top`) | 6,916 | |

The longest runs of that commit were `rescan_fill_race` (646 s of CPU
time), `rescan_abort_fills_hot` (495 s), `rescan_abort_fills` (477 s),
`rate_rescan_latency` (310 s) and the two rate targets (283 and 277 s).
Since that run, `rescan_fill_race` steers five trials per race in the ci
tier and `rescan_abort_fills` three per sweep, with the full sweeps on a
regress-tier line (about 200 s and 150 s each on the same binary, run
alone), and the later merges added `rescan_inert`, `rescan_inert_hot`,
`migr_table_order`, `migr_fill_copy` and the cover points of
`ob_plan_chk`.

On commit cf526c7 (2026-12-20), the RTL and tests of this release, two
runs of `.ci/run` were made side by side, each on a clean clone with an
empty HOME:

| cores | wall time | limit | top-level runs, CPU seconds | unit benches, CPU seconds | bench mutants, wall time |
|---|---|---|---|---|---|
| two (`taskset -c 0,1`) | 4,487 s (74.8 minutes) | 100 minutes | 115 runs, 5,674 | 845 | 1,091 s |
| six (`taskset -c 2-7`) | 1,684 s (28.1 minutes) | 30 minutes on eight | 115 runs, 5,531 | 788 | 783 s |

Both passed, with every top-level run passing except `rate_rescan_latency`,
which is listed known. No run on eight free cores was made in this release.

Two releases ago, before the build changes, one C++ file of the top-level
build compiled at `-Os` alone for about half an hour, the unit benches
took 3,676 s of CPU time and `.ci/run` took 4,277 s on eight cores. The
release before this one split and cached the build (above) and gave 2,406 s
on eight cores, and the top-level tests of its ci tier took 10,784 s of CPU
time for 109 of their 111 runs.

Against the release before, the simulation is about twice as fast. The
per-instrument state of ob_idir and ob_rebuild is written as vector
operations, and the functions of the test-process file that are not
coroutines, the DPI calls into the engine library among them, compile at
`-O1` instead of `-O0` (`smoke` 6 s of CPU time against 13.6 s,
`rand_mix_hot` 146 s against 273 s, `counters` 214 s against 464 s). A
build of every file at `-O2` (`BUILD_OPT=-O2`) was no faster on the loaded
machine (`rand_mix_hot` 165 s).

## Layout

The layout configuration (`OB_CFG_PNR`, two hot engines, 256 instruments and
1,024 buckets) is timed whole by `make synth-pnr` and laid out unit by unit
by `make pnr`. Each unit of ob_top goes alone through the stock
OpenROAD flow on ASAP7, from `syn/config.mk` and `syn/ob_top.sdc` and no
other setting, at 1,876 ps. A unit laid out alone has the SDC's input and
output delay (a fifth of the period) on every one of its ports. A unit under
40,000 cells is laid out at the layout configuration, and a larger one at
the reduced size below.

`make pnr-unit UNIT=ob_csr` lays out one unit in `build/syn/layout_pnr_ob_csr`,
`make pnr-unit UNIT=ob_hot_engine CFG=pnr_reduced` lays out one at the
reduced size in `build/syn/layout_pnr_reduced_ob_hot_engine`, and `make pnr`
lays out the units listed in `syn/Makefile` one after another and fails if
any of them fails. With `RESUME=1`, `make pnr-unit` keeps the
folder of a run that was stopped and goes on from its last finished step.
After the flow, `syn/layout_timing.tcl` times
the final database with its extracted parasitics at both corners and counts
the routed nets and the cells. `syn/layout_report.py` then reads that report,
the router's log and its DRC report. It fails on a missing report or figure,
a line it cannot parse, an unrouted net, a DRC violation, or negative setup
or hold slack at either corner.

Every figure below comes from OpenSTA on the final database with the
parasitics that OpenRCX extracted, at the slow (WC) and fast (BC) corners.
Cells are the standard cells placed, with the buffers, tie cells and clock
buffers that the flow adds and without fill and tap cells. Area is their area
and utilization is that area over the core. Run time is the flow's wall time
on two cores of a shared machine, so it is not stable. The ob_migr run was
made on the RTL of commit d8aeac1 and the ob_csr run on the RTL of commit
d2083fc.

| unit | size laid out | cells | area (um2) | utilization | nets routed, unrouted | DRC violations | setup WNS / TNS at WC (ps) | hold WNS / TNS at WC (ps) | setup WNS / TNS at BC (ps) | hold WNS / TNS at BC (ps) | run time, peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ob_migr | layout configuration | 1,449 | 183 | 30.2% | 1,459, 0 | 0 | +700.2 / 0 | +98.6 / 0 | +930.8 / 0 | +50.7 / 0 | 15 min, 1.4 GB | `make pnr-unit UNIT=ob_migr` |
| ob_csr | layout configuration | 14,649 | 2,001 | 32.3% | 15,781, 0 | 0 | +478.0 / 0 | +96.6 / 0 | +1,019.9 / 0 | +48.2 / 0 | 158 min, 5.5 GB | `make pnr-unit UNIT=ob_csr` |

A path between two units is timed in each run only up to the port delay of
its unit, so these runs do not time the sum across units.

### Reduced size

The reduced size is the layout configuration with `OB_CFG_PNR_REDUCED`
defined beside `OB_CFG_PNR` (`CFG=pnr_reduced` in `make synth-unit` and
`make pnr-unit`). It changes three defines and keeps every other one:

| define | layout configuration | reduced size |
|---|---|---|
| `OB_LEVELS` (`OB_LEVEL_W`) | 64 (6) | 4 (2) |
| `OB_PUB` (`OB_PUB_W`) | 32 (5) | 2 (1) |
| `OB_ROW_BANKS` | 16 | 1 |

Four levels with two published is the side of the formal configuration.
The row banks go down to one because sixteen banks of four levels would be
20 bits wide, and each array of 2,560 bits would be mapped onto flops
instead of macros. The hot engine and ob_cold scale with the levels.
ob_rescan shrinks with them only in its refill array and stays past the
limit, and ob_otab and ob_idir do not scale with the levels. No reduced size
is defined for these three yet. A first trial with 8 levels, 8 published and sixteen row banks gave
40,902 cells for ob_hot_engine, still past the limit.

| module | size | cells | macros | worst setup slack before placement | make target |
|---|---|---|---|---|---|
| ob_hot_engine (one engine) | reduced | 28,329 | 0 | +398.3 ps (`add_level_count_reg` of the bid lane to `res_bbo_valid`, 33 levels) | `make synth-unit UNIT=ob_hot_engine CFG=pnr_reduced` |
| ob_cold | reduced | 33,433 | 28 | +583.5 ps (`bk_info` to `add_beyond_reg` of the lane, 19 levels) | `make synth-unit UNIT=ob_cold CFG=pnr_reduced` |
| ob_rescan | reduced | 56,058, of which the refill array 5,755 | 2 | +148.2 ps (`state_reg` to `slot_key_reg` of the collect queue, 39 levels) | `make synth-unit UNIT=ob_rescan CFG=pnr_reduced` |

These are unit runs as in the synthesis section, at the slow corner on data
pins. The ob_hot_engine run was made before the row-bank define was added,
which that module does not read. `make pnr` lists ob_hot_engine at the
reduced size. Neither module has been laid out at it yet.

## Known issues

Each line is a test listed as known in `dv/tb/tests.txt` or in a unit
bench's script, a missed target, a feature not yet built, or a weakness
found by a run or by reasoning.

- `make coverage` fails. Seven cover points of the test plan were not hit
  in the 48 runs above: `p_exec_after_insert` (it asks for the EXECUTE to
  issue in the cycle right after its ADD, and `exec_after_insert` sends them
  back to back, so the issue stage seems to space them; not diagnosed),
  `p_fault_beyond_over`, `p_fault_dup_key`, `p_hot_epoch`,
  `p_refill_book_reset`, `p_refill_migration` and `p_refill_no_beyond`.
  The tests that should hit the last four (`fault_irq_hot`, `migr_rescan`,
  `rescan_abort_reset`, `rescan_abort_full` and others) were not among
  them. A DUP_KEY fault comes only from corrupted table state.
- In those runs, units below 90%: ob_rank (0 of 2 lines), ob_rescan_array
  (65.2% of branches), ob_rescan_collect (81.2% of lines), ob_csr (86.0% of
  branches) and ob_idir (89.5% of lines).
- The hot engine (`rtl/ob_hot_engine.v`) has no line or branch coverage.
  With coverage, the engine library gave counts in the billions for a test
  of 14,000 cycles, which a small library build did not reproduce, so the
  library is built without coverage. Not diagnosed.
- A review of the migration start rule (design review R41 to R45) found
  that the specification did not name the stage the rule looks at (now
  C2) and gives no longest start delay, that a bind owed from a second
  marker can hold the input for more than 32 cycles behind a FIFO backlog
  of its instrument, that the APPLY freeze must be stated to act at the
  FIFO output, and that FAULT captures the first fault at the book stage
  (now stated). R41 and R44 were checked against the RTL by reading only.
  None of them has a test yet.
- Seven questions of the Migration section that the review of the drain
  hold left open (listed under the design review table) are still to be
  made exact, so no test is written from them.
- Where held messages of a migrating instrument and later messages of
  other instruments compete for the places of one bucket or of the overflow
  CAM, and for the CAM between messages of different instruments that pass
  each other in the issue queue, the specification leaves the outcome to
  the order in which they reach the table (Meeting points). The reference
  model follows stream order, so only `migr_table_order`, which tells the
  model the table's order, checks such a case. A random test that fills
  the CAM can disagree with the model there with no fault in the design.
  The race in the issue queue was found by reading ob_hzd, and no test
  reaches it.
- `rescan_abort_fills` and `rescan_abort_fills_hot` pass on the RESCAN_COUNT
  rule of this release with the report fix and are no longer listed. With
  twelve trials per sweep each runs about 1,098,000 cycles (477 s and 495 s
  of CPU time in the two-core CI run), so the ci tier runs three trials per
  sweep (the first lands before the first FILL record and the others after
  it, 345,321 cycles), and the regress tier the twelve on seed 2. The
  three regress lines of these tests and of `rescan_fill_race` passed on
  the final RTL, run from the testbench binary (1,098,168, 1,098,207 and
  1,260,244 cycles).
- The migration bounds are run only with the input FIFO empty at the
  marker, where the specification states them (`migr_busy_inst` empties it
  before each marker). A FIFO backlog of the migrating instrument can fill
  the replay queue before the copy is written and hold the check stage for
  more than 32 cycles. With every message on one instrument the backlog
  that each drain hold leaves stays in the FIFO, and the specification's
  bound of 32 cycles of low `s_msg_tready` per migration once the FIFO is
  full is argued, not run. The 32-cycle stall bound at 16 entries is
  argued too, because the models run a replay queue of 2.
- Target (b) is missed on the hot path while refills run, and the miss
  stands after two attempts (the fill rule, then a trace of the issue
  stage), with the best figure below. In
  `rate_rescan_latency` (the `rate_hot_latency` traffic with refills kept
  open, listed known) a hot message reached `m_bbo` after 16 cycles against
  the limit of 14 on the RTL before this release, because a fill that had
  waited 64 cycles went ahead of the FIFO head and a fill in a free slot
  could hold the next message of its instrument one cycle. A fill now waits
  behind every operation of its instrument from C1 to issue, and the worst
  hot latency came down to 15 cycles (4 of 10,042 hot records), still one
  over. The cause is not known. A fill that has waited 64 cycles taking the
  frame of an operation of another instrument was suspected, but a trace of
  the issue stage over the first 349,000 cycles of the run, on the RTL with
  the report fix, found no such cycle. In that part every hot message that
  waited at issue waited exactly one cycle, nearly always because the frame
  rules or an older operation of its instrument held it (five times an
  older queued cold message went first). The run was stopped there, before
  it reached its latency figures, so the 15-cycle records were not traced.
  Their extra cycle may come after issue, for example in the result merge
  of ob_pub, where a hot record waits behind the skid entry and fills in
  free frames make results arrive in more cycles. This is not confirmed.
  Refill entries pin at the field limits without an integrity fault.
- A fill never goes ahead of a message of its own instrument, so an
  instrument that takes every message at the full rate, or whose messages
  wait in a FIFO backlog, gives its fills no slot. Its sides are refilled
  only when its stream pauses, and the scan bound of the specification does
  not hold for them. No test runs a refill on such an instrument.
- The eighth CLEAR of one instrument within about ceil(n/16)+1 walk laps,
  with n instruments pending, holds the input. `clear_older_ops` had
  `s_msg_tready` low 163,770 cycles (longest 32,776).
- Where the specification leaves the place of an order to the walk's
  progress (a way of another instrument's removed orders that the walk has
  taken up but not freed), the reference model takes the way and counts the
  case. After such a case its CAM count, and a TABLE_FULL with the CAM
  full, may differ from the design with no fault in it. `clear_dead_ways`
  checks that the count is zero. `cam_hwm` and `cam_theorem` compare the
  CAM only where no new order shares a bucket with removed orders of
  another instrument, and do not check the count.
- `make synth-pnr` (commit e305060) meets timing before placement with
  +152.1 ps at worst, on a path from ob_migr through the check stage and
  the issue pick into the refill array of ob_rescan. Commit b912ffa takes
  that path out of ob_rescan, and with that part synthesized again and
  linked with the others the worst slack is +196.4 ps (Synthesis), but
  `make synth-pnr` has not been run whole on it.
- `make synth` has not been run as a whole, so the paths between units at
  full size are not timed together and the memory of the full-size link is
  not known. In this release its parts ob_idir, ob_hzd, ob_ingress, ob_csr,
  ob_pub, ob_migr, ob_top, ob_hot and ob_rebuild ran on commit e305060,
  pinned to one core, and the run was stopped during ob_otab, so ob_otab,
  ob_cam, ob_cold, ob_rescan and the engine have not been synthesized at
  full size on this RTL (Synthesis). ob_cam has run alone at full size on
  earlier RTL only.
- At full size ob_pub misses timing before placement by 1,418.9 ps (1,143.3
  ps from a register), because every bit of the BBO table's write address
  and data drives all 64 table macros from one gate that synthesis neither
  sizes nor buffers for that load (Synthesis). It is not fixed in the RTL.
  The bucket macros of ob_otab and the row macros of ob_cold can show the
  same at full size.
- Every register of the register map is built. ACC_COUNT, GAP_COUNT,
  FAULT_COUNT, COUNT_CLEAR, COUNT_HIGH, ORDER_COUNT, STALE_COUNT and
  FAULT.CAUSE are compared with the reference model by `counters` and the
  fault tests (`fault_irq_count` and its `_hot` run among them, seed 1,
  144,014 and 144,031 cycles), which pass. The checker of the register file
  asserts the FAULT_COUNT steps, the COUNT_HIGH snapshot, the W1C and
  capture rules and the limits of ORDER_COUNT and STALE_COUNT.
- ORDER_COUNT counts the ways that hold an order, so after a CLEAR or
  SNAP_BEGIN it also counts the removed orders until the walk frees their
  ways, as the register section states. It equals the live orders only
  when the walk holds no cleared instrument.
- No test reaches the DUP_KEY cause, because a key lands in a bucket and in
  the CAM only through a fault of the order table, so the path of that
  cause from the decision to FAULT has not been run.
- Of the units of ob_top, only ob_migr and ob_csr have been laid out
  (`make pnr-unit`). The detailed route of ob_csr (13,577 cells after
  synthesis) took four passes and 5.5 GB, close to the 6 GB limit of
  virtual memory that the runs on this shared machine are held to, and its
  first pass took about 50 minutes. ob_check, ob_rebuild, ob_pub,
  ob_ingress, ob_hzd and the reduced hot engine in the list of `make pnr`
  have not been run. At the memory that ob_csr took, a unit of 15,000 cells
  or more is unlikely to route within 6 GB.
- ob_hot and ob_cold have a reduced layout size (four levels, see Layout),
  at which ob_hot_engine and ob_cold are synthesized under 40,000 cells but
  not laid out. ob_rescan takes 56,058 cells at that size. It, ob_otab
  (62,269 cells) and ob_idir (40,014 cells) need fewer entries (ways and
  CAM entries, instruments), which are not defined yet, so they are not
  laid out.
- The gate-level check of the synthesized netlist (`make gls`) is not in
  the project yet.
- The planted-fault table (`dv/checkers/faults.tsv`, run by
  `dv/checkers/run_faults.sh --pnr`, outside CI) has 59 lines, one testbench
  build each. In the layout configuration 17 lines have been run (f1, f2,
  f3, l1, l2, r2, b1, b3, x1 to x8, and h2 for the issue order check), and
  every one fired. They ran on the RTL before the changes to ob_idir,
  ob_rebuild, ob_migr, ob_check, ob_ingress and ob_top that came with
  ob_plane_pick, which touch none of their lines, and have not been run
  again since. The baseline, the 14 runs of the table's tests on the
  unchanged tree, passed with no assertion fired. The other 42 lines have
  not been run on the current RTL, among them the 12 lines that fired on an
  earlier RTL. The table lists 242 assertions with no planted fault yet and
  three that no RTL line can show, each with its reason. The order-table
  checker is bound at the top level, and has been run there in the full-size
  tests of `make test`.
- The register master of the testbench draws the order of AW and W, the gap
  between them, BREADY and RREADY holds, and a read or write beside each
  request from its own generator seeded by `+SEED`. The hold rules of the
  register bus have planted faults. x1 to x3 break the master's own rules,
  and x4 and x5 force the response at the ports of ob_top to change while
  it waits for its ready. x6 to x8 break the slave's rules in ob_csr (a
  write address taken while a response is held, a read taken while one is
  held, and BVALID dropped before BREADY).
- The specification does not say how a read and a write that overlap are
  ordered, or what the slave does with W before AW. The testbench checks
  only what the AXI4-Lite handshake fixes: a read whose data is presented
  before both halves of a write are taken returns the old value, a read
  whose address is taken after the write response returns the new one, and
  any read between returns one of the two. No write response comes before
  both halves are taken (`a_csr_b_owed`).
- No test carries an ACC_COUNT into bits 47:32, which takes 2^32 messages of
  one type, so the COUNT_HIGH snapshot is only seen holding zero. A
  COUNT_CLEAR under traffic is checked against bounds a few cycles wide
  (records taken before the write against messages taken after it), not
  cycle by cycle. A fault in the cycle of the clearing write of IRQ_STATUS
  is not reached by any test.
- BEYOND_OVER and DUP_KEY cannot be raised from `s_msg`: the order table
  holds far fewer than the 2^19 beyond orders the counters allow, and a key
  live in a way and in the CAM needs a corrupted table. The reference model
  counts no fault of a fill, so FAULT_COUNT is not predicted once a fill
  has been taken since its clear, and the counter tests keep every side
  within its kept levels.
- The register tests run only on the full configuration. Headers of other
  configurations are not checked.
- A key found both in a bucket and in the CAM faults the side of the
  bucket copy, but when the message is rejected (DUP_ORDER or BAD_QTY) it
  makes no `m_bbo` record, so the stale flag first shows on the next record
  of the instrument, and the BBO read port does not show it before then.
  No top-level test places a key twice, because no message sequence at the
  ports does. The case runs in the ob_otab bench (a CAM entry written
  through a backdoor) and in the ob_cold and ob_hot benches (the fault
  driven on the decision bus).
- `rescan_epoch` and `rescan_epoch_hot` (seed 1) passed on the fill rule.
  `rescan_epoch` gave 36 FILL records in
  225,284 cycles, with the fill starved in 1,185 cycles, 1,169 of them
  behind a queued message of its instrument checked before the newest
  EPOCH, and every FILL epoch accepted by the model. Both ran their cap
  of 400 bursts, so part of each refill may have come after them. Neither
  has been run on the RTL before the fill rule, so their failure there
  is argued from that rule (a starved fill issued ahead of the queue with
  the newer epoch), not shown.
- A key found both in a bucket and in the CAM is reported in FAULT and the
  interrupt, but it marks no side faulted, on either path.
- The row and side-state RAMs are read ahead of their use, so a macro must
  hold its read data between reads. The PDK's Verilog model of the fakeram
  macros drives X instead, so the gate-level test of the synthesized netlist
  needs its own macro models. That test has not been run.
- `make elab` stopped once with a segmentation fault of Yosys in its
  `opt_clean` pass, run beside the lint targets (`make -j3 lint-full
  lint-pnr lint-formal elab`) on the final RTL. Three runs of it after that,
  alone and beside the lint targets, passed with 2.8 GB of memory at most.
  The cause has not been found.
- `make lint` checks the simulation view. The synthesis view of the RAM
  wrappers is read only by `make elab`.
- With hot and cold records meeting at the publisher, a hot record waits
  one cycle behind a cold record already held in the one-entry skid.
- The engine library costs simulation time, because every engine exchanges
  its ports, rows included, with the rest through DPI calls on both clock
  edges. In a profile of `rand_mix_hot` the eight engines take about half
  of the run time, their DPI wrappers and input checks about a fifth. A
  library of ob_hot with its eight engines would cross one set of ports
  instead of eight, but Verilator ran over ten minutes on that library
  without finishing, against about 90 s for one engine, so it is not used.
- The mutants of ob_ingress, ob_idir, ob_hzd and ob_csr (10 of the 30
  lines) are left out of `make ci`, so those units' share is still to come
  there. Each of them needs a top-level testbench build of its own in the
  layout configuration, and one such build with a `smoke` run took 764 s on
  two cores of this shared machine, so the ten with their baseline would
  add far more than 10 minutes. They run in `make mutants`, which has been
  run on nine of them: m01, m02, m03, m04, m05, m06, m07 and m09 were
  killed and m08 survived (below). m30 has not finished a run. ob_top draws no mutant, because it holds
  only three statement lines beside its port connections.
- Mutant m08 (ob_hzd, the reset value of the copy-owner bits) is waived.
  After `book_rst` those bits can only hold a copy request back for seven
  cycles, and no copy can be requested that soon, because a copy follows a
  directory commit and an epoch marker. It survived its run in
  `book_reset`, as the waiver expects.
- Mutant m11 (ob_cam, the value of the read image before its loop) is
  proved equivalent by eqy in the layout configuration (16 CAM entries),
  also on the banked CAM (`dv/mutants/run_mutants.sh --benches` with m11),
  and not at full size, where a trial was stopped unfinished after 8
  minutes.
- Neither `make coverage` nor `make formal` is in `make ci` yet. A
  coverage run adds about a fifth to the CPU time of the tests (Coverage),
  and `make formal` took 797 s of CPU time. Of the proofs that the
  requirements ask for, `make formal` proves the shape of a side on ob_side and on an
  engine, the conservation of orders and quantity per operation on ob_side
  for small counts and quantities only (Formal proofs, Small values in the
  sums), and the fixed result latency of the book paths from issue.
  Conservation between the order table and the levels of a whole book, and
  that migration and the rebuild lose or duplicate no update, are not
  proved (Formal proofs, Not proved).
- A sub that removes the last order of a kept level with less than the
  level's quantity deletes the level and drops the rest of its quantity
  without an integrity fault. A decision that adds a quantity without an
  order, at the price of a level whose last order its sub removes, drops
  the added quantity the same way. The order table makes neither decision
  while it agrees with the levels, so the conservation proofs of ob_side
  take both as input rules. Found by counterexamples of those proofs before
  the rules were added, and not reached by a test.
