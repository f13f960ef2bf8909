Balsam-OBB microarchitecture
============================

The block is one clock domain at 533 MHz (1,876 ps). Messages arrive at most
one every two cycles, and the issue stage can start one operation per cycle.
The spare half of the issue capacity carries internal work, which today is
the order-table walk. After issue every path has a fixed latency and nothing
stalls, so all flow control sits ahead of issue.

.. code-block:: text

   s_msg -> ob_ingress -> ob_hzd -> ob_otab -> ob_cold -> ob_pub -> m_bbo, m_depth
            (seq, hash,   (queue,   (bucket    (rows,     (queues,  BBO read port
             FIFO, check)  issue)    RMW, CAM)  ob_side,   BBO table)
                |            ^         ^        ob_rank)
             ob_idir     ob_rebuild ---+
   s_csr <-> ob_csr (configuration, status, counters, irq)

Every unit uses ``rtl/ob_defs.vh`` for its sizes, field positions and codes.
The configuration is chosen at build time by ``OB_CFG_PNR`` or
``OB_CFG_FORMAL`` and defaults to the full one.

Common signals
--------------

Every unit but ob_csr takes ``clk`` and ``book_rst``. ``book_rst`` is the
synchronous active-high reset that ob_csr drives from ``rst_n`` and
CONTROL.BOOK_RESET, registered once. Every unit that owns RAM runs its own
init walk after ``book_rst`` falls and raises ``init_done`` when it is
complete. The top ANDs them into ``init_done_all``.

A phase bit ``phase``, driven by ob_hzd, toggles every cycle and is 0 in the
first cycle after ``book_rst``. Order-table bank b and row bank r read in
cycles where ``phase`` equals b or r, and write in the others.

Pipeline
--------

Cycle names are relative to a message or an operation. I0 is the cycle after
the ``s_msg`` handshake. T0 is the cycle in which ob_hzd presents the
operation on the issue bus.

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - I0
     - ingress
     - input register
   * - I1
     - ingress
     - sequence check, hash rounds 0 to 5
   * - I2
     - ingress
     - hash rounds 6 to 11, FIFO write or bypass
   * - C0
     - ingress
     - FIFO read, directory read, BAD_INSTRUMENT, EPOCH flip
   * - C1
     - ingress
     - decode, state read and update, band compare, tick multiply first
       half, CLEAR purge reservation
   * - C2
     - ingress
     - tick multiply second half and limit compare, operation to the issue
       queue
   * - T0
     - hzd, otab, cold
     - issue bus valid, bucket read of bank ``phase``
   * - T1
     - otab, cold
     - bucket data, way and CAM compare, row read if ``phase`` is the row
       bank
   * - T2
     - otab, cold
     - decision, first free way and CAM entry, row read if not done in T1
   * - T3
     - otab, cold
     - decision bus valid, bucket write, side act stage A1
   * - T4
     - cold
     - side act stage A2
   * - T5
     - cold
     - result row, record formatting, row write if ``phase`` is not the row
       bank
   * - T6
     - cold, pub
     - result bus valid, row write if not done in T5, output queue write
   * - T7
     - pub
     - ``m_depth_tvalid`` and ``m_bbo_tvalid`` when the queues were empty

The path from the handshake to ``m_bbo_tvalid`` is 15 to 17 cycles with
empty queues, against the limit of 24.

Two-bank RAM phases
~~~~~~~~~~~~~~~~~~~

The order table is two banks of single-port RAM, split by ``bucket[0]``. An
operation that reads the table issues only in a cycle where ``phase`` equals
its bank. Its read is in T0 and its write in T3, which is always a write
phase of the same bank, so the bank never sees a read and a write in one
cycle. Operations on one bank are at least two cycles apart, so a later
operation on the same bucket issues at T0+2 at the earliest. Its bucket data
arrives in T1, when the earlier operation is in T3 with the bucket image it
writes, and ob_otab forwards that whole image. The CAM is flops and is
written in T3. A decision in T2 sees the CAM write of the operation in T3.

The book rows are two phase banks per side, split by ``instrument[0]``. The
row read is placed in T1 or T2, whichever has ``phase`` equal to the row
bank, and the write in T5 or T6, whichever has ``phase`` unequal to it.
ob_hzd keeps two operations that use one row bank at least two cycles apart,
so reads and writes of a bank never collide. A later operation on the same
instrument can read the row before the earlier one has written it, and
ob_cold forwards result rows to the A1 stage from the operations in T5, T6
and T7.

Internal interfaces
-------------------

The bus formats are fixed in ``ob_defs.vh``. An operation (``OB_OP_*``,
240 bits) carries the message fields and the results of the check stage. The
decision (``OB_DEC_*``, 138 bits) carries what the book path must do.

.. list-table:: ob_ingress
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``s_msg_*``
     - in/out
     - message stream
   * - ``cfg_intake_en``, ``init_done_all``
     - in
     - ``s_msg_tready`` is low unless both are high
   * - ``cfg_inst_count[15:0]``, ``cfg_hash_key[127:0]``
     - in
     - configuration
   * - ``dir_rd_valid``, ``dir_rd_inst``
     - out
     - C0 directory read
   * - ``dir_rd_entry[OB_DIR_W-1:0]``
     - in
     - C1 active entry of the instrument read in C0
   * - ``st_inc``, ``st_stale``, ``st_snap_open``
     - in
     - C1 state of the instrument read in C0
   * - ``epoch_flip``
     - out
     - C0 pulse for an accepted EPOCH
   * - ``st_upd_valid``, ``st_upd_inst``, ``st_upd_open``, ``st_upd_close``,
       ``st_upd_adv_inc``
     - out
     - C1 state update when the message leaves C1
   * - ``gap_valid``, ``gap_chan[3:0]``
     - out
     - C1 gap marking, with the same timing
   * - ``clr_req_valid``, ``clr_req_inst``, ``clr_req_inc``,
       ``clr_req_ready``
     - out, in
     - C1 purge reservation of an accepted CLEAR or SNAP_BEGIN, held until
       ready
   * - ``chk_valid``, ``chk_op``, ``chk_ready``
     - out, in
     - operation to the issue queue
   * - ``seq_last[16*32]``, ``seq_sync[16]``, ``epoch_cur[15:0]``
     - out
     - status

.. list-table:: ob_idir
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``dir_rd_*``, ``st_*``, ``epoch_flip``, ``st_upd_*``, ``gap_*``
     - 
     - the ingress side above
   * - ``live_stale[OB_INST-1:0]``
     - out
     - stale or snapshot open, per instrument, to ob_pub
   * - ``stg_index``, ``stg_ctrl``, ``stg_band_lo``, ``stg_band_hi``,
       ``stg_tick``
     - in
     - staging registers
   * - ``cmd_commit``, ``cmd_apply``, ``cmd_read``
     - in
     - command pulses
   * - ``cfg_intake_en``
     - in
     - APPLY is refused while high
   * - ``dir_busy``, ``dir_error[3:0]``, ``dir_pending_bit``,
       ``dir_pending_count[15:0]``
     - out
     - command status
   * - ``rb_ctrl``, ``rb_band_lo``, ``rb_band_hi``, ``rb_tick``
     - out
     - read-back
   * - ``init_done``
     - out
     - both copies written disabled

.. list-table:: ob_hzd
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``chk_*``
     - in/out
     - operations from ob_ingress into a eight-entry issue queue
   * - ``walk_req_valid[1:0]``, ``walk_req_row0``, ``walk_req_row1``,
       ``walk_req_ready[1:0]``
     - in, out
     - walk visit per bank, ready in the cycle the visit issues
   * - ``credit_depth_ret``, ``credit_bbo_ret[1:0]``
     - in
     - output queue credits returned by ob_pub
   * - ``iss_valid``, ``iss_op``
     - out
     - issue bus, registered, in T0
   * - ``phase``
     - out
     - phase bit
   * - ``inflight[7:0]``
     - out
     - operations between T0 and T6, for status

.. list-table:: ob_otab
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``iss_valid``, ``iss_op``
     - in
     - T0 operation
   * - ``purge_valid[P]``, ``purge_inst[P*OB_INST_W]``,
       ``purge_base[P*3]``, ``purge_dead[P*3]``
     - in
     - purge table from ob_rebuild
   * - ``dec_valid``, ``dec_op``, ``dec_info``
     - out
     - T3 decision, registered, for every operation issued
   * - ``cam_used[OB_CAM_W:0]``
     - out
     - CAM occupancy
   * - ``init_done``
     - out
     - every bucket written empty

.. list-table:: ob_rebuild
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``clr_req_*``
     - in/out
     - purge reservation from ob_ingress
   * - ``dec_valid``, ``dec_op``
     - in
     - T3 decisions, for commits of CLEAR and SNAP_BEGIN and finished
       visits
   * - ``purge_*``
     - out
     - purge table to ob_otab, registered
   * - ``walk_req_*``
     - out/in
     - walk visits to ob_hzd
   * - ``purge_used[OB_PURGE_W:0]``
     - out
     - status

.. list-table:: ob_cold
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``phase``, ``iss_valid``, ``iss_op``
     - in
     - T0 operation, to place the row read
   * - ``dec_valid``, ``dec_op``, ``dec_info``
     - in
     - T3 decision
   * - ``res_valid``, ``res_depth[OB_DREC_W-1:0]``, ``res_bbo_valid``,
       ``res_bbo[OB_BREC_W-1:0]``
     - out
     - T6 records of a message; ``res_valid`` for every message, never for
       internal work
   * - ``fault_valid``, ``fault_inst[15:0]``
     - out
     - integrity fault of the record in T6
   * - ``init_done``
     - out
     - every row and side state written empty

.. list-table:: ob_side (one side, two stages)
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``in_valid``, ``in_side``, ``in_clear``
     - in
     - A1 operation, side 0 bid (descending), 1 ask (ascending)
   * - ``in_row[OB_ROW_W-1:0]``, ``in_state[OB_SIDE_W-1:0]``
     - in
     - A1 row and side state
   * - ``in_sub_*``, ``in_add_*``
     - in
     - the two update units, fields as in the decision
   * - ``out_valid``, ``out_row``, ``out_state``
     - out
     - A3 result, registered at the end of A2
   * - ``out_chg0``, ``out_chg1``, ``out_chg2``
     - out
     - A3 changes in the m_depth change layout
   * - ``out_kept[OB_LEVEL_W:0]``, ``out_fault``
     - out
     - A3 kept depth and fault of this operation

.. list-table:: ob_pub
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``res_*``
     - in
     - records from the book path
   * - ``m_depth_*``, ``m_bbo_*``
     - out/in
     - output streams from 32-entry queues
   * - ``s_bbo_rd_*``, ``m_bbo_rd_*``
     - in, out
     - BBO read port
   * - ``live_stale``
     - in
     - from ob_idir
   * - ``credit_depth_ret``, ``credit_bbo_ret[1:0]``
     - out
     - credits to ob_hzd
   * - ``init_done``
     - out
     - BBO table written empty

Issue
-----

ob_hzd holds operations from the check stage in an eight-entry queue and
issues at most one operation per cycle from the queue, from the operation
arriving from C2, or from the walk. The oldest candidate that can issue goes
first. A candidate may pass older ones of other instruments, but never an
older operation of its own instrument, an older operation on its bucket or an
older EPOCH, so each instrument and each bucket see stream order. Strict
in-order issue would give an average spacing of exactly two cycles at the
rated input, because half of all messages wait one cycle for their bank phase
and half of the rest wait for their row bank, so any queue in the FIFO would
never drain. An operation can issue when:

* it reads the order table (``OB_OP_USE_OTAB``) and ``phase`` equals its
  bank, or it does not read the table;
* it uses a row (``OB_OP_USE_ROW``) and the operation issued in the previous
  cycle did not use the same row bank, which also keeps two operations of one
  instrument two cycles apart;
* it is a message and both credit counters are above zero.

A walk visit issues when no queued operation can, and a visit that has
waited 64 cycles goes ahead of the queue in the next cycle where it can
issue. Each credit counter starts
at 32 and falls by one for every message issued. ob_pub returns a depth
credit when ``m_depth`` takes a record and a BBO credit when ``m_bbo`` takes a
record or when a message produces no ``m_bbo`` record.

Check stage
-----------

The FIFO head moves into C0 at most every other cycle, so the state that C1
updates is read by the next message in its own C1 without forwarding. The
tick test does not divide. With the tick size ``t = o * 2^s`` (o odd), the
directory holds ``s``, the inverse ``inv`` of ``o`` modulo 2^32, and
``limit = floor((2^32-1)/o)``. A price p is a multiple of t exactly when the
low s bits of p are zero and ``((p >> s) * inv) mod 2^32 <= limit``. ob_idir
computes ``inv`` and ``limit`` at commit with a sequential multiply and a
shift-subtract loop.

A CLEAR or SNAP_BEGIN reserves its purge entry in C1, where it waits while
ob_rebuild cannot take it. The incarnation of the instrument advances with
the reservation, so every later message carries the new incarnation.

Order table
-----------

A slot (``OB_SLOT_*``) is live for an operation when it is valid, its key
matches and its incarnation equals the operation's. A slot is free when it
is not valid or when it is dead, meaning that the purge table has an entry
for its instrument whose dead range holds its incarnation. The first free
way and the first free CAM entry come from daisy-chain concentrators after
the reference paper's space-division constructions (section 4.1). A hit in
both a way and the CAM is an integrity fault, and the way is used.

The purge table has one entry per instrument with recent clears: a base
incarnation, a reserved count and a dead count. A CLEAR reserves in C1 and
commits in T3, when every earlier operation of the instrument has passed the
table, and the dead count then covers the old incarnation. The commit also
invalidates every CAM entry of the instrument. The walk then visits every
bucket of both banks and frees dead slots. An entry retires once every
bucket of both banks has been visited with a decision after its last commit.
A CLEAR waits while its instrument would have eight reserved incarnations,
or while the table is full and the instrument has none.

Book rows
---------

Each side row is 64 levels of 80 bits split over 16 RAM banks of 320 bits,
and each side state is 96 bits beside it. One side datapath, ob_side, acts on
the side named by the decision. Every cell compares the sub and add prices
in A1 and ob_rank gives the level indices and kept depth. A2 applies the two
update units and the shift. MODIFY at a new price is a sub at the old level
and an add at the new one in the same pass, with the add placed against the
row after the sub. The other side passes through unchanged.

The m_bbo record is produced when the BBO state after the operation differs
from the one before it, with the stale bit before it taken from the
``OB_SIDE_PSTALE`` bit of the bid side state, which holds the stale bit of
the last published record.

Hot path
--------

Eight hot engines (two in the pnr and formal configurations) each serve one
instrument. Steering is by the ``OB_OP_PATH`` field of an operation, which is
``OB_PATH_COLD`` (0) for the cold path and e+1 for engine e. The check stage
sets it from the binding table of ob_migr. EPOCH and BAD_INSTRUMENT messages
always take the cold path. A rejected message of a bound instrument travels
its engine as a bubble so that its record stays in order. Hot messages do not
use a row bank, so ``OB_OP_USE_ROW`` is 0 for them.

Issue frames
~~~~~~~~~~~~

Every operation leaving the issue stage in cycle F has a frame F to F+1. Its
order-table read is in F when ``phase`` equals its bank and in F+1 otherwise,
and no bank is read twice in one cycle. Its book stage B0 is F+4 for every
operation, so two operations of one instrument issued two cycles apart reach
the book two cycles apart whatever their banks. One instrument can therefore
take one message every two cycles. The book bus (``bk_valid``, ``bk_op``,
``bk_info``) carries the operation and its order-table decision in B0, at
most one per cycle, to ob_cold and ob_hot. ob_rebuild keeps the raw decision
of the order table.

.. list-table:: book stage timing
   :header-rows: 1

   * - cycle
     - hot engine
     - cold path
   * - B0
     - compare (A1)
     - compare (A1), row from RAM or forwarding
   * - B0+1
     - update and shift (A2), engine written, records formed
     - update and shift (A2)
   * - B0+2
     - result bus to ob_pub
     - result row, records formed, row write
   * - B0+3
     -
     - result bus to ob_pub

.. list-table:: ob_hot
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``bk_valid``, ``bk_op``, ``bk_info``
     - in
     - B0 book bus. Engine e acts on operations with path e+1 that are
       messages or COPY operations
   * - ``load_valid``, ``load_engine``, ``load_bid_row``, ``load_ask_row``,
       ``load_bid_state``, ``load_ask_state``
     - in
     - B0+1, both sides of a bound instrument from ob_cold, written into the
       engine at the end of B0+1
   * - ``unload_valid``, ``unload_bid_row``, ``unload_ask_row``,
       ``unload_bid_state``, ``unload_ask_state``
     - out
     - B0+1, registered, both sides of the engine named by a COPY UNBIND
       operation in B0
   * - ``res_valid``, ``res_depth``, ``res_bbo_valid``, ``res_bbo``
     - out
     - B0+2, registered, records of every message on an engine
   * - ``fault_valid``, ``fault_inst``
     - out
     - B0+2, integrity fault of that message

A COPY operation has ``OB_OP_IS_MSG`` 0, kind ``OB_K_COPY``, the direction
in its type field (``OB_COPY_BIND`` from the cold row to the engine,
``OB_COPY_UNBIND`` back), the engine in its path field and
``OB_OP_USE_ROW`` 1. It makes no record. For a bind, ob_cold reads both rows
and side states of the instrument and drives ``load_*`` in B0+1. For an
unbind, ob_cold writes ``unload_*`` into the instrument's rows and side
states. The side state travels whole, including the fault bit and
``OB_SIDE_PSTALE``, so the m_bbo rule (a record when the BBO state differs
from the last published one) holds across a change of path.

.. list-table:: ob_migr (binding)
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``hot_valid[E]``, ``hot_inst[E*OB_INST_W]``
     - in
     - active hot requests from ob_idir, at most one per engine, in no
       particular order
   * - ``hot_apply``
     - in
     - pulse from ob_idir when an APPLY has made its entries active
   * - ``bind_valid[E]``, ``bind_inst[E*OB_INST_W]``
     - out
     - binding table, read by the check stage and the registers
   * - ``bind_busy``
     - out
     - high from ``hot_apply`` until the last copy has been written; the
       check stage takes no FIFO head and DIR_BUSY reads 1 while it is high
   * - ``copy_req_valid``, ``copy_req_op``, ``copy_req_ready``
     - out, in
     - COPY operation to ob_hzd, which issues it ahead of every other
       candidate when the frame rules allow

Unbinds run first, then binds in rising instrument order, each taking the
lowest free engine from a daisy chain. An entry of the binding table changes
when its copy issues.

.. list-table:: other new signals
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``fifo_level[9:0]``
     - ob_ingress, ob_csr
     - input FIFO entries now, for FIFO_LEVEL
   * - ``hres_*``
     - ob_hot, ob_pub
     - the hot result bus beside the cold one; ob_pub merges at most one of
       each per cycle, the hot one first
   * - ``rec_valid``, ``rec_kind``, ``rec_reason``
     - ob_pub, ob_csr
     - the record handed to the m_depth queue, for the reject counters


RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - size (full)
     - ports
   * - ingress FIFO
     - 2 banks x 256 x 220
     - 1RW
   * - directory copies
     - 2 x 2,048 x 171
     - 1RW
   * - order-table buckets
     - 2 banks x 8,192 x 2,304
     - 1RW
   * - rows
     - 2 sides x 2 phase banks x 16 x 1,024 x 320
     - 1RW
   * - side state
     - 2 sides x 2 phase banks x 1,024 x 96
     - 1RW
   * - BBO table
     - 2,048 x 256
     - 1R1W
   * - output queues
     - 32 x 384 and 32 x 256
     - 1R1W

Every RAM sits behind ``ob_ram_1rw`` or ``ob_ram_1r1w``. Read data appears
in the cycle after the read, and a 1R1W read and write of one address in one
cycle returns the old data. The simulation models fill the array with random
data at time zero.
