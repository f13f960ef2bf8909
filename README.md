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
top-level, formal and mutant targets side by side. `.ci/run` calls it on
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
| `make mutants` | the 30 one-line faults of the mutant table (`dv/mutants/mutants.tsv`) against the test of each line, after that test has passed unchanged, then the counts of killed, proved, waived and surviving mutants (below) |
| `make mutants-unit` | the same for the lines tested by a unit bench or by an eqy proof, each bench in its ci tier and stopped at its first failing test |
| `make ci-mutants` | `make mutants` after the unit benches, whose ci tier stands for the bench baselines (in `make ci`) |
| `make coverage` | the ci tier of `dv/tb/tests.txt` once in a coverage build, then the merged line and branch figures of `rtl/` and the test plan's cover points, gated (outside CI) |
| `make test-migr` | target (c) at full length, 1,000 migrations in each traffic mix (outside CI) |
| `make formal` | the SymbiYosys proofs of `formal/` in the formal configuration, two at a time (below) |
| `make model` | the Murphi models of migration and of the rebuild rescan with rumur, each under five minutes (outside CI) |
| `make synth` | stock OpenROAD-flow synthesis of the full configuration for ASAP7 in parts, linked and timed as one design by OpenSTA (outside CI, see Synthesis) |
| `make synth-pnr` | the same for the layout configuration (outside CI) |
| `make synth-hot` | the same for one hot engine (`ob_hot_engine`) of the layout configuration alone (outside CI) |
| `make synth-unit UNIT=m CFG=full\|pnr\|pnr_reduced\|formal` | the same for one module alone at the chosen size (outside CI) |
| `make pnr` | stock OpenROAD-flow layout of the units of the layout configuration, one after another, and the table of their reports (outside CI) |
| `make pnr-unit UNIT=m` | the same for one unit, with `CFG=pnr_reduced` at the reduced layout size (outside CI) |
| `make gls` | the whole block in the formal configuration synthesized by the same flow, and a directed top-level test of its netlist in Icarus from X, run first on the RTL (outside CI, see Gate-level check) |

The mutant runs share their builds. The ten top-level lines share one copy
of `rtl/`, `dv/` and `sw/` and one testbench build in the layout
configuration, and the lines of one bench test share one copy and one
build of that bench. In a shared copy each line is written so that it
takes its new text only while the selector of `dv/mutants/ob_mutant_pkg.sv`
holds the line's number (`+MUTANT`, `dv/patch_line.py --select`), and the
top-level copy with no selector is the baseline of its lines. A line that
cannot be written that way (a condition that opens a block, a case item)
and the proof line get a copy and a build of their own, and a top-level one
links the engine library of the shared build when the line lies outside
the engine's sources.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices and bitwuzla, eqy, a C++ compiler, and for
synthesis OpenROAD-flow-scripts in `$FLOW_HOME` with its ASAP7 platform. `make gls` also takes
Icarus Verilog 13.

## Coverage

`make coverage` runs the ci tier in a coverage build of the top-level
testbench (`COVERAGE=1` of `dv/tb/run_tests.sh`), and every test writes its
own data file beside its log, so no test is run a second time for
coverage. `verilator_coverage` merges the files and annotates the sources
(`build/coverage/report/`), and `dv/coverage/report.py` gives the figures
per unit and gates them. The target fails when a test fails, when a test
that passed wrote no data file, when the line or the branch figure of a
unit of `rtl/`, or of `rtl/` as a whole, is below 90%, or when a cover
point of the test plan is never hit. A test listed as known that fails
writes no data file and is not counted. `COV_TESTS` runs named tests in
place of the ci tier, and `COV_TOGGLE=1` adds toggle coverage, which is
reported and not gated.

We count a line or branch point once per source point, hit when any
instance hit it. Every exclusion stands in `dv/coverage/exclude.vlt` with
its reason. The testbench and the checkers are left out, and so are the
constant functions of ob_rank and ob_hzd, which size parameters and run
only while the design is elaborated. The hot engine is measured by no
point, because its library is built without coverage (its counts came out
in the billions for a test of 14,000 cycles). The modules that the engine
shares with the cold path are measured on the cold path. The clear input of
ob_side_update is tied low at every instance, so the clear arms of its
selects are never taken. They are counted as unhit, not excluded.

The cover points of the test plan are the cover properties whose label
starts with `p_`, in `ob_plan_chk` (bound at the top), `ob_book_chk`,
`ob_migr_chk` and `ob_outq_chk`. They are reported by name, merged over the
instances of one path.

| cover points | what is hit |
|---|---|
| `p_cold_<type>`, `p_hot_<type>` | an accepted message of each of the ten types issued to the cold path and to an engine, except `p_hot_epoch` (below) |
| `p_hot_epoch` | an EPOCH issued within four cycles of a message issued to an engine |
| `p_reject_<reason>` | a reject record on `m_depth` with each of the eleven reasons |
| `p_modify_across_32`, `p_modify_across_64` | a MODIFY on the cold path that moves an order between the kept levels and the beyond counters and leaves the side at 31 or 32 levels, or at 63 or 64 levels (a push counts there too) |
| `p_exec_after_insert` | an EXECUTE of the whole order issued as the next operation of its instrument, two cycles after the ADD of that order, whose records show that the ADD inserted the best level and the EXECUTE deleted it |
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

One instrument issues at most every other cycle, so the requirements'
execute "the cycle after an insert" is taken as its next operation at that
spacing. An EPOCH belongs to no instrument and always takes the cold path,
so its hot case is a marker among engine messages in flight. Some points are
weaker than the plan's wording. `p_snap_inflight`, `p_epoch_inflight` and
`p_hot_epoch` take a message issued in the last four cycles as in flight,
and the two MODIFY points exist on the cold path alone, because the
engines have no bound book checker. A migration does not end a refill
(interface specification, Rebuild), so `p_refill_migration` is hit by a
refill that is open while its instrument migrates. BEYOND_OVER and DUP_KEY
are hit only from state that a test wrote through a backdoor (Known
issues).

A full `make coverage` run has not finished in this release, so the gate
has not run as one target. A run of commit 725aea7 was stopped after 99 of
its 119 ci-tier runs, because other work on the shared machine left its two
cores about a quarter of their time. Its other runs were then made with the
same coverage binary and the runner's command line, except
`rescan_abort_fills_hot`, which was not run with coverage. The tests added
later (`modify_push_sub`, `rescan_dense`, their `_hot` runs,
`count_clear_race` and `rescan_many_prices`) were run in coverage builds of
commits e69749c and af89d80 (`COVERAGE=1 dv/tb/run_tests.sh`), and
`modify_push_sub` in one of commit 52286b6. `rtl/` is the same in all of
these builds. The figures below come from `verilator_coverage` merging the
123 data files and from `dv/coverage/report.py`, as `make coverage` merges
and gates them. Every run passed except `rate_rescan_latency`, which is
listed known and wrote no data file. The builds from commit 111a91a on
leave the constant functions of ob_rank and ob_hzd out, and the build of
725aea7 still counts them, so their four lines stand unhit in the merge and
ob_rank fails the gate there. In the later builds ob_rank has no point and
ob_hzd has 47 lines.

| unit | lines | branches |
|---|---|---|
| ob_cam | 18 of 18, 100.0% | 8 of 8, 100.0% |
| ob_cam_bank | 13 of 13, 100.0% | 13 of 14, 92.9% |
| ob_check | 25 of 25, 100.0% | 32 of 32, 100.0% |
| ob_cold | 27 of 27, 100.0% | 66 of 66, 100.0% |
| ob_cold_record | 2 of 2, 100.0% | 4 of 4, 100.0% |
| ob_cold_rows | 4 of 4, 100.0% | 20 of 20, 100.0% |
| ob_csr | 106 of 106, 100.0% | 84 of 86, 97.7% |
| ob_daisy | 4 of 4, 100.0% | 2 of 2, 100.0% |
| ob_hash | no points | 2 of 2, 100.0% |
| ob_hot | 2 of 2, 100.0% | no points |
| ob_hzd | 47 of 49, 95.9% | 60 of 60, 100.0% |
| ob_idir | 36 of 38, 94.7% | 57 of 62, 91.9% |
| ob_ingress | 7 of 7, 100.0% | 16 of 16, 100.0% |
| ob_migr | 52 of 52, 100.0% | 51 of 54, 94.4% |
| ob_msg_fifo | 7 of 7, 100.0% | 18 of 18, 100.0% |
| ob_otab | 33 of 33, 100.0% | 50 of 50, 100.0% |
| ob_outq | 8 of 8, 100.0% | 14 of 14, 100.0% |
| ob_plane_pick | 2 of 2, 100.0% | no points |
| ob_pub | 14 of 14, 100.0% | 26 of 26, 100.0% |
| ob_ram_1r1w | 5 of 5, 100.0% | 4 of 4, 100.0% |
| ob_ram_1rw | 5 of 5, 100.0% | 4 of 4, 100.0% |
| ob_rank | 0 of 2, 0.0% | no points |
| ob_rebuild | 26 of 26, 100.0% | 42 of 42, 100.0% |
| ob_record_format | 8 of 8, 100.0% | 18 of 18, 100.0% |
| ob_rescan | 27 of 27, 100.0% | 82 of 84, 97.6% |
| ob_rescan_array | 22 of 22, 100.0% | 42 of 46, 91.3% |
| ob_rescan_collect | 16 of 16, 100.0% | 22 of 22, 100.0% |
| ob_rescan_queue | 6 of 6, 100.0% | 16 of 16, 100.0% |
| ob_side | 3 of 3, 100.0% | 2 of 2, 100.0% |
| ob_side_acc | no points | 4 of 4, 100.0% |
| ob_side_decide | no points | 4 of 4, 100.0% |
| ob_side_lane | 2 of 2, 100.0% | 6 of 6, 100.0% |
| ob_side_report | 2 of 2, 100.0% | 8 of 8, 100.0% |
| ob_side_update | 4 of 4, 100.0% | 78 of 86, 90.7% |
| ob_tick_calc | 9 of 9, 100.0% | 10 of 10, 100.0% |
| ob_top | 1 of 1, 100.0% | 2 of 2, 100.0% |
| `rtl/` | 543 of 549, 98.9% | 867 of 892, 97.2% |

Every one of the 57 cover points of the test plan was hit. The fewest hits
were `p_refill_book_reset` (1), `p_fault_beyond_under`,
`p_refill_clear` and `p_refill_snap_begin` (2 each), `p_fault_beyond_over`
and `p_modify_across_32` (4 each), `p_clear_migrating` (5),
`p_refill_full_side` (9) and `p_fault_dup_key` (10).
`p_exec_after_insert` was hit 289 times and `p_hot_epoch` 21,284 times.
Toggle coverage has not been measured. In an earlier release, 43 runs took
1,224 s of CPU time with coverage and 1,025 s in a plain build of the same
sources run on other cores of the shared machine, so that ratio (about
1.2) is only a guide.

Besides the constant functions above, the points left unhit are these:

- ob_rescan_array: the pinning arms for a sub that takes more than an entry
  holds, which only a refill array that lost an order takes (defensive),
  and the two overflow arms of the add, which legal beyond orders can reach
  but which fail `a_collect_fault` (Known issues).
- ob_side_update: the clear arms of eight selects and branches, because
  `in_clear` is tied low at every instance.
- ob_idir: ERROR 5 for an APPLY while busy and for a command in the
  write or read-back cycles of a COMMIT or READ, and ERROR 4 for a READ.
- ob_migr: the saturation of its age counters at 65,535 cycles.
- ob_csr: a migration that ends in the cycle of a write to MIGR_WORST.
- ob_rescan: a scan that ends with no fill due, and a CLEAR that drops a
  refill while its fill is between issue and the book stage.
- ob_cam_bank: the empty ways past a bank, which exist only where a bank is
  narrower than a bucket (not at full size).

## Configurations

The configuration is chosen at build time by a define, and one `syn/config.mk`
and one SDC (`syn/ob_top.sdc`) serve both synthesized configurations.

| define | instruments | levels | buckets | CAM | lap table | use |
|---|---|---|---|---|---|---|
| none | 2,048 | 64 | 16,384 x 16 | 256 | 16 | product, `make synth`, top-level tests |
| `OB_CFG_PNR` | 256 | 64 | 1,024 x 16 | 16 | 8 | layout (two hot engines), `make synth-pnr` |
| `OB_CFG_PNR` and `OB_CFG_PNR_REDUCED` | 128 | 4 (2 published) | 1,024 x 4 | 8 | 8 | layout of the units past 40,000 cells, `CFG=pnr_reduced` |
| `OB_CFG_FORMAL` | 2 | 4 | 4 x 4 | 2 | 2 | proofs, unit benches and `make gls` |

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
| the 30 lines of the mutant table | every mutant killed or proved equivalent, at most two waived | killed 28, proved equivalent 1 (m11), waived 1 (m08, Known issues), survived 0, on commit 6337142; m26 killed again on the renamed statement it now names (table header) | `make ci` (`make ci-mutants`) |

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
on b912ffa. The commit after it lets a CLEAR abort or a scan end in the
cycle of the grant win over it, as before b912ffa, which adds those two
terms to the grant's input of the state register. That change has not been
synthesized.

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
an error or a time-out (`FORMAL_TIME`, 3,600 s of wall time) fails the target. Two proofs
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
that and ran alone for most of the wall time. In a `make ci` pinned to two cores beside the other targets it got so little of them that it ran past the earlier limit of 1,800 s, so `FORMAL_TIME` is 3,600 s.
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

`make ci` runs the three lint targets, `make elab`, the unit benches, the
ci tier of the top-level tests, the nine proofs of `make formal` and the 30
lines of the mutant table side by side. Two runs of `.ci/run` on clean
clones with an empty HOME were made on this release, while other jobs ran
on the rest of the machine:

| commit | cores | wall time | limit | top-level runs, CPU seconds | unit benches, CPU seconds | proofs, CPU seconds | mutants, wall time |
|---|---|---|---|---|---|---|---|
| 6337142 | two (`taskset -c 0,1`) | 5,168 s (86.1 minutes), failed (below) | 100 minutes | 115 runs, 5,518 | 998 | eight passed, `side_qty_move` stopped at 1,800 s of wall time | 2,152 s |
| 1053fe4 | five (`taskset -c 2,3,4,5,7`) | 2,274 s (37.9 minutes) | 30 minutes on eight | 129 runs, 6,134 | 959 | 700 | 1,194 s |

The two-core run failed. Every test, lint, elab and mutant target passed
in it, but the proof `side_qty_move`, which takes about 600 CPU seconds
alone, got so little of the two cores beside the other targets that it ran
past the wall-time limit of the proofs, then 1,800 s, and `make formal`
failed. The limit is now 3,600 s (Formal proofs), and no two-core run has
been made with it. In the five-core run every target passed but the
mutants, where m26 could not be applied because the next-state statement
it names had been renamed. The table now names the renamed statement, and
m26 alone was killed on it (`dv/mutants/run_mutants.sh` with m26, 42 s).
In both runs every top-level run passed except the ones listed known. The
later commit adds 14 top-level runs of about 700 CPU seconds, which would
add about six minutes at two cores, and the proof would have needed a few
more minutes to end, so a two-core run of the final commit is estimated
at about 95 minutes, close to the limit of 100. That is an estimate, not a
measurement. No run on eight free cores was made in this release.

Two changes keep the mutants affordable. The ten top-level lines share one
testbench build in the layout configuration, and the lines of one bench
test share one bench build, each line selected at run time (Running). With
a build per line, the ten top-level lines had not finished after 31
minutes on two cores (m30 was still building), and with the shared build
the ten and their baseline took 552 CPU seconds and 9 minutes.

## Layout

The layout configuration (`OB_CFG_PNR`, two hot engines, 256 instruments and
1,024 buckets) is timed whole by `make synth-pnr` and laid out unit by unit
by `make pnr`. Each unit of ob_top goes alone through the stock
OpenROAD flow on ASAP7, from `syn/config.mk` and `syn/ob_top.sdc` and no
other setting, at 1,876 ps. A unit laid out alone has the SDC's input and
output delay (a fifth of the period) on every one of its ports. A unit under
40,000 cells is laid out at the layout configuration, and a larger one at
the reduced size below. `make pnr` lays out ob_migr, ob_csr, ob_rebuild,
ob_pub and ob_ingress (with ob_check inside it) at the layout configuration,
and ob_idir (39,840 cells in `make synth-pnr`, on the limit), ob_hzd,
ob_otab, ob_rescan, ob_cold and one hot engine at the reduced size. The
engine stands for ob_hot, whose two engines are alike.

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
on a shared machine, so it is not stable. ob_migr and ob_csr ran on two
cores, and ob_rebuild on one core that synthesis runs shared for about its
first 40 minutes. The ob_migr run was made on the RTL of commit d8aeac1, the
ob_csr run on commit d2083fc and the ob_rebuild run on commit e305060.

| unit | size laid out | cells | area (um2) | utilization | nets routed, unrouted | DRC violations | setup WNS / TNS at WC (ps) | hold WNS / TNS at WC (ps) | setup WNS / TNS at BC (ps) | hold WNS / TNS at BC (ps) | run time, peak memory | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| ob_migr | layout configuration | 1,449 | 183 | 30.2% | 1,459, 0 | 0 | +700.2 / 0 | +98.6 / 0 | +930.8 / 0 | +50.7 / 0 | 15 min, 1.4 GB | `make pnr-unit UNIT=ob_migr` |
| ob_csr | layout configuration | 14,649 | 2,001 | 32.3% | 15,781, 0 | 0 | +478.0 / 0 | +96.6 / 0 | +1,019.9 / 0 | +48.2 / 0 | 158 min, 5.5 GB | `make pnr-unit UNIT=ob_csr` |
| ob_rebuild | layout configuration | 13,821 | 1,977 | 29.5% | 13,751, 0 | 0 | +546.3 / 0 | +99.7 / 0 | +1,083.2 / 0 | +48.4 / 0 | 158 min, 4.9 GB | `make pnr-unit UNIT=ob_rebuild` |

A path between two units is timed in each run only up to the port delay of
its unit, so these runs do not time the sum across units.

### Reduced size

The reduced size is the layout configuration with `OB_CFG_PNR_REDUCED`
defined beside `OB_CFG_PNR` (`CFG=pnr_reduced` in `make synth-unit` and
`make pnr-unit`). It changes the defines below and keeps every other one.

| define | layout configuration | reduced size |
|---|---|---|
| `OB_INST` (`OB_INST_W`) | 256 (8) | 128 (7) |
| `OB_LEVELS` (`OB_LEVEL_W`) | 64 (6) | 4 (2) |
| `OB_PUB` (`OB_PUB_W`) | 32 (5) | 2 (1) |
| `OB_WAYS` (`OB_WAY_W`) | 16 (4) | 4 (2) |
| `OB_CAM` (`OB_CAM_W`) | 16 (4) | 8 (3) |
| `OB_REPLAY` | 16 | 8 |
| `OB_ROW_BANKS` | 16 | 1 |
| `OB_ROW_DEPTH_W` | 7 | 6 |

Each define is cut where a unit past the limit holds its bulk:

- The levels scale the hot engine, the side datapath of ob_cold and the
  refill array of ob_rescan. Four levels with two published is the side of
  the formal configuration.
- The row banks go down to one because sixteen banks of four levels would be
  20 bits wide, and each array of 2,560 bits would be mapped onto flops
  instead of macros.
- The ways set the width of every bucket image in ob_otab and in the collect
  stage of ob_rescan. Four ways is the bucket of the formal configuration.
  With four ways and 16 CAM entries ob_otab still had 40,789 cells, most of
  them in the CAM, so the CAM goes down to 8 entries. It keeps two banks of
  one bucket's size, as the full size keeps sixteen.
- The instruments set the per-instrument state of ob_idir, and the row
  depth of ob_cold follows them.
- The replay queue and the issue queue of ob_hzd hold whole operations of
  240 bits. With 128 instruments and 16 replay entries ob_hzd still had
  40,098 cells, so the replay queue goes down to 8.

A first trial with 8 levels, 8 published and sixteen row banks gave
40,902 cells for ob_hot_engine, still past the limit.

| module | cells | macros | worst setup slack before placement | make target |
|---|---|---|---|---|
| ob_hot_engine (one engine) | 28,480 | 0 | +418.9 ps (`add_level_count_reg` of the bid lane to `res_bbo_valid`, 33 levels) | `make synth-unit UNIT=ob_hot_engine CFG=pnr_reduced` |
| ob_cold | 33,445 | 72 | +561.4 ps (`bk_info` to `add_beyond_reg` of the lane, 20 levels, an input path of the unit run) | `make synth-unit UNIT=ob_cold CFG=pnr_reduced` |
| ob_otab | 27,947, of which the CAM 11,734 | 12 | +898.0 ps (`cam_rd_row` to `cam_rd_image`, 6 levels, an input-to-output path of the unit run), +916.2 ps between registers (`t1_op_reg` to `t2_hit_slot_reg`, 19 levels) | `make synth-unit UNIT=ob_otab CFG=pnr_reduced` |
| ob_rescan | 25,486, of which the refill array 5,798 | 1 | +158.7 ps (`change_count_reg` of the collect stage to `qty_reg` of the refill array, 37 levels) | `make synth-unit UNIT=ob_rescan CFG=pnr_reduced` |
| ob_idir | 21,698 | 6 | +591.4 ps (`stg_index` to `dir_pending_bit`, 13 levels, an input-to-output path of the unit run) | `make synth-unit UNIT=ob_idir CFG=pnr_reduced` |
| ob_hzd | 28,903 | 0 | +269.9 ps (`chk_op` to `walk_req_ready`, 20 levels, an input-to-output path of the unit run) | `make synth-unit UNIT=ob_hzd CFG=pnr_reduced` |

These are unit runs as in the synthesis section, at the slow corner on data
pins, on the defines of commit 537cde8. The ob_otab, ob_rescan and ob_idir
runs were made before the replay queue was cut, which none of them reads.
The 128 instruments put each cold row array onto 64-word macros, so ob_cold
has 72 macros at the reduced size where it had 28 with 256 instruments.

## Gate-level check

`make gls` synthesizes the whole block in the formal configuration and runs
one directed top-level test on its netlist in Icarus Verilog. The formal
configuration (`OB_CFG_FORMAL`, two instruments, four levels, two engines,
four buckets of four ways) is the smallest one, and both synthesis and the
test take it. The class-based testbench of `dv/tb` needs Verilator, so the
test is a directed one of its own. The netlist comes from the stock flow's
Yosys synthesis with `syn/config.mk` and `syn/ob_top.sdc`, in one
hierarchical run as `make synth-unit UNIT=ob_top CFG=formal` makes it, so
the STA report of that run comes with it. The cells are simulated with the RVT Verilog models of the
ASAP7 platform, read from `$FLOW_HOME`. Nothing in the netlist is
initialized, so every flop starts at X.

At this size every array stays in flops except the two output queues of
ob_pub, which map onto 15 `fakeregfile_32x46` macros. The PDK's Verilog
models of the macros drive X on a port that is not enabled and OR the write
data into the old word, and some of them are empty stubs, so the netlist
is simulated with the models in `dv/gls/ob_gls_macros.v` instead. They hold
their read data until the next read, through writes and idle cycles, read X
from a word never written, and corrupt the array on an unknown enable or
address. Every
fakeram7 and fakeregfile macro that the wrappers can choose has a model.

The test (`dv/gls/ob_gls_tb.sv`) drives every input from time zero and
holds `rst_n` low for 10 cycles. It then waits for INIT_DONE, commits
instrument 0 for the cold path and instrument 1 with a hot request, applies
them and checks that instrument 1 is bound to one engine, and opens intake.
It sends 14 messages, one per cycle, while `m_depth` and `m_bbo` are ready
two cycles of three:

- on instrument 0, ADDs on both sides, a better bid, an EXECUTE and a
  DELETE of it, a second order at an existing level, and an ask below the
  best bid that crosses the book;
- rejects for UNKNOWN_ORDER, PRICE_BAND and TICK;
- on the engine of instrument 1, two ADDs, a CANCEL behind the best ask
  (which makes no `m_bbo` record) and a DELETE of the best ask.

Each `m_depth` and `m_bbo` record is compared field by field, in order per
instrument, with values worked out from the interface specification for
this configuration, and a record held without `tready` must keep its data.
Both instruments are then read through the BBO read port, and the reject
and accepted-message counters, IRQ_STATUS and ORDER_COUNT are read. From
the tenth cycle of reset to the end, the control outputs (`s_msg_tready`,
`m_depth_tvalid`, `m_depth_tlast`, `m_bbo_tvalid`, `m_bbo_tlast`,
`m_bbo_rd_valid`, `s_csr_awready`, `s_csr_wready`, `s_csr_bvalid`,
`s_csr_arready`, `s_csr_rvalid` and `irq`) must be 0 or 1 in every cycle.
The run fails on a mismatch, a missing or extra record, an unknown control
output, or its watchdog at 20,000 cycles. The target also fails when the
netlist or a model file is missing.

Before the netlist, `make gls` runs the same test on the RTL, so a failure of the netlist run points at the
netlist and not at the test, and it runs the macro models
against the synthesis view of the RAM wrappers (`dv/gls/ob_gls_ram_tb.sv`).
That bench drives each macro kind behind the tile modules, and a wrapper of
each type that spans several macro rows, with 4,000 cycles of random traffic
against a reference array. It checks the held read data and the X of a word
never written. Two copies of the models with a planted fault, one that
takes new read data on a write and one that drives X on an idle read port,
were run once by hand and each failed it.

| figure | result | make target |
|---|---|---|
| netlist, formal configuration, RTL commit feeff40 | 241,333 standard cells and 15 macros (`fakeregfile_32x46`) | `make gls` |
| worst setup slack before placement, slow corner | +100.4 ps, `change_count_reg` of the rescan collect queue to the quantity registers of the refill array (35 levels) | `make gls` |
| Yosys wall time and peak memory, one core | 11 minutes, 0.56 GB | `make gls` |
| control outputs known | from cycle 2 of the 10 reset cycles to the end of the run (423 cycles) | `make gls` |
| netlist run | 14 `m_depth` and 10 `m_bbo` records and 2 read-port answers, all as expected, counters as expected, no error | `make gls` |
| RTL run | the same | `make gls` |
| macro models against the wrappers | 14 arrays, no error | `make gls` |
| whole target, one core of the shared machine | 803 s, 2.5 GB at most | `make gls` |

The output queues take their read data only in the cycle after a read, so
this netlist does not depend on the read hold. A run of it by hand with
the second of those faulty models passed too. The RAMs that need the hold
(Known issues) stay in flops at this size, and their macros run only in the
model bench.

## Known issues

Each line is a test listed as known in `dv/tb/tests.txt` or in a unit
bench's script, a missed target, a feature not yet built, or a weakness
found by a run or by reasoning.

- `make ci` has not been shown to pass within 100 minutes on two cores in
  this release. The two-core run of commit 6337142 took 86.1 minutes and
  failed on the wall-time limit of one proof, which is now doubled, and the
  final commit adds about 700 CPU seconds of tests, so about 95 minutes is
  expected (CI cost). Coverage, once it joins `make ci`, would add more.
- `make coverage` has not run to its end on the final tests (Coverage),
  so its gate is not shown to pass. In the merged data of the runs listed
  there every cover point is hit and every unit reaches 90% of lines and of
  branches, except ob_rank, whose two lines are the constant function that
  the older build still counts. `rescan_abort_fills_hot` was not run with
  coverage.
- The refill array of ob_rescan holds a 32-bit quantity and a 16-bit
  count per price, like a level, and raises its fault output when an add
  would pass either limit. ob_rescan_chk (`a_collect_fault`) takes that
  output as an array that lost an order and fails the run. Beyond orders of
  one price can pass those limits with legal messages (two beyond orders of
  quantity 0xFFFF_FFF0 at one price, then a refill), and the specification
  then asks for the appended level to be pinned with a LEVEL_OVER fault.
  This was found by reading ob_rescan_array while closing its branch
  coverage. No test runs the case, so what the fill appends and whether it
  faults is not known, and those branches stay unhit.
- The hot engine (`rtl/ob_hot_engine.v`) has no line or branch coverage.
  With coverage, the engine library gave counts in the billions for a test
  of 14,000 cycles, which a small library build did not reproduce, so the
  library is built without coverage. Not diagnosed.
- A review of the migration start rule (design review R41 to R45) found
  that the specification did not name the stage the rule looks at (now
  C2) and gives no longest start delay, that a bind owed from a second
  marker can hold the input for more than 32 cycles behind a FIFO backlog
  of its instrument, that the APPLY freeze must be stated to act at the
  FIFO output (now stated), and that FAULT captures the first fault at the
  book stage (now stated). R41, R43 and R44 were checked against the RTL by
  reading only. None of them has a test yet.
- The seven questions that the review of the drain hold left open are
  settled in the Migration section of the specification, and four
  top-level tests run the new rules (figures from `dv/tb/run_tests.sh`,
  seed 1). ob_migr now takes the move owed from the earliest marker first
  (design review R48), which its unit bench, ob_migr_chk (`a_start_order`)
  and the migration model check. `migr_order_age` was written against the
  RTL before that change and failed there as R48 predicts: in its first
  part m_depth is held, so the unbind of instrument 1, owed from a marker
  that also owes the bind of instrument 100, stays open while a second
  marker requests 1 again, and once m_depth moved BIND 0 read 0x80000001,
  the bind of 1 ahead of the bind of 100, where the model has them the
  other way round. On the RTL with the order by age it still fails
  (`make ci` on commit 1053fe4): at cycle 15,969 BIND 0 reads 0x80000001
  where the test expects instrument 100. Whether the test reads the
  specification's rule for a move whose migration is held open as the RTL
  does has not been found out, so it stays listed known. One rule is not met by the RTL, by reading only.
  The FIFO condition of the migration bounds does not see a backlog of
  the instrument in the issue queue and the check stages, and with such a
  backlog the check stage can be held a few cycles over 32 (R49).
- The second part of `migr_order_age` runs the case of R48 at the rated
  input with the outputs ready and 60% of the messages on instrument 1.
  Software toggled the request of 1 every 74 cycles (a COMMIT, a read of
  MIGR_STATUS and a marker, 85 toggles), no marker was sent while
  MIGR_STATUS.BUSY read 1, and the bind of 100 was seen 163 cycles after
  its marker. That part therefore did not reach the case of R48, which it
  reaches only if a migration outlasts a COMMIT and its marker. A run of
  it with 80% of the messages on instrument 1 was stopped by ob_migr_chk
  `a_stall_bound`, a check stage held 33 cycles in one migration. Only
  the first marker of that part is sent with the FIFO empty, and the
  specification bounds the hold only for moves owed from such a marker,
  while the checker asserts 32 cycles whatever the FIFO held. The
  migration was not traced, so whether this is R42 or a checker stricter
  than the specification is not known.
- R49 was not reproduced. `migr_backlog_hold` puts every message on one
  instrument, commits the next move while a migration runs, and sends the
  next marker as the first beat after FIFO_LEVEL reads 0, right after the
  migration has ended. In 24 migrations MIGR_WORST showed at most 28
  cycles of check-stage hold and 61 cycles of length, with up to 11
  messages in the FIFO after an end, where R49 expects 13 to 16. The test
  reads the registers only, so whether the issue queue and the check
  stages held the backlog of R49 at a marker is not known.
- `migr_held_rejects` and `migr_stale_copy` pass. With the FIFO and the
  issue queue empty at the marker the copy is seen in BIND within about
  ten cycles of the marker, so only some of their messages are shown to
  fall between the start and the copy: 12 of the 120 BAD_TYPE and
  SEQ_STALE rejects, and 5 of the 6 changes of stale state. The records
  of the others are checked in order against the model all the same.
- ob_migr ages an owed move in a 16-bit counter that stops at 65,535, so
  moves owed longer than that are taken in the order of one marker. The
  specification ends every move within 1,540 cycles, and ob_migr_chk
  compares exact cycle stamps, so it would report such a case.
- The order by age has been synthesized only in ob_migr alone at full size
  (`make synth-unit UNIT=ob_migr CFG=full`), with 10,038 cells against
  9,318 before it and a worst setup slack of +568.3 ps, from a bind age
  through the bind tree into its registered pick. The figures of ob_migr in
  the layout configuration above, and those of the whole block, come from
  the RTL before it.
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
  before each marker). The specification's bounds cover every migration
  that the marker owes, also the later ones that start behind the backlog
  of an earlier hold (`migr_target` runs about three per marker). A
  FIFO backlog of the migrating instrument can fill the replay queue before
  the copy is written and hold the check stage for more than 32 cycles.
  With every message on one instrument the backlog that each drain hold
  leaves stays in the FIFO, and the specification's bound of 32 cycles of
  low `s_msg_tready` per migration once the FIFO is full is argued, not
  run. The 32-cycle stall bound at 16 entries is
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
- A refill entry whose quantity or count would pass its field limit is
  pinned there, but the fill that appends it raises no integrity fault,
  where the specification pins the level and raises LEVEL_OVER. By reading
  only, two beyond orders of quantity 0xFFFF_FFF0 at one price followed by
  a refill make the refill array raise its own fault output, which
  `a_collect_fault` of the collect checker treats as an error, so such a
  run would stop there. No test runs the case.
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
- Of the units of ob_top, only ob_migr, ob_csr and ob_rebuild have been
  laid out (`make pnr-unit`, see Layout). The detailed route of ob_csr took
  four passes and 5.5 GB, and that of ob_rebuild five passes, 121 of its
  158 minutes and 4.9 GB on one core. ob_pub, ob_ingress and the six units
  at the reduced size in the list of `make pnr` have not been laid out to
  the end, for lack of time on the shared machine.
- ob_idir, ob_hzd, ob_otab, ob_rescan, ob_cold and the hot engine have a
  reduced layout size (see Layout), at which each is synthesized under
  40,000 cells, but none of them has been laid out. ob_rescan has the least
  slack before placement at that size (+158.7 ps, 37 levels, from the
  collect stage into the refill array), so it is the likeliest to fail
  timing in layout.
- A unit laid out at the reduced size is timed there with 128 instruments,
  four levels, four ways, 8 CAM entries and 8 replay entries. Logic whose
  depth grows with these (the per-instrument muxes of ob_idir and ob_hzd,
  the bucket images of ob_otab, the level arrays of the engines and
  ob_cold) is timed at the layout configuration only before placement, by
  `make synth-pnr`.
- The first RTL run of `make gls` stopped issuing after seven operations.
  The issue rules of ob_hzd were functions that read frame state they were
  not passed, called in `always @*` and in continuous assignments, and
  Icarus follows the Verilog-2005 rule that such a call is sensitive only to
  its arguments. The rules now take that state as an argument, and the RTL
  run passes on the RTL as written. Every other function of `rtl/` was
  read and uses only its arguments.
- The planted-fault table (`dv/checkers/faults.tsv`, run by
  `dv/checkers/run_faults.sh --pnr`, outside CI) has 106 lines, one testbench
  build each in the layout configuration. 73 of them ran on commit 861370a,
  and 70 fired as listed. q4 and h7 are masked in their tests, and q5 and
  h13 show their assertions. b5 cannot fire, because the only ob_side at the
  top level has its clear input tied low, so `a_side_clear` is never checked
  by a top-level test (the ob_side unit bench checks it). The 17 lines that
  fired on the RTL before ob_plane_pick have not been run again, and 16
  lines added in this release have not been run yet. The baselines fired no
  assertion, and `rejects_hot` fails there because it binds four
  instruments and the layout configuration has two engines. 158 assertions
  have no planted fault yet, 17 more are named only by lines not run yet,
  and four cannot be shown by an RTL line, each with its reason in the
  table. The order-table checker is bound at the top level, and has been run
  there in the full-size tests of `make test`.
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
  live in a way and in the CAM needs a corrupted table. `backdoor_beyond_over`
  and `backdoor_dup_key` (and their `_hot` runs) therefore place that state
  through hierarchical writes into the side-state RAM model and the CAM
  registers, so the path from the decision to FAULT, `irq` and the stale
  flag runs only from state that a testbench wrote. The beyond counters of an
  engine are reached only by a migration of a cold side written that way,
  because the engine library exposes no registers. The reference model
  counts no fault of a fill, so FAULT_COUNT is not predicted once a fill
  has been taken since its clear, and the counter tests keep every side
  within its kept levels.
- The register tests run only on the full configuration. Headers of other
  configurations are not checked.
- A key found both in a bucket and in the CAM faults the side of the
  bucket copy, but when the message is rejected (DUP_ORDER or BAD_QTY) it
  makes no `m_bbo` record, so the stale flag first shows on the next record
  of the instrument, and the BBO read port does not show it before then.
  No message sequence at the ports places a key twice, so the top-level
  runs of the case (`backdoor_dup_key` and its `_hot` run) copy a live way
  slot into a CAM entry through a backdoor, as the ob_otab bench does.
- `rescan_epoch` and `rescan_epoch_hot` (seed 1) passed on the fill rule.
  `rescan_epoch` gave 36 FILL records in
  225,284 cycles, with the fill starved in 1,185 cycles, 1,169 of them
  behind a queued message of its instrument checked before the newest
  EPOCH, and every FILL epoch accepted by the model. Both ran their cap
  of 400 bursts, so part of each refill may have come after them. Neither
  has been run on the RTL before the fill rule, so their failure there
  is argued from that rule (a starved fill issued ahead of the queue with
  the newer epoch), not shown.
- The row and side-state RAMs are read ahead of their use, so a macro must
  hold its read data between reads. The PDK's Verilog models drive X
  instead, so `make gls` simulates its own models, which hold it. At the
  formal size those RAMs stay in flops, so the hold is run only in the
  model bench of `make gls`, and no netlist with fakeram7 macros has been
  simulated. Whether the real macros hold their read data is an assumption
  of the wrappers, not a fact taken from the PDK.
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
- ob_top draws no mutant, because it holds only three statement lines
  beside its port connections.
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
- `make coverage` is not in `make ci`, because it fails (above). A
  coverage run adds about a fifth to the CPU time of the tests (Coverage).
  Of the proofs that the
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
