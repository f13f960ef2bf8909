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

- AXI4-Stream input of 256-bit beats with a sequence check on 16 channels,
  a 512-entry FIFO drained at up to one message per cycle, and the reject
  checks of the specification (the tick check without a divider).
- Add, modify (quantity, price or both), execute, cancel, delete,
  clear-instrument, snapshot begin, level and end, and epoch markers.
- Order table of 16,384 buckets of 16 ways in two single-port banks, with a
  keyed hash set at book reset, whole-bucket forwarding and a 256-entry
  overflow CAM.
- Eight hot engines, each holding both sides of one instrument as 64-cell
  sorted arrays in flops with parallel compare, shift and two update units.
- A cold path for every other instrument, with 64 levels per side in row RAM
  and row forwarding, so back-to-back messages to one instrument never stall.
- Both book paths reach the publisher at the same latency from issue, so
  records leave in issue order with no merge wait.
- Migration between the cold path and the engines under traffic, at epoch
  markers, with a 16-entry replay queue and an order of moves by marker age.
- A background refill of sides that fall below 32 kept levels while orders
  lie beyond level 64, by one lap of the order table into a 64-entry sorted
  refill array, with changes during the scan counted exactly once.
- CLEAR and SNAP_BEGIN in constant time through incarnations and a purge
  state over every instrument, so no CLEAR waits for table space.
- Shadow and active instrument directory switched by epoch markers in the
  stream. Stale kept from a gap or a DISABLED reject until a clean snapshot.
- BBO records with stale, crossed, locked and depth-incomplete flags, and a
  read port that returns both sides of one update.
- AXI4-Lite registers with counters of messages, rejects by reason, gaps and
  faults, CAM occupancy and high mark, migration and rescan status, and an
  integrity-fault interrupt. The C header is `sw/ob_regs.h`.

## Documents

| document | what it holds |
|---|---|
| `doc/interface.rst` | ports, message and record formats, rules and registers, fully enough to verify from |
| `doc/architecture.rst` | the pipeline, the internal interfaces and the RAMs |
| `doc/models.rst` | the Murphi models of migration and of the rescan |
| `doc/design_review.rst` | the faults found in the plan and in the code, with their tests |
| `doc/verification.rst` | testbench, reference model, checkers, coverage, proofs and mutants |
| `doc/implementation.rst` | configurations, synthesis in parts, layout and the gate-level check |

## Building and testing

The test command is `make ci`. `.ci/run` calls it on a clean clone and
installs make, g++, python3 and ccache from Debian's packages where they are
missing. It needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys
with yices and bitwuzla, and eqy. The flow targets need
OpenROAD-flow-scripts in `$FLOW_HOME` with its ASAP7 platform, and `make
gls` needs Icarus Verilog 13.

| target | what it runs |
|---|---|
| `make ci` | lint, elab, the unit benches, the top-level tests in the coverage build with the coverage gate, the proofs and the mutants, side by side |
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal configurations |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | the unit benches and the ci tier of `dv/tb/tests.txt` with every checker bound |
| `make coverage` | the ci tier in a coverage build, with the line, branch and cover-point gate |
| `make formal` | the SymbiYosys proofs of `formal/` |
| `make mutants` | the 30 lines of the mutant table against their tests |
| `make regress` | every seed and configuration of both tiers (outside CI) |
| `make test-migr` | target (c) at full length, 1,000 migrations in each traffic mix (outside CI) |
| `make model` | the Murphi models with rumur (outside CI) |
| `make synth` | full-size synthesis in parts, linked and timed by OpenSTA (outside CI) |
| `make synth-pnr` | the same for the layout configuration (outside CI) |
| `make pnr` | layout of the layout configuration unit by unit, and the report table (outside CI) |
| `make gls` | the formal-size netlist run from X in Icarus (outside CI) |

`make synth-unit UNIT=m CFG=full|pnr|pnr_reduced|formal` and `make pnr-unit
UNIT=m [CFG=pnr_reduced]` run one unit alone, and `PART_JOBS=n` lets `make
synth` and `make synth-pnr` run n parts at once.

## Configurations

| define | instruments | engines | levels | buckets x ways | CAM | use |
|---|---|---|---|---|---|---|
| none | 2,048 | 8 | 64 | 16,384 x 16 | 256 | product, tests, `make synth` |
| `OB_CFG_PNR` | 256 | 2 | 64 | 1,024 x 16 | 16 | `make synth-pnr`, `make pnr` |
| `OB_CFG_PNR_REDUCED` with `OB_CFG_PNR` | 128 | 2 | 4 | 1,024 x 4 | 8 | layout of units past 40,000 cells |
| `OB_CFG_FORMAL` | 2 | 2 | 4 | 4 x 4 | 2 | proofs, unit benches, `make gls` |

`make pnr` uses two hot engines, 256 instruments and 1,024 buckets from the
same `syn/config.mk` and `syn/ob_top.sdc` as `make synth`. That netlist is far
above 40,000 cells, so it is synthesized and timed whole by `make synth-pnr`
and laid out unit by unit, the large units at the reduced size
(Implementation notes, Layout).

## Measured results

Figures are from the top-level tests as `make ci` runs them in `.ci/run` on
commit 06c51b9, whose RTL is that of this revision, unless another commit is
named.
Latency is counted from the last beat of a message on `s_msg` to
`m_bbo_tvalid` of its record, with the outputs ready.

| figure | target | measured | make target |
|---|---|---|---|
| (a) 200,000 messages uniform over 2,048 instruments, one every two cycles | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high mark 0 | `make test` (`rate_uniform_latency`) |
| (a) the same with 60% on one instrument bound to an engine | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high mark 0 | `make test` (`rate_hot_latency`) |
| (a) one instrument taking every message, cold and on an engine | no backpressure | `s_msg_tready` low in 0 cycles | `make test` (`one_inst_rate`, `one_inst_rate_hot`) |
| (b) hot latency, the 60% of `rate_hot_latency` on the engine | at most 14 cycles | mean 13.64, worst 14 (10,205 records) | `make test` (`rate_hot_latency`) |
| (b) cold latency, uniform traffic | at most 24 cycles | mean 13.53, worst 14 (42,296 records) | `make test` (`rate_uniform_latency`) |
| (b) hot and cold latency with refills kept open | at most 14 and 24 cycles | hot worst 14 (10,212 records), cold worst 17 | `make test` (`rate_rescan_latency`) |
| (b) hot and cold issues in alternate cycles from a backlog, with refills open | at most 14 and 24 cycles | hot worst 14, cold worst 14, 36 FILL records | `make test` (`hot_cold_interleave`) |
| (b) either path with nothing ahead | at most 14 and 24 cycles | 13 and 13 | `make test` (`latency_hot`, `latency_cold`) |
| (c) at CI length, 206 migrations at 71 markers, uniform and 60% hot | each done within 4,096 cycles, input stall at most 32, no mismatch | worst duration 67, budget 17, `s_msg_tready` low in 0 cycles | `make test` (`migr_target`) |
| (c) at full length, 1,000 migrations in each mix | the same | 1,003 uniform at 334 markers and 1,001 at 60% on one instrument at 355 markers, worst duration 69 and 88 cycles, budget 17 and 20, `s_msg_tready` low in 0 cycles, no mismatch (732,179 cycles, its command run on the coverage build of commit 30205b7, same RTL) | `make test-migr` |
| migration of an instrument taking 100% of the messages, markers back to back, FIFO full from the 72nd of 101 migrations | input stall at most 32 cycles per migration | at most 18 cycles of low `s_msg_tready` per migration (459 in all), budget 17, length 67 | `make test` (`migr_share_100`) |
| the same at 90%, 80% and 60% | the same | input stall 0, budget 20, 23 and 17, length 69, 69 and 42 | `make test` (`migr_share_90`, `_80`, `_60`) |
| a marker behind a backlog of the moving instrument in the issue queue and check stages | the same | input stall 0, budget 27, length 68 | `make test` (`migr_queue_backlog`) |
| (d) 65,536 live orders with IDs built to collide under the hash with its key at zero, random key | within Theorem 1's bound, 2.48 CAM entries expected at h = 4, d = 16 | mean CAM occupancy 0.000 over 977 polls, CAM_HWM 0, no TABLE_FULL | `make test` (`cam_theorem`) |
| (d) the same IDs with the key at zero | must overflow | CAM_HWM 256, 10,330 TABLE_FULL | `make test` (`cam_theorem_zero`) |
| rescan lap at the `rate_rescan_latency` traffic, 6 scans | at most 2,239,376 cycles | mean 62,174, worst 63,092 cycles | `make test` (`rate_rescan_latency`) |
| gap, then snapshots of the 128 instruments of its channel | no wait for table space | `s_msg_tready` low in 0 cycles | `make test` (`purge_burst`) |
| line and branch coverage of `rtl/`, every unit | at least 90% | 563 of 565 lines (99.6%), 980 of 996 branches (98.4%), every unit at 91.9% or more, 59 of 59 test-plan cover points hit | `make ci` (`make coverage`) |
| proofs at the formal size | every proof decided | 10 of 10 pass | `make formal` |
| mutant table, 30 lines | every line killed or proved, at most two waived | 28 killed, 1 proved (m11), 1 waived (m08), 0 survived | `make ci` (`ci-mutants`) |
| `.ci/run` on eight cores | aim 30 minutes | 1,546 s (25.8 minutes) on a clean clone with an empty HOME, every target passing | `.ci/run` |
| `.ci/run` pinned to two cores | at most 100 minutes | not measured | `.ci/run` |
| synthesis of the layout configuration, linked, slow corner before placement | no negative slack | +232.8 ps, TNS 0, 1,064,241 cells, 403 macros (commit d47271d) | `make synth-pnr` |
| synthesis at full size | no negative slack | not finished whole; parts from -398.4 ps (ob_cold) to +852.8 ps (Implementation notes) | `make synth` |
| layout | every net routed, no DRC, no negative slack at WC and BC | ob_migr, ob_csr, ob_rebuild clean on older commits, no other unit finished | `make pnr` |
| gate-level run of the formal-size netlist from X (commit 15e9af8) | passes, control outputs known | passes, 243,433 cells, outputs known from cycle 2 of 10 reset cycles | `make gls` |

The per-unit coverage of that run, the proofs and the mutant table are in
the Verification plan, and the synthesis and layout figures per unit in the
Implementation notes.

## Known issues

Each line is a missed target, a check not run or not decided, or a weakness
found by a run or by reasoning, with its reason.

- A two-core `.ci/run` (`taskset -c 0,1`) has not been measured on this revision, because the shared machine could not give it two free cores in the time left. From the CPU time of the parts it is estimated at 99 to 119 minutes with coverage, so the limit of 100 minutes is probably missed.
- `clear_older_ops` and `clear_older_ops_hot` are listed known. `a_wait_issue` of ob_wait_chk fires in both, a queued message having waited 31 cycles from C2 to issue while CLEARs wait for incarnations behind bursts above the rated rate. Whether the checker's bound, which assumes the rated input, or the issue pick is at fault has not been found out.
- `make synth` has not finished whole, so the paths between units at full size are not timed together. At full size ob_cold misses by 398.4 ps (TNS -308,282 ps), because the row address select of ob_cold_rows drives 392 port registers from one gate (Implementation notes). ob_otab, ob_rescan, ob_hzd, ob_ingress, ob_csr, ob_migr, ob_pub, ob_rebuild and the engine meet timing alone.
- `make synth-pnr` ran whole on commit d47271d, before the publisher, issue-pick and refill-array changes, which have been synthesized only in their units (ob_pub at full size, +852.8 ps) or not at all (ob_hzd with the new pick, the wider refill array).
- `make pnr` has not run to its end. Of its units only ob_migr, ob_csr and ob_rebuild have been laid out clean, on older commits. The reduced hot engine did not converge in detailed routing (8,920 violations after the first pass, 7,067 halfway through the second, 8.3 GB), and ob_idir at the reduced size was stopped by the out-of-memory killer with two layouts running. ob_idir had only +0.2 ps of hold slack after clock tree synthesis.
- `make gls` last ran on commit 15e9af8, and its model bench covers the RAM wrappers without the per-group port registers (`AHEAD`) that ob_otab and ob_cold now use, which were checked by reading only.
- `make regress` has not been run on this revision, and `rescan_fill_race` seed 2 has no result since the rescan changes.
- The port-delay check of `syn/layout_report.py` was shown to fail only for a delay missing from the SDC. A delay removed with `unset_output_delay` was not reported by OpenSTA.
- Not proved: quantity conservation between the order table and the levels of a whole book, migration and rebuild losing or duplicating no update, and retirement within 40 cycles. `issue_wait` (the C2-to-issue wait) stayed undecided in abc pdr at limits 24, 31 and 40 and in k-induction at depth 28, and abc bmc3 found no counterexample in 26 frames. These properties are checked in simulation only (ob_level_chk, ob_migr_chk, ob_rescan_chk, ob_refill_chk, ob_wait_chk).
- The retirement bound is stated from C2, not from the `s_msg` handshake, because a FIFO backlog or a drain hold can hold a message before C2 for longer.
- The migration budget and the input bound hold at full size by the models (queue depths of 2 and 4) and by tests, not by proof. No checker asserts the input bound per migration. The share tests check it cumulatively from a cycle with the FIFO empty and print the per-migration figure.
- The migration budget leaves out cycles with no output credit, so it is meaningful only with the outputs ready.
- The 64-cycle bound from the start of a migration to its marked point is not checked at the top level, because the start cannot be seen at the ports.
- A fill never takes a slot of its own instrument, so an instrument that takes every message gets no refill until its stream pauses (design review R57). Refill requests are served one at a time, so a side queued behind such an instrument's request waits as long as that stream runs, which the scan bound does not exempt (found by reasoning).
- A hot message that arrives while the first-frame guard of the issue pick has lapsed (after it has held internal work back twice in a row), or behind earlier queued messages, can still lose two frames and reach 15 cycles. No run has shown it, and `a_engine_wait` leaves those cases out.
- After the change of the issue pick, the copy can slip up to two frames behind protected engine messages and a full replay queue can slip the drain hold by up to eight frames. The 24-cycle copy bound, the 64-cycle marked-point bound and the 136-cycle rescan step bound of the specification were not derived again. Measured migration lengths stayed at 66 to 68 cycles.
- The refill array now holds each entry at the beyond-counter widths (51-bit quantity, 19-bit count), and its update chain has not been synthesized at full size since. A count pinned at 65,535 and then reduced is not tested, because the unit bench cannot hold 65,536 orders.
- `refill_pin_sub` steers a DELETE into a window a few cycles wide between two FILL records. A change of the fill timing can leave it with no hit, and it then fails.
- `hot_cold_interleave` never starves the fills of its engine instrument, so it does not reach the two-frame case of design review R54. `rate_rescan_latency` does.
- The count-overflow arm of the refill array's add is not hit, because it needs 65,536 beyond orders at one price.
- No proof or unit bench covers a fill pinned at the level limit. Only the top-level refill tests run it.
- Engine coverage relies on an edit of Verilator's generated library wrapper. A Verilator version that changes that line stops the coverage build.
- `m_depth_tdata` and `m_bbo_tdata` are driven through the merge select and the pass-through mux of an empty queue, not straight from a flop. Before placement ob_pub keeps over +850 ps, but the outputs are a layout risk.
- The read address of the BBO table still fans out from `s_bbo_rd_instrument` to every table macro. It does not show before placement, because input ports are ideal drivers.
- The per-bank write registers of the BBO table add about 4,100 flops at full size.
- `migr_target` does not measure `m_bbo` latency, so there is no hot figure during migrations apart from `hot_cold_interleave`.
- The read-port check accepts any record between the last one presented and the newest message taken, so it cannot check the exact cycle in which a record was queued.
- The reference model takes the fault of a fill when its FILL record leaves `m_depth` and the fault of a message when the message is taken, so in a race it may disagree on which fault came first. No test makes that race.
- An EPOCH whose instrument field names the migrating instrument is held back behind its copy and replays, because the same-instrument rules of ob_hzd read that field (found by reasoning, not seen in a test).
- `FIFO_LEVEL` read while the FIFO fills can show its high mark one below the present count, which the lag rule of the counters allows and `fifo_level()` of the testbench refuses. No test has hit it.
- `migr_held_rejects` and `migr_stale_copy` show only some of their messages between the start and the copy (12 of 120 rejects, 5 of 6 stale changes), because the copy comes within about ten cycles of the marker.
- ob_migr ages an owed move in a 16-bit counter that stops at 65,535 cycles, so older moves are then taken in the order of one marker. Every move ends within 1,540 cycles by the specification, and ob_migr_chk compares exact stamps.
- Where held messages of a migrating instrument and later messages of other instruments compete for one bucket or the CAM, the outcome follows the order in which they reach the table (interface specification, Meeting points). The model follows stream order, so only `migr_table_order` checks such a case, and a random test that fills the CAM could disagree with no fault in the design.
- The eighth CLEAR of one instrument within about ceil(n/16)+1 walk laps holds the input, as the specification allows (`clear_older_ops` had `s_msg_tready` low in 163,770 cycles, longest 32,776).
- Where the specification leaves a way to the walk's progress, the model takes it and counts the case, so `cam_hwm` and `cam_theorem` compare the CAM only where no new order shares a bucket with removed orders of another instrument.
- A sub that removes the last order of a kept level with less than the level's quantity deletes the level and drops the rest without an integrity fault. The order table never makes that decision while it agrees with the levels, and no test reaches it.
- BEYOND_OVER and DUP_KEY cannot be raised from `s_msg`, so their tests write the state through a backdoor. A key found in a bucket and in the CAM on a rejected message shows stale only on the instrument's next record.
- The specification does not order an overlapping AXI4-Lite read and write or W before AW, so the testbench checks only what the handshake fixes. No test carries an ACC_COUNT into its high word, and a fault in the cycle of an IRQ_STATUS clear is not reached.
- The register tests run only on the full configuration.
- The row and side-state RAMs need the macros to hold their read data between reads. That is an assumption of the wrappers, not taken from the PDK, and `make gls` runs it only in its model bench.
- `make lint` checks the simulation view. The synthesis view of the RAM wrappers is read only by `make elab`, which once stopped with a segmentation fault of Yosys in `opt_clean` (not reproduced in three later runs).
- The engine library exchanges its ports through DPI on both clock edges, about half of the run time of a hot test. A library of ob_hot with all eight engines did not verilate in ten minutes.
- Of the planted-fault table, 73 lines ran on commit 861370a and 70 fired. The seven lines rewritten for ob_pub and ob_outq and 16 later lines have not run, and 158 assertions have no planted fault.
