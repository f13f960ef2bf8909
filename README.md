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
UNIT=m [CFG=pnr_reduced]` run one unit alone.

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

## Known issues
