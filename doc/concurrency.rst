Concurrent requests
-------------------

This section gives the outcome wherever two requests can meet on one resource
other than the protocol state of a cache line, or states that their order is
free. Requests to one line are serialized by the line lock, and their outcomes
are given by the protocol. A row marked "not built" describes a feature that
this release does not contain.

Control registers against traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Meeting
     - Outcome
     - Release
   * - ``TRK_QUOTA`` write while trackers of that class are busy
     - No transaction is aborted. Allocations from the cycle after the write
       are checked against the new quota, so a class above a lowered quota
       shrinks as its trackers free.
     - Built
   * - Lowered core quota while credit grants are outstanding
     - Every grant already sent is honored. Its resend waits in the
       granted-request buffer until a tracker within the new quota is free.
     - Built
   * - ``WAY_RETIRE`` write while an allocation to that way is in the pipeline
     - An allocation chosen before the cycle after the write stands, and the
       sweep back-invalidates it. No later allocation chooses the way.
     - Built
   * - ``WAY_RETIRE`` write that re-enables a way during a sweep
     - The sweep leaves the way alone in every set that it visits after the
       write.
     - Built
   * - ``DOMAIN_CTL`` leave while the core has requests queued
     - A core-class request of the core that has no tracker by the cycle after
       the write is answered with ``RSPO_ERROR``, and the core is removed from
       the retry list.
     - Built
   * - ``DOMAIN_CTL`` leave while the core has requests active or chained
     - They complete normally, and the scan starts only after the last of
       them has left its completion entry.
     - Built
   * - ``DOMAIN_CTL`` leave while a named snoop or a broadcast to the core is
       in flight
     - The mask bit is cleared only after the core's named snoops have been
       answered, and ``DONE`` is set only after every broadcast that included
       the core has been reported delivered.
     - Built
   * - ``DOMAIN_CTL`` join while a broadcast is in flight
     - New broadcasts wait, the mask bit is set after the last delivery
       report, and the waiting broadcasts then use the new mask. A full-ack
       broadcast takes its mask and its ack count in the same cycle.
     - Built
   * - Leave scan and way sweep requested together
     - The back-invalidation engine runs one walk at a time, in the order in
       which the writes were accepted.
     - Built
   * - Second ``DOMAIN_CTL`` write or a second retiring ``WAY_RETIRE`` write
       while the first operation runs
     - Refused with ``hn_apb_pslverr``.
     - Built
   * - ``ECC_CTL`` marker clear against requests to the same set
     - The clear is one directory pass, ordered against the requests by the
       set hazard. A request ordered before it is served as an unknown entry,
       and one ordered after it is served normally. The order is free.
     - Built
   * - ``ECC_INJECT`` write in the cycle of a row write
     - The row posted in the cycle of the write is not changed. The next row
       posted is.
     - Built
   * - Status event and W1C write to the same ``IRQ_STS`` or ``ECC_LOG.VALID``
       bit in one cycle
     - The bit stays set, and ``ECC_LOG`` holds the new error.
     - Built
   * - Error count and W1C write to the same ``ECC_STS`` field in one cycle
     - The field is cleared and the new errors are counted, so it reads the
       number counted in that cycle.
     - Built
   * - Register writes during the directory clear after reset
     - Accepted. Domain operations, sweeps and marker clears start when the
       clear has finished.
     - Built

Trackers and credits
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Meeting
     - Outcome
     - Release
   * - Two core requests for the last free tracker
     - The request channel delivers one flit per cycle, so the home takes them
       in its own arrival order. Which one gets the tracker is free as seen
       by the cores, and the other is answered with ``RSPO_RETRY``.
     - Built
   * - Granted resend and new request when a tracker is free
     - The oldest buffered resend whose set is not blocked by a staged
       re-issue is served first, so a resend of a blocked set does not hold up
       the others. When every buffered resend is blocked, a new request of
       another set issues ahead of them if the free trackers exceed the
       buffered resends. A new request is answered with ``RSPO_RETRY`` when
       the free trackers do not exceed the buffered resends, or when it is a
       read of the blocked set at the core queue head, so it does not hold up
       new requests of other sets. Its resend is served once the set is no
       longer blocked.
     - Built
   * - Order of ``RSPO_CREDIT_GRANT``
     - Every retried request gets one grant. Cores wait for grants in a list
       ordered by their oldest ungranted retry, and a core that still has
       retried requests after a grant goes back to the tail, so cores are
       served round-robin. A grant is sent while the grants outstanding plus
       the resends in the granted-request buffer are fewer than
       ``GrantBufDepth``. A refused core gets no grant, and its place in the
       list is passed over.
     - Built
   * - Leave of a core that holds credit grants
     - From the cycle ``ctrl_ing_refuse`` is set for the core, its grants
       whose resend has not arrived no longer count in
       ``ing_ctrl_core_busy``. They leave the grant count at one per cycle,
       so within ``GrantBufDepth`` cycles other cores can be granted in their
       place. A stopped core that never resends therefore does not hold up
       the leave or the grants of other cores.
     - Built
   * - Granted resend arriving while its core is refused
     - It does not enter the granted-request buffer, whose place its grant
       gave back. It enters the core queue, whose link credit it used, and is
       answered with ``RSPO_ERROR`` at the head. This holds for a resend that
       was in flight when the refusal started and for one sent later. A
       resend that was already in the buffer keeps its place and is answered
       from the buffer.
     - Built
   * - Two cores refused at different times
     - Each core's grants are cancelled when its own refusal starts. The
       cancelled grants of both leave the grant count one per cycle in core
       order, and neither core's busy report waits for them.
     - Built
   * - Join of a core while a resend for a cancelled grant is in flight
     - The join sequence has software make sure that the core has no request
       outstanding, which includes such a resend. If one still arrives after
       the join, it is answered with ``RSPO_ERROR`` when the core has no
       grant outstanding. When the core has been granted again since the
       join, the home cannot tell the stale resend from a new one, so the
       stale resend uses the new grant and is served, and the core's next
       resend finds no grant and is answered with ``RSPO_ERROR``. No count
       goes negative and the buffer never holds more resends than grants
       were sent.
     - Built
   * - New request at the core queue head while the response path is full
     - A request that cannot get a tracker leaves the head only when its
       ``RSPO_RETRY`` enters the two-entry response queue, so it waits while
       that queue is full because the mesh holds back response credits. On
       the core side, grants go ahead of retries and errors, so at most the
       retried requests not yet granted at that time (at most ``NumCores``
       times 16) and ``GrantBufDepth`` refused resends can pass it. Claimed
       notice answers alternate with the core side, and the output arbiter
       alternates the ingress with the tracker unit. The wait is therefore
       bounded in response credits, and in cycles only as far as the mesh
       returns those credits. A mesh that delays the delivery of held credit
       grants can stall the head this way.
     - Built
   * - ``RSPO_CREDIT_GRANT`` arriving at a core before its ``RSPO_RETRY``
     - The mesh keeps no order between them, so a core must hold a grant until
       the retry it belongs to has arrived, and then resend its oldest retried
       request.
     - Built
   * - Core requests, notices and re-issues at issue
     - A woken chain successor or a replay is issued ahead of a new core
       request, and a core request ahead of an eviction notice. A waiting
       notice is issued after at most three issue cycles in which it was
       passed over. The order between operations on different lines is
       otherwise free.
     - Built
   * - I/O operations and new core requests at issue
     - A new I/O operation and a new core request that both wait take the
       issue cycle in turn. An I/O operation is never retried. The bridge
       holds it while no I/O-class tracker is free within the I/O quota.
     - Built
   * - Atomic results and read data on data-out
     - Read data goes first, and the two beats of a line are never separated.
       No other flit is sent between the two beats of a line, though cycles
       without a data credit can come between them. A result that has waited
       goes at the next line boundary. The order is otherwise free.
     - Built
   * - Sweep and leave-scan back-invalidations at issue
     - The back-invalidation engine takes turns round-robin with requests, and
       starts a back-invalidation only while the eviction class and the
       response-in channel have room to spare.
     - Built
   * - Two operations on different lines of one set
     - The later is replayed while the earlier is in the pipeline or its row
       write is posted, so a replayed operation can be overtaken. The order is
       free.
     - Built
   * - Notices and back-invalidations for eviction-class trackers
     - Back-invalidations, the spare counted, never take the last
       ``EvictKeepFromBi`` trackers of the eviction quota, and sweeps and
       leave scans hold at most half of it. While no spare is held, notices
       never take the last tracker of the quota. A spare can therefore be
       taken whenever the class holds no back-invalidation, and otherwise at
       the latest once one of its back-invalidations ends, whatever notices
       wait. Every accepted quota leaves back-invalidations at least one
       tracker. It leaves notices ``EvictKeepFromBi`` trackers while a spare
       is held and one fewer while none is held, so in the reduced
       configuration a notice can wait for a back-invalidation to end.
     - Built
   * - Finished trackers when every completion entry is taken
     - A finished tracker keeps its line lock and its tracker until an entry
       frees. The order is free.
     - Built
   * - Counted or full-ack broadcasts when every broadcast slot is taken
     - The broadcast waits for a delivery report to free a slot, and the
       dispatches queued behind it from the same source wait too. The other
       source (pipeline or back-invalidation engine) can still send snoops
       that need no slot. Which waiting broadcast takes a freed slot is free.
     - Built

Eviction queue and data buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Meeting
     - Outcome
     - Release
   * - Two notices for different lines in the eviction queue
     - The order is free. The queue offers its notices for issue round robin
       by core, and a notice claimed by the active transaction of its line
       leaves out of order.
     - Built
   * - A notice and a broadcast on one line
     - The outcome is given by the protocol chapter (Notices during a
       transaction). Whether the notice is claimed from the queue or resolved
       when it reaches the directory pipeline is free, and the answer is the
       same.
     - Built
   * - Snoop data and a pulled write-back for one write data buffer slot
     - Cannot happen. Each slot has one owner, which names it in exactly one
       snoop or pull.
     - Built
   * - I/O partial write and an owner's dirty line in one slot
     - The slot is byte-masked, and the I/O bytes replace the owner's bytes in
       either arrival order.
     - Built
   * - Atomic result and an owner's dirty line in one slot
     - The atomic unit writes its bytes after the owner's data is in, and its
       bytes replace the owner's.
     - Built
   * - Classes competing for write data buffer lines
     - Every class has a reserved share of the buffer, and I/O writes take
       their lines in AW order.
     - Built

I/O port
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Meeting
     - Outcome
     - Release
   * - I/O write and core request to the same line
     - The order is the home's serialization order, which is the order in
       which they take the line lock. A core read ordered after the write
       returns the written bytes.
     - Built
   * - Two line operations of one write burst
     - Their coherence requests run concurrently. They become visible in
       address order, and the B response follows the last of them.
     - Built
   * - Two I/O writes with the same ID
     - The later one is issued to the trackers once the earlier one holds its
       line, and their invalidations then run concurrently. They become
       visible in AW order, and B responses are returned in that order. A
       refused burst keeps its place in that order.
     - Built
   * - Two I/O writes with different IDs
     - The order of visibility and of B responses is free.
     - Built
   * - Two I/O reads with the same ID
     - Read data is returned in AR order.
     - Built
   * - Two I/O reads with different IDs
     - The order is free. The beats of one burst are never interleaved with
       another burst.
     - Built
   * - I/O read and I/O write
     - AXI4 sets no order between its read and write channels, whatever the
       IDs. To the same line they follow the home's serialization order, so a
       read line operation returns all or none of the bytes of a write line
       operation.
     - Built
   * - I/O read and a later core request to the same line
     - The I/O read holds the line lock until its data has been read from
       memory, or from the owner's copy, into the bridge. The core request is
       ordered after it, and may be served and complete before the read data
       leaves the I/O port. The order of the R beats at the port against the
       core's completion is free.
     - Built

Memory port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Meeting
     - Outcome
     - Release
   * - A read and a write of the same line
     - A write handed to the memory interface first is issued first, and the
       read waits until its BRESP. A write never meets an earlier read of the
       same line, because both belong to transactions that hold the line lock.
     - Built
   * - Two writes of the same line
     - The second AW is issued only after BRESP of the first.
     - Built
   * - Reads and writes of different lines
     - The order is free. One AR can be issued per cycle.
     - Built
   * - Read data of different ARIDs
     - The memory may return it in any order and interleaved. RREADY is held
       high.
     - Built

Waiting on one line
~~~~~~~~~~~~~~~~~~~

The line lock serves the operations on one line one at a time, so a request
waits for every operation that the line serves before it. At any load the home
guarantees the order in which it serves them and a time for each of them,
which together bound the wait. The 2,000-cycle bound is stated for the
workload mix at 60% load only. A load that offers one line more requests than
it completes is bounded by the rule below and by no fixed time.

The rule is decided at the ports. A core request (``REQ_READ_SHARED``,
``REQ_READ_UNIQUE`` or ``REQ_AMO``) is accepted in the cycle in which its flit
is valid on ``mesh_hn_req_flit``, unless the home answers that arrival with
``RSPO_RETRY``. A retried request is accepted when its resend arrives, and its
wait from the retry to the resend is set by the grant order under Trackers and
credits, not by this rule. The request completes when its ``RSPI_COMP_ACK``
arrives, matched by ``src`` and ``htag`` to the home tag that its answers and
snoops carried, or when it is answered with ``RSPO_ERROR``. An eviction notice
is accepted when its flit arrives and completes when its ``RSPO_EVICT_ACK``,
``RSPO_WB_PULL`` or ``RSPO_WB_DONE`` is sent. Each line of a served I/O burst
is an I/O operation, accepted with the burst's AW or AR handshake and complete
with its B response or last R beat. A back-invalidation is seen only by its
snoops (``req_kind`` ``SREQ_HOME``). It counts as accepted at its first snoop
and as open for one transaction time after its last snoop on the line.

An operation on the same line is ahead of a waiting request or notice R when
it is one of the following:

* an operation of any class that was accepted before R and is not complete
  when R is accepted;
* a core request or an I/O operation accepted no more than the order window
  after R, because until R has taken its place in the line's chain its order
  against later operations is free (a replay for the set hazard can be
  overtaken, and I/O operations and core requests take the issue cycle in
  turn);
* an eviction notice accepted before R completes, because a notice joins the
  chain directly behind the head;
* a back-invalidation first seen before R completes, because a back-invalidation
  joins the chain when it issues and a conflict victim is chosen only while
  its line is not locked.

Two requests on one line are served in the order in which they issue
(Meeting requests in the protocol chapter), and issue is not seen at the
ports. The list is therefore a superset of the operations that the home can
serve before R, and an operation counted as ahead may in fact be served after
R. A core request or I/O operation accepted later than the order window after
R is never served before R. A core request can hold its line for a while
after it completes at the ports, until the delivery report of its broadcast,
and the order window covers that time too.

A request that misses in a full set needs the eviction class's spare tracker
for the back-invalidation of its victim, and it replays while it holds its
line until the spare is offered. The notices of its line wait behind it.
Notices never keep the spare out (Trackers and credits), so it can be taken
at the latest once one of the back-invalidations that the eviction class
holds ends. While ``VictimQueueDepth`` (16) victims wait to send their snoops,
it is offered only once one of them leaves the victim queue.

R completes within W + (a + 1) x T + n x N counted cycles of its acceptance,
where a is the number of operations ahead that are not notices and n the
number of notices ahead. When R is a notice, its own term is N instead of T.
A cycle counts while the home holds at least one credit on each of its
outbound mesh channels (snoop, response and data), because in any other cycle
the mesh keeps the home from sending. The figures depend on the longest mesh
delay of one message D and the longest memory latency L, from AR or AW to the
last read beat or to BRESP, of the system around the block.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Figure
     - Value
     - Made up of
   * - Order window W
     - 1,176 cycles
     - The re-issue wait bound of 1,112 issue cycles (Re-issue stage in the
       microarchitecture chapter), and two cycles for each of the
       ``CoreQueueDepth`` (16) entries of the core queue and the
       ``GrantBufDepth`` (16) resends that can issue before R, one for the
       issue itself and one for the turn of an I/O operation.
   * - Transaction time T
     - 2 x 8 + 8 x D + 2 x L + 64
     - Two directory passes at the idle latency (a replay for a resource and
       the pass that goes active), four mesh round trips (snoop and ack, an
       ack held back behind the answer to a notice, a pulled write-back, and
       the data and ``RSPI_COMP_ACK`` of the requester), a memory write to
       its BRESP followed by the read of the same line, and one response-in
       cycle for the ack of every core to a full-ack broadcast. The wake of
       a chain successor is taken as one of the passes, because the re-issue
       stage takes woken heads first, and only overdue re-issues go ahead of
       them.
   * - Notice time N
     - 2 x 8 + 4 x D
     - Two directory passes, the answer and the two beats of a pulled
       write-back.

With a mesh delay of at most 12 cycles and a memory latency of at most 180
cycles, T is 536 cycles and N is 64 cycles.

The rule gives no bound on the wait of an I/O operation, because a write of
one ID waits for the writes ahead of it in AW order, which may be on other
lines. It does not cover a request refused during a domain leave, a mesh that
holds back a message longer than D, or an eviction notice's wait for an
eviction-class tracker.

Reset
~~~~~

A reset in mid-traffic loses every request, snoop, transfer and register
write in flight, and no outcome is defined for them. The mesh, the cores, the
memory controller and the I/O masters must be reset together with the block,
because their credits and outstanding transactions would otherwise disagree
with the block's. Resetting the block alone is not supported. An APB access
that is in progress when reset is asserted is dropped, and one that starts
during reset is held by ``hn_apb_pready`` until reset ends.
