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
  are copied, and are replayed in order on the new path. MIGR_STATUS,
  MIGR_COUNT and MIGR_WORST give the status and the worst duration and
  stall.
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

The test command is `make ci`, which runs the lint, elaboration, unit-bench
and top-level targets side by side. `.ci/run` calls it on a clean clone.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation view of the full, pnr and formal builds |
| `make elab` | Yosys reads the whole design with the RAM macros as black boxes and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit benches of ob_otab (with ob_rebuild), ob_side, ob_cold, ob_hot, ob_migr, ob_pub and ob_rescan, then the top-level tests of `dv/tb/tests.txt` with every bound checker, one simulation per core |
| `make test-migr` | target (c) at full length, 1,000 migrations in each traffic mix (outside CI) |
| `make model` | the Murphi models of migration and of the rebuild rescan with rumur, each under five minutes (outside CI) |
| `make synth` | stock OpenROAD-flow synthesis of the full configuration for ASAP7 and an OpenSTA report (outside CI) |
| `make synth-pnr` | the same for the layout configuration (outside CI) |
| `make synth-hot` | the same for one hot engine (`ob_hot_engine`) of the layout configuration alone (outside CI) |
| `make synth-unit UNIT=m CFG=full\|pnr` | the same for one module alone at the chosen size (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, a C++ compiler, and for
synthesis OpenROAD-flow-scripts in `$FLOW_HOME` with its ASAP7 platform.

## Configurations

The configuration is chosen at build time by a define, and one `syn/config.mk`
and one SDC (`syn/ob_top.sdc`) serve both synthesized configurations.

| define | instruments | levels | buckets | CAM | lap table | use |
|---|---|---|---|---|---|---|
| none | 2,048 | 64 | 16,384 x 16 | 256 | 16 | product, `make synth`, top-level tests |
| `OB_CFG_PNR` | 256 | 64 | 1,024 x 16 | 16 | 8 | layout (two hot engines), `make synth-pnr` |
| `OB_CFG_FORMAL` | 2 | 4 | 4 x 4 | 2 | 2 | proofs and unit benches |

The pnr configuration scales the CAM and the lap table of the purge state
with the bucket count. `make pnr` is not provided yet. The synthesized pnr configuration is
already far above the 40,000 cells that one layout run can take (below), so
layout will run unit by unit at reduced sizes from the same config and SDC.

RAM arrays over 4,096 bits are mapped onto the PDK's fakeram7 and
fakeregfile macros by the wrappers `ob_ram_1rw` and `ob_ram_1r1w`. Smaller
arrays stay in flops.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| sustained rate, 200,000 messages uniform over 2,048 instruments, one every two cycles | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high-water mark 0 in each half | `make test` (`rate_uniform`) |
| sustained rate, 60% of 200,000 messages on one instrument bound to an engine, the rest uniform | no backpressure | `s_msg_tready` low in 0 cycles, FIFO high-water mark 0 in each half | `make test` (`rate_hot`) |
| one instrument taking every message, 20,000 messages, buckets in alternating banks | no backpressure | `s_msg_tready` low in 0 cycles on the cold path and on an engine | `make test` (`one_inst_rate`, `one_inst_rate_hot`) |
| cold path, last beat to `m_bbo_tvalid`, 200,000 uniform messages | at most 24 cycles | mean 14.55, 99th percentile 15, worst 15 cycles | `make test` (`rate_uniform_latency`) |
| cold path, the 40% of `rate_hot` not on the engine | at most 24 cycles | mean 14.59, 99th percentile 16, worst 16 cycles | `make test` (`rate_hot_latency`) |
| hot path, last beat to `m_bbo_tvalid`, the 60% of `rate_hot` on the engine | at most 14 cycles | mean 13.65, 99th percentile 14, worst 14 cycles | `make test` (`rate_hot_latency`) |
| hot and cold path, 20,000 messages | at most 14 and 24 cycles | worst 13 hot, 14 cold | `make test` (`latency_hot`, `latency_cold`) |
| standard cells and macros, layout configuration with its two engines | | 877,626 cells, 401 macros (224,964 um2) | `make synth-pnr` |
| worst setup slack, layout configuration, slow corner, before placement | 0 ps or more | -160.9 ps (TNS -157,529 ps), from the tick product of C2 through the issue pick to the walk cursor | `make synth-pnr` |
| worst setup slack of the engines within the layout configuration | 0 ps or more | +155.3 ps (`insert_reg` of the ask lane to `res_bbo_valid`) | `make synth-pnr` |
| worst setup slack of the cold side datapath within the layout configuration | 0 ps or more | +378.4 ps | `make synth-pnr` |
| standard cells and slack, full configuration | | not measured, ABC ran 23 minutes on the 256-entry CAM alone without finishing | `make synth-unit UNIT=ob_cam CFG=full AREA=0` |
| purge burst, a gap and then snapshots of the 128 instruments of its channel | no wait for table space | `s_msg_tready` low in 0 cycles, 4,353 messages in 8,761 cycles, worst latency 15 cycles | `make test` (`purge_burst`) |
| gap recovery | no wait for table space | input stall 0 cycles | `make test` (`gap_recovery`) |
| target (c) at CI length: 201 migrations at 77 EPOCH markers on random instruments, uniform and 60%-hot mixes at one message every two cycles | each done within 4,096 cycles, each stall at most 32 cycles, no mismatch | worst duration 85 cycles, worst stall 0 cycles, `s_msg_tready` low in 0 cycles, no mismatch | `make test` (`migr_target`) |
| target (c) at full length, 1,000 migrations in each mix | as above | not run | `make test-migr` |
| target (d): 65,536 live orders with IDs that collide under the hash with its key at zero, random key | within Theorem 1's bound, (eh/d)^d e^-h = 3.789e-5 at h = 4, d = 16, so 2.48 entries expected | mean CAM occupancy 0.000 over 979 polls, CAM_HWM 0, no TABLE_FULL | `make test` (`cam_theorem`) |
| the same IDs with the key at zero | must overflow | CAM_HWM 256, mean occupancy 256, 10,330 TABLE_FULL rejects | `make test` (`cam_theorem_zero`) |
| lint of the full configuration, Verilator part | | 62 s of CPU time | `make lint-full` |

Every synthesis figure comes from the stock flow with the SDC of the block,
timed by OpenSTA at the slow corner on data pins before placement, with paths
from the reset ports left out. `make synth-pnr` was run on the RTL as it
stood before this release's migration, rescan and purge changes, with both
engines in. Its failing endpoints all start at the tick product registers of
C2. This release keeps the tick reject out of the table and row use bits, so
the product no longer reaches the issue pick, but the layout configuration
has not been synthesized again since, and the new rescan, purge and
migration logic has not been synthesized at all.

Cell counts of the layout configuration by unit (`make synth-pnr`,
hierarchical, before this release's migration, rescan and purge changes):

| unit | cells | macros |
|---|---|---|
| ob_hot (two engines) | 413,421 | 0 |
| ob_cold | 295,232 | 328 |
| ob_otab | 62,269 | 36 |
| ob_idir | 40,014 | 12 |
| ob_ingress | 23,841 | 2 |
| ob_hzd | 19,475 | 0 |
| ob_pub | 15,196 | 23 |
| ob_csr | 5,613 | 0 |
| ob_rebuild | 1,962 | 0 |
| ob_migr | 600 | 0 |

The layout configuration is far above the 40,000 cells that one layout run
can take, so layout must run unit by unit at reduced sizes.

## Known issues

Each line is a test listed as known in `dv/tb/tests.txt` or in a unit
bench's script, a missed target, a feature not yet built, or a weakness
found by a run or by reasoning.

- `rebind` is listed known. It stopped on ob_level_chk a_level_value
  (instrument 1, level 500500 at a quantity of 4,294,967,236 against a live
  sum of 2 x (2^32 - 1)), because the level checker took faults only from
  the cold path and so compared the side that had overflowed on an engine
  once it was back on the cold path. The checker now takes engine faults as
  well, but rebind has not been run with that checker. With every assertion
  turned off (`+verilator+noassert`) it passes against the reference model.
- The rescan tests (`rescan_*`) and `modify_cross` and `modify_cross_hot`
  fail. With the end-of-test wait at the scan bound of the specification,
  `smoke` passes and the fills of `modify_cross`, `modify_cross_hot`,
  `rescan_basic`, `rescan_hot` and `rescan_modify64` reach the cold result
  bus, where ob_retire_chk a_cold_result_owed stops them, because that
  checker counts messages only and not the records of fills (a short run
  of those six tests after the last full run). The refill is therefore not
  yet shown correct at the top level.
- Target (c) at full length (`make test-migr`) has not been run.
- An instrument that takes every message is a limit that the
  specification states: its replay queue cannot empty while the input has
  no gap, so its migration ends only at gaps (`migr_busy_inst`, first
  half, and `migr_worst`). A FIFO backlog of the migrating instrument can
  hold the check stage for more than 32 cycles. The specification gives the
  bounds for at most 90% of the messages on that instrument, argued from
  the drain rate and run by `migr_busy_inst` at 90%. The 16-entry stall
  bound is argued, not model-checked.
- The hot-engine bench's layout seed 1 is listed known: its stream never
  pins a count or a beyond counter at zero, so a required check class does
  not run.
- A fill that has waited 64 cycles goes ahead of the FIFO head and can move
  a message of its instrument back two cycles, which can take a hot message
  past 14 cycles. Not measured. The lap of a scan is estimated at about
  41,000 cycles at full rate, not measured. Refill entries pin at the field
  limits without an integrity fault.
- The eighth CLEAR of one instrument within about ceil(n/16)+1 walk laps,
  with n instruments pending, holds the input. `clear_older_ops` had
  `s_msg_tready` low 163,770 cycles (longest 32,776). An ADD of another
  instrument sees the dead ways of a cleared instrument that is still
  pending as taken, while the reference model treats them as free. No test
  reaches that case.
- Synthesis (`make synth-pnr`, the second attempt at the layout
  configuration's timing) failed by -160.9 ps, every failing path starting
  at the tick product of C2 and ending at the walk cursor or the issue
  registers. The tick reject has since been kept out of the table and row
  use bits, but the layout configuration has not been synthesized again.
  The migration, rescan and purge logic of this release (among them the
  64-entry refill array, which compares, updates and shifts in one cycle,
  and the park compare of C2) has not been synthesized. The engines meet
  timing in place by +155.3 ps before placement only.
- The full-size synthesis (`make synth`) has not been measured. ABC ran 23
  minutes on the 256-entry CAM alone without finishing. The cells of the
  new purge state at full size are not measured.
- `make pnr` does not exist. The layout configuration is about 877,600
  cells, far past the 40,000 cells that one layout run can take.
- Of the status registers and counters the plan names, the reject counters,
  FIFO_LEVEL, CAM_HWM, BIND e, MIGR_* and RESCAN_* are built. Accepted
  counts by type, live order count, per-channel gap counts, stale count and
  counter clearing rules are not.
- Of the 50 lines of the planted-fault table (`dv/checkers/faults.tsv`,
  `dv/checkers/run_faults.sh --pnr`, outside CI), 16 have been run on this
  RTL in the layout configuration and all fired. The other 34 have not been
  run, 178 assertions have no planted fault yet, and the register-bus hold
  rules cannot be shown because the testbench's register master never holds
  a ready low or overlaps requests. The order-table checker is bound at the
  top level, and has been run there in the full-size tests of `make test`.
- The reference model takes a fill's stale bit at the fill's position, so
  a gap of another instrument between that position and the fill is not
  modelled (`rescan_random` has no gaps), and it accepts a FILL's epoch if
  it was in force anywhere from that position to the present.
- A key found both in a bucket and in the CAM is reported in FAULT and the
  interrupt, but it marks no side faulted, on either path.
- The row and side-state RAMs are read ahead of their use, so a macro must
  hold its read data between reads. The PDK's Verilog model of the fakeram
  macros drives X instead, so the gate-level test of the synthesized netlist
  needs its own macro models. That test has not been run.
- `make lint` checks the simulation view. The synthesis view of the RAM
  wrappers is read only by `make elab`.
- With hot and cold records meeting at the publisher, a hot record waits
  one cycle behind a cold record already held in the one-entry skid.
- The top-level testbench build takes many minutes because Verilator
  processes each of the eight engines on its own, so `.ci/run` takes about
  40 minutes on 8 cores, far above its 10-minute aim. Hierarchical
  verilation of the engine was tried and cut the verilation time, but its
  build has not been completed or tested.
- Coverage, SymbiYosys proofs and the mutant table are not yet in the
  project.
