Balsam-OBB microarchitecture
============================

The block is one clock domain at 533 MHz (1,876 ps). Messages arrive at most
one every two cycles, and the issue stage can start one operation per cycle.
The spare half of the issue capacity carries internal work: the order-table
walk, the fills of the rescan, and the copies and replays of migrations.
After issue every path has a fixed latency to its result bus and nothing
stalls, so all flow control sits ahead of issue.

.. code-block:: text

   s_msg -> ob_ingress -> ob_hzd -> ob_otab -+-> ob_cold -+-> ob_pub -> m_bbo, m_depth
            (seq, hash,   (queue,   (bucket  |   (rows,    |   (merge,   BBO read port
             FIFO,        frames,    RMW,    |    ob_side) |    queues,
             check)       credits)   CAM)    +-> ob_hot ---+    BBO table)
              |   ^         ^   ^     ^          (engines)
              |   |         |   |     |
              |   |         |   +-----+-- ob_rebuild (purge table, walk)
              |   |         |   |     |
              |   |         |   +-----+-- ob_rescan (refill scan, fills),
              |   |         |                reports from ob_cold and ob_hot
              |   |         |
              |   +---------+-- ob_migr (binding table, copies)
              |                   ^
           ob_idir ---------------+ (hot list)
   s_csr <-> ob_csr (configuration, status, counters, irq)

Every unit uses ``rtl/ob_defs.vh`` for its sizes, field positions and codes.
The configuration is chosen at build time by ``OB_CFG_PNR`` or
``OB_CFG_FORMAL`` and defaults to the full one.

Common signals
--------------

Every unit but ob_csr takes ``clk`` and ``book_rst``. ``book_rst`` is the
synchronous active-high reset that ob_csr drives from ``rst_n`` and
CONTROL.BOOK_RESET, registered once. ob_pub also takes ``reset_hold``, the
same condition before that register. ob_ingress and ob_pub take
``book_hold``, the CONTROL.BOOK_RESET flop itself, which holds
``s_msg_tready``, ``m_depth_tvalid`` and ``m_bbo_tvalid`` low from the cycle
of the write response, one cycle ahead of ``book_rst``. ``rst_n`` is left
out of it, so that no path runs from an input port to those outputs. Every
unit that owns RAM runs its own init walk after ``book_rst`` falls and
raises ``init_done`` when it is complete. The top ANDs them and registers
the result as ``init_done_all``.

A phase bit ``phase``, driven by ob_hzd, toggles every cycle and is 0 in the
first cycle after ``book_rst``. Order-table bank b and row bank r read in
cycles where ``phase`` equals b or r, and write in the others.

Pipeline
--------

Cycle names are relative to a message or an operation. I0 is the cycle after
the ``s_msg`` handshake. F is the cycle in which ob_hzd presents the
operation on the issue bus. T0 to T3 are the order-table stages, with T0 in
F or F+1 (below), and B0 is the book stage, always F+4.

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - work
   * - I0
     - ingress
     - input register, the first six hash rounds
   * - I1
     - ingress
     - sequence check, the last six hash rounds, FIFO write, or bypass into
       C0 when the FIFO is empty
   * - C0
     - ingress, idir
     - head register, directory and state read with the update of the
       message leaving C1 applied, instrument range compare, EPOCH flip
   * - C1
     - ingress
     - decode, rejects BAD_INSTRUMENT to PRICE_BAND, stale and snapshot
       state after the message, tick shift and partial products, wrap wait
       of a CLEAR or SNAP_BEGIN, state update as the message leaves
   * - C2
     - ingress, hzd
     - tick product and limit compare, TICK and BAD_QTY, path from the
       binding table, operation offered to ob_hzd, which chooses the
       operation of the next frame
   * - F
     - hzd, otab
     - issue bus valid, T0 (bucket read) of an operation that reads in F
   * - F+1
     - otab
     - T0 of a late operation, T1 (bucket data and forwarding, way and CAM
       compare) of an early one
   * - F+2
     - otab, cold
     - T1 or T2 (first free way and CAM entry, decision), row read if
       ``phase`` equals the row bank
   * - F+3
     - otab, cold
     - T2 or T3 (decision bus, bucket and CAM write), row read if not done
       in F+2, forwarding selects registered
   * - B0 = F+4
     - otab, cold, hot
     - book bus valid, T3 of a late operation, A1 compare against the row
       from RAM or forwarding (cold) or the engine flops (hot)
   * - B0+1
     - cold, hot
     - A2 update units and shift, engine written and its records formed
   * - B0+2
     - cold, hot, pub
     - engine result bus, registered in ob_pub, cold result row and records
       formed, row write if ``phase`` is not the row bank
   * - B0+3
     - cold, pub
     - cold result bus and the engine result at the merge, queue write,
       ``m_depth_tvalid`` and ``m_bbo_tvalid`` when the queue is empty, row
       write if not done in B0+2
   * - B0+4
     - pub
     - BBO table write register
   * - B0+5
     - pub
     - bank write registers, BBO table macros written

With empty queues and no frame rule holding it back, a message taken in
cycle H is in C2 in H+5, on the issue bus in H+6 and at the book stage in
H+10. Its record reaches the merge in H+13 on either path, because ob_pub
registers the engine result once, and a record that finds its queue empty
is presented in the same cycle. The RTL therefore gives 13 cycles from the
handshake to ``m_bbo_tvalid`` on an engine and on the cold path, against
the limits of 14 and 24. The cycle of margin on an engine is what the
issue pick may spend. The order-table bank adds nothing, because early and
late lookups both reach B0 at F+4. A wait in the issue queue, a FIFO
backlog or a record ahead in the output queue adds to these figures. The
merge itself adds nothing, because results arrive in issue order, at most
one per cycle.

Two-bank RAM phases
~~~~~~~~~~~~~~~~~~~

The order table is two banks of single-port RAM, split by ``bucket[0]``. An
operation reads in T0, which is F or F+1, whichever has ``phase`` equal to
its bank, and writes in T3, which is always a write phase of the same bank,
so the bank never sees a read and a write in one cycle. Reads of one bank
are an even number of cycles apart. A later operation on the same bucket
therefore reaches T1 at the earliest when the earlier one is in T3 with the
bucket image it writes, and ob_otab forwards that whole image. Every older
operation of the bank wrote before the read in T0. The CAM is flops and is
written in T3. It is built from banks of one read row (``OB_WAYS`` entries)
each, with the lookup, the free search and the row image formed per bank and
reduced across the banks by balanced trees. The T1 lookup and the free-entry
search both see the state after the write of the operation in T3.

The book rows are two phase banks per side, split by ``instrument[0]``.
ob_cold places the row read in F+2 or F+3, whichever has ``phase`` equal to
the row bank, and the write in B0+2 or B0+3, whichever has ``phase`` unequal
to it. The RAM port controls are formed two cycles before the access, from
the operations about to enter F+1 and F+2 for the read and B0+1 and B0+2 for
the write, and registered twice, once per row slice in ob_cold_rows and once
in the wrapper. The phase two cycles on is the phase now, so the phase bit
reaches no macro pin, and no select drives the port registers of a whole
bank. A book reset overrides the per-slice registers, because the first
init write follows it in the next cycle. ob_hzd
keeps row users of one bank out of consecutive frames, so two reads or two
writes of a bank never meet. The read data is taken in B0 straight from the
RAM output, which holds until the next read of that RAM.

A later operation on the same instrument can read the row before an earlier
one has written it. ob_cold forms one-hot forwarding selects in F+3 against
the operations then in B0+1 to B0+3 and registers them, so in B0 the A1 row
is an AND-OR of these sources:

* the side result of the operation in B0+2;
* the row registers of the operations in B0+3 and B0+4;
* the RAM outputs of the two phase banks.

An operation five or more cycles ahead has written its row before the read.
Only the operations in B0+2 and B0+4 can both match, because neighbouring
stages hold different row banks, and the younger one wins. A clear forwards
as an empty row, which is no source selected. Side states are forwarded from
the same stages. The selects are registered in one copy per pair of levels
to keep their fan-out small. A copy never forwards, because its instrument
has nothing else in flight.

Internal interfaces
-------------------

The bus formats are fixed in ``ob_defs.vh``. An operation (``OB_OP_*``,
240 bits) carries the message fields and the results of the check stage. The
decision (``OB_DEC_*``, 139 bits) carries what the book path must do. The
tables leave out ``clk`` and ``book_rst``. E is the number of engines.

.. list-table:: ob_ingress
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``s_msg_tvalid``, ``s_msg_tready``, ``s_msg_tdata[255:0]``,
       ``s_msg_tlast``
     - in, out, in, in
     - message stream
   * - ``cfg_intake_en``, ``init_done_all``, ``book_hold``
     - in
     - ``s_msg_tready`` is low unless the first two are high and
       ``book_hold`` is low
   * - ``cfg_inst_count[15:0]``, ``cfg_hash_key[127:0]``
     - in
     - configuration
   * - ``dir_rd_valid``, ``dir_rd_inst``
     - out
     - C0 directory and state read
   * - ``dir_rd_entry[OB_DIR_W-1:0]``
     - in
     - active entry of the instrument read in C0, valid in the first C1
       cycle
   * - ``st_inc``, ``st_stale``, ``st_snap_open``, ``st_dirty``
     - in
     - C1 incarnation, stale, snapshot open and gap or DISABLED mark since
       the latest SNAP_BEGIN of the instrument read in C0
   * - ``dir_rd_hold``
     - in
     - ob_idir needs a directory RAM port, so C0 does not read in this cycle
   * - ``dir_rd_pending``
     - out
     - C0 holds a message, so a directory command waits for the RAM port
   * - ``epoch_flip``
     - out
     - C0 pulse for an accepted EPOCH
   * - ``st_upd_valid``, ``st_upd_inst``
     - out
     - state update in the cycle a message leaves C1
   * - ``st_upd_open``, ``st_upd_close``, ``st_upd_adv_inc``
     - out
     - with the update, an accepted SNAP_BEGIN opens the snapshot, an
       accepted SNAP_END closes it, and an accepted CLEAR or SNAP_BEGIN
       advances the incarnation
   * - ``st_upd_mark``, ``st_upd_fresh``
     - out
     - with the update, a DISABLED reject marks the instrument stale, and a
       SNAP_END that closes a clean snapshot clears stale
   * - ``gap_valid``, ``gap_chan[3:0]``
     - out
     - gap marking, with the timing of the state update
   * - ``st_base``
     - in
     - C1 oldest incarnation of the instrument read in C0 that may still
       have slots, from ob_rebuild
   * - ``bind_valid[E]``, ``bind_inst[E*OB_INST_W]``
     - in
     - binding table, read by C2 for the path
   * - ``bind_busy``
     - in
     - the FIFO head does not move while it is high (an APPLY)
   * - ``park_valid``, ``park_inst``, ``park_path[3:0]``
     - in
     - from ob_migr, operations of ``park_inst`` leaving C2 are parked and
       carry ``park_path``
   * - ``chk_valid``, ``chk_op``, ``chk_ready``
     - out, out, in
     - C2 operation to ob_hzd
   * - ``chk_park``
     - out
     - the C2 operation is parked
   * - ``chk_wait_valid``, ``chk_wait_inst``
     - out
     - C2 holds an operation of ``chk_wait_inst`` that is not taken in this
       cycle, to ob_migr
   * - ``chk_next_valid``, ``chk_next_inst[15:0]``
     - out
     - C1 holds a message of ``chk_next_inst``, to ob_hzd
   * - ``chk_next_hot``, ``chk_next_bank``
     - out
     - C0 is empty and the C1 message is bound to an engine, not parked, of
       a type that reads the order table and not rejected before C1, and the
       bank of its bucket, to ob_hzd
   * - ``seq_last[16*32]``, ``seq_sync[16]``, ``epoch_cur[15:0]``
     - out
     - status
   * - ``fifo_level[9:0]``
     - out
     - entries now held by the FIFO (banks, stashes, prefetch queue and a
       read in flight), for FIFO_LEVEL

.. list-table:: ob_idir
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``dir_rd_valid``, ``dir_rd_inst``
     - in
     - C0 read
   * - ``dir_rd_entry``
     - out
     - RAM output of the active copy in the cycle after the read
   * - ``st_inc``, ``st_stale``, ``st_snap_open``, ``st_dirty``
     - out
     - registered at the read from the state flops with the update and gap
       marking of that cycle applied
   * - ``dir_rd_hold``
     - out
     - high in the cycle of a commit write or a read-back read
   * - ``dir_rd_pending``
     - in
     - the commit write and the read-back wait while high, for at most 16
       cycles
   * - ``epoch_flip``, ``st_upd_*``, ``gap_valid``, ``gap_chan``
     - in
     - from the check stage, as above
   * - ``live_stale[OB_INST-1:0]``
     - out
     - stale or snapshot open, per instrument, to ob_pub
   * - ``hot_valid[E]``, ``hot_inst[E*OB_INST_W]``
     - out
     - active hot list, at most one instrument per slot and in no
       particular order, updated at every flip by an EPOCH or an APPLY
   * - ``hot_apply``
     - out
     - pulse in the cycle after an APPLY has made the pending entries
       active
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
   * - ``bind_busy``
     - in
     - from ob_migr, every command is refused with ERROR 5 while high
   * - ``dir_busy``, ``dir_error[3:0]``, ``dir_pending_bit``,
       ``dir_pending_count[15:0]``
     - out
     - command status, without the binding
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
   * - ``chk_valid``, ``chk_op``, ``chk_ready``
     - in, in, out
     - operations from C2, ready while the queue the operation goes to (the
       eight-entry issue queue, or the replay queue when parked) is not
       full, and for a parked operation not during the drain hold
   * - ``chk_park``
     - in
     - the C2 operation goes to the replay queue
   * - ``chk_next_valid``, ``chk_next_inst``, ``chk_next_hot``,
       ``chk_next_bank``
     - in
     - the message in C1, for the fill rule and the rule that keeps spare
       visits and fills off the lookup it will want
   * - ``walk_req_valid[1:0]``, ``walk_req_row0``, ``walk_req_row1``,
       ``walk_req_ready[1:0]``
     - in, in, in, out
     - walk visit per bank, ready in the cycle the visit is chosen, one
       cycle before it is on the issue bus
   * - ``copy_req_valid``, ``copy_req_op``, ``copy_req_ready``
     - in, in, out
     - COPY operation from ob_migr, ready in the cycle it is chosen
   * - ``park_release``
     - in
     - from ob_migr, parked operations may issue
   * - ``park_hold``
     - in
     - from ob_migr, the drain hold: a parked operation waits in C2
   * - ``replay_idle``
     - out
     - the replay queue is empty and no operation enters it in this cycle
   * - ``park_stall``
     - out
     - a parked operation waits in C2 on a full replay queue or the drain
       hold
   * - ``credit_depth_ret``, ``credit_bbo_ret[1:0]``
     - in
     - output queue credits returned by ob_pub
   * - ``iss_valid``, ``iss_op``
     - out
     - issue bus in F, registered
   * - ``iss_next_valid``, ``iss_next_op``
     - out
     - inputs of the issue register in F-1, for the bucket RAM ports of
       ob_otab
   * - ``phase``
     - out
     - phase bit
   * - ``inflight[7:0]``
     - out
     - operations from F to F+7, for OCCUPANCY

.. list-table:: ob_otab
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``phase``
     - in
     - places T0 of a table operation in F or F+1
   * - ``iss_valid``, ``iss_op``
     - in
     - F operation
   * - ``iss_next_valid``, ``iss_next_op``
     - in
     - the operation of the next frame, one cycle ahead of the issue bus
   * - ``purge_inst[P*OB_INST_W]``, ``purge_mask[P*8]``
     - in
     - purge table from ob_rebuild, an instrument and a mask of its dead
       incarnations per entry, zero in a free entry
   * - ``dec_valid``, ``dec_op``, ``dec_info``
     - out
     - T3 decision, registered, for every operation issued
   * - ``bk_valid``, ``bk_op``, ``bk_info``
     - out
     - book bus in B0 = F+4, registered, with the same decision
   * - ``cam_used[OB_CAM_W:0]``
     - out
     - CAM occupancy, one cycle behind the entries
   * - ``init_done``
     - out
     - every bucket written empty

.. list-table:: ob_rebuild
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``dir_rd_valid``, ``dir_rd_inst``
     - in
     - C0 read of the check stage
   * - ``st_base``
     - out
     - base incarnation of the instrument read, registered at the read and
       updated by a retirement of that instrument until the next read
   * - ``dec_valid``, ``dec_op``, ``dec_info``
     - in
     - T3 decisions, for commits of CLEAR and SNAP_BEGIN and finished
       visits
   * - ``purge_inst``, ``purge_mask``
     - out
     - purge table to ob_otab, registered
   * - ``walk_req_valid``, ``walk_req_row0``, ``walk_req_row1``,
       ``walk_req_ready``
     - out, out, out, in
     - walk visits to ob_hzd, one cursor per bank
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
     - F operation, to place the row read
   * - ``bk_valid``, ``bk_op``, ``bk_info``
     - in
     - B0 operation and decision
   * - ``fill_append``, ``fill_price[31:0]``, ``fill_qty[31:0]``,
       ``fill_cnt[15:0]``, ``fill_end``
     - in
     - fill data from ob_rescan, valid in B0 of a FILL operation and ignored
       otherwise
   * - ``res_valid``, ``res_depth[OB_DREC_W-1:0]``, ``res_bbo_valid``,
       ``res_bbo[OB_BREC_W-1:0]``
     - out
     - B0+3 records, ``res_valid`` for every message of the cold path and
       every cold fill that appended a level, and never for other internal
       work or an engine message
   * - ``res_none``
     - out
     - B0+3, a cold fill that appended nothing and has no record
   * - ``rpt_*``
     - out
     - B0+3, report of every cold message and fill to ob_rescan (below)
   * - ``fault_valid``, ``fault_inst[15:0]``
     - out
     - integrity fault of the record in B0+3
   * - ``load_valid``, ``load_engine``, ``load_bid_row``,
       ``load_ask_row``, ``load_bid_state``, ``load_ask_state``
     - out
     - B0+1, registered, both rows and side states of the instrument of a
       COPY BIND, and its engine
   * - ``unload_valid``, ``unload_bid_row``, ``unload_ask_row``,
       ``unload_bid_state``, ``unload_ask_state``
     - in
     - B0+1, both sides of the engine of a COPY UNBIND, written into the
       rows in B0+2 or B0+3
   * - ``init_done``
     - out
     - every row and side state written empty

.. list-table:: ob_side (one side of the cold path, two stages)
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``in_valid``, ``in_side``, ``in_clear``
     - in
     - A1 operation, side 0 bid (descending), 1 ask (ascending).
       ``in_clear`` is tied low, because ob_cold clears rows itself
   * - ``in_row[OB_ROW_W-1:0]``, ``in_state[OB_SIDE_W-1:0]``
     - in
     - A1 row and side state
   * - ``in_sub_v``, ``in_sub_price``, ``in_sub_qty``, ``in_sub_cnt``
     - in
     - sub unit, fields as in the decision
   * - ``in_add_v``, ``in_add_price``, ``in_add_qty``, ``in_add_cnt``
     - in
     - add unit, fields as in the decision
   * - ``in_fill``, ``in_fill_append``, ``in_fill_end``, ``in_fill_price``,
       ``in_fill_qty``, ``in_fill_cnt[15:0]``
     - in
     - A1 fill of this side and its data
   * - ``out_valid``, ``out_row``, ``out_state``
     - out
     - B0+2 result, registered at the end of A2
   * - ``out_chg0``, ``out_chg1``, ``out_chg2``
     - out
     - B0+2 changes in the m_depth change layout
   * - ``out_kept[OB_LEVEL_W:0]``, ``out_fault``
     - out
     - B0+2 kept depth and fault of this operation
   * - ``out_report[OB_SRPT_W-1:0]``
     - out
     - B0+2 side report (``OB_SRPT_*``): refill request, fill appended, and
       the sub, add and push changes of the beyond counters

.. list-table:: ob_pub
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``reset_hold``
     - in
     - resets the read-port request flop, so a request in the last cycle of
       ``book_rst`` is still answered
   * - ``book_hold``
     - in
     - holds both output valids low, and the queues take nothing out
   * - ``res_valid``, ``res_none``, ``res_depth``, ``res_bbo_valid``,
       ``res_bbo``
     - in
     - cold result bus (B0+3)
   * - ``hres_valid``, ``hres_none``, ``hres_depth``, ``hres_bbo_valid``,
       ``hres_bbo``
     - in
     - hot result bus from ob_hot (B0+2), registered on entry
   * - ``m_depth_*``, ``m_bbo_*``
     - out/in
     - output streams from 32-entry queues, ``tlast`` always set
   * - ``s_bbo_rd_valid``, ``s_bbo_rd_instrument``, ``m_bbo_rd_valid``,
       ``m_bbo_rd_data``
     - in, in, out, out
     - BBO read port
   * - ``live_stale``
     - in
     - from ob_idir
   * - ``rec_valid``, ``rec_kind[2:0]``, ``rec_reason[3:0]``
     - out
     - the record entering the m_depth queue, for the reject counters
   * - ``credit_depth_ret[1:0]``, ``credit_bbo_ret[1:0]``
     - out
     - credits to ob_hzd, registered, up to three of each in a cycle
   * - ``init_done``
     - out
     - BBO table written empty

.. list-table:: ob_csr
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and the block reset
   * - ``s_csr_*``, ``irq``
     - in/out, out
     - AXI4-Lite slave and the interrupt
   * - ``book_rst``
     - out
     - ``!rst_n`` or CONTROL.BOOK_RESET, registered
   * - ``reset_hold``
     - out
     - the same condition before the register
   * - ``book_hold``
     - out
     - CONTROL.BOOK_RESET
   * - ``cfg_intake_en``, ``cfg_inst_count``, ``cfg_hash_key``
     - out
     - CONTROL.INTAKE_EN, INST_COUNT and HASH_KEY
   * - ``stg_index``, ``stg_ctrl``, ``stg_band_lo``, ``stg_band_hi``,
       ``stg_tick``
     - out
     - directory staging registers
   * - ``cmd_commit``, ``cmd_apply``, ``cmd_read``
     - out
     - pulses for a full write of 1, 2 or 4 to DIR_CMD
   * - ``init_done_all``
     - in
     - STATUS.INIT_DONE
   * - ``dir_busy``, ``dir_error``, ``dir_pending_bit``,
       ``dir_pending_count``, ``rb_*``
     - in
     - DIR_STATUS, DIR_PENDING and the read-back registers
   * - ``epoch_cur``, ``seq_last``, ``seq_sync``
     - in
     - EPOCH, SEQ_LAST and SEQ_SYNC
   * - ``occ_cam``, ``occ_purge``, ``occ_inflight``, ``fifo_level``
     - in
     - OCCUPANCY and FIFO_LEVEL, the FIFO level registered once
   * - ``bind_valid``, ``bind_inst``, ``bind_busy``
     - in
     - BIND registers, and DIR_BUSY reads ``dir_busy`` or ``bind_busy``
   * - ``migr_pending``, ``migr_done``, ``migr_length[15:0]``,
       ``migr_stall[15:0]``
     - in
     - MIGR_STATUS, and the marked-point pulse with the figures of that
       migration for MIGR_COUNT and MIGR_WORST
   * - ``rec_valid``, ``rec_kind``, ``rec_reason``
     - in
     - reject counters
   * - ``fault_valid``, ``fault_inst``, ``hfault_valid``, ``hfault_inst``
     - in
     - faults of the cold path and the engines for FAULT, the cold one
       taken when both come in one cycle
   * - ``fault_cause[4:0]``, ``hfault_cause[4:0]``
     - in
     - causes of those faults, beside ``fault_inst`` and ``hfault_inst``,
       zero without a fault
   * - ``rec_type[3:0]``
     - in
     - message type of the record beside ``rec_kind``, for ACC_COUNT
   * - ``gap_valid``, ``gap_chan[3:0]``
     - in
     - a gapped message leaving C1, the same pulse that marks ob_idir, for
       GAP_COUNT
   * - ``way_count[18:0]``
     - in
     - ways of the order table that hold an order, from ob_otab, added to
       ``occ_cam`` for ORDER_COUNT
   * - ``stale_flags[OB_INST]``
     - in
     - the stale flag of every instrument from ob_idir, for STALE_COUNT

The register file registers the accepted-record and gap pulses once before
their counters, so the type decode and the 48-bit carry have a cycle of
their own. STALE_COUNT registers one 64-bit chunk of ``stale_flags`` per
cycle and adds its ones in the next, so the 2,048 flags are summed in 32
cycles with one small adder and no wide tree. ob_otab moves ``way_count``
in T3+1 by the valid ways of the written image less those of the bucket it
replaces, which is exact because the bucket in T2 is the current one (only
T3 can be newer, and T1 forwards it). The fault causes come from the pinned
accumulators of the side datapath (level units and beyond counters), and
the key found in a way and in the CAM adds DUP_KEY from the decision.

Issue
-----

ob_hzd issues at most one operation per cycle. The choice is made in the
cycle before the frame and registered onto the issue bus, so an operation
arriving from C2 can be on the bus in the next cycle without a queue cycle.
The candidates are the copy request of ob_migr, the head of the replay
queue, a walk visit of either bank, the entries of an eight-entry queue,
oldest first, and the operation arriving from C2 as the youngest. A parked
operation arriving from C2 is not a candidate, because it goes to the
replay queue.

Issue frames
~~~~~~~~~~~~

Every operation on the issue bus in cycle F has a frame F to F+1. Its
order-table read (T0) is in F when ``phase`` equals its bank and in F+1
otherwise. An operation that does not read the table still passes through
the lookup stages. It takes F, unless the late operation of the previous
frame holds F, and then F+1. One operation enters the lookup per cycle, in
issue order. The book stage B0 is F+4 for every operation, because a late
operation skips the register that an early one takes after T3. Two
operations of one instrument issued two frames apart therefore reach the
book two cycles apart whatever their banks, and one instrument can take one
message every two cycles. The book bus (``bk_valid``, ``bk_op``,
``bk_info``) carries the operation and its decision in B0 to ob_cold and
ob_hot. ob_rebuild keeps the decision bus of T3.

A candidate can take frame F when all of these hold:

* If it reads the table in F (bank equal to the phase of F), the operation
  of frame F-1 is not late. An operation of the other bank reads in F+1,
  which is always free.
* It uses a row (``OB_OP_USE_ROW``) only if the operation of frame F-1 did
  not use the same row bank.
* Its instrument is not that of the operation of frame F-1. For this rule
  an operation has an instrument as Migration defines it (``owned``, below),
  so EPOCH markers, messages whose field is at or above ``OB_INST`` and walk
  visits are kept apart from nothing. None of them reads the table or a
  row.
* No copy of its instrument is on the issue bus or in F+1 to F+7, by the
  same definition.
* A message or a fill needs both credit counters above zero.

The oldest queue candidate that meets the rules is picked by a daisy chain.
A candidate may pass older ones of other instruments, but never an older
operation of its own instrument or an older table operation on its bucket,
and an EPOCH never passes an older EPOCH. Each instrument, each bucket and
the markers therefore see stream order. Records of different instruments can
leave in another order, and the epoch field of each record places it
against the markers.

Each message carries the cycles it has lost on its way to the issue stage
(``OB_OP_WAIT``, four bits, saturating). ob_ingress writes the low bits of
the cycle into each FIFO entry and gives the head the difference, or the
saturated value when the FIFO has not been empty in the last 16 cycles, so
that the stamp cannot wrap. Each check stage adds the cycles it holds the
message. A queued message has lost its age as well. A message is prompt
when it reaches the issue stage having lost no more than its latency
margin (none for an engine message, whose one spare cycle is left to the
pick, and 11 cycles for a cold one) and does not
join a queued message of its own instrument that came out of a backlog.
Every other message comes out of a backlog (``backlog_reg``, set when the
message is pushed) and has no limit left to keep, only the 30 cycles from
C2 to issue (below). The pick serves prompt messages first and the backlog
by age.

A message that joins a backlog entry of its own instrument cannot go
before it, so it is part of the same backlog, and it stays so after that
entry has gone. An instrument that takes most of the input keeps such a
run of queued messages for a long time after the drain hold of its
migration, all of them behind the messages that the hold kept back
(Migration), and without this rule the run would take every frame of its
row bank ahead of prompt messages of other instruments on that bank. A
cold message that reached the queue prompt stays prompt until it issues,
so one that other prompt messages have made late still goes by its loss
ahead of the backlog rather than waiting for the hard limit of an old
entry. An entry taken in the cycle the new message arrives passes nothing
on.

Of the eight queue entries the last is kept for an engine message. A
message of the cold path enters the queue only while it holds fewer than
seven entries, so a queue full of cold backlog never keeps an engine
message in C2, where it would lose its one cycle of margin before it is
offered.

The pick takes, in this order:

1. the due engine message (below);
2. queue entry 0 once it has waited ``HARD_LIMIT`` (25) cycles;
3. the oldest prompt cold message that has lost ``COLD_DUE`` (8)
   cycles, unless the cold guard of a running migration has lapsed
   (below);
4. queue entry 0 once it has waited ``OLD_LIMIT`` (15) cycles, apart from
   the frames it leaves to the budget work and to the protected engine
   message (below);
5. the budget work of a running migration: until the copy the oldest
   queued message of the migrating instrument, then the copy when it meets
   its rule below, then the first replay;
6. a later replay, once ob_migr releases the replay queue;
7. a rescan fill that has waited ``FILL_LIMIT`` (64) cycles, in a frame
   that it may take from the queue (below);
8. the protected engine message, else the oldest prompt cold message, else
   the oldest queue candidate;
9. a fill, then a walk visit, when nothing above can go (spare work).

The budget work is what the cost of a migration counts (Replay queue), so
it goes ahead of everything that can wait. The queued messages of the
migrating instrument left C2 before the start, and no later message of it
enters the issue queue, so they are older than every entry pushed since.
Taking them first issues them two frames apart whatever the backlog of
other instruments around them, instead of behind every older message of
their bank.

Younger operations could otherwise take turns at holding entry 0 back for
as long as a backlog feeds them, one reading late and so holding its early
read in the next frame, the next using its row bank. An operation taken in
a frame that entry 0 does not use therefore must not hold it back in the
next one: no younger queue candidate that is not a prompt message or budget
work, no later replay, and no fill or visit, may read late while entry 0
reads early in the next frame, or use the row bank of entry 0. A prompt
message may, because its limit comes first, until entry 0 has waited
``HARD_LIMIT`` cycles. Entry 0 without output credit cannot go, so then
nothing waits for it (``head_live``).

Entry 0 that is old leaves its first frame as old entry 0 to budget work
that can go (``old_seen_reg`` tells the first frame from the later ones).
The work then must not hold it back in the next frame, so entry 0 still
goes within two frames, as it does when that first frame is held by the
operation before. From its second frame on entry 0 goes ahead of the
budget work, unless every queued entry has slack for two more frames
(``slack_reg``), and only then may the work take that frame or hold entry
0 back. Otherwise messages on the row bank of the work, or reading in its
phase, could keep it off for as long as old entries follow each other, as
they do behind a backlog of one row bank. Entry 0 becomes old within
15 - a cycles of age a, and from then on each entry goes within two frames
of the one ahead of it, so an entry of age a at place p, behind an entry of
age b at place j, is taken by the age a + max(0, 15 - b) + 1 + 2(p - j),
plus six frames for the prompt messages below. The slack holds when this
stays within 29 for every such pair with two frames more, and for an entry
pushed in the next cycle. The pick registers the test from the ages of the
cycle before, so the test takes each entry one cycle older than its age and
the new entry one place further back than it can land.

An engine message has one cycle of margin on its 14-cycle limit, which the
pick may spend once but never twice. An engine message that C2 offers
without a lost cycle is protected, unless one was protected in the cycle
before, so at most every other cycle protects one and back-to-back messages
above the rated input cannot take every frame. Two rules keep the margin:

* The engine reserve. While the protected message would read in F+1,
  nothing but a prompt engine message takes the lookup of F+1 in frame F:
  no queue candidate that reads late (an entry 0 at its hard limit
  excepted, and a queued message of the protected message's own
  instrument, which it must follow), and no copy, replay, fill or walk
  visit that reads late.
  Copies and fills read no table, so they read late exactly when the
  operation of frame F-1 is late. A backlog of one bank therefore never
  pushes a prompt engine message into the read cycle after its own.
* Due. A protected message that still loses its first frame lands last in
  the queue with ``due_reg`` set, and in the next frame it goes first. Like
  every queued message it ignores the replay reserve (Replay queue).

A prompt cold message has 11 cycles of margin. It goes ahead of the
backlog, and once it has lost ``COLD_DUE`` cycles ahead of an old entry 0
and of the budget work, so it issues within its margin while prompt
messages arrive no faster than the rated input. Prompt cold messages of one
row bank two cycles apart could take every frame that the budget work of
that bank can use, so ahead of the budget work this rule lapses after
``COLD_GUARD`` (2) frames in one migration (``cold_run_reg``, cleared when a
copy is requested). A frame counts when the budget work could go and a
prompt cold message takes it. From then on, until the first replay, the
budget work goes first and prompt cold messages near their limit take
their place among the other prompt messages. The budget work and prompt
cold messages of one row bank can between them ask for more frames than
the bank has, so one of them must lose, and the budget is the bound that
the input stall rests on.

Engine messages of one bank two cycles apart can take every read of that
bank, so the reserve could hold the copy or a replay of that bank for as
long as they last. It therefore lapses after holding that work twice. A
hold is a frame in which the work fits but the reserve keeps it off. The
queued messages of the migrating instrument and its copy share one count
(``copy_spent``), and the first replay has it again, because the count is
cleared when a copy or a replay is taken. The later replays only lengthen
the drain, so they have a count of their own (``drain_spent``) that lapses
after ``DRAIN_LIMIT`` (8) holds in one migration. A prompt engine message
loses a second frame only to an entry 0 at its hard limit or to work the
guard has lapsed for.

Walk visits and fills are spare work. They take a frame only when nothing
above can go, and never one in which they would hold back an operation in
the next frame. A visit of the phase bank reads in F and one of the other
bank in F+1. A visit that would read in F+1, or a fill that reads late
behind a late read, is held back while a queue candidate, the next replay
or the message in C1 would read early in F+1 (``next_read_wanted``), and a
fill on a row bank while one of them would use that bank in F+1
(``next_row_wanted``). ob_check gives the C1 instrument and bank
(``chk_next_valid``, ``chk_next_inst``, ``chk_next_bank``) and whether it
is bound to an engine and of a type that reads the table
(``chk_next_hot``, given only while C0 is empty), and a C1 message that is
not known to be on an engine counts as a row user. Spare work therefore
never delays a message, and a run of messages that takes every read of one
bank, as messages of that bank two cycles apart do, holds the walk of that
bank for as long as it lasts. Nothing but the release of incarnations and
the scans waits for the walk.

A fill also waits while an operation of its instrument is in C1, on the C2
output, in the issue queue or in the replay queue, because a fill in the
frame before it would hold it back by one cycle under the instrument rule.
At the rated input an instrument that takes every other message can leave
its fills no spare frame at all, so a fill that has waited ``FILL_LIMIT``
(64) cycles may take a frame from the queue candidates that can go, when
every one of them can move to the next frame at no cost to the messages
behind it (``cand_movable``): it is not the due message, it reads the table
in F+1 anyway or not at all, and neither its instrument nor, for a row
user, its row bank issued in frame F-2 (``prev_row_reg``), which would make
it one of a run of two-frame spacing. The fill itself holds nothing back in
F+1 under the spare rule, so every candidate it moves goes in F+1 or later
only by the pick. A fill never passes its own instrument. It takes the
epoch in force at C0, and since no operation of its instrument is then
between C0 and issue, every record of the instrument ahead of it carries
that epoch or an older one and every record behind it that epoch or a
newer one.

The bounds that follow from the order, with both output credit counters
above zero:

* Entry 0 that is old goes within two frames of its last yield to prompt
  messages, which take at most six of its frames before it reaches its
  hard limit. Each of the up to seven entries ahead of a message goes
  within two frames of the one before it and is at least one cycle older,
  so every queued message is taken by the age of 15 + 1 + 7 + 6 = 29
  cycles and is on the issue bus within 30 cycles of leaving C2. Budget
  work that takes the second frame of an old entry 0 or holds it back
  costs every entry two frames, and the slack test lets it do so only
  while every entry stays within that age. The six frames for prompt
  messages are not derived for every input: prompt messages that take
  every frame or every read that entry 0 can use keep it until its hard
  limit, and from then on it goes ahead of them (Known issues).
* A prompt engine message is on the issue bus within two cycles of C2,
  unless an entry 0 at its hard limit takes the read of its second frame or
  work the guard has lapsed for takes that frame.

A copy waits until no operation of its instrument is queued, arriving from
C2 unparked, on the issue bus or in F+1 to F+7, until no other copy is in
flight, and until it meets the frame rules. Here, and for the queued
messages of the migrating instrument that the budget work takes first, an
operation is of the instrument as Migration defines it (``owned``): a copy
or a fill of it, or a message that names it, is no EPOCH and has an
instrument field below ``OB_INST``. An instrument field in
the range from ``INST_COUNT`` up to ``OB_INST`` never names an instrument
that can move. The order rule applies only between two operations that
both belong to an instrument or both do not. It compares the low
``OB_INST_W`` bits of their instrument fields, which is exact between two
that belong to an instrument and keeps more order than needed between two
that do not, and the ``OB_BUCKET_W`` bits of their buckets. The owned
bits of the scoreboard mark the operations that belong to an instrument,
so a fill of the instrument issued before the start holds the copy back
until it has passed F+7. Its instrument then issues nothing until the copy
has passed F+7 (B0+3), by which time the rows or the engine are written, so copies never need row forwarding. Two copies are at
least nine cycles apart.

Replay queue
~~~~~~~~~~~~

The replay queue holds ``OB_REPLAY`` (16) whole operations in flops with a
head and a tail pointer. An operation leaving C2 with ``chk_park`` set is
written at the tail, and C2 waits while the queue is full or
``park_hold`` is high (``park_stall``). Parked operations issue from the
head in order, under the
same frame rules and credits as the queue, and only while
``park_release`` is high. They are all of one instrument, and no other
operation of it is queued while any is parked, so parking keeps its stream
order. Replays may pass queued operations of other instruments, including
one on the same bucket, which the specification leaves free.

Parking runs from the start of a migration until the copy has been
written, and the queue fills at no more than one entry every two cycles.
Replays start about 20 cycles after the start (at most eight frames for the
old path to drain, the copy, and its nine-frame hold), so under the rated
input the queue peaks near ten entries and never fills. It fills only when a
FIFO backlog of the instrument reaches C2 at one per cycle, and C2 then
waits on the full queue until the drain hold takes over, which can hold it
for more than 32 cycles in one migration.

From the copy write to the marked point ``park_hold`` keeps C2 from
parking, and the operation there holds the stream behind it. One instrument
issues at most every other frame, so without the hold an instrument that
takes every message would refill the queue as fast as its replays leave it.
The hold lasts two cycles per queued operation, because the frame after a
replay is kept for the next one (``replay_reserve``). In that frame no walk
visit is taken, and no operation whose table read would land in the next
frame while the replay reads in it, nor one on the replay's row bank. The
exception is a queued message, which is of another instrument and has
already lost a frame, so it goes and the next replay slips a frame. A
replay also slips behind the rules for prompt messages and for entry 0 in
Issue frames. A full queue drains in 32 cycles while output credits last and
no other instrument's message issues. With a full queue the check stage
holds the stream behind the next message of i, so only the eight
issue-queue entries can cost the drain a frame each, or two when a replay
waits for entry 0 and then for its row bank.

The stall figure of a migration (``migr_stall``, MIGR_WORST bits 31:16) is
not the time C2 waits but the issue cycles the migration costs its
instrument, because only those add to the input stall over a long run.
ob_migr reads the issue bus and ``credit_ok`` of ob_hzd (both credit
counters above zero) and, from the cycle after the start to the first
message of the instrument issued after the copy or the marked point,
counts each cycle with credit in which no message of the instrument is on
the issue bus and none was in the cycle before. Old-path messages that
issue after the start therefore cost nothing, and the count is the copy's
eight-cycle clearance behind the last of them, the copy's own nine-frame
hold and any frame the copy or the first replay slips.

Each credit counter starts at 32 and falls by one for every message and
every fill issued. ``credit_depth_ret`` is two bits wide, because ob_pub
gives back the depth credit of a fill that made no record beside that of a
record taken by ``m_depth``.
ob_pub returns a depth credit when ``m_depth`` takes a record, and a BBO
credit when ``m_bbo`` takes a record and when a record enters the queues
without an ``m_bbo`` record. A fill takes both credits at issue like a
message, and ob_pub gives both back when ``res_none`` or ``hres_none`` shows
that it made no record. A take, one pushed result and one such fill can meet,
so up to three credits of a kind come back in a cycle.
ob_hzd keeps the instrument of every operation from F to F+7 for the copy
rule, and ``inflight`` counts the operations in those cycles.

Check stage
-----------

The message FIFO (ob_msg_fifo) is two single-port banks that take alternate
entries. Reads come from registered state and take the port ahead of a
write. A write that meets a read of its bank waits one cycle in that bank's
stash, and the stash always drains in the following cycle because the next
read and the next write both go to the other bank. Bank reads feed a
three-entry prefetch queue whose head is the FIFO output, so the FIFO drains
one entry per cycle. A beat goes straight into the prefetch queue while the
banks are empty, and into C0 in its own I1 cycle when the whole FIFO is
empty. A beat that meets the bank read of the last entry in the banks also
goes into the prefetch queue, behind that entry, in the cycle it arrives.
Otherwise beats two cycles apart would each find the read of the one before
in flight, and after any backlog every beat would take the bank path, three
cycles slower than the bypass, for as long as the input stays at its rated
rate. ``s_msg_tready`` is registered from the free count, which must exceed
the beats of the handshake, I0 and I1.

The head moves into C0 in every cycle in which C1 moves. The message in C0
reads the directory and its instrument state in the cycle the message ahead
of it leaves C1, and ob_idir applies the state update and gap marking of
that cycle to what it returns, so back-to-back messages of one instrument
need no bubble. The directory entry is valid in the first C1 cycle, and C1
holds it in a register while the message waits. The head stops while
``bind_busy`` is high, and C0 does not read while ``dir_rd_hold`` is high.
A commit write or a read-back of ob_idir takes a directory RAM port only
in a cycle in which C0 holds no message (``dir_rd_pending`` low), so it
delays no message and no EPOCH flips in that cycle. At the rated input
with the FIFO empty, C0 is empty in every other cycle. Behind a FIFO
backlog C0 can stay busy, and after 16 cycles of waiting the command raises
``dir_rd_hold`` for one cycle and takes the port, so it still ends within
the 100 cycles of BUSY. A message that loses that cycle was already behind
the backlog.

C1 forms the stale and snapshot state after the message, in stream order:

* a gap on the channel of the message's own entry marks it before its own
  effect, so a gap carried by a SNAP_END makes its snapshot unclean and one
  carried by a SNAP_BEGIN does not;
* a DISABLED reject marks its instrument stale;
* an accepted SNAP_END clears stale when ``st_dirty`` and its own gap show
  that no gap and no DISABLED reject has marked the instrument since its
  latest SNAP_BEGIN.

The operation carries ``OB_OP_STALE``, set when the instrument is stale or
has a snapshot open after the message.

The tick test does not divide. With the tick size ``t = o * 2^s`` (o odd),
the directory holds ``s``, the inverse ``inv`` of ``o`` modulo 2^32, and
``limit = floor((2^32-1)/o)``. A price p is a multiple of t exactly when the
low s bits of p are zero and ``((p >> s) * inv) mod 2^32 <= limit``. C1
shifts the price, forms one partial product row per bit of ``inv`` and
reduces the eight rows of each byte of ``inv`` to a sum and a carry row by
four levels of full adders, with no carry chain. C2 reduces the eight rows
left to two in four more levels, and compares their sum modulo 2^32 with the
limit by two carry chains side by side, one for the sum and one for the sum
plus the complement of the limit, so no adder stands in front of the
compare. ob_idir computes ``inv`` and ``limit`` at commit with a sequential
multiply and a shift-subtract loop (ob_tick_calc).

A CLEAR or SNAP_BEGIN waits in C1 while the incarnation it would make live
is the instrument's base (``st_base``), which is the only wait the order
table imposes (below). The incarnation of the instrument advances with the
state update as it leaves C1, so it and every later message carry the new
incarnation.

C2 takes the path from the binding table in the cycle the operation leaves
C2, so an operation behind a copy sees the new binding. While ob_migr parks
an instrument, its operations leaving C2 take ``park_path``, the path of the
running migration, and go to the replay queue (``chk_park``). A migration
does not start in a cycle in which C2 holds an operation of its instrument
that is not taken (``chk_wait_valid``), because parking would change the
path that operation shows while it waits. At a marked point the held
operation's park bit falls and its path stays, since the binding already
names the new path. A second migration of the same instrument then starts in
the cycle the held operation leaves, and that operation goes on the path of
the first one. EPOCH and BAD_INSTRUMENT messages always take the cold path
and are never parked. An operation reads the order table
(``OB_OP_USE_OTAB``) when it is an ADD, MODIFY, EXECUTE, CANCEL, DELETE or
SNAP_LEVEL with no reject from C1 and a non-zero quantity. It uses a row
(``OB_OP_USE_ROW``) when it is one of these or a CLEAR, SNAP_BEGIN or
SNAP_END, passes the same test and takes the cold path. The TICK reject of
C2 is left out of both bits, because the tick product would otherwise reach
the issue pick in the cycle it is formed (the critical path of ``make
synth-pnr``). A TICK-rejected message therefore reads its bucket and row and
passes both as a bubble, as a reject of the order table does.

Order table
-----------

A slot (``OB_SLOT_*``) is live for an operation when it is valid, its key
matches and its incarnation equals the operation's. A slot is free when it
is not valid or when it is dead for the operation (below). The first free
way and the first free CAM entry come from daisy-chain concentrators, after
Concentrator Construction 1 in section 4.1 (Space Division Constructions) of
Szymanski, "Design Principles for Practical Self-Routing Nonblocking
Switching Networks with O(N log N) Bit-Complexity", IEEE Transactions on
Computers, October 1997. A hit in
both a way and the CAM is an integrity fault (``OB_DEC_FAULT``), and the way
is used. ob_otab then also sets ``OB_DEC_SIDE`` of an ADD or SNAP_LEVEL,
which is rejected as DUP_ORDER, to the side held in the way, so the
decision names the side of the way copy for every type.

The book paths mark that side faulted (``OB_SIDE_FAULT``) outside the side
datapath, in B0+2 of the cold path and in A2 of an engine, for every
message with ``OB_DEC_FAULT`` except an accepted CLEAR or SNAP_BEGIN. A
rejected ADD does this too. The cold path writes the side states of every
row message anyway, while an engine writes its side states for such a
reject only to keep the fault, and leaves ``OB_SIDE_PSTALE`` unchanged
because the reject has no m_bbo record.

Table sizing
~~~~~~~~~~~~

We size the buckets and the CAM by Theorem 1 of the same paper (section
2.1, Blocking Probability in a Multipath Delta Network). A bucket is taken
as a dilated output with d = 16 ways, and the rated 65,536 live orders over
16,384 buckets are a load of h = 4. The keyed hash spreads any ID sequence
over the buckets as random traffic does, which is the randomization of
section 2.2, so the share of orders that find their bucket full is at most
(eh/d)^d e^-h, about 3.8 x 10^-5. That is 2.48 orders in the CAM at the
rated load, against its 256 entries. ``cam_theorem`` checks the mean CAM
occupancy under an ID sequence built to collide under the hash with its key
at zero against this figure, and ``cam_theorem_zero`` shows that the same
IDs overflow the CAM with the key at zero.

Dead incarnations
~~~~~~~~~~~~~~~~~

A CLEAR or SNAP_BEGIN advances its instrument's incarnation in C1 and
commits in T3, when every older operation of the instrument has passed the
table. The commit invalidates every CAM entry of the instrument, and the
ways of the old incarnation are dead from then on. They are freed lazily,
by any write of their bucket and by the walk. ob_rebuild keeps three
things per instrument in flops:

* ``live``, the incarnation of the latest commit;
* ``base``, the oldest incarnation that may still have slots, so every slot
  of the instrument has an incarnation from ``base`` to ``live``;
* ``pend``, set while the instrument has dead incarnations that no purge
  entry covers.

``live`` and ``base`` are held as bit planes (bit b of instrument i at
b*OB_INST+i), as are the incarnations and channels in ob_idir, and every
update is written as a vector operation with a one-hot decode of the
instrument. The logic per instrument is the same as an update per entry, but
a simulator evaluates it as a few wide operations instead of 2,048 small
ones.

A way is dead for an operation in T1 in two cases.

* It holds the operation's own instrument with another incarnation. Every
  older operation of the instrument is at least two frames ahead of a CLEAR
  that is itself ahead of this one, so all of them have written their
  buckets and none will read a slot of an old incarnation again. This rule
  needs no table, so an instrument reuses its own ways at once after a
  CLEAR, also in the cycle after the commit.
* The purge table holds its instrument and its incarnation is set in the
  entry's mask. This rule serves the walk and the operations of other
  instruments.

The purge table has 16 entries (8 and 2 in the smaller configurations),
each with an instrument, ``cover`` (its ``live`` at allocation) and
``newer`` (commits since). The mask of an entry marks every incarnation
outside the span from ``cover`` to ``cover + newer``. The span ends at the
live incarnation, so the mask never holds a live slot. Of the values outside
it, those from ``base`` to ``cover`` are the incarnations dead at
allocation, and the rest have no slots at all, because an incarnation after
``live`` is written only after its own commit has moved ``live`` onto it.
The masks are registered, so an allocation or a commit is seen by lookups
from the next cycle. An ADD behind a CLEAR writes its slot at the earliest
in the cycle after the CLEAR's commit, so no lookup ever sees a slot of an
incarnation that its mask still marks. Each of the 16 x 16 way compares
is one 11-bit match and one bit of an 8-bit mask.

A commit of an instrument that has an entry increments ``newer``. Any other
commit sets ``pend``. Each cycle ob_rebuild looks at one chunk of 64
``pend`` bits and registers the first one it finds with the first free
entry. The entry is written in the next cycle, taking ``cover`` from
``live`` after any commit of that cycle, and the ``pend`` bit is cleared
with the write. The search and the read of ``live`` are therefore in
different cycles. Meanwhile the staged instrument and entry are left out
of the search, so one allocation can still be made every cycle. The search
moves to the next chunk after every pick and whenever the chunk is empty, so
the chunks take turns. A CLEAR therefore
never waits for a table entry. The dead ways of an instrument that is still
pending count as taken for other instruments until it gets an entry, and
those instruments see the bucket as fuller than its live orders.

Walk and retirement
~~~~~~~~~~~~~~~~~~~

The walk visits the buckets of both banks with one cursor per bank while any
entry needs visits, and a visit writes its bucket back without the slots
dead by the table. An entry counts a visit toward its lap when the visit's
decision comes three or more cycles after the allocation, because only then
did its lookup see the new mask. An entry whose two counters have each seen
every row of their bank retires, one entry per cycle:

* every slot of an incarnation from ``base`` to ``cover`` has been written
  back empty by a visit or a later write that saw the mask, and no such slot
  can be written again, so ``base`` takes ``cover``;
* when commits came during the lap (``newer`` not zero), their incarnations
  are dead but not covered, and ``pend`` is set again.

The check stage compares the incarnation a CLEAR would make live with
``base`` and waits while they are equal, so at most seven incarnations per
instrument are dead or in flight and the span from ``base`` to the check
stage's incarnation never covers all eight values. This keeps both the
own-instrument rule and the mask exact. ``st_base`` is read in C0 with the
directory and instrument state, and follows a retirement while a CLEAR waits
in C1, because C0 makes no other read while C1 is held.

Every instrument with dead incarnations is pending or in the table, and
every entry retires one lap after allocation. With n instruments pending, an
instrument gets an entry within about ``ceil(n/16)`` laps, and its ``base``
moves one lap later. Only the wrap wait remains, for the eighth CLEAR of one
instrument within that time.

Book rows
---------

Each side row is 64 levels of 80 bits split over 16 RAM banks of 320 bits,
and each side state is 105 bits beside it. One side datapath, ob_side, acts
on the side named by the decision for LEVEL-kind messages. Every cell
compares the sub and add prices in A1. A sorted row packed from cell 0 makes
the valid vector and the two better-than vectors thermometer codes, so A1
registers the vectors themselves, and every rank test of A2 (shift select,
published or not, refill of the last published index) is a single vector
bit. A2 applies the two update units and the shift, and ob_rank gives the
binary level indices of the change records and the kept depth beside them,
off the row path. ob_rank is the pipelined binary-tree ranker of
Concentrator Construction 2 in section 4.1 of the same paper, made bit
parallel, with a register stage wherever the instance asks for one. MODIFY
at a new price is a sub at the old level and an add at the new one in the
same pass, with the add placed against the row after the sub. MODIFY at the
same price is done in the sub unit alone, which takes the old quantity off
and adds the new one. The other side passes through unchanged. ob_cold
handles a CLEAR or SNAP_BEGIN itself by writing both rows empty and clearing
both side states except ``OB_SIDE_PSTALE``. Every cold message that uses a
row writes its side states back, and row data only for the side it changed
(both for a clear). An unbind copy writes both rows and side states, and a
bind copy writes nothing.

The m_bbo record is produced when the BBO state after the operation differs
from the one before it, with the stale bit before it taken from the
``OB_SIDE_PSTALE`` bit of the bid side state, which holds the stale bit of
the last published record. The state before is taken from the book before
the operation, and ob_record_format applies the rule on both paths.

Boundary and fills
~~~~~~~~~~~~~~~~~~

The side state holds the boundary P in ``OB_SIDE_BOUND`` and the refill flag
in ``OB_SIDE_RESCAN``. Both travel with the state through the rows, the
forwarding and the engine copies, and a CLEAR or SNAP_BEGIN clears them.
The cells see only the prices. ob_side_decide compares the add price with P
in one comparator beside the cells, and a new level behind the worst kept
level is inserted when a cell is free and either the side has no beyond
orders after the sub or the price is at or better than P. When the side is
full a new level must still be better than some kept level, so a
corrupted P can never push the new level itself out.

ob_side_update moves P in A2. An insert that leaves the side keeping 64
levels sets P to the price of the new level 63, which is read from the
shifted row but depends only on the shift selects and not on the adders. A
fill sets P to its own price. Deletes leave P alone.

A FILL operation reaches the side datapath like a LEVEL-kind message and
takes its side from the decision, which ob_otab copies from the operation
for every operation without table work. Its data never enters the cell
compares, because ob_rescan may drive it late in B0. The lane registers the
fill price and quantity into the add slots for A2 and forces the add vector
to the valid vector, so the shift appends the level behind the worst kept
level and change 1 reports it as an insert at its kept index when that is
below 32. The beyond unit takes the fill quantity and count in its subtract
slot and pins at zero as for any other change. A fill appends only when
``fill_append`` is high and the side keeps fewer than 64 levels.

After every operation that acts on a side, the refill request is formed in
A2 from bit 31 of the valid vector after the shift, the beyond count and
the flag. A fill with ``fill_end`` high
drops ``OB_SIDE_RESCAN`` first, so a side that is still short of levels
asks again in the same operation, and its report shows the request.

The stale bit of a fill is the ``OB_SIDE_PSTALE`` bit of the bid state,
ORed with the fault bits after the fill, so a fill changes the stale bit
only when it faults a side. Its channel and sequence are zero, which
ob_record_format fills in from the ``in_fill`` input.

Reports to the rescan
~~~~~~~~~~~~~~~~~~~~~

ob_side_report registers one report per message or fill that reaches the
book, on the cold path in B0+3 (``rpt_*`` of ob_cold) and on an engine in
B0+2 (``hrpt_*`` of ob_hot, merged with an OR like the results). Walks,
copies and engine messages on the cold path make none.

.. list-table:: report bus
   :header-rows: 1

   * - signal
     - meaning
   * - ``rpt_valid``, ``rpt_inst[OB_INST_W-1:0]``, ``rpt_side``
     - a message or fill of this instrument and its decision side
   * - ``rpt_acted``
     - the operation acted on ``rpt_side``, so the side fields below are
       valid
   * - ``rpt_request``
     - the operation set ``OB_SIDE_RESCAN`` of a side with fewer than 32
       levels and beyond orders
   * - ``rpt_kept[OB_LEVEL_W:0]``, ``rpt_beyond``, ``rpt_bound[31:0]``
     - kept depth, beyond count non-zero and P of ``rpt_side`` after the
       operation
   * - ``rpt_fill``, ``rpt_fill_done``
     - the operation was a fill, and it appended a level (ob_rescan counts
       a request as done on the second)

The bus carries only what ob_rescan reads. These points are fixed here
where the rescan interface left them open:

* The side fields and flags are zero unless the operation acted on
  ``rpt_side``, so a reject, an EPOCH, a SNAP_END and a clear report their
  header alone, with ``rpt_acted`` low. ob_rescan reads the side fields only
  under ``rpt_acted``, because zero fields would otherwise read as a side
  without beyond orders and end an open scan of that side.
* The beyond changes of the operation (sub, add and push, with price,
  quantity and count) and whether a fill appended a level stay in the side
  datapath's own report (``OB_SRPT_*``). The bound checkers of ob_cold and
  of the engines register them beside the report bus. An add or a push is
  worse than ``rpt_bound``. A sub is worse than P before the operation. A
  MODIFY whose sub takes the last beyond order and whose add then appends a
  level that fills the side moves P past the price of that sub.
* The fill-without-record output of ob_hot is ``res_none``, like its
  ``res_valid``, and the top level connects it to ``hres_none`` of ob_pub.

A fill that appends nothing drives ``res_none`` (cold) or the ``res_none``
output of ob_hot in its result cycle instead of a record, and ob_pub returns
its depth and BBO credits in the next cycle.

Hot path
--------

Eight hot engines (two in the pnr and formal configurations) each serve one
instrument. Steering is by the ``OB_OP_PATH`` field of an operation, which is
``OB_PATH_COLD`` (0) for the cold path and e+1 for engine e. The check stage
sets it in C2 from the binding table of ob_migr. EPOCH and BAD_INSTRUMENT
messages always take the cold path. A rejected message of a bound instrument
travels its engine as a bubble so that its record stays in order. Hot
messages do not use a row bank, so ``OB_OP_USE_ROW`` is 0 for them, and
ob_cold lets them pass untouched. A FILL operation of a bound instrument
carries its engine in the path field and ``OB_OP_USE_ROW`` 0, and the engine
runs it through the lane of its side with the same rules as the cold path.

.. list-table:: book stage timing
   :header-rows: 1

   * - cycle
     - hot engine
     - cold path
   * - B0
     - compare (A1) on the engine flops, level 0 price after the operation
     - compare (A1), row from RAM or forwarding
   * - B0+1
     - update and shift (A2), records formed, engine written at the end
     - update and shift (A2)
   * - B0+2
     - result bus to ob_pub
     - result row, records formed, row write in B0+2 or B0+3
   * - B0+3
     - nothing
     - result bus to ob_pub

Both paths are built from shared side modules. They are combinational
except ob_side_lane, which holds the register between A1 and A2.

.. list-table:: shared side modules
   :header-rows: 1

   * - module
     - used by
     - work
   * - ob_side_decide
     - ob_side_lane
     - A1 cell compares of the sub and add prices, the valid and
       better-than vectors, the insert, delete, push and beyond decisions,
       and which cell becomes level 0
   * - ob_side_update
     - ob_side_lane
     - A2 sub and add units (ob_side_acc, pinned at zero and at the field
       limit), beyond counters, shift from the vector bits, changes 0 to 2
       with their indices from three ob_rank trees, kept depth and fault
   * - ob_side_lane
     - ob_side, ob_hot_engine
     - ob_side_decide, the A1 to A2 register, and ob_side_update on a row
       and side state that the caller supplies in A2
   * - ob_record_format
     - ob_cold_record, ob_hot_engine
     - m_depth and m_bbo record fields and the BBO change rule, with the
       FILL kind
   * - ob_side_report
     - ob_cold, ob_hot_engine
     - the registered report of an operation to the rescan, zero while idle

ob_side gives its lane a registered copy of the A1 row, because that row
comes from RAM or forwarding, and registers the lane's result into B0+2.
ob_cold_record forms the records there and registers them into B0+3.

An engine (ob_hot_engine, with its number as the ``engine_id`` port) holds
both rows and side states of its instrument in flops and runs one lane per
side on them. The flops are written only through the load port before the
engine serves an instrument, so they have no reset. In A1 each lane
compares the decision prices with its cells, and the engine settles the
level 0 price after the operation from the lane's level 0 prediction. In A2
the lane works on the engine flops, which still hold the A1 row because
operations on one engine are at least two cycles apart and a load never
meets one. A2 compares only the level 0 quantity of the unit that changed
level 0, forms the records with ob_record_format, and writes the flops at
the end of B0+1. The results are registered into B0+2. An engine drives zero
on every result and unload output when it has none, and ob_hot merges the
engines with an OR, because at most one operation per cycle reaches the
book.

.. list-table:: ob_hot
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``bk_valid``, ``bk_op``, ``bk_info``
     - in
     - B0 book bus. Engine e acts on operations with path e+1 that are
       messages, FILL or COPY operations
   * - ``fill_append``, ``fill_price``, ``fill_qty``, ``fill_cnt``,
       ``fill_end``
     - in
     - B0 fill data from ob_rescan, shared by every engine
   * - ``load_valid``, ``load_engine``, ``load_bid_row``, ``load_ask_row``,
       ``load_bid_state``, ``load_ask_state``
     - in
     - B0+1, both sides of a bound instrument from ob_cold, written into the
       engine at the end of B0+1
   * - ``unload_valid``, ``unload_bid_row``, ``unload_ask_row``,
       ``unload_bid_state``, ``unload_ask_state``
     - out
     - B0+1, from flops, both sides of the engine named by a COPY UNBIND
       operation in B0
   * - ``res_valid``, ``res_depth``, ``res_bbo_valid``, ``res_bbo``
     - out
     - B0+2, registered, records of every message on an engine and every
       engine fill that appended a level, to the ``hres_*`` inputs of ob_pub
   * - ``res_none``
     - out
     - B0+2, an engine fill that appended nothing, to ``hres_none`` of ob_pub
   * - ``hrpt_*``
     - out
     - B0+2, report of every engine message and fill to ob_rescan
   * - ``fault_valid``, ``fault_inst``
     - out
     - B0+2, integrity fault of that message, to the ``hfault_*`` inputs of
       ob_csr

A COPY operation has ``OB_OP_IS_MSG`` 0, kind ``OB_K_COPY``, the direction
in its type field (``OB_COPY_BIND`` from the cold row to the engine,
``OB_COPY_UNBIND`` back), the engine in its path field, ``OB_OP_USE_OTAB`` 0
and ``OB_OP_USE_ROW`` 1. It makes no record. For a bind, ob_cold reads both
rows and side states of the instrument with the usual read placement, takes
them straight from the RAM outputs in B0 and drives ``load_*`` in B0+1. For
an unbind, ob_cold holds ``unload_*`` and writes it into both rows and side
states of the instrument in B0+2 or B0+3. The side state travels whole,
including the fault bit and ``OB_SIDE_PSTALE``, so the m_bbo rule (a record
when the BBO state differs from the last published one) holds across a
change of path.

.. list-table:: ob_migr
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``hot_valid[E]``, ``hot_inst[E*OB_INST_W]``
     - in
     - active hot list from ob_idir, registered every cycle
   * - ``hot_apply``
     - in
     - pulse from ob_idir when an APPLY has made its entries active
   * - ``bind_valid[E]``, ``bind_inst[E*OB_INST_W]``
     - out
     - binding table, read by the check stage and the registers
   * - ``bind_busy``
     - out
     - high from ``hot_apply`` until the binding follows the hot list. The
       check stage takes no FIFO head and DIR_BUSY reads 1 while it is high
   * - ``copy_req_valid``, ``copy_req_op``, ``copy_req_ready``
     - out, out, in
     - COPY operation to ob_hzd, presented from the start of a migration
       and held until ready
   * - ``park_valid``, ``park_inst``, ``park_path[3:0]``
     - out
     - parking, from the cycle after the start to the cycle of the marked
       point, to the check stage
   * - ``park_release``
     - out
     - from the cycle after the copy is taken to the marked point, to ob_hzd
   * - ``park_hold``
     - out
     - from the cycle the copy has been written to the marked point, to
       ob_hzd
   * - ``replay_idle``, ``park_stall``
     - in
     - from ob_hzd, for the marked point and the stall count
   * - ``chk_wait_valid``, ``chk_wait_inst``
     - in
     - from the check stage, no migration of ``chk_wait_inst`` starts in
       this cycle
   * - ``migr_busy``, ``migr_inst[15:0]``
     - out
     - high from the start of a migration of ``migr_inst`` to its marked
       point (``park_valid`` and ``park_inst``), for ob_rescan
   * - ``migr_pending``
     - out
     - MIGR_STATUS.BUSY
   * - ``migr_done``, ``migr_length[15:0]``, ``migr_stall[15:0]``
     - out
     - pulse at the marked point, with the migration's length and stall
       cycles, to ob_csr

ob_migr registers the hot list every cycle and compares it with the
binding table into two masks: engines to unbind and hot slots to bind. A
change of the list, or ``hot_apply``, holds every decision for three cycles
until the masks are formed from the new list. The next migration is the
oldest owed move, by the ages below. Among moves of equal age, which are
the moves of one marker, the lowest engine to unbind goes first, and
otherwise the lowest instrument binds to the lowest free engine. When the
oldest move is a bind and no engine is free, the oldest unbind goes
instead. The next migration starts when ob_migr is idle or in the cycle of
the marked point of the one before, so migrations follow each other with
no gap, unless C2 holds an operation of its instrument in that cycle
(``chk_wait_valid``).

Two comparison trees of ``OB_ENGINES`` leaves pick the oldest unbind and
the oldest bind, and their results are registered. A leaf key is the age
above a tie break (the inverted engine number, or the inverted rank of the
slot's instrument among the hot slots, which is registered with the list),
so every key is unique and each node keeps the larger one. A decision
reads picks formed one cycle earlier. That is safe because owed ages count
up together, so their order holds from one cycle to the next, and because
the masks settle two cycles after a list change, a cycle before the first
decision, and two cycles after a copy changes the table, at least seven
cycles before its marked point. The decision compares the two picked ages,
and an unbind wins a tie.

A migration has three states. In DRAIN it parks its instrument and presents
the copy, and ob_hzd takes the copy once the old path has drained. The
binding entry changes in the cycle the copy is taken, one cycle before the
copy is on the issue bus, and the state moves to REPLAY with
``park_release`` high. The marked point is the first cycle of REPLAY with
the copy past F+7 (nine cycles after it was taken) and ``replay_idle``
high. ``park_hold`` is high from the copy write to the marked point, so
nothing is parked once replays can start and the queue empties even when
the instrument takes every message. Parking ends with the marked point, so
the operation held in C2 and the next ones of the instrument leave onto the
new path through the binding table. Waiting for the copy's write keeps a
second migration of the same instrument behind it.

Each migration counts the cycles with ``park_stall``, including the cycle
of its marked point, which the hold can stall. For the order and for its
length, ob_migr keeps a 16-bit age for every engine (its unbind) and every
hot slot (its bind). An age is 1 in the cycle after a change of the list or
``hot_apply``, goes on counting while its move is owed and is cleared
otherwise. Ages stop at 65,535, and moves owed that long count as equal,
which is far past the 4,096 cycles within which the specification ends
every move. A move stays owed while a migration of the same instrument in the
other direction runs. A change that puts a listed instrument in another slot
carries its age across from the old slot, which takes an 8-by-8 compare of
the new list with the registered one. A migration loads the age of its move
when it starts and counts on to its marked point, so it includes its wait
behind the other migrations of its marker and nothing before that marker.
An APPLY moves the same way, with the FIFO head held by
``bind_busy``, so its migrations see no new messages and each takes about
ten cycles. Book reset clears the table, the state and the parked
operations.

ob_pub registers the engine result bus once, so both paths reach the merge
at F+7 and results arrive there in issue order, at most one per cycle. The
merge is a select with no skid and no priority, and no result waits in it.
Each stream has one queue in issue order, because the last records of a
migrating instrument on its old path can still be queued when its first
record on the new path arrives. A queue is a 32-entry two-port RAM behind a
two-entry head, and a record that finds the queue empty drives ``tvalid``
and ``tdata`` in its own cycle and is held in the head only if it is not
taken at once.

The BBO table is written in the order records enter the m_bbo queue. It is
split into banks of 128 entries, one macro deep at full size, and a write
passes the table write register and then the write register of its bank,
so every write net from logic drives at most one row of macros. A read in
cycle t reads the banks in t. A write still in either register in t is
forwarded instead, the younger first, and a write entering the table write
register in t is not, which keeps the rule of the interface specification
that a read returns the last record queued before its cycle. Until the init
walk has written an entry, a read of it returns the instrument and the
stale bit only, because the entry can still hold a record from before the
book reset.

Rescan
------

ob_rescan serves the refill requests of the book paths one side at a time.
It has four parts: the request queue (ob_rescan_queue), the scan control
and the fills (ob_rescan), the collect queue (ob_rescan_collect) and the
refill array (ob_rescan_array).

Request queue
~~~~~~~~~~~~~

Each report bus can carry a request in any cycle. A request passes only if
its side has no pending bit, which is set as it passes and cleared when the
side is served. The two requests of one cycle enter a four-entry skid of
flops and are written one per cycle into a single-port RAM of one word per
side (4,096 x 32 at full size), which is read into a head register while
the skid is empty. One issue per cycle over the two report latencies brings
at most n+1 reports in n cycles, so the skid never holds more than two.

Scan control
~~~~~~~~~~~~

A scan runs through these states:

.. list-table::
   :header-rows: 1

   * - state
     - work
   * - probe
     - a fill is offered, and at its B0 the incarnation of the instrument
       is read from a table that every accepted CLEAR and SNAP_BEGIN writes
       at T3
   * - probe report
     - the report of the probe gives P, the kept depth and whether beyond
       orders remain
   * - CAM
     - the CAM is read one row of ``OB_WAYS`` entries per cycle into the
       collect queue, through a read port of ob_cam
   * - walk
     - ob_rebuild walks both banks, and every visit image of a lap is
       collected at its T3
   * - drain
     - the collect queue empties, and the number of fills is set
   * - fill
     - fills are offered one at a time
   * - finish
     - one fill with ``fill_end`` and nothing to append is offered

The scan keeps its instrument, side, incarnation and P (as a key, the
price for bids and its complement for asks, so one compare serves both
sides). It takes P from the probe report and moves it at every fill it
appends. P moves in the book only when the side comes to 64 levels or
pushes a level out, and a report of either ends the scan, so the two copies
agree while the scan follows the side. Each decision at T3 of an accepted
message of the side is turned into a change of the array by P alone: the
sub and the add count when their prices are worse than P.

A change counts only if the order's location had been scanned at its T3.
For the CAM that is a row read before T3, or read in the T3 cycle itself,
because the read sees the entry before the T3 write. For a bucket it is a
row of the lap so far: the walk phase records, per bank, the row of the
first visit it collects and the number of visits since, and the visits of
each bank arrive in cursor order. Visits that were taken before the walk
phase began are counted off at their T3 and not collected.

Collect queue
~~~~~~~~~~~~~

Visit images (from the CAM port or the T3 bus) enter a two-entry buffer as
a match mask of live slots of the side worse than P with their keys and
quantities, and changes enter a queue of 20 entries. Each cycle the array
takes one update: the fill at its B0 first, then the oldest change, if every
visit queued ahead of it has drained, then the next matched slot of the
head visit. A change therefore never acts on an order whose slot is still
waiting in the buffer.

Two cuts keep the array's update chain short. The next slot of the head
visit is picked one cycle ahead, from the mask the head will hold, and its
key and quantity are registered with the pick, so the array reads its add
key from a register. The fill is left out of the choice, because it is known
only late in B0 from the report buses. The collect queue offers the change
or the slot in every cycle, the array forms its update without the fill, and
a fill selects the array moved up by one entry at the array's registers
instead. The offered update then stays in the queue for the next cycle, so
every update meets the array in the same cycle as when the fill took part in
the choice. A visit is taken from the walk only while the buffer and the
visits in flight leave it an entry and no change waits, which bounds the
change queue by the slots of two visits.

Refill array
~~~~~~~~~~~~

The array is 64 entries of key, quantity and count in flops, sorted best
first, with a cutoff key. Every entry compares the sub and the add key in
parallel, a sub unit and an add unit read their matched entries and write
them back, and one shift moves the entries for a removal, an insert or
both. The sub acts before the add, which matters only at one key. An insert
into a full array drops the worst entry and sets the cutoff to it, and a key
worse than every entry of a full array sets the cutoff to itself.

Quantity and count are kept at the widths of the beyond counters (51 and 19
bits), which hold every order the table can, so an entry always carries the
true total of its collected orders and a sub never finds too little. The
head is pinned to the level fields as it is read (``head_over`` when the
quantity is above 2^32-1 or the count above 65,535). The pin is formed from
the head registers alone, so the wider adder drives only the entry registers
and the update chain gains a few carry levels and loses the pin muxes.

Fills
~~~~~

One fill is in flight at a time. Its role is settled at its B0 by the state
then: the probe, an appending fill, or the fill that ends the refill. A
fill already issued when a CLEAR ends the scan appends nothing and carries
no ``fill_end``. The next scan opens only after that fill has passed its
B0, and so after its report. ob_rescan drives the fill data to both book
paths in B0 from the array head.

A request is counted three cycles after the scan returns to idle, in
RESCAN_COUNT if a report of the side showed a fill that appended
(``rpt_fill_done``) and in RESCAN_ABORT otherwise. The wait covers the cold
report of the last fill at B0+3, and the report of an earlier fill that can
trail a CLEAR ending the scan at its T3 by two cycles. No scan opens and
BUSY stays high during the wait, so the report matches the scan's own
instrument and side.

.. list-table:: ob_rescan
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``rpt_valid``, ``rpt_inst``, ``rpt_side``, ``rpt_acted``,
       ``rpt_request``, ``rpt_kept``, ``rpt_beyond``, ``rpt_bound``,
       ``rpt_fill``, ``rpt_fill_done``
     - in
     - cold report bus, B0+3
   * - ``hrpt_*``
     - in
     - engine report bus, B0+2, same fields
   * - ``dec_valid``, ``dec_op``, ``dec_info``
     - in
     - T3 decision, with ``OB_DEC_IN_CAM``
   * - ``dec_cam_index``, ``dec_image``
     - in
     - T3 CAM entry of the order and the bucket image written
   * - ``bk_valid``, ``bk_op``
     - in
     - B0, for the fills
   * - ``cam_rd_row``, ``cam_rd_image``
     - out, in
     - CAM scan read, combinational
   * - ``walk_req_ready``
     - in
     - visits taken, for the visits in flight
   * - ``scan_walk[1:0]``, ``walk_hold``
     - out
     - walk request per bank and hold of every visit, to ob_rebuild
   * - ``bind_valid``, ``bind_inst``, ``epoch_cur``
     - in
     - path and epoch of a fill
   * - ``migr_busy``, ``migr_inst``
     - in
     - no fill is offered for ``migr_inst`` while ``migr_busy`` is high
   * - ``fill_req_valid``, ``fill_req_op``, ``fill_req_ready``
     - out, out, in
     - FILL operation to ob_hzd
   * - ``fill_append``, ``fill_price``, ``fill_qty``, ``fill_cnt``,
       ``fill_end``
     - out
     - B0 fill data to ob_cold and ob_hot
   * - ``rescan_busy``, ``rescan_waiting``, ``rescan_count``,
       ``rescan_abort``
     - out
     - RESCAN registers

A FILL operation has ``OB_OP_IS_MSG`` 0, kind ``OB_K_FILL``, the instrument,
side and incarnation of the scan, the path from the binding table (engine
e+1 or the cold path), the epoch in force, ``OB_OP_USE_OTAB`` 0 and
``OB_OP_USE_ROW`` 1 on the cold path only. Its type field is zero, because
the role is chosen at B0.

ob_rebuild ORs ``scan_walk`` into its walk requests and masks both with
``walk_hold``. ob_otab adds ``OB_DEC_IN_CAM`` to the decision (set when the
order's slot is a CAM entry), ``dec_cam_index`` and ``dec_image`` from its
T3 registers, and passes the CAM read port through.

The report buses and the migration window are held idle in ob_top of this
release, so no request reaches the queue at the top level yet.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - size (full)
     - ports
   * - ingress FIFO
     - 2 banks x 256 x 220, alternate entries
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
     - 2 sides x 2 phase banks x 1,024 x 105
     - 1RW
   * - BBO table
     - 2,048 x 256
     - 1R1W
   * - output queues
     - 32 x 384 and 32 x 256
     - 1R1W

The FIFO's stashes and prefetch queue, the two-entry heads of the output
queues, the issue queue, the CAM, the purge table with the per-instrument
dead-incarnation state and the engines are flops.
Every RAM sits behind ``ob_ram_1rw`` or ``ob_ram_1r1w``. Read data appears
in the cycle after the read and holds until the next read of that RAM, and
a 1R1W read and write of one address in one cycle returns the old data. The
simulation models fill the array with random data at time zero.

The wrappers tile an array onto the macro kind of the smallest footprint,
with the placement halo counted and a charge per data bit for every extra
row of macros, because each row adds a read-mux input and a macro pin to
every write data bit.

Before placement nothing buffers a net that drives many macro pins, and
each pin is 5 fF, so a single gate on the address of every macro of a bank
costs several nanoseconds. The order-table banks and the book rows and side
states therefore give their port controls one cycle ahead (``AHEAD``). The
wrapper registers ``en``, ``we`` and ``addr`` in one copy per group of
macros of one macro row, eight for the buckets and four for the rows, and
the write data arrives in the cycle of the access. ob_otab forms the
controls of the next cycle from the issue register inputs of ob_hzd
(``iss_next_valid``, ``iss_next_op``), the issue bus for a late lookup, T2
for the write and the init walk. ob_cold forms them a cycle earlier still
and registers them once per row slice, as described above. Both use a
charge of 4 um2 per bit and extra row, so at full size the buckets are
tiled from fakeram7_2048x39 in four rows and the rows and side states from
fakeram7_256x32 in four rows, and a write data bit drives four macro pins
per bank.
