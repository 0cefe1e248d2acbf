Ingress
=======

``lhn_ingress`` holds the core queue (``CoreQueueDepth``), the eviction queue
(``EvictQueueDepth``, one entry per core), the retry list, the granted-request
buffer (``GrantBufDepth``), an answer queue for claimed notices and a
two-entry response queue. It returns the initial link credits of both request
classes, one per class per cycle, after ``dir_ing_init_done`` rises.

Eviction queue
--------------

A core has at most one notice outstanding, so the eviction queue has one entry
per core, indexed by the notice's ``src``. An arriving Evict or WriteBack is
written into its core's entry, which holds the line address and whether the
notice is a WriteBack. The queue never refuses a notice. A notice that arrives
for a core whose entry is still in use breaks the sender's one-notice rule and
is flagged by the checker.

An entry is open from the cycle after its notice arrives until it is claimed
or taken. Open entries are exported to the tracker unit from flops
(``ing_trk_evq_valid``, ``ing_trk_evq_line``, ``ing_trk_evq_wb``), and
``ing_trk_evq_valid`` drops in the cycle after the entry is claimed or taken.
An entry leaves the queue in one of two ways.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - Taken (``ing_trk_evict_valid`` and ``trk_ing_evict_ready``)
     - The tracker unit owns the notice and answers it itself. The entry is
       freed at once and its link credit is owed.
   * - Claimed (``trk_ing_claim_valid`` and ``ing_trk_claim_ready``)
     - The claim enters the answer queue. The entry stays in use, closed to
       further claims and issue, until its answer enters the response queue.
       The entry is then freed and its link credit is owed.

An owed EVICT credit is returned on ``hn_mesh_req_credit[1]`` at one per cycle.
Because at most two entries free in one cycle, an owed counter keeps the rest.

Notice offer
------------

One open entry at a time is offered for issue with a tracker of its own on
``ing_trk_evict_valid`` and ``ing_trk_evict_req``. The offer is a register. It
holds until the entry is taken or claimed, and is then reloaded in the same
edge with the next open entry in round-robin order: after core k, the lowest
open core above k, else the lowest open core. The entry claimed or taken in
that cycle is not a candidate, and a notice arriving in that cycle is, so a
notice arriving at an idle offer is offered in the next cycle. The offered
request has ``op`` (``REQ_EVICT`` or ``REQ_WRITEBACK``), ``src`` and ``addr``
(line offset zero), and every other field zero.

The tracker unit may claim the offered entry. It must then not take it in the
same cycle, and the checker asserts that no entry is both claimed and taken.
The offer is withdrawn in the cycle after such a claim.

Claims and answers
------------------

A claim (``notice_claim_t``) names the entry's core, the answer, a home tag and
a write data buffer slot. ``ing_trk_claim_ready`` is asserted while the answer
queue (four entries) has room, and it is a flop output. A claim must name an
open entry, and its answer must fit the notice: ``ANS_EVICT_ACK`` for an
Evict, ``ANS_WB_PULL`` or ``ANS_WB_DONE`` for a WriteBack.

The answer leaves on the ingress response path with these fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``op``
     - ``RSPO_EVICT_ACK``, ``RSPO_WB_PULL`` or ``RSPO_WB_DONE`` from the claim's answer
   * - ``dst``
     - The claim's core
   * - ``line``
     - The entry's line address
   * - ``htag``, ``slot``
     - From the claim
   * - ``txn``
     - 0
   * - ``state``
     - ``GRANT_S``

Response path
-------------

The response queue takes one push per cycle from two requesters: the head of
the answer queue, and the core side (``RSPO_CREDIT_GRANT`` ahead of the
``RSPO_RETRY`` or ``RSPO_ERROR`` of the core queue head). While both have a
response to push they alternate, so neither starves. A claimed answer
therefore enters the response queue after at most four core responses, one
ahead of each answer ahead of it and of itself.

Core requests
-------------

``ing_trk_core_valid`` presents one core request, a granted resend from the
granted-request buffer ahead of the head of the core queue.
``trk_ing_core_ready`` is asserted in the cycle the tracker unit allocates a
tracker for it and issues it. A granted resend (``granted`` set) goes straight
into the granted-request buffer when it arrives, and its link credit is
returned at once. A new request at the core queue head is presented when no
buffered resend can be presented and ``trk_ing_core_free`` exceeds the number
of buffered resends. It is answered with ``RSPO_RETRY``, and its requester is
placed on the retry list, when the free trackers do not exceed the buffered
resends. ``RSPO_CREDIT_GRANT`` goes to the next core on the retry list while
the grants not yet issued to a tracker are fewer than ``GrantBufDepth``, so
every resend finds a buffer entry. The retry list holds each waiting core
once, with a count of its retried requests, and a core that still has retried
requests after a grant goes back to the tail. An AMO request is answered with
``RSPO_ERROR`` until the atomic unit is built.

Blocked sets
------------

While a staged re-issue of the tracker unit waits for operations of its set
to leave the pipeline, the tracker unit holds back new requests of that set
and names it on ``trk_ing_blocked_set_valid`` and ``trk_ing_blocked_set``. The
granted-request buffer keeps its resends oldest first and presents the oldest
one whose set was not blocked in the previous cycle, so a resend of the
blocked set does not hold up resends of other sets. An entry that issues is
removed and the younger entries close up behind it.

Each buffered resend carries a flag registered from the blocked set, which
keeps the set compare out of the tracker unit's issue cycle. In the first
cycle of a block the ingress can therefore still present a resend of the
newly blocked set. The tracker unit must refuse it, as it refuses a core queue
head of that set, which the ingress does not check. When every buffered
resend is blocked, the core queue head is presented as described above, so
new requests of other sets issue while resends of the blocked set wait. The
trackers that those new requests take leave the buffered resends their own,
because a new request needs more free trackers than there are buffered
resends.

A resend waits for its set only while the tracker unit blocks that set, which
it does only while a re-issue of that set is staged. A staged re-issue goes
as soon as no operation of its set is between D1 and D4, and no new operation
of its set can enter meanwhile.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``ing_trk_evq_valid``
     - out
     - ``NumCores``
     - Entry open for claims, one bit per core, from a flop
   * - ``ing_trk_evq_line``
     - out
     - ``NumCores`` x ``LaW``
     - Line address of each entry, valid where ``ing_trk_evq_valid`` is set
   * - ``ing_trk_evq_wb``
     - out
     - ``NumCores``
     - The entry holds a WriteBack rather than an Evict
   * - ``trk_ing_claim_valid``
     - in
     - 1
     - Claim valid
   * - ``trk_ing_claim``
     - in
     - ``notice_claim_t``
     - Core, answer, home tag and slot of the claim
   * - ``ing_trk_claim_ready``
     - out
     - 1
     - The answer queue has room, from a flop
   * - ``ing_trk_evict_valid``
     - out
     - 1
     - Notice offered for issue, from a flop
   * - ``ing_trk_evict_req``
     - out
     - ``req_flit_t``
     - Offered notice
   * - ``trk_ing_evict_ready``
     - in
     - 1
     - The offered notice is taken with a tracker of its own
   * - ``trk_ing_blocked_set_valid``
     - in
     - 1
     - The tracker unit holds back new requests of ``trk_ing_blocked_set``
   * - ``trk_ing_blocked_set``
     - in
     - ``SetW``
     - Directory set of the staged re-issue, from a flop
