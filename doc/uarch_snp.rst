Snoop issue, response collection and memory reads for broadcasts
================================================================

This section covers the changes to ``lhn_snoop_issue``, ``lhn_rsp_collect``,
``lhn_bi_engine`` and ``lhn_mem_if`` that counted-broadcast and full-ack mode
need.

Snoop issue
-----------

A dispatch from the pipeline or the back-invalidation engine becomes at most
two flits. The named snoop (``fwd_valid``) always goes first, as a unicast.
The second flit is the invalidation part. When ``bcast`` is ``BC_NONE`` it is
one ``SNP_INV`` to ``inv_mask``, as before. When ``bcast`` is ``BC_COUNTED`` or
``BC_FULL`` it is one ``SNP_BCAST_COUNTED`` or ``SNP_BCAST_FULL`` flit in the
``DEST_BROADCAST`` form, and ``inv_mask`` is not used.

.. list-table:: Fields of a broadcast flit
   :header-rows: 1

   * - Field
     - Value
   * - ``dest``
     - ``ctrl_snp_domain_mask`` in the cycle the flit is registered, with bit
       ``bcast_excl`` cleared when ``bcast_excl_valid`` is set
   * - ``bslot``
     - A free broadcast slot, taken in the same cycle
   * - ``line``, ``htag``, ``req_core``, ``req_txn``, ``comp_follows``, ``slot``
     - Copied from the dispatch

The unit owns ``NumBcastSlots`` (8) broadcast slots. A slot holds the home tag
and the destination mask of one broadcast. It is taken when the broadcast flit
is registered and is free again in the cycle after the delivery report. A source whose
next flit is a broadcast takes no part in arbitration while every slot is
held, so the other source can still send. A pipeline dispatch is never
refused for want of a slot. It waits in the dispatch queue, and
``snp_trk_ready`` keeps its rule (the queue has room for ``PipeSlack`` more
dispatches). Because the queue is in order, a pipeline dispatch behind a
waiting broadcast waits too. A dispatch whose named snoop has gone out stays
at the head of its source until its broadcast has been sent.

A broadcast flit is sent even when its mask is empty, and the mesh must report
its delivery like any other.

The idle latency is unchanged. A dispatch registered in D5 reaches the port in
the next cycle when the queue is empty and a credit (and, for a broadcast, a
slot) is available. The broadcast of a dispatch with a named snoop follows one
cycle after it.

Reports to the trackers
^^^^^^^^^^^^^^^^^^^^^^^

``snp_trk_bcast_valid`` is asserted in the cycle after a broadcast flit is
presented at the port, with the dispatch's home tag. For ``SNP_BCAST_FULL``
``snp_trk_bcast_acks`` is the population of the flit's ``dest``, so the count
and the mask are taken from the same register. For ``SNP_BCAST_COUNTED`` it is
zero. The population is a six-level adder tree on the flit register, which
leaves the mask path into the flit register as short as before. An ack to the
broadcast cannot reach the trackers before the report, because the response
path has an input register and the mesh takes at least one cycle.

When ``rsp_snp_bdone_valid`` names a slot, the slot is freed at the end of that
cycle and ``snp_trk_bdone_valid`` with the slot's home tag is asserted in the
next cycle.

Named snoops in flight
^^^^^^^^^^^^^^^^^^^^^^

The unit counts, per core, the named snoops sent to it and not yet acked. A
named snoop is counted from the cycle after its flit is at the port. Acks to
broadcasts must not lower these counts, and the response flit does not say
which snoop an ack answers. The unit therefore records, per tracker, whether
its dispatch broadcast and which core got its named snoop, when the first flit
of the dispatch is sent. An ack is taken as answering a named snoop when its
tracker did not broadcast or when it comes from that named core. This relies
on every core of a broadcasting dispatch getting either the named snoop or the
broadcast, never both, which the exclusion of the named owner guarantees.
The bound checker asserts that rule on every dispatch.

For the domain-exit sequencer the unit provides two vectors.

.. list-table:: Pending vectors
   :header-rows: 1

   * - Signal
     - Bit ``c`` is set while
   * - ``snp_ctrl_named_pending``
     - At least one named snoop to core ``c`` is unacked.
   * - ``snp_ctrl_bcast_pending``
     - A broadcast whose mask contains core ``c`` has not been reported
       delivered.

A broadcast registered in cycle ``t`` took the mask of cycle ``t`` and appears
in ``snp_ctrl_bcast_pending`` from cycle ``t + 1``. A change of
``ctrl_snp_domain_mask`` that takes effect in cycle ``t + 1`` therefore leaves
every broadcast sent with the old mask visible in the pending vector from that
cycle on. Named snoops still in the dispatch queue are not yet counted.

Timing
^^^^^^

``lhn_snoop_issue`` alone was synthesized and timed with ``syn/synth.sh
lhn_snoop_issue`` (slow corner, the constraints of the block, no wires). The
population path into ``snp_trk_bcast_acks`` arrives at 1,131 ps (slack
+737 ps), the ack sorting into the per-core counts has +534 ps, and the worst
path of the unit is the existing ``bi_snp_valid`` to ``snp_bi_ready`` path
with +335 ps. The unit has about 25,000 cells.

Response collection
-------------------

``RSPI_BCAST_DONE`` is routed to snoop issue as ``rsp_snp_bdone_valid`` and
``rsp_snp_bdone_slot`` (the flit's ``bslot``), from the same input register and
in the same cycle as acks and CompAcks. It is never reported to the trackers
as an ack or a CompAck. Snoop acks now also carry their home tag to snoop issue
(``rsp_snp_ack_htag``).

Back-invalidation engine
------------------------

The engine passes back-invalidations of counted and unknown victims through
unchanged. A counted victim carries its owner's ``SNP_TO_HOME`` (if it has an
owner) and a counted broadcast that excludes the owner. An unknown victim
carries a full-ack broadcast with its capture slot. An offer that snoop issue
has partly sent (the named snoop) is held until the broadcast has gone too,
which can take as long as every slot stays held.

Memory reads
------------

The memory interface takes reads from two sources. The D5 read dispatch
(``dir_mem_rd_valid_d5``) is never refused and keeps its one-cycle path to
ARVALID. Deferred reads (``trk_mem_rd_valid``, ``trk_mem_rd``) enter a
two-entry queue, and ``mem_trk_rd_ready`` is asserted while the queue has room
and the unit is out of reset. The queue head is dispatched in any cycle
without a D5 read, so a deferred read never delays a D5 read. From then on
both kinds are handled alike: the read is checked against the writes awaiting
BRESP and waits for the youngest write to its line, it is issued with the
tracker number as ARID, and ``mem_trk_sent_valid`` names the tracker when its
second data beat has been sent. A tracker issues its deferred read only after
any captured data has been handed over as a write, so the read always finds
that write and waits for its BRESP.

New and changed ports
---------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Dir.
     - Width or type
     - Meaning
   * - ``lhn_snoop_issue``
     - ``ctrl_snp_domain_mask``
     - in
     - ``NumCores``
     - Broadcast domain, all ones after reset. Sampled in the cycle a
       broadcast is registered.
   * - ``lhn_snoop_issue``
     - ``rsp_snp_ack_htag``
     - in
     - ``HtagW``
     - Home tag of the ack on ``rsp_snp_ack_valid``.
   * - ``lhn_snoop_issue``
     - ``rsp_snp_bdone_valid``, ``rsp_snp_bdone_slot``
     - in
     - 1, ``BslotW``
     - Delivery report for a broadcast slot.
   * - ``lhn_snoop_issue``
     - ``snp_trk_bcast_valid``, ``snp_trk_bcast_htag``, ``snp_trk_bcast_acks``
     - out
     - 1, ``HtagW``, ``AckW``
     - Broadcast sent, one cycle after its flit is at the port. Acks to add
       for a full-ack broadcast, zero for a counted one.
   * - ``lhn_snoop_issue``
     - ``snp_trk_bdone_valid``, ``snp_trk_bdone_htag``
     - out
     - 1, ``HtagW``
     - Broadcast of that tracker reported delivered, one cycle after the
       report.
   * - ``lhn_snoop_issue``
     - ``snp_ctrl_bcast_pending``
     - out
     - ``NumCores``
     - OR of the masks of broadcasts not yet reported delivered.
   * - ``lhn_snoop_issue``
     - ``snp_ctrl_named_pending``
     - out
     - ``NumCores``
     - Cores with a named snoop not yet acked.
   * - ``lhn_rsp_collect``
     - ``rsp_snp_ack_htag``
     - out
     - ``HtagW``
     - As above.
   * - ``lhn_rsp_collect``
     - ``rsp_snp_bdone_valid``, ``rsp_snp_bdone_slot``
     - out
     - 1, ``BslotW``
     - As above.
   * - ``lhn_mem_if``
     - ``trk_mem_rd_valid``, ``trk_mem_rd``
     - in
     - 1, ``mem_rd_disp_t``
     - Deferred read. Held until ``mem_trk_rd_ready``.
   * - ``lhn_mem_if``
     - ``mem_trk_rd_ready``
     - out
     - 1
     - The deferred read is taken in this cycle. A registered condition that
       does not depend on any input of the cycle.

Checks
------

.. list-table:: Bound assertions added
   :header-rows: 1

   * - Checker
     - Rule
   * - ``lhn_snoop_issue_chk``
     - A broadcast flit uses a slot not held by another broadcast, at most
       ``NumBcastSlots`` broadcasts are outstanding, a delivery report names an
       outstanding slot, and the slot vector matches that shadow.
   * - ``lhn_snoop_issue_chk``
     - A broadcast op is in the broadcast form, and its mask is the domain mask
       of the cycle it was registered less its exclusion.
   * - ``lhn_snoop_issue_chk``
     - The broadcast report follows the flit by one cycle with the flit's tag
       and, for a full-ack broadcast, the population of its mask. The delivery
       report to the trackers follows the mesh's report by one cycle with the
       slot's tag.
   * - ``lhn_snoop_issue_chk``
     - Every dispatch: ``bcast`` is a defined value, a named core is the
       excluded core of its broadcast, a full-ack broadcast has no exclusion,
       and the home tag names one of the ``NumTrk`` trackers.
   * - ``lhn_rsp_collect_chk``
     - A response flit is routed to exactly one of ack, CompAck and delivery
       report.
   * - ``lhn_bi_engine_chk``
     - A victim's named snoop is ``SNP_TO_HOME`` to the core its broadcast
       excludes.
   * - ``lhn_mem_if_chk``
     - A deferred read names an idle tracker, is held until taken, is taken
       while the queue has room, is never dispatched in a cycle with a D5 read
       and is dispatched in every cycle without one.
