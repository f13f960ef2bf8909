Protocol models
===============

Two protocols of the block are checked in Murphi before their RTL is
written: migration of an instrument between the cold path and a hot engine
under traffic (ob_migr with the issue stage of ob_hzd), and the rebuild
rescan of the order table with its refill array and fills (ob_rescan).
Each model is small enough for the requests to collide and for the checker
to visit every reachable state. ``make model`` runs them outside CI with the
rumur checker, which it installs from the Debian package when missing.

Every model is run with deadlock detection off and a liveness property in
its place. The property is a drained state (nothing in flight, no migration
or rescan pending) that must be reachable from every reachable state, so a
state with no way forward and a loop with no exit are both reported. Every
model also has cover properties for the scenarios it was written for, and a
cover that is never hit fails the run.

Some rules are held in a constant of the model. The target also runs each
model with that constant set to false, and that run must end with the
counterexample the rule prevents.

Migration, message level
------------------------

``model/migration.m`` models the input head, the check stage, one issue
queue per instrument, the replay queue, the paths after issue as in-order
queues that move at any relative speed, the order table, the books in the
cold rows and the engines, the binding table and the migration unit. It
checks, for every instrument:

* each book is held in exactly one place, and an operation or a copy that
  reaches a place that does not hold its book is an error;
* the book applies and the publisher sees the operations in stream order,
  with none lost or repeated;
* every record before the marked point comes from the old path and every
  one after it from the new path;
* the copy issues only after the old path has drained;
* an operation finds an order in the order table exactly when stream order
  says it should, so an EXECUTE parked ahead of a CLEAR still finds its
  order;
* no engine is bound twice, and the replay queue holds only the migrating
  instrument;
* a message that the check stage has held leaves on the path it showed
  while it was held, because a migration of its instrument does not start
  while it is held (``START_WAITS_CHECK``);
* the copy waits for a fill of its instrument still on the old path
  (``COPY_WAITS_FILL``);
* a migration reaches its marked point while its instrument takes every
  message.

Sizes: two instruments, two engines, a replay queue of 2, issue queues of
2, paths of 2, four incarnation values, one order ID per instrument, four
messages after the initial load (which may bind either instrument or both)
and one book reset at any point. Messages are ADD, EXECUTE, CLEAR (which
stands for SNAP_BEGIN too), an EPOCH with new hot requests and an EPOCH
that flips an enable bit. One refill fill of instrument 0 may issue, on the
path of the binding and never ahead of a message of its instrument. It is
offered only while a move of that instrument is owed and has not started,
because a fill of either instrument at any time took the run past five
minutes. The every-message runs have no other messages and
no book reset. Letting the flood start during any migration of the
four-message runs went past five minutes, so it starts only at an initial
binding.

The start rule takes owed moves in the order of the specification. For
each pair of instruments the model keeps whether the move of one is owed
from an earlier marker than the move of the other. An EPOCH that changes
the hot requests sets these bits, and they are cleared when either move
starts or stops being owed. A move counts as owed against the binding that
the running migration leaves, so a marker that changes the request of the
migrating instrument makes its move back owed from that marker. The oldest
move starts first, and the moves of one marker keep the order of unbinds by
engine and then binds by instrument. A cover asks for a bind owed from an
earlier marker that starts while an unbind owed from a later one waits.
The model also passed with an earlier order that took every unbind first,
so its checks of book, order and path do not depend on the order.

Because its paths have no fixed latency, its scoreboard counts an operation
until the operation's book stage, which the RTL reaches by counting it until
F+7. Replays wait until the copy has passed its book stage, and the marked
point needs the copy written and the replay queue empty, as in the RTL. From
the copy's book stage to the marked point the check stage holds every
message of the migrating instrument (the drain hold, ``DRAIN_HOLD``).

The every-message runs start from each initial binding with an EPOCH at the
head of the input that moves instrument 0, which from then on takes every
message until its marked point. Time there goes in ticks of one message
time. In each tick the check stage takes the head unless it is held, a new
message of the instrument arrives behind it, and the instrument may issue
one operation, queued or replayed, which is its rate in the RTL. These
messages carry no stream position, so the model checks their path and the
ownership of the book they reach, and the other runs check stream order.
With the hold turned off the queue never empties, because each tick parks
one message and replays at most one, and the liveness property fails.

The every-message runs come in two kinds, with and without a backlog at the
marker. With a backlog the issue queue of instrument 0 is full at the marker
with operations checked before it on the old path, as a FIFO backlog at the
rated input leaves it (design review R42 and R49). In both kinds the stream
may carry a second marker that moves instrument 0 back, at any tick, so the
second migration can be owed while the first runs or start at its marked
point, and the flood lasts until the marked point that leaves no move owed.
The liveness property then asks that the backlog drains and both migrations
end.

Left out: timing and credits, the walk's lap (a dead slot may be freed at
any time and a purge entry retires once no slot or operation holds its
incarnation), the publisher merge, snapshots beyond SNAP_BEGIN, the epoch
field, and order-table buckets shared by two instruments (each instrument
has its own slot, so the TABLE_FULL race of the specification's meeting
points cannot occur). Five messages ran past five minutes (13,084,039
states in 632 s on one thread), so the runs have four.

With ``START_WAITS_CHECK`` false the model stops at a held message that
changes its path. With that check also left out, the model with the
earlier order of moves found no error of book, order or path, so a
migration that starts under a held message breaks only the hold rule of
the check stage. That run has not been repeated with the order by age.

Migration, cycle by cycle
-------------------------

``model/migration_pipe.m`` follows one instrument A between the cold path
and engine 0, with a second instrument B on the cold path, or in runs of
its own on an engine, competing for issue slots. It is written to the
RTL's cycles:

* a one-entry FIFO head fed at most every other cycle, C0 (where an EPOCH
  flips the hot request), C1 and C2, each moving when the stage ahead
  moves;
* ob_migr seeing the new hot list one cycle after the flip and starting
  two cycles later, parking from the next cycle's C2, and ending at the
  first cycle with the copy past F+7, the registered replay queue empty and
  no parked operation leaving C2. The next migration may start in the cycle
  of the marked point, and never in a cycle in which C2 holds an operation
  of A that cannot leave (``START_WAITS_C2``);
* C2 leaving into the replay queue or the issue queue by their registered
  counts, and stalling only on a full replay queue;
* issue with copy first, then a replay, then the oldest queued operation
  that may go, under the frame rules (a table read in F is refused after a
  late operation, no row bank in two frames in a row, two frames between
  operations of A, nine frames from the last operation of A to its copy and
  from the copy to the next operation of A), and a replay entry only from
  the cycle after it was written. Until the copy the first queued
  operation of A goes ahead of older ones of B (``MOVING_FIRST``), after a
  due message of B and within B's engine reserve;
* each operation of A with its row read in F+2 or F+3 by the row bank's
  phase, book stage in F+4, engine write at the end of B0+1, row write in
  F+6 or F+7 and record in B0+2 (hot) or B0+3 (cold). A bind copy takes
  the row from the RAM, and an unbind copy's rows are never forwarded;
* the drain hold, in which C2 holds A from the cycle the copy has passed
  F+7 to the marked point, and the frame after a replay takes no
  operation of B in its first frame that would read the table late in the
  frame the next replay reads in. A queued operation of B that has lost a
  frame ignores that reserve, and the replay slips;
* a replay other than the first of a migration waits while it would read
  late in a frame in which the first queue entry, of B, would read early in
  the next (``HEAD_CLEAR``). No property of the model depends on it, because
  the model bounds no wait of B's queued messages, and the age rule for an
  old first entry is left out;
* with B on an engine (no row bank), the margin rules of Issue frames
  (``ENGINE_MARGIN``): a message of B that found the issue queue empty
  goes ahead of the copy and the replays once it has lost a frame, and in
  its first frame no copy, replay or fill that reads late takes the frame
  when its own read would then be held. These runs have five messages
  (``HOT_B_MESSAGES``) and no fill, to stay within the run-time limit. The
  lapse of the rule after two held operations is left out, because it
  needs three messages of B in lockstep, and so are walk visits, the same
  protection of a message that finds the issue queue occupied, and the rule
  that keeps spare visits and fills off the lookup an engine message in C1
  will want (the fill runs have B on the cold path);
* in runs of their own with four messages (``FILL_MESSAGES``), one fill of
  A, offered in either of the last two cycles before a start can come. It
  takes a frame that nothing else uses, reads no table,
  never issues while an operation of A waits in C1, C2 or a queue, and is
  a record of A at the next stream position. It counts for the copy's
  nine-frame clearance (``COPY_WAITS_FILL``).

It checks that every book stage sees the book version its stream position
needs, that such a message of B never loses two frames, the side of the
marked point of every operation, record order, the
drain of the old path at the copy, that an operation held in C2 keeps the
path it shows, the check-stage stall per migration without a backlog, the
issue cycles each migration costs A (below), and in the every-message run
the cycles from the start of a migration to its marked point.

The cost of a migration is counted as the RTL counts it for MIGR_WORST
bits 31:16: from the cycle after the start to the first message of A on
the new path, or to the marked point, every cycle in which no message of A
issues and none issued in the frame before (the copy and a fill are not
messages). The model has no credits, so every such cycle counts. The
count runs only in the every-message runs, where A always has a message
waiting, because in the six-message runs it would mostly count cycles in
which A has nothing to issue, and it took that run from 2.7 to 4.8 million
states. ``BUDGET_LIMIT`` is the specification's 32.

The every-message run also runs with a backlog: a beat of A waits behind the
FIFO head in every cycle, so C0 takes one every cycle, as it does from a
FIFO of any depth, and the markers come at most four beats of A apart as in
the other every-message run. The replay queue then fills before the copy is
written, and the check-stage stall of these runs is not held to
``STALL_LIMIT`` but covered when it passes it, while the cost stays within
``BUDGET_LIMIT`` and the marked point within ``BACKLOG_CYCLES`` of the
start.

Sizes: six messages (A, B or EPOCH, each with either order-table bank) at
any spacing the input rate allows, a replay queue of 2, an issue queue of 4.
The every-message run has a beat of A every other cycle from book reset,
or every cycle in its runs with a backlog, each with either bank, and two
EPOCH markers, each at most four beats of A after the one before, until the
binding has followed the second marker.
With these sizes the longest stall of one migration, counting the drain
hold, is 17 cycles in the six-message runs and 21 in the every-message run
(``STALL_LIMIT`` 21). An every-message migration reaches its marked point
within 24 cycles of its start (``FLOOD_CYCLES``), and with the hold turned
off it never does. Both limits are tight only as far as runs at 20 and 23
failed on the model before the start rule and the fill, and those runs have
not been repeated.

The exploration also passes with ``BUDGET_LIMIT`` at 16 and, in a second
run, with ``BACKLOG_CYCLES`` at 30 (the model has 40), so at these sizes no
migration costs A more than 16 cycles and none with a backlog ends later
than 30 cycles after its start. Those two runs were stopped after the
exploration, so their liveness property was not checked, and smaller values
were not tried.

With ``START_WAITS_C2`` false it stops at an operation held in C2 that
changes its path. With that check also left out, a run before the runs with
a backlog found no error of book, order, path or stall, and only the cover
of a start that waited for C2 stayed unhit. With ``COPY_WAITS_FILL`` false
it stops at a bind copy that read the row before the fill had written it.

The cost bound does not depend on the queue sizes. It is made of the
copy's nine-frame clearance behind the last old-path operation of A, the
nine frames from the copy to the first replay and the frames that the
frame rules let either of them slip, none of which grows with the replay or
issue queue, so the figure of this model is argued to carry to full size.
The top-level tests measure it there. The check-stage stall bound at 16
entries without a backlog is not checked here, because 17 parked messages
are far past what the checker can visit. It follows from the same rules.
The queue fills at no more than one entry every two cycles, so it
peaks at the messages parked between the start and the copy write, which
is the drain (at most eight frames of flight plus the issue-queue entries
ahead of the copy), the copy's nine-frame hold and the start delay. Under
the rated input with no FIFO backlog this is about twelve entries, and the
drain hold then takes two cycles for each. ``migr_busy_inst`` and target
(c) measure the stall at full size (``MIGR_WORST``).

Only A moves, so at most one move is owed at a time and the order of moves
does not arise here. The model is unchanged by the order by age.

In the runs of ``make model`` A never finds an operation of B ahead of its
own in the issue queue while the copy waits, because B sends at most one
message every other cycle, so ``MOVING_FIRST`` changes no state there. A
run with bursts of five messages from a backlog (B cold, no fill), with the
cost counted in those runs too, reaches that case and passes with the cost
held to 19 cycles (6,653,583 states, 410 s), and the same run with
``MOVING_FIRST`` false passes with the same limit. At these sizes the rule
therefore saves A no cycle: B is one instrument, which itself issues at
most every other frame, so it never keeps A's operations waiting longer
than the frame rules do. The miss that the rule mends needs several
instruments that drain from a backlog at one message a cycle on the bank
of A, which is past what the model can hold, so no variant is kept for it
and the burst run, past the time limit, is not part of ``make model``.

Left out: CLEAR and the order table contents, credits and the walk, other
engines, and B in the every-message runs, so a backlog there
is one of A alone and every cycle without a message of A counts against
the cost. The age rule for an old first entry and the slack test that lets
the budget work pass it are left out with it, and so are the cycles a
message has lost before the issue stage. Every message of B in the model
is prompt, which the ``first`` entry of B stands for, so the hard limit of
an old entry, the rule that puts a prompt cold message near its limit
ahead of the budget work (with its guard of two frames per migration), the
backlog mark that a message takes from a queued message of its own
instrument, the queue entry kept for an engine message and the fill that
may move queued messages after 64 cycles are not modelled. EPOCH markers
at the issue stage and instrument fields at or above ``INST_COUNT`` are not
modelled either, so the rule that they belong to no instrument rests on
``migr_no_inst``. The cold
path's own row forwarding between messages is taken as exact, because that
part is built and tested already, and only the copies' part in it is
modelled.

Rescan
------

``model/rescan.m`` models one bid side with its kept levels, beyond
counters and the permanent boundary P of the book rules, the request flag
(``OB_SIDE_RESCAN``) with the request queue, and the rescan unit: the probe
fill, the walk over the CAM and two buckets (CAM first), the refill array
with its cutoff, the fills with ``fill_append`` and ``fill_end``, and the
fill that only clears the flag. Messages are ADD, MODIFY, EXECUTE, CANCEL,
DELETE, CLEAR and SNAP_BEGIN, at any point of a lap, for orders in
locations already scanned and not yet scanned. The unit decides the region
of every change by its own copy of P, as the RTL does, and the model
asserts that this agrees with the book. It checks at every state:

* kept levels are sorted, unique and contiguous;
* each kept level's quantity and count equal the live orders at its price;
* the beyond counters equal the live orders outside kept levels, so no
  order is counted twice or missed;
* while the side has beyond orders, kept levels are at or better than P and
  beyond orders worse;
* a flagged side is queued or being served;
* while the unit follows the side, its P equals the book's, and the refill
  array is sorted with unique prices, holds nothing at or beyond the cutoff
  or at P or better, and between the cutoff and P holds exactly the live
  orders of the scanned locations;
* every fill that appends takes the best beyond price with the exact
  quantity and count of its orders.

The report of an operation reaches the unit after the book stage. An
operation that brings the side to 64 levels or takes its last beyond order
ends the rescan once its report is seen, and the model lets exactly one
further operation of the instrument, which may be a fill, reach the book in
that gap, because that is what the fill spacing of the RTL allows.

Sizes: three order IDs (one in the CAM, one in each of two buckets), five
prices, quantities 1 and 2, 2 kept levels standing for 64, a trigger of 2
standing for 32 (so every short side with beyond orders asks), and a refill
array of 2. A quiet bit stops the messages for good, and the liveness
property asks that once messages have stopped the unit always reaches an
idle state with no request queued and the flag clear.

Left out: the ask side, other instruments and the queue order between
sides, TABLE_FULL and DUP_ORDER rejects, integrity faults, snapshot state,
migrations, and the pipeline between the order table and the book stage. A
message changes the order table, the book and the array in one step, and
the array takes changes in the order of their T3 writes, which the RTL
keeps with its in-order collect queue. A fill issues and reaches the book
in one step, because the RTL has one fill in flight at a time. A fill may
fall between any two messages of the instrument in the model. The issue
rule of the RTL that keeps a fill behind every checked and queued
operation of its instrument only narrows where it falls, so it needs no
change of the model, and epochs are not modelled. CANCEL acts
as EXECUTE and SNAP_BEGIN as CLEAR, so each pair shares a rule. Four order
IDs and three kept levels ran past five minutes, so the run was cut to
three IDs and two kept levels, with a fifth price so that the array can
still drop a price.

Rules decided
-------------

These rules are needed for the models to pass and belong in the
specification.

Migration:

* Migrations run one at a time. A move owed from an earlier marker goes
  first. Among the moves of one marker, unbinds go first, lowest engine
  first, then binds in rising instrument order. A bind starts only when an
  engine is free and takes the lowest free one, and when none is free the
  first unbind goes instead. Until it starts, its instrument stays on the
  cold path. The checks pass with either order, and the order by age is
  needed for the bound of 4,096 cycles from the marker (design review
  R48).
* The start point of a migration is the position in the stream of the
  operation leaving C2 in the cycle after it starts, which can be later
  than its EPOCH. Operations that left C2 before it take the old path.
* The replay queue holds the operations of the migrating instrument only.
* An engine becomes free when its unbind copy has passed its book stage.
* The next migration starts only when the copy of the last one has passed
  its book stage, because a second copy of the same instrument on another
  path can otherwise reach its book stage first.
* A marker that changes the hot request of an instrument under migration
  leaves that migration to finish. The binding is then compared with the
  hot requests again.
* Disabling an instrument leaves its binding alone. Its messages are
  rejected as bubbles, and while it migrates they are parked like any other
  operation.
* CLEAR and SNAP_BEGIN advance the incarnation at the check stage, before
  parking, and make the old incarnation dead only when they reach the order
  table.
* The copy issues when no operation of the instrument is in the issue
  queue, on the issue bus or in F+1 to F+7, so the old path has written
  its last row or engine update. It then issues under the frame rules like
  any operation of the instrument.
* The instrument issues nothing until its copy has passed F+7. The rows of
  an unbind copy are never forwarded, so the first replay reads them from
  the RAM.
* The marked point is the first cycle in which the copy has passed F+7,
  the replay queue is empty and no parked operation leaves C2.
* From the cycle the copy has passed F+7 to the marked point, C2 holds an
  operation of the instrument instead of parking it, and the stream behind
  it waits. Without this drain hold an instrument that takes every message
  never reaches its marked point. In the frame after a replay nothing issues
  that would make the next replay slip, so the queue drains at two cycles
  per entry.
* A migration starts three cycles after the hot list changes, from
  registered comparisons, and C2 reads the migration state from registers.
  The next migration can start in the cycle of the marked point.
* The check stage stalls for at most 21 cycles per migration with a replay
  queue of 2, counting the drain hold, when no backlog of the instrument
  meets the marker. With a backlog it can stall longer, and the bound that
  carries the input stall is the cost of the migration to its instrument:
  the cycles from the start to its first message on the new path in which
  it could have issued by its spacing and did not, at most 32.
* Book reset drops every migration and every parked operation, and every
  instrument returns to the cold path.

Rescan:

* P is the book's own boundary and holds while the side has beyond orders.
  Deleting kept levels leaves it, even the last one, so a scan that opens on
  a side with no kept level collects the orders worse than that P, and an
  order at or better than P starts a new kept level. The cover of a scan
  with every kept level gone reaches this case.
  The rescan unit takes it from the report of its probe and moves it at
  every fill it makes, so it never needs the book path to report a change.
* A fill, at its book stage, appends the head of the array, moves P to the
  price it appended and removes that entry in the same cycle.
* The region of every change is decided by the unit's copy of P. An order
  at or better than P is kept and one worse than P is beyond.
* A live change is applied to the array exactly when the order's location
  had been scanned at the operation's T3 write.
* A request is queued once per side. A side already queued is not queued
  again, and a CLEAR leaves its queued request in place, to be served when
  it comes up.
* The probe at its book stage gives P, the kept depth and whether beyond
  orders remain. Changes until its report are ignored, because nothing is
  scanned yet. A side that no longer needs a refill gets a fill that only
  clears the flag.
* The lap end issues at most the smaller of 64 less the kept depth and the
  array's entries. The fill that empties the array or is the last carries
  ``fill_end``.
* A report of the side at 64 levels or without beyond orders ends the
  rescan, and a fill that only clears the flag follows. One operation can
  reach the book before the report is seen. If it is a fill, it still
  appends correctly: a full side takes nothing, and with no beyond orders
  the array is empty.
* In the fill phase a MODIFY whose sub empties the array while its new
  price is worse than P ends the fills. The unit cannot tell whether that
  sub took the last beyond order, and when it did the book places the add
  in a new kept level.
* The book path tests for a request after the operation's own effect,
  including the clear of the flag by ``fill_end``, so a side left short by
  its fills asks again at once.

Counterexamples and tests
-------------------------

.. list-table::
   :header-rows: 1

   * - found with
     - counterexample
     - test and stimulus
   * - rescan, old fill rule (``FILL_MOVES_BOUNDARY`` false)
     - The first fill appends a level below P while P stays. An order then
       added at that price joins the appended kept level, while the unit,
       holding P above it, counts it in the array, so the next fill counts
       it again.
     - ``rescan_fill_race``: bid levels 70 (kept) and 60 and 59 (beyond),
       rescan, then between the two FILL records a DELETE at 60 and, in a
       second run, a MODIFY from 59 to 60.
   * - rescan, ``STOP_ON_EMPTIED`` false
     - Bid levels 4 and 3 with one beyond order at 1 (P is 3). Both levels
       are executed away and the rescan collects 1. Before its fill the order
       is modified from 1 to 2. The sub takes the last beyond order, so the
       book makes a new kept level at 2, while the unit files 2 in the array
       by P. The fill appends 2 a second time.
     - ``rescan_modify64``: a rescan in its fill phase with one beyond
       price left, then a MODIFY of that order to a price worse than P just
       ahead of the fill.
   * - rescan, an earlier form of the model
     - A fill has moved P to 59, and the side keeps 80, 70 and 59. The order
       at 59 moves to 60, so level 59 goes and level 60 fills the side. An
       order then moved to 59 is at P but worse than every level of a full
       side.
     - ``rescan_full_side``: rescan with fills, then while fills are still
       due, move the order at P one tick better and another order to P.
   * - migration, an earlier form of the model
     - An unbind's copy is still in flight on the cold path when a second
       EPOCH rebinds the instrument. The new bind copy reaches its engine
       first and finds no book in the cold row.
     - ``migr_rebind``: EPOCH unbinding a hot instrument, EPOCH rebinding
       it one message later, its messages every two cycles throughout.
   * - migration, ``PURGE_AT_TABLE`` false
     - ADD, ADD of the same ID, CLEAR. The CLEAR makes the incarnation dead
       at the check stage, the walk frees the order, and the second ADD,
       older than the CLEAR, is taken instead of rejected as DUP_ORDER.
     - ``clear_older_ops``: ADD, then ADD or EXECUTE of the same ID, then
       CLEAR, back to back with the walk running, on the cold path and
       during a migration (listed known for the issue wait of design review
       R62). ``migr_exec_clear``: an EXECUTE held ahead of its CLEAR while an
       ADD of another instrument to the same bucket issues first.
   * - migration, ``DRAIN_HOLD`` false
     - Instrument 0 takes every message while it migrates. After the copy
       each tick parks one message and replays one, so the replay queue
       never empties, the marked point is never reached, and every later
       migration would wait behind it.
     - ``migr_busy_inst``: every message on one instrument at the rated
       input while it moves back and forth, each migration ending within
       4,096 cycles with at most 32 cycles of stall, then the same at 90%.
   * - migration_pipe, ``DRAIN_HOLD`` false
     - A beat of A every other cycle across a bind. Once the copy is written
       each replay is followed by a new parked beat, and the migration is
       still open 24 cycles after its start.
     - ``migr_busy_inst``, as above.
   * - migration_pipe, ``MARK_WAITS_C2`` false, before the drain hold
     - The replay queue empties as a parked operation leaves C2 into it.
       The migration ends, and the operation stays in the queue with no
       migration to release it. With the drain hold nothing is parked once
       the copy has been written, so this variant finds no counterexample
       and ``make model`` does not run it. The rule stays in the model and
       the RTL.
     - ``migr_park_at_copy``: EPOCH binding an instrument with its messages
       every two cycles, swept over the offset between the marker and the
       messages.
   * - migration, ``START_WAITS_CHECK`` false, and migration_pipe,
       ``START_WAITS_C2`` false
     - A migration of i starts while C2 holds a message of i that cannot
       leave. The message is then parked and shows the new path instead of
       the one it showed while it waited.
     - ``migr_rebind``: at the marked point of an unbind, a bind owed from a
       later marker starts while the drain hold keeps the next message of
       the instrument in C2. The ob_migr unit bench holds C2 at random.
   * - migration and migration_pipe, ``COPY_WAITS_FILL`` false
     - A copy is taken while a fill of its instrument, issued before
       the start, is still on the old path, so the new path's book lacks
       the level the fill appended.
     - ``migr_fill_copy``: migrations started with a fill in flight and
       the copy waiting for it.
   * - migration_pipe, ``COPY_HOLD`` false
     - The first replay after an unbind copy reads the row RAM before the
       copy has written it and loses the engine's updates.
     - ``migr_unbind_replay``: EPOCH unbinding a hot instrument, then
       messages of it every two cycles, so that replays follow the copy as
       closely as the rules allow.
   * - migration_pipe, ``ENGINE_MARGIN`` false
     - With B on an engine, a copy or a replay that reads late takes the
       frame of a message of B that found the issue queue empty, and its
       late read holds that message's read in the next frame, so it loses
       two frames.
     - ``rate_rescan_latency`` and ``a_engine_wait`` of ob_hzd_chk, which
       see the same case with fills and walk visits.

Runs
----

``make model`` on the models of commit 83ceaf6 passed. Each check ran on
two threads within the limit of 300 s (``MODEL_TIME``), and the seconds are
its wall-clock time. The state counts of the runs that stop at a
counterexample vary with thread timing.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - seconds
     - result
   * - migration
     - 3,257,068
     - 78
     - no error, every cover hit
   * - migration_pipe
     - 3,433,573
     - 149
     - no error, every cover hit
   * - rescan
     - 1,033,056
     - 78
     - no error, every cover hit
   * - rescan, ``FILL_MOVES_BOUNDARY`` false
     - 333,441
     - 19
     - counterexample, new order placed in the wrong region
   * - rescan, ``STOP_ON_EMPTIED`` false
     - 361,428
     - 20
     - counterexample, fill is not the best beyond level
   * - migration, ``PURGE_AT_TABLE`` false
     - 154,340
     - 1
     - counterexample, order-table outcome differs from stream order
   * - migration, ``DRAIN_HOLD`` false
     - 3,111,108
     - 72
     - counterexample, the liveness property fails
   * - migration, ``START_WAITS_CHECK`` false
     - 1,517
     - 0
     - counterexample, a held message changes its path
   * - migration, ``COPY_WAITS_FILL`` false
     - 3,308
     - 0
     - counterexample, copy issued before the old path drained
   * - migration_pipe, ``COPY_HOLD`` false
     - 1,282,876
     - 11
     - counterexample, cold operation saw a stale row
   * - migration_pipe, ``DRAIN_HOLD`` false
     - 1,057,857
     - 11
     - counterexample, marked point past its bound
   * - migration_pipe, ``START_WAITS_C2`` false
     - 399,267
     - 3
     - counterexample, an operation held in C2 changes its path
   * - migration_pipe, ``COPY_WAITS_FILL`` false
     - 216,942
     - 2
     - counterexample, copy took a book that had not drained
   * - migration_pipe, ``ENGINE_MARGIN`` false
     - 537,598
     - 5
     - counterexample, engine message of B lost two frames
