Microarchitecture
=================

This chapter describes the units of ``lhn_top`` and the signals between them.
The types are defined in ``rtl/lhn_pkg.sv`` and the connections in
``rtl/lhn_top.sv``. Every signal that crosses a unit boundary is listed here
with its timing, because the units are built and tested separately.

Pipeline
--------

Every coherent operation passes through one directory pipeline of seven stages.
An operation never stalls once issued. An operation that cannot complete its
pass is replayed, which means that its tracker requests issue again. The
pipeline is ``lhn_dir_pipe``, which holds the banks with their RAM macros and
connects these units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
     - Work
   * - ``lhn_dir_lookup``
     - D1 to D4
     - Directory clear, set hazard and bank port choice, held-line tags
       re-encoded for a rebuild, correction and repair, tag compare and
       victim weights, all registered for D4, and the walk pass match of D4.
   * - ``lhn_dir_resolve``
     - D4 to the D5 registers
     - Hit select, victim choice, sharer encoding of the operation and the new
       directory entry.
   * - ``lhn_dir_disp``
     - D5 to the D6 registers
     - Lock result, disposition, back-invalidation claims, way record and the
       D6 dispatch.
   * - ``lhn_dir_row``
     - D5
     - Row write and error injection.
   * - ``lhn_dir_ecc_log``
     - D4 and D5
     - Error report to the control block.

The D5 operation and its posted row write are inputs of ``lhn_dir_lookup``,
because the set hazard and the bank port choice in D1 depend on them.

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
       operation is registered as ``trk_dir_issue_d1``, and the allocated
       tracker is written in the next cycle.
   * - c2
     - D1
     - Bank address presented to the macros. Set hazard check. Line-lock
       search over all trackers and completion entries. Locked-way mask and
       held-line tags.
   * - c3
     - D2
     - Macro output registered through the bank mux.
   * - c4
     - D3
     - SECDED correction and repair of 32 codewords, tag compare, victim
       weights and the marker flag.
   * - c5
     - D4
     - Hit select, victim choice, walk pass choice and sharer encoding, all
       registered for D5. Notice judged by the head of the line.
   * - c6
     - D5
     - Lock result applied, disposition, back-invalidation claims and way
       record. Row write posted. Walk pass result. Notice resolution.
   * - c7
     - D6
     - Dispatch registered towards snoop issue, the memory interface, the
       back-invalidation engine and the trackers.
   * - c8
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

Both units advance the operation through D1 to D6 in lock step, so the tracker
unit knows which operation is in D5 without being told.

Set hazard and replay
---------------------

In D1 the pipeline compares the set of the operation against every valid
operation in D2, D3, D4 and D5 that is not itself marked for replay, and
against the posted write of its bank. A match marks the operation for replay.
The flag travels with the operation and is presented in D5 as
``dir_trk_hazard_d5``. A replayed operation reads nothing, writes nothing and
dispatches nothing, so it does not hold its set. Counting it would make a
stream of operations to one set replay each other in turn. D6 holds no
directory state, so the set hazard ends at D5.

Each bank has one port. A lookup in D1 takes the port ahead of the posted
write, except when the posted slot is full and a D5 operation of the same bank
may write its row. In that cycle the posted write takes the port and the D1
lookup to that bank is replayed. The posted slot therefore never overflows.
Whether the D5 operation writes is known only after the lock result, so the
rule counts every D5 operation that is not replayed and has a row change, an
error repair or a marker clear, and every pass that found a way. This keeps
the tracker's lock result out of the bank port select, at the cost of a rare
extra replay.

The pipeline also replays an operation in D5 when it needs a victim and none
is allowed (every way locked or retired), when the way it chose has been
retired since the retired mask was sampled in D3, when the victim is valid and
``trk_dir_bi_avail`` is low, or when it needs a write data buffer slot and
``mem_dir_wdb_avail`` is low. The D6 disposition then reads ``DISP_REPLAY``.
The victim and the slot need are registered in D4, and the availability of the
spare tracker and of the slot is read in D5.

A miss that needs a slot of its own (a ReadShared or ReadUnique served as
unknown in a marked set) and whose victim has an owner needs two slots, but
one slot is offered a cycle. When it finds everything else it needs, D5
claims its victim alone. The victim's back-invalidation starts with the
offered eviction-class slot, its way is written as an all-zero invalid way
(``way_clear_d5`` of ``lhn_dir_row``) and the miss is replayed. Its next issue
finds the freed way, needs no victim and takes one slot for itself. Every pass
takes at most one offered slot, so the class shares and reserves of the write
data buffer are unchanged. Another miss of the set can take the freed way
first, and the miss then sends its next victim ahead in the same way.

Tracker unit
------------

``lhn_tracker`` connects the tracker sub-units below and holds no state of its
own. Each sub-unit is synthesized alone, and the tracker is assembled from
their netlists.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Contents
   * - ``lhn_trk_pool``
     - Tracker registers (valid, generation, class, operation, line, requester,
       re-issue request), class usage counters, quota and reserve checks,
       allocation of the lowest free tracker for issue and of the highest for
       the back-invalidation spare.
   * - ``lhn_trk_issue``
     - D0 issue arbitration, the issue register, the set window that holds
       back a re-issue or walk pass, and the operation shadow from D2 to D6.
       Its unit ``lhn_trk_reissue`` chooses the staged re-issue and holds the
       stage register, the re-issue ages and the urgency of the stage.
   * - ``lhn_trk_lock``
     - Lock entries, wait chains and completion entries, the D5 lock result,
       release, move and wake. Its unit ``lhn_trk_lock_search`` holds the D1
       line and set search with the locked and held ways registered for D2,
       and ``lhn_trk_lock_pick`` the release and move pickers with their
       registered picks.
   * - ``lhn_trk_state``
     - Transaction state from the disposition to completion. Its unit
       ``lhn_trk_send`` holds the answer, memory write and deferred-read
       registers and their round-robin arbiters.
   * - ``lhn_trk_notice``
     - Notices taken by heads, from the eviction queue and in D4.
   * - ``lhn_trk_walk``
     - Accounting of walk passes and queued back-invalidations.
   * - ``lhn_trk_busy``
     - Core busy report and completion shadow.
   * - ``lhn_trk_home``
     - Phases of atomics and I/O operations.

``lhn_trk_pool`` and ``lhn_trk_lock`` take their sizes as parameters, so that
a formal proof can use a smaller lock or pool. The block instantiates both
with the defaults. The index width of a tracker is ``$clog2(Trackers)`` and a
home tag is one bit wider. The class reserves of ``lhn_trk_pool`` are
parameters too, because the package reserves need 18 trackers. The quotas come
from ``ctrl_trk_quota``. The bound checkers ``lhn_trk_pool_chk`` and
``lhn_trk_lock_chk`` take the same parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Module
     - Default
     - Meaning
   * - ``Trackers``
     - ``lhn_trk_pool``, ``lhn_trk_lock``
     - ``NumTrk`` (96)
     - Number of trackers and of tracker lock entries
   * - ``Completions``
     - ``lhn_trk_lock``
     - ``NumCmp`` (32)
     - Number of completion entries
   * - ``CoreReserve``, ``IoReserve``, ``EvictReserve``
     - ``lhn_trk_pool``
     - ``ReserveCore`` (8), ``ReserveIo`` (2), ``ReserveEvict`` (8)
     - Trackers kept for each class while it is below its reserve
   * - ``EvictKeep``
     - ``lhn_trk_pool``
     - ``EvictKeepFromBi`` (4)
     - Trackers of the eviction quota that back-invalidations, the spare
       counted, never take
   * - ``AgeTickW``
     - ``lhn_trk_issue``
     - 5
     - A waiting re-issue ages by one tick every ``2**AgeTickW`` issue cycles
   * - ``AgeW``
     - ``lhn_trk_issue``
     - 3
     - Width of a re-issue's age, which makes it overdue at ``2**AgeW - 1`` ticks

Re-issue stage
--------------

Every replay and every chain hand-off sets the tracker's re-issue request in
``lhn_trk_pool``. ``lhn_trk_issue`` moves one request at a time into the stage
register, from which it issues in D0 ahead of new core requests, notices and
I/O operations once no operation of its set is in D1 to D5. While a re-issue
is staged, new core requests, notices and I/O operations of its set are held
back, and the set is named to the ingress on ``trk_ing_blocked_set_valid`` and
``trk_ing_blocked_set``.

The stage is loaded in every cycle in which it is empty or issues and a
re-issue waits. A re-issue whose set will be clear of D2 to D5 in the next
cycle is taken ahead of one whose set will not, so a staged re-issue normally
issues in the cycle after it is loaded. Within either group woken chain heads
(``lock_owned``) go first, because each holds its line's waiters, but at most
three head picks in a row pass over other re-issues. One round-robin pointer
serves both groups.

A round-robin pointer passes over a re-issue whose set is busy at its turn,
so these preferences alone put no bound on a wait. Every tracker therefore
has a re-issue age of ``AgeW`` bits, which is cleared while it has no request
and otherwise counts ticks of ``2**AgeTickW`` issue cycles. An issue cycle is
a cycle in which the directory is initialized and snoop issue has room, the
only cycles in which the unit can issue. A re-issue whose age has reached
``2**AgeW - 1`` is overdue. While any re-issue is overdue the stage takes only
overdue ones, round-robin among themselves and whatever their set, and the
other preferences keep their state.

A staged re-issue that is not urgent takes turns with new core requests and
I/O operations of other sets. After the stage issues while such a request
waits, the next issue cycle goes to the request. Without the turn, trackers
that replay in D5 for want of a buffer line or a spare return to the stage
every eighth cycle, and eight of them keep the stage full, so new requests of
a class with free reserved lines would wait as long as the replays last.

The stage is urgent while it holds an overdue re-issue, while an overdue
re-issue waits behind it, or once it has waited 15 issue cycles. A walk pass
of the staged set then gives up its turn to the stage, so that no operation of
the set can enter D1 ahead of it. Once the operations of its set already in D1
to D5 have left, an urgent stage issues in the next issue cycle that is not
taken by a walk pass of another set or by a notice on its turn. At most three
such cycles can pass (a walk pass, a notice and another walk pass), because
the notice turn comes back only after three cycles in which the stage would
have issued, and a walk pass regains its turn only when another pick is made
beside it.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Wait, in issue cycles
     - Bound
     - Derivation
   * - Re-issue request to overdue
     - 224
     - ``(2**AgeW - 1) * 2**AgeTickW``
   * - Urgent stage to its issue
     - 8
     - Five cycles of the D1 to D5 window, then a walk pass, a notice and a
       walk pass
   * - Re-issue request to staging
     - 1,088
     - 224 + 96 x (8 + 1). The overdue arbiter serves every other tracker at
       most once before it returns to a waiting one, each in a load cycle and
       an urgent wait, and the stage that it finds occupied turns urgent
   * - Staging to issue
     - 23
     - 15 cycles before the stage turns urgent, then the urgent wait

A bound counts the issue cycles in which the re-issue waits, from its first
cycle to the cycle before the event. ``lhn_trk_issue_chk`` asserts the last
three for every tracker (``urgent_stage_in_bound``,
``reissue_staged_in_bound`` and ``staged_issued_in_bound``), so every
simulation checks them. They rest on no assumption about the other inputs of
the unit, and a re-issue request therefore issues after at most
1,088 + 1 + 23 = 1,112 issue cycles of waiting.

Tracker allocation
~~~~~~~~~~~~~~~~~~

In every cycle ``lhn_trk_pool`` offers the lowest free tracker to issue
(``pool_issue_alloc_trk``, with the generation it will carry on
``pool_issue_alloc_gen``) and the highest free tracker to the
back-invalidation spare. A tracker is free when it is not valid, is not being
written, and no completion entry holds the home tag it would receive. Both
offers are formed from flops.

Issue arbitration decides late in D0 whether an operation takes the offered
tracker, so the pool registers the decision, the operation's fields and both
offers, and writes the tracker's registers in D1. In the same cycle
``pool_alloc`` names the tracker to the state, lock, home and busy units,
which clear their per-tracker state. The I/O fields of a new I/O operation
(write data slot, full-line flag and bridge tag) are registered in
``lhn_trk_home`` in D0 and written with the tracker. A tracker being written
is not offered again, so one tracker can still be allocated in every cycle.
The usage counters, the free count and the class checks take the allocation
in D0, so the class accounting does not lag the decision.

Nothing reads the fields of a new tracker before they are written. The
operation travels down the pipeline in ``trk_dir_issue_d1``, its lock entry
is written in D5 at the earliest, and no message can carry its new home tag
before its dispatch in D6. The lock therefore never frees a tracker in the
cycle it is written, which ``lhn_trk_pool_chk`` asserts. The core busy report
reads the pool through a view that includes the tracker being written, so a
request handed over from the ingress is reported without a gap.

The spare is chosen only in a cycle without an issue allocation, because the
registered class checks are prepared for one allocation a cycle. It is
written in D1 like any tracker and offered to the pipeline
(``trk_dir_bi_avail`` and ``trk_dir_bi_htag``) from the next cycle, so the
offered home tag is always that of a written tracker. After a claim or queue
the next spare is offered in the third cycle at the earliest.

Back-invalidations count against the eviction quota apart from notices.
``trk_bi_q`` marks every tracker that was written as the spare, through its
claim or queue to its end, and ``used_bi_q`` counts the marked trackers and
the spare from the cycle it is chosen. The spare is chosen only while
``used_bi_q`` plus ``EvictKeepFromBi`` is below the eviction quota, so
back-invalidations never take the last ``EvictKeepFromBi`` trackers of it. It
is also chosen only while the whole eviction usage is below the quota, or
while the class holds no back-invalidation. The second case arises only when
a lowered quota has left notices above it. No back-invalidation is then left
whose end would free a tracker, so the spare may take one beyond the quota.

While no spare is held or being written, the class checks owe the spare one
tracker. A notice is issued only while the eviction usage plus one is below
the quota, so it never takes the last tracker of the quota. In the shared
pool the core and I/O classes leave the eviction class its reserve shortfall,
and one tracker once it is at or above its reserve. Notices leave one tracker
beyond the core and I/O shortfalls, which is all that the spare itself needs.
Notices that wait behind a request that needs the spare therefore never keep
it out, and a back-invalidation can start at the latest once one of those
already held ends. The pool's part of the checks is registered and takes the
owed tracker from ``spare_valid_next``, the spare's flag after the edge, so a
spare chosen in one cycle is still owed a tracker in the next, which only
delays other allocations.

No back-invalidation is taken while the spare is held, so its place among the
back-invalidations is ``used_bi_q``. The spare is offered only while this place
plus ``EvictKeepFromBi`` is within the current eviction quota. A quota write
that lowers the quota below that sum withdraws the offer in the first cycle
the new quota is seen, and the pool frees the tracker at the same edge, so the
spare never holds one of the trackers kept for notices. Freeing an idle spare
aborts no transaction, and a spare already claimed or queued stays with its
back-invalidation. The returned tracker counts as a release in the class
checks, which see it one cycle late. The package keeps ``EvictKeepFromBi``
below ``ReserveEvict`` in both configurations, so at every quota that
TRK_QUOTA accepts an eviction class with no back-invalidation leaves room for
a spare at place 1.

The victim queue of the back-invalidation engine has no ready toward the
pipeline, so the tracker unit offers the spare only while that queue can take
one more claim. It keeps its own count of the queue's entries from the push
(``dir_bi_valid_d6``) and the pop (``bi_snp_valid`` and ``snp_bi_ready``),
and registers a room flag that is set while the entries after this edge, plus
one for a claim in D5 whose push comes in D6, are fewer than
``VictimQueueDepth`` (16). ``trk_dir_bi_avail`` is the spare's flag ANDed with
the room flag, so a miss whose victim finds no entry replays as if no spare
were free, and a pass leaves its set for a revisit. The spare stays reserved
meanwhile. ``lhn_tracker_chk`` asserts that every claim leaves its push an
entry (``claim_finds_victim_entry``).

Line lock
---------

The tracker unit holds one lock entry for each of the 96 trackers and 32
completion entries. An entry that is valid for the lock carries its line, a
head flag (active holder), a tail flag and a next pointer. Waiting operations
form a singly linked chain from the head.

In D1 the tracker unit compares the line of the issued operation with every
lock entry and registers the match vector. In D2, D3, D4 and D5 the vector is
corrected every cycle: a bit is cleared when its entry releases the lock, and
a bit moves when a tracker hands its lock to a completion entry. New claims by
other operations need no correction, because every operation that could claim
the same line is in the same set and is replayed by the set hazard. In D5
``trk_dir_lock_held_d5`` is the OR of the corrected vector, excluding the
operation's own tracker when ``lock_owned`` is set.

Also in D1 the lock gathers, for the set of the issued operation, the ways
known to hold their entries' lines (``trk_dir_locked_ways_d2``, and
``trk_dir_held_ways_d2`` with those lines' tags in ``trk_dir_held_tags_d2``).
Each way is an OR over all 128 entries of the entries that name it. At most
one entry holds a line in a given way, so the OR of the tags selects one tag.
The locked-way mask leaves out the operation's own tracker when it owns its
lock, and the held-way mask does not.

A recorded way locks only while the entry's line is known to be in it. The
way recorded for a miss that replays for a resource is the way of the victim
it chose, which still holds the victim's line, and a way that the entry's own
transaction left invalid can be allocated to another line. Either way would
otherwise keep a line that no transaction holds out of the victim choice, and
a back-invalidation would then take an entry with more holders.

When the lock is held and the operation is not a hazard replay, the tracker
unit links it into the chain at the edge after D5. A request joins at the
tail. An eviction notice joins directly behind the head, unless the head takes
it in D5 as described under Notices during a transaction. When the lock is free
the operation becomes the head and tail of a new chain. The pipeline writes the
directory and dispatches only for an operation that becomes or is the head.

When a head releases, its successor becomes head and requests issue with
``lock_owned`` set.

Every operation that is not chained and not a hazard replay holds its line
after the edge that ends D5, whether it turns active or replays for a
resource. Its way is recorded in its lock entry at that same edge, from
``dir_trk_way_set_d5``, ``dir_trk_way_d5`` and ``dir_trk_way_line_d5``, which
leave the pipeline in D5 beside the claims.

A transaction that dispatched a broadcast keeps a report-pending flag until
``snp_trk_bdone_valid`` names its home tag. A finished tracker releases its
line only if it needs no CompAck (or has it) and no report is pending.
Otherwise its lock moves to a completion entry, which carries both flags and
releases when the CompAck is in and no report is pending. A report or CompAck
that arrives in the cycle of the move is taken into the completion entry. A
finished back-invalidation with a report pending also moves, which frees its
eviction-class tracker. A completion entry holds the home tag, so the tracker
is not allocated again while a report for the old tag can arrive.

Sharer encoder
--------------

``lhn_sharer_enc`` is combinational. The pipeline uses two copies: one in D4
for the issued operation, fed with the hit way's corrected sharer word, and
one in D6 for the back-invalidation of a victim, fed with the victim's sharer
word registered at the end of D5. The encoder computes the next sharer word,
the snoop dispatch, the memory read dispatch and the disposition of the home
action tables in the protocol chapter, for pointer, counted and unknown
entries.

The sharer word (``dir_shr_t``) is read according to its mode. A mode code
that is not defined reads as unknown.

.. list-table::
   :header-rows: 1

   * - Mode
     - ``state``
     - ``count``
     - ``ptr``
   * - ``MODE_POINTER``
     - ``DST_S``, or ``DST_EM`` or ``DST_O`` with the owner in ``ptr[0]``
     - Number of valid pointers, 1 to 4 (a value above 4 reads as 4)
     - ``ptr[0]`` to ``ptr[count-1]`` name every holder. Unused pointers are
       written as zero.
   * - ``MODE_COUNTED``
     - ``DST_S`` (no owner) or ``DST_O`` with the owner in ``ptr[0]``
     - Sharers other than the owner, less one (0 to 63 for 1 to 64 sharers)
     - Only ``ptr[0]`` is meaningful, and only with an owner. Every other
       pointer is written as zero.
   * - ``MODE_UNKNOWN``
     - Not trusted
     - Not trusted
     - Not trusted

The fifth holder of a pointer entry makes it counted. The new count is four
for a ``DST_S`` entry (five sharers) and three for a ``DST_O`` entry (the
owner and four sharers). A ReadShared of a counted entry raises the count,
which saturates at 63. An Evict from a counted sharer lowers the count, and
the entry stays counted while one sharer or more remains, even when four or
fewer are left. The Evict of the last counted sharer (count zero) leaves a
pointer entry holding the owner alone, in ``DST_O``, or invalidates an entry
without an owner. An Evict or WriteBack from the owner of a counted entry
changes the state to ``DST_S`` and leaves the count unchanged. A ReadUnique,
or a ReadShared of an unknown entry, writes a pointer entry in ``DST_EM`` with
the requester as its owner.

Cases outside the protocol are served as follows. A WriteBack from a core
that is not the owner of a counted entry is pulled and changes nothing,
because the data may be the only copy. A ReadShared from the owner of a
counted entry is served as from a new reader after the owner's removal (the
entry becomes ``DST_S``, the count rises by one and memory is read), as the
pointer-mode table states for a listed requester. A counted entry in
``DST_EM`` is treated as ``DST_O``, except that a forward from it records
``GRANT_E``.

A miss in a set that holds an unknown-tag marker is presented to the encoder
as a hit on an unknown entry, as described under Directory errors, so it is
served with a full-ack broadcast and a WriteBack that misses there is answered
``ANS_WB_PULL``. The encoder's ``unknown_tag`` input carries the same flag.

Atomics and I/O operations are encoded as the protocol chapter's tables give.
An atomic and an I/O write of a listed entry write it invalid, and an I/O read
writes only an unknown entry, which it heals to invalid. ``need_slot`` means
that the operation uses a write data buffer slot: every atomic (for its new
bytes), an I/O read that copies from an owner or broadcasts, and an I/O write
whose owner data is recalled or whose entry is unknown. An I/O write brings
its own slot in ``dir_issue_t.slot`` (``slot_valid`` set), so the pipeline
uses that slot and takes none from the offer. Every other slot user takes the
offered slot in D6 and is replayed in D5 when ``mem_dir_wdb_avail`` is low for its
class (``issue.cls``). The memory read dispatch carries ``dest``
(``RD_DEST_AMO`` for an atomic, ``RD_DEST_IO`` for an I/O read) and, for an
I/O read, the bridge's operation number in ``io_tag``. An I/O operation
carries that number in the ``req_core`` field of its issue.

Expected acks
~~~~~~~~~~~~~

``acks`` counts the named snoops of the pass (SnpFwdShared, SnpFwdUnique,
SnpToHome and every SnpInv) and, for a counted broadcast, the counted sharers
(``count + 1``). A counted ReadUnique from one of the sharers needs no
correction, because that requester acks its own broadcast. A full-ack
broadcast adds nothing here, and an unknown entry gets no named snoop, so its
``acks`` is zero. Snoop issue reports the population of the mask when it sends
the broadcast, and the tracker adds it.

.. list-table::
   :header-rows: 1

   * - Entry
     - ``acks``
   * - Pointer
     - Named snoops (at most four)
   * - Counted, with a named snoop to the owner
     - ``count + 2``
   * - Counted, no named snoop
     - ``count + 1``
   * - Unknown
     - 0

The acks are formed by one 7-bit add of the count (or of the number of named
invalidations in pointer mode) and a 2-bit term.

Victim choice
~~~~~~~~~~~~~

Victim choice takes an invalid way first, and otherwise the unlocked,
unretired way with the fewest holders, ties broken round-robin. A marker
counts as retired. The retired mask is registered in D3 so that the control
register does not feed the compare-and-select tree, and D5 replays an
allocation whose way was retired in between, so a retired way still stops
allocating in the cycle after the register write. The weight of
each way is formed in D3 from its corrected sharer word and registered for the
compare-and-select tree in D4.

.. list-table::
   :header-rows: 1

   * - Mode
     - Weight
   * - Pointer
     - ``count``
   * - Counted
     - ``count + 1``, plus one with an owner
   * - Unknown
     - 64

D4 holds the 16-way hit select, the encoder and, in parallel, the victim's
16-way compare-and-select, and every result is registered for D5. The
encoder's arithmetic is one 7-bit add for the acks and a 6-bit increment and
decrement of the count, with no population count wider than the four
pointers. The round-robin start is advanced by the allocation in D5, so an
operation in D4 chooses with the start from before the allocation of the
operation ahead of it. The victim's encoder runs in D6 from registers, so the
stage timing and the idle latency of eight cycles are those of pointer mode.

Dispositions, ``lhn_dir_pipe`` to ``lhn_tracker``
-------------------------------------------------

``dir_trk_disp_valid_d6`` is asserted in D6 for every issued operation. The
disposition (``dir_trk_disp_d6``) says whether the operation became active,
was chained or is to be replayed. For an active operation it carries the set
and way, the number of snoop acks expected, whether a memory read was
dispatched (the memory interface then reports the data sent), whether snoop or
write-back data is to be captured into the write data buffer slot ``slot``,
the answer the tracker must send (``ans_e``), the granted state,
``comp_follows`` and the broadcast fields below. They are zero for an
operation that is chained or replayed.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``bcast``
     - ``BC_COUNTED`` for a ReadUnique or back-invalidation of a counted
       entry, ``BC_FULL`` for a ReadShared, ReadUnique or back-invalidation of
       an unknown entry, ``BC_NONE`` otherwise.
   * - ``mem_defer``
     - The tracker issues the memory read itself (see Deferred memory read).
       Set for a counted ReadUnique of a ``DST_S`` entry and for a ReadShared
       or ReadUnique of an unknown entry. ``mem_read`` is then clear, and
       ``state`` and ``comp_follows`` give the read's grant.
   * - ``owner_valid``, ``owner``
     - The owner of a counted entry that is sent a counted broadcast. Zero for
       every other pass.
   * - ``inv_valid``, ``inv_core``
     - Bit ``i`` of ``inv_valid`` is set when the core in pointer ``i`` is
       removed by SnpInv, SnpFwdUnique or SnpToHome in this pass, and
       ``inv_core[i]`` then holds that core (otherwise zero). In counted mode
       only bit 0 (the owner) can be set. SnpFwdShared keeps the owner and
       sets no bit.
   * - ``data_capture``, ``slot``
     - Also set for every full-ack broadcast, which can return dirty data.

A ReadShared or ReadUnique of an unknown entry has ``ANS_NONE``, ``GRANT_E``
or ``GRANT_M`` and ``mem_defer``. A counted ReadUnique of a ``DST_S`` entry
has ``ANS_NONE``, ``GRANT_M`` and ``mem_defer``. With the requester as owner
it has ``ANS_GRANT`` and ``GRANT_M``, and with another owner it has
``ANS_COMP`` and ``comp_follows``, with SnpFwdUnique to that owner.

In the snoop dispatch (``dir_snp_disp_d6``) ``bcast`` repeats the
disposition's broadcast form, and ``inv_mask`` is zero whenever a broadcast is
sent. ``bcast_excl_valid`` and ``bcast_excl`` name the owner of a counted
entry, which the counted broadcast leaves out of the domain mask. A full-ack
broadcast excludes no core and is never combined with a named snoop. ``slot``
is the capture slot when ``data_capture`` is set.

``req_kind``, ``req_core`` and ``req_txn`` of the dispatch are set from the
operation alone.

.. list-table:: Requester fields of the snoop dispatch
   :header-rows: 1

   * - Operation
     - ``req_kind``
     - ``req_core``
     - ``req_txn``
   * - ReadShared, ReadUnique, atomic
     - ``SREQ_CORE``
     - ``req_core`` of the issue
     - ``req_txn`` of the issue
   * - I/O read, I/O write
     - ``SREQ_IO``
     - ``req_core`` of the issue (the bridge's operation number)
     - 0
   * - ``OP_BACK_INV``, and a sweep or scan that reaches the encoder as one
     - ``SREQ_HOME``
     - 0
     - 0

A victim that needs back-invalidation is claimed with ``dir_trk_bi_claim_d5``
and ``dir_trk_bi_line_d5`` in D5, using the tracker whose home tag
``trk_dir_bi_htag`` names. The tracker unit keeps that eviction-class tracker
reserved ahead of time, and back-invalidations, this one counted, never take
the last ``EvictKeepFromBi`` (4) trackers of the eviction quota. In D6
``dir_trk_bi_valid_d6`` and ``dir_trk_bi_d6`` give its disposition, with the
fields above, and ``dir_bi_valid_d6`` with ``dir_bi_snp_d6`` give its snoops to
the back-invalidation engine. A counted victim gets SnpToHome to its owner, if
any, with a capture slot and a counted broadcast that excludes the owner. An
unknown victim gets a full-ack broadcast with a capture slot. ``mem_defer`` is
never set for a back-invalidation.

Tracker completion
------------------

A disposition, normal or back-invalidation, loads ``acks``, ``bcast``,
``owner``, ``inv_core`` and ``mem_defer`` into the tracker. A tracker that
dispatched a broadcast treats its acks as outstanding until
``snp_trk_bcast_valid`` names its home tag, and then adds
``snp_trk_bcast_acks``. In one cycle the count can take one ack, one claim
that lowers it and one D4 resolution that lowers it, besides the broadcast
addition. The count is modulo ``2**AckW`` (``AckW`` is 7) and is checked never
to fall below zero.

A tracker sends its answer (``ans_e``) on the response-out path once its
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
     - When its broadcast, if any, has been sent and every expected ack has
       arrived.
   * - ``ANS_COMP``
     - As ``ANS_GRANT``. Used when ``comp_follows`` was set in forwarded or
       memory data.
   * - ``ANS_NONE``
     - Nothing is sent. The requester's data comes from memory, either by the
       D5 read or by the deferred read.

A tracker is finished when all of the following hold:

* its answer has been sent;
* its broadcast, if any, has been sent and every expected ack has arrived;
* every ack with ``evict_pending`` from one of its ``inv_core`` cores is
  matched by that core's notice (see Awaited notices);
* the memory interface has reported its read data sent, for a D5 read or a
  deferred read;
* any captured or pulled data has both beats in the write data buffer and has
  been handed to the memory interface as a write.

A finished tracker releases or moves its line lock as described under Line
lock.

Deferred memory read
~~~~~~~~~~~~~~~~~~~~

A tracker whose disposition set ``mem_defer`` offers its read on
``trk_mem_rd`` once its broadcast has been sent, every ack is in, every
awaited notice has arrived, and its captured data, if any, has been taken by
the memory interface as a write (a pulled WriteBack first fills both beats).
Reads are offered one per cycle, round robin. The tracker then waits for
``mem_trk_sent_valid`` as for any read. The read waits for the requester's
own ack to a counted broadcast and for dirty data on its way to memory, which
is why it cannot be issued from D5.

Home tags
---------

The home tag ``htag`` is ``{gen, trk}``. Every tracker has a generation bit
that toggles on each allocation. Snoops, read data, Comp and Grant carry the
tag, and cores return it in snoop acks, CompAck and snoop data. A completion
entry keeps the tag of the tracker it took over. A CompAck or a delivery
report is matched to the tracker with that number and generation if it has
not yet handed off, and otherwise to the completion entry holding the tag. A
tracker is not allocated while a completion entry holds the tag it would
receive.

Notices during a transaction
----------------------------

The tracker unit (``lhn_trk_notice`` with ``lhn_trk_state`` and
``lhn_trk_lock``) resolves a notice for a line whose head can take it
without giving the notice a tracker of its own where possible, either from the
eviction queue or when the notice reaches D5 with a tracker. Only a head that
is active and not finished takes notices. A completion entry never does.

Awaited notices
~~~~~~~~~~~~~~~

Each tracker keeps two bits for each of its four ``inv_core`` entries. The
first is set by an ack with ``evict_pending`` from that core, the second when
that core's notice arrives. A tracker does not finish while any entry has the
first bit without the second. An ack with ``evict_pending`` from a core that
no named snoop of the tracker removed (an owner forwarding for a ReadShared)
sets no bit, because that notice later runs on its own.

A notice from an ``inv_core`` core is answered by the head only after the
core's ``evict_pending`` ack is in. An earlier answer would free an eviction
buffer that the named snoop still needs. Until then a queued notice stays in
the queue. A tracked notice that reaches D5 first is taken by the head and
counts as arrived, but it is parked on its own tracker, which answers
``RSPO_EVICT_ACK`` or ``RSPO_WB_DONE`` with the head's home tag once the ack
from that core to the head's tag is in.

A tracked notice that reaches D5 while the head of its line is a tracker that
has been issued or woken but is not yet active is not chained behind it,
because the head could not judge it. It is replayed without the lock and
issues again once no operation of its set is ahead, by which time the head is
active and takes it by the rules below. A notice behind a finished head or a
completion entry is chained as before. An ``evict_pending`` ack also searches,
one cycle later, the trackers waiting on the head's line for a notice from
the acking core, and a match counts as arrived.

Resolution
~~~~~~~~~~

A head takes a notice from core C (requester R, owner O) by the first matching
row:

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

Any other notice is left to wait, in the queue or on the chain.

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
     - The line is compared with all 64 eviction queue entries. An entry taken
       for issue in this cycle, or held in the claim register, is masked. The
       rules above are applied per entry and the lowest matching core is
       registered in the claim register.
   * - Claim
     - The claim is offered until ``ing_trk_claim_ready``. The head's effect is
       applied in the cycle it is taken.

While a claim is held, the tracker unit does not take that core's notice for
issue. A head whose line is in the compare stage or the claim register, or
whose tracker is named by a notice in D5, cannot finish in that cycle. A
finished tracker leaves the arbiter, so the scan serves only the trackers that
can still take notices.

A notice issued with a tracker is resolved at D5. In D4 the unit reads the
head of the line from the corrected search vector and muxes its absorb state
into registers, together with the verdict for the notice's core. In D5 the
verdict is used only if that head is neither releasing nor moving to a
completion entry at this edge. ``trk_dir_lock_held_d5`` is unchanged, so the
pipeline treats the notice as chained. The tracker unit instead records the
notice's tracker as a solo tracker (no lock entry, its release wakes nobody),
which sends the answer with the head's home tag and slot and then frees. An
``evict_pending`` ack counts for D5 only if it was registered before the
notice entered D4.

Claimed notices need no tracker, so an eviction class full of counted
back-invalidations waiting for crossing notices still receives them.

Class usage and core activity
-----------------------------

The tracker unit reads ``ctrl_trk_quota`` in every cycle. A quota written in
cycle w applies to allocations from cycle w+1, and nothing is aborted, so a
class above a lowered quota allocates nothing until its usage has fallen below
the new quota. The I/O class has its own usage count and reserve in the same
accounting.

A class may allocate while its usage is below its quota and the free trackers
exceed the reserves still owed to the other two classes. The second half of
this check is registered in ``lhn_trk_pool``, so only the compare with the
quota is left in the issue cycle. The allocation of the cycle is known late,
so the registered value is worked out for no allocation and for one of each
class, and the allocation selects one of the four. The releases of the cycle
are left out, because the class of a released tracker is known too late for
the sums. A freed tracker therefore counts in the checks one cycle after it
has left the usage counts, which can delay an allocation by one cycle but
never lets a class past its quota or a reserve.

``trk_ing_core_free`` is the smaller of the core quota's room (zero at or
above the quota) and the pool's room after the other classes' reserves. It is
registered in the same way, with the quota of the cycle before, so it follows
a release and a quota write one cycle late and reads zero in the first cycle
after reset. This can cost a new request one retry, or, in the cycle after a
lowered quota, let one new request take a tracker ahead of a buffered resend.
The allocator's own compare with the quota is not delayed.

``trk_ctrl_usage`` gives the usage counters of the three classes, from flops.

``trk_ctrl_core_busy`` is a flop that is set in cycle t+1 when the core named
by ``ctrl_query_core`` in cycle t is the requester of a core-class tracker
that is valid or being written in cycle t, or of a completion entry whose
CompAck or broadcast delivery report has not arrived. A shadow keeps one entry
per home tag (generation and tracker), filled when the tracker moves into a
completion entry, because the completion entries themselves do not keep the
requester. The shadow entry is dropped when both messages are in, and the lock
unit frees the completion entry a few cycles later. The line stays locked
until then.

Ingress
-------

``lhn_ingress`` holds the core queue (``CoreQueueDepth``, 16), the
presentation register and a two-entry response queue. It contains three units.
``lhn_ing_notice`` holds the eviction queue (``EvictQueueDepth``, 64, one entry
per core), the notice offer, an answer queue of four entries for claimed
notices and the EVICT link credits. ``lhn_ing_grant_buf`` holds the
granted-request buffer (``GrantBufDepth``, 16, set by its ``Depth``
parameter). ``lhn_ing_retry`` holds the retry list, the pending, outstanding
and void grants of every core, the promised count and the core activity that
the leave sequence reads. The ingress returns
the initial link credits of both request classes, one per class per cycle,
after ``dir_ing_init_done`` rises.

Eviction queue
~~~~~~~~~~~~~~

A core has at most one notice outstanding, so the eviction queue has one entry
per core, indexed by the notice's ``src``. An arriving Evict or WriteBack is
written into its core's entry, which holds the line address and whether the
notice is a WriteBack. The queue never refuses a notice. A notice that arrives
for a core whose entry is still in use breaks the one-notice rule and is
flagged by the checker.

An entry is open from the cycle after its notice arrives until it is claimed
or taken. Open entries are exported to the tracker unit from flops
(``ing_trk_evq_valid``, ``ing_trk_evq_line``, ``ing_trk_evq_wb``), and
``ing_trk_evq_valid`` drops in the cycle after the entry is claimed or taken.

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

An owed EVICT credit is returned on ``hn_mesh_req_credit[1]`` at one per
cycle. At most two entries free in one cycle, and an owed counter keeps the
rest.

One open entry at a time is offered for issue with a tracker of its own on
``ing_trk_evict_valid`` and ``ing_trk_evict_req``. The offer is a register. It
holds until the entry is taken or claimed, and is then reloaded at the same
edge with the next open entry in round-robin order: after core k, the lowest
open core above k, else the lowest open core. The entry claimed or taken in
that cycle is not a candidate, and a notice arriving in that cycle is, so a
notice arriving at an idle offer is offered in the next cycle. Because the
take arrives late in the cycle from the tracker unit's allocation, the next
offer and the round-robin pointer are computed both as if the offer stays and
as if it is taken, and the take selects one of the two results. Both picks use
``lhn_rr_pick``, the round-robin pick and mask update that ``lhn_rr_arb`` also
uses around its mask register. The offered
request has ``op`` (``REQ_EVICT`` or ``REQ_WRITEBACK``), ``src`` and ``addr``
(line offset zero), and every other field zero. The tracker unit may claim the
offered entry, and must then not take it in the same cycle. The offer is
withdrawn in the cycle after such a claim.

Claims and answers
~~~~~~~~~~~~~~~~~~

A claim (``notice_claim_t``) names the entry's core, the answer, a home tag
and a write data buffer slot. It is held unchanged until taken.
``ing_trk_claim_ready`` is a flop output, asserted while the answer queue has
room. A claim must name an open entry, and its answer must fit the notice:
``ANS_EVICT_ACK`` for an Evict, ``ANS_WB_PULL`` or ``ANS_WB_DONE`` for a
WriteBack. The answer leaves on the ingress response path with ``op`` from the
claim's answer, ``dst`` the claim's core, ``line`` from the entry, ``htag``
and ``slot`` from the claim, ``txn`` 0 and ``state`` ``GRANT_S``.

The response queue takes one push per cycle from two requesters: the head of
the answer queue, and the core side (``RSPO_CREDIT_GRANT`` ahead of the
``RSPO_RETRY`` or ``RSPO_ERROR`` of the core queue head). While both have a
response to push they alternate, so a claimed answer enters the response queue
after at most four core responses.

Core requests
~~~~~~~~~~~~~

``ing_trk_core_valid`` presents one core request, a granted resend from the
granted-request buffer ahead of the head of the core queue.
``trk_ing_core_ready`` is asserted in the cycle the tracker unit allocates a
tracker for it and issues it. ``ing_trk_core_req`` is a register, and
``ing_trk_core_valid`` is a few gates on registers (see Presentation register
below). A granted resend (``granted`` set) goes straight
into the granted-request buffer when it arrives, and its link credit is
returned at once. A stale resend goes to the core queue instead (see Domain
leave). A new request at the core queue head is presented when no
buffered resend can be presented or is waiting to be refused (see Domain
leave), ``trk_ing_core_free`` exceeds the number
of buffered resends and its set is not blocked (see below). It is answered
with ``RSPO_RETRY``, and its requester is placed on the retry list, when the
free trackers do not exceed the buffered resends or when its set is blocked.
``RSPO_CREDIT_GRANT`` goes to the next core on the retry list while the grants
not yet issued to a tracker are fewer than ``GrantBufDepth``, so every resend
finds a buffer entry. The retry list holds each waiting core
once, with a count of its retried requests, and a core that still has retried
requests after a grant goes back to the tail.

A head that cannot be presented leaves the core queue only when its
``RSPO_RETRY`` or ``RSPO_ERROR`` enters the response queue. Grants, and errors
for refused resends in the buffer, go ahead of it. While the mesh holds back
response credits the response queue stays full, and the head and every
request behind it wait. This is the only case in which a new request that
cannot get a tracker stays at the head.

An AMO is checked at the core queue head. One whose ``addr`` is not a multiple
of its size, or whose ``amo_op`` is above ``AMO_CAS``, is answered with
``RSPO_ERROR`` and leaves the queue without a tracker, a retry or a grant. A
legal AMO is presented, retried and granted exactly as a ReadShared or
ReadUnique is, within the same core-class headroom. The tracker unit passes the
presented flit to the atomic unit in the allocation cycle
(``trk_amo_alloc_req``), so every presented AMO carries its operands.

Each granted-request buffer entry therefore keeps the whole request flit, the
operands of an AMO included (``amo_op``, ``amo_size``, the line offset,
``amo_data`` and ``amo_compare``). The 16 entries of 195 bits are 3,120 bits
of flops, below the size at which an array goes into a RAM wrapper. The
presented entry is selected with its one-hot pick and an AND-OR over the
entries, so the pick path does not grow with the entry width. A granted AMO
resend that fails the check does not enter the buffer. It enters the core
queue instead and is answered with ``RSPO_ERROR`` at the head, which retires
its grant as for a refused core. A well-behaved core never sends one, because
only a legal AMO is retried.

Presentation register
~~~~~~~~~~~~~~~~~~~~~

The tracker unit chooses among its sources, allocates a tracker and writes the
new transaction's state in the cycle a request is presented, so the presented
request must come from registers. The ingress therefore works out one cycle
ahead what it will present and loads it into ``present_q`` at the edge at
which it becomes current. An arrival reaches the register at the same edge at
which it would reach the head of a queue, so an idle request is still
presented in the cycle after it arrives.

The next value depends on whether the tracker unit takes the current request,
which is known late in the cycle. Every candidate is prepared both ways and the
take only selects between them.

.. list-table::
   :header-rows: 1

   * - Cycle's outcome
     - Next presented request
   * - Nothing taken
     - The buffer's next head if it has one, else the core queue head, or the
       request behind it when the head is answered in this cycle
   * - Buffered resend taken
     - The buffer's next head after removing the taken resend, else the core
       queue head as above
   * - Core queue head taken
     - The buffer's next head, else the request behind the head

The core queue is a head register in front of a fifo of
``CoreQueueDepth`` - 1 entries. The head register is loaded from the fifo, or
from the link when the fifo is empty, so the request behind the head is always
at hand in the fifo's output or on the link. The granted-request buffer
registers its head and the head's flags in the same way. It picks its next head
from the entries and the arrival in their present order, both with and without
the entry that leaves, so the issue selects between two one-hot picks while the
entries close up in parallel.

A register ``head_open_q`` holds, for the next head of the core queue, whether
it is a legal read or AMO, not stale and not of the set that the tracker unit
blocks. ``ing_trk_core_valid`` is the buffer's valid head, or ``head_open_q``
when the buffer has no head and ``trk_ing_core_free`` exceeds the buffered
resends. The headroom compare uses two registers and is made in the cycle
itself, because the free count depends on the allocation of the cycle before.

A refusal holds from the cycle in which the core's bit of ``ctrl_ing_refuse``
rises, and that cycle's value is not known when ``present_q`` is loaded. The
presented core is therefore kept one-hot in ``present_core_q`` beside the
request, and ``ing_trk_core_valid`` is held low while
``present_core_q & ctrl_ing_refuse`` is not zero. Both operands are flops, so
the late part of the check is one AND-OR over the cores. Refusals are left out
of ``head_open_q``, so a join also takes effect at the head in its own cycle.
The buffer's per-entry refusal selects read ``refuse_seen_q``, a copy of
``ctrl_ing_refuse`` one cycle late, which keeps sixteen loads per core off the
net that the presentation check reads. Its refused flags therefore follow a
refusal two cycles late, and until then the same check holds back a buffered
resend of the core. The presentation is the same, cycle for cycle, as a pick
from the two heads with the refusals of the cycle itself. Answers to the core
queue head use the refusal of the cycle itself as well, so a head is either
presented or answered, never both.

The tracker unit takes only a presented request, and while the buffer has a
head nothing else can be presented. The take logic (the buffer's issue, the
core queue pop and the select of the next ``present_q``) therefore reads
``trk_ing_core_ready`` and the buffer's head flag, and ``ing_trk_core_valid``
drives only the port.

Blocked sets
~~~~~~~~~~~~

While a staged re-issue of the tracker unit waits for operations of its set
to leave the pipeline, the tracker unit holds back new requests of that set
and names it on ``trk_ing_blocked_set_valid`` and ``trk_ing_blocked_set``. The
granted-request buffer keeps its resends oldest first and presents the oldest
one whose set was not blocked in the previous cycle, so a resend of the
blocked set does not hold up resends of other sets. An entry that issues is
removed and the younger entries close up behind it.

A staged re-issue waits only for operations that hold its set in D1 to D5.
The tracker unit does not see the replay flag of D1, so it counts an issued
operation as a holder unless an operation of the same set that it counted is
in D2 to D5. A replay for the posted write or the bank port is not known to
it either. A wrong guess costs the re-issue one replay.

Each buffered resend carries a flag registered from the blocked set, which
keeps the set compare out of the tracker unit's issue cycle. In the first
cycle of a block the ingress can therefore still present a resend of the
newly blocked set, and the tracker unit must refuse it. When every buffered
resend is blocked, the core queue head is presented as described above, so new
requests of other sets issue while resends of the blocked set wait. A new
request needs more free trackers than there are buffered resends, so the
resends keep trackers of their own.

The core queue head is compared with the blocked set of the previous cycle,
held in a register, and the same compare is made one cycle ahead for
``head_open_q``. A new ReadShared or ReadUnique of that set is not
presented. It is answered with ``RSPO_RETRY`` and its core is placed on the
retry list as when no tracker is free, and the requests behind it
move up. Its resend later waits in the granted-request buffer until the set is
no longer blocked. Without this rule a head of the blocked set would hold every
new request behind it for the whole block. The tracker unit must still refuse
a head of its blocked set in the first cycle of a block. A head that waits
for the response path while its set is blocked can be presented once the block
ends. A legal AMO of the blocked set is retried in the same way, and a
misaligned or undefined AMO is answered with ``RSPO_ERROR`` whatever its set.

A staged re-issue goes as soon as no operation of its set is between D1 and
D4, and no new operation of its set can enter meanwhile, so a resend waits for
its set for a bounded time.

Domain leave
~~~~~~~~~~~~

``ctrl_ing_refuse`` names the cores being taken out of the domain. A
core-class request of a refused core is answered with ``RSPO_ERROR`` and has
no effect.

.. list-table::
   :header-rows: 1

   * - Request
     - Refusal
   * - At the core queue head
     - From the cycle the core's bit is set. A refused head is never presented
       or retried.
   * - In the granted-request buffer
     - Never presented from the cycle the bit is set. From two cycles
       after, the oldest refused resend is picked even when its set is blocked
       and answered on the response path, and its grant is retired. No request
       is presented from the buffer or the core queue while a resend of a
       refused core is the buffer's head.
   * - Resend arriving for a grant already sent
     - Enters the core queue marked stale, and is answered at the head. Its
       grant was cancelled when the refusal started, so it takes no buffer
       entry and retires no grant.
   * - Grant sent, resend not yet arrived
     - Cancelled in the cycle after the bit is set. It no longer counts as
       busy from the cycle the bit is set, and moves to a per-core void count
       (``void_q``).
   * - Retried, not yet granted
     - Dropped in the cycle after the bit is set. The core's entry on the retry
       list is passed over without a grant when it reaches the head. A core
       retried again before that keeps its place in the list.

Eviction notices of a refused core are accepted and answered as before. The
grant accounting counts a retired grant as an issued one, so the grant window
stays exact. A cancelled grant leaves the promised count (``promised_q``) when
its core's void count is decremented. One void grant leaves per cycle, taken
from the lowest-numbered core with a void count, so all of them have left
within ``GrantBufDepth`` cycles and the refusal needs no sum over the cores.

A granted request is stale when its core is refused in its arrival cycle or
has no grant outstanding (``granted_q`` zero). The core queue keeps a stale
flag beside each entry. A stale head is answered with ``RSPO_ERROR`` whatever
the refusal state at that time, also after a join. Its link credit is returned
when it leaves the core queue, as for any request there.

Per-core counts of the requests held in the core queue and the granted-request
buffer, of the retried requests not yet granted and, for a core that is not
refused, of the grants whose resend has not arrived give
``ing_ctrl_core_busy``. It is a flop, and in cycle t+1 it
describes the core named by ``ctrl_query_core`` in cycle t as the counts stood
at the start of cycle t. ``trk_ctrl_core_busy`` has the same timing, so a
request that moves from the ingress to a tracker is seen by one or the other in
every cycle. After ``ctrl_ing_refuse`` rises in cycle r, both reports are
final for the core from cycle r+2.

Snoop issue
-----------

``lhn_snoop_issue`` takes the pipeline's dispatch and the back-invalidation
engine's dispatch. A dispatch becomes at most two flits. The named snoop
(``fwd_valid``, SnpFwdShared, SnpFwdUnique or SnpToHome) always goes first, as
a unicast. The second flit is the invalidation part. When ``bcast`` is
``BC_NONE`` it is one ``SNP_INV`` to ``inv_mask`` (multicast form for more than
one core). When ``bcast`` is ``BC_COUNTED`` or ``BC_FULL`` it is one
``SNP_BCAST_COUNTED`` or ``SNP_BCAST_FULL`` flit in the ``DEST_BROADCAST``
form, and ``inv_mask`` is not used.

.. list-table:: Fields of a broadcast flit
   :header-rows: 1

   * - Field
     - Value
   * - ``dest``
     - ``ctrl_snp_domain_mask`` in the cycle the flit is registered, with bit
       ``bcast_excl`` cleared when ``bcast_excl_valid`` is set
   * - ``bslot``
     - A free broadcast slot, taken in the same cycle
   * - ``line``, ``htag``, ``req_kind``, ``req_core``, ``req_txn``,
       ``comp_follows``, ``slot``
     - Copied from the dispatch

Pipeline dispatches wait in order in a dispatch queue of 16 entries.
``snp_trk_ready`` is asserted while the queue has room for ``PipeSlack`` (7)
more dispatches, and the trackers may issue in every cycle in which it is
asserted. An operation issued in D0 (``IssueStage``) pushes its dispatch in D6
(``DispatchStage``), and the push appears in the registered count one cycle
later (``CountLag``). The count that ready is taken from misses the operation
issued in the current cycle and those of the six cycles before it, so
``PipeSlack`` is ``DispatchStage - IssueStage + CountLag``. With no snoop
credit held, a run of issues from an empty queue fills it with exactly 16
dispatches, and issue then waits until an entry is freed. A dispatch
registered in D6 reaches the port in the next cycle when the queue is empty
and a credit (and, for a broadcast, a slot) is available. The broadcast of a
dispatch with a named snoop follows one cycle after it.

Broadcast slots
~~~~~~~~~~~~~~~

The unit owns ``NumBcastSlots`` (8) broadcast slots. A slot holds the home tag
and the destination mask of one broadcast. It is taken when the broadcast flit
is registered and is free again in the cycle after the delivery report. A
source whose next flit is a broadcast takes no part in arbitration while every
slot is held, so the other source can still send. A pipeline dispatch is never
refused for want of a slot. It waits in the dispatch queue, and a pipeline
dispatch behind it waits too, because the queue is in order. A dispatch whose
named snoop has gone out stays at the head of its source until its broadcast
has been sent. A broadcast flit is sent even when its mask is empty.

While ``ctrl_snp_bcast_hold`` is high no broadcast flit is registered. A
source whose next flit is a broadcast then stands aside exactly as it does
when every slot is held, so named snoops and invalidations of other dispatches
still go out. ``snp_ctrl_bcast_idle`` is high in a cycle in which no slot is
held and no broadcast flit is being registered. With the hold high, the flag
stays high from the first cycle in which the last slot is free. The flag is
combinational from the arbitration of its cycle and ends at the mask flops of
the control block.

``snp_trk_bcast_valid`` is asserted in the cycle after a broadcast flit is
presented at the port, with the dispatch's home tag. For ``SNP_BCAST_FULL``
``snp_trk_bcast_acks`` is the population of the flit's ``dest``, so the count
and the mask are taken from the same register. For ``SNP_BCAST_COUNTED`` it is
zero. The population is a six-level adder tree on the flit register. An ack to
the broadcast cannot reach the trackers before the report, because the
response path has an input register and the mesh takes at least one cycle.

When ``rsp_snp_bdone_valid`` names a slot, the slot is freed at the end of that
cycle and ``snp_trk_bdone_valid`` with the slot's home tag is asserted in the
next cycle.

Snoops in flight
~~~~~~~~~~~~~~~~

The unit counts, per core, the named snoops sent to it and not yet acked. A
named snoop is counted from the cycle after its flit is at the port, and it is
already shown in ``snp_ctrl_named_pending`` in the cycle its flit is at the
port. Acks to
broadcasts must not lower these counts, and the response flit does not say
which snoop an ack answers. The unit therefore records, per tracker, whether
its dispatch broadcast and which core got its named snoop, when the first flit
of the dispatch is sent. An ack is taken as answering a named snoop when its
tracker did not broadcast or when it comes from that named core. This relies
on every core of a broadcasting dispatch getting either the named snoop or the
broadcast, never both, which the exclusion of the named owner guarantees.

For the domain-exit sequencer the unit provides ``snp_ctrl_named_pending``
(bit ``c`` set from the cycle a named snoop to core ``c`` is at the port until
its ack is seen) and
``snp_ctrl_bcast_pending`` (bit ``c`` set while a broadcast whose mask
contains core ``c`` has not been reported delivered). A broadcast registered
in cycle ``t`` took the mask of cycle ``t`` and appears in
``snp_ctrl_bcast_pending`` from cycle ``t + 1``. A change of
``ctrl_snp_domain_mask`` that takes effect in cycle ``t + 1`` therefore leaves
every broadcast sent with the old mask visible in the pending vector from that
cycle on. Named snoops still in the dispatch queue are not yet counted.

.. list-table:: Timing of ``lhn_snoop_issue`` alone, slow corner, no wires (``make synth SYN_TOP=lhn_snoop_issue``)
   :header-rows: 1

   * - Path
     - Slack
   * - ``bi_snp_valid`` to ``snp_bi_ready``, the worst path of the unit
     - +409 ps
   * - Arbitration into ``snp_ctrl_bcast_idle``
     - +414 ps
   * - Ack sorting into the per-core counts
     - +473 ps
   * - Flop to flop, into the flit register
     - +672 ps

The unit has about 25,000 cells.

Directory errors
----------------

Every entry is two SECDED codewords, the tag word and the sharer word, with
the Hsiao code and the entry bit layout given for ``ECC_INJECT`` in the
registers chapter. In D3, ``lhn_dir_ecc`` decodes all 32 codewords of the row
read. A codeword with a single-bit error is corrected. A codeword with an uncorrectable error is
repaired in D3 as the table below gives, and the repaired row is registered
for D4, so hit select, victim choice and the encoder only ever see corrected
or repaired entries. The flags of each codeword (corrected, uncorrectable) and
its syndrome are registered with the row.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Codeword found uncorrectable
     - Entry written back
   * - Sharer word, tag word readable
     - The tag word as read (corrected if it had one error) and a sharer word
       of unknown mode (state, count and pointers zero) with fresh check bits.
       A valid entry is then served as unknown until its next access heals
       it. An invalid way becomes a marker, because it may have been one.
   * - Tag word, way held by a tracker or completion entry
     - The tag rebuilt from the held line, valid, with an unknown sharer word
       and fresh check bits in both codewords.
   * - Tag word, way not held
     - An unknown-tag marker: tag word all zero and an unknown sharer word
       with fresh check bits.

Every pass that becomes active writes its row if any codeword of the row was
corrected or repaired, even when the operation itself changes no entry (an
eviction notice from a core that is not listed, a miss that does not
allocate, a back-invalidation). The row written is the repaired row with the
operation's own entry re-encoded in its way, so a correction is written back
in the same pass that found it. A pass that is replayed or joins a wait chain
writes nothing and reports nothing, and the next pass of the set that becomes
active finds the same errors. Every codeword is therefore counted once.

Markers
~~~~~~~

A marker is an invalid way whose sharer word reads ``MODE_UNKNOWN``. It never
hits, because its tag is invalid, and it never allocates, because victim
choice treats it as retired. A set holds a marker when any way read clean or
corrected is a marker, or when the pass makes one. A miss in such a set is
encoded as a hit on an unknown entry, so a ReadShared or ReadUnique sends the
full-ack broadcast with data capture and reads memory after the acks, a
WriteBack is pulled and an eviction notice is answered without a change. A
miss that the encoder gives an entry to keep (ReadShared, ReadUnique) still
allocates a way, because no core holds the line after the full-ack broadcast.
A miss that the encoder leaves invalid (an I/O read, an I/O write or an
atomic) writes no way, so the marker and every other way stay as they were.
An entry is written only into the way that hit or the way allocated, because
the way select of a miss that allocates nothing is way 0.

``OP_MARK_CLEAR`` is one pass on the set carried in its line. When it becomes
active, every way that was read as a marker is written as an all-zero invalid
way and every other way is written as read, corrected. A marker made by the
clear pass itself from a new tag error is kept and logged. A clear of a set
with no marker and no error writes nothing.

Held lines
~~~~~~~~~~

The tag rebuild needs the line held in each way of the set. Beside the
locked-way mask, the line-lock unit forms in D1 the held-way mask and the tag
of the held line of each way (``trk_dir_held_ways_d2``,
``trk_dir_held_tags_d2``), from every lock entry of the set whose recorded way
is known to hold its line or to be invalid. That is the case when the pass
that recorded the way hit in it or allocated it, which the pipeline reports
with the lock result as ``dir_trk_way_line_d5``. A successor woken by a
release and a completion entry inherit the flag with the way. The mask
includes the operation's own tracker, unlike the locked-way mask, so an
operation that owns its lock hits its own rebuilt entry.

The held tag of a way is the OR of the tags of the entries that name it with
a known line, and it is exact because at most one entry of the set does. An
invalid way can be allocated while a lock entry still names it, so when a
disposition records a line in a way, every other lock entry of that set and
way loses its known line in the same edge (a second set compare of all 128
entries, against the D5 way record). Every other pass of the set is replayed
by the set hazard between D1 and D5, so the held tags seen in D1 still hold in
D5. The assertion ``a_held_way_holds_line`` checks in every test that a held
way read with a clean valid tag holds exactly the held line.

In D2 the 16 held tags are encoded, and D2 also compares them with the
operation's tag, so a hit on a rebuilt way costs no more logic in D3 than a
hit on a clean way. The held-tag search is a 128-entry AND-OR of 31 bits for
each of the 16 ways, in the same cycle and from the same set compare as the
locked-way mask.

Error report
~~~~~~~~~~~~

A pass that writes its row and found an error reports it to the control block
in the cycle after D5, from ``lhn_dir_ecc_log``. The counts are population counts of the 32 flags,
formed in D5 from registered flags. The log fields name the lowest way with an
uncorrectable codeword, the tag word before the sharer word of that way.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field of ``ecc_report_t``
     - Value
   * - ``corr``
     - Codewords corrected in the pass (0 to 32).
   * - ``uncorr``
     - Codewords found uncorrectable in the pass (0 to 32).
   * - ``log_valid``
     - ``uncorr`` is not zero, so the remaining fields hold an error.
   * - ``set``, ``way``, ``word``
     - Set of the pass, lowest way with an uncorrectable codeword, and
       ``ECC_WORD_TAG`` if that way's tag word is uncorrectable, otherwise
       ``ECC_WORD_SHR``.
   * - ``marker``
     - The logged way was written as a marker. It is 0 for a rebuilt tag and
       for a sharer word error in a valid entry. It is 1 for a sharer word
       error in an invalid way, which is also left as a marker.
   * - ``syndrome``
     - Check bits recomputed from the stored data, XORed with the stored check
       bits, of the logged codeword.

Injection
~~~~~~~~~

While ``ctrl_dir_inject_valid`` is high, the next row posted in D5 is changed:
the chosen entry bits of the chosen way are inverted after the check bits of
the new entry have been computed and the other ways selected.
``dir_ctrl_inject_done`` is high in exactly that cycle, and the control block
lowers ``ctrl_dir_inject_valid`` at its end, so one arm changes one row. Rows
of the directory clear after reset never pass through D5 and are never
changed. A bit number of 80 or more selects no bit. The row written by an
injection is the only row that may carry a codeword that is not clean.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 32

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``trk_dir_held_ways_d2``
     - trackers
     - directory pipeline
     - ``DirWays``
     - Ways of the D2 operation's set that hold a locked line, from a flop.
   * - ``trk_dir_held_tags_d2``
     - trackers
     - directory pipeline
     - ``DirWays`` x ``TagW``
     - Tag of the line held in each of those ways, from a flop.
   * - ``dir_trk_way_line_d5``
     - directory pipeline
     - trackers
     - 1
     - With the D5 lock result: its way holds the operation's line, or is
       invalid, after the pass.
   * - ``dir_ctrl_ecc_valid``, ``dir_ctrl_ecc``
     - directory pipeline
     - control
     - 1, ``ecc_report_t``
     - Error report of the pass in D5, from flops one cycle after D5.
   * - ``ctrl_dir_inject_valid``, ``ctrl_dir_inject``
     - control
     - directory pipeline
     - 1, ``ecc_inject_t``
     - ``ECC_INJECT.ARM`` and its fields, used combinationally in D5.
   * - ``dir_ctrl_inject_done``
     - directory pipeline
     - control
     - 1
     - The row posted in this cycle was changed.

Timing
~~~~~~

D3 keeps its work of one decode and one tag compare per way. The repair is a
three-way select per codeword, driven by the uncorrectable flags, and runs
beside the tag compare, whose 31-bit compare after the correction is the
longer path. The flags, syndromes and the repaired row are registered for D4.
D4 adds a 16-bit OR (any error), a priority select of the logged way, one OR
gate on the mode bits in front of the encoder for a miss in a marked set, and
a select of the allocation for that case. Hit select, victim choice, walk pass
choice and the encoder end in the D5 registers, so the lock result, the
resource replays, the claims and the way record in D5 are a few gates from
flops. The row register for D5 is loaded for every lookup that is not a hazard
replay, so its 1280 enables load no D4 choice. The population counts of the
report are in D5, beside the row build, and are registered before they leave
the unit.

``lhn_dir_pipe`` alone was synthesized with ``syn/synth.sh lhn_dir_pipe`` at
the slow corner under the block's constraints, so a path to an output port
carries the 375 ps output delay and ends where the tracker's logic would
continue it, and a path from an input port starts 375 ps into the cycle. The
line-lock unit with its held-tag search was not synthesized.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Worst path
   * - Area, the 40 macros included
     - 124,684 square micrometres
     -
   * - Worst slack, register to register
     - 232.5 ps
     - ``locked_d4`` through the victim choice and the victim row select to
       ``victim_shr_d5``
   * - Worst slack, input to register
     - 605.2 ps
     - ``mem_dir_wdb_avail`` through the disposition to the posted row of a
       bank
   * - Worst slack, register to output
     - 801.3 ps
     - ``pass_d5`` to ``dir_ctrl_inject_done``
   * - Worst slack, input to output
     - 606.6 ps
     - ``mem_dir_wdb_avail`` to ``dir_ctrl_inject_done``

With the lock result in D4, before the D4 register was added, the same run
gave -215.1 ps from register to register (``occupied_d4`` to
``dir_bi_walk_left_d5``), -469.0 ps from register to ``dir_trk_bi_claim_d4``
and -491.0 ps from ``ctrl_dir_retired_ways`` to the D5 registers.

The units of the directory pipeline and of the ingress were synthesized alone
in the same way with ``make synth SYN_TOP=<unit>``. A port of
``lhn_dir_resolve`` is a D4 flop of ``lhn_dir_lookup`` or a D5 flop of its own
in the connected pipeline, so its input and output budgets of 375 ps are far
above what the pipeline spends there. Its failing paths alone (-123.3 ps from
``marker_d4`` to ``victim_shr_d5``, -15.4 ps from ``hit_d4`` to ``entry_d4``)
are register to register paths inside ``lhn_dir_pipe``, where the worst slack
is 244.5 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (square micrometres)
     - Worst slack (ps)
   * - ``lhn_dir_lookup``
     - 46,110
     - 4,017
     - 5,583
     - 585.9 (968.6 between registers)
   * - ``lhn_dir_resolve``
     - 6,120
     - 394
     - 708
     - -123.3 (158.5 between registers)
   * - ``lhn_dir_pipe``, 40 macros included
     - 108,633
     - 16,437
     - 124,714
     - 244.5, between registers
   * - ``lhn_ing_notice``
     - 24,972
     - 3,033
     - 3,234
     - 468.3 (736.7 between registers)
   * - ``lhn_ing_grant_buf``
     - 21,638
     - 3,141
     - 2,850
     - 882.6 (1,248.4 between registers)
   * - ``lhn_ingress``
     - 74,763
     - 11,310
     - 9,955
     - 363.1 (627.7 between registers)

The ``lhn_ingress`` row was measured before the notice offer was computed for
both outcomes of the take, and the ``lhn_ing_notice`` row after. Before the
split the same runs gave 108,382 cells, 16,437 flops and 173.1 ps
for ``lhn_dir_pipe`` and 74,653 cells, 11,310 flops and 297.9 ps for
``lhn_ingress``.

Back-invalidation engine
------------------------

``lhn_bi_engine`` has two parts. The victim queue (``VictimQueueDepth``
entries) takes the snoop dispatch of every conflict victim and every claimed
walk way from D6 (``dir_bi_snp_d6``) and offers it to snoop issue unchanged.
It never refuses a push, because the spare is offered only while it has room
(see Tracker allocation). An offer that snoop issue has partly sent (the named snoop) is held
until the broadcast has gone too, which can take as long as every broadcast
slot stays held. The walker (``lhn_bi_walk``) runs the walks that the control
block starts. A walk is a sequence of directory passes, one per set visit, and
a pass starts at most one back-invalidation.

Walks
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Walk
     - Pass
     - Work
   * - ``WALK_SWEEP``
     - ``OP_SWEEP``
     - Visits all 2048 sets. Back-invalidates every valid entry in a way that
       is retired when the pass is in D3, where the mask is sampled, so a way
       re-enabled during the sweep is left alone in the sets visited after it.
   * - ``WALK_SCAN``
     - ``OP_SCAN``
     - Visits all 2048 sets. Back-invalidates every valid entry that names
       ``core``, as a pointer of a pointer-mode entry or as the owner of a
       counted entry. Unknown entries and counted sharers are not matched.
   * - ``WALK_CLEAR``
     - ``OP_MARK_CLEAR``
     - One pass on ``set``. What the pass changes in D5 belongs to the
       directory error handling. The walker repeats a replayed pass.

``bi_ctrl_walk_ready`` is high while no walk runs, and a walk is taken in the
cycle that ``ctrl_bi_walk_valid`` and ready are both high. ``bi_ctrl_walk_done``
is a one-cycle pulse, registered, in the cycle after the end condition holds,
and ready rises in the same cycle. A sweep or scan ends when every set has
had a final pass, no pass is in flight and no back-invalidation that the walk
started is held by a tracker or a completion entry (``trk_bi_walk_busy`` low).
A back-invalidation that broadcast stays in its completion entry until its
delivery report, so done also covers the report. A marker clear ends with its
first pass that is not replayed.

Passes
~~~~~~

A pass is a ``dir_issue_t`` with ``line`` set to ``la_from('0, set)``,
``op`` set by the walk, ``req_core`` set to the scan core, class
``CLS_EVICT`` and ``lock_owned`` low. The walker holds it in a register
(``bi_trk_walk_valid``, ``bi_trk_walk``) until the tracker unit takes it
(``trk_bi_walk_ready``). The tracker unit has a third issue source in D0 for
passes. A pass waits while an operation that holds its set is in D1 to D5,
and passes and requests (new core requests, notices and re-issues together)
take turns when both are ready: after a pass, requests go first, and after a
request issued while a pass was waiting, the pass goes first. A pass is issued on
``trk_dir_pass_valid_d1`` beside ``trk_dir_issue_d1`` and never on
``trk_dir_issue_valid_d1``, so it reaches neither the line lock nor the
tracker dispositions. It takes part in the set hazard like any operation.

In D3 every way is matched against the walk (valid tag that is not
uncorrectable, and for a scan an entry that names the core). In D4 the
retired mask sampled in D3 is applied for a sweep, and ways that already have a queued
back-invalidation of a walk (``trk_dir_walk_ways_d2``) are removed. The lowest
unlocked matching way is chosen, or else the lowest locked one, and registered
for D5. In D5 a pass starts a
back-invalidation for it when the spare back-invalidation tracker is
available, the walk has room (``trk_dir_walk_room``), and a write data buffer
line is free if the way has an owner.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Chosen way
     - D5 and D6
   * - Unlocked
     - Handled as a conflict victim. The spare claims the line in D5
       (``dir_trk_bi_claim_d5``), the row is written with the way invalid, and
       D6 sends the victim disposition (``dir_trk_bi_d6``) and the snoop
       dispatch to the victim queue.
   * - Locked
     - The spare is queued behind the line (``dir_trk_bi_queue_d5``,
       ``dir_trk_bi_line_d5``, ``dir_trk_bi_way_d5``). Nothing is written.

The result is reported in D5, combinationally beside the claim, on
``dir_bi_walk_valid_d5`` with the set,
``dir_bi_walk_replay_d5`` (set hazard) and ``dir_bi_walk_left_d5``, the number
of matching ways not covered by a queued back-invalidation, less the one just
started. A set is final when its pass was not replayed and left nothing. The
walker keeps up to eight sets open (passes in flight and sets waiting for a
revisit), revisits first and otherwise issues the next set.

Queued back-invalidations
~~~~~~~~~~~~~~~~~~~~~~~~~

A queued back-invalidation takes the spare tracker with the line, the walk's
opcode (``OP_SWEEP`` or ``OP_SCAN``) and the scan core, and sets it for
re-issue without the lock. It then issues like any request. In D5 the lock
search links it at the tail of the line's chain, or makes it the head when the
line has been released. When it runs as head, the pipeline presents it to the
sharer encoder as ``OP_BACK_INV``, with a hit only if the line still hits in a
way that matches its walk (still retired, or still naming the core). A match is
invalidated like a victim and its row is written. Otherwise it finishes
without a directory change, a snoop or an answer. Because it waits in the
chain, it never runs ahead of the transaction that held the line, and a hot
line cannot hold up the walk, which goes on to the next set.

Accounting and pacing
~~~~~~~~~~~~~~~~~~~~~

``lhn_trk_walk`` in the tracker unit marks every tracker that a pass claimed or
queued. It counts the marked trackers (``trk_bi_walk_held``), follows a marked
tracker into its completion entry by home tag, and reports ``trk_bi_walk_busy``
while any is left. ``trk_dir_walk_room`` and ``trk_bi_walk_room`` are high
while the held count is below half the eviction quota, rounded down, and the
whole eviction usage, notices and the spare included, leaves at least
``EvictKeepFromBi`` trackers of the quota free. Unlike the spare's check, it
counts notices, so notices can hold a walk back until they finish. Every
accepted quota is above ``EvictKeepFromBi``, which is at least 1, so a walk can
hold one back-invalidation whenever the eviction class holds no other tracker.

The walker loads a pass at most every fourth cycle, so passes take at most a
quarter of the issue slots and a walk of 2048 sets takes at least 8192 cycles.
It starts a sweep or scan pass only while ``trk_bi_walk_room`` is high and the
held count is below the response-in limit. The limit is computed from
the response-in flits (``mesh_hn_rsp_valid``) of the last complete window of
64 cycles since reset, B:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Value
   * - Spare flits
     - 64 - 8 - B, and zero when B is 56 or more
   * - Limit
     - Spare flits divided by 4 (shifted), and at least 1
   * - Examples
     - B = 0 gives 14 (the half quota of 8 then applies), B = 45 (0.7 flits per
       cycle) gives 2, B = 56 or more gives 1

A walk back-invalidation adds about 0.05 response-in flits per cycle on
average (eight of them add about 0.42), and the rule allows one for every
0.0625 flits per cycle of spare capacity beyond a margin of 8 flits per window.
At 0.7 flits per cycle of other traffic the walk is held to two concurrent
back-invalidations, so response-in stays near 0.8. One back-invalidation is
always allowed so that a walk finishes at any load. Passes over sets with
nothing to do are paced by the same rule, because the walker cannot tell them
apart before D4. A marker clear is not paced.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Signal
     - Direction
     - Meaning
   * - ``ctrl_bi_walk_valid``, ``ctrl_bi_walk``
     - in
     - Walk command (``walk_cmd_t``).
   * - ``bi_ctrl_walk_ready``
     - out
     - No walk runs.
   * - ``bi_ctrl_walk_done``
     - out
     - One-cycle pulse at the end of the walk.
   * - ``bi_trk_walk_valid``, ``bi_trk_walk``
     - out
     - Pass offered to D0, held until taken.
   * - ``trk_bi_walk_ready``
     - in
     - Pass taken in D0 this cycle.
   * - ``dir_bi_walk_valid_d5``, ``_replay_d5``, ``_set_d5``, ``_left_d5``
     - in
     - Pass result.
   * - ``trk_bi_walk_room``, ``trk_bi_walk_held``, ``trk_bi_walk_busy``
     - in
     - Eviction-class room, walk trackers held, walk trackers or completion
       entries left.
   * - ``mesh_hn_rsp_valid``
     - in
     - Response-in flits, counted for the pacing window.

Response collection
-------------------

``lhn_rsp_collect`` sinks one response flit and one data flit per cycle and
returns a link credit for each. Snoop acks go to the trackers
(``rsp_trk_ack``) and, with their source core and home tag
(``rsp_snp_ack_htag``), to snoop issue. CompAcks go to the trackers.
``RSPI_BCAST_DONE`` goes to snoop issue as ``rsp_snp_bdone_valid`` and
``rsp_snp_bdone_slot`` (the flit's ``bslot``), from the same input register and
in the same cycle as acks and CompAcks, and is never reported to the trackers
as an ack or a CompAck. Each data beat is written into the write data buffer
slot that the flit names (``rsp_mem_wdb_fill``) and reported to the trackers by
home tag and beat.

Memory interface
----------------

``lhn_mem_if`` contains the read side ``lhn_mem_rd`` and the write side
``lhn_mem_wr``. It takes reads from two sources. The pipeline's read
dispatch, decided in D5 and registered in D6 (``dir_mem_rd_valid_d6``), is
never refused and keeps its one-cycle path to ARVALID. Deferred reads
(``trk_mem_rd_valid``, ``trk_mem_rd``) enter a two-entry queue, and
``mem_trk_rd_ready`` is asserted while the queue has room and the unit is out
of reset. The queue head is dispatched in any cycle without a pipeline read,
so a deferred read never delays a pipeline read.

From then on both kinds are handled alike. A read is checked against the
writes awaiting BRESP and waits for the youngest write to its line. One AR is
issued per cycle with the tracker number as ARID, a 64-byte INCR burst of two
256-bit beats. RREADY is held high. The parameter ``Trackers`` of
``lhn_mem_rd`` (default ``NumTrk``) sets the number of trackers whose reads
it keeps, and is lowered only for a build of the read side alone, such as a
layout at reduced size.

The memory may interleave the R beats of different IDs, but read data enters
the four-entry output queue one whole line at a time, beat 0 and then beat 1
in consecutive cycles. Every R beat is registered and written into the read
data buffer (``lhn_ram_1r1w``, two beats per tracker). A beat 0 whose beat 1
is on the R channel in the next cycle cuts through together with it, provided
that no line is queued or being read back and the output queue has room for
both beats. The beat 0 of such a line is offered at the queue head two cycles
after it was taken from the R channel. Any other line is queued by tracker
number (the spill queue) when its beat 1 arrives, and is read back from the
buffer in two consecutive cycles, again only when the output queue has room
for both beats. With nothing ahead of it, its beat 0 is offered four cycles
after beat 1 was taken. Lines leave the spill queue one every two cycles, so
read-back keeps the output queue fed at one beat per cycle.

The dispatch's ``dest`` chooses where the queue head goes:

.. list-table::
   :header-rows: 1

   * - ``dest``
     - Port
     - Keyed by
   * - ``RD_DEST_MESH``
     - ``mem_out_dat_valid``, ``mem_out_dat_flit`` (``DAT_READ``), held by
       ``out_mem_dat_ready``
     - ``req_core``, ``req_txn``, ``htag``
   * - ``RD_DEST_AMO``
     - ``mem_amo_rdat_valid``, ``mem_amo_rdat_trk``, ``mem_amo_rdat_beat``,
       ``mem_amo_rdat_data``
     - tracker number
   * - ``RD_DEST_IO``
     - ``mem_io_rdat_valid``, ``mem_io_rdat``
     - ``io_tag``

The atomic and I/O ports are never refused. For every destination
``mem_trk_sent_valid`` names the tracker after the second beat has left.
Data out is offered the two beats of a line back to back. Once beat 0 has
been taken, beat 1 is offered in the next cycle and held until taken, so only
cycles without ``out_mem_dat_ready`` can come between them, and the line
boundary that ``lhn_out_arb`` derives from the beats it has sent is a true
one. The atomic and I/O ports get each line in beat order as well, but a
fetched beat (see below) can take such a port between the two beats of a
line. Both units key the beats by tracker or tag and accept them in any
order, so they do not rely on pairs. Because the output queue is shared,
atomic and I/O data can wait behind mesh data that the data-out channel
holds. ``lhn_mem_if_chk`` asserts the pairing at the output queue's input
and on data out (``rd_out_line_start_a``, ``rd_out_line_whole_a``,
``dat_out_line_start_a``, ``dat_out_line_whole_a``).

A tracker issues its deferred read only after any captured data has been
handed over as a write, so the read always finds that write and waits for its
BRESP.

Write data buffer
~~~~~~~~~~~~~~~~~

The write side has three units. ``lhn_mem_wr_alloc`` makes the line offers
and keeps the free lines and the class shares, ``lhn_mem_wr_order`` keeps the
writes awaiting BRESP, their order per line and the AW channel, and
``lhn_mem_wr_buf`` holds the buffer RAMs and byte masks, serves fetches and
drives the W channel. ``lhn_mem_wr`` connects them.

The write data buffer has ``NumWdb`` (32) lines of two beats. The parameter
``Lines`` of ``lhn_mem_wr`` sets the number of lines for a build of the write
side alone, such as a formal run. It must be a power of two from 4 to
``NumWdb``, and its default is ``NumWdb``. Slot fields keep their full width,
and a smaller buffer uses their low bits. Every line keeps
a mask of written bytes and a mask of bytes written by the I/O bridge or the
atomic unit. Lines are stored in two RAMs of the same shape. Mesh data
(``rsp_mem_wdb_fill``: snoop data and pulled write-backs) is written to the
first RAM and only into bytes not yet written. I/O fills
(``io_mem_wdb_fill``) and atomic fills (``amo_mem_wdb_fill``) are written to
the second RAM with their strobes, whatever was written before. A read of the
line takes each byte from the second RAM where its I/O mask bit is set and
from the first RAM otherwise. An I/O partial write therefore merges under an
owner's dirty line whichever arrives first, and an atomic result replaces the
bytes it covers. Two RAMs are used because mesh data and I/O or atomic data
can arrive in one cycle and the RAM wrapper has one write port.

The atomic unit's fill always takes the second RAM's write port, and the
bridge's fill waits (``mem_io_wdb_fill_ready`` low) in that cycle. Mesh data
is never refused.

A tracker hands a line to memory with ``trk_mem_wr_req``. The line is written
with its written-byte mask as WSTRB, and freed after BRESP. A write of a line
that has a write awaiting BRESP waits. A tracker reads a line out with
``trk_mem_fetch`` (``mem_trk_fetch_ready`` is asserted while no fetch is in
progress). The two beats go to the atomic unit or the bridge on the ports in
the table above, keyed by ``trk`` or ``io_tag``. The line is freed after the
second beat is read when ``release_slot`` is set. A fetch has priority over
memory writes on the buffer read port, and its beats have priority over read
data at the atomic and I/O ports, and the other source waits.

Shares
~~~~~~

Each class (core, I/O, eviction) has a reserve of ``ShareReserve`` lines, an
eighth of ``Lines`` and at least one (4 of 32), and the other
``ShareShared`` lines are shared (20 of 32). A class may take a line while it
holds fewer lines than its reserve or while fewer than ``ShareShared`` lines
are held beyond the reserves in all. Two offers are made in every cycle, each from a flop:

.. list-table::
   :header-rows: 1

   * - Offer
     - Signals
     - Taken by
   * - Pipeline
     - ``mem_dir_wdb_avail[cls]``, ``mem_dir_wdb_slot``
     - ``dir_mem_wdb_take_d6`` with ``dir_mem_wdb_take_cls_d6`` in the next
       cycle
   * - Bridge
     - ``mem_io_wdb_avail``, ``mem_io_wdb_slot``
     - ``io_mem_wdb_take`` in the same cycle

The two offers name different free lines. The pipeline's offer changes every
cycle and skips the line offered in the cycle before, which the pipeline may
be taking. The pipeline never takes lines in two consecutive cycles (a D5
operation finds no line while D6 takes one), and the class bits rely on this.
The bridge's offer is kept until taken, and is withdrawn while the I/O class
may not take a line (``mem_io_wdb_avail`` low), so that it never holds back a
line that another class needs for its reserve. The class bits are
computed from the lines held, the takes of the current cycle and the other
offer, which is counted as taken, so two takes in one cycle never overrun a
reserve. For the same reason a class can be refused the last shared line while
the other offer is open. The pipeline's offer is open to the I/O class under
its reserve only while two or more of the class's reserved lines are free, so
the last one is left to the bridge. The pipeline takes a cycle after its
offer, and in that cycle the bridge can take a line that the pipeline's class
bits did not count, which with both takes on the last reserved line and every
shared line held would overrun the shared lines by one. Releases are counted a
cycle late. The bridge takes its lines in AW
order, so an earlier I/O write never waits for a line that a later one holds.

I/O bridge
----------

``lhn_io_bridge`` is the AXI4 I/O slave. It contains a write side
(``lhn_io_wr``), a read side (``lhn_io_rd``) and a request register that
passes one line operation per cycle to the trackers, reads and writes taking
turns. An operation tag (``io_req_t.tag``, ``IoTagW`` bits) has its top bit
set for writes, above an operation number of ``IoOpW`` (4) bits, so each side
owns ``IoDirOps`` (16) tags. A write's number is free again when the trackers
report it done, and a read's when both beats of its line have arrived and
have been taken for the R channel. A burst is checked when its address is
accepted, and a refused burst never reaches the trackers.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``IoMaxLen``
     - 7
     - Largest ``AxLEN`` served.
   * - ``IoWrBursts``
     - 16
     - Write bursts accepted and not yet answered on B.
   * - ``IoRdBursts``
     - 8
     - Read bursts accepted and not yet returned.

Writes
~~~~~~

Accepted AWs wait in a four-entry queue. Write data is taken for the burst at
its head, one beat per cycle. The first beat of each line operation takes an
operation tag and the bridge's write data buffer line (``io_mem_wdb_take``),
so lines are taken in AW order. Every served beat is written into the line
with its strobes through a two-entry fill queue, and the beat that ends a line
operation makes it ready to issue (``write``, ``line``, ``slot``, ``tag``, and
``full`` when both beats have every strobe set). WREADY is low while the fill
queue is full, or while a new operation lacks a tag or a line. A refused burst
takes one tag and no line, and its beats are discarded.

Each tag records its AXI ID, and the operations of one ID form a chain in the
order their first beats were accepted. The trackers report a write with
``trk_io_ready_valid`` as soon as it is active, that is, holds its line. An
operation is issued once every older operation of its chain has been reported
(a refused one counts as reported when the operations ahead of it have been),
one per cycle through an issue register, round robin among the operations
that may issue. An operation may commit when it is at the head of its chain,
has been reported and its last fill has been written into the buffer.
The lowest such tag receives ``io_trk_go_valid`` from a flop, one per cycle.
``trk_io_done_valid`` frees the tag and moves the chain on. A refused burst
finishes by itself once it reaches the head of its chain and all its beats
have been taken, in a cycle without a done report. When the operation that
ends a burst finishes, its B response is queued. The B queue holds
``IoWrBursts`` entries, so it never overflows. Same-ID operations hold their
lines and run their invalidations together, and only their commits are
ordered. A write that holds its line waits for go only behind writes that
hold theirs. Issuing a write before the older writes of its ID hold their
lines would let it keep a line while an older write waits for one, and two
IDs could then each hold the line that the other needs.

The ready report releases the next operation of the chain in the cycle it
arrives. Because a same-ID write issues only once the write ahead of it holds
its line, a stream of same-ID writes is limited by that report loop rather
than by the coherence work. The loop takes about 11 cycles. Three of them are
in the bridge (release, issue register and request register), and the rest
are in the trackers and the pipeline up to the lock in D5. On an idle slice
64 full-line writes of one ID, each to a line of its own set, take 713 cycles
(0.090 lines per cycle), and the same writes spread over four IDs take 191
cycles (0.335 lines per cycle). Both figures are printed by
``make sim T=top_io_stream``.

Issuing a same-ID write before the write ahead of it holds its line would
shorten the loop, but it brings back the crossing described above. A rule
that lets only one ID at a time issue ahead would avoid a crossing between
two IDs, because a crossing needs two IDs whose younger writes hold lines
while their older writes do not. Such a younger write would still hold its
line, against core requests and back-invalidations, for as long as the older
write waits. The rule has not been checked in the protocol model, so it is
not built.

Reads
~~~~~

Accepted ARs enter a table of ``IoRdBursts`` bursts, and a queue keeps their
AR order for issue. The oldest burst not yet issued is split into line
operations, one per cycle, each with a free read tag, and the tags are
recorded with the burst. Read data (``mem_io_rdat``) is written into a read
buffer of two beats per tag and marked arrived.

Bursts are returned one at a time. Each table entry records which entries are
older. The next burst is the oldest one that is fully issued, has no older
burst of its ID in the table, and has its first beat in. It is chosen while
the current burst sends its last beat, so bursts follow each other without a
gap, except that a burst waits one cycle when it follows a burst of its own
ID. A beat is read from the buffer once it has arrived and the four-entry R
queue has room, so a burst's beats are never interleaved with another burst's.
A refused burst returns its beats with zero data and SLVERR. A tag is freed
once its burst has used it and both of its beats have arrived.

Output arbitration
------------------

``lhn_out_arb`` owns the response-out and data-out link credits. Response-out
alternates between the ingress and the trackers. Data-out carries the memory
interface's beats and the atomic unit's result beats. The two beats of a line
are never separated. A result is sent between lines when no read beat is
offered, and a result that has waited one cycle takes the next line boundary,
during which ``out_mem_dat_ready`` is low. ``out_mem_dat_ready`` depends on
flops only.

A result that is sent while a read beat waits at a line boundary leaves the
next boundary to that line (``mem_owed_q``), and no result takes the turn
until the line has started. Results and lines therefore alternate when both
are offered, however the mesh returns credits. Each offer has the wait bound
below, counted in the cycles in which its channel holds a credit, from the
cycle it is first offered. Cycles without a credit pause the count. The
result's count also pauses while the memory interface holds a line open
without offering its second beat, which ``lhn_mem_rd`` never does. The bounds
rely on the memory interface offering the beats of a line in order and back
to back, as described under Memory interface. The ``out_arb`` formal run
assumes that order at its input, and ``lhn_mem_if_chk`` asserts it at the
output of the memory interface.

.. list-table::
   :header-rows: 1

   * - Offer
     - Cycles with a credit before it is taken, at most
   * - Ingress or tracker response
     - 1
   * - Read data beat
     - 1 (at most one result goes ahead of it)
   * - Atomic result beat
     - 2 (the two beats of one line)

The bounds are asserted in ``lhn_out_arb_chk`` and proved by the
``out_arb`` formal run. ``make sim T=out_amo_starve`` streams results back to
back while the mesh returns one data credit at a time.

Atomic unit
-----------

``lhn_amo`` executes atomics for the trackers. It keeps each atomic's
operands in an operand table of one row per tracker (``lhn_ram_1r1w``, 96 rows
of 148 bits), written when the tracker is allocated
(``trk_amo_alloc_valid``), because the trackers do not keep the request flit.
Only legal atomics reach it. The ingress answers a misaligned or undefined
AMO with ``RSPO_ERROR`` at the core queue head, and a granted resend reaches
the tracker unit from the granted-request buffer with the operands it arrived
with.
The old line arrives on ``mem_amo_rdat_*``, two beats keyed by the tracker
number, either read from memory or fetched from the tracker's slot. The unit
accepts one beat per cycle and never refuses one, so atomics to different
lines overlap.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Beat registered, operand row read by tracker number.
   * - S1
     - The beat that holds the operand (address bit 5) goes on, the other is
       dropped. Old word or doubleword selected and both operands extended to
       64 bits (sign-extended for every word operation but ``AMO_MINU`` and
       ``AMO_MAXU``).
   * - S2
     - Low 32-bit add, low and high compares, 64-bit equality for
       compare-and-swap.
   * - S3
     - High 32-bit add with the carry, new value selected, fill built.
   * - S4
     - New bytes written to the slot (``amo_mem_wdb_fill``), old value written
       to the result table and the result marked pending.

The result table (96 rows of 75 bits, ``lhn_ram_1r1w``) holds the old value,
requester, transaction number and generation. A pending result is sent once
``trk_amo_send_ok`` is set for its tracker, which the tracker sets when every
ack is in. Results leave one per cycle, round robin, through a two-entry queue
whose entries are reserved when the table is read. When the output arbiter
takes a result beat, ``amo_trk_done_valid`` names the tracker.

Atomic and I/O flows
--------------------

The trackers sequence atomics and I/O operations in ``lhn_trk_home``, which
keeps one phase per tracker and uses the write and read registers of
``lhn_trk_state`` for their memory writes and deferred reads. Acks, broadcasts,
notices, the beats of captured data and completion are handled as for every
other transaction. An atomic comes from the ingress like a read, is allocated
in the core class within the core quota and moves its lock to a completion
entry, which waits for the requester's CompAck. An I/O
operation comes from ``io_trk_req`` and is allocated in the I/O class when an
I/O-class tracker is free within the I/O quota and the reserves of the other
classes. It takes turns with new core requests in the issue cycle, and the
bridge holds it while ``trk_io_req_ready`` is low. An I/O write keeps its slot,
full flag and operation number for re-issue.

.. list-table::
   :header-rows: 1

   * - Phase
     - Waits for
     - Then
   * - Capture
     - Every ack, and both beats of the recalled data or the knowledge that
       none comes
     - An atomic fetches its slot if data came and otherwise reads memory. An
       I/O read copied from an owner fetches its slot to the bridge and frees
       it. An I/O read of an unknown entry writes the slot to memory (or frees
       it without data) and then reads memory. An I/O write, which enters
       this phase after go, is written.
   * - Fetch
     - ``mem_trk_fetch_ready``
     - Atomic, or done
   * - Read
     - Every ack and awaited notice, then the read register
     - Atomic, or done. ``mem_trk_sent_valid`` is awaited before the tracker
       finishes.
   * - Atomic
     - ``amo_trk_done_valid`` (result sent)
     - Write
   * - Ready
     - One ``trk_io_ready_valid`` pulse per cycle, round robin. An I/O write
       enters this phase from D5, whatever its snoops.
     - Go
   * - Go
     - ``io_trk_go_valid`` with the write's operation number
     - Capture
   * - Write
     - The memory interface takes the slot (``mem_trk_wr_ready``)
     - Done. An I/O write pulses ``trk_io_done_valid`` in the same cycle.

A D5 memory read of an atomic (no owner, pointer entry or miss) or of an I/O
read (no owner) starts in the Atomic or Done phase, waiting for
``mem_trk_sent_valid``. A counted atomic without an owner starts in the Read
phase. A tracker in the Done phase with no read outstanding finishes under
the rules of Tracker completion. Reads of both kinds rely on
``mem_trk_sent_valid`` after the second beat, whatever their ``dest``.

Control block
-------------

``lhn_ctrl`` holds the register map and answers the APB slave. Its
sequencer, ``lhn_ctrl_seq``, runs domain leaves and joins and queues the walks
of the back-invalidation engine. Both are reset by the synchronized reset of
the slice.

APB slave
~~~~~~~~~

``hn_apb_pready`` is a flop that is cleared in reset and set at the first edge
after it. Address decode, refusal, write data checks and the read multiplexer
are combinational in the access cycle, from ``apb_hn_paddr``,
``apb_hn_pwdata`` and register state to ``hn_apb_prdata`` and
``hn_apb_pslverr``. A write updates its register at the edge that ends the
access cycle. The write checks that need state read the domain mask (the core's
bit and whether any other bit is set), ``WAY_RETIRE`` and the busy flags of
the sequencer.

Domain sequencer
~~~~~~~~~~~~~~~~

The sequencer holds ``ctrl_snp_domain_mask``, ``ctrl_ing_refuse``,
``ctrl_snp_bcast_hold`` and ``ctrl_query_core`` in flops. An accepted
``DOMAIN_CTL`` write sets ``ctrl_query_core`` to its core and starts one of the
two sequences below. ``DOMAIN_STS.BUSY`` is high from the cycle after the write
until ``DONE`` is set, and ``IRQ_STS.DOMAIN_DONE`` is set with ``DONE``.

.. list-table:: Leave of core ``c``
   :header-rows: 1
   :widths: 22 78

   * - State
     - Action and exit
   * - Write accepted
     - ``ctrl_ing_refuse[c]`` is set and a scan of ``c`` is queued as a walk,
       both in the cycle after the write.
   * - Quiet
     - Waits for ``dir_init_done``. The busy signals are ignored for three
       cycles after ``ctrl_query_core`` has changed, then
       ``ing_ctrl_core_busy`` and ``trk_ctrl_core_busy`` must both be low in
       four consecutive cycles.
   * - Walk
     - The queued scan starts when it reaches the head of the walk queue.
       Exits on ``bi_ctrl_walk_done`` of the scan.
   * - Named
     - Waits until ``snp_ctrl_named_pending[c]`` is low, and clears mask bit
       ``c`` in that cycle, so the bit is clear from the next cycle.
   * - Broadcast
     - Waits until ``snp_ctrl_bcast_pending[c]`` is low, at the earliest in
       the first cycle with the bit clear, then sets ``DONE``.

A broadcast registered in the cycle the mask bit is cleared carries the old
mask, and it is in ``snp_ctrl_bcast_pending`` from the next cycle, which is
the first cycle the Broadcast state samples.

The busy signals of the ingress and the trackers can each lag the query core
and the state they report by up to three cycles, by different amounts. A
request that moves from the ingress queue to a tracker can then read low on
both for as many cycles as the two lags differ, and the four quiet cycles in a
row cover that gap.

.. list-table:: Join of core ``c``
   :header-rows: 1
   :widths: 22 78

   * - State
     - Action and exit
   * - Write accepted
     - ``ctrl_snp_bcast_hold`` is high from the cycle after the write.
   * - Hold
     - Waits for ``dir_init_done`` and ``snp_ctrl_bcast_idle``, then sets mask
       bit ``c`` and clears ``ctrl_ing_refuse[c]`` in the same cycle.
   * - Drop
     - One cycle later the hold falls and ``DONE`` is set.

Walk queue
~~~~~~~~~~

A leave, a ``WAY_RETIRE`` write that sets a bit that was clear, and an
``ECC_CTL`` write with ``CLEAR`` each push one ``walk_cmd_t`` into a queue of
four entries in the cycle after the write. The queue never holds more than
three, because a second walk of each kind is refused while the first is busy.
The head is moved into the ``ctrl_bi_walk`` flop once ``dir_init_done`` is
high and no walk is offered or running, and a scan at the head waits there
until its leave has reached the Walk state, so later walks wait behind it.
``ctrl_bi_walk_valid`` is held until ``bi_ctrl_walk_ready``, and the walk
counts as running until ``bi_ctrl_walk_done``. The done pulse of a sweep clears
``WAY_STS.BUSY`` and sets ``IRQ_STS.SWEEP_DONE``, and that of a marker clear
clears ``ECC_CTL.BUSY``.

Errors, injection and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dir_ctrl_ecc_valid`` and ``dir_ctrl_ecc`` are registered on entry, so a
report is counted, logged and raises ``IRQ_STS.ECC_UNCORR`` in the cycle after
it is presented. A W1C write of ``ECC_STS`` or ``ECC_LOG.VALID`` in that cycle
meets the report as the concurrency rules give. Each counter adds the report's
count to the old value, or to zero when its field is cleared in the same
cycle, and saturates at 0xFFFF.

``ctrl_dir_inject_valid`` is ``ECC_INJECT.ARM`` and ``ctrl_dir_inject`` its
fields, both from flops. ``dir_ctrl_inject_done`` clears ``ARM`` at the edge
that ends its cycle, unless a write to ``ECC_INJECT`` is accepted in that
cycle, in which case the write decides.

``hn_irq`` is a flop loaded with the OR of ``IRQ_STS`` and ``IRQ_EN``, so it
follows them by one cycle.

.. list-table:: Control block signals
   :header-rows: 1
   :widths: 30 16 54

   * - Signal
     - Direction
     - Timing
   * - ``ctrl_dir_retired_ways``
     - out
     - Flop, from the cycle after the accepted ``WAY_RETIRE`` write.
   * - ``ctrl_trk_quota``
     - out
     - Flops, from the cycle after the accepted ``TRK_QUOTA`` write. Reset to
       the default quotas.
   * - ``trk_ctrl_usage``
     - in
     - Read into ``hn_apb_prdata`` in the access cycle, not registered.
   * - ``ctrl_ing_refuse``
     - out
     - Flops. Set in the cycle after an accepted leave, cleared in the cycle
       a join sets the mask bit.
   * - ``ctrl_query_core``
     - out
     - Flop, the core of the last accepted ``DOMAIN_CTL`` write.
   * - ``ing_ctrl_core_busy``, ``trk_ctrl_core_busy``
     - in
     - Each may lag ``ctrl_query_core`` and its state by up to three cycles.
   * - ``ctrl_snp_domain_mask``, ``ctrl_snp_bcast_hold``
     - out
     - Flops.
   * - ``snp_ctrl_bcast_idle``, ``snp_ctrl_named_pending``,
       ``snp_ctrl_bcast_pending``
     - in
     - Used in the cycle they are presented.
   * - ``ctrl_bi_walk_valid``, ``ctrl_bi_walk``
     - out
     - Flops, held until ``bi_ctrl_walk_ready``. One walk at a time.
   * - ``bi_ctrl_walk_done``
     - in
     - One-cycle pulse, taken only while a walk runs.
   * - ``dir_ctrl_ecc_valid``, ``dir_ctrl_ecc``
     - in
     - Registered on entry and applied one cycle later.
   * - ``ctrl_dir_inject_valid``, ``ctrl_dir_inject``
     - out
     - Flops. Valid from the cycle after the ``ARM`` write, low from the
       cycle after ``dir_ctrl_inject_done``.
   * - ``dir_ctrl_inject_done``
     - in
     - One-cycle pulse.
   * - ``dir_init_done``
     - in
     - Level. Walks and the quiet and hold states wait for it.

.. list-table:: Timing of ``lhn_ctrl`` alone, slow corner, no wires (``make synth SYN_TOP=lhn_ctrl``)
   :header-rows: 1

   * - Path
     - Slack
   * - APB address and write data to ``hn_apb_pslverr``, the worst path of the unit
     - +528 ps
   * - APB address to ``hn_apb_prdata``
     - +670 ps
   * - APB inputs into the register flops
     - +841 ps
   * - Flop to flop
     - +1,161 ps

The unit has about 2,900 cells. Inputs and outputs are given 20% of the
period each outside the unit, as in every unit's run.

Signals for broadcasts and notices
----------------------------------

The signals below connect the units for counted and full-ack broadcasts,
notice claims and blocked sets.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 16 32

   * - Signal
     - From
     - To
     - Type
     - Meaning
   * - ``ing_trk_evq_valid``
     - ingress
     - trackers
     - ``NumCores``
     - Eviction queue entry open for claims, one bit per core, from a flop.
   * - ``ing_trk_evq_line``
     - ingress
     - trackers
     - ``NumCores`` x ``LaW``
     - Line address of each entry.
   * - ``ing_trk_evq_wb``
     - ingress
     - trackers
     - ``NumCores``
     - The entry holds a WriteBack.
   * - ``trk_ing_claim_valid``, ``trk_ing_claim``
     - trackers
     - ingress
     - 1, ``notice_claim_t``
     - Claim of an open entry (core, answer, home tag, slot), held until
       taken.
   * - ``ing_trk_claim_ready``
     - ingress
     - trackers
     - 1
     - The claim is taken in this cycle. From a flop.
   * - ``ing_trk_evict_valid``, ``ing_trk_evict_req``
     - ingress
     - trackers
     - 1, ``req_flit_t``
     - Notice offered for issue with a tracker of its own, from a flop.
   * - ``trk_ing_evict_ready``
     - trackers
     - ingress
     - 1
     - The offered notice is taken.
   * - ``trk_ing_blocked_set_valid``, ``trk_ing_blocked_set``
     - trackers
     - ingress
     - 1, ``SetW``
     - New requests of the set of a staged re-issue are held back. From a
       flop.
   * - ``ctrl_snp_domain_mask``
     - control
     - snoop issue
     - ``NumCores``
     - Broadcast domain, sampled in the cycle a broadcast is registered.
   * - ``rsp_snp_ack_htag``
     - response collection
     - snoop issue
     - ``HtagW``
     - Home tag of the ack on ``rsp_snp_ack_valid``.
   * - ``rsp_snp_bdone_valid``, ``rsp_snp_bdone_slot``
     - response collection
     - snoop issue
     - 1, ``BslotW``
     - Delivery report for a broadcast slot.
   * - ``snp_trk_bcast_valid``, ``snp_trk_bcast_htag``, ``snp_trk_bcast_acks``
     - snoop issue
     - trackers
     - 1, ``HtagW``, ``AckW``
     - Broadcast sent, one cycle after its flit is at the port. Acks to add,
       the mask population for a full-ack broadcast and zero for a counted
       one.
   * - ``snp_trk_bdone_valid``, ``snp_trk_bdone_htag``
     - snoop issue
     - trackers
     - 1, ``HtagW``
     - Broadcast of that home tag reported delivered, one cycle after the
       mesh's report.
   * - ``snp_ctrl_bcast_pending``
     - snoop issue
     - control
     - ``NumCores``
     - OR of the masks of broadcasts not yet reported delivered.
   * - ``snp_ctrl_named_pending``
     - snoop issue
     - control
     - ``NumCores``
     - Cores with a named snoop at the port or not yet acked.
   * - ``ctrl_snp_bcast_hold``
     - control
     - snoop issue
     - 1
     - No broadcast flit is registered while high.
   * - ``snp_ctrl_bcast_idle``
     - snoop issue
     - control
     - 1
     - No broadcast slot is held and no broadcast flit is registered in this
       cycle.
   * - ``trk_mem_rd_valid``, ``trk_mem_rd``
     - trackers
     - memory interface
     - 1, ``mem_rd_disp_t``
     - Deferred read (line, requester, transaction, home tag and granted
       state, ``comp_follows`` zero), held until taken.
   * - ``mem_trk_rd_ready``
     - memory interface
     - trackers
     - 1
     - The deferred read is taken in this cycle. A registered condition that
       depends on no input of the cycle.

Bound checks
------------

The checker modules bound to the units assert these rules of the broadcast
and notice logic, beside the handshake and FIFO checks of every unit.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Rule
   * - ``lhn_dir_pipe_chk``
     - For both dispositions in D5, a counted disposition has ``acks`` equal
       to ``count + 1`` plus its named invalidations, names the entry's owner
       exactly when the entry has one, and names no pointer other than the
       owner. A full-ack disposition has no acks, no named core and no owner,
       and captures data. ``owner_valid`` is set only with a counted
       broadcast, ``mem_defer`` only with ``mem_read`` clear and never for a
       back-invalidation, and every bit of ``inv_valid`` names the core in its
       pointer.
   * - ``lhn_dir_pipe_chk``
     - The snoop dispatch has the broadcast form of its disposition, a counted
       broadcast excludes exactly the owner and sends a named snoop only to
       it, a full-ack broadcast excludes nobody, and a broadcast has no
       multicast mask. A counted entry written to the directory holds no
       pointer but the owner's.
   * - ``lhn_dir_lookup_chk``
     - No two operations in D2 to D5 that may write hold the same set, and
       none holds the row of its bank's posted write. No hit selects a marker,
       and at most one way hits. A held way read with a clean valid tag holds
       the held line.
   * - ``lhn_dir_resolve_chk``
     - No allocation selects a marker or a retired way, and a valid victim is
       not locked. A hit never allocates, and the hit way is the way hit. An
       operation writes an entry only into the way it hit or the way it
       allocated.
   * - ``lhn_dir_pipe_chk``
     - Every codeword of a row written is clean unless injection changed the
       row, injection happens only with a row write, and an error report
       follows a row write.
   * - ``lhn_dir_pipe_chk``
     - An operation whose lock, victim, spare tracker and first slot are all
       offered becomes active or claims its victim. A miss replayed behind
       its victim writes the victim's way invalid, claims the spare tracker,
       takes an eviction-class slot and dispatches nothing else of its own.
   * - ``lhn_snoop_issue_chk``
     - A broadcast flit uses a slot not held by another broadcast, at most
       ``NumBcastSlots`` broadcasts are outstanding, a delivery report names an
       outstanding slot, and the slot vector matches that shadow.
   * - ``lhn_snoop_issue_chk``
     - A broadcast is in the broadcast form, and its mask is the domain mask of
       the cycle it was registered less its exclusion.
   * - ``lhn_snoop_issue_chk``
     - The broadcast report follows the flit by one cycle with the flit's tag
       and, for a full-ack broadcast, the population of its mask. The delivery
       report to the trackers follows the mesh's report by one cycle with the
       slot's tag.
   * - ``lhn_snoop_issue_chk``
     - No broadcast is registered while held. While idle no slot is held and
       no broadcast reaches the port in the next cycle. Every core of a flit
       at the port is shown pending, named or broadcast by the flit's kind.
   * - ``lhn_ctrl_chk``
     - ``hn_apb_pready`` is low in reset and high from the second cycle after
       it, an access phase follows a setup phase, ``hn_apb_prdata`` and
       ``hn_apb_pslverr`` are zero outside an access phase, writes and
       refused accesses read zero, and unaligned accesses are refused.
       ``hn_irq`` follows ``IRQ_STS`` and ``IRQ_EN`` by one cycle, and an
       injection report disarms the injection.
   * - ``lhn_ctrl_seq_chk``
     - A mask bit falls only for a refused core whose named-pending bit was
       low, rises only while the hold is high and broadcasts are idle, and
       at most one bit changes per cycle. The mask is never empty. A leave
       sets ``DONE`` only with the core's broadcast-pending bit low. Walks
       start one at a time, in the order their writes were accepted, only
       after ``dir_init_done``, and a scan only of a refused core.
   * - ``lhn_snoop_issue_chk``
     - In every dispatch ``bcast`` is a defined value, a named core is the
       excluded core of its broadcast, a full-ack broadcast has no exclusion,
       and the home tag names one of the ``NumTrk`` trackers. Every core of a
       broadcasting dispatch gets either the named snoop or the broadcast.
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
   * - ``lhn_ing_notice_chk``
     - No eviction queue entry is both claimed and taken, a claim names an
       open entry with an answer that fits the notice, and no notice arrives
       for a core whose entry is in use. The answer queue holds exactly the
       claims not yet answered, and its head carries its claim's fields and
       its entry's line.
   * - ``lhn_ing_grant_buf_chk``
     - The buffer holds only granted resends, its count matches a shadow kept
       from its ports, and an entry leaves, issued or refused, exactly as it
       arrived. The registered head and its flags equal the pick from the
       entries in the same cycle.
   * - ``lhn_ingress_chk``
     - A granted request issues only from the granted-request buffer, and a
       notice answer leaves on the response path unchanged. The presented
       request is the buffer's head while it has one and the core queue head
       otherwise, ``present_core_q`` names its core, and
       ``ing_trk_core_valid`` equals the pick from the two heads with the
       refusals of the cycle itself. No request of a refused core is
       presented, and no head is both issued and answered.
   * - ``lhn_tracker_chk``
     - The expected ack count never falls below zero. A tracker leaves with
       every awaited notice in. A claim names a queued notice of its head's
       line and is held until taken.
   * - ``lhn_trk_lock_chk``
     - One head per line over trackers and completion entries, every next
       pointer names a waiting tracker of the same line, and a tracker
       releases its line only after its delivery report. A CompAck or
       delivery report names a tracker or completion entry that waits for it.
       A request is woken only while no request of its line that joined
       before it still waits, and no two completion entries hold one home
       tag.
   * - ``lhn_trk_pool_chk``
     - The class usage counters, the count of back-invalidation trackers
       (``usage_bi_matches``) and the free count match the pool, and every
       tracker marked as a back-invalidation is of the eviction class
       (``bi_is_evict``). A class grows only under its quota, except for a
       spare taken beyond the eviction quota while the class holds no
       back-invalidation, and the reserves fit the pool. While no spare is
       held, a notice leaves the last tracker of the eviction quota
       (``notice_leaves_spare``), and every issue leaves the spare a tracker
       of the pool beyond the core and I/O reserves still owed
       (``spare_room_left``). The class checks equal their definition from
       the counts of the same cycle, and the free count offered to the
       ingress equals its definition with the previous cycle's quota. At most
       one free tracker is chosen a cycle, issue takes the offered one, and
       it is written in the next cycle and not freed in that cycle. The spare
       is chosen exactly when its definition holds (``spare_chosen``), and
       back-invalidations, the spare counted, never take the last
       ``EvictKeep`` trackers of the quota. An offered spare keeps its place
       within the quota less the keep, and an idle spare that a lowered quota
       leaves beyond it is given back in the cycle the quota is seen. Every
       allocation hands out the other generation of its tracker, a valid
       tracker carries the generation last handed out, and the spare's home
       tag names the tracker and generation chosen for it. ``lhn_trk_pool``
       stops elaboration unless ``EvictKeep`` is above zero and below
       ``EvictReserve``, and the checker asserts that an eviction class with
       no back-invalidation at a quota of at least ``EvictReserve`` leaves
       the spare a tracker, whatever notices it holds
       (``no_bi_offers_spare``).
   * - ``lhn_trk_issue_chk``
     - An issue is made only while snoop issue has room, and a disposition
       arrives in D6 exactly for an operation issued six cycles before.
