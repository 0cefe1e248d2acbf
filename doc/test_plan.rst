Test plan
=========

Every top-level test runs on one testbench build (``tb_top``): the slice, 64
MOESI core models, the mesh model with per-destination delay, reordering and
broadcast fan-out, the AXI memory model and the I/O and APB models. The
transaction-level reference model predicts every response of the slice, and
the global checker enforces the three rules of the requirements (single writer
or several readers, every read returns the latest written value, and a
tracker's expected acks equal the true holders at broadcast time). A test is
chosen with ``+test=<name>`` and registered in ``dv/tests/tests.mk``, so that
``make sim T=<name>`` runs it.

A test prints ``RESULT <name> PASS`` only if the reference model, the global
checker, the core models and the test's own checks reported no error, every
request and notice has completed and the slice has drained, and the cycle
watchdog has not fired. The pass criteria in the tables below are the checks
that a test makes on top of these. A test that fails and is not yet expected
to pass is listed with its reason in ``dv/tests/known_failures.txt``.

Ordering races
--------------

The mesh model can hold every message of one channel and opcode to or from
one core and release it later (``hold`` and ``release_hold``). The directed
tests use these holds to place a message before, among or after others, and
they read the order that actually occurred from a log of the flits at the
ports of the slice. A test fails when the intended order did not occur, so a
change of timing cannot turn it into a test of something else.

Unless a row says otherwise, a counted line is held in S by cores 1 to 6 (a
DST_S entry with six counted sharers), the requester is core 20 and the domain
mask is every core, as after reset.

Counted broadcast
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_cnt_cross_before``
     - ReadUnique to a counted line while sharer 4 evicts. The Evict reaches
       the home after the broadcast and before any other sharer's ack.
     - Eviction crossing a broadcast
     - One counted broadcast to the whole mask. The Evict is answered
       ``RSPO_EVICT_ACK``, core 4 never acks, the requester ends in M and
       every sharer in I.
   * - ``top_cnt_cross_during``
     - As above, the Evict arriving between the acks of two sharers and the
       other three.
     - Eviction crossing a broadcast
     - As above, with the notice between the first and the last ack.
   * - ``top_cnt_cross_after``
     - As above, the Evict arriving after every other ack.
     - Eviction crossing a broadcast
     - As above. No data, Comp or Grant reaches the requester before the
       notice.
   * - ``top_cnt_cross_upgrade``
     - The requester is sharer 2 (ReadUnique from SM) and acks its own
       broadcast, sharer 4 evicts during the acks.
     - Eviction crossing a broadcast, P2
     - As ``top_cnt_cross_during``, requester in M.
   * - ``top_cnt_cross_owned``
     - Line dirty at owner 1 in O with counted sharers 2 to 7. SnpFwdUnique
       to the owner and a counted broadcast to the mask less the owner,
       sharer 4 evicts during the acks.
     - Eviction crossing a broadcast, O2
     - Broadcast mask excludes core 1, requester in M after the forward and
       Comp.
   * - ``top_cnt_fallback``
     - Six counted sharers, two evict, so four remain, which is the pointer
       capacity. A ReadUnique follows. Then owner 20 gets five counted
       sharers who all evict, and a ReadUnique from core 30 follows. A third
       line's counted sharers all evict before a ReadUnique.
     - The count falling back to the pointer capacity
     - First ReadUnique: one counted broadcast, no named SnpInv, exactly four
       acks from cores 3 to 6, the checker confirming the expected acks.
       Second: no broadcast, one SnpFwdUnique to core 20 without
       ``comp_follows``. Third: no snoop, requester in E.
   * - ``top_cnt_backinv``
     - A set filled with 16 lines: the victim owned by core 1 with one counted
       sharer left (two holders), fifteen lines with three holders each. Three
       misses to the set and a read of the victim line are issued together
       while the sharer's ack is held.
     - Back-invalidating a counted entry while requests to the same set wait
     - SnpToHome to the owner and a counted broadcast to the mask less the
       owner. The read of the victim is not served while the ack is held.
       Every request completes, the victim's holders end in I and exactly 16
       lines of the set are held at the end.
   * - ``top_late_bcast``
     - The broadcast copy to core 40, which does not hold the line, is held
       until after every ack, the requester's data and its CompAck. Core 40
       then reads the line.
     - O1
     - No delivery report while the copy is held. The read gets no snoop and
       no data before the copy is released, and its SnpFwdShared follows the
       delivery report. Requester in O and core 40 in S at the end.
   * - ``top_owner_wb``
     - Owner 1 in O with six counted sharers sends WriteBack while core 20's
       ReadUnique broadcasts. The WriteBack reaches the home after the
       owner's forward and before any sharer ack.
     - O2
     - The WriteBack is answered ``RSPO_WB_DONE`` and lowers no count, no
       Comp is sent before the last sharer ack, requester in M.
   * - ``top_owner_wb_late``
     - As above, with SnpFwdUnique to the owner held until the WriteBack is
       at the home.
     - O2, O3
     - The WriteBack is not answered before the owner has served its snoop,
       then as above.
   * - ``top_requester_wb``
     - The requester, granted M by a counted ReadUnique, stores and writes
       back while the delivery report is held.
     - P1, protocol model run ``msg_own_notice``
     - The WriteBack is not answered before the delivery report and is then
       pulled. Memory holds the requester's data.
   * - ``top_requester_wb_upgrade``
     - As above with sharer 2 as the requester.
     - P1
     - As above.
   * - ``top_notice_s2``
     - Thirty-two write-backs of cores 32 to 63 whose pulled data is held
       occupy the eviction class. Sixteen ReadUniques then cross notices of
       cores 0 to 15 (eight Evicts from E, eight WriteBacks from M) and
       await them, the notices are released, and cores 32 to 47 read the
       sixteen lines.
     - S2, L1
     - Every awaited notice is answered and every later read is served while
       the write-back data is still held. After the data is released,
       everything completes and memory holds the written-back lines.

Full-ack mode
-------------

An entry is made unknown with the testbench backdoor ``dir_set_unknown``,
which marks the entry of a line unknown in the directory and in the
reference model. The line is held as the row says beforehand.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_full_cross_before``
     - ReadUnique to an unknown line held in S by cores 1 to 6 while core 4
       evicts. The Evict reaches the home before any ack.
     - Eviction crossing a broadcast, L2, S4
     - One full-ack broadcast to the whole mask, acked by all 64 cores. The
       Evict is answered ``RSPO_EVICT_ACK`` and core 4 acks only after that.
       Requester in M, the next read gets a named SnpFwdShared.
   * - ``top_full_cross_during``
     - As above, the Evict arriving after the acks of cores 32 to 63 and
       before the others.
     - Eviction crossing a broadcast
     - As above.
   * - ``top_full_cross_after``
     - As above, the Evict arriving after every other ack.
     - Eviction crossing a broadcast
     - As above. No data reaches the requester before the notice.
   * - ``top_full_cross_wb``
     - ReadShared to an unknown line dirty in M at core 3, whose WriteBack
       crosses the broadcast.
     - L2 (b), S3
     - The WriteBack is pulled during the broadcast. Requester in E with the
       latest data, memory holds it.
   * - ``top_full_cross_own``
     - The requester of a full-ack ReadUnique stores and writes back while
       the delivery report is held.
     - Rule 4, the requester's own notice
     - The WriteBack is answered only after the delivery report, and pulled.
   * - ``top_unk_rs_s``, ``top_unk_rs_m``, ``top_unk_rs_o``
     - ReadShared to an unknown line held in S by cores 1 to 3, in M by
       core 1, or in O by core 1 with sharers 2 and 3.
     - Unknown mode
     - Full-ack broadcast to the whole mask with 64 acks, requester in E with
       the latest data, every former holder in I. The next read gets a
       named SnpFwdShared (the entry healed).
   * - ``top_unk_ru_s``, ``top_unk_ru_m``, ``top_unk_ru_o``
     - ReadUnique in the same three cases.
     - Unknown mode
     - As above, requester in M.
   * - ``top_unk_evict_s``, ``top_unk_evict_e``, ``top_unk_evict_o``
     - Evict from a sharer of an S line, from an E owner, and from a sharer
       of an O line on an unknown entry, then a ReadShared.
     - Unknown mode
     - ``RSPO_EVICT_ACK``. The entry stays unknown, so the ReadShared sends a
       full-ack broadcast, and the read after it is named.
   * - ``top_unk_wb_m``, ``top_unk_wb_o``
     - WriteBack from an M owner and from an O owner with sharers on an
       unknown entry, then a ReadShared.
     - S3
     - ``RSPO_WB_PULL`` and memory holds the written-back data. Then as the
       Evict rows.

Protocol model counterexamples
------------------------------

Each trace of a known-bad variant of the message-level model is replayed as a
directed test against the slice, which must take the correct path.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_cex_shortcut_counted``
     - Core 1 holds E and evicts, core 0's ReadUnique forwards from the
       eviction buffer, then cores 2 to 6 read while the Evict is held, which
       would make the entry counted. Core 7 then writes.
     - ``msg_shortcut_counted``, L2 (a)
     - No read is served while the notice is awaited. Core 7's ReadUnique
       sends a counted broadcast to the mask less owner 0, and every other
       core ends in I.
   * - ``top_cex_shortcut_unknown``
     - Core 2 writes back from M while core 0's ReadUnique takes its data
       with SnpFwdUnique. The entry is then marked unknown and core 1 reads.
     - ``msg_shortcut_unknown``, L2 (b)
     - The read waits for the WriteBack, which is answered
       ``RSPO_WB_DONE``. The read then sends a full-ack broadcast, core 1
       ends in E with the latest data and memory holds it.
   * - ``top_requester_wb``
     - See Counted broadcast.
     - ``msg_own_notice``
     - See Counted broadcast.

Workload mix
------------

The random test ``top_mix_1`` to ``top_mix_4`` (seeds 1 to 4) drives the
synthetic workload of the manycore coherence report (Efficient Cache Coherence
on Manycore Optical Networks, Table II, benchmark characteristics) with mesh
delays of 1 to 12 cycles, 10% credit backpressure, memory latency of 60 to
180 cycles and 10% memory backpressure. It runs 120,000 cycles, then drains.

Each core makes a data reference with probability 0.012 per cycle. Lines come
from 256 lines of 16 directory sets, at most 16 lines a set, so no conflict
victim is ever needed. Every eighth line is hot. Reads fill a hot line up to
ten holders and any other line up to four, so the other lines never become
counted. One write request in ten is steered to a hot line with more than
four holders, which is counted, and the others go to lines whose other holders
keep the running mean at four. A reference that finds no such line becomes a
load or store hit. Cores hold at most 24 lines and evict the oldest beyond
that, and each core also evicts a random line with probability 0.001 per
cycle. Every 2,000 cycles the set of a hot line is left alone until no core
has a request or notice for any of its lines, and the hot line's entry is then
marked unknown, so that its next access sends a full-ack broadcast.

The figures are measured from what happened, not from what the generator
intended:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured as
     - Target
     - Limit
   * - Read fraction
     - Loads checked by the global checker, hits and completed ReadShared,
       over all loads and stores
     - 2/3
     - 0.600 to 0.733
   * - Write fraction
     - Stores checked by the global checker, hits and stores after a
       ReadUnique, over all loads and stores
     - 1/3
     - 0.300 to 0.367
   * - Mean sharers seen by writes
     - Cores other than the requester holding the line when a ReadUnique
       (not a resend) reaches the home, averaged over ReadUniques
     - 4
     - 3.6 to 4.4
   * - Broadcast fraction of writes
     - ReadUniques for which the slice sent a counted or full-ack broadcast
       naming the requester, over all ReadUniques
     - 0.1
     - 0.09 to 0.11
   * - Counted broadcasts checked
     - Counted broadcasts whose expected acks the global checker compared
       with the true holders
     - At least 500 a seed
     -
   * - Full-ack broadcasts checked
     - The same for full-ack broadcasts
     - At least 25 a seed
     -

A seed fails if any figure is outside its limit or a count is below its
floor. The four seeds together must check at least 2,000 counted broadcasts.

Pointer-mode tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_smoke``
     - The example lines of the requirements, with states and data.
     -
     - Every state and value as the pointer-mode table gives it, memory
       after the write-back.
   * - ``top_random_1`` to ``_3``
     - Random traffic on 512 lines with delays and backpressure.
     -
     - No error, drained.
   * - ``top_idle_latency``
     - Request to first snoop or ARVALID on an idle slice.
     - B4
     - At most 8 cycles for a miss and for a snoop.
   * - ``top_read_bw``
     - Read misses from every core with 120-cycle memory.
     - B1, B2
     - At least 0.45 lines per cycle.
   * - ``top_reset``
     - Reset in mid-traffic and an access on every input in the first cycle
       after it.
     -
     - Directory cleared before the first credit, the first request served.
   * - ``top_apb``
     - APB accesses while the control block is not built.
     -
     - Every access ends with PSLVERR in one cycle.
