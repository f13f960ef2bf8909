Balsam-OBB interface specification
===================================

The Balsam-OBB builds a level-2 order book for each of up to 2,048
instruments from a stream of normalized order-by-order messages. Each
instrument has a bid side and an ask side. Each side keeps the best 64 price
levels and publishes the best 32. Every message taken on ``s_msg`` produces
exactly one record on ``m_depth``, and a record on ``m_bbo`` when it changes
the best bid or offer or a flag of its instrument. A risk gate beside the
block reads the best bid and offer of any instrument through a two-cycle read
port.

This document states what is seen at the ports and registers. Numbers that
depend on the configuration are given for the full configuration, and the
configurations are listed at the end.

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is an active-low synchronous
reset.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_msg_tvalid``, ``s_msg_tready``
     - in, out
     - 1, 1
     - AXI4-Stream handshake of the message input
   * - ``s_msg_tdata``
     - in
     - 256
     - one message per beat
   * - ``s_msg_tlast``
     - in
     - 1
     - must be set on every beat
   * - ``m_depth_tvalid``, ``m_depth_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake of the level-change stream
   * - ``m_depth_tdata``
     - out
     - 384
     - one record per beat
   * - ``m_depth_tlast``
     - out
     - 1
     - always set
   * - ``m_bbo_tvalid``, ``m_bbo_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake of the best bid and offer stream
   * - ``m_bbo_tdata``
     - out
     - 256
     - one record per beat
   * - ``m_bbo_tlast``
     - out
     - 1
     - always set
   * - ``s_bbo_rd_valid``
     - in
     - 1
     - read request, any cycle, no handshake
   * - ``s_bbo_rd_instrument``
     - in
     - 16
     - instrument to read
   * - ``m_bbo_rd_valid``
     - out
     - 1
     - answer, two cycles after the request
   * - ``m_bbo_rd_data``
     - out
     - 256
     - answer in the m_bbo record layout
   * - ``s_csr_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data (``awvalid``,
       ``awready``, ``awaddr``, ``wvalid``, ``wready``, ``wdata``,
       ``wstrb``, ``bvalid``, ``bready``, ``bresp``, ``arvalid``,
       ``arready``, ``araddr``, ``rvalid``, ``rready``, ``rdata``,
       ``rresp``)
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero

The AXI4-Stream rules hold on all three streams: once ``tvalid`` is asserted
it stays asserted with stable data until the handshake. ``m_depth`` and
``m_bbo`` are independent streams, and backpressure on either one eventually
stops ``s_msg``.

Message beat
------------

A beat carries one message. Bits not listed are ignored.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - type
     - message type, below
   * - 7:4
     - channel
     - feed channel, 0 to 15
   * - 39:8
     - sequence
     - channel sequence number, unsigned
   * - 55:40
     - instrument
     - instrument index
   * - 56
     - side
     - 0 bid, 1 ask (ADD and SNAP_LEVEL only)
   * - 127:64
     - order ID
     - order identifier, unique per instrument among live orders
   * - 159:128
     - price
     - unsigned price in integer units
   * - 191:160
     - quantity
     - unsigned quantity
   * - 207:192
     - epoch
     - epoch number (EPOCH only)

.. list-table::
   :header-rows: 1

   * - code
     - type
     - effect
   * - 1
     - ADD
     - adds order (instrument, order ID) on the side at price with quantity
   * - 2
     - MODIFY
     - sets the order's price to price and its remaining quantity to
       quantity
   * - 3
     - EXECUTE
     - reduces the order's remaining quantity by quantity
   * - 4
     - CANCEL
     - reduces the order's remaining quantity by quantity
   * - 5
     - DELETE
     - removes the order, quantity is ignored
   * - 6
     - CLEAR
     - removes every order of the instrument
   * - 7
     - SNAP_BEGIN
     - removes every order of the instrument and opens a snapshot
   * - 8
     - SNAP_LEVEL
     - one resting order of a snapshot, carried like an ADD
   * - 9
     - SNAP_END
     - closes the snapshot, and clears stale for the instrument when the
       snapshot is clean
   * - 10
     - EPOCH
     - epoch marker, applies pending directory edits

Codes 0 and 11 to 15 are reserved. Orders are keyed by (instrument, order
ID). The side of a MODIFY, EXECUTE, CANCEL or DELETE is the side of the live
order, and the side bit of the beat is ignored for them. EPOCH belongs to no
instrument, and its instrument field is copied to its record unchecked.

Processing order
----------------

Messages are processed in the order they are taken on ``s_msg``. The
outcome of every message is the outcome of applying the messages one at a
time in that order, whatever their timing, except where Meeting points
below names another order. The records of one instrument leave
``m_depth`` in message order, and so do its ``m_bbo`` records. Records of
different instruments may leave in any order relative to each other, and the
epoch field places each of them before or after a marker.

Sequence check
~~~~~~~~~~~~~~

Each channel has a last-sequence register and a synchronized flag, both
cleared by reset and book reset. Every beat whose type is not reserved and
whose ``tlast`` is set is checked against its channel:

* If the channel is not synchronized, the beat synchronizes it. It is not a
  gap.
* If the sequence is at or below the last sequence, the message is rejected
  with SEQ_STALE and the register is unchanged.
* If the sequence is one above the last sequence, the message is in order.
* If the sequence is more than one above, the message has a gap. It is still
  processed.

Except for SEQ_STALE, the last sequence becomes the message's sequence.
Sequence numbers do not wrap.

A gap marks every instrument whose active directory entry names the message's
channel as stale, at the moment the gapped message is checked. The marking
happens before the gapped message's own effect. A SNAP_END with a gap
therefore closes a snapshot that is not clean, and its instrument stays
stale (below).

Rejects
~~~~~~~

The first reason that applies, in the order of the table, is reported. A
rejected message changes no order, level or snapshot state, and it produces
exactly one REJECT record and no ``m_bbo`` record. It changes no stale state
either, with three exceptions. A gap carried by a rejected message (reasons 3
and up) still marks its channel stale, a message rejected as DISABLED
marks its own instrument stale, because the book has missed an update, and
a DUP_ORDER reject that finds its key twice in the order table marks a side
faulted (Integrity faults below).

.. list-table::
   :header-rows: 1

   * - order
     - code
     - reason
     - applies when
   * - 1
     - 1
     - BAD_TYPE
     - type reserved, or ``tlast`` low
   * - 2
     - 2
     - SEQ_STALE
     - sequence at or below the channel's last sequence
   * - 3
     - 3
     - BAD_INSTRUMENT
     - instrument at or above ``INST_COUNT`` (every type but EPOCH)
   * - 4
     - 4
     - DISABLED
     - the instrument's active entry is disabled (every type but EPOCH)
   * - 5
     - 11
     - SNAP_STATE
     - SNAP_LEVEL or SNAP_END while no snapshot is open on the instrument
   * - 6
     - 5
     - PRICE_BAND
     - ADD, MODIFY or SNAP_LEVEL with price below band low or above band
       high
   * - 7
     - 6
     - TICK
     - ADD, MODIFY or SNAP_LEVEL with price not a multiple of the tick size
   * - 8
     - 7
     - BAD_QTY
     - ADD, MODIFY, SNAP_LEVEL, EXECUTE or CANCEL with quantity zero
   * - 9
     - 8
     - DUP_ORDER
     - ADD or SNAP_LEVEL of a live key
   * - 10
     - 9
     - UNKNOWN_ORDER
     - MODIFY, EXECUTE, CANCEL or DELETE of a key that is not live
   * - 11
     - 7
     - BAD_QTY
     - EXECUTE or CANCEL with quantity above the remaining quantity
   * - 12
     - 10
     - TABLE_FULL
     - ADD or SNAP_LEVEL whose bucket has no free way (Order table and hash)
       while the overflow CAM has no free entry

The band is inclusive at both ends. TABLE_FULL depends on the keyed hash and
the table sizes, given below.

Orders
~~~~~~

A live order has a key, a side, a price and a remaining quantity above zero.

* ADD and SNAP_LEVEL create it.
* MODIFY with a new price is a DELETE of the order followed by an ADD of the
  same key on the same side at the new price with the new quantity. MODIFY
  at the same price only sets the remaining quantity, and the order keeps
  its place in the kept or beyond region.
* EXECUTE and CANCEL reduce the remaining quantity. At zero the order is
  removed.
* DELETE removes the order.
* CLEAR and SNAP_BEGIN remove every order of the instrument.

Book
~~~~

Each side of an instrument holds up to 64 kept levels, each with a price,
the sum of the remaining quantities of its orders and the number of its
orders. Kept levels are strictly sorted, bids by descending price and asks by
ascending price, with no duplicate price, and no level has a zero count.
Level 0 is the best. The side also has two beyond counters, the number of
orders and their total quantity, for orders that are not in a kept level.

While a side has beyond orders it also has a boundary price P. Every kept
level is at or better than P and every beyond order is worse than P. P
becomes the price of the worst kept level whenever the side comes to keep 64
levels (by an insert or a fill) and whenever a level is pushed out, and the
price appended by a fill (below). Deleting kept levels does not move P. A
MODIFY that deletes a kept level and inserts a new one comes to keep 64
levels when the side keeps 64 after it.

An order is placed when it is created:

* in the kept level of its price if there is one;
* else, when the side has beyond orders, in a new kept level if its price is
  at or better than P and in the beyond counters if it is worse;
* else, when the side has no beyond orders, in a new kept level if the side
  keeps fewer than 64 levels or the price is better than the worst kept
  level, and in the beyond counters otherwise.

A new level inserted into a side that already keeps 64 levels pushes the
worst level out. Its count and quantity are added to the beyond counters.

An order that is reduced or removed is taken from its kept level if one has
its price, and from the beyond counters otherwise. A level whose count
reaches zero is deleted and the levels behind it close up.

A side that keeps fewer than 32 levels while it has beyond orders is
refilled in the background. The block scans the order table in spare cycles
and then appends levels to the side. Each fill appends one level at the end
of the kept levels: the best price among the side's beyond orders, with the
total quantity and the number of the beyond orders at that price, which
leave the beyond counters, and P becomes that price. Every fill that
appends a level produces one FILL record. Messages of the instrument go on
meanwhile, and every fill acts on the book as it stands at its place among
the instrument's records. A
refill ends when the side keeps 64 levels or has no beyond orders, or after
the fills of one scan, and a side that still keeps fewer than 32 levels
with beyond orders is then refilled again. The rebuild section gives the
bound on the time from the moment a side needs a refill to its fills.

A side is depth-incomplete while it keeps fewer than 32 levels and has at
least one beyond order.

Rebuild
~~~~~~~

A side asks for a refill when an operation, after its own effect, leaves it
keeping fewer than 32 levels with beyond orders while its request flag is
clear. The operation sets the flag. The flag is cleared by a CLEAR or
SNAP_BEGIN of the instrument and by the fill that ends the refill, and the
test is made again after that fill, so a side that its fills left short
asks again at once.

Requests wait in one queue and are served in arrival order, one at a time.
Of two requests made in one cycle, the one from the cold path goes first. A
side is in the queue at most once. A request for a side that is already
waiting is served by the waiting entry, and a CLEAR leaves a waiting entry in
place. The queue has room for every side, so no request is refused.

Serving a request starts with a probe, a fill that appends nothing and
makes no record, which reads P, the kept depth and the beyond orders of the
side at its place among the instrument's records. A side that keeps 32
levels or more or has no beyond orders by then gets one more fill that only
clears the flag. Otherwise the block scans the overflow CAM and then every
bucket of the order table once. It collects the live orders of the side
worse than P into a refill array of the 64 best prices with the total
quantity and count of each. When a better price arrives at a full array, the
worst price leaves it, and that price and every worse one are left out for
the rest of the scan. An order changed during the scan is counted exactly
once: the change is followed when the scan had already read the order's
CAM entry or bucket as the operation passed the order table, and is
otherwise seen when the scan reads it.

After the scan the block issues up to the smaller of 64 less the kept depth
at the end of the scan and the number of collected prices as fills, one at
a time. Each fill appends the best collected price at its place as the Book
section states. A fill appends nothing when the side already keeps 64 levels or nothing is
left in the array. The refill ends with the last of these fills, or with the
fill that takes the last collected price.

A fill appends the total quantity and count of the live orders at its price
as the fill reaches the book, so every change made after the price was
collected is included. When that total passes a level field (quantity above
2^32-1 or more than 65,535 orders), the level is appended pinned at the limit
and the fill is an integrity fault with cause LEVEL_OVER. The pinned quantity
and count are what leave the beyond counters, and the excess stays in them
until the CLEAR or SNAP_BEGIN that ends the fault. A total within the fields
is appended as it is, with no fault, even when the price passed a limit
earlier in the scan.

Fills use the issue slots that messages leave, and a fill never goes ahead
of a message of its own instrument. A fill waits while a message of its
instrument has passed the first check stage (C0) and not yet issued, and in
the slot right after one of them issues, so no message of its instrument is
held back by a fill. A fill also waits while it would take the order-table
read or the row bank that a waiting operation or the message in C1 needs
in the next slot. A fill that has waited 64 cycles may take a slot that
waiting messages of other instruments could use, when every one of them
can issue in the next slot with its table read where it was, none is an
engine message that has lost a slot already, and none is two slots behind
an operation of its own instrument or row bank. Each of them is then held
back by one cycle, and no message behind them (Latency and rate).

.. list-table::
   :header-rows: 1

   * - event during a refill
     - outcome
   * - CLEAR or SNAP_BEGIN of the instrument
     - The refill is dropped and both flags are clear. A fill already issued
       appends nothing and makes no record.
   * - the side comes to keep 64 levels or loses its last beyond order,
       before the fills
     - The refill is dropped, and a fill that only clears the flag follows.
   * - the same during the fills
     - The fills end, and a fill that only clears the flag follows.
   * - a MODIFY during the fills whose old and new prices are both worse
       than P and which leaves nothing collected
     - The fills end, and a fill that only clears the flag follows. The
       block cannot tell whether that MODIFY took the last beyond order, in
       which case its new price went to a kept level.
   * - migration of the instrument
     - The scan goes on. No fill issues from the start of the migration to
       its marked point, and later fills take the new path. A fill issued
       before the start reaches the book on the old path before the copy
       is taken, so the copy carries the level it appended.
   * - book reset
     - Every request and refill is dropped.

One scan, from its probe to its last fill, issues 2 x 8,192 bucket visits
and 16 CAM rows at full size, up to 66 fills and the probe. The visits and
CAM rows take only slots that messages, replays and copies leave (Latency
and rate), so a scan has no bound in cycles. A visit of one order-table
bank waits while messages take every read of that bank, as messages of
that bank two cycles apart do, and the scan waits with it. With the input
at the full rate and order IDs spread over both banks, a scan reads about
one bucket every 2.5 cycles, so its lap takes about 41,000 cycles. Requests
are served one scan at a time in the order above.

A fill never goes ahead of a message of its own instrument, so an
instrument that takes every message at the full rate, or whose messages
wait in a backlog, gets no refill until its stream pauses.

Integrity faults
~~~~~~~~~~~~~~~~

A level has a 32-bit quantity and a 16-bit count. The beyond counters are 19
bits (orders) and 51 bits (quantity). A change that would take a level's
quantity above 2^32-1 or its count above 65,535 pins the field at that limit.
A change that would take a level's quantity or count, or a beyond counter,
below zero pins the field at zero. Either is an integrity fault. A MODIFY at
the same price takes the old quantity off and then adds the new one, and each
of the two steps is pinned on its own. A level pinned at count zero is still
deleted.

A key that a lookup finds both in a bucket and in the overflow CAM is an
integrity fault too. The block never writes a key twice, so this shows
corrupted table state, and no sequence of messages at the ports produces
it. The operation uses the bucket copy of the order, and the side
held in that copy is the faulting side. This holds for every type that
looks up a key (ADD, SNAP_LEVEL, MODIFY, EXECUTE, CANCEL and DELETE),
including an ADD or SNAP_LEVEL rejected as DUP_ORDER and an EXECUTE or
CANCEL rejected as BAD_QTY. A rejected message makes no ``m_bbo`` record,
so in that case the stale flag first shows on the next record of the
instrument. After a DELETE, or an EXECUTE or CANCEL of the whole quantity,
has removed the bucket copy, the CAM copy is found alone and the next
lookup of the key raises no fault.

The faulting side is marked faulted until the next CLEAR or SNAP_BEGIN of
its instrument, and a faulted side shows stale on every record of its
instrument. The first fault after the fault register is cleared captures
its instrument in ``FAULT`` and sets ``IRQ_STATUS.INTEGRITY``. First means
first at the book stage, which for messages of different instruments on
different paths, or for a message held by a migration, need not be their
order in the stream.

Stale and snapshots
~~~~~~~~~~~~~~~~~~~

A snapshot is open from an accepted SNAP_BEGIN to the next accepted
SNAP_END. A SNAP_BEGIN while a snapshot is open clears the book again and
keeps it open. Messages of every type are processed normally while a
snapshot is open.

A snapshot is clean when no gap and no DISABLED reject has marked its
instrument stale since its latest SNAP_BEGIN, counting a gap carried by the
SNAP_END itself and not one carried by the SNAP_BEGIN (whose marking comes
before the book is cleared).
An instrument becomes stale on a gap on its channel and on a message rejected
as DISABLED. It stays stale until an accepted SNAP_END closes a clean
snapshot. A SNAP_END of a snapshot that is not clean closes the snapshot and
leaves the instrument stale, so a book that lost part of its snapshot is
never shown as fresh.

The stale flag of a record is set when the instrument is stale, or its
snapshot is open, or either side is faulted, after the message's own effect.

Directory and epochs
~~~~~~~~~~~~~~~~~~~~

Each instrument has a directory entry with an enable bit, a channel, a price
band (low and high), a tick size and a hot-request bit. There are two copies
of every entry, the active one and the shadow one. A commit writes the shadow
copy and marks the entry pending. An accepted EPOCH makes every pending entry
active at once, in stream order: every message before the marker is checked
with the old entries and every message after it with the new ones. The epoch
in force becomes the marker's epoch field. An EPOCH that carries a gap makes
the pending entries active first, and the gap then marks instruments by the
new entries. Every record carries the epoch in
force when its message was checked, and the marker's own record carries the
new epoch. After reset and book reset the epoch in force is 0, and every
entry is disabled with channel 0, band 0 to 0, tick size 1 and hot request 0.

The hot-request bit asks for the instrument to be served by one of the 8
hot engines instead of the shared cold path. The path changes latency and
nothing else: every record is the same on either path. Migration below
describes how the binding follows the hot requests.

Migration
~~~~~~~~~

The binding (``BIND e``) follows the hot requests of the active entries.
When an EPOCH marker or an APPLY changes them, the block moves instruments
between the cold path and the engines one at a time, while messages flow.
Each move is a migration, an unbind of an engine whose instrument has no
active hot request or a bind of an instrument that has one and no engine.

A marker acts in the cycle it leaves the first check stage (C0), where it
makes the pending entries active. With the input FIFO and the check stages
empty at its handshake, this is the third cycle after the handshake,
because a COMMIT or READ then waits for C0 to empty (Latency and rate). An
APPLY acts in the cycle its command is taken. Each move is owed from the
marker or APPLY after which the binding and the active hot requests first
differ on it, until its migration ends. A move whose difference goes away
before its migration starts is no longer owed, and a later marker that
brings it back makes it owed again from that marker. A bind of i is also
owed while i is being unbound, and an unbind of i while i is being bound,
when a later marker has changed the request of i during that migration.
That move is owed from the later marker.

While no migration runs, and in the cycle one ends, the next one is chosen
from the moves owed as they stand then:

* a move owed from an earlier marker or APPLY goes before one owed from a
  later one;
* among the moves owed from one marker or APPLY, the unbind of the lowest
  engine goes first, and when there is none, the bind of the lowest
  instrument, to the lowest free engine;
* when the move chosen so is a bind and no engine is free, the first
  unbind by these rules goes first instead.

While every move owed comes from one marker or APPLY, this is the order of
unbinds by engine and then binds by instrument.

A migration of instrument i runs as follows:

1. It starts at most four cycles after the marker or APPLY acts, or in the
   cycle the previous migration ends, but never in a cycle in which the last
   check stage (C2) holds a message of i that the issue stage cannot take.
   The start then comes in the cycle that message leaves, and that message
   goes on along the old path. A CLEAR or SNAP_BEGIN of i that waits for
   its incarnation range waits in the stage before C2 and does not delay
   the start. Messages of i that leave the check stage after the start are held
   back in a replay queue of 16 entries, so a message of i still in the
   input FIFO at the start is held back, and every message of i that left
   before the start goes on along the old path. Other instruments are not
   affected. A message is of i when its instrument field is i and below
   ``INST_COUNT`` and its type field is not EPOCH, whatever its reject
   reason, so BAD_TYPE and SEQ_STALE messages that name i are held back
   too and their REJECT records keep their place among the records of i.
2. When the old path has finished with every earlier message of i and with
   every fill of i issued before the start (a probe included), both
   sides of the book are copied to the new path: levels, beyond counters,
   boundary price, fault and stale bits. ``BIND e`` changes in the cycle
   the copy is taken.
3. After the copy, the held messages are replayed in order on the new path,
   two cycles apart. Messages of i that leave the check stage before the
   copy has been written join the queue behind them, and the check stage
   waits while the queue is full.
4. From the cycle the copy has been written, the check stage holds the next
   message of i, and with it every message behind it in the stream, until
   the queue is empty. This is the drain hold. The migration ends at the
   marked point, the first cycle in which the copy has been written and the
   queue is empty. The held message and later messages of i take the new
   path directly. When the next migration is another one of i, it starts
   in the cycle the held message leaves (step 1), so that message takes
   the new path of this migration.

The drain hold is needed because one instrument issues at most one message
every two cycles, which is the rated input. Its replays would otherwise
leave the queue no faster than its new messages join it, and an instrument
that takes every message would never reach its marked point. The hold
lasts two cycles per queued message, so at most 32 cycles with a full
queue of 16, and the input FIFO takes the messages that arrive meanwhile.

The outcome of every message is that of stream order, exactly as without a
migration, except for the places of the order table that held messages and
later messages of other instruments compete for (Meeting points). The
records of i keep message order. A migration therefore
changes only the latency of the messages of i taken between its start and
its marked point, and of the messages held behind them. A message is held
behind them while one of them, or a message held behind one, is ahead of it
in the stream and keeps it in the input FIFO or the check stages, as a full
issue queue does, and when it follows such a message of its own instrument
through the issue queue.
These are not bound by the latency limits of the Latency and rate section.

The bounds below hold at the rated input (at most one message every two
cycles on ``s_msg``) with ``m_depth`` and ``m_bbo`` ready. They hold whatever
the input FIFO, the issue queue and the check stages hold at the marker,
whatever share of the messages the migrating instrument takes, up to every
message, however closely later markers follow, and also once the FIFO is
full. They hold for every migration, also one that starts at the marked point
of another behind the messages that the drain hold of the other one kept
back.

* The copy is taken within 24 cycles of the start, later only by the
  cycles that the cases listed below add before it.
* A migration costs its instrument at most 32 issue cycles (MIGR_WORST bits
  31:16 give the most). A cycle is lost to the migration when it comes after
  the start and before the first message of i that issues on the new path
  (or up to the marked point, when no message of i is held), the issue stage
  holds output credit, and no message of i issues in it or in the cycle
  before. The copy and a fill are not messages.
* Every migration reaches its marked point within 96 cycles of its start,
  later only by the frames that messages which go ahead of the later
  replays take (below), and within 4,096 cycles of the marker or APPLY
  from which its move is owed. Its length counts from the cycle after that marker or APPLY acts
  to its marked point, both counted (MIGR_WORST bits 15:0 give the
  longest).
* Every message reaches the output queues within 40 cycles of leaving the
  replay queue or the check stage.
* Counted from any cycle in which the input FIFO is empty, ``s_msg_tready``
  is low in at most 32 cycles for each migration that has started since,
  apart from the waits of CLEAR and SNAP_BEGIN in Latency and rate.

The copy waits for the messages of i that left C2 by the start. They are
at most the eight entries of the issue queue. Until the copy they go ahead
of every other queued message, whatever backlog of other instruments
surrounds them, and after them the copy and then the first replay go ahead
of the later replays, fills, walk visits and every queued message but a
due engine message, a prompt cold message that has lost 8 cycles and a
queued message that has waited 25 cycles (Latency and rate). Prompt cold
messages that have lost 8 cycles go ahead of this work in at most two
frames of one migration, and from then on they wait for it too. A queued
message that has waited 15 cycles
leaves its first frame to this work, and its later frames too while every
queued message could still wait two frames more within the bound of 40
cycles above. The messages of i therefore issue two cycles apart from the cycle
after the start, and the copy comes nine cycles after the last of them, so
within 1 + 14 + 9 = 24 cycles when none of them slips. While they issue,
i loses no cycle. From the last of them the copy waits nine cycles and the
first replay nine more, so i loses 16 cycles there. It loses more only in
these cases:

* an engine message keeps its read from this work until the guard has
  held the messages of i and the copy back twice, and the first replay
  twice, each hold costing two frames, so 8 cycles in all;
* a prompt cold message that has lost 8 cycles goes first, and its late
  read or its row bank can hold the next frame, two cycles each time and
  at most twice, so 4 cycles in all;
* a due engine message or a queued message that has waited 25 cycles goes
  first, and its late read or its row bank can hold the next frame, two
  cycles each time;
* the operation of the frame before holds a message of i, the copy or the
  first replay back by its late read or its row bank, one cycle each time;
* a queued message that has waited 15 cycles keeps its second frame, or
  is not held back, while some queued message could not wait two frames
  more.

The first two cases cost at most 8 and 4 cycles, so with them alone a
migration costs i at most 28 cycles. The last three are not bounded by the
issue pick. A
message that goes first and a hold by the frame before can each arise once
for every message of i in the issue queue at the start and once for the
copy and the first replay, and a message that has waited 15 cycles can keep its
frames for as long as such messages follow each other on the row bank or
in the read phase of that work. A backlog of i at the marker
adds none of these cycles. It only adds messages that wait in the replay
queue or behind C2 and issue at the full rate after the copy.

The copy is written eight cycles after it is taken. The replay queue holds
at most 16 messages, and the drain hold takes two cycles for each, so the
marked point comes within 24 + 8 + 32 = 64 cycles of the start, with any
backlog, and later by the frames the drain slips. It slips by two frames
for each of the eight issue-queue entries and for each of the eight holds
of the later replays before their guard lapses (Latency and rate), 32
frames in all, so the marked point comes within 96 cycles of the start,
and later by two frames for each message that goes first during the drain
as above. Without a backlog at most 16 messages of i
reach C2 in the 32 cycles before the copy write, so the queue does not fill. A backlog reaches
C2 at one message per cycle and can fill the queue before the copy write.
C2 then waits on the full queue and the drain hold follows, so the check
stage can be held for more than 32 cycles in one migration. That hold costs
i no issue cycle, because i cannot issue before its first replay and issues
at its full rate during the drain hold.

At most 16 moves can be owed at once, one unbind per engine and one bind
per hot request. A move therefore waits behind at most the 15 others owed
when its marker acts and, by the last rule of the order, one later unbind
for each of the at most 8 binds among them and itself. It ends within
4 + 24 x 96 = 2,308 cycles of its marker, apart from the cycles a start
waits for C2 (step 1) and the frames of the messages that go first during
the drains.

A message that is never held back follows the latency limits as usual.
MIGR_STATUS.BUSY is 1 while the binding differs from the active hot
requests or a migration runs, and MIGR_COUNT counts the marked points.

The input bound follows from the lost cycles. One instrument issues at
most one message every two cycles, which is the rated input, so every two
lost cycles leave one message of i in the FIFO that i cannot make up while
it takes every message. The held messages and the stream behind them wait
in the FIFO, and ``s_msg_tready`` shows a hold only once the FIFO is close
to full. When i takes every message, each migration then keeps
``s_msg_tready`` low for at most as many cycles as it cost i, so at most 32.
When i takes a share s below one, its spare issue slots and those of the
issue stage drain the backlog between migrations. With the FIFO full and
migrations D cycles apart, ``s_msg_tready`` is low for at most L/s - D(1 -
s)/s cycles per migration for L lost cycles, which is at most L because D
is at least L.

The special cases have these outcomes:

* CLEAR and SNAP_BEGIN of i during its migration are held back like any
  other message and keep their place among the held messages. Each message
  carries the incarnation it was checked with, and the orders of i become
  dead when the CLEAR reaches the order table, so the messages held ahead
  of it still find their orders. SNAP_LEVEL and SNAP_END are held in the
  same way, and stale and the open snapshot are decided at the check stage
  in stream order.
* An EPOCH that disables i during its migration leaves the migration
  running and the binding alone. The messages of i rejected as DISABLED are
  held back and replayed like the others, so their REJECT records stay in
  order.
* A side of i marked faulted keeps its fault and its stale records on the
  new path, because the side state travels with the copy. It raises no new
  FAULT or interrupt by moving.
* A gap on the channel of i, a DISABLED reject of i, a SNAP_BEGIN or a
  SNAP_END of i checked between the start and the marked point changes
  the stale state of i in stream order, as without a migration. Each held
  message carries the stale flag decided at its own check stage, and the
  read port shows the change at once. The copy carries the stale flag of
  the last ``m_bbo`` record of i with the side state, so every held
  message produces an ``m_bbo`` record exactly when it would without the
  migration, and with the same stale flag.
* A side of i with a refill open keeps it. The scan goes on across the
  copy, the boundary price P travels with the side state, and the fills
  issue after the marked point on the new path (Rebuild above). No fill of
  i issues from the start to the marked point, and a fill held by the
  migration counts its 64 cycles again from the marked point.
* A marker that changes the hot request of i again during its migration
  does not stop it. When it ends, the binding is compared with the
  requests again, and i migrates back as a migration of its own, whose
  length counts from that marker.
* EPOCH messages, rejected ones included, and messages whose instrument is
  at or above ``INST_COUNT`` belong to no instrument and are never held
  back.
* Book reset drops every migration and every held message. Every
  instrument is then on the cold path, and ``BIND e`` reads 0.

An APPLY holds DIR_BUSY high from the command until the binding follows
the hot requests it made active, and the FIFO head does not move while it
is high, so messages wait in the FIFO as before. The hold acts at the FIFO
output only. Messages already past it go on through the check stage, so a
message of a moving instrument (one whose binding the APPLY changes) held
there leaves and its migration can start. The migrations wait for these
messages (step 1 and the copy above), and they issue only with output
credit. DIR_BUSY is therefore high for at most 200 cycles after the command
at full size, where an APPLY can move 8 instruments off the engines and 8
onto them, not counting the cycles without output credit in which a message
of a moving instrument is past the FIFO and has not issued. Commands
written meanwhile are ignored with ERROR 5. Migrations started by an EPOCH
marker raise neither DIR_BUSY nor ERROR 5, so COMMIT and READ go on during
them.

Records
-------

m_depth record
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 2:0
     - kind
     - 0 LEVEL, 1 CLEAR, 2 INFO, 3 REJECT, 4 FILL
   * - 3
     - side
     - side of the level changes
   * - 7:4
     - reason
     - reject reason, 0 unless REJECT
   * - 11:8
     - type
     - message type as received
   * - 15:12
     - channel
     - message channel
   * - 31:16
     - instrument
     - message instrument as received
   * - 47:32
     - epoch
     - epoch in force
   * - 79:48
     - sequence
     - message sequence
   * - 191:96
     - change 0
     - change at the old-price level
   * - 287:192
     - change 1
     - change at the new-price level
   * - 383:288
     - change 2
     - refill of the last published index

Other bits are zero. The kinds are:

* REJECT for every rejected message;
* CLEAR for an accepted CLEAR or SNAP_BEGIN, which empty both sides;
* INFO for an accepted EPOCH or SNAP_END;
* LEVEL for an accepted ADD, MODIFY, EXECUTE, CANCEL, DELETE or SNAP_LEVEL;
* FILL for a fill (above), which appends one level to one side.

Only LEVEL and FILL records carry changes. Side is 0 in the other kinds. A
change is 96 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 1:0
     - op
     - 0 none, 1 insert, 2 update, 3 delete
   * - 15:8
     - index
     - published index, 0 to 31
   * - 47:16
     - price
     - level price
   * - 79:48
     - quantity
     - level quantity after the message
   * - 95:80
     - count
     - level order count after the message

Unused bits of a change are zero, and a change with op 0 is all zero. A
consumer keeps for each side a list of up to 32 published levels and applies
the changes of a record in the order 0, 1, 2:

* insert at index k puts the level before position k, and drops the last
  entry if the list then has 33 entries;
* update at index k sets the quantity and count of entry k;
* delete at index k removes entry k, and the list shrinks by one.

After every record the list equals the first 32 kept levels of the side.
The changes are produced as follows:

* Change 0 reports the level at the price of the order before the message
  (EXECUTE, CANCEL, DELETE and MODIFY) when that level was at a published
  index. It is an update when the level remains and a delete when its count
  reached zero. Its index is in the list before the message.
* Change 1 reports the level at the price of the order after the message
  (ADD, SNAP_LEVEL and MODIFY) when that level is at a published index after
  the message. It is an insert when the level was not in the published list
  before the message (a new level, or a level that moves up into the last
  published index because a level ahead of it was deleted), and an update
  otherwise. Its index is the level's index after the message.
* A MODIFY at the same price reports one update in change 0 and nothing in
  change 1.
* Change 2 is an insert at index 31 of kept level 31 after the message, when
  changes 0 and 1 leave 31 entries in the list and the side keeps 32 or more
  levels after the message.

A LEVEL record with no change means that the message changed the book beyond
the published levels only.

A FILL record has the side of its fill, the instrument, and the epoch in
force at the check stage when the fill was issued. Because a fill takes its
place among the records of its instrument, that epoch is placed against the
markers like its neighbours: it was put in force by a marker no earlier than
the one in force for the record of the instrument ahead of it on
``m_depth``, and no later than the one in force for the record behind it.
Its type, reason, channel and sequence are zero. Change 1 is an insert at
index k of the appended level when its kept index k is below 32, and the
record has no change otherwise. Changes 0 and 2 are none. A fill that finds
the side keeping 64 levels, or has no level to append, appends nothing and
produces no record.

m_bbo record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - instrument
     - instrument
   * - 31:16
     - epoch
     - epoch in force for the causing message
   * - 35:32
     - channel
     - channel of the causing message
   * - 36
     - stale
     - stale, as defined above
   * - 37
     - crossed
     - both sides present and best bid above best ask
   * - 38
     - locked
     - both sides present and best bid equal to best ask
   * - 39
     - depth-incomplete
     - either side is depth-incomplete
   * - 40
     - bid valid
     - the bid side keeps at least one level
   * - 41
     - ask valid
     - the ask side keeps at least one level
   * - 79:48
     - sequence
     - sequence of the causing message
   * - 111:80
     - bid price
     - level 0 price of the bid side, 0 when not valid
   * - 143:112
     - bid size
     - level 0 quantity of the bid side, 0 when not valid
   * - 175:144
     - ask price
     - level 0 price of the ask side, 0 when not valid
   * - 207:176
     - ask size
     - level 0 quantity of the ask side, 0 when not valid

Other bits are zero. The BBO state of an instrument is the fields from bit
36 to bit 41 and from bit 80 to bit 207. After reset and book reset every
instrument's last published BBO state is all zero. An accepted message or a
fill produces an ``m_bbo`` record exactly when the BBO state after it
differs from the last published BBO state of its instrument, which then
becomes the new one. The record of a fill has the epoch of its FILL record
and zero channel and sequence. Its stale bit is that of the last published
BBO state of its instrument, and it is set when the fill faults a side.
Rejected messages produce none. A gap therefore produces no burst of
records, and the other instruments of the channel show stale on their next
record.

BBO read port
~~~~~~~~~~~~~

A request in cycle t (``s_bbo_rd_valid`` high) returns ``m_bbo_rd_valid``
high in cycle t+2 with ``m_bbo_rd_data`` in the m_bbo layout. The answer is
the last ``m_bbo`` record of the instrument that was queued for output
before cycle t, so bid and ask always come from one update. A record is
queued no later than the cycle in which ``m_bbo`` first presents it, so the
port can show a record that ``m_bbo`` has not presented yet. A request that
meets the queuing of a record of the same instrument in cycle t returns the
older record, also when that record is presented in cycle t, and otherwise
never one older than the last record presented. The stale bit of the answer
is the record's stale bit, ORed with the instrument's live stale state
(stale or snapshot open) in cycle t+1, which is set as soon as a gap, a
DISABLED reject or a SNAP_BEGIN is checked, ahead of the records. An
instrument with no record since reset reads as all zero except instrument,
and an instrument at or above 2,048 reads as all zero. A request made in a
cycle where ``rst_n`` is low or BOOK_RESET is held gets no answer, and
``m_bbo_rd_valid`` is low two cycles later.

During the init walk that follows, the BBO table can still hold records
from before the reset, and the walk clears its entries in ascending order,
one per cycle. Let r be the first cycle after the reset whose request is
answered. A request in cycle t for an instrument i below 2,048 with
t <= r + 1 + i is answered with the instrument and the stale bit set and
every other bit zero. From cycle r + 2 + i on, instrument i reads as one
with no record since reset until its first record. The walk ends before
INIT_DONE rises, so no answer to a request made before INIT_DONE carries a
valid bit, a price or a size.

Order table and hash
--------------------

Live orders are held in 16,384 buckets of 16 ways and a 256-entry overflow
CAM. The bucket of a key is the low 14 bits of the hash below. An order
removed by MODIFY, EXECUTE, CANCEL or DELETE frees its way or entry at once.
The table is rated for 65,536 live orders. The CAM is expected to hold a few
entries at that load.

Orders removed by a CLEAR or SNAP_BEGIN free their CAM entries at once, and
their ways at once for later orders of the same instrument. For every other
instrument such a way stays held until a background walk of the table has
taken the cleared instrument up. The walk works on up to 16 cleared
instruments at a time (OCCUPANCY bits 22:16). A waiting instrument is taken
up when the walk has a free place, which is soon after its CLEAR when few
instruments wait, and otherwise once one of the 16 has finished its pass. A
pass visits every bucket of both banks, one bucket per bank and cycle at
most, so it ends no sooner than 8,192 cycles (half the bucket count) after
its instrument was taken up, and it takes about 32,768 cycles at the rated
input. Once the walk has taken an instrument up, its ways may be freed at
any time, and all of them are free when its pass ends. A new order of the
cleared instrument that takes a way of a bucket frees every way of its
removed orders in that bucket at once. Ways removed by a CLEAR of an
instrument that the walk already works on stay held until the walk takes the
instrument up again after that pass. The ways of an instrument cleared
behind n others are therefore free for everyone within about ceil(n/16) + 1
passes.

A way is free for a new order when it holds no live order and no removed
order of another instrument whose way is still held. An ADD or SNAP_LEVEL
takes a free way of its bucket if there is one, and otherwise a free CAM
entry. With neither, it is rejected with TABLE_FULL.

A way of another instrument's removed order that the walk has taken up but
not yet freed counts as free or as held, so while the bucket has such ways
the order can go to a way or to the CAM, and with the CAM full it can be
accepted or rejected. Software can rely on the two ends:

* an order is never placed in the CAM, or rejected with TABLE_FULL, while
  its bucket has a way that holds no live order and no removed order of
  another instrument;
* an order is always placed in the CAM, or rejected when the CAM is full,
  while every way of its bucket holds a live order or a removed order of
  another instrument that the walk has not yet taken up.

The hash uses the 128-bit key ``K`` from ``HASH_KEY3`` to ``HASH_KEY0``
(``HASH_KEY0`` holds bits 31:0). With ``x`` the 64-bit order ID, ``i`` the
16-bit instrument, ``rotl`` a left rotation of a 64-bit word and ``&`` and
``^`` bitwise:

* ``ka = K[63:0]``, ``kb = K[127:64]``
* ``L = x ^ ka``, ``R = {48'b0, i} ^ kb``
* for ``r`` from 0 to 11: ``f = (rotl(L,1) & rotl(L,8)) ^ rotl(L,2)``,
  ``k = rotl((r even ? ka : kb) ^ 64'h9E3779B97F4A7C15, r)``,
  then ``(L, R) = (R ^ f ^ k, L)``
* ``h = L ^ R``, and the bucket is ``h[13:0]``

The key can only be written while the book is held in reset, so the bucket
of a key never changes while orders are live. An ID sequence built to collide
under a known function spreads over the buckets as random keys do, as long as
the key is secret.

Registers
---------

The register file is a 4 KB AXI4-Lite slave. Every register is 32 bits, and
``wstrb`` must be all ones (partial writes are ignored and answered OKAY).
Address bits 1:0 are ignored. Reads of unlisted addresses return 0, and
writes to them are ignored. Every access gets an OKAY response. A write
takes effect in the cycle before its bvalid.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4F420100
     - block identifier
   * - 0x004
     - CONTROL
     - RW
     - 0
     - bit 0 INTAKE_EN, bit 1 BOOK_RESET. INTAKE_EN acts on
       ``s_msg_tready`` only, and messages already taken are processed.
   * - 0x008
     - STATUS
     - RO
     - 
     - bit 0 INIT_DONE, bit 1 DIR_BUSY
   * - 0x00C
     - INST_COUNT
     - RW
     - 2048
     - bits 15:0, values above 2,048 are stored as 2,048
   * - 0x010 to 0x01C
     - HASH_KEY0 to 3
     - RW
     - 0
     - hash key, written only while BOOK_RESET is 1
   * - 0x020
     - DIR_INDEX
     - RW
     - 0
     - bits 15:0, entry for commit and read
   * - 0x024
     - DIR_CTRL
     - RW
     - 0
     - bit 0 ENABLE, bit 1 HOT, bits 7:4 CHANNEL (staging)
   * - 0x028
     - DIR_BAND_LO
     - RW
     - 0
     - band low (staging)
   * - 0x02C
     - DIR_BAND_HI
     - RW
     - 0
     - band high (staging)
   * - 0x030
     - DIR_TICK
     - RW
     - 1
     - tick size (staging)
   * - 0x034
     - DIR_CMD
     - WO
     - 
     - 1 COMMIT, 2 APPLY, 4 READ
   * - 0x038
     - DIR_STATUS
     - RO
     - 0
     - bit 0 BUSY, bits 7:4 ERROR, bit 8 PENDING of DIR_INDEX
   * - 0x03C
     - DIR_PENDING
     - RO
     - 0
     - number of pending entries
   * - 0x040
     - RB_CTRL
     - RO
     - 0
     - read-back of the active entry, DIR_CTRL layout
   * - 0x044
     - RB_BAND_LO
     - RO
     - 0
     - read-back band low
   * - 0x048
     - RB_BAND_HI
     - RO
     - 0
     - read-back band high
   * - 0x04C
     - RB_TICK
     - RO
     - 0
     - read-back tick size
   * - 0x050
     - EPOCH
     - RO
     - 0
     - bits 15:0, epoch in force at the check stage
   * - 0x054
     - OCCUPANCY
     - RO
     - 0
     - bits 8:0 valid CAM entries, bits 22:16 cleared instruments that the
       table walk is working on (at most 16), bits
       31:24 operations between issue and the book result
   * - 0x058
     - FIFO_LEVEL
     - RO, write clears
     - 0
     - bits 9:0 messages held in the input FIFO now, counting up to 4 in
       its read-ahead stage (so at most 516), bits 25:16 highest number
       since reset or since the last write to this address (a write sets it
       to the present number)
   * - 0x05C
     - CAM_HWM
     - RO, write clears
     - 0
     - bits 8:0 highest number of valid CAM entries since reset or since the
       last write to this address (a write sets it to the present number)
   * - 0x060
     - FAULT
     - RO
     - 0
     - bit 31 VALID, bits 20:16 CAUSE of the first fault (table below),
       bits 15:0 first faulting instrument
   * - 0x064
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 INTEGRITY
   * - 0x068
     - IRQ_ENABLE
     - RW
     - 0
     - bit 0 INTEGRITY
   * - 0x06C
     - FAULT_COUNT
     - RO
     - 0
     - integrity faults, wrapping (Counters below)
   * - 0x070
     - SEQ_SYNC
     - RO
     - 0
     - bit c set when channel c is synchronized
   * - 0x074
     - STALE_COUNT
     - RO
     - 0
     - bits 11:0 instruments that are stale, sampled (Counters below)
   * - 0x078
     - COUNT_CLEAR
     - WO
     - 
     - a 1 clears a group of counters: bit 0 REJ_COUNT, bit 1 ACC_COUNT,
       bit 2 GAP_COUNT, bit 3 FAULT_COUNT
   * - 0x07C
     - COUNT_HIGH
     - RO
     - 0
     - bits 15:0 high bits (47:32) of the ACC_COUNT whose low word was
       read last
   * - 0x080 + 4(r-1)
     - REJ_COUNT r
     - RO
     - 0
     - REJECT records of reason r, r from 1 to 11, wrapping
   * - 0x0AC
     - ORDER_COUNT
     - RO
     - 0
     - bits 18:0 orders held in the order table (Counters below)
   * - 0x0C0 + 4e
     - BIND e
     - RO
     - 0
     - bit 31 BOUND, bits 15:0 instrument served by hot engine e, e from 0
       to 7
   * - 0x0E0
     - MIGR_STATUS
     - RO
     - 0
     - bit 0 BUSY, the binding differs from the active hot requests or a
       migration runs
   * - 0x0E4
     - MIGR_COUNT
     - RO
     - 0
     - marked points reached, wrapping
   * - 0x0E8
     - MIGR_WORST
     - RO, write clears
     - 0
     - bits 15:0 longest migration in cycles, from the cycle after the
       marker or APPLY from which its move is owed (Migration above) to its
       marked point, both counted, bits 31:16 most issue cycles that one
       migration cost its instrument (Migration above), each saturating at
       65,535
   * - 0x0F0
     - RESCAN_STATUS
     - RO
     - 0
     - bit 0 BUSY, a scan is open, bits 27:16 sides waiting for a refill
   * - 0x0F4
     - RESCAN_COUNT
     - RO
     - 0
     - refills that appended a level, wrapping
   * - 0x0F8
     - RESCAN_ABORT
     - RO
     - 0
     - served requests that appended no level, wrapping
   * - 0x100 + 4c
     - SEQ_LAST c
     - RO
     - 0
     - last sequence of channel c, c from 0 to 15
   * - 0x140 + 4(t-1)
     - ACC_COUNT t
     - RO
     - 0
     - bits 31:0 of the 48-bit count of accepted messages of type t, t
       from 1 (ADD) to 10 (EPOCH), wrapping
   * - 0x180 + 4c
     - GAP_COUNT c
     - RO
     - 0
     - messages with a gap on channel c, c from 0 to 15, wrapping

``DIR_CMD`` commands:

* COMMIT copies the staging registers into the shadow copy of entry
  ``DIR_INDEX`` and marks it pending. BUSY is high until the commit is
  complete (at most 100 cycles), and commands written while BUSY is high
  are ignored with ERROR 5. BUSY is also high from reset and book reset
  until INIT_DONE, so commands written then are ignored with ERROR 5.
* APPLY makes every pending entry active at once. It is refused with ERROR 3
  while INTAKE_EN is 1. It is meant for the initial load. The binding then
  follows the new hot requests by migrations (Migration above), and BUSY
  stays high until the last one has ended, within the bound given in
  Migration. Messages taken meanwhile wait in the FIFO.
* READ copies the active copy of entry ``DIR_INDEX`` to the read-back
  registers.

ERROR is that of the last command: 0 none, 1 tick size zero, 2 more hot
requests than engines, 3 APPLY while INTAKE_EN is 1, 4 DIR_INDEX at or above
2,048, 5 command while BUSY. When several apply, ERROR is the first of 5,
4, 1, 2 and 3. Other values of DIR_CMD are ignored and leave ERROR. A
refused command changes no entry. The hot
request count is taken over the pending copy of pending entries and the
active copy of the others, and may not exceed 8.

A commit and an EPOCH marker that meet at the directory make the entry active
either at that marker or at the next one. Software that needs to know reads
PENDING after the commit and watches ``EPOCH``. Two commits to one entry
before a marker leave the second.

A write to ``MIGR_WORST`` clears both fields, and a migration that ends
in the cycle of the write leaves its own figures in them.

``REJ_COUNT`` counts the REJECT records handed to the output queue.
RESCAN_STATUS.BUSY is high from the serving of a request until the request
is counted, and its waiting field counts the sides in the queue, saturating
at 4,095. Every served request is counted once, in RESCAN_COUNT when at
least one of its fills appended a level (so its refill produced at least
one FILL record) and in RESCAN_ABORT otherwise. RESCAN_ABORT therefore
counts the requests found at the probe to need no refill, those dropped by
a CLEAR or SNAP_BEGIN, by a side that came to 64 levels or lost its beyond
orders, or by a MODIFY that left nothing collected, all before any fill
appended, and those whose scan collected no price. BUSY falls in the cycle
in which the request is counted, at most four cycles after its last fill,
or the CLEAR or SNAP_BEGIN that dropped it, has acted on the book.
``FAULT`` and ``IRQ_STATUS.INTEGRITY`` are cleared together by writing 1 to
``IRQ_STATUS`` bit 0.

Counters
~~~~~~~~

Every counter and status field is a register of the block. Each event
reaches the register file through one or two registers, so a counter moves
one to three cycles after its event, and a read returns the counters as they
stand in the cycle its address is taken. Every accepted message yields
exactly one record, so once the block is idle the sum of ACC_COUNT and
REJ_COUNT over all types and reasons equals the beats taken on ``s_msg``
since the counters were last cleared, as long as no counter has wrapped.

.. list-table::
   :header-rows: 1

   * - counter
     - width
     - at its limit
     - cleared by
     - counts
   * - REJ_COUNT r
     - 32
     - wraps
     - reset, book reset, COUNT_CLEAR bit 0
     - REJECT records of reason r handed to the output queue
   * - ACC_COUNT t
     - 48
     - wraps
     - reset, book reset, COUNT_CLEAR bit 1
     - records of kind LEVEL, CLEAR or INFO with type t handed to the output
       queue, one for each accepted message of type t (FILL records are not
       counted)
   * - GAP_COUNT c
     - 32
     - wraps
     - reset, book reset, COUNT_CLEAR bit 2
     - messages on channel c whose sequence is more than one above the last
       one, counted as they leave the check stage, whether they are later
       rejected or not
   * - FAULT_COUNT
     - 32
     - wraps
     - reset, book reset, COUNT_CLEAR bit 3
     - operations (messages and fills) that raise an integrity fault,
       including those that FAULT does not capture, one for each operation
       and two when both paths fault in one cycle
   * - MIGR_COUNT, RESCAN_COUNT, RESCAN_ABORT
     - 32
     - wrap
     - reset, book reset
     - as in the register table
   * - MIGR_WORST fields
     - 16
     - saturate
     - reset, book reset, a write
     - as in the register table

A 48-bit counter is read low word first. A read of ``ACC_COUNT t`` returns
bits 31:0 and copies bits 47:32 of the same counter, as they stand in the
same cycle, into ``COUNT_HIGH``, which keeps them until the next read of an
``ACC_COUNT`` address or a reset or book reset. A read of ``COUNT_HIGH``
then completes the value without tearing, however much traffic passes
between the two reads. A second reader that reads an ``ACC_COUNT`` between
the two reads replaces the snapshot, so software that reads from more than
one context must keep the two reads together.

A write of ``COUNT_CLEAR`` clears every group whose bit is 1 and leaves the
others. The clear takes effect in the cycle the write is done, one cycle
before ``bvalid``. An event that reaches a counter in that same cycle is
counted after the clear, so the counter reads 1 (or 2 for two faults in one
cycle) and no event is lost or counted twice across a clear. A read taken
after the write response sees the cleared counters. Writing 0 does nothing.

The level registers are not counters and are never cleared by
``COUNT_CLEAR``:

* ``ORDER_COUNT`` is the number of order-table ways and overflow CAM entries
  that hold an order. It counts every live order. After a CLEAR or
  SNAP_BEGIN it also counts the ways of the removed orders until the table
  walk, or a later write to their bucket, frees them (their CAM entries are
  freed at once), so it equals the number of live orders whenever the walk
  holds no cleared instrument (``OCCUPANCY`` bits 22:16 zero in two reads
  at least 64 cycles apart with the input quiet). It moves within four
  cycles of an operation's order-table decision and never exceeds 262,400.
  Reset and book reset set it to 0 with the init walk.
* ``STALE_COUNT`` is the number of instruments whose stale flag (Stale and
  snapshots above) is set. An open snapshot or a faulted side alone does
  not count. The flags are summed 64 instruments per cycle, and the sum
  is published when every instrument has been added, every 32 cycles at
  full size. The register therefore shows each change of a stale flag
  within 66 cycles, and with no message checked during the last 66 cycles it
  equals the number of stale instruments exactly.
* ``FIFO_LEVEL``, ``CAM_HWM`` and ``OCCUPANCY`` are as in the register
  table. Their high marks are cleared by a write to their own address only.

Integrity-fault interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~

The first integrity fault after ``IRQ_STATUS.INTEGRITY`` is cleared
captures the operation's instrument and cause in ``FAULT``, sets
``FAULT.VALID`` and sets ``IRQ_STATUS.INTEGRITY``. Later faults leave
``FAULT`` alone and are only counted in ``FAULT_COUNT``. The ``irq`` output
is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. It is a level, driven
straight from the two registers, and it falls in the cycle after the
clearing write is done or after ``IRQ_ENABLE`` is written 0. Setting
``IRQ_ENABLE`` while the status is set raises ``irq`` at once.

CAUSE holds every cause found by the captured operation:

.. list-table::
   :header-rows: 1

   * - bit of FAULT
     - cause
     - raised when
   * - 16
     - LEVEL_OVER
     - a kept level's quantity would pass 2^32-1 or its count 65,535
   * - 17
     - LEVEL_UNDER
     - a kept level's quantity or count would fall below zero
   * - 18
     - BEYOND_OVER
     - a beyond counter would pass its limit (2^19-1 orders or 2^51-1
       quantity)
   * - 19
     - BEYOND_UNDER
     - a beyond counter would fall below zero
   * - 20
     - DUP_KEY
     - the key of a message is live both in a way of its bucket and in the
       overflow CAM

No other condition raises an integrity fault. When the cold path and an
engine fault in one cycle, ``FAULT`` takes the operation of the cold path.
A fault that arrives in the cycle of the clearing write is captured, so the
status stays set and ``FAULT`` holds the new fault.

Software recovers a faulted instrument as follows:

1. Read ``FAULT`` for the instrument and cause, and ``FAULT_COUNT`` to see
   whether other faults followed.
2. Have the feed send a CLEAR, or a snapshot (SNAP_BEGIN, SNAP_LEVEL
   messages, SNAP_END), for the instrument. The faulted mark of both sides
   goes with its SNAP_BEGIN or CLEAR, and the instrument shows stale until
   the snapshot closes clean, as for any snapshot.
3. Write 1 to ``IRQ_STATUS`` bit 0 to clear ``FAULT`` and the status.

The steps may be taken in any order. ``irq`` stays high from the capture
until step 3 whatever the instrument does, because neither CLEAR nor a
snapshot touches the status. A faulted side raises no new fault by itself,
and a migration of the instrument raises none either, so clearing the
status before the instrument is recovered raises ``irq`` again only for a
new faulting operation. Book reset clears ``FAULT``, the status and
``FAULT_COUNT`` and keeps ``IRQ_ENABLE``.

Reset, init and book reset
--------------------------

After ``rst_n`` the block runs an init walk that writes every order-table
bucket, book row, directory entry and BBO-table entry empty, and STATUS
INIT_DONE rises when it is complete (about 8,200 cycles at full size).
``s_msg_tready`` is low until INIT_DONE and while INTAKE_EN is 0.

Writing BOOK_RESET to 1 holds every unit except the register file in reset
and drops every message and record in flight, including records not yet
taken from ``m_depth`` and ``m_bbo``. ``m_depth_tvalid``, ``m_bbo_tvalid``
and ``s_msg_tready`` are low while it is held, from the cycle in which the
write's ``bvalid`` is presented, which is the first cycle in which CONTROL
reads BOOK_RESET = 1. Writing it back to 0 starts the init walk. The
registers CONTROL, INST_COUNT, HASH_KEY, the staging registers, IRQ_ENABLE
and the high marks of FIFO_LEVEL and CAM_HWM keep their values. The
channels, epoch, stale and snapshot state, directory, binding, reject
counters, ACC_COUNT, GAP_COUNT, FAULT_COUNT, COUNT_HIGH, ORDER_COUNT,
STALE_COUNT, MIGR_COUNT, MIGR_WORST, FAULT and IRQ_STATUS start again as
after reset. No event is counted while BOOK_RESET is held.

Meeting points
--------------

These are the places where two requests meet on one resource, with the
outcome.

* Two messages on one bucket, one instrument or one book row: the outcome is
  that of stream order, whatever their spacing, including back-to-back
  beats.
* A message and a table-walk visit on one bucket: the visit frees only slots
  of cleared instruments, and the message sees the bucket after the visit
  when the visit was issued first.
* An ADD of one instrument and the ways of orders that a CLEAR or
  SNAP_BEGIN of another instrument removed, on one bucket: until the walk
  has taken the cleared instrument up, those ways are held and the ADD is
  placed in the CAM, or rejected with TABLE_FULL if the CAM is full. From
  then until they are freed, the ADD may take such a way or go to the CAM,
  so the outcome depends on the walk's progress (Order table and hash).
* A BBO read and the queuing of a record of the same instrument in one cycle:
  the read returns the older record.
* A directory commit and an EPOCH marker: the entry becomes active at that
  marker or the next one, as above.
* A CSR write to the hash key while the book is not held in reset is
  ignored.
* Book reset under traffic drops every message in flight, and records
  already taken by the consumer stand. The counters restart at zero, and
  records dropped in flight are counted neither before nor after.
* A ``COUNT_CLEAR`` write and an event on one of the cleared counters in
  one cycle: the clear goes first and the event is counted after it
  (Counters above).
* A read of a counter and its event in one cycle: the read returns the
  value before the event.
* A read of ``ACC_COUNT t`` and an event of type t in one cycle: both words
  are taken before the event, so the two halves always belong together.
* The clearing write of ``IRQ_STATUS`` and an integrity fault in one cycle:
  the fault is captured and the status stays set.
* Messages held by a migration and later messages of other instruments
  that compete for the places of one bucket or of the overflow CAM: the
  later messages can reach the order table first, up to the replay of the
  held ones, and the outcome is that of the order in which they reach it. A
  held DELETE, or EXECUTE or CANCEL of the whole quantity, can therefore
  free its way or CAM entry, and a held CLEAR or SNAP_BEGIN its CAM
  entries, after a later ADD or SNAP_LEVEL has gone to the CAM or been
  rejected with TABLE_FULL. A held
  ADD or SNAP_LEVEL can take a place that a later message frees, or lose
  the last free place of its bucket or of the CAM to a later one. The same
  holds without a migration for the CAM alone, between messages of
  different instruments on different buckets that wait in the issue stage
  together, because one can issue ahead of the other. OCCUPANCY, CAM_HWM
  and ORDER_COUNT follow the order of the table. Nothing else depends on
  the order of messages of different instruments.
* A read of ``BIND e`` and the copy of a migration on engine e: ``BIND e``
  changes in the cycle the copy is taken, before the held messages are
  replayed.

Latency and rate
----------------

``s_msg`` takes one beat per cycle into a 512-entry FIFO and the block
sustains one message every two cycles, whatever the mix of instruments, also
when every message is for one instrument. ``s_msg_tready`` falls only when
the FIFO is close to full, which does not happen at one message every two
cycles with the outputs ready, except by the migration backlog of an
instrument that takes every message, or most of them while migrations follow
each other closely (Migration). A CLEAR or SNAP_BEGIN
never waits for other instruments, however many have been cleared. It waits
only when seven earlier CLEARs and SNAP_BEGINs of its own instrument are
still held by the table walk (above), because the instrument then has no
incarnation left. Each of them is released one pass after the walk has
reached the instrument, so the eighth CLEAR of one instrument within about
ceil(n/16) + 1 passes, with n cleared instruments ahead of it, can hold the
input, and the FIFO then fills behind it. A backlog left in the FIFO by a
stall drains while the input runs at the rated rate, unless every message is
for one instrument, whose messages issue at most one every two cycles.

From the handshake of a message to ``m_bbo_tvalid`` of its record, with the
outputs ready and the input at no more than the rated rate, the latency is at
most 24 cycles on the cold path and at most 14 cycles for an instrument
bound to a hot engine. The messages that a migration holds back, and those
behind them (Migration), and the messages behind a CLEAR or SNAP_BEGIN
that waits for its incarnations (above) are not bound by these limits. With
nothing ahead of
it, a record is presented 13 cycles after the handshake on either path, on
both ``m_depth`` and ``m_bbo``, and the issue stage delays a hot message by
one cycle at most, whatever waits in the issue queue.

A COMMIT or READ of the directory takes the directory RAM in a cycle in
which the first check stage (C0) holds no message, so it delays no message.
At the rated input with the FIFO empty such a cycle comes at once or in the
next cycle. Behind a FIFO backlog, such as the drain hold of a migration
leaves, C0 can stay busy, and the command then waits at most 16 cycles and
holds the message in C0 for one cycle. Either way the command ends within
the 100 cycles of BUSY.

Internal work gives way to messages. A walk visit (the table walk and the
reads of a scan) takes only an issue cycle that no message, replay or copy
can use, and never one in which it would take the order-table read or the
row bank that a waiting message, the next replay or the message behind in
the check stage needs in the next cycle. A fill takes such cycles too, and
one that has waited 64 cycles may also take a cycle that messages of other
instruments could use, when each of them can then issue in the next cycle
with its read in the same cycle as before and none is two cycles behind a
message of its own instrument or row bank (Rebuild). That costs such a
message one cycle and no message behind it any. Messages that read one
order-table bank and arrive two cycles apart take every read of that bank,
so the walk of that bank waits for as long as they do, however long that
is, and only the release of incarnations and the scans wait with it.

The issue stage counts the cycles each message has lost since it was
written into the FIFO, in the FIFO, the check stages and the issue queue. A
message that has lost no more than its margin (none for an engine, whose
one spare cycle is left to the issue stage, and 11 cycles for the cold
path) is served within its limit ahead of messages that
have lost more, which come out of a backlog and are served by age. One of
those goes ahead of the prompt messages only once it has waited 25 cycles
in the issue queue, so that it still issues within 30 cycles of leaving the
check stage (Migration). A message that follows a queued message of its
own instrument from a backlog cannot go before it and counts with that
backlog, and a cold message that reached the issue queue within its margin
keeps its place ahead of the backlog until it issues. The last of the eight
queue entries is kept for a message of an engine, so a queue full of cold
messages never holds one back in the check stage.

Records of both paths enter one queue per stream in the order their
operations issued, at most one per cycle, so a record never waits behind a
record of the other path that issued after it, and a record ahead of it in
the queue delays it only while that record is not taken.

Configurations
--------------

.. list-table::
   :header-rows: 1

   * - parameter
     - full
     - pnr
     - formal
   * - instruments
     - 2,048
     - 256
     - 2
   * - levels kept and published per side
     - 64, 32
     - 64, 32
     - 4, 2
   * - buckets x ways
     - 16,384 x 16
     - 1,024 x 16
     - 4 x 4
   * - overflow CAM entries
     - 256
     - 16
     - 2
   * - instruments purged by the walk at a time
     - 16
     - 8
     - 2
   * - ingress FIFO
     - 512
     - 512
     - 4
   * - feed channels
     - 16
     - 16
     - 2

In the smaller configurations the instrument limit, the bucket bits of the
hash (``h[9:0]`` in pnr, ``h[1:0]`` in formal), the published index range
and the default INST_COUNT scale with the table. In the formal configuration
the channel is the low bit of the channel field.
