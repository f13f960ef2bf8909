Implementation notes
====================

The block is one clock domain at 533 MHz (1,876 ps) on ASAP7, built with the
stock OpenROAD flow from one ``syn/config.mk`` and one SDC
(``syn/ob_top.sdc``). The SDC puts a maximum input and output delay of a
fifth of the period on every port, and a minimum delay of zero, because the
neighbouring blocks share the clock and their outputs can change right after
its edge. The flow runs outside CI.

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

Every unit sits beside neighbours (the feed decoder, the CSR master, the
risk gate and the other units) that hang on the same clock tree, so the
port delays count from the clock rather than from its ideal edge. Each
input and output delay carries ``-reference_pin`` on the clock pin of one
flop of the unit, the first in name order with the RAM macros left out, and
counts from the clock's arrival there. A minimum delay of zero is then a
neighbour register clocked at the same moment as that flop, and the maximum
of 375.2 ps leaves the neighbour a fifth of the period after it. Until
clock tree synthesis the clock is ideal, its arrival at the flop is the
edge itself, and synthesis and placement time the ports as before. After
the tree is built, an input hold path carries only the skew from the
reference flop to the capturing register, and an output path only the skew
from the launching register to the reference flop. A neighbour whose clock
arrives earlier or later than the unit's by more than the unit's own skew
is not modelled, so the block-level tree must bring every unit to the same
insertion delay.

After the flow, ``syn/layout_timing.tcl`` times the final database with the
parasitics that OpenRCX extracted at the slow (WC) and fast (BC) corners and
counts the routed nets and the cells, and ``syn/layout_report.py`` reads that
report, the router's log and its DRC report. It fails on a missing report or
figure, a line it cannot parse, an unrouted net, a DRC violation, or negative
setup or hold slack at either corner. At each corner the worst hold path
between registers is reported, and so are the worst from an input to a
register, from a register to an output and from an input straight through
to an output (start, end, slack and the clock arrival that the port delay
counts from, with the whole path in ``layout_port_hold.rpt``). A negative
one fails the unit. The report also gives the earliest and latest clock
arrival at the sinks of each corner, and it fails on a port delay without a
reference pin, because such a delay counts from the ideal edge.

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

``make synth`` and ``make synth-pnr`` ran whole on commit 8378b67.

.. list-table::
   :header-rows: 1

   * - figure
     - ``make synth`` (8378b67)
     - ``make synth-pnr`` (8378b67)
   * - standard cells, macros
     - 3,412,104, 3,197
     - 1,095,013, 403
   * - area of cells and macros (um2)
     - 413,666 and 2,577,066
     - 138,074 and 225,652
   * - worst setup slack, total negative slack
     - +123.0 ps, 0 ps
     - +172.0 ps, 0 ps
   * - worst path
     - ``cam_rd_row`` of ob_rescan through the CAM read of ob_otab to
       ``slot_qty_reg`` of the collect queue (46 levels)
     - ``park_inst`` of ob_migr to an enable register of a bucket macro
       group of ob_otab (38 levels)
   * - OpenSTA link
     - 396 s of CPU, 12.9 GB
     - 159 s of CPU, 4.4 GB

The compare of the C2 instrument with the binding table of ob_migr ends in
a register (design review R76). The worst path through the issue pick
starts at ``park_inst`` of ob_migr, whose compare with the C2 instrument
decides whether the operation is parked, and ends at the ``AHEAD`` enable
registers of ob_otab (+168.3 ps, 39 levels).

The worst path that ends in each unit of the full-size link (8378b67):

.. list-table::
   :header-rows: 1

   * - unit
     - worst setup slack (ps)
     - levels
     - path
   * - ob_rescan
     - +123.0
     - 46
     - ``cam_rd_row`` to ``slot_qty_reg`` of the collect queue
   * - ob_otab
     - +168.3
     - 39
     - ``park_inst`` of ob_migr to an enable register of a bucket macro
       group
   * - ob_hzd
     - +261.3
     - 36
     - ``state_reg`` of ob_migr to ``queue_reg``
   * - ob_rebuild
     - +286.9
     - 34
     - ``state_reg`` of ob_migr to ``walk_req_row0``
   * - ob_hot
     - +299.5
     - 33
     - ``index_shift_reg`` of an engine side to ``res_depth``
   * - ob_migr
     - +368.5
     - 32
     - ``state_reg`` to ``bind_inst_reg``
   * - ob_cold
     - +437.8
     - 27
     - ``index_shift_reg`` of the side lane to ``out_chg1``
   * - ob_idir
     - +440.0
     - 30
     - ``park_inst`` of ob_migr to the address of a RAM macro
   * - ob_ingress
     - +488.9
     - 31
     - ``park_inst`` of ob_migr to the prefetch queue of the FIFO
   * - ob_csr
     - +570.9
     - 24
     - ``hot_valid_reg`` of ob_pub to ``rej_count_reg``
   * - ob_pub
     - +1,081.2
     - 5
     - ``m_depth_tready`` to the entry count of the depth queue

At the layout configuration ob_cold alone has +327.3 ps on commit 3506dc1
(``make synth-unit UNIT=ob_cold CFG=pnr``).

ob_hzd alone at full size (``make synth-unit UNIT=ob_hzd CFG=full``) has
+50.2 ps and 52,743 cells on commit 8378b67, on a path of 25 levels from
the input ``copy_req_op`` to the output ``iss_next_op``, which carries the
SDC's input and output delays of 375.2 ps each. In the block the paths into the pick start at registers of
ob_check and ob_migr and end at the ``AHEAD`` registers of ob_otab, where
the full-size link times them whole.

The bucket macros of ob_otab take their enables, write enables and
addresses from port registers replicated per group of macros
(``AHEAD`` of ``ob_ram_1rw``), formed a cycle ahead from the inputs of the
issue register of ob_hzd. The row macros of ob_cold take theirs from one
copy per row slice, formed two cycles ahead of the access from the stages
before the ones that use them. The BBO table of ob_pub is split into banks
of one macro row with write registers of their own.

The full-size parts of ``make synth`` took these resources on commit
8378b67, two parts at a time (``PART_JOBS=2``) with two cores each, on the
machine shared with layout and simulation runs. CPU time is the user and
system time of the part's flow run, ABC included.

.. list-table::
   :header-rows: 1

   * - part
     - CPU time
     - peak memory
     - cells with macros
   * - ob_cold
     - 1,454 s
     - 1.22 GB
     - 467,449
   * - ob_rescan (area script)
     - 1,294 s
     - 1.04 GB
     - 219,345
   * - ob_idir
     - 1,092 s
     - 0.94 GB
     - 280,828
   * - ob_hot_engine
     - 901 s
     - 0.79 GB
     - 202,955
   * - ob_cam (area script)
     - 623 s
     - 1.22 GB
     - 473,358
   * - ob_rebuild
     - 476 s
     - 0.40 GB
     - 105,505
   * - ob_otab
     - 296 s
     - 0.28 GB
     - 77,812
   * - ob_hzd, ob_ingress, ob_hot, ob_migr, ob_csr, ob_pub, ob_top
     - 548 s together
     - 0.50 GB or less
     - 167,304 together

Layout results
--------------

Every run below was made with the port delays of the Layout notes, which
count from the clock at a flop of the unit. The commit is the last one that
changed ``rtl/`` before the run, and the RTL of each unit and of everything
inside it is the same in that commit and in this revision, apart from
comments and white space in ob_ingress, ob_check and the shared
definitions. The ob_ingress run was made on a tree whose ``rtl/`` differs
from that of 888c663 in white space only. Figures come
from ``syn/layout_timing.tcl`` on the final database with the extracted
parasitics. Cells are the standard cells placed, with the buffers, tie cells
and clock buffers that the flow adds and without fill and tap cells.
Internal hold is the worst hold slack between registers and port hold the
worst of the paths into, out of and through the unit. Run time is the sum
of the flow's stages and memory the peak of any stage, on a shared machine,
with four cores for the runs on 646d084, three for those on 888c663 and
later, and two for the others.

.. list-table::
   :header-rows: 1

   * - unit
     - configuration
     - commit
     - cells
     - nets routed, unrouted
     - DRC
     - setup WNS at WC (ps)
     - hold WNS at WC (ps)
     - hold WNS at BC, internal and port (ps)
     - run time, peak memory
     - make target
   * - ob_migr
     - layout
     - 646d084
     - 1,869
     - 1,910, 0
     - 0
     - +606.7
     - +20.5
     - +51.5, +11.4
     - 9 min, 3.6 GB
     - ``make pnr-unit UNIT=ob_migr``
   * - ob_csr
     - layout
     - 646d084
     - 14,877
     - 16,010, 0
     - 0
     - +372.5
     - +18.7
     - +48.4, +7.6
     - 82 min, 5.8 GB
     - ``make pnr-unit UNIT=ob_csr``
   * - ob_rebuild
     - layout
     - 5843497
     - 13,821
     - 13,751, 0
     - 0
     - +474.1
     - +49.1
     - +48.4, +21.7
     - 37 min, 5.1 GB
     - ``make pnr-unit UNIT=ob_rebuild``
   * - ob_ingress
     - layout
     - 888c663
     - 22,651 and 2 macros
     - 23,469, 0
     - 0
     - +161.0
     - +18.9
     - +2.9, +9.6
     - 89 min, 11.1 GB
     - ``make pnr-unit UNIT=ob_ingress``
   * - ob_pub
     - layout
     - 5843497
     - 23,558 and 23 macros
     - 26,228, 0
     - 0
     - +604.9
     - +25.7
     - +10.8, +4.2
     - 76 min, 10.0 GB
     - ``make pnr-unit UNIT=ob_pub``
   * - ob_idir
     - reduced
     - 5843497
     - 21,521 and 6 macros
     - 21,871, 0
     - 0
     - +222.7
     - +32.7
     - +6.7, +13.7
     - 64 min, 9.2 GB
     - ``make pnr-unit UNIT=ob_idir CFG=pnr_reduced``
   * - ob_rescan
     - reduced
     - 646d084
     - 25,621 and 1 macro
     - 26,402, 0
     - 0
     - +29.8
     - +0.0
     - +4.4, +0.0
     - 87 min, 9.6 GB
     - ``make pnr-unit UNIT=ob_rescan CFG=pnr_reduced``
   * - ob_hot_engine
     - reduced
     - 646d084
     - 22,446
     - 23,500, 0
     - 0
     - +287.3
     - +16.8
     - +40.7, +6.4
     - 64 min, 8.7 GB
     - ``make pnr-unit UNIT=ob_hot_engine CFG=pnr_reduced``
   * - ob_hzd
     - reduced
     - 8378b67
     - 37,284
     - 37,829, 0
     - 0
     - -25.5
     - +38.3
     - +34.0, +16.6
     - 156 min, 13.8 GB
     - ``make pnr-unit UNIT=ob_hzd CFG=pnr_reduced``
   * - ob_cold
     - reduced
     - 5843497
     - 36,721 and 72 macros
     - 39,275, 0
     - 0
     - +34.2
     - +16.9
     - +12.1, +8.4
     - 40 min, 18.7 GB
     - ``make pnr-unit UNIT=ob_cold CFG=pnr_reduced``
   * - ob_otab
     - reduced
     - 646d084
     - not counted
     - not routed
     - not reached
     - not reached
     - -387.6 after global routing, before hold repair (worst of both corners)
     - not reached
     - stopped in hold repair after global routing
     - ``make pnr-unit UNIT=ob_otab CFG=pnr_reduced``

Setup slack at BC was above +700 ps and total negative slack 0 in every
finished run. The flow repairs hold 10 ps past zero (``HOLD_SLACK_MARGIN``),
because the extracted parasitics differ from the estimates that the repair
uses. The runs of ob_migr and ob_rescan were made before the margin was
added.

The clock tree of ob_migr reaches its sinks after 100 to 118 ps at WC and 48
to 56 ps at BC, that of ob_rescan after 192 to 222 ps and 110 to 132 ps, and
that of the hot engine after 161 to 194 ps and 94 to 118 ps, with their
reference flops inside those ranges (102, 200 and 176 ps at WC). Clock tree
synthesis found no hold violation in ob_migr and ob_rescan, and in the hot
engine it inserted 158 hold buffers for 118 endpoints. The worst port hold
path of ob_rescan (+0.0 ps at both corners) is a wire from the input
``epoch_cur[9]`` to the output ``fill_req_op[73]`` with no cell on it, and
its worst setup path at WC (+29.8 ps) runs from ``visit_count`` of the
collect stage to ``qty_reg`` of its array. The worst hold path of ob_migr at
BC runs from ``hot_inst[14]`` to ``hot_inst_reg[1][6]`` (+11.4 ps), that of
the hot engine from ``bk_op[72]`` to ``a2_epoch_reg[8]`` (+6.4 ps), and that
of ob_csr from ``rec_type[2]`` to ``acc_type_reg[2]`` (+7.6 ps), where clock
tree synthesis inserted 72 hold buffers for 58 endpoints.

The worst setup path of ob_rebuild at WC runs from the input ``dec_op[22]``
through 14 cells to ``pend_reg[26]`` (+474.1 ps), and its worst hold path at
BC from the input ``book_rst`` to ``cover_reg[0][7]`` (+21.7 ps). Its clock
tree reaches the sinks after 156 to 184 ps at WC, with the reference flop at
166 ps, and no hold buffer was needed.

In ob_ingress the first six rounds of the keyed hash run in I0 and the tick
product stays in carry-save form until C2. Its worst setup path at WC
(+205.6 ps, 19 cells) runs from the input ``st_inc[0]`` through the C1 exit
and the FIFO pop to ``pf_data_reg`` of the prefetch queue. The tick path
from ``dir_rd_entry[103]`` to ``u_check.c2_term3_reg[30]`` has +223.5 ps and
the worst path from ``cfg_hash_key`` (to ``wd_in[204]`` of the bank 0 FIFO
macro) +466.9 ps. The clock tree reaches its sinks after 238 to 308 ps at
WC, with the reference flop at 264 ps. Clock tree synthesis inserted 122
hold buffers for 82 endpoints. The worst hold path at BC runs from the input
``s_msg_tdata[135]`` to ``i0_beat_reg[128]`` (+11.8 ps).

ob_pub is laid out with its register clock sinks clustered at most 20 um
across (``CTS_CLUSTER_DIAMETER``) and with the hold repair after global
routing aiming 20 ps past zero (``syn/grt_hold_margin.tcl``), both set for
this unit alone in ``syn/config.mk``. With the flow's own clustering its
flops got the clock over a spread of 68 ps at BC on placement parasitics,
and the hold repair of clock tree synthesis stopped at its buffer limit
(``RSZ-0060``). With the 20 um clusters the spread is 34 ps, and clock tree
synthesis found 1,388 endpoints with hold violations and inserted 3,420 hold
buffers, within the limit of 4,382. The repair after global routing
inserted 168 more for 149 endpoints. The clock tree reaches the sinks after
194.4 to 323.2 ps at WC and 120.4 to 232.3 ps at BC, with the reference flop
at 280.1 and 171.2 ps. The worst hold path at BC runs from the input
``s_bbo_rd_instrument[2]`` to ``raddr_in[2]`` of a BBO table macro of bank
1 (+4.2 ps), whose clock arrives last of all sinks through a leaf net of
111 fF with a last wire of 108 ps, and the worst between registers from
``g_bank[0].wr_data_reg[191]`` to ``wdata_in[63]`` of a macro of bank 0
(+10.8 ps). With the repair after global routing aiming at +10 ps, the
extracted parasitics left the same two macro inputs 0.9 and 0.3 ps short at
BC. The depth and BBO queue macros are written straight from the input
ports ``res_depth`` and ``res_bbo``, so their hold margin comes from the
hold buffers on those inputs.

In the reduced ob_idir the worst setup path at WC runs from the input
``dir_rd_inst[1]`` through 15 cells to ``addr_in[0]`` of a ``u_ram_a`` macro
(+222.7 ps), and the worst hold path at BC from ``cmd_band_hi_reg[26]`` to a
write data input of the ``u_ram_b`` macro (+6.7 ps). The path from the input
``dir_rd_pending`` straight to the output ``dir_rd_hold`` has +68.3 ps of
hold slack at BC. The clock tree reaches the sinks after 188 to 271 ps at
WC, with the reference flop at 242 ps, and 3 hold buffers were inserted.

The reduced ob_hzd misses setup at WC by 25.5 ps (TNS -205.4 ps). Its 14
failing endpoints are bits 122 to 140 of the output ``iss_next_op``, which
lie in the order ID field, and every path to them starts at the input
``chk_op[23]``, a bit of the C2 instrument, and runs through the issue
pick with no register inside the unit, so it carries the input and the
output delay. ob_otab reads only the table-use, bank, message, kind and
bucket row fields of ``iss_next_op``, and the worst of those bits has
+12.8 ps (``iss_next_op[34]``, a row bit), as OpenSTA on the final
database with the extracted parasitics gives. The run had -0.3 ps after
clock tree synthesis and -8.2 ps after the repair that follows global
routing. The detailed router went from 11,919 violations after its first
iteration to none and peaked at 13.8 GB with three threads. A run on the
RTL of 566ed2e, whose order rule compares whole instrument and bucket
fields, had -26.0 ps after global routing and was stopped in detailed
routing. A run on a tree whose ob_hzd Yosys proves equivalent to that of
888c663, before the last two revisions of the pick, was clean at +5.8 ps.

The reduced ob_cold is placed at a density of 0.40 (``PLACE_DENSITY`` in
``syn/config.mk``). At the flow's 0.60 the placer packed its cells into the
middle of the core at up to 70% locally, while about 40% of the core outside
the macros and their halos held almost no cells, and the detailed router had
12,988 violations after its first iteration, about 9,000 of them on M2
between the cells, and grew to 15.9 GB with two threads. At 0.40 the cells
stay under 48% locally. Clock tree synthesis inserted 2,877 hold buffers for
1,437 endpoints. The repair after global routing aims 20 ps past zero for
this unit, as for ob_pub, because with the 10 ps of the other units the
extracted parasitics left a path from ``unbind_ask_row_reg`` into the write
data of a row macro 1.0 ps short of zero at BC. It inserted 653 hold buffers
for 455 endpoints. The router went from 10,868 violations after its first
iteration to none, with six threads and a peak of 18.7 GB, so the unit needs
the machine to itself for that step. The worst setup path at WC runs from
the input ``bk_info[4]`` to ``push_sub_reg`` of the side lane (+34.2 ps),
and the worst hold path at BC from ``unbind_ask_row_reg[104]`` to a write
data input of a row macro (+12.1 ps). The clock tree reaches the sinks after
219 to 352 ps at WC and 150 to 258 ps at BC, with the reference flop at 309
and 195 ps. The stages up to global routing ran with two cores and the
others with six.

The reduced ob_otab passes the power grid, with its rows cut 3 um from the
macros (``MACRO_ROWS_HALO_Y`` in ``syn/config.mk``), but it has no finished
layout. At 30% utilization its clock tree reached the sinks after 587 to
954 ps at WC, with the bucket macro clock pins at the early end and the
flops that write them at the late one. Clock tree synthesis inserted 1,457
hold buffers for 610 endpoints. After global routing 1,064 endpoints missed
hold, the worst by 387.6 ps at a data input of a bucket macro of bank 0, and
the hold repair had closed 24 ps of it with 709 buffers when the run was
stopped. At 50% utilization the tree reached the sinks after 508 to 713 ps,
but global routing stopped with 2,950 overflows (``GRT-0116``), most of them
on M6 and M4 around the macros, so the configuration stays at 30%. A third
run at 30% with the clock sinks clustered at most 20 um across, as in
ob_pub (``CTS_CLUSTER_DIAMETER=20`` on the command line, not in
``syn/config.mk``), still had a skew of 299 ps at WC between a flop
(893 ps) and a bucket macro (590 ps). Clock tree synthesis inserted 3,365 hold buffers for 1,317
endpoints, global routing finished without overflow, and after it 1,270
endpoints missed hold, the worst by 297.4 ps at a data input of a bucket
macro of bank 0. That run was stopped in the hold repair after global
routing.

Gate-level results
------------------

``make gls`` on commit 566ed2e passed: the macro models against the
wrappers, the RTL run and the netlist run, each with 14 ``m_depth`` and 10
``m_bbo`` records and 2 read answers in 423 cycles, and the record log of
the netlist run is the same as that of the RTL run. The netlist has 254,534
standard cells and 15 macros, and its worst setup slack before placement is
+294.0 ps, from ``visit_count`` to the refill array of the collect queue of
ob_rescan (32 levels). Every control output is known from cycle 2 of the 10
reset cycles.
