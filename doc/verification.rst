Verification plan
=================

The block is checked at three levels. A directed and random top-level
testbench drives the ports of ob_top and compares every output with a
transaction-level reference model. Bound SystemVerilog checkers assert the
rules of every internal interface and the invariants of the book in the same
runs. SymbiYosys proves at the formal size the properties that simulation
reaches least easily, and Murphi models check the migration and rescan
protocols before their RTL (Protocol models). Only the hardest units have a
bench of their own (Unit benches).

Testbench
---------

The testbench (``dv/tb``) is plain SystemVerilog classes and tasks, built
with Verilator. ``tb_top`` holds the design, a feed-handler driver, a risk
gate and the monitors, and each test is one task in ``tb_tests.svh`` or
one of the ``tests_*.svh`` files. The test list ``dv/tb/tests.txt`` gives
every run with its seed, its cycle cap and its tier, and marks a run that
is known to fail with its reason.

* The feed driver sends beats from a queue at a spacing the test sets, with
  bursts, gaps in the channel sequence, reserved types and ``tlast`` low.
* The risk gate drives ``m_bbo_tready`` and ``m_depth_tready`` from the
  test's pattern (always, never, or random on a seeded generator) and polls
  the BBO read port.
* A register master drives ``s_csr`` with the order of AW and W, the gap
  between them and the BREADY and RREADY holds drawn from its own
  generator, so the AXI4-Lite rules are exercised on every run.
* A consumer rebuilds the published 32 levels of every instrument from
  ``m_depth`` alone and compares them with the model's books.

The reference model (``ob_model`` in ``dv/tb/ob_tb_pkg.sv``) is written from
the interface specification with associative arrays keyed by instrument and
order ID. It takes each message in stream order, and predicts the
``m_depth`` record, the ``m_bbo`` record when the best price, size or a flag
changes, the register counters and the integrity faults. The monitors compare
``m_depth`` and ``m_bbo`` record by record, in order per instrument, and
every read-port answer against the set of records that the read-port rule
allows (the last record queued before the request, with the live stale
state ORed in). A FILL record is checked in its place between the records of
its instrument, because its slot follows the walk. Every run ends with final
checks of the books, the counters and the drained state, and a run that
measured nothing for a target it names fails.

Latency is measured from the last beat of a message to ``m_bbo_tvalid`` of
its record. The rate tests check every record against 14 cycles on an
engine and 24 on the cold path. The migration tests (``migr_target``, the
share tests, ``migr_queue_backlog`` and ``migr_rated_mix``) sort each
record into one class before they check it, because the specification
frees the messages held by a migration and the messages behind them from
those limits:

* held, a record of a moving instrument whose message was taken between
  the marker's handshake and the ``MIGR_COUNT`` read that shows its last
  marked point;
* behind, any other record whose message follows the first held message
  in the stream, up to the first later ``FIFO_LEVEL`` read of zero, and any
  record taken while an earlier record of its own instrument in one of
  these classes had not yet been presented, because its message follows
  that one through the issue queue;
* above rate, a record whose message came one cycle after the one before,
  up to the next ``FIFO_LEVEL`` read of zero;
* every other record, checked against the limit of its path.

The pick tests (``pick_share_80`` and its hot twin) count a record only
when its message was taken after the latest marker had acted, ``MIGR_STATUS``
had read idle and ``FIFO_LEVEL`` had read zero. They leave out a record
whose own instrument still had a message taken before that point without
its ``m_depth`` record, and a record whose message reached C2 later than
the five cycles it takes with the FIFO and the check stages empty, because
it then waited behind earlier messages that the issue queue had no room
for. A stage watch at the ports of ob_hzd gives both, and the test fails
when the watch loses its place in the stream or no message reaches C2 in
exactly five cycles.

``migr_drain_budget`` moves an engine's instrument with 60% of the messages
of 40 to the cold path at every eighth marker while other engines are
released and bound, and checks ``MIGR_WORST`` against the budget of 32 and
``a_stall_bound`` at the rated input. ``migr_no_inst`` sends EPOCH markers
and ADDs whose instrument fields name no instrument (the moving one in
their low bits, or random) right behind the marker that moves it, with
``m_depth`` stalled until the last is taken. ``apply_credit_wait`` is the
stall of ``apply_depth_stall`` with messages of the moving instruments past
the FIFO, so BUSY can fall only after ``m_depth_tready`` rises.

The held, behind and above-rate classes are printed and not checked, because
the specification gives them no bound from the handshake. The windows open
at the marker, since the start of a migration cannot be seen at the ports,
and close at register answers that come several cycles after the event, so
both classes are wider than the specification's. The share tests and
``migr_queue_backlog`` check the last class, and at 100% the share test does
not require an engine record in it. ``migr_target`` and ``migr_rated_mix``
check it too.

The input bound of the Migration section leaves out the waits of CLEAR and
SNAP_BEGIN, which cannot be seen at the ports either. ``migr_snap_backlog``
and its hot twin make one CLEAR or SNAP_BEGIN wait at a time, each sent only
after the record of the one before, and take a wait as the cycles from its
handshake to 64 cycles after its record. The markers of a round go in only
once ``FIFO_LEVEL`` shows at least 192 entries behind the waiting message.
Those entries leave the check stages at most one a cycle, and the record of
the waiting message comes within 80 cycles of its release, so no migration
starts inside the window. A wait that ends before the FIFO holds that many
is taken up to its record only, and its marker follows the release. The low ``s_msg_tready`` cycles are then counted
from every ``FIFO_LEVEL`` read of zero taken with no migration running, and
``MIGR_WORST`` is read and cleared only while no migration runs, so no
figure is lost to the clear.

The design starts from random state (``--x-initial unique``), so nothing
relies on an initial value. A cycle watchdog stops a run at its cap, and
that counts as a failure.

Tiers
~~~~~

The ci tier holds every directed test, every target measurement and the
first seed of each random test, and ``make ci`` runs it with the ci tier of
the unit benches (below). The regress tier adds the further seeds, the
full sweeps of the steered rescan races, and ``rate_uniform`` and
``rate_hot``, which are the latency runs without their latency check.
``make regress`` runs both tiers and every bench configuration and seed.
``make test-migr`` runs ``migr_target`` at the full length of target (c),
1,000 migrations in each traffic mix (``MIGR_RUNS``), and fails on its own
log, so the known mark of a test does not hide a failure there. Neither
runs in CI.

Top-level build
~~~~~~~~~~~~~~~

Every test task is inlined into the coroutines of the test process, about 11
MB of C++ in one or two files. Those files compile at ``-O0``, the hot
engine library at ``-O3`` (``ENGINE_OPT``) and every other file at ``-O1``
(``BUILD_OPT``). The runner moves the functions of those files that run
every cycle, among them the calls into the engine library, into a file of
their own at ``BUILD_OPT``. It moves the test-process files to the slow
files of Verilator, so their objects come last in the archive and the linker
keeps the optimized copy of every inline function that they share with the
design and the checkers. The hot engine is verilated once as a library with
its bound checker inside and placed at all eight engines, so verilation does
not grow with the engine count. Every
engine output is a register or an AND of registers, so the runner cuts the
library wrapper that Verilator writes down to one call per rising edge,
which passes the inputs as they stand before the edge. The wrapper as
written calls into the library on both edges and on every input change.
Every Verilator build of one build folder shares one ccache. The
test-process file takes about 4.5 GB to compile, so in ``make ci`` the
coverage build and the mutants' build run one at a time, the coverage build
first, because the top-level tests wait for it.

Unit benches
------------

Seven units have a bench of their own in ``dv/unit``, each with its own
reference and its checkers bound. ``dv/unit/run_units.sh`` runs them side by
side. The ci tier (``make test-unit``, and ``make ci`` through
``ci-mutants``) runs each in the configurations and seeds of the table
below, and ``make regress`` runs every configuration and seed that the
bench script lists.

.. list-table::
   :header-rows: 1

   * - bench
     - unit and reference
     - ci tier
     - regress tier
   * - ``otab``
     - ob_otab with ob_rebuild, against a model of the table that takes the
       operations in stream order, directed and random
     - formal
     - formal configuration with seeds 1 to 3, and the layout configuration
   * - ``side``
     - ob_side against a side model and a published list, and three
       ob_rank variants (combinational, registered at every step, at a mix
       of steps) against a model
     - formal
     - formal and full size
   * - ``cold``
     - ob_cold against a book model and the published lists of a consumer,
       row forwarding and copy ports included
     - formal, seed 1
     - formal and layout configurations, seeds 1 to 3
   * - ``hot``
     - ob_hot against a book model of every engine, loads and unloads
       included
     - formal, seeds 1 and 2
     - formal and layout configurations, seeds 1 and 2
   * - ``migr``
     - ob_migr against an issue-stage model, and a pair of whole blocks in
       the formal configuration that must give the same records, one
       migrating at every marker and one on the cold path
     - formal and pair, seed 1
     - full size, layout and formal configurations and the pair, seeds 1
       to 3
   * - ``pub``
     - ob_pub with its output queues, against records rebuilt from their
       instrument and a per-instrument count
     - layout configuration, seed 1
     - full size and layout configuration, seeds 1 to 3
   * - ``rescan``
     - ob_rescan with its queues and refill array, standing in for the issue
       stage, the order table and both book paths, with ob_scan_sum_chk
     - formal, directed and seed 1
     - the same with seeds 2 and 3

Checkers
--------

The checkers in ``dv/checkers`` (file list ``checkers.f``) are bound into
the design by a bind statement at the end of each checker file or in
``ob_binds.sv``, ``ob_hot_binds.sv`` and ``ob_otab_bind.sv``. Each holds
concurrent assertions on the handshakes, FIFOs and internal buses of its
unit, and the book checkers hold the invariants of the requirements:

.. list-table::
   :header-rows: 1

   * - checker
     - what it asserts
   * - ob_book_chk, ob_hot_chk
     - every side strictly sorted with unique prices, packed from level 0,
       and its kept count; conservation of orders and quantity through
       every operation
   * - ob_level_chk
     - every level in a record of the cold path or of an engine has the
       quantity and count of the live orders at its price, summed from the
       decisions of the order table, and every bucket or CAM write of the
       order table changes the live orders at each price by exactly the
       decision of its operation
   * - ob_retire_chk
     - every issued message and fill gets exactly one result within 39
       cycles of issue
   * - ob_wait_chk
     - a message issues within 31 cycles of leaving C2, and the rules of
       the units around ob_hzd that the issue-wait proof assumes
   * - ob_move_chk
     - every message of a migrating instrument issued exactly once, in
       stream order, on the path that holds its book
   * - ob_migr_chk
     - move order, stall budget, copy once, marked point
   * - ob_rebuild_chk, ob_rescan_chk, ob_collect_chk, ob_refill_chk
     - purge ranges, walk laps, scan boundary, collect once, fill contents
   * - ob_flow_chk, ob_hzd_chk
     - frame rules, bank phases, instrument spacing, credits, the two
       frames of a prompt engine message, the two frames per migration that
       prompt cold messages may take from the budget work, walk visits in
       idle frames
   * - ob_ingress_chk, ob_idir_chk, ob_otab_chk, ob_cold_chk
     - sequence check, FIFO, epoch flip, table forwarding, row forwarding
   * - ob_pub_chk, ob_outq_chk
     - merge order, queues, BBO table and read port
   * - ob_csr_chk, ob_top_chk
     - register bus rules, W1C and capture rules, port handshakes
   * - ob_plan_chk
     - the cover points of the test plan
   * - ob_scan_sum_chk
     - the refill array against the live orders of the scanned side, at the
       lap end and at every fill (bound only in the rescan unit bench)

Planted faults
~~~~~~~~~~~~~~

The planted-fault table (``dv/checkers/faults.tsv``) lists deliberate test
bugs, one line each, that show the named assertions fire in a named test.
``dv/checkers/run_faults.sh --pnr`` applies each to a scratch copy and builds
it in the layout configuration. It runs outside CI, because every line needs
a build of its own. The table holds 106 lines, grouped by what their last
run showed:

.. list-table::
   :header-rows: 1

   * - lines
     - last run
     - result
   * - 17 (f2 to h2)
     - layout configuration, before ob_plane_pick was added
     - every one fired, not run since
   * - 44 (t8 to b5)
     - commit 861370a
     - 41 fired, q4, h7 and b5 did not fire
   * - 29 (p3 to h13)
     - commit 861370a, added then
     - every one fired
   * - 16 (t12 to e3)
     - not run
     - not run

The lines f3, f4, h1, r1, r3, q1, q2, q3, q5 and p1 were rewritten to the
matching lines of newer RTL after they ran and have not run in that form.
The table gives the reason for each line that did not fire, lists the 158
assertions that have no line, and names 4 assertions that no RTL fault can
show, each with its reason. No line is known to make ``a_level_table`` fire.

Cover points
------------

The cover points of the test plan are the cover properties whose label
starts with ``p_``. They are reported by name, merged over the instances of
one path.

.. list-table::
   :header-rows: 1

   * - cover points
     - what is hit
   * - ``p_cold_<type>``, ``p_hot_<type>``
     - an accepted message of each type issued to the cold path and to an
       engine (``p_hot_epoch`` is an EPOCH issued within four cycles of a
       message issued to an engine, because an EPOCH always takes the cold
       path)
   * - ``p_reject_<reason>``
     - a reject record with each of the eleven reasons
   * - ``p_modify_across_32``, ``p_modify_across_64`` and their
       ``p_hot_`` twins
     - a MODIFY that moves an order between the kept levels and the beyond
       counters and leaves the side at 31 or 32 levels, or at 63 or 64, on
       the cold path and on an engine
   * - ``p_exec_after_insert``
     - an EXECUTE of the whole order issued as the next operation of its
       instrument, two cycles after the ADD that inserted the best level
   * - ``p_delete_unknown``
     - a DELETE rejected as UNKNOWN_ORDER
   * - ``p_snap_inflight``, ``p_epoch_inflight``
     - a SNAP_BEGIN issued within four cycles of another message of its
       instrument, and an EPOCH within four cycles of any message
   * - ``p_clear_migrating``
     - a CLEAR of the instrument that is migrating
   * - ``p_book_crossed``, ``p_book_locked``
     - an ``m_bbo`` record with the crossed flag and one with the locked flag
   * - ``p_bucket_cam_full``
     - an ADD rejected as TABLE_FULL (bucket and CAM full)
   * - ``p_migr_bind``, ``p_migr_unbind``
     - the copy of a migration to an engine and back
   * - ``p_refill_*``
     - a refill ended by its fills, by a CLEAR, a SNAP_BEGIN or a book
       reset, open during a migration, and ended because the side keeps 64
       levels or has no beyond order
   * - ``p_fault_<cause>``
     - an integrity fault of each cause of the FAULT register
   * - ``p_full_backpressure``
     - ``m_depth`` and ``m_bbo`` held by ``tready`` while their queue is
       full

One instrument issues at most every other cycle, so the requirements'
execute "the cycle after an insert" is taken as its next operation at that
spacing. BEYOND_OVER and DUP_KEY cannot be reached from ``s_msg`` and are
hit from state that a test wrote through a backdoor.

Coverage
--------

``make coverage`` builds the top-level testbench with line, branch and user
coverage and runs the ci tier in it, every test writing its own data file.
``verilator_coverage`` merges the files and ``dv/coverage/report.py`` gives
the figures per unit and gates them. The gate fails on a failed test, a test
that passed with no data file, a unit or ``rtl/`` as a whole below 90% of
lines or branches, or a cover point of the test plan never hit. A line or
branch point counts once per source point, hit when any instance hit it.
Every exclusion stands in ``dv/coverage/exclude.vlt`` with its reason. The
testbench and the checkers are left out (their cover properties are kept),
and so are the constant functions of ob_rank and ob_hzd, which size
parameters and run only at elaboration.

``make ci`` runs the top-level tests once, in this build, so coverage costs
no second run. The hot engine is verilated as a library (above), and
Verilator's generated wrapper of a library deletes its model in the final
block, before the coverage file is written, so the counts were read from
freed memory. In coverage builds ``dv/tb/run_tests.sh`` edits that wrapper to
keep the models until the end, and the build fails if the edit does not
apply. The modules that the engine shares with the cold path are counted
over both.

The figures below are from the ci tier in ``make ci`` on commit 3992924,
whose logic and tests are those of this revision, and all 177 runs count.
The totals are 611 of 613 lines (99.7%) and 1,059 of 1,070 branches
(99.0%). The RAM tiles,
which the simulation view does not use, and ob_rank, whose only statements
are in its excluded constant function, have no coverage point. All 59 cover
points of the test plan were hit, the fewest being ``p_refill_book_reset``
(1), ``p_fault_beyond_under``, ``p_refill_clear`` and ``p_refill_snap_begin``
(2 each) and ``p_fault_beyond_over`` (4).

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - ob_cam
     - 18 of 18, 100.0%
     - 8 of 8, 100.0%
   * - ob_cam_bank
     - 13 of 13, 100.0%
     - 13 of 14, 92.9%
   * - ob_check
     - 37 of 37, 100.0%
     - 50 of 50, 100.0%
   * - ob_cold
     - 27 of 27, 100.0%
     - 66 of 66, 100.0%
   * - ob_cold_record
     - 2 of 2, 100.0%
     - 4 of 4, 100.0%
   * - ob_cold_rows
     - 4 of 4, 100.0%
     - 24 of 24, 100.0%
   * - ob_csr
     - 106 of 106, 100.0%
     - 90 of 90, 100.0%
   * - ob_daisy
     - 4 of 4, 100.0%
     - 2 of 2, 100.0%
   * - ob_hash
     - no points
     - 2 of 2, 100.0%
   * - ob_hot
     - 2 of 2, 100.0%
     - no points
   * - ob_hot_engine
     - 7 of 7, 100.0%
     - 64 of 64, 100.0%
   * - ob_hzd
     - 83 of 83, 100.0%
     - 104 of 104, 100.0%
   * - ob_idir
     - 37 of 39, 94.9%
     - 61 of 64, 95.3%
   * - ob_ingress
     - 9 of 9, 100.0%
     - 22 of 22, 100.0%
   * - ob_migr
     - 58 of 58, 100.0%
     - 61 of 64, 95.3%
   * - ob_msg_fifo
     - 8 of 8, 100.0%
     - 18 of 18, 100.0%
   * - ob_otab
     - 33 of 33, 100.0%
     - 56 of 56, 100.0%
   * - ob_outq
     - 8 of 8, 100.0%
     - 16 of 16, 100.0%
   * - ob_plane_pick
     - 2 of 2, 100.0%
     - no points
   * - ob_pub
     - 15 of 15, 100.0%
     - 38 of 38, 100.0%
   * - ob_ram_1r1w
     - 5 of 5, 100.0%
     - 4 of 4, 100.0%
   * - ob_ram_1rw
     - 6 of 6, 100.0%
     - 4 of 4, 100.0%
   * - ob_rebuild
     - 26 of 26, 100.0%
     - 42 of 42, 100.0%
   * - ob_record_format
     - 8 of 8, 100.0%
     - 18 of 18, 100.0%
   * - ob_rescan
     - 27 of 27, 100.0%
     - 82 of 84, 97.6%
   * - ob_rescan_array
     - 22 of 22, 100.0%
     - 44 of 46, 95.7%
   * - ob_rescan_collect
     - 17 of 17, 100.0%
     - 28 of 28, 100.0%
   * - ob_rescan_queue
     - 6 of 6, 100.0%
     - 16 of 16, 100.0%
   * - ob_side
     - 3 of 3, 100.0%
     - 2 of 2, 100.0%
   * - ob_side_acc
     - no points
     - 4 of 4, 100.0%
   * - ob_side_decide
     - no points
     - 4 of 4, 100.0%
   * - ob_side_lane
     - 2 of 2, 100.0%
     - 6 of 6, 100.0%
   * - ob_side_report
     - 2 of 2, 100.0%
     - 8 of 8, 100.0%
   * - ob_side_update
     - 4 of 4, 100.0%
     - 86 of 86, 100.0%
   * - ob_tick_calc
     - 9 of 9, 100.0%
     - 10 of 10, 100.0%
   * - ob_top
     - 1 of 1, 100.0%
     - 2 of 2, 100.0%

The points left unhit are defensive or need sizes the tests do not reach
(the unhit lines, all in ob_idir, were read in the annotated report of this
run, and the unhit branches were not read in it): an APPLY met in a busy
cycle and a READ of an index out of range (ERROR 5 and 4 of ob_idir), the
ERROR 5 case of the other busy states (ob_idir), the saturation of the
migration age counters at 65,535 cycles (ob_migr), a scan that ends with no
fill due and a CLEAR that drops a refill while its fill is between issue and
the book stage (ob_rescan), the count-overflow arm of the refill array, and
the empty ways past a CAM bank that exist only where a bank is narrower than
a bucket (ob_cam_bank).

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs named in ``FORMAL_PROOFS`` of
the Makefile, one ``.sby`` file each in ``formal/``, in the formal
configuration (two instruments, four levels, two engines, four buckets of
four ways). Each proof reads the RTL through the
slang front end of Yosys into a wrapper that drives every input freely
within the input rules below, and states its properties as clocked
assertions of one expression over registered state. A proof passes only when
sby ends with PASS, so a counterexample, an undecided induction step, an
error or a time-out (``FORMAL_TIME``) fails the target. Each property is
written again as concurrent SVA in a bound checker that runs in every
top-level test. Each proof but ``side_qty_same`` was run once by hand on a
copy of the RTL with one planted fault, and failed there.

Every proof below is unbounded, by k-induction in smtbmc (the depth is the
induction length) or by abc pdr. CPU times, in parentheses, are the process
times that sby reported in ``.ci/run`` pinned to two cores on commit
85937c7, on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - property
     - engine, depth
     - SVA twin
     - planted fault, result
   * - ``side_shape``
     - ob_side
     - every result row packed from level 0, strictly sorted best first
       with no price twice, empty levels all zero, and ``out_kept`` its
       count of valid levels
     - smtbmc, 6 (8 s)
     - ``a_side_sorted``, ``a_side_contiguous``, ``a_side_empty_zero``,
       ``a_side_kept``
     - insert position taken from one compare bit, counterexample
   * - ``hot_shape``
     - ob_hot_engine
     - both sides of a bound engine keep that shape through every message,
       fill and load
     - smtbmc, 6 (4 s)
     - ``a_hot_bid_sorted``, ``a_hot_ask_sorted``
     - the same fault, induction step fails
   * - ``side_orders``
     - ob_side
     - the orders of the side after an operation are those before it, plus
       the order the decision adds, less the one it removes, unless the
       side faults
     - smtbmc, 5 (7 s)
     - ``a_side_conserve``
     - count of a pushed level left out of the beyond count,
       counterexample
   * - ``side_qty_fill``, ``side_qty_add``, ``side_qty_sub``
     - ob_side
     - the same for the quantity, on fills, adding decisions and removing
       decisions
     - smtbmc, 5 (1, 29 and 5 s)
     - ``a_side_conserve``
     - beyond quantity reduced by the wrong quantity, pushed quantity
       replaced, beyond sub left out, each a counterexample
   * - ``side_qty_same``
     - ob_side
     - the same on a MODIFY that keeps its price, for quantities below 4
     - smtbmc, 5, base case in bitwuzla (3 s)
     - ``a_side_conserve``
     - not run
   * - ``side_qty_move``
     - ob_side
     - the same on a MODIFY to another price, for quantities below 4
     - smtbmc with bitwuzla, 5 (26 s)
     - ``a_side_conserve``
     - beyond sub left out, counterexample at step 4
   * - ``side_level``
     - ob_side
     - a kept level at a price chosen freely with each operation holds, after
       the operation, its count and quantity from before plus the change the
       decision makes at that price, or the values of an appending fill at
       the fill price, unless the side faults
     - smtbmc, 5 (10 s)
     - ``a_level_value``
     - add quantity of a MODIFY that keeps its price left out of the level,
       counterexample at step 4
   * - ``hot_level``
     - ob_hot_engine
     - the same for both sides of a bound engine, two cycles after the book
       bus, for prices below 16
     - smtbmc with bitwuzla, 6 (43 s)
     - ``a_level_value``
     - the same fault, induction step fails
   * - ``path_retire``
     - ob_otab, ob_cold, ob_hot
     - a message or fill issued to the cold path gets exactly one result 7
       cycles after issue, one issued to an engine 6 cycles after, and no
       result comes in any other cycle
     - smtbmc, 12 (12 s)
     - ``a_res_timing``, ``a_cold_retire``, ``a_hot_retire``,
       ``a_hot_res_timing``
     - none result of a fill inverted in the engine, counterexample
   * - ``pub_wait``
     - ob_pub
     - with the outputs ready a result is taken on ``m_depth`` at most 2
       cycles after its result bus, the queue RAM stays empty and the head
       holds at most one record
     - abc pdr (1 s)
     - ``a_wait_pub_head``
     - engine result left out of the merge, counterexample at step 11
   * - ``refill_key``
     - ob_rescan_array
     - among free updates at other keys, the entry at a tracked key holds
       exactly the quantity and count of the updates made at that key since
       it entered, and leaves only with a fill of the head or below the
       cutoff. The array stays sorted with unique keys above the cutoff, and
       a new cutoff is the key that left a full array.
     - smtbmc with bitwuzla, 4 (15 s)
     - ``a_key_model``, ``a_sorted_unique``, ``a_above_cutoff``,
       ``a_no_empty_entry``, ``a_count``, ``a_cut_full``
     - net step of a sub and an add at one key taken without the sub,
       induction step fails, and a bounded run of the same wrapper gives a
       counterexample at step 4
   * - ``migr_issue``
     - ob_migr, ob_hzd
     - a message that leaves C2 is held exactly once (issue queue, replay
       queue or issue bus) until it issues once, a later message of its
       instrument never issues ahead of it, every message of an instrument
       issues on the path that holds its book, a bind copy takes a cold book
       to a free engine and an unbind copy takes it back from its engine,
       and no operation of the instrument issues in the 8 bus cycles before
       or after its copy
     - smtbmc, 4 (9 s)
     - ``a_move_once``, ``a_move_held``, ``a_move_path``,
       ``a_move_copy_source``, ``a_move_drained``, ``a_move_clear``
     - three faults, below
   * - ``migr_copy``
     - ob_cold, ob_hot
     - a bind copy loads its engine once, in B0+1, with both rows and side
       states of the cold book as they stood at issue, and writes no row. An
       unbind copy has its engine answer once, in B0+1, and writes both rows
       and side states of its instrument once with that engine's book, which
       they hold at F+8. Nothing else loads an engine or writes the unbind
       data
     - smtbmc with bitwuzla, 2 (29 s)
     - ``a_copy_load_once``, ``a_copy_load_image``, ``a_hot_load_data``,
       ``a_copy_bind_no_write``, ``a_copy_unload_once``,
       ``a_copy_unbind_write``, ``a_copy_unbind_image``,
       ``a_copy_unbind_data``
     - ask state loaded from the bid state RAM, below
   * - ``purge_walk``
     - ob_rebuild, one tracked way of ob_otab
     - a slot of a cleared incarnation is never matched by a message of its
       instrument, a slot that is not cleared is never dead for a lookup,
       no cleared slot holds an incarnation that can be made live again,
       and a retirement moves the base past an incarnation only when no
       slot of it is left
     - smtbmc, 4 (9 s with its covers)
     - ``a_purge_dead_hit``, ``a_purge_live_kept``, ``a_purge_old_span``,
       ``a_purge_span``, ``a_purge_retire``
     - two faults, below

Retirement within 40 cycles is composed from three pieces: the wait from
C2 to the issue bus, the fixed latency from issue to the result buses (7
cycles cold, 6 on an engine, ``path_retire``), and the wait from a result
bus to ``m_depth`` with the outputs ready (at most 2 cycles, ``pub_wait``).
The first piece is asserted in simulation (``a_wait_issue`` of ob_wait_chk,
31 cycles at full size) and its proof (``formal/issue_wait.sby``) is not
decided, so it is kept out of ``FORMAL_PROOFS``.

The rebuild must lose or duplicate no update. ``refill_key`` proves the
array's part of that for any traffic. The whole scan has its own wrapper,
``formal/rescan_track.sby`` with ``ob_rescan_props``, over ob_rescan with
its request queue, collect queue and array. The wrapper stands in for the
issue stage, the order table and both book paths, and it tracks one order
of one side: its bucket and way or its CAM entry, two prices and a
quantity below 8. The order is added, modified to either price, executed
in part and deleted at T3 in any cycle the issue rules allow, so its
changes fall before its visit, after it and in the cycle of the CAM read.
Every other order of the side keeps off the two prices. Whenever the
collect queue is empty during the scan, the array must hold exactly the
tracked quantity at the order's price once its CAM row or bucket has been
collected, if the order is live and worse than P, and no entry there
otherwise (``p_rescan_walk_a``, ``p_rescan_walk_b``). At the lap end, at
every fill that appends and while the fills run, the same must hold
without regard to the visits, so the lap has to cover every location
(``p_rescan_exact_a``, ``p_rescan_exact_b``). A price at or below the
cutoff is exempt, and ``refill_key`` shows that a cutoff is only ever the
key that left a full array.

The file has three tasks, each a bounded run of smtbmc with yices from
book reset. ``exact`` checks the lap end and fill properties to 38 steps
and ``walk`` checks the properties of the walk to 24 steps. ``cover``
shows what those depths reach: a change of the order in the cycle of the
CAM read at step 15, the lap end with the order counted, changed before
its visit and changed after it at step 28, and a fill of its price, also
after a change, at step 34 (the ``cover`` task passes in 144 s of CPU).

Neither bounded task finished within the CPU budget, so the file is kept
out of ``FORMAL_PROOFS``. The solver slows sharply at the first step where
a checked state can be reached. These runs were made:

* ``exact`` with smtbmc and yices passed 28 steps, up to the first lap end,
  and had not finished step 28 after several minutes. With free report
  buses, where the lap end comes at step 27, it passed 27 steps in about
  40 s of elapsed time and stalled the same way. Boolector and bitwuzla
  were slower from the start.
* abc bmc3 passed the same 28 steps of ``exact`` in 83 s and had not
  finished step 28 after six more minutes. On the free-report wrapper it
  passed 27 steps in 94 s and stalled the same way.
* abc pdr on the free-report wrapper reached frame 7 in about two minutes
  without converging, and was stopped.
* ``walk`` passed 19 steps, up to the first idle queue after the CAM read,
  and had not finished step 19 after four minutes.

The lap-end and fill properties have a simulation twin in
``a_scan_exact`` of ob_scan_sum_chk, which tb_rescan instantiates and feeds
with the live orders of its own table, so it checks every price at once at
the lap end, at every fill and while the fills run. The walk properties
have no twin, because the bench does not record which locations a scan has
collected.

The planted fault (a CAM row read in the T3 cycle of a change not counted
as scanned) gives a counterexample of ``walk`` at step 16 in 10 s of CPU.
The rescan unit testbench passes all its runs with the same fault, which
points to no run changing a CAM order of the scanned side in the cycle of
the CAM read.

Migration at the issue side
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``migr_issue`` proves the migration requirement (no update lost,
duplicated or reordered) on ob_migr and ob_hzd wired as in ob_top, with the
check stage C2 modelled after ob_check. Two tracked messages, A and a later
B of the same instrument, are chosen freely among the messages that belong
to an instrument, and they carry their tags in low bits of the channel
sequence, which neither unit reads. Every path after the issue bus is left
out. The proof instead keeps where the book of each instrument is: a bind
copy on the issue bus moves it to the engine it names, and an unbind copy
moves it back to the cold rows. The 8 bus cycles on each side of a copy
stand for the drain of the old path and the copy write, since the paths
retire an operation at a fixed latency (``path_retire``).

The properties are inductive together with lemmas over the state of both
units, which the same run proves: the binding table of ob_migr against the
book location, the state and written count of ob_migr against the copy in
the scoreboard of ob_hzd, the scoreboard against the bus history, the
contents of the issue and replay queues, and the places of A and B in them.
The lemmas read the units through hierarchical references and have no twin
in simulation. At the formal size the replay queue holds 2 operations. The
wrapper also carries three covers, which a run by hand in cover mode
(smtbmc, depth 30) reaches: a bind copy at step 7, A issued on an engine
at step 16 and B on an engine after A at step 18.

The proof covers the issue side only. Two parts of the requirement are
left to other checks:

* A held message is shown never to be dropped or doubled, but not to issue
  within a bound. That bound is the wait of ``issue_wait`` (not decided),
  and in simulation ``a_wait_issue``, ``a_replay_drained`` of ob_hzd_chk
  and ``a_migr_bound`` of ob_migr_chk.
* The copy datapath (every level of both sides moved once between the cold
  rows and an engine) is proved by ``migr_copy`` (Migration at the copy
  datapath), which takes the copy rules proved here as its inputs.

The twin ``ob_move_chk`` is bound to ob_top and runs in every top-level
test. It keeps every message that leaves C2 as the whole operation, those of
an instrument in stream order, and matches each message on the issue bus
against them, so a message issued twice, out of order or never sent fails
``a_move_once``. ``a_move_held`` counts the pending messages against the
issue queue, the replay queue and the bus. A message belongs to an
instrument by the rule of ``a_chk_park`` of ob_ingress_chk, read at C2 with
the configured instrument count, and two equal operations are
interchangeable there. With the replay head left in place (the second
planted fault below) in a copy of the RTL, ``migr_park_at_copy`` fails
``a_move_once`` at the first repeated replay, in the same cycle as
``a_order`` of ob_hzd_chk, and ``a_move_held`` one cycle later.

Three faults were planted by hand, each as one line in a copy of the RTL,
and each bounded run (smtbmc, depth 40) stopped at a counterexample in a
lemma:

* the copy taken with an operation of its instrument still in the issue
  queue (ob_hzd): step 7, ``h_queue`` (an old-path operation queued behind
  the copy). Run on with ``--keep-going``, the same run fails ``p_path``
  and ``p_order`` at step 16;
* the replay head left in place when a replay issues (ob_hzd): step 16,
  ``h_replay``;
* the marked point reached with replays still queued (ob_migr): step 16,
  ``h_replay``.

Migration at the copy datapath
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``migr_copy`` proves the other half of the migration requirement on
ob_cold and ob_hot wired as in ob_top: a copy moves every level and both
side states of its book exactly once. The wrapper (``ob_copy_props``) drives
the issue bus and hands each operation to the book bus four cycles later,
as ob_otab does (``a_bk_timing`` and ``a_bk_op`` of ob_flow_chk). The
decisions, the fill data and the operations around the copy are free within
the input rules below. At the formal size each instrument owns one row bank
of depth one, so the cold book of an instrument is the one word of its bank,
and the engine book is the engine's flops. Each book is taken as one image of
both rows and both side states.

Copies are at least nine frames apart, so the wrapper follows one copy from
the issue bus to F+8 and records the book it must move as it stands at
issue: the cold book of its instrument for a bind, the book of its engine
for an unbind. A write of the instrument's rows landing after the issue
cycle therefore fails the proof whether or not the copy reads it. The
properties are these:

* ``p_load_once``: ``load_valid`` is high exactly in B0+1 of a bind copy,
  and names its engine.
* ``p_bind_image``: in B0+2 the engine holds the recorded cold book.
* ``p_bind_no_write``: no row or side state of the instrument is written
  from F+1 to F+7 of a bind copy.
* ``p_unload_once``: the engines drive ``unload_valid`` exactly in B0+1 of
  an unbind copy.
* ``p_unbind_write``, ``p_unbind_image``: the rows of the instrument are
  written exactly once from F+1 to F+7 of an unbind copy, with both row
  enables and the recorded engine book, and at F+8 they hold it.
* ``p_unbind_data``: the unbind data is selected for a row write only in
  that write.

The side datapaths are replaced by stand-ins (``formal/ob_side_free.v`` for
ob_side and ``formal/ob_side_lane_free.v`` for ob_side_lane) whose results
take a free value in every cycle. A lane keeps its valid register, because
an engine writes its flops when the lane reports a result. This is sound
because ob_cold places its row writes and forwarding from its own stage
tags, and the engines write only on a lane result or a load, so free results
stand for every row the real datapaths can make. The proof therefore holds
for any book contents.

The properties are inductive together with lemmas that the same run proves.
They tie the stage registers of ob_cold, ob_cold_rows, the RAM wrappers and
the engines to the operations in flight (``h_stages``, ``h_row_ports``,
``h_engines``, ``h_init``), keep the formats, issue rules and book paths of
the operations in flight (``h_rules``, ``h_paths``, ``h_location``), and
place the moved book at each stage of the copy (``h_flight``): in the bank
until the read, in the read data until B0, in the load registers from B0+1
and in the engine from B0+2 for a bind, and in the engine, the unbind
registers from B0+2 and the rows after the write for an unbind. The lemmas
read the units through hierarchical references and have no twin in
simulation.

Input rules of ``ob_copy_props``, with the assertion that checks each in
simulation:

* nothing issued before the init walk ends (``a_row_after_init`` of
  ob_cold_chk);
* row users of one bank and operations of one instrument never in
  consecutive frames (``a_iss_row``, ``a_iss_inst_spacing`` of ob_flow_chk),
  where a message of no instrument has none and uses neither the table
  nor a row (``a_iss_unowned_unused``);
* no operation that belongs to the instrument (no EPOCH, an instrument field
  below ``OB_INST``) in the 8 frames before its copy, and none in the 8
  frames after (``a_copy_drained`` and ``a_copy_alone``
  of ob_flow_chk, ``a_copy_drained`` and ``a_copy_first`` of ob_hzd_chk);
* copies at least nine frames apart (``a_copy_apart`` of ob_copy_chk);
* the operation formats of ob_migr, ob_rescan, ob_hzd and ob_check
  (``a_copy_fields``, ``a_fill_fields``, ``a_walk_format``,
  ``a_hot_no_row``);
* every message that uses a row or an engine on the path of its book, and
  every fill too (``a_move_path`` of ob_move_chk, ``a_chk_path`` of
  ob_ingress_chk, ``a_copy_fill_path`` of ob_copy_chk), and every other
  message on the cold path without a row (``a_chk_path`` and
  ``a_chk_reject_unused`` of ob_ingress_chk, and the row types of ob_check
  for EPOCH);
* a bind copy of a cold book to a free engine, and an unbind copy from the
  engine that holds the book (``a_move_copy_source``).

The book reset comes in the first cycle only, as in ``migr_issue``, so a
reset in the middle of a copy is not covered. That is a limit of the proof,
not a rule of a neighbour.

Two attempts came before the one in the repository. k-induction in smtbmc
with yices at depth 17, on the real side datapaths and without lemmas,
passed its base case in 54 s and was stopped after about six minutes in the
induction, 13 steps in. With the stand-ins and still without lemmas the
induction passed 14 steps and then waited on the solver for ten minutes,
and abc pdr on the same wrapper reached frame 12 after about 700 s of CPU
without converging. Both were stopped. With the lemmas the induction closes
at depth 2, where yices had not finished after five minutes and bitwuzla
decides it. ``make formal-migr_copy`` reports 38 s of CPU for the whole
run on commit 8378b67, within the budget of a proof in ``FORMAL_PROOFS``.
Its input rules take a message of no instrument (an EPOCH, or an
instrument field at or above ``OB_INST``) on the cold path without a row, and
let it stand in flight before a copy of the instrument its field names.

The wrapper also carries four covers, which a run by hand in cover mode
(smtbmc with yices, depth 30) reaches: a bind copy checked in B0+2 at step
9, an operation of its instrument on the engine at step 12, an unbind copy
checked at F+8 at step 20, and a row operation of its instrument on the
cold path at step 21.

The twin ``ob_copy_chk`` is bound to ob_top by its own file and runs in
every top-level test. It keeps the last rows and side states written for
each instrument at the row ports of ob_cold, follows each copy from the
issue bus, and checks the load data, the number of row writes and their data
against the book the copy must move. The engines are verilated as a library
apart from the top, so the checker cannot read their flops. It takes the
engine book of an unbind from the unload bus, and ob_hot_chk checks inside
each engine that the flops hold the loaded book in the cycle after a load
(``a_hot_load_data``) and that the unloaded bid row is the one held
(``a_hot_unload_row``). The ask row and side states of an unload are
compared with the flops only in the proof. ``a_copy_apart`` and
``a_copy_fill_path`` check two of the input rules above. With the checker
bound, ``migr_deep_book``, ``migr_all_engines``, ``migr_rebind`` and
``migr_unbind_replay`` pass on commit a47aa2c, 240 migrations in all. With
the first planted fault below in a copy of the RTL, ``migr_deep_book``
fails ``a_copy_load_image`` at a bind of instrument 4 to engine 1, while
``migr_all_engines`` passes, which points to no bind there meeting two
side states that differ.

Two faults were planted by hand, each as one line in a copy of the RTL:

* the ask side state of a bind loaded from the bid state RAM of the bank
  (ob_cold): the proof fails in its induction step at ``h_flight``, and a
  cover of ``p_bind_image`` failing, run in cover mode on the same copy
  (smtbmc with yices), reaches it from the reset at step 18 and at no
  earlier step;
* the ask side state left out of the load (ob_hot_engine): a bounded run
  (smtbmc with yices, depth 12) fails ``p_bind_image`` and ``h_flight`` at
  step 9.

Dead incarnations and the walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``purge_walk`` proves the part of the rebuild requirement that belongs to
the purge state: the ways of a cleared instrument come back only once the
walk has removed them, and no old order is found again. The proof runs on
ob_rebuild alone, with ``formal/ob_purge_props.sv`` in place of the check
stage, the issue bus and the order table. One way of one bucket, chosen
freely per run, is tracked as the order table holds it (valid, instrument,
incarnation), with its images in T2 and T3 and the forwarding of the T3
image to a lookup in the same cycle. Every other way only decides whether
a message writes the bucket. The wrapper applies the dead test of ob_otab
to the tracked way (another incarnation of the message's own instrument, or
an incarnation in the mask of an entry that holds its instrument), so the
proof covers that rule as written there but not ob_otab itself.

We call a slot old once a CLEAR or SNAP_BEGIN of its instrument has entered
T1 after the slot was written. Every later operation of the instrument is
behind that CLEAR in stream order, so an old slot must act as gone. The
wrapper keeps this as a ghost bit on each image of the tracked way and
asserts:

* ``p_no_dead_hit``: no message finds an old slot of its own instrument with
  the incarnation the message carries, so an old order is never matched and
  never counted in a level;
* ``p_live_kept``: a slot that is not old is never dead for any lookup, so
  it is never taken by an ADD of another instrument and never dropped by a
  write;
* ``p_old_ram``, ``p_old_t2``, ``p_old_t3`` and ``p_span``: an old slot holds
  an incarnation from its instrument's base up to, not including, the one
  its messages carry in T1, and the span from the base through the live
  incarnation to the check stage's incarnation never covers all eight
  values, so no old slot holds an incarnation that can be made live again;
* ``p_retire_ram``, ``p_retire_t2``, ``p_retire_t3``: when an entry retires,
  no old slot of its instrument holds an incarnation from the base up to
  the entry's cover.

The wrapper assumes these rules of the units around ob_rebuild:

* a CLEAR or SNAP_BEGIN leaves C1 only when the incarnation it makes live is
  not ``st_base``, and the check stage reads the base as the message enters
  C1 (``a_wrap_leave`` of ob_ingress_chk, ``a_st_base`` of ob_rebuild_chk,
  and ``a_purge_wrap`` below against the base itself);
* every CLEAR that left C1 reaches T1 in stream order and commits with the
  incarnation after the live one (``a_move_once`` of ob_move_chk,
  ``a_commit_step`` of ob_rebuild_chk), and a message in T1 carries the
  incarnation that is live at its decision two cycles later (``a_level_inc``
  of ob_level_chk, ``a_latency`` and ``a_op_kept`` of ob_otab_chk);
* one operation enters T1 per cycle, and reads of one bank are an even
  number of cycles apart (``a_read_phase``, ``a_bank_spacing``);
* a walk grant only while its bank requests, one bank at a time, and each
  granted visit in T1 in grant order, with at most three grants of a bank
  ahead of T1 (``a_walk_ready_valid``, ``a_walk_ready_one``,
  ``a_walk_issue``, ``a_walk_grant_only``). The wrapper lets a visit take any
  later T1, which is looser than ob_hzd.

Rescan walks (``scan_walk``) and ``walk_hold`` are free. The CAM is left
out, because a commit invalidates every CAM entry of its instrument in T3.
The proof shows safety only. That every entry retires within a lap is
asserted in simulation (``a_retire_due`` of ob_rebuild_chk). The script
turns undefined bits into free inputs (``setundef -anyseq``), which only
adds behaviours. The one such bit in ob_rebuild is the pending-chunk select,
which reads past its vector when the one-bit chunk pointer is 1, and that
pointer stays 0 at the formal size.

The first attempt, abc pdr on the wrapper without helper invariants, had
not decided after 900 s of elapsed time (about 500 s of CPU, frame 17). The
proof in ``FORMAL_PROOFS`` is a k-induction of depth 4 in smtbmc with yices,
with one lemma assertion (``h_lemmas``) that holds 47 helper invariants over
ob_rebuild and the wrapper: the masks against each entry's cover and
``newer``, ``st_base`` against the base of the instrument in C1, the
incarnations in T2 and T3 against ``live``, one entry per instrument, the
allocation stage, the settle count, the rows of the visits in flight, and,
per entry, a ghost bit for a counted visit of the tracked bucket tied to the
lap counter of its bank. The lemmas read ob_rebuild through hierarchical
references and have no twin in simulation. A cover task in the same file
reaches, from book reset, a committed CLEAR at step 6, an old slot dropped
by a write at step 6, an allocation at step 8, a CLEAR waiting on the wrap
rule at step 10, a visit counted toward a lap at step 11 and a retirement
of the tracked slot's instrument after its old slot was dropped at step 15.
``make formal-purge_walk`` runs both tasks in 28 s of CPU on commit 62aebc2.

Two faults were planted by hand in copies of ob_rebuild. The induction
fails at once on the lemma that copies the changed line, so each copy was
also run as a bounded proof (smtbmc, depth 30) with the lemma assertion
removed from its copy of the wrapper:

* a mask that also marks the live incarnation (``>=`` for ``>`` in the mask
  compare): ``p_live_kept`` fails at step 9;
* a visit counted toward a lap one cycle early (``SETTLE_START`` of 2'b01),
  before its lookup could see the new entry, so the base moves a visit
  early: ``p_retire_ram`` fails at step 14.

The twin ``ob_purge_chk`` is bound to ob_top. It keeps every valid way of
the order table as the bucket writes leave it, with the count of CLEARs of
its instrument that had entered T1 before the ADD that wrote it, and checks
every way at every lookup against the dead vector of ob_otab itself
(``a_purge_dead_hit``, ``a_purge_live_kept``, ``a_purge_old_span``), every
kept way of the instrument at each retirement (``a_purge_retire``), the span
of one instrument per cycle (``a_purge_span``), and the wrap rule at C1
(``a_purge_wrap``). Because it sees the real dead vector, it also checks the
rule that the proof copies: a way is dead for a visit or for a message of
another instrument only while an entry of the purge table holds its
instrument with its incarnation in the mask (``a_purge_free_masked``).
``a_purge_track`` fails when a lookup finds a way that no write left.
The twin is checked only at lookups and retirements, not over the whole
table every cycle. On commit d9103e2 it passed these top-level runs, and
no other test was run with it there: ``smoke``, ``table_full``,
``clear_inflight``, ``clear_reuse``, ``clear_dead_ways``, ``clear_wrap``,
``clear_wrap_hot``, ``purge_burst``, ``snap_gap``, ``book_reset``,
``rand_reset`` (seeds 1 and 2), ``rand_mix`` (seeds 1 to 3),
``rand_mix_hot`` (seeds 1 and 2), ``migr_clear``, ``migr_book_reset``,
``migr_exec_clear`` and ``rescan_abort_clear``.

With the instrument compare taken out of the own-instrument dead rule in a
copy of ob_otab, ``clear_dead_ways`` fails ``a_purge_live_kept`` at 38,285 ns,
ahead of every other checker, while ``clear_reuse`` passes with the same
fault.

Quantity conservation
~~~~~~~~~~~~~~~~~~~~~

We split the requirement that each kept level equal the live orders of the
order table at its price at the decision of ob_otab, which both halves share.
A slot is live when it is valid and carries the live incarnation of its
instrument. Each half takes one price, instrument and side chosen freely per
run or per operation, so a proof for that key is a proof for every key.

* ``formal/table_delta.sby`` (ob_otab with its RAMs and CAM): every bucket
  write and CAM write changes the live count and quantity at the key by
  exactly the change its decision names at that price, and nothing else
  changes the live orders at the key. The sums are taken per bucket and per
  CAM entry,
  so the change of the whole table is their total. The same run holds a key
  in at most one valid way of its bucket and the CAM.
* ``side_level`` (ob_side): after every operation a kept level at the price
  holds what it held before plus the decision's change there, or the values
  of an appending fill at the fill price.
* ``formal/hot_level.sby`` (ob_hot_engine): the same for a bound engine, two
  cycles after the book bus.

Each is written again in ob_level_chk and runs in every top-level test:
``a_level_table`` for the table, with ``a_level_inc`` for its input rule on
incarnations, and ``a_level_value`` for the levels of records from the cold
path and from the engines.

From an empty book after a book reset, induction over the operations of one
instrument then gives each kept level the live table orders at its price.
That step also needs the following, which no proof here covers:

* each operation reads the row the previous operation of its instrument left
  (cold row forwarding and storage, and on an engine the row that its bind
  loads, both checked through ``a_level_value`` in simulation);
* the book bus carries the decision of ob_otab unchanged (``a_bk_info``);
* a fill brings exactly the live orders at its price (``a_conserved`` of
  ob_refill_chk);
* no live order of the side lies at a price that is not kept but better than
  the worst kept level, or than the boundary while a refill is open, which
  follows from the insert rules of ob_side but is not proved;
* no committed CLEAR or SNAP_BEGIN of the instrument, because the table
  proof holds the live incarnation fixed (the emptying of the instrument at
  a commit is checked by ``a_level_sum`` and the CLEAR tests);
* the side does not fault.

The beyond counters are covered only through the totals. The side_qty proofs
give kept levels plus beyond counters the decision's total change, so with
the per-level result the beyond counters equal the live orders at the prices
that are not kept, for counts below 4 per level and quantities below 16.

The table proof was tried by k-induction in smtbmc (yices at depths 6 and 3,
boolector at depth 6, and with the RAMs mapped to flops), adding helper
invariants after each induction counterexample: the bank parity of each
pipeline stage, the port registers of the bank RAMs, the init walk, the
bucket and CAM entry each stage holds, and the issue rules kept by the
operations in flight. The runs in the repository take order IDs below 16,
which is a restriction of the proof, because the table hashes IDs as well as
comparing them. None of the runs decided the property. The last induction, at depth 3
with every helper, still ended in a counterexample to induction after about
13 minutes of wall-clock time, and abc pdr with the RAMs as flops had not
decided after about 6 minutes, so ``table_delta`` is kept out of ``FORMAL_PROOFS``. Its bounded
form (``formal/table_delta_bmc.sby``, abc bmc3) passes 12 steps from the book
reset, in 789 s of CPU as abc reports it. The first decision of an order is
checked at step 8, so the bounded run covers only the first few operations
after a reset. With the T3 image no longer forwarded to the T1 lookup in a copy of ob_otab,
the bounded run fails at step 8 (``p_t2_bucket``, the bucket held in T2
differs from the RAM row).

The engine proof (``formal/hot_level.sby``, prices below 16, with the shape
properties of ``hot_shape`` as helpers) is decided by k-induction at depth 6
with bitwuzla as the solver (43 s of CPU in the pinned CI run above), and
runs in ``FORMAL_PROOFS``.
With yices it had not finished after 5 minutes, and abc pdr had not decided
after about 8 minutes of CPU. With the add quantity of a MODIFY that keeps
its price left out of the level in a copy of ob_side_update, the induction
step fails on ``p_hot_level``, so the proof does not pass, and the bounded
form (``formal/hot_level_bmc.sby``, smtbmc, 7 steps from the book reset in
79 s of CPU) fails at step 6.

Input rules
~~~~~~~~~~~

Each wrapper assumes what the units around it guarantee. Where an assertion
checks a rule in simulation, it is named beside the rule.

* ``ob_side_props``: a row in shape at A1 (``a_side_sorted`` and its
  neighbours at the cold path's output), no order change on a fill, one
  order on every adding decision (read from the decisions of ob_otab), and
  an appending fill into a side with a free level that brings at least one
  order priced behind every kept level (``a_side_fill_behind``). The
  quantity proofs also take a sub that removes the last order of a level to
  carry the whole quantity of that level (``a_level_value``), and the MODIFY
  classes take a decision with both a sub and an add to move exactly one
  order.
* ``ob_hot_props``: the bus rules of ob_hot_chk (``a_hot_spacing``,
  ``a_hot_load_alone``, ``a_hot_bind_free``, ``a_hot_op_bound``), loads in
  shape, and the same decision and fill rules (``a_hot_fill_behind``).
  Engine 0 stands for every engine, because an engine uses its number only
  to match the path field and the load engine.
* ``ob_path_props``: the frame rules of ob_hzd (``a_iss_read_once``,
  ``a_iss_bank_once``, ``a_iss_row``, ``a_iss_inst_spacing``), no issue
  before both init walks end, a path field that names the cold path or an
  engine, and the operation formats of ob_hzd, ob_migr, ob_rescan and
  ob_check (``a_walk_format``, ``a_hot_no_row``, the others read from the
  code).
* ``ob_table_props``: the frame rules of the path proof, an accepted
  message with an instrument below ``OB_INST`` and the bucket of its key under
  a fixed hash (both read from ob_check, with no assertion), the live
  incarnation of its instrument on every accepted message (``a_level_inc``),
  walk visits to any bucket, and no live incarnation in the purge table
  (``a_mask_live``). Rejected messages are free. A committed CLEAR or
  SNAP_BEGIN of the key's instrument is left out, which is a limit of the
  proof, not a rule of a neighbour.
* ``ob_side_props`` and ``ob_hot_props`` for the level proofs: the rules
  above, prices below 16 (see below), and, on an engine, a change only on an
  accepted order message (``a_pass_through`` and ``a_reject_no_change`` of
  ob_otab_chk).
* ``ob_pub_props``: results from at most one issue per cycle at the latencies
  of ``path_retire``. The RAM of the output queue is replaced by a stand-in
  that reads zero, which is sound only because the same proof shows that the
  RAM is never read while the outputs are ready.
* ``ob_refill_props``: a fill pops only a head that is there (``fill_pop``
  of ob_rescan, read from the code), at the tracked key a sub takes no more
  than the entry holds and an add brings whole orders (``a_no_fault``), and
  no add meets an entry at half its field range, because the table holds
  far fewer orders than an entry counts. Every other key takes any update.
* ``ob_rescan_props`` (not proved): one choice per cycle among a message, the
  fill on offer and a walk visit while ``walk_hold`` is low, one bank at a
  time (``a_walk_ready_valid``, ``a_walk_ready_one``), visits of a bank in
  cursor order (``a_walk_issue``), no instrument in consecutive choices
  (``a_inst_spacing``), a late lookup followed only by late ones
  (``a_one_lookup``), T3 four or five cycles and B0 five cycles after the
  choice (``a_latency``, ``a_bk_timing``), and no level change from a
  reject or a CLEAR (``a_reject_no_change``, ``a_pass_through``). Every
  message and fill reports its instrument once, at B0+2 on the engine bus
  or at B0+3 on the cold bus, with free side fields, and the two buses
  carry different instruments in one cycle (read from ob_cold, ob_hot and
  the binding rule). The images and decisions of the tracked order follow
  the order-table rules that tb_rescan models, and prices stay below 16 as
  in the side proofs.
* ``ob_migr_props``: only the book reset in the first cycle is assumed.
  C2 holds a message until ob_hzd takes it and forms its parking and path
  in every cycle from the binding of that cycle, as ob_check does
  (``a_chk_hold``, ``a_chk_park``, ``a_chk_path`` and ``a_hot_no_row`` of
  ob_ingress_chk). The hot list, the C1 instrument, the walk requests, the
  fills and the credit returns are free, which takes in more than ob_idir,
  ob_rebuild, ob_rescan and ob_pub can give.
* ``ob_wait_props`` (not proved): the migration rules of ob_migr as seen by
  ob_hzd and a credit model that gives every credit back a cycle after
  issue, each asserted in simulation by ob_wait_chk (``a_wait_c2_hold``,
  ``a_wait_credit``, ``a_wait_park_inst``, ``a_wait_park_all``,
  ``a_wait_copy``, ``a_wait_release``, ``a_wait_end``,
  ``a_wait_end_only``).

Small values in the sums
~~~~~~~~~~~~~~~~~~~~~~~~

The side only compares and moves prices, so a run with prices of any width
has a twin with the same order and equalities among its at most nine prices
below 16, and the conservation proofs take prices below 16 without loss.
Counts and quantities are added, so that argument does not hold for them,
and at full width the solvers did not finish the sums. The conservation
proofs of ob_side therefore hold for counts below 4 per level (beyond count
below 16) and quantities below 16 per level (beyond quantity below 64), and
the two MODIFY classes for quantities below 4. Carries into the upper bits
are checked only in simulation, by ``a_side_conserve``. The level proofs
(``side_level``, ``hot_level``) add within one level only and take counts
and quantities at full width.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line RTL faults,
deliberate test bugs, drawn once by ``dv/mutants/draw.sh`` with ``shuf``
over the statement lines of every unit, half in control logic. Each line
gives the old text, the new text and the test that must catch it.
``dv/mutants/run_mutants.sh`` applies each to a scratch copy, runs that test
after it has passed on the unchanged tree, and fails on a survivor that is
neither proved equivalent nor waived, on a line it cannot apply, on a build
error or a time-out, or on more than two waivers. The ten top-level lines
share one scratch copy and one testbench build in the layout configuration,
each line taking its new text only while the run-time selector ``+MUTANT``
holds its number (``dv/patch_line.py --select``). The lines of one bench
test share one bench build the same way.

The table below gives each line in short. Its old and new text stand in
``mutants.tsv``. A test named alone runs at the top level, and a bench is
the unit bench of that folder in the configuration that the line names. On
commit 3992924 ``make ci`` (``ci-mutants``) killed 28 lines, m11 was proved
equivalent and m08 was waived, so none survived.

.. list-table::
   :header-rows: 1

   * - line
     - file
     - class
     - fault
     - test
   * - m01
     - ob_msg_fifo
     - control
     - count decremented on a push
     - ``fifo_fill``
   * - m02
     - ob_check
     - control
     - DELETE left out of the order-table types
     - ``msg_types``
   * - m03
     - ob_check
     - datapath
     - quantity in the price field of the operation
     - ``smoke``
   * - m04
     - ob_check
     - datapath
     - DISABLED reject given as BAD_INST
     - ``disabled_stale``
   * - m05
     - ob_tick_calc
     - control
     - default arm of the state machine goes to the done state
     - ``smoke``
   * - m06
     - ob_idir
     - control
     - hot list valid taken from the next list, not the active one
     - ``msg_types_hot``
   * - m07
     - ob_tick_calc
     - datapath
     - tick limit held at zero
     - ``rejects``
   * - m08
     - ob_hzd
     - control
     - copy-owner bits reset to ones
     - ``book_reset`` (waived)
   * - m09
     - ob_hzd
     - datapath
     - walk visit without its order-table flag
     - ``clear_wrap``
   * - m10
     - ob_cam_bank
     - control
     - every entry of the bank written on any write
     - otab bench
   * - m11
     - ob_cam
     - datapath
     - read image preset to ones before its loop
     - eqy (proved equivalent)
   * - m12
     - ob_rebuild
     - datapath
     - staged base takes the read base on a retirement
     - otab bench
   * - m13
     - ob_cold_record
     - control
     - fault record valid held high
     - cold bench
   * - m14
     - ob_cold
     - control
     - unbind copy decoded as a bind
     - cold bench
   * - m15
     - ob_cold
     - datapath
     - a cleared B3 row loaded from the side output
     - cold bench
   * - m16
     - ob_cold
     - datapath
     - B2 message flag held high
     - cold bench
   * - m17
     - ob_side_report
     - control
     - refill request reported for every operation that acted
     - cold bench
   * - m18
     - ob_side_update
     - control
     - side state zeroed in place of passed on
     - side bench
   * - m19
     - ob_side_update
     - datapath
     - AND of the list-shortening terms made an OR
     - side bench
   * - m20
     - ob_side_decide
     - datapath
     - fill insert taken from the message insert
     - side bench
   * - m21
     - ob_hot_engine
     - control
     - unload of the bid state takes the ask state
     - hot bench
   * - m22
     - ob_hot_engine
     - datapath
     - bid row not cleared by a CLEAR
     - hot bench
   * - m23
     - ob_outq
     - control
     - second head loaded from the arriving record
     - pub bench
   * - m24
     - ob_migr
     - datapath
     - copy operation marked as a message
     - migr bench
   * - m25
     - ob_rescan
     - control
     - report-probe arm of the state machine labelled as the book probe
     - rescan bench
   * - m26
     - ob_rescan
     - control
     - CAM probe and finish swapped
     - rescan bench
   * - m27
     - ob_rescan_array
     - control
     - entry count not cleared
     - rescan bench
   * - m28
     - ob_rescan_collect
     - datapath
     - slot 0 in place of the picked slot
     - rescan bench
   * - m29
     - ob_rescan
     - datapath
     - probe incarnation taken from the decision, not the table
     - rescan bench
   * - m30
     - ob_csr
     - datapath
     - read data driven from the next-value logic, not the register
     - ``csr_regs``

* m08 (ob_hzd, reset value of the copy-owner bits) is waived. After a book
  reset those bits can hold a copy request back for seven cycles only, and
  no copy can be requested that soon, because a copy follows a directory
  commit and an epoch marker.
* m11 (ob_cam, the value of the read image before its loop) is proved
  equivalent by eqy in the layout configuration (``dv/mutants/eqy``).
