Design review
=============

The plan was worked through with concrete cases before the RTL was written:
operations that meet on one bucket, row or instrument, full queues, and
errors and resets in mid-operation. Rows R1 to R17 come from that review.
The later rows come from the landed RTL, the protocol models and the same
kind of review of each later change to the architecture. Each row gives the
failing case, its severity, the fix that is now in the design or the reason
for none, and the test or run that covers it. Tests are named as in
``dv/tb/tests.txt`` or by their unit bench. Which of them are known to fail
is stated in the test list.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - At one message every two cycles every issue slot and both phases of
       every single-port RAM carry a message. Nine CLEARs leave the purge
       table full with no walk progress, and a later CLEAR holds the input
       for a whole walk.
     - serious
     - One issue per cycle, order table and rows in two banks with opposite
       read and write phases, walk visits in the slots messages leave, and a
       visit that has waited 64 cycles goes ahead of the queue.
     - ``rate_uniform``, ``rate_hot``, ``clear_reuse``
   * - R2
     - Eight CLEARs of one instrument within one walk wrap the 3-bit
       incarnation onto a value still in the purge table, so old orders come
       back live.
     - serious
     - Each instrument keeps the oldest incarnation that may still have
       slots. A CLEAR or SNAP_BEGIN waits in C1 while the incarnation it
       would make live is that one, and it moves only when a purge entry
       has seen a whole walk after its allocation.
     - ``clear_reuse``, ``clear_wrap``, ``clear_wrap_hot``, ob_otab unit
       bench (wrap test), ob_rebuild and ob_ingress checkers
   * - R3
     - A gap recovered by a snapshot of every instrument of the channel
       overflows a small purge table, and each further SNAP_BEGIN waits a
       walk.
     - serious
     - Dead-incarnation state for every instrument in flops, so no CLEAR
       waits for a table entry. The purge table of the walk takes pending
       instruments as entries come free (see R24).
     - ``gap_recovery``, ``purge_burst``, ``clear_inflight``
   * - R4
     - Stale cleared only at publish lets a message after SNAP_END read
       stale, and a gapped message after SNAP_END lose its stale.
     - serious
     - Stale set and cleared at the check stage in stream order and carried
       with the operation. The channel map is in flops. The read port ORs in
       the live stale state.
     - ``gap_recovery``, ``snap_inflight`` (read port polled every cycle)
   * - R5
     - A migration copy of a quiet instrument never gets an issue slot under
       full-rate traffic.
     - serious
     - The copy issues first once the old path has drained. The in-flight
       scoreboard is in ob_hzd. A replay queue of 16 holds the instrument's
       new operations, and replays go ahead of the queue.
     - ``migr_target`` (target (c) at CI length), ``migr_quiet``,
       ``migr_all_engines``, ob_migr and ob_hzd checkers, ob_migr unit
       bench
   * - R6
     - A MODIFY that moves an order between two existing levels needs two
       level updates in one pass.
     - serious
     - Two update units per side, subtracting at the old level and adding at
       the new one.
     - ``modify_cross``, ob_side unit bench
   * - R7
     - A rescan that loses a level emptied at its boundary price, or a fill
       that double-reduces the beyond counters.
     - serious
     - P is the book's permanent boundary, the rescan unit decides the
       region of every change by it, changes count by the scanned-location
       rule at T3, and fills read the refill array at their own book stage.
     - ob_rescan unit bench (``empty_p``, ``delete_collected``, random), the
       rescan model of ``make model``; top level ``rescan_empty_p`` and
       ``rescan_empty_p_hot`` (level at P emptied, then new prices at P and
       one tick either side of it), ``rescan_fill_race`` (delete of a
       collected order before and between its fills), ``rescan_full_side``,
       ``rescan_changes``, ``rescan_hot``, ``rescan_cam`` and
       ``rescan_cam_hot`` (changes to scanned and unscanned buckets and to
       CAM entries), ``rescan_modify64``, ``rescan_abort_full`` and
       ``rescan_abort_full_hot`` (push-out from a full side), ``rescan_random``
   * - R8
     - A tick test with two dependent multiplies adds cycles to the hot
       path.
     - serious
     - The limit is computed at commit, so the test is one multiply and a
       compare, split over two check stages.
     - ``latency_cold``, ``make synth`` timing
   * - R9
     - The layout configuration with two engines of 64 levels is far past
       40,000 cells.
     - serious
     - Per-cell logic kept to compare, shift and load. Output queues in RAM.
       Layout unit by unit if still too large.
     - ``make synth-pnr`` cell count
   * - R10
     - Two large ADDs at one price overflow a 32-bit level, and 65,536
       orders overflow a 16-bit count.
     - serious
     - Pinned level, faulted side shown as stale, fault register and
       interrupt.
     - ``overflow_qty``, ``overflow_count``, ob_side unit bench
   * - R11
     - A walk visit frees several ways, and a following ADD on the bucket
       writes the dead slots back.
     - minor
     - The whole bucket image is forwarded.
     - ob_otab unit bench
   * - R12
     - SNAP_BEGIN during a rescan appends dead orders to the new book.
     - minor
     - CLEAR and SNAP_BEGIN abort the rescan at their T3, and a fill
       already issued appends nothing.
     - ob_rescan unit bench (``abort_clear``, ``abort_snap``); top level
       ``rescan_abort_snap`` (snapshot during a rescan),
       ``rescan_abort_clear``, ``rescan_abort_reset``
   * - R13
     - A directory flip at the check stage comes after a later message has
       read the old entry.
     - minor
     - The flip happens when the marker passes the directory read.
     - ``epoch_inflight``
   * - R14
     - A record issued after an EPOCH can leave before the marker's own
       record.
     - minor
     - Every record carries its epoch.
     - ``epoch_inflight`` (scoreboard compares the epoch of every record)
   * - R15
     - tready fell only when the FIFO was full, though the stages ahead of
       it hold accepted beats.
     - minor
     - tready falls while the free entries are no more than the beats ahead
       of the FIFO.
     - ``fifo_fill``, ob_ingress checker
   * - R16
     - The hot budget had no cycle for the bank phase wait.
     - minor
     - Budget recounted with the wait.
     - ``latency_hot``, ``rate_hot_latency``
   * - R17
     - Row forwarding three rows deep with the row read at issue.
     - minor
     - The row read is placed in T1 or T2 so that it finishes with the
       lookup, and results are forwarded from T5 to T7.
     - ``b2b_one_inst``, ob_cold unit bench
   * - R18
     - With strict in-order issue the average issue spacing is exactly two
       cycles at the rated input, so any backlog in the FIFO never drains
       and ``s_msg_tready`` eventually falls. Found by ``rate_uniform``.
     - serious
     - The issue stage takes the oldest issuable candidate of its queue and
       lets it pass older operations of other instruments and buckets.
     - ``rate_uniform``, ``rate_hot``, ob_hzd checker
   * - R19
     - SNAP_BEGIN (sequence 100), SNAP_LEVEL 101, a lost 102 carrying the
       best bid, a gapped 103 and SNAP_END 104. The SNAP_END cleared stale,
       so the risk gate saw a book without its best bid as fresh, and the
       model agreed because it followed the same rule.
     - serious
     - A snapshot is clean only when no gap has marked its instrument since
       its SNAP_BEGIN, counting a gap on the SNAP_END itself. Only a clean
       SNAP_END clears stale.
     - ``snap_gap``, ``snap_gap_hot`` (read port polled), ob_idir checker
   * - R20
     - During a rescan with boundary P = 70, the first fill appends level 60.
       A DELETE of the order at 60 issued before the second fill is still
       worse than P, so it goes to the beyond counters and the level keeps a
       phantom quantity.
     - serious
     - A fill moves P to the price it appends and removes that entry from
       the refill array in the same cycle. In the fill phase a MODIFY whose
       sub empties the array with its new price worse than P ends the fills.
     - ``make model`` (the rescan model finds both faults with the old
       rules), ob_rescan unit bench (``fill_race``, ``modify_emptied``);
       top level ``rescan_fill_race`` and ``rescan_modify64``
   * - R21
     - A CLEAR that makes its incarnation dead at the check stage kills an
       order that an older parked EXECUTE still needs, and a walk visit can
       free a slot that an older parked ADD then writes with a dead
       incarnation.
     - serious
     - The incarnation advances at the check stage and travels with every
       operation, and the dead range starts when the CLEAR itself commits at
       the order table, behind every older operation of its instrument.
     - ``clear_older_ops``, ``clear_inflight``, ``make model`` (the
       migration model finds the fault with the purge at the check stage)
   * - R22
     - Messages of one instrument every two cycles with buckets in
       alternating banks issue three cycles apart under bank parity and
       same-instrument spacing, so the queue ahead of issue never drains
       with 60% of the traffic on one instrument.
     - serious
     - Issue frames: the lookup is in the frame's first or second cycle,
       whichever matches the bank, and the book stage is four cycles after
       the frame start for every operation.
     - ``one_inst_rate``, ``one_inst_rate_hot``, ``same_row_bank``,
       ``rate_hot``, ob_hzd and ob_flow checkers
   * - R23
     - An instrument with one bid is disabled by a marker, its DELETE is
       rejected as DISABLED, and a later marker enables it again. The book
       still shows the deleted bid with stale clear.
     - serious
     - A message rejected as DISABLED marks its instrument stale, and only a
       clean snapshot clears it.
     - ``disabled_stale``, ``disabled_stale_hot``
   * - R24
     - A gap on one channel followed by snapshots of its 128 instruments
       uses every purge entry within a walk, and the 65th SNAP_BEGIN holds
       the input for most of a walk.
     - serious
     - Per-instrument live and base incarnations and a pending bit beside
       the check-stage read. A way of the operation's own instrument with
       another incarnation is dead without any table. A 16-entry purge table
       of cleared instruments, filled from the pending set, serves the walk
       and the operations of other instruments, whose dead ways stay taken
       until their instrument has an entry. The only wait left is the
       incarnation wrap of R2.
     - ``purge_burst``, ob_otab unit bench (burst and walk tests),
       ob_rebuild checker
   * - R25
     - An unbind copy is still in flight on the cold path when a second
       marker rebinds the instrument. The bind copy reaches its engine first
       and finds no book in the cold row. Found by the migration model.
     - serious
     - A migration ends only after its copy has been written, and the next
       one starts after that.
     - ``migr_rebind``, ``migr_epoch_inflight``, ``make model``
   * - R26
     - The replay queue empties in the cycle a parked operation leaves C2
       into it. The migration ends, and the operation stays parked with no
       migration to release it. Found by the cycle model.
     - serious
     - The marked point also needs that no parked operation leaves C2 in
       its cycle.
     - ``migr_park_at_copy``, ob_hzd checker (``a_replay_drained``). The
       drain hold (R32) parks nothing once the copy has been written, so
       ``MARK_WAITS_C2`` false gives no counterexample and ``make model``
       has no variant of it
   * - R27
     - The first replay after an unbind copy reads the row RAM before the
       copy has written it and loses the engine's updates. Found by the
       cycle model.
     - serious
     - The instrument issues nothing until its copy has passed F+7, so the
       rows of a copy are never forwarded.
     - ``migr_unbind_replay``, ob_hzd checker (``a_copy_first``),
       ``make model`` (``COPY_HOLD`` false gives the counterexample)
   * - R28
     - A CLEAR, a SNAP_BEGIN or a DISABLED reject of an instrument arrives
       while it migrates, or its side is faulted or has a refill open, or a
       marker moves it back before its migration ends, or the book is
       reset.
     - serious
     - Parked operations keep their place and their incarnation, rejects
       travel as bubbles, the side state is copied whole, migrations never
       overlap, and book reset drops every migration.
     - ``migr_clear``, ``migr_snapshot``, ``migr_rebind``,
       ``migr_over_engines``, ``migr_deep_book``, ``migr_busy_inst``,
       ``migr_fault_side``, ``migr_rescan``, ``migr_book_reset``,
       ``rand_reset``, ob_migr pair bench (enable changes at markers)
   * - R29
     - A lookup finds a key both in a bucket way and in the overflow CAM. It
       is reported in FAULT and the interrupt, but no side is marked
       faulted, so the records of the instrument go on showing a fresh book
       built from a table that holds one order twice.
     - serious
     - The side held in the bucket copy is marked faulted on both book
       paths, a DUP_ORDER or BAD_QTY reject included, until the next CLEAR
       or SNAP_BEGIN. No message sequence at the ports places a key twice,
       so the case has no top-level test.
     - ob_otab unit bench (``test_double_key``, the copy placed by a
       backdoor write of a CAM entry), ob_cold unit bench
       (``test_double_key``), ob_hot unit bench (``test_faults``)
   * - R30
     - The report buses of the book paths carry the incarnation, a clear
       flag, the sub, add and push groups and a fill-done flag that
       ob_rescan never reads, and ob_top leaves them open.
     - minor
     - The buses carry only what ob_rescan reads. The bound checkers of
       ob_cold and of the engines take the beyond changes from the side
       datapath. The fill-done flag stays, because ob_rescan now counts a
       request as done only when one of its fills appended a level.
     - ``make lint``, ``make elab``, ob_cold and ob_hot unit benches,
       ``smoke``, ``msg_types_hot``, ``rescan_basic``, ``rescan_hot``
   * - R31
     - A fill that had waited 64 cycles issued ahead of the oldest queued
       message, one of its own instrument included, with the epoch in force
       at the check stage. A message of the instrument checked before an
       EPOCH then left behind a FILL record of the newer epoch, and a hot
       message reached m_bbo after 16 cycles against its limit of 14. A fill
       in a free frame could also hold the next message of its instrument
       back by one cycle.
     - serious
     - A fill waits while an operation of its instrument is in C1, leaving
       C2, in the issue queue or in the replay queue, so it passes only
       operations of other instruments, and the epoch in force at C0 is the
       one of its place in the instrument's order.
     - ``rescan_epoch``, ``rescan_epoch_hot``, and the latency of
       ``rate_rescan_latency``, which also needs the issue-pick rules of
       R54
   * - R32
     - One instrument takes every message while it migrates. Its replays
       and its new messages share its one operation every two cycles, so
       the replay queue never empties, the marked point is never reached,
       and every later migration waits behind it. Found in the landed RTL.
     - serious
     - From the copy write to the marked point the check stage holds the
       instrument and the stream behind it (the drain hold), and the frame
       after each replay is kept for the next one. The queue of at most 16
       drains in at most 32 cycles, and the input FIFO takes the messages
       that arrive meanwhile.
     - ``migr_busy_inst`` (every message, then 90%, each migration against
       4,096 cycles and 32 cycles of stall), ob_hzd checker
       (``a_replay_ready``, ``a_replay_pace``), ob_migr checker
       (``a_hold_window``, ``a_stall_bound``), ``make model``
       (``DRAIN_HOLD`` false gives the counterexample in both models)
   * - R33
     - An instrument is cleared while the walk already works on as many
       cleared instruments as it takes, so its ways stay held against other
       instruments for a whole pass. An ADD of another instrument to its
       bucket, full of live orders and those ways, with the CAM full, is
       rejected with TABLE_FULL by the design and accepted into a way by the
       reference model, and the two disagree on OCCUPANCY and CAM_HWM.
     - serious
     - The specification states which ways an ADD may take and when
       TABLE_FULL is allowed (Order table and hash). The reference model
       keeps, per bucket and cleared instrument, the fewest and the most
       ways still held, and counts every placement that the walk's
       progress decides.
     - ``clear_dead_ways``, ``table_full``, ``cam_hwm``
   * - R34
     - Drain hold, from the review of the hold against the plan. Sixteen
       parked operations of one instrument with keys in alternate order-table
       banks cannot issue two cycles apart if an operation must issue in a
       cycle of its bank's parity, so the hold would last about 46 cycles.
     - serious
     - None needed in the design, which already differs from the plan here:
       issue frames give every operation its book stage four cycles after it
       issues, whichever bank it reads, so one instrument issues every two
       cycles.
     - ``one_inst_rate``, ``one_inst_rate_hot``, ``migr_busy_inst``
   * - R35
     - Drain hold review. EXECUTE(i, X) and then CLEAR(i) are parked during
       a migration. If the CLEAR advanced the incarnation and freed the ways
       at the check stage, as the plan says, the replayed EXECUTE would miss
       X.
     - serious
     - None needed in the design: each operation carries the incarnation it
       was checked with, and the dead range starts when the CLEAR commits at
       the order table (Rebuild in the specification).
     - ``migr_clear``, ``clear_older_ops``, ``make model``
       (``PURGE_AT_TABLE`` false gives the counterexample)
   * - R36
     - Drain hold review. Bucket b is full, one way holding X of i, and the
       CAM is full. DELETE(i, X) is held and a later ADD(j, Y) to b is not,
       so Y reaches the table first and is rejected with TABLE_FULL, where in
       stream order it would take the freed way. The same holds for a held
       ADD of i against a later DELETE of j, and for two full buckets that
       compete for the last CAM entry.
     - minor (needs a full bucket and a full CAM)
     - The specification names the outcome (Meeting points): held messages
       and later messages of other instruments that compete for the places
       of one bucket or of the CAM take them in the order they reach the
       table, and so do OCCUPANCY, CAM_HWM and ORDER_COUNT. Reserving
       places for held messages would not give stream order either,
       because whether an ADD needs the CAM is known only at the table. The
       same review found the CAM race without a migration, between
       messages of different instruments on different buckets that pass
       each other in the issue queue, and the same rule names it.
     - ``migr_table_order`` (all three cases, with the model taking the
       two messages in the table's order and an issue watch that requires
       the later message to issue first)
   * - R37
     - Drain hold review. The copy waits for every earlier message of i, but
       the specification does not say that it also waits for a fill of i
       issued before the migration started and still in flight, without
       which the new path's book would lack the appended level.
     - minor
     - None needed in the design: the copy waits until no operation of its
       instrument is on the issue bus or in F+1 to F+7, and the owner bits
       of ob_hzd count a fill as such an operation. No fill issues from the
       start to the marked point, so a fill can only be in flight at the
       start. The specification now says that the copy waits for it
       (Migration, step 2, and the refill events).
     - ``migr_fill_copy`` (migrations started with a fill in flight and
       the copy waiting for it), ``make model`` (``COPY_WAITS_FILL`` false
       gives the counterexample in both models)
   * - R38
     - Drain hold review. The plan puts the old and new path split at the
       marked point, but replayed messages run on the new path before it.
     - minor
     - None needed in the design. The specification takes messages up to
       the start of the migration on the old path and every held message on
       the new one, and the marked point only ends the hold.
     - ``migr_target``, ``migr_park_at_copy``, ob_migr checker
   * - R39
     - Drain hold review. The plan holds new operations only while the
       instrument's own traffic keeps the queue from emptying, a trigger
       that never fires at 100%, where the queue keeps one depth.
     - minor
     - None needed: the specification and ob_migr hold from the cycle the
       copy is written (``park_hold``).
     - ``migr_busy_inst``, ob_migr checker (``a_hold_window``)
   * - R40
     - ``migr_rebind`` failed on the handshake rule of the issue stage
       (``a_chk_hold``). At the marked point of an unbind of i, a bind of i
       owed from a later marker started in the same cycle while the drain
       hold kept the next message of i in C2. That message was then parked
       for the bind and showed the engine's path instead of the cold one
       while it waited. The same happened to a message of i stalled in C2
       on a full issue queue when a migration of i started. The message
       did not go down the old path: it was replayed after the second
       copy, and both models with the start rule turned off and the
       path check left out find no error of book, order or path.
     - minor (a broken handshake rule, no wrong path)
     - A migration does not start in a cycle in which C2 holds an operation
       of its instrument that cannot leave (``chk_wait_valid``), and starts
       in the cycle it leaves, so that operation goes on the path it
       shows. The specification states the start rule (Migration, step 1).
     - ``migr_rebind``, ob_migr checker (``a_start_not_held``), ob_hzd
       checker (``a_chk_hold``), ob_migr unit bench (C2 holds driven at
       random), ``make model`` (``START_WAITS_CHECK`` and ``START_WAITS_C2``
       false give the counterexample)
   * - R41
     - A review of the start rule of R40, given only the specification and
       the plan: an eighth CLEAR of i that waits for its incarnation range
       at the check stage after an unbind of i is owed would hold the start
       for a walk pass (at least 8,192 cycles), past the 4,096-cycle bound,
       if the start rule counted that wait. The specification does not say
       which stage the rule looks at.
     - serious in the specification
     - The specification now names C2 and says that the incarnation wait
       lies in the stage before it and does not delay the start, as in the
       RTL (``c1_wrap_wait`` in C1, ``chk_wait_valid`` from C2). The
       longest start delay is not stated, because a C2 message waits on the
       output credits too.
     - No test. The RTL was read for the rule, not run on the case.
   * - R42
     - The same review: a bind of i owed from a second marker during an
       unbind of i starts when the held message leaves, and a FIFO backlog
       of i can fill the replay queue before the bind's copy is written, so
       the hold passes 32 cycles although the FIFO was empty at the first
       marker.
     - serious
     - The hold passes 32 cycles, but it costs i no issue slot. The bound
       now rests on the issue cycles lost to i from the start to its first
       replay, at most 32 whatever the backlog (R55).
     - ``migr_queue_backlog``, ``migr_share_100``, ``migr_share_90``,
       ``migr_share_80``
   * - R43
     - The same review: the APPLY freeze holds the FIFO head while
       DIR_BUSY is high. If a message of i held in C2 could not leave
       during it, the migration of i would never start and DIR_BUSY would
       never fall.
     - serious if built that way
     - The specification now states that the freeze acts at the FIFO output
       and that messages past it drain, as in the RTL (``head_ready`` of
       ob_check is the only term that ``bind_busy`` holds).
     - No test. The RTL was read for the rule, not run on the case.
   * - R44
     - The same review: the plan advances the incarnation at the check stage
       while the specification kills the orders of i only when the CLEAR
       reaches the order table, so a held EXECUTE ahead of a held CLEAR
       could miss its order.
     - serious in the plan
     - Each operation carries the incarnation read at its own C1, so a held
       EXECUTE looks for its order with the incarnation before the CLEAR.
     - ``migr_exec_clear`` (an EXECUTE held ahead of its CLEAR while an ADD
       of another instrument to the same bucket issues first, with the CAM
       free and full), ``migr_clear``
   * - R45
     - The same review: FAULT captures the first fault in book order, not
       in stream order, so a held ADD of i and a later ADD of j that both
       overflow a level can capture j. The same happens between the hot and
       the cold path without a migration.
     - minor
     - The specification states that FAULT captures the first fault at
       the book stage.
     - No test makes two faults race.
   * - R46
     - A reject, an EPOCH or a SNAP_END of the instrument reports its header
       with zero side fields. ob_rescan read such a report as a side without
       beyond orders, ended the open scan of the side as an abort and loaded
       its kept count with 0, so under random traffic nearly every scan
       ended by an abort before its fills.
     - serious
     - The report bus carries ``rpt_acted``, and ob_rescan reads the kept
       depth, the beyond flag and P only from a report that acted on the
       side.
     - ``rescan_inert``, ``rescan_inert_hot``, ``rescan_random``, ob_rescan
       unit bench (``inert``, random)
   * - R47
     - The register master of the testbench never held BREADY or RREADY
       low, never sent W and AW apart or a read beside a write, so the
       register-bus rules of the specification were never exercised. The
       hot-engine bench's stream on one seed never pinned a beyond counter
       at zero, and ob_level_chk built its decision record twice.
     - minor (test gaps)
     - The master draws the order and gap of AW and W, the ready holds and
       a request beside each one from its own seeded generator. The hot
       bench stream pins both beyond counters on every seed, and one book
       stage block of ob_level_chk serves both paths.
     - ``csr_bus`` (seeds 1 and 2) and every test that uses the register
       bus, planted faults x1 to x8, ob_hot unit bench seeds 1 and 2
   * - R48
     - Markers in quick succession. Instrument 1 is bound and requested
       and takes every message, and instrument 100 is requested with an
       engine free. Software toggles the hot request of 1 with one COMMIT
       (about 37 cycles) and one EPOCH at a time. Each toggle makes a move
       of 1 owed, an unbind, which goes first, or a bind of an instrument
       below 100, and a migration of an instrument that takes every message
       lasts up to about 60 cycles. When the toggles come faster than those
       migrations end, a move of 1 is owed at every choice and the bind of
       100 never starts, far past 4,096 cycles.
     - serious (target (c) under a legal sequence of markers)
     - The specification takes moves owed from earlier markers first
       (Migration), which bounds every move at 1,540 cycles from its
       marker. ob_migr picks the oldest owed unbind and the oldest owed
       bind by their ages in two registered comparison trees, with the
       earlier order among moves of one marker. ob_migr_chk
       (``a_start_order``) and the ob_migr unit bench stamp every owed move
       with the list change that made it owed and check the order at every
       start. The migration model starts moves in the same order.
     - ob_migr unit bench (directed toggles of the request of a bound
       instrument during its own migrations at eight offsets, each checking
       that the older bind starts before the later unbind, and random
       markers), ob_migr checker (``a_start_order``), ``make model`` (cover
       of a bind owed from an earlier marker ahead of a later unbind)
   * - R49
     - Every message is on i at the rated input. A drain hold of i leaves
       13 to 16 messages of i in the FIFO. The input then pauses until
       ``FIFO_LEVEL`` reads 0, which happens while the issue queue still
       holds eight messages of i and the check stages three more, and
       resumes with a marker that moves i again. The copy waits for the
       eight queued messages two cycles apart and comes 24 cycles after the
       start, or 25 when a cold operation of the same row bank takes the
       cycle before it, while the check stages hand their three messages to
       the replay queue back to back. More than 16 messages of i then reach
       the queue before the copy is written, and the check stage is held
       for more than 32 cycles with the FIFO empty at the marker.
     - minor (a few cycles over, needs an instrument whose messages lag
       the input)
     - The FIFO condition is gone from the bounds, which rest on the lost
       issue cycles (R55). The check-stage hold of this case can pass 32
       cycles, and ``migr_queue_backlog`` measures it and the input stall.
     - ``migr_queue_backlog``
   * - R50
     - A hot record reaches the publisher while its one-entry skid holds a
       cold record, and waits a cycle. Engine results came at F+6 and cold
       ones at F+7, so a cold issue followed by a hot one meets in one
       cycle. With refills open, fills put cold results into more cycles,
       and one further cycle in the issue pick takes a hot message to 15
       cycles against the limit of 14.
     - serious
     - ob_pub registers the engine result once, so both paths reach the
       merge at F+7 in issue order, at most one per cycle, with no skid. A
       record that finds its queue empty is presented in its own cycle, so
       both paths give 13 cycles with nothing ahead and the engines keep
       their cycle for the issue pick.
     - ``rate_rescan_latency``, ``rate_hot_latency``,
       ``rate_uniform_latency``, ``migr_target``, ``hot_cold_interleave``,
       ob_pub unit bench and checker (``a_one_arrival``,
       ``a_depth_in_time``, ``a_bbo_in_time``)
   * - R51
     - A fix of R50 that lets hot records pass cold ones loses an update:
       with ``tready`` low across a bind, an instrument's DELETE on its new
       engine leaves before its ADD, still queued from the cold path. A
       merge that always takes the hot result first starves a cold record
       while two hot instruments alternate out of a FIFO backlog.
     - serious
     - One queue per stream in issue order, fed by the merge of R50, which
       has no priority.
     - ``hot_cold_interleave`` (alternate hot and cold issues from a
       backlog, random ``tready``, a bind and an unbind), ob_pub checker
       (``a_depth_order``, ``a_bbo_order``)
   * - R52
     - At full size every bit of the BBO table's write address and data
       drives all 64 macros of the table from one gate, and ob_pub misses
       the clock by 1,418.9 ps before placement.
     - serious
     - The table is split into banks of 128 entries, one row of macros,
       each with write registers that load only its own writes. A write
       still in the table write register or in its bank register is
       forwarded to a read of its instrument, so a read keeps returning the
       last record queued before its cycle.
     - ``make synth-unit UNIT=ob_pub CFG=full``, ``rd_poll_b2b``, ob_pub
       unit bench and checker (``a_rd_answer``)
   * - R53
     - After a book reset the read port answers from BBO table entries
       that the init walk has not yet cleared, so a risk gate reads a
       pre-reset price as live. In the last cycle of ``book_rst`` the walk
       state still shows the walk done, so an answer there came from the
       old table even with a check of the walk position.
     - minor
     - An answer for an entry that the walk has not yet written, or to a
       request in a cycle with ``book_rst`` high, carries the instrument
       and the stale bit only. The BBO read port section of the interface
       specification gives the cycle in which each instrument is passed.
     - ``rd_reset_stale``, ``rd_reset_poll``, ob_pub unit bench (book
       reset under traffic) and checker (``a_rd_answer``)
   * - R54
     - With refills open and 60% of the messages on one engine, a hot
       message waits two cycles in the issue pick: in the first frame its
       own instrument (issued in the frame before) or the late read of the
       operation ahead holds it, and a fill or a walk visit takes that
       frame. In the next one the visit reads late or a fill takes the
       slot, or the frame rules hold it again. With the 13 cycles of the
       path this gives 15 against the limit of 14, for 16 of 9,999 hot
       m_bbo records of ``rate_rescan_latency``.
     - serious
     - While an engine message that found the issue queue empty is the
       arriving candidate, no copy, replay, fill or walk visit that reads
       late takes a frame whose late read would hold its next one, and once
       it has lost a frame it goes ahead of all of them (Issue frames). The
       rule lapses after holding internal work back twice with none going
       in between, so a walk visit waits at most 71 cycles and a message
       that arrives then can still wait two. A copy can now slip up to two
       frames behind such messages, which the 24-cycle copy bound of
       Migration does not allow for.
     - ``rate_rescan_latency``, ``rate_hot_latency``, ``a_engine_wait`` of
       ob_hzd_chk in every top-level test, migration_pipe model with B on
       an engine
   * - R55
     - A marker finds a backlog of i in the FIFO, the issue queue or the
       check stages (R42, R49). The backlog reaches C2 at one message per
       cycle and fills the replay queue before the copy is written, so C2
       waits on the full queue and then for the drain hold, up to 47 cycles
       in one migration. ``a_stall_bound`` and MIGR_WORST bits 31:16 counted
       that hold against the limit of 32, and the specification had
       narrowed its bounds to markers sent with the FIFO empty, which the
       requirement does not. The hold itself costs i no issue slot, because
       i cannot issue before its first replay and issues at its full rate
       during the drain hold, so what adds to the input stall is only the
       cycles from the start to its first replay in which i could have
       issued and did not.
     - serious (the stated bound was narrower than the required one, and
       the figure checked was not the one that carries the input bound)
     - The specification states the budget (at most 32 issue cycles lost
       per migration, from the start to the first message of i on the new
       path, whatever the backlog) and derives the bound on low
       ``s_msg_tready`` from it in every case, FIFO full included. ob_migr
       counts the lost cycles from the issue bus and the credit flag of
       ob_hzd into MIGR_WORST bits 31:16, and ``a_stall_bound`` asserts 32
       on its own count. The check-stage hold is only covered. The RTL
       already met the budget (at most 16 lost cycles plus frame slips),
       so no issue rule changed.
     - ``migr_share_100``, ``migr_share_90``, ``migr_share_80``,
       ``migr_share_60``, ``migr_queue_backlog``, ``migr_backlog_hold``,
       ``migr_busy_inst``, ob_migr unit bench (budget model), ``make
       model`` (migration_pipe with a backlog behind the FIFO head and
       ``BUDGET_LIMIT``, migration with a backlog in the issue queue and a
       second marker)
   * - R56
     - ``migr_order_age`` holds ``m_depth`` so that the unbind of
       instrument 1 stays open while a second marker requests 1 again, and
       then reads BIND 0 and BIND 1 until one is bound. The unbind takes its
       copy only after the messages of 1 queued on its engine have issued,
       which needs output credit, so BIND 0 still showed the old binding of
       1 when the test read it, and the test took it for the first new
       bind. The RTL follows the order of the specification (the bind owed
       from the earlier marker goes first).
     - minor (test fault, no design change)
     - The test reads the binding only once MIGR_COUNT shows that the
       unbind has ended. The expected order (instrument 100 on engine 0,
       then 1 on engine 1) is the specification's and the migration
       model's.
     - ``migr_order_age``
   * - R57
     - An instrument takes every message at the rated input while one of
       its sides needs a refill. A fill never goes ahead of a message of its
       own instrument and waits while one is between C0 and issue, so it
       gets no slot, and the scan bound of Rebuild does not hold for that
       side.
     - minor (latency of the refill only, the book stays exact)
     - Not changed. The specification states that such a side is refilled
       only once the stream of its instrument pauses, and that the scan
       bound then holds from the pause. A fill that takes a slot of its
       own instrument was not built.
     - ``migr_busy_refill``
   * - R58
     - During the drain hold of i the frame after a replay is kept for the
       next replay. A message M of another instrument whose frame that is
       would read late in the next replay's read cycle, so the reserve
       holds it, and the next replay takes the frame after by priority.
       With k replays in M's bank in a row M issues 2k cycles late, which
       fails the 14-cycle limit at k = 1 and the 24-cycle limit at k = 6,
       though the Migration section binds M to those limits.
     - serious
     - A queued message has already lost a frame, so it ignores the
       reserve, and the next replay slips a frame instead. An engine
       message that lost its first frame to the reserve goes ahead of the
       next replay (R54). With a full replay queue the check stage holds
       the stream behind the next message of i, so only the eight issue
       queue entries can make the drain slip. The 64-cycle bound of the
       marked point in Migration does not allow for those eight frames.
       ``a_replay_pace`` lets a replay slip only behind a message of
       another instrument.
     - ``migr_target``, ``migr_busy_inst``, ``migr_share_100``,
       ``a_engine_wait``, migration_pipe model
   * - R59
     - Two beyond ADDs of 0x8000_0000 at one price are collected, so the
       refill entry was pinned at 2^32-1 and marked. A DELETE of one of them
       during the fills took the entry to 0x7FFF_FFFF with the mark kept,
       and the fill appended that quantity with a LEVEL_OVER fault, where
       the live total is 0x8000_0000 with no fault. An entry pinned at
       65,535 orders and then subbed to zero was removed while its orders
       remained.
     - serious (wrong published level, in a corner)
     - The refill array keeps each entry at the beyond counter widths with
       no mark, and the pin and LEVEL_OVER are formed at the head as it is
       appended. A pinned fill takes the pinned values out of the beyond
       counters, as the model does.
     - ``refill_pin_sub``, ``refill_pin_sub_hot``, ``refill_field_limit``,
       rescan unit bench (``pin_sub``)
   * - R60
     - An EPOCH keeps the instrument field of its beat and the message bit
       of the operation format. A marker that names the moving instrument
       and issues during its replays was taken by ob_migr and ob_migr_chk
       for a message of that instrument, so the cycles it cost were not
       counted in the migration budget.
     - minor (the budget figure read low, no data fault)
     - ob_migr and ob_migr_chk leave an EPOCH out of the issues of the
       moving instrument.
     - Found by reading. No test sends a marker naming the moving
       instrument during its replays.
   * - R61
     - At full size one address select per row bank, between the init
       walk, the write and the read, drove the port registers of every row
       slice and side state (392 register pins from one gate), and ob_cold
       missed the clock by 398.4 ps before placement.
     - serious
     - ob_cold places the row read and write one cycle earlier, from the
       stages before the ones that use them, and ob_cold_rows registers
       the port controls in one copy per row slice ahead of the wrapper's
       own registers, so the access cycle and every latency stay as they
       were. A book reset overrides the copies, because the first init
       write follows it in the next cycle.
     - ``make synth-unit UNIT=ob_cold CFG=full``, ``latency_cold``,
       ``book_reset``, ``migr_target``, ob_cold unit bench and checker
       (``a_read_phase``, ``a_write_phase``)
   * - R62
     - ``clear_older_ops`` sends CLEARs at one beat per cycle, so C2 offers
       a message every cycle and the issue queue stays at seven or eight
       entries. Younger messages of other instruments take turns at holding
       entry 0 back, one reading late and so holding its early read in the
       next frame, the next using its row bank. The pick takes the oldest
       candidate that can go in this frame, so entry 0 (a cold MODIFY)
       waited 32 cycles from C2 and ``a_wait_issue`` fired.
     - serious (a wait with no bound while a backlog feeds the queue)
     - An operation taken in a frame that entry 0 does not use must not
       hold it back in the next one, unless it is an engine message, the
       copy, the first replay of a migration or urgent work. Entry 0 that
       has waited 15 cycles goes ahead of everything but lapsed urgent
       work and is then held back by nothing, so every queued message is on
       the issue bus within 30 cycles of leaving C2 (Issue frames). Old
       entries are rare at the rated input, because the first rule already
       bounds the ordinary waits. Since R78 a prompt message may hold entry
       0 back too, until entry 0 has waited 25 cycles.
     - ``clear_older_ops``, ``clear_older_ops_hot``, ``migr_share_80``
       seeds 2 to 6 of the regress tier, ``a_wait_issue``
   * - R64
     - After any backlog, with beats exactly two cycles apart, every write
       into the message FIFO found the bank read of the beat before still
       in flight and went to a bank too, so every message spent three more
       cycles in the FIFO until a gap in the input. In the 60% mix of
       ``migr_target`` engine records then took a mean of 16.7 cycles and
       up to 26 after the drain holds.
     - serious (target (b) after any stall)
     - A write that meets the arrival of the last bank entry goes into the
       prefetch queue behind it in the same cycle, so the FIFO falls back
       to its bypass.
     - ``migr_target`` (every window drains), ``fifo_fill``,
       ``fifo_level``, ``rate_hot_latency``
   * - R65
     - Three properties that the requirements ask to prove had no proof:
       quantity conservation between the order table and the levels, no
       update lost or duplicated by migration and rebuild, and retirement
       within 40 cycles. The hot engine had no coverage figure.
     - serious (a required check missing)
     - Proofs at the formal size that track one message, order or price,
       each with its SVA twin in a bound checker, and the engines counted in
       the coverage build. Parts are still not decided or not proved, and
       the Verification plan (Formal proofs) names them.
     - ``make formal``, ``make coverage``
   * - R66
     - In the 60% mix of ``migr_target`` messages of one order-table bank
       arrived at exactly the read rate of that bank. A spare walk visit
       reading late pushed a copy into the read cycle of that bank, and the
       one message of backlog it left lasted for the rest of the run, while
       the copies of later migrations added to it, so a hot record took 20
       cycles. The engine guard applied only to a message that found the
       issue queue empty, and a cold queue entry could take the frame and
       the read of an arriving hot message.
     - serious (target (b))
     - While an engine message that can go would read in the next frame,
       queued or arriving, nothing but an engine message takes that lookup.
       A protected engine message that loses its first frame is due
       wherever it lands in the queue, and engine messages go ahead of the
       other queue candidates. The guard lapses by class: the copy and the
       first replay after two holds, the later replays after eight in one
       migration, urgent fills and visits after two until none waits. A
       hot message can still lose a second frame after a lapse or to a
       queued message that has waited 15 cycles (Latency and rate). At 300
       migrations of ``migr_target`` records of 15 cycles remain, each
       one frame late in the issue pick and one cycle late after it, and
       are listed in Known issues. Since R78 these rules apply to prompt
       engine messages only, and there is no urgent work.
     - ``migr_target``, ``migr_target`` at 300 migrations,
       ``a_engine_wait`` of ob_hzd_chk
   * - R67
     - A walk visit could wait through a whole drain hold, because the
       replays went ahead of urgent visits and the frame after a replay
       took no visit, and the bound of 64 + 7 cycles left out the urgent
       fill, the visit of the other bank and a second copy. A visit waited
       72 cycles at one beat per cycle with random output stalls.
     - serious (the scan bound of Rebuild)
     - Urgent fills and visits went ahead of the replays and could take
       the frame after a replay, for a walk wait of 77 cycles. Since R75
       walk visits take only spare frames and have no bound in cycles.
     - ``hot_cold_interleave``, ``rate_rescan_latency``, ``a_walk_idle``
       of ob_hzd_chk
   * - R68
     - A CONTROL write of BOOK_RESET under traffic at one beat per cycle:
       the write is answered in h+2, but ``s_msg_tready`` was still high in
       h+2, so a beat was taken and then dropped, ``m_depth_tvalid`` was
       high in h+2 and h+3, and ``m_bbo_tvalid`` rose in h+3 with a record
       not presented before. The stream handshakes followed ``book_rst``,
       which is the CONTROL bit registered once more.
     - serious (records of dropped messages taken after the write)
     - The CONTROL bit itself gates ``s_msg_tready`` and both ``tvalid``
       outputs, and the units take beats and pop records only on the gated
       signals. The counters clear from the same cycle.
     - ``book_reset_ports``, ``a_book_reset_hold`` of ob_top_chk, ob_pub
       unit bench
   * - R69
     - SNAP_BEGIN, then a SNAP_LEVEL rejected as DISABLED while the
       instrument was disabled between two markers, then SNAP_END after it
       was enabled again: the snapshot counted as clean, because only gaps
       made it unclean, so the book without that level was shown fresh.
     - serious (an incomplete book shown fresh)
     - A DISABLED reject makes an open snapshot unclean as a gap does, and
       its SNAP_END leaves the instrument stale.
     - ``snap_disabled_level``, ``snap_disabled_level_hot``,
       ``a_dirty_rule`` of ob_idir_chk
   * - R70
     - A full refill array drops its worst entry in the update whose sub
       hit that entry. The conservation check took the sub from the total
       and then the entry's quantity from before the sub, so it stopped a
       correct refill.
     - minor (a checker fault)
     - The check takes only the entry's reduced quantity. The array was
       right.
     - ``refill_worst_modify``, ``worst_drop`` of the rescan unit bench
   * - R71
     - The budget of 32 issue cycles was asserted for every input, and a
       migration at one beat per cycle with output stalls cost 33. At the
       rated input with the outputs ready, a backlog left in the FIFO by a
       SNAP_BEGIN waiting for its incarnations put the moving instrument's
       queued messages behind older messages of other instruments on the
       same bank, so they issued two cycles per older message and the
       migration cost 33.
     - serious (the migration budget)
     - The budget is asserted where it is promised, at the rated input
       with both outputs ready from the start to the marked point. The
       case with a backlog at the marker is not mended and is listed in
       Known issues.
     - ``migr_burst_mix``, ``migr_rated_mix``, ``migr_snap_backlog``,
       ``migr_snap_backlog_hot``, ``a_stall_bound`` of ob_top_chk
   * - R72
     - The SDC set a fifth of the period as both the maximum and the
       minimum delay of every port, so every hold path at a port passed by
       construction, although the neighbours share the clock.
     - serious (port hold not checked)
     - The minimum input and output delays are zero, and the layout report
       shows the port hold slack and fails on a negative one or a port
       without a minimum delay.
     - ``make pnr``
   * - R73
     - The case of R71 traced in probe runs: after the backlog, the queued
       messages of the moving instrument waited behind older messages of
       other instruments (up to 13 cycles for one message), and then
       queued messages that had waited 15 cycles took the frames of the
       copy and of the first replay, one after another, for as long as
       they followed each other on the row bank of that work. Migrations
       cost up to 36 and 42 cycles. A rule that took the moving
       instrument's messages first, but kept every frame of an old entry
       0 ahead of them, made it worse (40 and 45 with cold traffic on one
       row bank or five instruments on engines).
     - serious (the migration budget)
     - Until the copy the queued messages of the moving instrument go
       ahead of the other queue candidates, and they, the copy and the
       first replay go ahead of urgent work whose guard has not lapsed. An
       old entry 0 leaves them its first frame, and its later ones only
       while every queued entry has slack for two more frames, so the
       issue bound of 30 cycles still holds. The same probes then stay at
       30 cycles or less, but the budget is not derived for every input
       (Known issues). Since R78 there is no urgent work, and prompt cold
       messages near their limit and entries at their hard limit go ahead
       of the budget work.
     - ``migr_snap_backlog``, ``migr_snap_backlog_hot``, ``a_stall_bound``
       of ob_top_chk and ``a_wait_issue`` of ob_wait_chk
   * - R74
     - In the 60% mix of ``migr_target`` at 300 migrations and in
       ``migr_rated_mix``, engine records took 15 cycles outside the
       holds. A directory COMMIT or READ held the C0 read for a cycle
       whenever it came, so the message reached the issue pick with its
       margin spent, and a spare walk visit that read late in the frame
       before the message's first frame took the lookup it wanted there,
       one cycle before C2 offered it, because the rule for spare visits
       looked at C2 and the issue queue only.
     - serious (target (b))
     - A directory command takes its RAM port in a cycle with C0 empty, and
       holds C0 only after 16 cycles of a busy C0. ob_check gives the bank
       of an engine message in C1 while C0 is empty, and spare visits and
       fills keep off the lookup it will want. The copy, replays, urgent
       work and queue candidates are not held for it, because when they
       were, their guards lapsed more often (a record of 15 in
       ``migr_target``) and cold messages behind a run of engine messages
       of their bank waited past 24 cycles (``rate_hot_latency``). Since
       R75 spare work keeps off the lookup of any message in C1.
     - ``migr_target`` at 300 migrations (outside CI), ``migr_rated_mix``
       seeds 1 and 6, ``a_engine_lookup`` of ob_hzd_chk,
       ``a_command_port`` and ``a_command_wait`` of ob_idir_chk
   * - R75
     - One instrument sends a MODIFY of one order every two cycles, so
       every message reads one bucket, while the walk retires a CLEAR of
       another instrument. Each walk visit of that bank waits 64 cycles and
       two holds and then takes one of the run's reads, and every later
       message of the run is two cycles later. In a probe run outside the
       project's tests, 20,000 such MODIFYs had records of up to 1,088
       cycles on either path, and ``s_msg_tready`` was low in about 1,820
       cycles. A scan open during such a run does the same.
     - serious (rate and latency for that input)
     - Walk visits and scan reads take only issue frames that no message,
       replay or copy can use, and never the read or row bank that a
       waiting operation or the message in C1 needs in the next frame. A
       run that takes every read of a bank holds the walk of that bank,
       which only delays the release of incarnations (which a CLEAR may
       already wait for) and the scan, so the walk wait and the scan bound
       are no longer bounds in cycles (Rebuild).
     - ``bank_run_clear``, ``bank_run_clear_hot``, ``bank_run_rescan``,
       ``a_walk_idle`` of ob_hzd_chk
   * - R76
     - The full-size link missed the clock by 14.2 ps (TNS -898.7 ps) on
       the path from ``c2_inst_reg`` of ob_check through its compare with
       the eight engine bindings, the issue pick of ob_hzd and the
       operation select to the enable registers of the ob_otab bucket
       macro groups. The pick rules of this revision had added levels to
       the part of the path in ob_hzd.
     - serious (timing at full size)
     - The binding compare is registered from the instrument that C2 holds
       in the next cycle. The table changes only at a copy, whose
       instrument is parked from its start until after the copy write, so
       the compare one cycle old never reaches an operation that takes its
       path from the table.
     - ``a_chk_path`` of ob_ingress_chk in every test, ``make synth``
   * - R77
     - An APPLY with ``m_depth`` stalled: entry 0 of the issue queue is a
       message that has waited 31 cycles for output credit, which the
       stalled stream never returns, and the copy of both migrations waits
       behind the rule that no work holds an old entry 0 back. BUSY stays
       high past 200 cycles. The same rule held the moving instrument's
       messages, the replays, the urgent work and the engine reserve for
       an entry that cannot go.
     - serious (the APPLY bound)
     - Entry 0 and every waiting message count only while both output
       credit counters are above zero, so without credit no work waits for
       them, and the engine reserve is kept only for a message that can go.
     - ``apply_depth_stall`` (two seeds), ``a_apply_bound`` of ob_migr_chk
   * - R78
     - Target (b) outside the migration classes, at the rated input with
       the outputs ready: a cold message of an instrument that never moves,
       taken after the FIFO read empty behind a migration, waited past 24
       cycles behind the backlog of the moving instrument, whose older
       engine messages went first as engine messages and whose old entry 0
       kept the frames that would have held it back. Engine messages of an
       instrument that never moves took 15 to 23 cycles behind the same
       backlog, behind urgent fills and walk visits after their guard had
       lapsed, and behind queued messages that had waited 15 cycles. The
       specification had been widened to allow these cases.
     - serious (target (b))
     - A message offered by C2 for the first time with C1 empty is prompt
       and keeps its margin. The engine protection, the due frame and the
       engine reserve apply to prompt engine messages only, and prompt cold
       messages go ahead of the backlog, ahead of the budget work once they
       have lost 8 cycles, and may hold an old entry 0 back. An entry 0
       goes ahead of prompt messages only from 25 cycles, for the bound of
       30 cycles from C2. Walk visits are spare work, and a fill that has
       waited 64 cycles moves only messages that lose nothing by it. The
       widened paragraphs of Latency and rate are gone. A prompt message
       can still miss its limit behind an entry 0 at its hard limit, behind
       the copy or a replay after its guard has lapsed, and behind budget
       work and prompt messages that take every frame it can use (Known
       issues).
     - ``pick_share_80`` and ``pick_share_80_hot`` (ci and four regress
       seeds each), ``migr_share_80`` seed 2, ``migr_target``,
       ``a_engine_wait`` of ob_hzd_chk
   * - R79
     - Eight instruments, 80% of the messages on instrument 0, which moves
       at every marker: after its marked point instrument 0 keeps a run of
       five queued messages, each within its margin, and the oldest-first
       order among prompt cold messages gives them every frame of their row
       bank while a prompt message of instrument 6 on that bank waits. At
       12 cycles it is no longer prompt, and from then on every message of
       the run that has lost 8 cycles goes first, so the record of 6 comes
       39 cycles after its handshake. An engine message found the issue
       queue full of such a run in C2 and lost its one cycle of margin
       there, and the reserve of an engine message that was protected
       behind one of its own instrument held back the message it waited
       for.
     - serious (target (b))
     - A message that joins a backlog entry of its own instrument counts
       with that backlog for good, so the run the hold left behind is served
       by age, and a cold message that reached the queue prompt stays prompt
       until it issues. The last queue entry is kept for an engine message,
       and the engine reserve never holds back a queued message of the
       protected message's own instrument.
     - ``pick_share_80`` seeds 51 and 53, ``pick_share_80_hot`` seeds 6,
       36 and 53, both pick tests with the exemptions of Migration (a
       record behind a message of its own instrument still due, a message
       held before C2 behind a full issue queue), ``migr_queue_backlog``
   * - R80
     - 40 instruments, instrument 0 on an engine with 60% of the messages
       moves to the cold path at every eighth marker: at its marked point
       the drain hold releases its FIFO backlog, whose messages have lost 8
       to 11 cycles, and another migration starts on the same row bank.
       These prompt cold messages near their limit go ahead of the copy in
       every other frame and hold the frame between, so the migration costs
       its instrument 40 issue cycles, and up to 64 in other seeds.
     - serious (migration budget)
     - Prompt cold messages near their limit go ahead of the budget work in
       at most two frames of one migration (``COLD_GUARD``). The
       messages that join a backlog entry of their instrument, such as the
       held message that the drain hold releases, are not prompt (R79).
     - ``migr_drain_budget`` (ci at 300 migrations, regress at 1,000),
       ``a_stall_bound`` of ob_top_chk
   * - R81
     - EPOCH markers whose instrument field names the moving instrument,
       and ADDs naming 2,049, whose low bits name it, reach the issue queue
       right behind the marker with ``m_depth`` stalled. The copy waits for
       them as messages of the instrument, and they are taken one by one as
       its queued messages ahead of everything, so the migration costs
       about 80 issue cycles.
     - serious (migration budget)
     - Every test of a message of the instrument in the issue stage (copy
       wait, queued messages of the moving instrument, operations in flight
       before the copy, the order rule, the fill wait, the instrument and
       copy frame rules) takes the Migration definition: no EPOCH and an
       instrument field below ``OB_INST``.
     - ``migr_no_inst`` (six lines), ``a_copy_drained`` of ob_hzd_chk and
       ob_flow_chk with the same definition
   * - R82
     - An APPLY with ``m_depth`` stalled and messages of both moving
       instruments past the FIFO: the migrations must wait for those
       messages, which issue only with output credit, so BUSY stays high
       for as long as the stall lasts, and the 200-cycle bound could not be
       met by any design.
     - serious (the APPLY bound as written)
     - The bound leaves out the cycles without output credit in which a
       message of a moving instrument is past the FIFO and has not issued,
       and ``a_apply_bound`` counts only the other cycles.
     - ``apply_credit_wait``, ``apply_depth_stall`` (two seeds)
   * - R83
     - A copy request rises while the guard count of the migration before
       is 0 or 1, and a prompt cold message near its limit takes that frame
       ahead of the budget work. The count was cleared in that cycle without
       counting the frame, so two more frames followed, and the migration
       gave three frames (6 cycles) against the 4 cycles of the budget sum.
     - minor (migration budget, 30 of 32)
     - The count of the migration before does not hold in the cycle the
       copy request rises, and the frame of that cycle counts for the new
       migration.
     - ``a_cold_guard`` of ob_hzd_chk in every top-level test

The review of the drain hold also left seven questions that the Migration
section did not settle. The specification now settles them: the conditions
of the migration bounds are taken at the marker and cover every migration
that it owes, the copy comes within 24 cycles of the start, BAD_TYPE and
SEQ_STALE messages that name i are held, a change of stale state checked
during a migration acts on the held messages in stream order, lengths count
from the cycle the marker leaves C0, moves owed from earlier markers go
first, and a fill that a migration holds counts its wait again from the
marked point. R42 and R49 broke the check-stage hold only,
and the bounds now rest on the lost issue cycles (R55).

Two more questions of that review are now settled by the start rule of R40
(Migration, step 1): a message of i still in the input FIFO at the start is
held back, and when a second migration of i is owed at a marked point, the
held message goes on the path of the first one.
