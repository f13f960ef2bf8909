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
            | directory |   | binding|   | purge table, walk |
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
- Binding of hot requests to engines at APPLY, with both sides of the book
  copied between the cold rows and the engine.
- Level-change records that rebuild the published 32 levels exactly, BBO
  records with stale, crossed, locked and depth-incomplete flags, and a BBO
  read port that returns both sides of one update.
- Stale kept until a clean snapshot after a gap or a DISABLED reject.
- Shadow and active instrument directory switched by epoch markers in the
  stream.
- CLEAR and SNAP_BEGIN in constant time through incarnations and a purge
  table, with a background walk of the order table.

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
| `make test` | unit benches of ob_otab, ob_side, ob_cold, ob_hot, ob_migr and ob_pub, then the top-level tests of `dv/tb/tests.txt` with every bound checker, one simulation per core |
| `make model` | the Murphi models of migration and of the rebuild rescan with rumur, each under five minutes (outside CI) |
| `make synth` | stock OpenROAD-flow synthesis of the full configuration for ASAP7 and an OpenSTA report (outside CI) |
| `make synth-pnr` | the same for the layout configuration (outside CI) |
| `make synth-hot` | the same for one hot engine (`ob_hot_engine`) of the layout configuration alone (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, a C++ compiler, and for
synthesis OpenROAD-flow-scripts in `$FLOW_HOME` with its ASAP7 platform.

## Configurations

The configuration is chosen at build time by a define, and one `syn/config.mk`
and one SDC (`syn/ob_top.sdc`) serve both synthesized configurations.

| define | instruments | levels | buckets | CAM | purge table | use |
|---|---|---|---|---|---|---|
| none | 2,048 | 64 | 16,384 x 16 | 256 | 64 | product, `make synth`, top-level tests |
| `OB_CFG_PNR` | 256 | 64 | 1,024 x 16 | 16 | 8 | layout (two hot engines), `make synth-pnr` |
| `OB_CFG_FORMAL` | 2 | 4 | 4 x 4 | 2 | 2 | proofs and unit benches |

The pnr configuration scales the CAM and the purge table with the bucket
count. `make pnr` is not provided yet. The synthesized pnr configuration is
already far above the 40,000 cells that one layout run can take (below), so
layout will run unit by unit at reduced sizes from the same config and SDC.

RAM arrays over 4,096 bits are mapped onto the PDK's fakeram7 and
fakeregfile macros by the wrappers `ob_ram_1rw` and `ob_ram_1r1w`. Smaller
arrays stay in flops.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| sustained rate, 200,000 messages uniform over 2,048 instruments, one every two cycles | no backpressure | `s_msg_tready` low in 0 cycles | `make test` (`rate_uniform`) |
| sustained rate, 60% of messages on one instrument | no backpressure | `s_msg_tready` low in 0 cycles, with a growing FIFO backlog | `make test` (`rate_hot`) |
| cold path, last beat to `m_bbo_tvalid`, 200,000 uniform messages | at most 24 cycles | mean 15.4, 99th percentile 20, worst 29 cycles | `make test` (`rate_uniform_latency`) |
| cold path, 20,000 messages on 64 instruments | at most 24 cycles | mean 15.4, 99th percentile 20, worst 25 cycles | `make test` (`latency_cold`) |
| hot path | at most 14 cycles | not built | `make test` (`latency_hot`) |
| standard cells, layout configuration, RTL without hot engines | | 320,791 | `make synth-pnr` |
| macros, layout configuration, RTL without hot engines | | 401 (224,964 um2) | `make synth-pnr` |
| worst setup slack, layout configuration, RTL without hot engines, slow corner, before placement | 0 ps or more | -99 ps (three endpoint groups below zero, TNS -496 ps) | `make synth-pnr` |
| standard cells, one hot engine (ob_hot_engine alone, layout configuration) | | 215,235 | `make synth-hot` |
| worst setup slack, one hot engine, slow corner, before placement | 0 ps or more | -239 ps (four endpoint groups below zero, TNS -2,208 ps) | `make synth-hot` |
| standard cells and slack, full configuration, RTL without hot engines | | not measured, ABC did not finish on the 256-entry CAM | `make synth` |

Every synthesis figure comes from the stock flow with the SDC of the block,
timed by OpenSTA at the slow corner on data pins before placement, with paths
from the reset ports left out. The layout and full runs used the top level
with its timing changes (registered row macro enables and addresses,
duplicated forwarding selects, state read from the flops ahead of the late
update) and without hot engines. `make synth-hot` synthesizes one engine
alone, on the engine RTL as written before it was connected into ob_top, so
its book bus arrives at input ports with the SDC's port delay of 375 ps
rather than from the order-table flops.

Cell counts of the layout configuration by unit (`make synth-pnr`,
hierarchical):

| unit | cells | macros |
|---|---|---|
| ob_cold | 174,058 | 328 |
| ob_otab | 59,967 | 36 |
| ob_idir | 32,995 | 12 |
| ob_ingress | 20,546 | 2 |
| ob_hzd | 17,003 | 0 |
| ob_pub | 8,763 | 23 |
| ob_csr | 5,498 | 0 |
| ob_rebuild | 1,958 | 0 |

One side datapath of the cold path (ob_side) is 84,560 cells. One hot engine
(`make synth-hot`) is 215,235 cells: 72,436 at the engine's own level of
hierarchy and about 71,000 in each side lane. The two engines of the layout
configuration therefore add about 430,000 cells.

The full configuration is synthesized unit by unit with the ABC area script.
It has not finished. Coarse synthesis took 26 minutes, and ABC then ran for 13
minutes on the 256-entry CAM (a 163,000-gate network in one module) without
finishing. The speed script ran for 27 minutes on the same module without
finishing.

## Known issues

Each line is a test listed as known in `dv/tb/tests.txt`, a missed target,
a feature not yet built, or a weakness found by a run or by reasoning.

- Hot engines (ob_hot), migration (ob_migr), the rebuild rescan with its
  refill array and FILL records, and the CSR counters beyond the reject
  counters are not built. The hot-request bit of the directory has no effect,
  so `latency_hot` fails against the 14-cycle hot limit.
- The cold-path latency exceeds 24 cycles now and then at the rated input:
  `latency_cold` worst 25 cycles, `rate_uniform_latency` worst 29,
  `rate_hot_latency` worst 597. The mean is about 15 cycles with uniform
  traffic. For the uniform case the cause is
  not yet confirmed. The check stage takes at most one message every two
  cycles, so a short backlog ahead of it cannot drain while the input stays
  at the rated rate, which is the likely source.
- With 60% of the messages on one instrument, the cold path keeps
  `s_msg_tready` high over 200,000 messages (`rate_hot`), but only because the
  FIFO absorbs a backlog that grows through the run. That instrument's
  messages are two or three cycles apart and keep its row bank busy. The plan
  puts such an instrument on a hot engine, which is not built yet.
- Synthesis of the layout configuration found three setup paths over the
  clock before placement (`make synth-pnr`): -1,345 ps from the phase flop to
  the row macro pins, -76 ps from the row forwarding select into the side
  ranker, and -16 ps in the directory state read. All three are changed in
  the RTL (registered macro enables and addresses, duplicated forwarding
  selects, and the state read taken from the flops ahead of the late update),
  and the first and third were measured clean at unit level. The whole
  configuration has not been synthesized again since.
- The full-size synthesis (`make synth`) did not finish within the run time
  available, so no full-size cell count or slack is given.
- `make pnr` does not exist yet, and the layout configuration is about
  305,000 cells, so even one unit (ob_cold at 172,556) is past the 40,000
  cells that one layout run can take.
- The row and side-state RAMs are read in T1 and their data is used in T3,
  so a macro must hold its read data between reads. The PDK's Verilog model
  of the fakeram macros drives X instead, so the gate-level test of the
  synthesized netlist needs its own macro models. That test has not been run.
- `make lint` checks the simulation view. The synthesis view of the RAM
  wrappers is read only by `make elab`.
- The ob_otab checker is bound in the order-table unit bench only, because
  it reaches internal signals.
- Not tested at the top level: a directory commit that meets an EPOCH marker
  at the directory read, DIR_STATUS error 5, and a CLEAR that waits for the
  purge table (`clear_reuse` and `gap_recovery` saw no stall cycle).
- The planted-fault table of the checkers (`dv/checkers/faults.tsv`, run by
  `dv/checkers/run_faults.sh`, outside CI) was last run before the final
  timing and issue-queue changes, when all 23 faults fired their assertion.
  Its old lines still match the current RTL once each, but it has not been
  run again. Several assertions have no planted fault of their own yet, for
  example the read-port instrument check and the result order checks, and
  the stream and CSR hold rules of the masters are obligations of the
  testbench that no RTL fault can show.
- `.ci/run` took 19.5 minutes on a clean clone on a loaded machine, above
  the 10-minute aim. About 9 minutes of it is the Verilator build of the
  full-size top-level testbench.
- Coverage, SymbiYosys proofs, Murphi models and the mutant table are not
  yet in the project.
