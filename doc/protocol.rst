Coherence protocol
==================

The slice is the home of every line in its address range. It keeps one directory entry per line held by any core, orders all coherent transactions to a line, and resolves every race at the home. The mesh keeps no order between any two messages, including two messages between the same pair of endpoints. The rules below make each race resolvable without that order, and the message-level model described under `Model checking`_ checks them.

Core states
-----------

A core holds a line in M, O, E, S or I. While a request is outstanding the core is in a transient state, and while an eviction notice is unanswered the line sits in the core's eviction buffer. The buffer keeps the data of an E, M or O line (clean or dirty) and the fact that an S line was evicted, until the home answers the notice.

.. list-table:: Core states
   :header-rows: 1

   * - State
     - Meaning
   * - I, S, E, M, O
     - Stable MOESI states. E and M may be written, E silently becoming M.
   * - IS, IM
     - ReadShared or ReadUnique sent from I, no data yet.
   * - SM, OM
     - ReadUnique sent from S or O. The copy stays readable until the answer.
   * - EV_S, EV_E, EV_M, EV_O
     - Evict (from S or E) or WriteBack (from M or O) sent. The buffer serves snoops.
   * - EV_INV
     - Notice sent, buffer invalidated by a snoop, waiting for the answer only.

A core accepts a snoop only when it processes it. Race rule 1 below limits the requests and notices that a core may have outstanding.

.. list-table:: Core transitions
   :header-rows: 1

   * - State
     - Event
     - Action
     - Next state
   * - I
     - load or store miss
     - REQ_READ_SHARED or REQ_READ_UNIQUE
     - IS or IM
   * - S, O
     - store
     - REQ_READ_UNIQUE
     - SM, OM
   * - S, E, M, O
     - eviction
     - REQ_EVICT (S, E) or REQ_WRITEBACK (M, O)
     - EV_S, EV_E, EV_M, EV_O
   * - IS
     - DAT_READ (GRANT_S or GRANT_E)
     - RSPI_COMP_ACK
     - S or E
   * - IS
     - DAT_FWD (GRANT_S)
     - RSPI_COMP_ACK, unless comp_follows and RSPO_COMP not yet seen
     - S
   * - IM, SM
     - DAT_READ (GRANT_E or GRANT_M) or DAT_FWD (GRANT_E or GRANT_M), with its RSPO_COMP if comp_follows
     - RSPI_COMP_ACK
     - E or M
   * - SM, OM
     - RSPO_GRANT
     - RSPI_COMP_ACK
     - M
   * - S
     - SNP_INV or counted broadcast
     - snoop ack
     - I
   * - SM
     - SNP_INV or counted broadcast
     - snoop ack
     - IM
   * - E, M, O (OM)
     - SNP_INV
     - snoop ack, data dropped
     - I (IM)
   * - I, IS, IM
     - SNP_INV
     - snoop ack, not held
     - unchanged
   * - E, M, O
     - SNP_FWD_SHARED
     - DAT_FWD (GRANT_S) to the requester, snoop ack
     - O
   * - E, M, O (OM)
     - SNP_FWD_UNIQUE
     - DAT_FWD to the requester (GRANT_M from M or O, GRANT_E from E), snoop ack
     - I (IM)
   * - E, M, O (OM)
     - SNP_TO_HOME
     - snoop ack with data
     - I (IM)
   * - OM
     - SNP_FWD_SHARED
     - DAT_FWD (GRANT_S), snoop ack
     - OM
   * - EV_E, EV_M, EV_O
     - SNP_FWD_SHARED
     - DAT_FWD from the buffer, ack with evict_pending
     - EV_O
   * - EV_E, EV_M, EV_O
     - SNP_FWD_UNIQUE, SNP_TO_HOME
     - DAT_FWD or data to the home from the buffer, ack with evict_pending
     - EV_INV
   * - E, M, O (OM), EV_E, EV_M, EV_O
     - SNP_COPY
     - snoop ack with data_follows and two DAT_SNOOP beats to ``slot``, with evict_pending from an EV state
     - unchanged
   * - EV_S, EV_E, EV_M, EV_O, EV_INV
     - SNP_INV
     - ack with evict_pending
     - EV_INV
   * - any EV state, I, IS, IM, and E or M of the core named by req_core (req_kind SREQ_CORE) after its ReadUnique has completed
     - counted broadcast
     - none
     - unchanged
   * - S, E, I, IS, IM (SM)
     - full-ack broadcast
     - snoop ack
     - I (IM)
   * - M, O (OM)
     - full-ack broadcast
     - snoop ack with data
     - I (IM)
   * - any EV state
     - full-ack broadcast
     - held back until the notice is answered
     - unchanged
   * - EV_S, EV_E, EV_INV, EV_O after Evict
     - RSPO_EVICT_ACK
     - buffer freed
     - I
   * - EV_M, EV_O after WriteBack
     - RSPO_WB_PULL
     - DAT_WRITEBACK from the buffer
     - I
   * - EV_INV after WriteBack
     - RSPO_WB_DONE
     - buffer freed
     - I

SNP_INV reaches an owner only in O, OM or EV_O, when the requester is a listed sharer that already holds the same data, or in any owner state for a full-line I/O write, whose bytes replace the line, so the owner's copy is dropped and a WriteBack of it is answered with RSPO_WB_DONE.

Any other combination of state and message is a protocol error. In particular, RSPO_WB_DONE never reaches a buffer that still holds the data, RSPO_WB_PULL never reaches a buffer without data, and RSPO_GRANT never reaches a core in IM.

A core acks a counted broadcast exactly when it holds the line in S. SM counts as S, also when the broadcast belongs to the core's own ReadUnique and forwarded data for that request has already arrived, because the request is incomplete until its RSPO_COMP or RSPO_GRANT. The broadcast carries the requesting core (req_core, with req_kind SREQ_CORE) only so that the requester, once its ReadUnique has completed in E or M, can ignore a copy that arrives after the data. req_core never decides whether a core acks, and a core reads it only when req_kind is SREQ_CORE, so the broadcast of an I/O operation or a back-invalidation is never taken for a core's own.

Directory entry
---------------

An entry has a state (DST_S, DST_EM or DST_O), a mode and up to four pointers. The owner of a DST_EM or DST_O line is in pointer 0. In MODE_POINTER the pointers name every holder. When a new sharer does not fit, the entry changes to MODE_COUNTED, keeps the owner in pointer 0 and counts the other sharers exactly. A counted entry whose count reaches zero returns to MODE_POINTER. MODE_UNKNOWN is entered by an uncorrectable error and trusts nothing.

Home actions
------------

One transaction per line is active. It writes its final directory state in its single pipeline pass and holds the line until every ack has arrived, its requester's RSPI_COMP_ACK has arrived, a broadcast it sent has been reported delivered by the mesh, and every notice it awaits has arrived. Requests and notices for a held line wait for it. The home accepts RSPI_COMP_ACK at any time, including before the last snoop ack. A transaction whose broadcast has been dispatched but not yet sent by snoop issue never counts its acks as complete. The memory read of a counted ReadUnique of a DST_S entry and of every unknown-mode read is issued only after every ack, every awaited notice and every pulled write-back has arrived, because the requester may still be acking its own broadcast and dirty data may still be on its way to memory.

.. list-table:: Home actions for ReadShared from core R
   :header-rows: 1

   * - Entry
     - Snoops
     - Answer to R
     - Final entry
   * - invalid
     - none
     - DAT_READ GRANT_E from memory
     - pointer, DST_EM, owner R
   * - pointer or counted, DST_S
     - none
     - DAT_READ GRANT_S from memory
     - R added, counted if the pointers are full
   * - pointer or counted, owner O
     - SNP_FWD_SHARED to O
     - DAT_FWD GRANT_S from O
     - DST_O, owner O, R added
   * - unknown
     - full-ack broadcast to the domain mask
     - DAT_READ GRANT_E after every ack and pulled write-back
     - pointer, DST_EM, owner R

.. list-table:: Home actions for ReadUnique from core R
   :header-rows: 1

   * - Entry
     - Snoops
     - Answer to R
     - Final entry
   * - invalid
     - none
     - DAT_READ GRANT_E from memory
     - pointer, DST_EM, owner R
   * - pointer, DST_S
     - SNP_INV to every sharer but R
     - RSPO_GRANT (GRANT_E) after the acks if R is listed, else DAT_READ GRANT_E at once, with comp_follows and RSPO_COMP after the acks when sharers were snooped
     - pointer, DST_EM, owner R
   * - pointer, DST_O, R is the owner or a sharer
     - SNP_INV to every other holder, the owner included
     - RSPO_GRANT (GRANT_M) after the acks
     - pointer, DST_EM, owner R
   * - pointer, owner O other than R, R not listed
     - SNP_FWD_UNIQUE to O, SNP_INV to the other sharers
     - DAT_FWD from O (GRANT_M when dirty, else GRANT_E), plus RSPO_COMP if other acks are pending (comp_follows)
     - pointer, DST_EM, owner R
   * - counted, DST_S
     - counted broadcast to the domain mask
     - DAT_READ GRANT_M after the counted acks
     - pointer, DST_EM, owner R
   * - counted, owner R
     - counted broadcast to the mask less R
     - RSPO_GRANT (GRANT_M) after the counted acks
     - pointer, DST_EM, owner R
   * - counted, owner O other than R
     - counted broadcast to the mask less O, SNP_FWD_UNIQUE to O with comp_follows
     - DAT_FWD from O and RSPO_COMP
     - pointer, DST_EM, owner R
   * - unknown
     - full-ack broadcast to the domain mask
     - DAT_READ GRANT_M after every ack and pulled write-back
     - pointer, DST_EM, owner R

A back-invalidation (way sweep, conflict victim or domain-exit scan) snoops like a ReadUnique without a requester. Its snoops carry SREQ_HOME in req_kind and zero in req_core and req_txn. The owner gets SNP_TO_HOME, whose data is written to memory, and the entry becomes invalid.

An atomic from core R invalidates every holder, R included when it is listed, so that no core holds the line afterwards. The owner is recalled with SNP_TO_HOME into the atomic's write data buffer slot. The atomic unit reads the old value from that line, or from memory when no data came home, and writes the new bytes into the slot, which is then written to memory with its byte mask as strobes. DAT_AMO_RESULT goes to R after every ack has arrived, and R answers it with RSPI_COMP_ACK.

.. list-table:: Home actions for an atomic from core R
   :header-rows: 1

   * - Entry
     - Snoops
     - Old value from
     - Final entry
   * - invalid
     - none
     - memory, at once
     - invalid
   * - pointer, DST_S
     - SNP_INV to every sharer, R included
     - memory, at once
     - invalid
   * - pointer, owner O (O may be R)
     - SNP_TO_HOME to O, SNP_INV to the other sharers
     - O's data, or memory if O answers without data
     - invalid
   * - counted, DST_S
     - counted broadcast to the domain mask
     - memory, after the counted acks
     - invalid
   * - counted, owner O (O may be R)
     - counted broadcast to the mask less O, SNP_TO_HOME to O
     - O's data, or memory if O answers without data
     - invalid
   * - unknown
     - full-ack broadcast to the domain mask, dirty data to the slot
     - the returned dirty data, else memory after every ack
     - invalid

The I/O bridge issues line operations of the I/O class, which have no requester core and no RSPI_COMP_ACK. An I/O read changes no pointer or counted entry. An owner in DST_EM or DST_O is copied with SNP_COPY and keeps its state, and the copy is passed from the slot to the bridge. An unknown entry gets the full-ack broadcast like a ReadShared, its dirty data is written to memory, and the read then goes to memory.

.. list-table:: Home actions for an I/O read
   :header-rows: 1

   * - Entry
     - Snoops
     - Data to the bridge from
     - Final entry
   * - invalid, or pointer or counted in DST_S
     - none
     - memory
     - unchanged
   * - pointer or counted, owner O
     - SNP_COPY to O
     - O's data, or memory if O answers without data
     - unchanged
   * - unknown
     - full-ack broadcast to the domain mask, dirty data to a slot
     - memory, after the dirty data has been written
     - invalid

An I/O write carries its own write data buffer slot, in which the bridge has already placed its bytes. Every holder is invalidated. For a partial write the owner's dirty data is recalled into the same slot, where it fills only the bytes that the I/O write did not write, so the order of the two does not matter. A full-line write discards the owner's data. The tracker reports the write to the bridge as soon as it holds the line, which lets the next write of the same ID be issued. It waits for the bridge's permission to commit, which keeps same-ID writes in order, and once every ack and datum is also in, it hands the slot to memory.

.. list-table:: Home actions for an I/O write
   :header-rows: 1

   * - Entry
     - Snoops, partial write
     - Snoops, full-line write
     - Final entry
   * - invalid
     - none
     - none
     - invalid
   * - pointer, DST_S
     - SNP_INV to every sharer
     - SNP_INV to every sharer
     - invalid
   * - pointer, owner O
     - SNP_TO_HOME to O, SNP_INV to the other sharers
     - SNP_INV to every holder
     - invalid
   * - counted, DST_S
     - counted broadcast to the domain mask
     - counted broadcast to the domain mask
     - invalid
   * - counted, owner O
     - counted broadcast to the mask less O, SNP_TO_HOME to O
     - counted broadcast to the mask less O, SNP_INV to O
     - invalid
   * - unknown
     - full-ack broadcast, dirty data to the slot
     - full-ack broadcast, dirty data to the slot
     - invalid

Snoops of an I/O operation carry ``SREQ_IO`` in ``req_kind``, the bridge's operation number in ``req_core`` and zero in ``req_txn``. A counted broadcast never reaches the owner (rule 5), so an owner in O with counted sharers cannot drop its dirty line before the named SNP_TO_HOME of an atomic or a partial I/O write arrives.

.. list-table:: Home actions for a notice from core C that runs on its own
   :header-rows: 1

   * - Entry
     - REQ_EVICT
     - REQ_WRITEBACK
   * - C is the owner
     - owner removed, RSPO_EVICT_ACK
     - owner removed, RSPO_WB_PULL, line held until DAT_WRITEBACK
   * - pointer, C is a sharer
     - pointer cleared, RSPO_EVICT_ACK
     - protocol error
   * - counted, C is not the owner
     - count lowered, RSPO_EVICT_ACK
     - protocol error
   * - pointer or invalid, C not named
     - no change, RSPO_EVICT_ACK
     - no change, RSPO_WB_DONE
   * - unknown, or a miss in a set with an unknown-tag marker
     - no change, RSPO_EVICT_ACK
     - no change, RSPO_WB_PULL

Removing the owner of a counted entry leaves the count unchanged. An entry with no holder left becomes invalid.

Notices during a transaction
----------------------------

A notice from core C for a line whose active transaction H (with requester R, none for a back-invalidation) holds the lock is resolved by H, whether it is still in the eviction queue or already reached the directory pipeline. Only an active transaction resolves notices, never a completion entry. The first matching row applies.

.. list-table:: Notice resolution by the active transaction
   :header-rows: 1

   * - Condition
     - Resolution
     - Answer to C
   * - H removed C with a named SNP_INV, SNP_FWD_UNIQUE or SNP_TO_HOME, and C's ack with evict_pending has arrived
     - awaited, matches that ack
     - RSPO_EVICT_ACK, or RSPO_WB_DONE for a WriteBack
   * - H removed C with a named snoop, and C's ack has not arrived
     - held until the ack arrives
     - none yet
   * - H dispatched a full-ack broadcast and C is not R
     - absorbed
     - RSPO_EVICT_ACK, or RSPO_WB_PULL for a WriteBack, whose data H waits for
   * - H dispatched a counted broadcast, C is neither R nor the owner, and the notice is an Evict
     - absorbed, expected acks lowered by one
     - RSPO_EVICT_ACK
   * - any other case
     - waits, runs on its own after H
     - as in the table above

The answer to an awaited notice must follow the core's ack to the named snoop, because the core serves that snoop from its eviction buffer and frees the buffer on the answer. H does not finish while an ack with evict_pending to one of its named invalidating snoops is unmatched. The conditions on R and on the owner in the broadcast rows are implied by the other rules (the owner of a counted entry is either R or named by SNP_FWD_UNIQUE or SNP_TO_HOME, and R's notice can reach an active H only as a WriteBack after a counted ReadUnique, because a full-ack transaction answers R only once it has every ack and pulled write-back), and they are kept so that each row is safe on its own.

The answer to a notice that H takes carries H's home tag, and RSPO_WB_PULL also carries H's write data buffer slot, into which H captures the pulled data.

Race rules
----------

The following rules hold on top of the protocol rules of the architecture.

1. A core has at most one outstanding request per line and at most one eviction notice in all (NoticesPerCore), from the cycle it sends the notice until the answer arrives, and does not request the line again until that answer. The eviction queue therefore has one entry per core, and a notice never waits for space in it.
2. A transaction that removes a core from the entry with a named invalidating snoop (SNP_INV, SNP_FWD_UNIQUE or SNP_TO_HOME) and receives an ack with evict_pending from it awaits that core's notice. The notice counts as arrived once it is in the eviction queue, in either order with the ack. A notice from a core that a named snoop of the transaction invalidated is answered only after that core's snoop ack with evict_pending has arrived. The transaction answers it itself, with RSPO_EVICT_ACK or RSPO_WB_DONE (the data came with the snoop), and leaves the directory as it wrote it. Only acks to named invalidating snoops create an await. An owner that gets SNP_FWD_SHARED while evicting forwards from its buffer, acks with evict_pending and stays the owner in DST_O, and the transaction awaits nothing from it. Its notice is not absorbed and later runs on its own, removing the owner and pulling the data of a WriteBack.
3. A counted broadcast goes to the domain mask less the owner and expects exactly the counted sharers. A counted sharer that has sent its notice does not ack. Its notice, on arrival, is absorbed (RSPO_EVICT_ACK) and lowers the expected count. Notices from the owner or from the requester never change the count and are never absorbed by a counted broadcast.
4. A full-ack broadcast is acked by every core in the mask, and a core holding dirty data returns it with the ack. A core with an unanswered notice for the line holds its ack back until the home has answered the notice. During the broadcast the home answers every such notice, with RSPO_EVICT_ACK or, for a WriteBack, RSPO_WB_PULL, and sends the requester's data only after every ack and every pulled write-back is in. The requester's own notice, sent after its grant while the broadcast is still being delivered, is not absorbed. Afterwards no other core holds the line and the entry is exact.
5. A WriteBack that reaches an unknown entry, or misses in a set with an unknown-tag marker, is pulled. It is never answered with RSPO_WB_DONE, because the home cannot tell whether the data is the only copy.
6. A requester that receives DAT_FWD with comp_follows set also waits for RSPO_COMP before it sends RSPI_COMP_ACK. A ReadUnique from the listed owner, or from a listed sharer of a DST_S pointer entry, gets RSPO_GRANT. A requester in SM accepts either RSPO_GRANT or data, because a crossing invalidation may have removed its copy before the home issued the request.
7. An owner in E or M that gets SNP_FWD_SHARED forwards the data and moves to O. The directory records DST_O whatever the response.
8. An evicting core never acks a counted broadcast. If it is still a counted sharer its notice lowers the count. If it is a former owner whose notice has already run, it is no longer counted.

Meeting requests
----------------

.. list-table:: Outcomes where two operations meet on one line
   :header-rows: 1

   * - Operations
     - Outcome
   * - Requests from two cores
     - The first to issue is served. The other waits on the line's chain and runs after the first has its RSPI_COMP_ACK, its acks and its broadcast delivery report.
   * - Notice crossing SNP_INV
     - Ack with evict_pending. The transaction awaits the notice and answers it with RSPO_EVICT_ACK.
   * - Notice crossing SNP_FWD_SHARED
     - Data forwarded from the buffer, owner kept (DST_O). The notice runs after the transaction, removes the owner and pulls the data of a WriteBack.
   * - Notice crossing SNP_FWD_UNIQUE
     - Data forwarded from the buffer. The transaction awaits the notice and answers RSPO_EVICT_ACK or RSPO_WB_DONE.
   * - Notice crossing SNP_TO_HOME
     - Data returned with the ack. The transaction awaits the notice and answers RSPO_EVICT_ACK or RSPO_WB_DONE.
   * - Notice reaching the home before the core has processed its named snoop
     - The notice waits in the eviction queue. It is answered after the core's ack with evict_pending arrives.
   * - Sharer notice crossing a counted broadcast
     - No ack. The notice is absorbed with RSPO_EVICT_ACK and lowers the expected count.
   * - Owner notice during a counted broadcast
     - The owner was sent its named snoop and the crossing follows that snoop's row.
   * - Notice crossing a full-ack broadcast
     - The ack is held back. The home answers the notice (pulling a WriteBack), then the core acks.
   * - Requester's notice during its own transaction
     - Waits until the line is released, then runs on its own.
   * - Counted broadcast copy arriving after the requester's data
     - Ignored by the requester.
   * - Uncorrectable error during a transaction
     - The transaction completes from its tracker. The next operation on the line sees an unknown entry.
   * - Core leave with a broadcast to it in flight
     - The leaving core acks a full-ack copy (not held) and ignores a counted copy. DONE waits for the delivery report.
   * - Core join with a broadcast dispatched but not sent
     - The broadcast is held until the core is in the mask, and its mask and full-ack count are both taken when it is sent.

Model checking
--------------

The protocol is checked with the rumur model checker on two Murphi models, one of the messages and one of the directory pipeline. ``make protocol`` generates each configuration from the model's constants, compiles the verifier with ``cc -O2 -mcx16 -pthread``, runs it on two threads with a limit of five minutes of processor time per thread (and fifteen minutes of wall-clock time, so that a busy machine does not cut a run short), and fails on any error, time-out or unexpected result. ``dv/protocol/run.sh`` also takes a build directory and run names, to repeat single runs.

The message-level model has three cores, one sharer pointer (so counted mode starts at two holders) and one-bit data. It contains the core states and transitions above with one notice per core, the home actions for pointer, counted and unknown modes, named snoops, the line lock, RSPI_COMP_ACK at any time, eviction notices with their answers, back-invalidations at any time (way sweep), the domain-exit sequencer for one core followed by that core's join, and uncorrectable errors that make any entry unknown at any time. A broadcast is dispatched with its transaction and sent later by snoop issue, when the line's broadcast slot is free and no join is in progress. The destination mask and the full-ack count are taken when it is sent, and the mesh's delivery report frees the slot. The active transaction resolves a queued notice at any time, by the rules under `Notices during a transaction`_, and a completion entry resolves none. Messages are unordered: each sits in its own slot and any slot may be delivered next, and a second message of one kind to one core and line while the first is in flight is an error.

The model checks single writer or multiple readers, that every copy holds the latest written value (including the data that a requester receives) and that memory is current whenever no core owns the line, that a free line's directory entry is exact, that a counted broadcast expects the cores holding the line plus those whose notices are in flight, that a core outside the domain gets no message and holds no line, and, with liveness, that every line lock can always become free, every request can complete and a core leave can finish. A snoop ack that no transaction expects, a second notice from one core, and any message that the receiver's state does not expect are errors.

.. list-table:: Model runs
   :header-rows: 1

   * - Run
     - Configuration
     - Expected
     - States
     - Time
   * - msg_line
     - one line, errors and sweeps, no leave or join, no liveness
     - pass
     - 312,024
     - 38 s
   * - msg_line_live
     - one line, leave, no errors, sweeps or join, liveness
     - pass
     - 321,644
     - 119 s
   * - msg_two_lines
     - two lines, at most three requests in all, leave, no errors, sweeps or join, no liveness
     - pass
     - 472,742
     - 124 s
   * - msg_leave_join
     - one line, errors, leave and join, no sweeps, no liveness
     - pass
     - 876,040
     - 104 s
   * - msg_shortcut_pointer
     - one line, three pointers (never counted), notices not awaited, sweeps and leave, no errors or join, no liveness
     - pass
     - not measured
     - not measured
   * - msg_shortcut_counted
     - one line, notices not awaited, no errors, sweeps or leave
     - counterexample
     - 7,123
     - 3 s
   * - msg_shortcut_unknown
     - one line, three pointers, notices not awaited, errors, no sweeps or leave
     - counterexample
     - 7,628
     - 1 s
   * - msg_own_notice
     - one line, errors, no sweeps or leave, the requester's notice absorbed, completion entries resolve notices
     - counterexample
     - 22,806
     - 3 s
   * - msg_owner_notice
     - one line, no errors, sweeps or leave, the owner's notice absorbed by a counted broadcast ahead of the awaited rule
     - counterexample
     - 3,420
     - 1 s
   * - msg_await_early
     - one line, no errors, sweeps or leave, an awaited notice answered before the core's ack
     - counterexample
     - 495
     - 0 s
   * - msg_await_every
     - one line, no errors, sweeps or leave, every ack with evict_pending awaited
     - counterexample
     - 1,823
     - 0 s
   * - msg_release_early
     - one line, no errors, sweeps or leave, line released before the delivery report
     - counterexample
     - 12,670
     - 2 s
   * - msg_full_count
     - one line, errors, leave and join, no sweeps, full-ack count taken at dispatch
     - counterexample
     - 57,117
     - 11 s

Times are the verifier's own run time, measured with ``make protocol``, on two threads for the runs that must pass and on one thread for the counterexample runs, so that these always report the same first error. Compiling each generated verifier takes one to four minutes more, depending on the load of the machine. Liveness with uncorrectable errors on one line did not finish within the limit, so the liveness run leaves errors out. One line with errors, sweeps and the leave sequencer together did not finish within the limit on a loaded machine, so leave and join are checked in their own run without sweeps. The counterexample runs check no liveness.

Constants of the model select the known-bad variants below. Each one is a rule that the design must not have, and each trace is a directed test case, named in the test plan of the verification chapter. Core, line and message names refer to the trace, and the failure named last is what the test must not show.

* Awaited notices are required once counted mode is reachable (``msg_shortcut_counted``). Core 1 reads line A and gets E, then evicts it (Evict). Core 0's ReadUnique sends SNP_FWD_UNIQUE, core 1 forwards from its buffer and acks with evict_pending. Without the wait the line is released. Core 2's ReadShared then makes the entry DST_O, owner core 0, counted with one sharer. Core 1's stale notice runs, is taken for a counted sharer's notice and lowers the count to zero, so the entry drops core 2, which still holds S. The shortcut is safe only while every entry stays in pointer mode and no entry can become unknown.
* With the same shortcut and an uncorrectable error, even pointer mode fails (``msg_shortcut_unknown``). Core 1 gets A in M and sends WriteBack. Core 2's ReadUnique takes the data with SNP_FWD_UNIQUE and is released without awaiting the notice. The entry then becomes unknown, and core 1's WriteBack runs on its own, finds an unknown entry and is pulled from a buffer that no longer has the data.
* A notice awaited from a named snoop must be answered only after that core's ack (``msg_await_early``). Core 1 gets A in M by ReadUnique, writes it and sends WriteBack, which reaches the home while core 1's CompAck is still outstanding and waits. Core 2's ReadUnique sends SNP_FWD_UNIQUE to core 1, and the mesh holds that snoop back. If the home answers the queued WriteBack at once as awaited, RSPO_WB_DONE reaches core 1 while its eviction buffer still holds the only dirty copy. The core frees the buffer, the data is lost and the snoop finds nothing to forward. The test must see no RSPO_WB_DONE or RSPO_EVICT_ACK to core 1 before core 1's snoop ack with evict_pending has reached the home.
* Only acks to named invalidating snoops are awaited (``msg_await_every``). Core 1 reads A, gets E and evicts it (Evict). Core 2's ReadShared issues before that notice runs and sends SNP_FWD_SHARED to core 1, which forwards from its buffer and acks with evict_pending. If that ack were awaited, the transaction would wait for a notice that it never takes, while the notice waits for the line. The test must see core 2's ReadShared complete and core 1's Evict answered afterwards, with core 1 removed as owner.
* The owner's notice must never be absorbed by a counted broadcast (``msg_owner_notice``). Core 1 reads A and gets E, then evicts it (Evict). Core 2's ReadShared forwards from core 1's buffer, so the entry becomes DST_O with owner core 1 and one counted sharer. Core 0's ReadUnique sends SNP_FWD_UNIQUE to core 1 and a counted broadcast to cores 0 and 2. If core 1's Evict were absorbed, RSPO_EVICT_ACK could reach core 1 before the snoop, core 1 would free its buffer and core 0 would never get the data, and the count would also be one too low. The test must see core 1's Evict answered only after its snoop ack with evict_pending.
* The line must stay locked until the broadcast's delivery report (``msg_release_early``). Core 1 reads A and gets E, and core 2's ReadShared makes the entry DST_O, owner core 1, counted. Core 1's ReadUnique sends the counted broadcast to cores 0 and 2. Core 2 acks, core 1 gets RSPO_GRANT and sends CompAck while the copy to core 0 is still in flight. If the line were released then, core 0's ReadUnique would get the line in M from core 1 by SNP_FWD_UNIQUE, and the late counted copy would then invalidate core 0's dirty line. The test delays the broadcast copy to core 0 and must see core 0's ReadUnique issue only after the mesh's delivery report.
* The requester's own notice is never absorbed, and a completion entry resolves no notice (``msg_own_notice``). The requester's notice reaches the home only after its answer, when its transaction has finished or awaits only other cores' notices, so this run lets completion entries resolve notices as well. Line A is unknown, core 1's ReadShared sends a full-ack broadcast, and core 1 gets E, evicts it (Evict) and sends CompAck while the delivery report is outstanding. If the Evict were absorbed, the entry would still name core 1 as owner after its eviction was answered, and core 1's next ReadShared would find itself listed. The test must see core 1's Evict run on its own after the delivery report and leave core 1 out of the entry.
* The full-ack mask and count must be taken together (``msg_full_count``). Line A is unknown and core 0 leaves the domain. Core 1's ReadShared dispatches a full-ack broadcast while core 0 is outside the mask, core 0 joins before the broadcast is sent, and the broadcast then reaches all three cores. A count taken at dispatch expects two acks, so the third is unexpected. The test holds a full-ack broadcast in snoop issue across a join (every broadcast slot busy) and must see the tracker wait for exactly one ack per core of the mask that was sent.

The message-level model leaves out the following: AMOs, I/O reads and writes and SnpCopy, which reuse the snoop forms checked here; the data channel as a separate message from a data-bearing snoop ack (the tracker waits for both, so the model merges them); credits, Retry, the granted-request buffer and tracker quotas; the order in which the eviction queue offers notices; more than one broadcast slot per line; and memory latency. A requester always finishes in M, never in E, so a requester that evicts always sends WriteBack. Uncorrectable errors, sweeps and liveness are checked on one line only, and the two-line run bounds the number of requests, because the full two-line state space does not finish in five minutes.

Pipeline model
--------------

The pipeline model follows the directory pipeline and the line lock of one bank cycle by cycle, as the microarchitecture chapter describes them. The issue register and stages D2 to D5 are registers of the model, and the bank has one port and one posted slot. A lookup in D1 that is not replayed takes the port, and in any other cycle a full slot drains into the macros. The model contains the set hazard against D2 to D5 and the slot, the port rule for a full slot, the line-lock search in D1 with its correction for releases and moves in D2 to D5, chaining at the tail for requests and behind the head for notices, wakes with ``lock_owned``, moves to completion entries and RSPI_COMP_ACK at any time. It has no other stall or bypass.

The environment is free. In every cycle it can issue a new request or notice on a free tracker to any line, re-issue a woken or replayed tracker once its previous pass has left D6, or issue nothing. An operation that becomes or is the head in D5 can be replayed for want of a resource instead of going active, and it then re-issues with ``lock_owned``. An active tracker can finish at any edge after D6. A finished notice releases its lock. A finished request releases its lock if its CompAck has arrived and otherwise moves it to a free completion entry. The CompAck can arrive before or after the move. Finish and CompAck events fire between clock rules and take effect at the next edge, so several can share one edge.

Directory contents are reduced to one version bit per set. Every active operation writes its row and toggles the bit, and the model keeps the latest version in the home's order beside the versions held by the macros and the slot. A lookup carries the version that it read to D5, where its row write goes straight into the slot.

.. list-table:: Pipeline model checks
   :header-rows: 1

   * - Name
     - Kind
     - Condition
   * - stale directory read
     - assertion
     - An operation in D5 that the set hazard did not replay has read the latest version of its set.
   * - posted write lost
     - assertion
     - A row write leaves D5 only into an empty slot.
   * - chained behind a freed or reused entry
     - assertion
     - A chained operation's corrected search vector names only live entries that hold its line, and the operation links behind one of them.
   * - at most one head per line
     - invariant
     - Trackers and completion entries together hold at most one head for each line.
   * - every waiting operation has exactly one live predecessor
     - invariant
     - Every chained tracker is the successor of exactly one live entry of its line.
   * - every chain link names a waiting operation
     - invariant
     - The successor of every entry that is not a tail is a chained tracker of the same line.
   * - the bank holds the latest row of every set
     - invariant
     - The posted slot holds the latest version of the set that it holds, and the macros hold it for every other set.
   * - every tracker in the pipeline is in exactly one stage
     - invariant
     - The tracker states agree with the stage registers.
   * - every operation can finish
     - liveness
     - From every reachable state, a state in which every tracker is free can be reached.

Rumur checks liveness as reachability and assumes no fairness, so the liveness property finds an operation left chained behind an entry that will never wake it, but not starvation by a busy set.

.. list-table:: Pipeline model runs (three trackers, one completion entry)
   :header-rows: 1

   * - Run
     - Configuration
     - Expected
     - States
     - Time
   * - pipe_two_lines
     - two sets of two lines in two ways, no liveness
     - pass
     - 4,989,699
     - 460 s
   * - pipe_line_live
     - two sets of one line, liveness
     - pass
     - 254,387
     - 62 s
   * - pipe_three_sets
     - three sets of one line, liveness
     - pass
     - 1,017,472
     - 184 s
   * - pipe_no_correction
     - two sets of one line, search vector not corrected
     - counterexample
     - 46,284
     - 5 s
   * - pipe_no_port_rule
     - three sets of one line, no port rule
     - counterexample
     - 1,945
     - 0 s

Times are the verifier's run time through ``make protocol`` (one thread for the counterexample runs), measured with two runs at a time on a shared machine with a load of about 15 on its eight cores, and compiling each verifier takes about seven seconds more. With liveness, two sets of two lines did not finish within five minutes, so that run checks safety only.

The design as built passes every run. With two sets in a bank the port rule is never needed. The lookup that takes the port from a full slot must miss the set in the slot and the set in D5, and with two sets the set hazard replays it anyway. The model applies the port rule to every D5 operation that is not a hazard replay, as the pipeline does before the lock result is known. The port rule runs therefore use three sets.

The two known-bad runs keep the fixes as regression checks, and each trace describes a directed test:

* Without the vector correction, request T1 to line A becomes the head. A later request T0 to A searches in D1 and finds T1. T1 finishes without its CompAck while T0 is in D5, and its lock moves to the completion entry at the edge where T0 leaves D5. T0 links behind T1, which has freed, and nothing will wake it. With only the correction for completion entry releases removed, the same check fails when the completion entry receives its CompAck and releases between T0's search and D5.
* Without the port rule, writes W1 to set 1 and W2 to set 0 issue in consecutive cycles, and lookup L to set 2 issues so that it is in D1 while W1's row is in the slot and W2 is in D5. L takes the port, the slot does not drain, and W2's row overwrites W1's.

The pipeline model leaves out the following: more than one bank, victim choice, the locked-way mask and back-invalidation claims in D5 (a set never has more lines than ways, so no victim is needed); SECDED and the contents of a row; hits and misses, since every active operation writes; tracker classes, quotas, home tags and the generation rule for matching a CompAck; the issue arbiter's order and ``snp_trk_ready``; and more than three trackers or one completion entry. A finish or CompAck event is applied before the edge that follows it, so the search in D1 always sees the events of the edge that ends D1, and the uncorrected run can show the missing correction only at the four later edges. D6 is modelled only as the stage in which a tracker's disposition is still on its way, because it holds no directory state.
