Trackers with broadcasts and notices
====================================

The tracker unit (``lhn_tracker`` with ``lhn_trk_state``, ``lhn_trk_lock`` and
``lhn_trk_notice``) keeps, for every active transaction, the acks it still
expects, the broadcast it dispatched, the notices it awaits and the delivery
report that holds its line. Notices for a line whose head can take them are
answered without a tracker of their own where possible, either from the
eviction queue or when they reach D4 with a tracker.

Ports
-----

The ports below are added to those listed in the microarchitecture chapter.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``ing_trk_evq_valid``
     - in
     - ``NumCores``
     - Eviction queue entry of each core, neither taken for issue nor claimed.
       An entry drops from the cycle after it is claimed or taken.
   * - ``ing_trk_evq_line``
     - in
     - ``NumCores`` x ``LaW``
     - Line of each entry.
   * - ``ing_trk_evq_wb``
     - in
     - ``NumCores``
     - The entry is a WriteBack.
   * - ``trk_ing_claim_valid``
     - out
     - 1
     - A claim is offered. It is held, unchanged, until taken.
   * - ``trk_ing_claim``
     - out
     - ``notice_claim_t``
     - Core, answer, home tag and slot of the claimed entry.
   * - ``ing_trk_claim_ready``
     - in
     - 1
     - The claim is taken in this cycle. The ingress sends the answer and frees
       the entry and its credit.
   * - ``snp_trk_bcast_valid``, ``snp_trk_bcast_htag``
     - in
     - 1, ``HtagW``
     - The broadcast of that home tag has been sent.
   * - ``snp_trk_bcast_acks``
     - in
     - ``AckW``
     - Acks added by the broadcast, the mask population for ``BC_FULL`` and
       zero for ``BC_COUNTED``.
   * - ``snp_trk_bdone_valid``, ``snp_trk_bdone_htag``
     - in
     - 1, ``HtagW``
     - The mesh has reported the broadcast of that home tag delivered.
   * - ``trk_mem_rd_valid``
     - out
     - 1
     - A deferred memory read is offered, held until taken.
   * - ``trk_mem_rd``
     - out
     - ``mem_rd_disp_t``
     - Line, requester, transaction, home tag and granted state of the
       tracker. ``comp_follows`` is zero.
   * - ``mem_trk_rd_ready``
     - in
     - 1
     - The memory interface takes the read in this cycle.

Expected acks
-------------

A disposition (normal or back-invalidation) loads ``acks``, ``bcast``,
``owner``, ``inv_core`` and ``mem_defer`` into the tracker. A tracker that
dispatched a broadcast treats its acks as outstanding until
``snp_trk_bcast_valid`` names its home tag, and then adds
``snp_trk_bcast_acks``. In one cycle the count can take one ack, one claim
that lowers it and one D4 resolution that lowers it, besides the broadcast
addition. The count is modulo ``2**AckW`` and is checked never to fall below
zero.

Awaited notices
---------------

Each tracker keeps two bits for each of its four ``inv_core`` entries. The
first is set by an ack with ``evict_pending`` from that core, the second when
that core's notice arrives. A tracker does not finish while any entry has the
first bit without the second. An ack with ``evict_pending`` from a core that no
named snoop of the tracker removed (an owner forwarding for a ReadShared) is
not awaited, because that notice later runs on its own.

A notice from an ``inv_core`` core is answered by the head only after the
core's ``evict_pending`` ack is in. An earlier answer would free an eviction
buffer that the named snoop still needs (the owner's data for a forward, or a
WriteBack that would be answered ``RSPO_WB_DONE`` while the buffer holds its
data). Until then a queued notice stays in the queue, and a tracked notice is
chained directly behind the head and counts as arrived at once. It runs
before any later request on the line and, finding its sender removed, is
answered without a directory change.

Notice resolution
-----------------

A head takes a notice from core C (requester R, owner O) by these rules, in
this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Answer
     - Effect on the head
   * - C is an ``inv_core`` entry whose ``evict_pending`` ack is in
     - ``RSPO_EVICT_ACK`` or ``RSPO_WB_DONE``
     - The notice has arrived.
   * - ``BC_FULL``, C not an ``inv_core`` entry, C is not R
     - ``RSPO_EVICT_ACK`` or ``RSPO_WB_PULL``
     - A WriteBack makes the head wait for both data beats, which carry the
       head's home tag and slot, before its memory write.
   * - ``BC_COUNTED``, C not an ``inv_core`` entry, C is neither R nor O, Evict
     - ``RSPO_EVICT_ACK``
     - Expected acks lowered by one.

Any other notice is left to wait. Only a head that is active and not finished
takes notices. A completion entry never does.

Queued notices are claimed by a scanner of three stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Candidate
     - A round-robin arbiter picks one tracker among those that are active, not
       finished, and either broadcast or have an awaited notice missing. Its
       line and absorb state are registered.
   * - Compare
     - The line is compared with all 64 entries. An entry taken for issue in
       this cycle, or held in the claim register, is masked. The rules above
       are applied per entry and the lowest matching core is registered in the
       claim register.
   * - Claim
     - The claim is offered until ``ing_trk_claim_ready``. The head's effect is
       applied in the cycle it is taken.

While a claim is held, the tracker unit does not take that core's notice for
issue. A head whose line is in the compare stage or the claim register, or
whose tracker is named by a notice in D4, cannot finish in that cycle. A
finished tracker leaves the arbiter, so the scan serves only the trackers that
can still take notices.

A notice issued with a tracker is resolved at D4. In D3 the unit reads the
head of the line from the corrected search vector and muxes its absorb state
into registers, together with the verdict for the notice's core. In D4 the
verdict is used only if that head is neither releasing nor moving to a
completion entry at this edge. ``trk_dir_lock_held_d4`` is unchanged, so the
pipeline treats the notice as chained. The tracker unit instead records the
notice's tracker as a solo tracker (no lock entry, its release wakes nobody),
which sends the answer with the head's home tag and slot and then frees.
An ``evict_pending`` ack counts for D4 only if it was registered before the
notice entered D3.

Deferred memory read
--------------------

A tracker whose disposition set ``mem_defer`` offers its read on
``trk_mem_rd`` once every ack is in (including the broadcast), every awaited
notice has arrived, and its captured data, if any, has been taken by the
memory interface as a write (a pulled WriteBack first fills both beats). Reads
are offered one per cycle, round robin. The tracker then waits for
``mem_trk_sent_valid`` as for any read.

Delivery reports and line lock
------------------------------

A tracker that dispatched a broadcast keeps a report-pending flag until
``snp_trk_bdone_valid`` names its home tag. A finished tracker releases its
line only if it needs no CompAck (or has it) and no report is pending.
Otherwise its lock moves to a completion entry, which carries both flags and
releases when the CompAck is in and no report is pending. A report or CompAck
that arrives in the cycle of the move is taken into the completion entry. A
finished back-invalidation with a report pending also moves, so it frees its
eviction-class tracker. Because a completion entry holds the home tag, the
tracker is not allocated again while a report for the old tag can arrive.

Eviction-class headroom
-----------------------

Back-invalidations still never take the last ``EvictKeepFromBi``
eviction-class trackers. Claimed notices need no tracker, so a class full of
counted back-invalidations waiting for crossing notices still receives them.

Verification
------------

``dv/unit/trk/tb_trk.sv`` drives the unit with a model of the directory
pipeline, the ingress, the cores and the mesh written from the rules above.
``trk_notice`` runs directed cases: counted broadcast with sharer notices
before the broadcast is sent, between acks and after the last other ack;
full-ack broadcast with an Evict and a WriteBack held back; named
invalidations answered with ``evict_pending`` before and after the notice;
the requester's and the owner's notices left alone; CompAck and delivery
report in each order, before and after the tracker finishes; and twelve
counted back-invalidations holding the eviction class while their notices are
claimed. ``trk_bcast`` and ``trk_bcast_s2`` run random transactions of every
broadcast form with crossing notices and the requester's own notices, and
fail unless claims, D4 resolutions, deferred reads and own notices all
occurred.
