Microarchitecture
=================

This chapter describes the units of ``lhn_top`` and the signals between them.
The types are defined in ``rtl/lhn_pkg.sv`` and the connections in
``rtl/lhn_top.sv``. Every signal that crosses a unit boundary is listed here
with its timing, because the units are built and tested separately.

Pipeline
--------

Every coherent operation passes through one directory pipeline of six stages.
An operation never stalls once issued. An operation that cannot complete its
pass is replayed, which means that its tracker requests issue again.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - c0
     -
     - Request flit registered in the ingress register.
   * - c1
     - D0
     - Tracker allocation and issue arbitration in ``lhn_tracker``. The chosen
       operation is registered as ``trk_dir_issue_d1``.
   * - c2
     - D1
     - Bank address presented to the macros. Set hazard check. Line-lock
       search over all trackers and completion entries. Locked-way mask.
   * - c3
     - D2
     - Macro output registered through the bank mux.
   * - c4
     - D3
     - SECDED correction of 32 codewords and tag compare.
   * - c5
     - D4
     - Lock result applied. Hit or victim choice and sharer encoding.
   * - c6
     - D5
     - Row write posted. Dispatch registered towards snoop issue, the memory
       interface, the back-invalidation engine and the trackers.
   * - c7
     -
     - Snoop flit or ARVALID at the port.

Issue, ``lhn_tracker`` to ``lhn_dir_pipe``
------------------------------------------

``trk_dir_issue_valid_d1`` and ``trk_dir_issue_d1`` are flops in the tracker
unit. They are valid for exactly one cycle per issue. The directory pipeline
accepts every issue, and the tracker unit issues only while
``snp_trk_ready`` is asserted. ``lock_owned`` is set when the operation already
holds its line lock, which is the case for a chain successor that has been
woken and for a replayed operation that had become active.

Both units advance the operation through D1 to D5 in lock step, so the tracker
unit knows which operation is in D4 without being told.

Set hazard and replay
---------------------

In D1 the pipeline compares the set of the operation against every valid
operation in D2, D3, D4 and D5 and against the posted write of its bank. A
match marks the operation for replay. The flag travels with the operation and
is presented in D4 as ``dir_trk_hazard_d4``. A replayed operation writes
nothing and dispatches nothing.

Each bank has one port. A lookup in D1 takes the port ahead of the posted
write, except when the posted slot is full and another write to the same bank
is in D5. In that cycle the posted write takes the port and the D1 lookup to
that bank is replayed. The posted slot therefore never overflows.

The pipeline also replays an operation in D4 when it needs a victim and none
is allowed (every way locked or retired), when the victim is valid and
``trk_dir_bi_avail`` is low, or when it needs a write data buffer slot and
``mem_dir_wdb_avail`` is low. The D5 disposition then reads ``DISP_REPLAY``.

Line lock
---------

The tracker unit holds one lock entry for each of the 96 trackers and 32
completion entries. An entry that is valid for the lock carries its line, a
head flag (active holder), a tail flag and a next pointer. Waiting operations
form a singly linked chain from the head.

In D1 the tracker unit compares the line of the issued operation with every
lock entry and registers the match vector. In D2, D3 and D4 the vector is
corrected every cycle: a bit is cleared when its entry releases the lock, and
a bit moves when a tracker hands its lock to a completion entry. New claims by
other operations need no correction, because every operation that could claim
the same line is in the same set and is replayed by the set hazard. In D4
``trk_dir_lock_held_d4`` is the OR of the corrected vector, excluding the
operation's own tracker when ``lock_owned`` is set.

When the lock is held and the operation is not a hazard replay, the tracker
unit links it into the chain at the edge after D4. A request joins at the
tail. An eviction notice joins directly behind the head. When the lock is free
the operation becomes the head and tail of a new chain. The pipeline writes the
directory and dispatches only for an operation that becomes or is the head.

When a head releases, its successor becomes head and requests issue with
``lock_owned`` set.

Dispositions, ``lhn_dir_pipe`` to ``lhn_tracker``
-------------------------------------------------

``dir_trk_disp_valid_d5`` is asserted in D5 for every issued operation. The
disposition says whether the operation became active, was chained or is to be
replayed. For an active operation it carries the set and way, the number of
snoop acks expected, whether a memory read was dispatched (the memory
interface then reports the data sent), whether snoop or write-back data is to
be captured into the write data buffer slot ``slot``, the answer the tracker
must send (``ans_e``), the granted state, and ``comp_follows``.

A victim that needs back-invalidation is claimed with ``dir_trk_bi_claim_d4``
and ``dir_trk_bi_line_d4`` in D4, using the tracker whose home tag ``trk_dir_bi_htag``
names. The tracker unit keeps that eviction-class tracker reserved ahead of
time, never taking one of the last ``EvictKeepFromBi`` eviction-class
trackers. In D5 ``dir_trk_bi_valid_d5`` and ``dir_trk_bi_d5`` give its acks and
capture slot, and ``dir_bi_valid_d5`` with ``dir_bi_snp_d5`` give its snoops to
the back-invalidation engine.

Tracker completion
------------------

A tracker sends its answer (``ans_e``) on the response-out path once all its
conditions hold:

.. list-table::
   :header-rows: 1

   * - Answer
     - Sent when
   * - ``ANS_EVICT_ACK``, ``ANS_WB_DONE``
     - At once after D5.
   * - ``ANS_WB_PULL``
     - At once after D5. The slot is in the flit.
   * - ``ANS_GRANT``
     - When every expected ack has arrived.
   * - ``ANS_COMP``
     - When every expected ack has arrived. Used when ``comp_follows`` was
       set in forwarded or memory data.
   * - ``ANS_NONE``
     - Nothing is sent.

A tracker is finished when its answer is sent, every expected ack has arrived,
the memory interface has reported its read data sent (if it dispatched a
read), and any captured data has both beats in the write data buffer and has
been handed to the memory interface as a write. A finished core-class tracker
that granted a line waits for the requester's CompAck. If the CompAck has
arrived the tracker releases the lock at once. Otherwise the lock moves to a
completion entry and the tracker frees. Other classes release the lock when
finished.

Home tags
---------

The home tag ``htag`` is ``{gen, trk}``. Every tracker has a generation bit
that toggles on each allocation. Snoops, read data, Comp and Grant carry the
tag, and cores return it in snoop acks, CompAck and snoop data. A completion
entry keeps the tag of the tracker it took over. A CompAck is matched to the
tracker with that number and generation if it has not yet handed off, and
otherwise to the completion entry holding the tag. A tracker is not allocated
while a completion entry holds the tag it would receive.

Ingress
-------

``lhn_ingress`` holds the core queue (``CoreQueueDepth``), the eviction queue
(``EvictQueueDepth``), the retry list and the granted-request buffer
(``GrantBufDepth``). It returns the initial link credits of both request
classes one per cycle after ``dir_ing_init_done`` rises.

``ing_trk_core_valid`` presents one core request, the head of the granted
request buffer ahead of the head of the core queue. ``trk_ing_core_ready`` is
asserted in the cycle the tracker unit allocates a tracker for it and issues
it. A granted resend (``granted`` set) goes straight into the granted-request
buffer when it arrives, and its link credit is returned at once. A new request
at the core queue head is presented when the buffer is empty and
``trk_ing_core_free`` is not zero. It is answered with ``RSPO_RETRY``, and its
requester is placed on the retry list, when the free trackers do not exceed
the buffered resends. ``RSPO_CREDIT_GRANT`` goes to the next core on the retry
list while the grants not yet issued to a tracker are fewer than
``GrantBufDepth``, so every resend finds a buffer entry. The retry list holds
each waiting core once, with a count of its retried requests, and a core that
still has retried requests after a grant goes back to the tail. An AMO request
is answered with ``RSPO_ERROR`` until the atomic unit is built.

``ing_trk_evict_valid`` presents the oldest notice, and ``trk_ing_evict_ready``
takes it.

Response collection
-------------------

``lhn_rsp_collect`` sinks one response flit and one data flit per cycle and
returns a link credit for each. Snoop acks go to the trackers
(``rsp_trk_ack``) and, with their source core, to snoop issue. CompAcks go to
the trackers. Each data beat is written into the write data buffer slot that
the flit names (``rsp_mem_wdb_fill``) and reported to the trackers by home tag
and beat.

Snoop issue
-----------

``lhn_snoop_issue`` takes the pipeline's dispatch and the back-invalidation
engine's dispatch. A dispatch becomes at most two flits: the forward or
to-home snoop to the owner (unicast), then one SnpInv to every core in
``inv_mask`` (multicast form when more than one core). ``snp_trk_ready`` is
asserted while the dispatch queue has room for ``PipeSlack`` more dispatches.
A dispatch registered in D5 reaches the port in the next cycle when the queue
is empty and a credit is available.

Memory interface
----------------

``lhn_mem_if`` queues one read per dispatch and issues one AR per cycle with
the tracker number as ARID, a 64-byte INCR burst of two 256-bit beats. RREADY
is held high. Read data is cut through to the data-out path when
``out_mem_dat_ready`` allows and is otherwise held in the read data buffer line
of that tracker. When the second beat has been sent ``mem_trk_sent_valid``
names the tracker.

The write data buffer has ``NumWdb`` byte-masked lines. ``mem_dir_wdb_avail``
and ``mem_dir_wdb_slot`` offer the next free line, and ``dir_mem_wdb_take_d5``
takes it. A tracker hands a full line to memory with ``trk_mem_wr_req``, and
the line is freed after BRESP. A read or write of a line that has a write
awaiting BRESP waits.

Output arbitration
------------------

``lhn_out_arb`` owns the response-out and data-out link credits. Response-out
alternates between the ingress and the trackers. Data-out carries the memory
interface's beats.
