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

Test figures are from the ci tier of `make test` on commit 8378b67, whose
logic and tests are those of this revision, and each figure measured on
another commit names it.
Latency is counted from the last beat of a message on `s_msg` to
`m_bbo_tvalid` of its record, with the outputs ready.

| figure | target | measured | make target |
|---|---|---|---|
| (a) 200,000 messages uniform over 2,048 instruments, one every two cycles | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high mark 0 | `make test` (`rate_uniform_latency`) |
| (a) the same with 60% on one instrument bound to an engine | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high mark 0 | `make test` (`rate_hot_latency`) |
| (a) one instrument taking every message, cold and on an engine | no backpressure | `s_msg_tready` low in 0 cycles | `make test` (`one_inst_rate`, `one_inst_rate_hot`) |
| (b) hot latency, the 60% of `rate_hot_latency` on the engine | at most 14 cycles | mean 13.00, worst 13 (10,205 records) | `make test` (`rate_hot_latency`) |
| (b) cold latency, uniform traffic | at most 24 cycles | mean 13.00, worst 13 (42,296 records) | `make test` (`rate_uniform_latency`) |
| (b) hot and cold latency with refills kept open | at most 14 and 24 cycles | hot worst 13 (10,362 records), cold worst 14 (25,154 records) | `make test` (`rate_rescan_latency`) |
| (b) hot and cold issues in alternate cycles from a backlog, with refills open | at most 14 and 24 cycles | hot worst 13 (12,307 records), cold worst 14 (12,334 records), 36 FILL records | `make test` (`hot_cold_interleave`) |
| (b) either path with nothing ahead | at most 14 and 24 cycles | 13 and 13 | `make test` (`latency_hot`, `latency_cold`) |
| (b) during migrations, records outside the holds | at most 14 and 24 cycles | hot worst 14 (588 records), cold worst 16 (12,602 records) at 100 migrations in each mix, and `migr_rated_mix` hot worst 13 (1,224 records), cold worst 17 (1,760 records) | `make test` (`migr_target`, `migr_rated_mix`) |
| (b) 80% of the messages on one of eight instruments, which moves at every marker, markers 0 to 300 cycles apart, records of the other seven taken after each marker's quiet point (marker acted, MIGR_STATUS idle, FIFO_LEVEL 0), apart from those of an instrument with an earlier message still without its `m_depth` record and those held before C2 behind a full issue queue (Verification plan, Testbench) | at most 14 and 24 cycles | cold worst 22 (259 records) in `pick_share_80` seed 1; engine worst 14 (18 records) and cold worst 21 (152 records) in `pick_share_80_hot` seed 1, instrument 1 on an engine, and seeds 51 and 53 and 6, 36 and 53 of the two tests pass too | `make test` (`pick_share_80`, `pick_share_80_hot`) |
| (a), (b) 24,000 MODIFYs of one order every two cycles, one order-table bank, behind a CLEAR of another instrument or with its refill scan open | no backpressure, at most 14 and 24 cycles | `s_msg_tready` low in 0 cycles, worst 13 on either path, walk or scan open in 715 of 715 and 716 of 718 status reads | `make test` (`bank_run_clear`, `bank_run_clear_hot`, `bank_run_rescan`) |
| APPLY of two binds with `m_depth_tready` low and the input FIFO full | DIR_STATUS.BUSY low within 200 cycles | low 26 and 28 cycles after the command, both migrations ended | `make test` (`apply_depth_stall`) |
| APPLY of two binds with `m_depth_tready` low for 600 cycles and messages of both moving instruments past the FIFO | DIR_STATUS.BUSY low within 200 cycles, the credit waits of those messages left out | BUSY high when `m_depth_tready` rose, low 37 cycles after, both migrations ended | `make test` (`apply_credit_wait`) |
| (c) at CI length, uniform and 60% hot | each migration within 4,096 cycles, no model mismatch, input stall at most 32 | 201 migrations at 71 markers, worst duration 76 cycles, budget 17, `s_msg_tready` low in 0 cycles, every window drained | `make test` (`migr_target`) |
| (c) at full length, 1,000 migrations in each mix | the same, and target (b) outside the holds | 1,000 migrations at 350 markers uniform and 1,002 at 351 markers in the 60% mix, worst duration 86 cycles, budget 18, `s_msg_tready` low in 0 cycles, every window drained, cold worst 23 (44,037 records) and hot worst 14 (5,788 records) | `make test-migr` |
| (c) 40 instruments, an engine's instrument with 60% of the messages moved to the cold path at every eighth marker while other engines are released and bound | budget at most 32, each migration within 4,096 cycles, no backpressure | 301 migrations at 94 markers, budget 18, length 85, `s_msg_tready` low in 0 cycles, and 1,002 migrations at 326 markers in the regress line, budget 21, length 104 | `make test` (`migr_drain_budget`), `make regress` |
| migration of an instrument taking 100% of the messages, markers back to back | input stall at most 32 cycles per migration | at most 15 cycles of input stall per migration (450 cycles of low `s_msg_tready` over 102), budget 17, length 66, FIFO full from the 73rd | `make test` (`migr_share_100`) |
| the same at 90%, 80% and 60% | the same | input stall 0, budget 18, 20 and 17, length 66, 65 and 42 | `make test` (`migr_share_90`, `_80`, `_60`) |
| 16 instruments with CLEARs and snapshots at the rated input, one to three hot requests flipped per marker | the same | 777 migrations at 380 markers, `s_msg_tready` low in 0 cycles, budget at most 20, length at most 51 | `make test` (`migr_rated_mix`) |
| markers behind the FIFO backlog of a CLEAR or SNAP_BEGIN waiting for its incarnations, rated input, outputs ready | budget at most 32, input stall at most 32 apart from the waits | budget at most 20 (cold) and 25 (hot), length at most 79 and 73, 33 migrations started with a backlog, every low `s_msg_tready` cycle in a CLEAR wait | `make test` (`migr_snap_backlog`, `migr_snap_backlog_hot`) |
| a marker behind a backlog of the moving instrument in the issue queue and check stages | the same | input stall 0, budget 19, length 67 | `make test` (`migr_queue_backlog`) |
| EPOCH markers and ADDs of no instrument (fields naming the moving instrument in their low bits, or random) right behind the marker that moves it, `m_depth` stalled | budget at most 32 | budget 10, length 14 in every round of the six lines | `make test` (`migr_no_inst`) |
| (d) 65,536 live orders with IDs built to collide under the hash with its key at zero, random key | within Theorem 1's bound, 2.48 CAM entries expected at h = 4, d = 16 | mean CAM occupancy 0.000 over 977 polls, CAM_HWM 0, no TABLE_FULL | `make test` (`cam_theorem`) |
| (d) the same IDs with the key at zero | must overflow | CAM_HWM 256, 10,330 TABLE_FULL | `make test` (`cam_theorem_zero`) |
| rescan lap at the `rate_rescan_latency` traffic | the rebuild runs in spare cycles, every scan ends | 3 scans timed, mean 100,294, worst 102,514 cycles, hot worst 13 and cold worst 14 meanwhile | `make test` (`rate_rescan_latency`) |
| gap, then snapshots of the 128 instruments of its channel | no wait for table space | `s_msg_tready` low in 0 cycles | `make test` (`purge_burst`) |
| line and branch coverage of `rtl/`, every unit | at least 90% | 611 of 613 lines (99.7%), 1,059 of 1,070 branches (99.0%), every unit at 92.9% or more, 59 of 59 cover points, on commit 3992924 | `make ci` (`make coverage`) |
| proofs at the formal size | every proof decided | 16 of 16 pass on commit 8378b67, the longest `hot_level` with 90 s of CPU | `make formal` |
| mutant table, 30 lines | every line killed or proved, at most two waived | 28 killed, 1 proved (m11), 1 waived (m08), 0 survived, on commit 3992924 | `make ci` (`ci-mutants`) |
| `.ci/run` on eight cores | aim 30 minutes | 2,022 s (34 minutes) on commit 3992924, passed, beside `make synth-pnr` (aim missed on the shared machine) | `.ci/run` |
| `.ci/run` pinned to two cores | at most 100 minutes | 6,764 s (113 minutes) on commit 96f9fdf, passed, with layout, synthesis and test runs on the other six cores (missed, Known issues) | `taskset -c 0,1 .ci/run` |
| regress tier and unit benches in every configuration (outside CI) | every test passes | the 28 regress lines pass on commit 8378b67, whose logic and tests are those of this revision, beside the ci lines of the same tests; every regress line of the unit benches passes on commit 8378b67 | `make regress` |
| protocol models | no error, every variant ends with its counterexample | migration, migration_pipe and rescan pass (3,257,068, 3,433,573 and 1,033,056 states), 11 of 11 variants (model files of this revision) | `make model` |
| synthesis of the layout configuration, linked, slow corner before placement | no negative slack | +172.0 ps, TNS 0, 1,095,013 cells, 403 macros on commit 8378b67 | `make synth-pnr` |
| synthesis at full size, linked, slow corner before placement | no negative slack | +123.0 ps, TNS 0, 3,412,104 cells, 3,197 macros on commit 8378b67 | `make synth` |
| layout | every net routed, no DRC, no negative slack at WC and BC | 9 of 11 units clean at both corners: ob_migr, ob_csr, ob_rebuild, ob_ingress and ob_pub, and the reduced ob_idir, ob_rescan, ob_cold and hot engine (worst setup at WC +29.8 ps in ob_rescan, worst hold at BC +0.0 ps in ob_rescan and +2.9 ps in ob_ingress). The reduced ob_hzd misses setup at WC by 25.5 ps on commit 8378b67, and the reduced ob_otab has no finished layout (missed, Known issues) | `make pnr` |
| gate-level run of the formal-size netlist from X | passes, control outputs known | passes with the record log of the RTL run, 254,534 cells and 15 macros, outputs known from cycle 2 of 10 reset cycles (commit 566ed2e) | `make gls` |

The per-unit coverage of that run, the proofs and the mutant table are in
the Verification plan, and the synthesis and layout figures per unit in the
Implementation notes.

## Known issues

Each line is a missed target, a check not run or not decided, or a weakness
found by a run or by reasoning, with its reason.

- `.ci/run` pinned to two cores took 6,764 s on commit 96f9fdf, over the 100-minute limit. The ci tier in its coverage build took 9,011 s of CPU and the mutant runs 2,290 s. The run shared the machine with layout, synthesis and test runs on the other six cores, so it was not measured alone.
- The full size is timed by `make synth` before placement only, on data pins and without the reset nets, so its wire loads and clock tree are not timed. Its worst path (+123.0 ps, 46 levels) runs from `cam_rd_row` of ob_rescan through the CAM read of ob_otab to the collect queue, the worst through the issue pick (+168.3 ps, 39 levels) from `park_inst` of ob_migr through the pick of ob_hzd to the enable registers of the bucket macros of ob_otab, and the OpenSTA link needs 12.9 GB.
- `make pnr` is not complete. Nine of the eleven units are laid out clean at both corners (Implementation notes, Layout results). The reduced ob_hzd, laid out twice on the RTL of the last revisions of the issue pick, misses setup at WC by 25.5 ps on commit 8378b67 (TNS -205.4 ps) and by 26.0 ps after global routing on 566ed2e. Every failing endpoint is a bit of the order ID field of `iss_next_op`, on paths from the C2 instrument through the pick that carry both port delays, and ob_otab reads none of those bits. The bits it reads have +12.8 ps or more, so a port that carries only the lookup fields is the next step. The reduced ob_otab is not laid out either. It stops in hold repair after global routing (-387.6 ps at a data input of a bucket macro), because its clock tree reaches the bucket macros 587 ps and the flops that write them up to 954 ps after the edge at WC, and a run at 50% utilization did not pass global routing. With its clock sinks clustered at 20 um, as in ob_pub, 1,270 endpoints still missed hold after global routing, the worst by 297.4 ps, and that run was stopped in the hold repair. The detailed routers of the reduced ob_cold and ob_hzd peak at 18.7 and 13.8 GB, so those steps need the 24 GB machine nearly to themselves.
- Target (b) is met by every record outside the migration classes in the ci and regress tiers, but it is not derived for every input at the rated rate. The issue pick serves prompt messages first, and a prompt message can still lose more than its margin behind a queued message that has waited 25 cycles, behind the copy or a replay after the engine guard has held it twice, behind the budget work of a migration once the cold guard has let two prompt cold messages go ahead of it, and behind other prompt messages and entry 0 that between them take every frame or every read it can use (Issue frames, design review R78 to R80). Prompt cold messages and the budget work of one row bank can between them need more frames than the bank has, and the guard then gives the frames to the budget work.
- The budget of 32 issue cycles per migration is not derived for every input that the Migration section covers. The issue pick serves the queued messages of the moving instrument, its copy and its first replay ahead of other queued work, which bounds what the engine guard (8 cycles) and the prompt cold messages near their limit cost the moving instrument (4 cycles in the two frames of `COLD_GUARD`) over the 16 of the copy and its hold, but not what due engine messages, queued messages at their hard limit, the operation of the frame before, and queued messages that have waited 15 cycles while the queue has no slack for them can cost (Migration, design review R73).
- Walk visits and scan reads take only issue frames that messages leave, so a run of messages that takes every read of one order-table bank, as messages of that bank two cycles apart do, holds the walk and any scan of that bank for as long as it lasts (Latency and rate). A CLEAR or SNAP_BEGIN that needs an incarnation the walk has not released waits with it, and the FIFO fills behind it. `bank_run_clear` and `bank_run_rescan` run such a run and need no release.
- A fill of an instrument whose messages leave it no spare frame takes one after 64 cycles only from messages that lose nothing by it, so it waits on while every message that could go is due, reads the order table early or is two frames behind its own instrument or row bank.
- The bounds of the issue pick (30 cycles from C2 to the issue bus and the marked point within 96 cycles of the start, apart from the messages that go first during the drain) are derived by reasoning and not proved, the six frames that prompt messages may take from an old entry 0 are not derived for every input, the copy is bounded at 24 cycles from the start only while no message of i slips, and the marked-point bound is not checked at the top level, because the start of a migration cannot be seen at the ports. The migration pipe model leaves out the rule for an entry that has waited 15 cycles, the lapses of the guards, the cycles a message loses before the issue stage, the backlog mark, the hard limit of an old entry, the prompt cold messages near their limit, the queue entry kept for engine messages, messages that belong to no instrument and the fill that moves queued messages, and it models no directory command.
- ob_hzd and ob_cold hold 832 and 758 lines of logic, past the split at about 600 lines that the house style sets. The checkers reach into both by hierarchical names (ob_hzd_chk, ob_move_chk, ob_copy_chk), so they stay whole until their bindings can change with them.
- Not proved: conservation between the order table and the levels of a whole book (`table_delta` not decided, bounded to 12 steps; `hot_level` is proved for a bound engine only), the rescan over a whole lap (`rescan_track` not decided, bounded to 28 steps) and the wait from C2 to issue (`issue_wait` not decided). These are checked in simulation only (ob_level_chk, ob_scan_sum_chk, ob_wait_chk). Each was tried by k-induction and by abc pdr (Verification plan, Formal proofs).
- `migr_copy` holds at the formal size (one row bank of depth one per instrument) with the side datapaths as free stand-ins, and `purge_walk` holds for ob_rebuild with the dead rule of ob_otab copied into its wrapper and without the CAM. Row addressing in deep banks, the real `way_dead` and the retirement of every entry within a lap are checked in simulation only.
- The retirement bound is stated from C2, not from the `s_msg` handshake, because a FIFO backlog or a drain hold can hold a message before C2 for longer.
- `migr_issue` models C2 after ob_check rather than using its RTL, and its lemmas read internal registers of ob_hzd and ob_migr. The rules of C2 are asserted in simulation by ob_ingress_chk.
- The migration budget and the input bound hold at full size by the models (queue depths of 2 and 4) and by tests, not by proof. `a_stall_bound` (ob_top_chk) checks the budget only for a migration with the input at the rated rate and both outputs ready from its start to its marked point, as the Migration section promises it, so `migr_burst_mix` (one beat per cycle, output stalls) runs with it unchecked.
- The migration tests print and do not check the latency of held records and of records behind a hold, because the specification gives them no bound from the handshake. Their windows open at the marker and close at register answers, so they are wider than the specification's.
- A fill never takes a slot of its own instrument, so an instrument that takes every message gets no refill until its stream pauses (design review R57), and a side queued behind its request waits as long as that stream runs.
- A count pinned at 65,535 and then reduced, the count-overflow arm of the refill array's add and a fill pinned at the level limit are not run by a unit bench or a proof, because they need 65,536 orders at one price.
- `refill_pin_sub` steers a DELETE into a window a few cycles wide between two FILL records, so a change of the fill timing can leave it with no hit.
- The rescan unit bench passes with a planted fault that misses a CAM change in the cycle of the CAM read, so no bench run changes a CAM order of the scanned side in that cycle.
- The top-level build rewrites two files that Verilator 5.052 generates (the engine library wrapper, for coverage and for the exchange on the rising edge). Another Verilator version stops the build.
- The book reset override of the row port copies adds about 800 gate inputs to the `book_rst` net of ob_cold, which is untimed before placement, and the copies rely on `keep` being honoured.
- `m_depth_tdata` and `m_bbo_tdata` are driven through the merge select and the pass-through mux of an empty queue, not straight from a flop, a layout risk. The read address of the BBO table fans out from `s_bbo_rd_instrument` to every table macro, which input ports hide before placement.
- The read-port check accepts any record between the last one presented and the newest message taken, so it cannot check the exact cycle in which a record was queued.
- The reference model takes the fault of a fill when its FILL record leaves `m_depth` and that of a message when the message is taken, so in a race it may disagree on which came first. No test makes that race.
- `FIFO_LEVEL` read while the FIFO fills can show its high mark one below the present count, which the lag rule of the counters allows and `fifo_level()` of the testbench refuses. No test has hit it.
- `migr_held_rejects` and `migr_stale_copy` show only some of their messages between the start and the copy (12 of 120 rejects, 5 of 6 stale changes), because the copy comes within about ten cycles of the marker.
- ob_migr ages an owed move in a 16-bit counter that stops at 65,535 cycles, so older moves are then taken in the order of one marker.
- Where held messages of a migrating instrument and later messages of other instruments compete for one bucket or the CAM, the outcome follows the order in which they reach the table, and the model follows stream order, so only `migr_table_order` checks such a case.
- Where the specification leaves a way to the walk's progress, the model takes it and counts the case, so `cam_hwm` and `cam_theorem` compare the CAM only where no new order shares a bucket with removed orders of another instrument.
- A sub that removes the last order of a kept level with less than the level's quantity deletes the level without an integrity fault. The order table never makes that decision while it agrees with the levels, and no test reaches it.
- BEYOND_OVER and DUP_KEY cannot be raised from `s_msg`, so their tests write the state through a backdoor.
- The specification does not order an overlapping AXI4-Lite read and write or W before AW, so the testbench checks only what the handshake fixes, and the register tests run only on the full configuration.
- The row and side-state RAMs need the macros to hold their read data between reads, an assumption of the wrappers that `make gls` runs only in its model bench.
- `make lint` checks the simulation view. The synthesis view of the RAM wrappers is read only by `make elab`.
- Of the planted-fault table, 73 lines ran on commit 861370a and 70 fired. The lines written since have not run, lines h1, h2 and h8 name the instrument frame rule, the conflict term and the ready of the issue pick as they are written now and have not run on them, and 164 assertions have no planted fault, among them `a_cold_guard` of ob_hzd_chk, `a_iss_unowned_unused` of ob_flow_chk, `a_chk_epoch_unused` of ob_ingress_chk, `a_walk_idle` of ob_hzd_chk, `a_chk_wait` of ob_ingress_chk, `a_book_reset_hold`, `a_quiet_in_hold`, `a_hold_counts`, the `a_stall_bound` of ob_top_chk, `a_engine_lookup` of ob_hzd_chk and `a_command_port` and `a_command_wait` of ob_idir_chk. `a_engine_lookup` fired in a run outside the table with the C1 term of the spare-work rule of ob_hzd removed. `a_level_table` has not been shown to fire on a planted fault.
- The port-delay check of `syn/layout_report.py` catches a delay missing from the SDC but not one removed with `unset_output_delay`.
- Every port delay counts from the clock at one flop of the unit, so a neighbour whose clock arrives earlier or later than the unit's by more than the unit's own skew is not modelled, and the block-level clock tree must bring every unit to the same insertion delay (Implementation notes, Layout).
