Implementation notes
====================

The block is one clock domain at 533 MHz (1,876 ps) on ASAP7, built with the
stock OpenROAD flow from one ``syn/config.mk`` and one SDC
(``syn/ob_top.sdc``). The SDC puts an input and output delay of a fifth of
the period on every port. The flow runs outside CI.

Configurations
--------------

The configuration is chosen at build time by a define.

.. list-table::
   :header-rows: 1

   * - define
     - instruments
     - engines
     - levels (published)
     - buckets x ways
     - CAM
     - use
   * - none
     - 2,048
     - 8
     - 64 (32)
     - 16,384 x 16
     - 256
     - product, top-level tests, ``make synth``
   * - ``OB_CFG_PNR``
     - 256
     - 2
     - 64 (32)
     - 1,024 x 16
     - 16
     - layout configuration, ``make synth-pnr``, ``make pnr``
   * - ``OB_CFG_PNR`` and ``OB_CFG_PNR_REDUCED``
     - 128
     - 2
     - 4 (2)
     - 1,024 x 4
     - 8
     - layout of the units past 40,000 cells (``CFG=pnr_reduced``)
   * - ``OB_CFG_FORMAL``
     - 2
     - 2
     - 4 (2)
     - 4 x 4
     - 2
     - proofs, unit benches, ``make gls``

The layout configuration scales the CAM and the lap table of the purge state
with the bucket count. The reduced size also cuts the replay queue to 8 and
the row banks to one, because sixteen banks of four levels would be 20 bits
wide and map onto flops.

RAMs
----

Every RAM sits behind ``ob_ram_1rw`` or ``ob_ram_1r1w``. Arrays over 4,096
bits map onto the PDK's fakeram7 and fakeregfile macros through the tile
modules, and smaller ones stay in flops. The row and side-state RAMs are
read ahead of their use, so a macro must hold its read data between reads.
The wrappers assume that the macros do. The PDK's Verilog models drive X
instead, so the gate-level check simulates its own models, which hold it.

Synthesis in parts
------------------

slang gives every instance a module of its own, so one run of ob_top would
map each hot engine again. ``make synth`` and ``make synth-pnr`` therefore
synthesize the block in parts: every unit of ob_top alone, the engine once
below ob_hot, the CAM once below ob_otab, and ob_top itself with its units
as black boxes. OpenSTA links the part netlists into the whole block and
times it as one design at the slow corner before placement, on data pins,
so paths between units are timed as in a single run. The report fails if a
black box is left after the link. Paths from the reset ports are left out,
because a reset is one unbuffered net to every flop until placement. ABC
maps every part against the clock period alone. Parts take the flow's speed
script, except ob_rescan and the full-size CAM, which take its area script,
because the speed script did not finish on them. With ``RESUME=1`` a
finished part whose RTL commit matches is kept.

``make synth-unit UNIT=m CFG=full|pnr|pnr_reduced|formal`` synthesizes one
module alone with the SDC's port delay on every port, so a path that crosses
the module is timed there only in part.

Layout
------

``make pnr`` lays out the layout configuration unit by unit, because its
netlist is far above the 40,000 cells that one layout run can take on a
24 GB machine. Each unit goes alone through the flow, with the SDC's delays
on all of its ports. A unit under 40,000 cells is laid out at the layout
configuration (ob_migr, ob_csr, ob_rebuild, ob_pub, ob_ingress with ob_check
inside it) and a larger one at the reduced size (ob_idir, ob_hzd, ob_otab,
ob_rescan, ob_cold, and one hot engine for ob_hot, whose engines are alike).
``make pnr-unit UNIT=m [CFG=pnr_reduced]`` lays out one unit.

After the flow, ``syn/layout_timing.tcl`` times the final database with the
parasitics that OpenRCX extracted at the slow (WC) and fast (BC) corners and
counts the routed nets and the cells, and ``syn/layout_report.py`` reads that
report, the router's log and its DRC report. It fails on a missing report or
figure, a line it cannot parse, an unrouted net, a DRC violation, or negative
setup or hold slack at either corner.

A path between two units is timed in a unit run only up to the port delay of
its unit, so the layout runs do not time the sum across units. The whole
layout configuration is timed together only before placement, by ``make
synth-pnr``. At the reduced size, logic whose depth grows with the cut
defines (the per-instrument muxes of ob_idir and ob_hzd, the bucket images
of ob_otab, the level arrays of the engines and ob_cold) is timed at its
real size only before placement.

Gate-level check
----------------

``make gls`` synthesizes the whole block in the formal configuration in one
hierarchical run and simulates its netlist in Icarus Verilog with the RVT
cell models of the platform. Nothing in the netlist is initialized, so every
flop starts at X. The output queues map onto ``fakeregfile_32x46`` macros,
and ``dv/gls/ob_gls_macros.v`` models them: they hold their read data until
the next read, read X from a word never written, and corrupt the array on an
unknown enable or address.

The directed test (``dv/gls/ob_gls_tb.sv``) holds reset for 10 cycles,
commits one cold and one hot instrument, and sends 14 messages (adds,
executes, deletes, a crossed book, three rejects, and an engine's adds,
cancel and delete) with the outputs ready two cycles of three. It compares
every record field by field with values worked out from the interface
specification, reads the BBO read port and the counters, and requires every
control output (valids, readies, ``tlast``, ``irq``) to be 0 or 1 from the
tenth reset cycle on. The same test runs first on the RTL, and the macro
models first run against the synthesis view of the RAM wrappers
(``dv/gls/ob_gls_ram_tb.sv``).

Synthesis results
-----------------

``make synth-pnr`` last ran whole on the RTL of commit d47271d, before the
publisher, issue-pick, refill-array and cold-row changes. ``make synth``
has not been linked whole: on commit 7cf45bf every full-size part
finished, and the OpenSTA link was stopped at 11.5 GB before its report
(README, Known issues). The
full size is therefore given by its parts, each timed alone with the SDC's
port delay on every port, so a path that crosses a unit is timed only in
part.

.. list-table::
   :header-rows: 1

   * - figure
     - ``make synth-pnr`` (d47271d)
   * - standard cells, macros
     - 1,064,241, 403
   * - area of cells and macros (um2)
     - 133,917 and 225,652
   * - worst setup slack, total negative slack
     - +232.8 ps, 0 ps
   * - worst path
     - ``visit_count_reg`` of the collect queue to the count registers of the
       refill array (39 levels)
   * - Yosys CPU time of all parts, OpenSTA link
     - 3,335 s (largest part 0.93 GB), 3.3 minutes and 4.2 GB

Full-size parts, each alone. The worst slack is from ``syn/report.tcl`` on
the part's netlist, and the commit is the last one that changed the unit.

.. list-table::
   :header-rows: 1

   * - part
     - commit
     - cells
     - macros
     - worst setup slack
     - make target
   * - ob_cold
     - 3506dc1
     - 464,825
     - 2,624
     - +386.2 ps (``bk_info`` to the beyond add of the side lane, 22
       levels), row port controls +895.5 ps
     - ``make -C syn part PART=ob_cold PART_CFG=full``
   * - ob_hzd
     - bfdba8f
     - 41,412
     - 0
     - +49.0 ps (``chk_op`` to ``iss_next_valid``, an input-to-output path
       of the unit run with the port delay at both ends, 23 levels)
     - ``make -C syn part PART=ob_hzd PART_CFG=full``
   * - ob_otab with ob_cam
     - b7641ac
     - 550,750
     - 480
     - +498.8 ps (the CAM)
     - ``make -C syn part``, linked by ``syn/report.tcl``
   * - ob_rescan
     - bfdba8f
     - 203,025
     - 0
     - +235.9 ps (``visit_count_reg`` to the change-ready test)
     - ``make -C syn part PART=ob_rescan PART_CFG=full``
   * - ob_ingress
     - 11fc073
     - 23,719
     - 2
     - +8.9 ps (the hash key input port, a register of ob_csr in place,
       to the prefetch queue of the message FIFO, 30 levels)
     - ``make synth-unit UNIT=ob_ingress CFG=full``
   * - ob_csr
     - bfdba8f
     - 17,680
     - 0
     - +498.4 ps
     - ``make -C syn part PART=ob_csr PART_CFG=full``
   * - ob_migr
     - bfdba8f
     - 10,038
     - 0
     - +568.3 ps
     - ``make -C syn part PART=ob_migr PART_CFG=full``
   * - ob_pub
     - ec3279f
     - 39,826
     - 79
     - +852.8 ps
     - ``make synth-unit UNIT=ob_pub CFG=full``
   * - ob_rebuild
     - 15e9af8
     - 105,505
     - 0
     - +785.3 ps
     - ``make synth-unit UNIT=ob_rebuild CFG=full``
   * - ob_hot_engine
     - 15e9af8
     - 201,310
     - 0
     - +245.2 ps
     - ``make synth-unit UNIT=ob_hot_engine CFG=full``

At the layout configuration ob_cold alone has +327.3 ps on commit 3506dc1
(``make synth-unit UNIT=ob_cold CFG=pnr``).

The bucket macros of ob_otab take their enables, write enables and
addresses from port registers replicated per group of macros
(``AHEAD`` of ``ob_ram_1rw``), formed a cycle ahead from the inputs of the
issue register of ob_hzd. The row macros of ob_cold take theirs from one
copy per row slice, formed two cycles ahead of the access from the stages
before the ones that use them. The BBO table of ob_pub is split into banks
of one macro row with write registers of their own.

The full-size parts of commit 7cf45bf that finished for the link took
these resources (``make -C syn part``, two cores each, on a loaded machine):

.. list-table::
   :header-rows: 1

   * - part
     - Yosys CPU time
     - peak memory
     - cells with macros
   * - ob_cold
     - 1,905 s
     - 1.18 GB
     - 465,652
   * - ob_rescan (area script)
     - 1,682 s
     - 1.03 GB
     - 219,345
   * - ob_hot_engine
     - 1,258 s
     - 0.76 GB
     - 202,955
   * - ob_cam (area script)
     - 880 s
     - 1.16 GB
     - 473,358
   * - ob_rebuild
     - 647 s
     - 0.38 GB
     - 105,505
   * - ob_otab
     - 575 s
     - 0.27 GB
     - 77,873
   * - ob_hzd, ob_ingress, ob_hot, ob_migr, ob_csr, ob_pub, ob_top
     - 737 s together
     - 0.48 GB or less
     - 155,000 together

Layout results
--------------

Figures come from ``syn/layout_timing.tcl`` on the final database with the
extracted parasitics. Cells are the standard cells placed, with the buffers,
tie cells and clock buffers that the flow adds and without fill and tap
cells. No other unit of ``make pnr`` has finished a layout (README, Known
issues).

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - cells
     - utilization
     - nets routed, unrouted
     - DRC
     - setup WNS at WC and BC (ps)
     - hold WNS at WC and BC (ps)
     - make target
   * - ob_migr
     - d8aeac1
     - 1,449
     - 30.2%
     - 1,459, 0
     - 0
     - +700.2, +930.8
     - +98.6, +50.7
     - ``make pnr-unit UNIT=ob_migr``
   * - ob_csr
     - d2083fc
     - 14,649
     - 32.3%
     - 15,781, 0
     - 0
     - +478.0, +1,019.9
     - +96.6, +48.2
     - ``make pnr-unit UNIT=ob_csr``
   * - ob_rebuild
     - e305060
     - 13,821
     - 29.5%
     - 13,751, 0
     - 0
     - +546.3, +1,083.2
     - +99.7, +48.4
     - ``make pnr-unit UNIT=ob_rebuild``

Total negative slack was 0 in every run. ``syn/layout_report.py`` also fails
on a port without an SDC delay or a register without a clock, and reports
the count of unconstrained endpoints without failing on it.

Gate-level results
------------------

``make gls`` on commit 15e9af8 passed: the macro models against the
wrappers (14 arrays), the RTL run and the netlist run, each with 14
``m_depth`` and 10 ``m_bbo`` records and 2 read answers in 423 cycles. The
netlist has 243,433 standard cells and 15 macros, and its worst setup slack
before placement is +127.2 ps. Every control output is known from cycle 2 of
the 10 reset cycles.
