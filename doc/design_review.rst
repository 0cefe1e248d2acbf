Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan
against the requirements. Each row gives a failing case that was shown, its
severity, the fix now in the design or the reason for none, and the test or
run that covers it. A test named as planned does not exist yet, and a test
marked failing exists but does not pass yet. Runs whose names begin with
``msg_`` or ``pipe_`` are protocol model runs of ``make protocol``.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - A late counted broadcast reaches a core that was granted the line after
       the broadcasting transaction released it, and invalidates it silently.
     - Serious
     - A transaction that broadcast keeps its line until the mesh reports the
       broadcast delivered. A core accepts a snoop only when it processes it.
     - ``top_late_bcast``, ``trk_notice``, ``msg_release_early``
   * - O2
     - An owner's eviction notice lowers a counted sharer count, so a later
       exclusive grant leaves a sharer valid.
     - Serious
     - A counted broadcast excludes the owner, and only a counted sharer's
       notice lowers the count.
     - ``top_cnt_cross_owned``, ``top_owner_wb``, ``top_owner_wb_late``,
       ``shr_enc``, ``shr_snp``, ``trk_notice``, ``msg_owner_notice``
   * - O3
     - A clean E owner evicts and answers a forward "not held", so the
       requester never gets data.
     - Serious
     - The eviction buffer keeps E, M and O data until the home answers the
       notice, and snoops are served from it.
     - ``top_ref_evict_cross_fwd``
   * - O4
     - A CompAck overtakes the owner's snoop ack and is lost.
     - Serious
     - A tracker accepts the CompAck at any time and frees without a
       completion entry when it already has it.
     - ``top_ref_compack_early``, ``trk_lock``
   * - O5
     - Two writes to one line reach memory in reverse order.
     - Moderate
     - The memory interface holds a read or write of a line that has a write
       awaiting BRESP.
     - ``top_ref_wb_order``, ``mem_raw``

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Every eviction-class tracker holds a counted back-invalidation that
       waits for a crossing notice, and a WriteBack for an idle line at the
       head of the eviction queue waits for a tracker, so the awaited notices
       never arrive.
     - Serious
     - Back-invalidations never take the last four eviction-class trackers.
       The eviction queue holds every outstanding notice (see C1), and the
       trackers claim a queued notice that an active transaction takes
       without a tracker of its own.
     - ``trk_lock`` (spare limit), ``trk_notice``, ``ing_notice_pileup``,
       ``top_notice_s2``
   * - L2
     - (a) An Evict crossing a named SnpInv arrives after the line has become
       counted and lowers a count it was never part of. (b) In unknown mode a
       WriteBack is answered WritebackDone after its data was needed.
     - Serious
     - A core with an unanswered notice serves snoops from its eviction
       buffer and says so. A transaction that removed the core with a named
       invalidating snoop awaits its notice, and a notice that runs on its
       own and finds its sender absent is answered without change.
     - ``top_ref_evict_cross_inv``, ``top_cex_shortcut_counted``,
       ``top_cex_shortcut_unknown``, ``top_full_cross_wb``.
       ``msg_shortcut_counted`` and ``msg_shortcut_unknown`` show the failure
       without the wait.
   * - L3
     - A leaving core's request waits in a chain while the directory scan
       passes its set, and then sets a pointer to a core outside the domain.
     - Serious
     - The sequencer refuses the core's new requests, cancels its grants and
       waits until the ingress and the trackers report no transaction of the
       core before it scans.
     - ``top_reconf_leave_chain``, ``ctrl_domain``, ``ing_leave``,
       ``ing_leave_reset``, ``trk_quota_live``
   * - L4
     - A double-bit error in a tag word drops a way whose line is held in M,
       and a later read is granted E from stale memory.
     - Serious
     - A held way gets its tag rebuilt from the held line and becomes
       unknown. Otherwise the way becomes an unknown-tag marker, and misses in
       its set are served as unknown until a marker clear.
     - ``top_ecc_uncorr_tag``, ``dir_ecc``, ``dir_pipe``,
       ``dir_pipe_marker_claim``
   * - L5
     - A counted broadcast reaches the owner of an O line before SnpToHome,
       so an AMO computes on stale memory.
     - Serious
     - The counted broadcast mask excludes the owner, and the owner is
       recalled with SnpToHome before the atomic unit computes.
     - ``top_amo_owner_o``, ``top_amo_ops_owned``, ``top_amo_states``,
       ``top_cnt_cross_owned``, ``top_cnt_backinv``, ``shr_enc``, ``shr_snp``
   * - L6
     - A raised I/O quota lets later same-ID writes hold every write buffer
       line while the earlier write waits.
     - Moderate
     - Every class has a reserved share of the write buffer and I/O writes
       take lines in AW order.
     - ``top_io_same_id``, ``top_io_quota``, ``top_io_quota_live``,
       ``mem_wdb``, ``io_bridge``
   * - L7
     - A sweep revisits a set whose retired-way entry is always held by some
       transaction.
     - Moderate
     - A held entry gets a back-invalidation queued on its line's wait chain,
       which acts only if the entry still matches when it runs.
     - ``top_reconf_retire_traffic``, ``top_reconf_retire_multi``,
       ``dir_pipe``, ``shr_bi``
   * - L8
     - A join between taking a full-ack broadcast's mask and its count gives
       one ack too many or too few.
     - Moderate
     - Snoop issue takes the mask and the full-ack count from the same flit
       register, and a join waits until no broadcast is in flight.
     - ``shr_snp`` (domain mask changed at random), ``ctrl_snp``,
       ``msg_full_count``, ``top_reconf_join_full``

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - With lookups held while their bank is written, eight banks saturate at
       0.89 operations per cycle against a need of 0.82 to 0.90.
     - Serious
     - Each bank has a one-row posted write, so lookups do not wait for
       writes.
     - ``dir_pipe``, ``dir_pipe_bank``, ``top_read_bw``
   * - B2
     - Every allocation through Retry and a grant round trip gives 0.31 lines
       per cycle.
     - Serious
     - Grants run ahead of free trackers by a 16-entry granted-request
       buffer. A granted resend enters that buffer on arrival instead of the
       core queue, because a resend queued behind new requests that are
       being retried left up to 20 trackers idle at full load.
     - ``ing_random``, ``ing_scarce``, ``top_read_bw``
   * - B3
     - Issue arbitration, a 42-bit mux and a 128-entry address search in one
       cycle come to about 2.3 ns.
     - Serious
     - The lookup issues first and the lock search runs in D1 from flops,
       with its result corrected and applied in D4.
     - Not measured: synthesis has not been timed.
   * - B4
     - The first count placed five stages in four cycles and reached the port
       in c8.
     - Moderate
     - Allocation and issue share c1, and the path reaches the port in c7
       with output registers. The register added in D4 (C3) moves it to c8.
     - ``top_idle_latency``
   * - B5
     - Eight concurrent sweep back-invalidations push response-in to 1.12
       flits per cycle at 60% load.
     - Serious
     - The engine starts a pass at most every fourth cycle, and a
       back-invalidation only while the walk's trackers stay below a limit set
       by the response-in traffic of the last 64 cycles and below half the
       eviction quota.
     - ``shr_bi``, ``top_load_sweep``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A completion entry frees between the lock search of a new request and
       D4, and the request chains behind a freed entry that will never wake
       it.
     - Serious
     - The search result is a vector of lock entries, cleared for every entry
       that releases and moved for every tracker-to-completion move until D4.
     - ``trk_lock``, ``top_ref_cmp_race_0`` to ``_8``, ``pipe_no_correction``
       in ``make protocol``
   * - S2
     - Sixteen ReadUniques wait for notices, all eviction-class trackers hold
       chained notices and the awaited notices cannot enter the full eviction
       queue.
     - Serious
     - An awaited notice counts as arrived once it is in the eviction queue,
       which holds every outstanding notice (see C1), and a claimed notice
       needs no tracker.
     - ``top_notice_s2``, ``ing_notice_pileup``, ``trk_notice``
   * - S3
     - A WriteBack to an unknown entry, or missing in a marked set, is
       answered WritebackDone and the only dirty copy is lost.
     - Serious
     - Such a WriteBack is pulled, as is a WriteBack that finds a counted
       entry without being its owner or misses in a set with an unknown tag.
     - ``top_unk_wb_m``, ``top_unk_wb_o``, ``top_full_cross_wb``,
       ``shr_enc``, ``dir_ecc`` (WriteBack missing in a marked set)
   * - S4
     - An Evict delayed past a full-ack broadcast lowers a later counted
       sharer count.
     - Serious
     - A core with an unanswered notice delays its full-ack until the home
       has answered the notice, and the home absorbs such notices during the
       broadcast.
     - ``top_full_cross_before``, ``top_full_cross_during``,
       ``top_full_cross_after``, ``msg_line``
   * - S5
     - Two writes reach one bank in consecutive cycles while lookups hold the
       port, and the single posted slot overflows.
     - Serious
     - When the slot is full and another write for the bank is in D5, the
       posted write takes the port and the lookup in D1 is replayed.
     - ``dir_pipe_bank``, ``pipe_three_sets`` and ``pipe_no_port_rule``
       in ``make protocol``

Protocol model findings
-----------------------

The message-level model changed the rules below while the protocol was specified.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A requester granted M by a counted ReadUnique evicts before the
       delivery report, and its WriteBack is absorbed as a counted sharer's
       notice, so the dirty data is lost.
     - Serious
     - Neither broadcast form absorbs the requester's own notice. It runs on
       its own after the line is released.
     - ``top_requester_wb``, ``top_requester_wb_upgrade``,
       ``top_full_cross_own``, ``trk_notice``, ``trk_bcast``,
       ``msg_own_notice``
   * - P2
     - A counted broadcast reaches its own requester after the data, so the
       copy meets a core in M.
     - Serious
     - A core acks a counted broadcast exactly when it holds the line in S,
       SM included. The broadcast carries ``req_core``, so that a requester
       whose ReadUnique has completed in E or M ignores a late copy.
     - ``top_cnt_cross_upgrade``, ``msg_line``
   * - P3
     - An evicting core that forwarded from its eviction buffer acks a
       counted broadcast while its notice is still unanswered.
     - Moderate
     - An evicting core never acks a counted broadcast, in any eviction
       state.
     - ``top_cnt_cross_before``, ``top_cnt_cross_during``,
       ``top_cnt_cross_after``, ``msg_line``
   * - P4
     - A ReadUnique from a listed sharer of an owned entry was specified as a
       Grant without the owner's data.
     - Moderate
     - In pointer mode the owner is invalidated and the requester, whose copy
       equals the owner's, is granted M. The model forwards from the owner
       instead, and this case of the block is covered by simulation only.
     - ``top_ref_upgrade_s_of_o``
   * - N1
     - A notice awaited by a transaction reaches the home before its sender
       has served the transaction's named snoop. The home answers it at once,
       the core frees its eviction buffer, and the dirty data is lost or the
       requester gets no data.
     - Serious
     - A notice from a core that a named snoop of the transaction invalidated
       is answered only after that core's ack with ``evict_pending`` has
       arrived.
     - ``top_owner_wb_late``, ``trk_notice``, ``msg_await_early``
   * - N2
     - An owner evicting while it serves SnpFwdShared acks with
       ``evict_pending``. If that ack is awaited, the transaction waits for a
       notice that it never takes, while the notice waits for the line.
     - Serious
     - Only acks to named invalidating snoops (SnpInv, SnpFwdUnique,
       SnpToHome) create an await.
     - ``top_ref_evict_cross_fwd``, ``msg_await_every``

Design changes
--------------

These rows record a change to the architecture made during design, and a
fault found while the units were designed.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The architecture calls for an eviction queue searched by line. A queue
       that can fill lets a notice wait for space behind notices that wait
       for trackers, while the transaction that awaits it holds its tracker
       (S2, L1).
     - Serious
     - A core has at most one notice outstanding. The eviction queue has one
       entry per core, and the trackers claim queued notices by scanning it
       by line. This bounds the queue so that a notice never waits for space,
       and an awaited notice is found directly by its sender's entry.
     - ``ing_notice_pileup``, ``trk_notice``, ``top_notice_s2``,
       ``msg_line`` (a second notice from one core is an error)
   * - C2
     - A back-invalidation's counted broadcast has no requester, but its
       ``req_core`` field still names a core (core 0). A core that applied a
       requester rule to that field could ignore the broadcast while holding
       the line in S and keep its copy after the entry is freed.
     - Serious
     - A core acks a counted broadcast exactly when it holds the line in S,
       SM included, whatever ``req_core`` names (P2).
     - The core model of every top-level test acks by state alone. No test
       has core 0 among the counted sharers of a back-invalidated entry.
       The snoop now also names whom it serves (C10).
   * - C3
     - Same-ID I/O writes were passed to the home at once, and a write that
       held its line waited there for go until the older writes of its ID had
       committed. IDs 1 and 2 write lines X and Y in opposite orders, and the
       older write of each ID is overtaken by a replay, so each younger write
       holds the line that the other ID's older write needs, and neither
       commits. Short of a deadlock, such a write held a hot line for up to
       about 2,400 cycles under the mixed atomic and I/O traffic.
     - Serious
     - A same-ID write is passed to the home only once every older write of
       its ID holds its line, and the trackers report a write as soon as it
       is active. A write that holds its line then waits only for writes
       that hold theirs.
     - ``io_bridge`` (the issue rule, checked on every write), ``trk_home``
       (report before the acks). No top-level test forces the crossing.
   * - C4
     - In D4 the path from the corrected tags through hit select, victim
       choice and sharer encoding to the lock result, the victim claim and the
       tracker's line register did not fit in one cycle at the slow corner
       (unit synthesis: slack below zero on register paths and on every
       ``dir_trk_*_d4`` output).
     - Serious
     - The pipeline has seven stages. D4 registers hit select, victim choice,
       walk pass choice and sharer encoding. D5 applies the lock result,
       claims the victim line, records the way and posts the row write, and
       D6 registers the dispatch. The idle latency rises from seven to eight
       cycles, within the limit of eight. The lock search vector is corrected
       for one more cycle, the set hazard still ends at the posting stage, and
       the port rule counts every D5 operation that may write.
     - ``dir_pipe``, ``dir_pipe_bank``, ``trk_lock`` (release in D1 to D4),
       ``top_idle_latency``, ``pipe_two_lines``, ``pipe_no_correction``,
       ``pipe_no_port_rule``
   * - C5
     - The output arbiter let a waiting atomic result take the next line
       boundary, and a result counted as waiting in every cycle without a
       data credit. With results offered back to back and the mesh returning
       one data credit at a time, every credit went to a result and a read
       beat waited as long as the results kept coming (8,000 cycles and 2,015
       results with no line sent in ``out_amo_starve``).
     - Moderate
     - A result that is sent while a read beat waits at a line boundary
       leaves the next boundary to that line, so results and lines alternate.
       A read beat waits at most one cycle with a credit and an atomic result
       at most two, counted from the first offer.
     - ``out_amo_starve``, ``out_amo``, ``out_arb_order``
   * - C6
     - In the connected netlists the path from the count of the
       granted-request buffer through the pick of the presented request, the
       tracker unit's issue choice and its allocation to the new
       transaction's phase and ack count did not fit in one cycle at the slow
       corner (``make synth``: -452.7 ps). A plain register on the presented
       request would add a cycle to the idle latency, which is at its limit
       of eight. With the ingress part registered, the tracker unit alone
       still failed by 168.8 ps, from the D1 issue register through the set
       compare and issue choice (about 1,200 ps) and the pool's allocation
       (about 510 ps) to the new transaction's state.
     - Serious
     - Tracker part fixed. The pool registers the allocation, the operation's
       fields and both offered trackers in D0, and writes the tracker in D1,
       when the state, lock, home and busy units also clear their per-tracker
       state. A tracker being written is not offered, so one allocation a
       cycle and the idle latency are kept. The class accounting still takes
       the allocation in D0, nothing reads a new tracker before its lookup
       reaches D5, and the core busy report counts the tracker being written.
       A D5 path, hidden before behind the D0 path (-52.5 ps), ran from the
       operation's tracker through the lock result to the head's ack count.
       The state unit now prepares the count with and without the head's
       notice, and the lock result selects. The tracker pool registers its
       class checks and the free count offered to the ingress, which
       therefore see a release and a quota write one cycle late.
       Ingress part closed. The ingress presents from a register
       prepared a cycle ahead for both outcomes of the take, so the idle
       latency stays at eight cycles. A first form of this register used the
       previous cycle's refusals and let the queue head of a core issue in
       the first cycle of the core's refusal, against the leave rule of the
       register chapter (``top_leave_transit``). The refusal is now applied
       in the presented cycle, from a one-hot register of the presented core
       against ``ctrl_ing_refuse``, so no request of a refused core is
       presented from the cycle its bit is set, a buffered resend included.
       The take logic reads ``trk_ing_core_ready`` rather than the late
       valid, and the buffer's refusal flags read a copy of the refusals one
       cycle late. Measured apart, before wires at the slow corner
       (``make synth``): the worst path inside the tracker unit on the
       tracker change alone has +141.0 ps (D1 issue register through the
       issue choice to the notice unit's claim register), and the worst path
       through ``ing_trk_core_valid`` on the ingress change alone has
       -11.9 ps (buffer head flag through the refusal check). Together, in
       the full run of ``b3205aa``, no path fails (+154.1 ps before wires,
       worst from a tracker's line in the pool to the re-issue arbiter).
     - ``make synth``, ``trk_pool_prove``, ``top_idle_latency``,
       ``top_read_bw``, ``top_leave_transit``, ``top_leave_transit_new``,
       ``ing_leave_first``, ``trk_quota_live``
   * - C7
     - The bridge's write buffer offer kept its line while the I/O class was
       refused, at its reserve with the shared lines taken. The core class
       held its reserve and every shared line and the I/O class its reserve,
       so the eviction class found only three free lines besides the one the
       bridge's offer kept, and was refused the fourth line of its reserve.
     - Minor
     - The bridge's offer is withdrawn while the I/O class may not take a
       line, and that line becomes a candidate for the pipeline's offer.
     - ``mem_wdb``, ``mem_wr_offers``
   * - C8
     - Laid out alone, ``lhn_dir_resolve`` missed setup at the slow corner by
       68.8 ps. The path ran from the retired-way markers through the victim
       key and compare tree, then selected the tag and sharer words of the
       chosen way out of the 16-way row for the D5 victim registers.
     - Moderate
     - The victim unit carries each way's tag, sharer word and owner flag
       along with its key through the compare tree, so the data of the chosen
       way leaves the tree with it. Only the walk pass, whose way comes from
       the lookup, still selects from the row. Unit synthesis of the stage
       alone gives +100.3 ps before wires (``syn/synth.sh lhn_dir_resolve``).
     - ``dir_victim`` (data of the chosen way checked), ``dir_pipe``,
       ``dir_pipe_bank``
   * - C9
     - ``lhn_io_wr`` formed its request and go tags as the write bit joined
       to an operation number of ``OpW`` bits. With fewer than 16 operation
       numbers, as in the ``io_wr`` proof at 4, the tag was three bits wide
       and was widened with zeros, so the write bit landed in bit 2 and the
       tag named a read operation.
     - Minor
     - The write bit is placed in bit ``IoTagW-1`` above an operation number
       widened to ``IoOpW`` bits. Elaboration stops when the operation count
       does not fit ``OpW`` or ``OpW`` does not fit the tag, and the bridge
       checks that each direction's operations fit ``IoOpW``.
     - ``io_wr_prove`` (tags of every request and go), ``io_bridge``
   * - C10
     - An I/O write and a ReadUnique of core 0 with transaction 0 wait on
       one counted line. Every snoop of an I/O operation or a
       back-invalidation named core 0 with transaction 0 as its requester,
       so the write's counted broadcast was identical at the flit to the one
       the ReadUnique would send, and the reference model gave it to the
       ReadUnique (T9).
     - Minor
     - The snoop names whom it serves. ``req_kind`` tells a core request
       (``SREQ_CORE``, with its core and ``txn``) from an I/O operation
       (``SREQ_IO``, with the bridge's operation number) and a
       back-invalidation (``SREQ_HOME``), and a core acts on ``req_core``
       and ``req_txn`` only for ``SREQ_CORE``. The reference model binds
       every snoop by its kind.
     - ``top_chain_io_core0``
   * - C11
     - Fifteen lines held in E and a marker fill a set. A ReadShared of
       another line is served as unknown, so it needs a write data buffer
       line for the dirty data of its full-ack broadcast, and its victim has
       an owner, so the back-invalidation needs a second line. The pipeline
       is offered one line a cycle and replayed the miss on that condition,
       which never changes, so the request was never answered.
     - Serious
     - The victim goes first. When the miss has everything else it needs,
       D5 claims the victim with the offered eviction-class line, writes the
       victim's way invalid and replays the miss, which then allocates the
       freed way and takes one line for itself. A pass still takes at most
       one offered line, so the class shares and reserves are kept.
       ``a_replay_progress`` checks that an operation whose resources are
       all offered becomes active or claims its victim.
     - ``dir_ecc``, ``dir_pipe``, ``dir_pipe_bank``, ``top_marker_full_set``,
       ``top_marker_full_set_unique``, ``top_marker_lost_full``

Findings of the top-level tests
-------------------------------

These rows record faults that the top-level tests found in the integrated
design, and the fixes now in it.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - An owner's WriteBack reaches D4 before the owner's ack with
       ``evict_pending`` to the head's SnpFwdUnique. It was chained behind
       the head and answered only after the head released, while the head
       waited for it, so the line hung.
     - Serious
     - The head takes the notice and parks it on its own tracker, which
       answers once the sender's ack is in (N1).
     - ``top_owner_wb_late``, ``trk_notice``
   * - T2
     - A notice reaches D4 while the head of its line has been issued or
       woken but is not yet active. It was chained without being judged, so
       a counted or full-ack head waited for an ack that the evicting core
       never sends.
     - Serious
     - Such a notice is replayed without the lock and is judged once the
       head is active. An ``evict_pending`` ack also finds a notice of its
       core already waiting on the line.
     - ``trk_notice`` (woken-head case), ``top_random_2``, ``top_mix_3``
   * - T3
     - While a re-issue waits for its set, new requests of that set are held,
       and a core queue head of that set held every new request behind it.
       With one set hammered the other cores fell to 45% of their request
       rate.
     - Serious
     - A core queue head of the blocked set is answered with Retry, and its
       resend waits in the granted-request buffer, which passes over resends
       of the blocked set.
     - ``ing_blocked_head``, ``top_hot_set``, ``top_hot_set_2``
   * - T4
     - With one set hammered, requests to its lines waited just over 2,000
       cycles. An operation replayed on the set hazard still counted as
       holding its set, so the next operation of the set replayed behind it,
       and the trackers released a staged re-issue while the previous row of
       the set still sat in the bank's posted slot. Only about one pass in
       eight cycles did useful work for the hot set.
     - Serious
     - A replayed operation no longer holds its set in the D1 comparison. A
       staged re-issue or walk pass waits for the operations that hold its
       set through D5 and leaves out those the set hazard will replay, as
       far as the sets in flight tell, so a wrong guess costs one replay.
     - ``top_hot_set``, ``top_hot_set_2``, ``top_hot_load_1``,
       ``top_hot_load_2``, ``dir_pipe``
   * - T5
     - A core that took credit grants and never resent them stayed busy for
       ever, so its leave never finished, and its grants kept their places
       in the grant count, which starves the other cores of grants.
     - Serious
     - From the refusal of a leaving core its grants no longer count as
       busy and give their places back one a cycle. A granted resend that
       arrives after that is answered ``RSPO_ERROR`` from the core queue
       without taking a place.
     - ``top_leave_grant_unused``, ``ing_leave_unused``,
       ``ing_leave_stale_join``
   * - T6
     - Core traffic, atomics and I/O on 64 lines in four directory sets kept
       25 or more trackers waiting for the one re-issue stage. The stage took
       the round-robin head whatever its set and then waited for the set, so
       it staged about one re-issue in 3.3 cycles, and every chain hand-off on
       a hot line waited 130 to 220 cycles there. Requests waited over 2,000
       cycles in every seed of the mix.
     - Serious
     - Woken chain heads are staged ahead of other re-issues, and a re-issue
       whose set will be clear in the next cycle is staged when the head's
       set is not. Either preference passes over the others at most three
       times in a row. The mix runs about a third more requests, and seeds 1 to
       8 keep 0 to 6 waits over 2,000 cycles each.
     - ``top_amo_io_mix_1`` to ``_3``, ``_6`` and ``_8``, ``top_hot_set``
   * - T7
     - Under the mix of T6 single re-issues waited 800 to 1,500 cycles for
       the stage while other trackers were staged, and core requests waited
       over 2,000 cycles. Each preference of the stage was served by a
       round-robin pointer, and a pointer passes over a tracker whose set is
       busy at its turn, so no wait had a bound. A walk pass of the staged
       set could also take the set each time it cleared.
     - Serious
     - Every waiting re-issue ages in ticks of 32 issue cycles and is overdue
       after seven. While one is overdue the stage takes only overdue ones,
       round-robin. The stage is urgent while it holds or hides an overdue
       re-issue or after 15 issue cycles, and a walk pass of its set then
       gives up its turn. A re-issue request issues after at most 1,112
       issue cycles of waiting, which ``lhn_trk_issue_chk`` asserts in
       parts. Outside the overdue rule a re-issue whose set is clear goes
       first, with woken heads first within each group. The bound holds, but
       the mix still overloads its four sets, so some requests on a hot line
       wait over 2,000 cycles in runs outside the suite: seed 7 of
       20,000 cycles (seven requests on one line) and seed 1 run for
       60,000 cycles (two requests).
     - ``top_amo_io_mix_1`` to ``_3``, ``_6`` and ``_8``, every test through
       the checker's bounds
   * - T8
     - With eight or more trackers replaying in D5 for want of an
       eviction-class buffer line, each came back to the re-issue stage every
       eighth cycle and the stage was never empty. A new core request or I/O
       operation issued only while the stage was empty or its set was in D1 to
       D5, so atomics of other cores waited as long as the replays lasted,
       although the core class had free reserved lines (``top_io_wdb_full``,
       phase 1).
     - Moderate
     - A staged re-issue that is not urgent takes turns with waiting new core
       and I/O requests of other sets. An urgent stage does not, so the bounds
       of the re-issue stage are unchanged.
     - ``trk_*`` unit tests, ``top_io_wdb_full``, ``trk_issue_bound``
   * - T9
     - With a changed re-issue order, ``top_amo_io_mix_1`` reported a memory
       write that no transaction produced, a ReadUnique named by two trackers
       and an I/O write answered before its snoops, all on one line. The
       design was correct. A woken Evict wrote the counted entry in D5 and
       released the line, the woken I/O write read that entry in D1 eleven
       cycles later, invalidated it and sent a counted broadcast, and core 0's
       ReadUnique, chained behind the write, then missed and read the written
       line. The reference model gave the write's broadcast to the
       ReadUnique, because an I/O operation names core 0 with transaction 0
       and the two broadcasts are identical at the flit.
     - Checker only
     - The snoop flit now names whom it serves in ``req_kind``, and an I/O
       operation's snoops carry the bridge's operation number, so the two
       broadcasts differ at the flit. The reference model binds every snoop
       by its kind (C10).
     - ``top_chain_io_core0``
   * - T10
     - In ``top_hot_load_2`` a ReadUnique that missed in the hammered set
       chose a victim in EM with one holder and was replayed in D5 because
       the back-invalidation spare was not ready. Its lock entry recorded the
       victim's way, and the line lock took every recorded way as locked, so
       the next miss of the set passed over that victim, whose line had no
       transaction, and back-invalidated an entry with two holders. A way
       left invalid by its own transaction and allocated to another line
       stayed locked in the same way until the older entry released.
     - Minor
     - A way is locked only by an entry whose own line is known to be in it,
       the condition of the held-way mask, so a replayed miss holds no
       victim's way. The longer wait of ``top_hot_load_1`` after the change
       was traced to no fault of the lock. Its seven requests were retried
       for want of a tracker, joined the chain of hot line 0x64001 about
       1,000 cycles after they arrived, and were then served in chain order
       while every ReadShared of the line, which had no owner, read memory
       (162 cycles on average).
     - ``top_hot_load_2``, ``top_hot_set``, ``top_hot_set_2``,
       ``top_cov_victim_counted``, ``top_cov_victim_unknown``,
       ``top_cnt_backinv``, ``top_ecc_uncorr_tag``, ``trk_*`` unit tests,
       ``top_hot_load_1``
   * - T11
     - In ``top_hot_line_4`` a ReadUnique waited over 2,000 cycles on hot
       line 0x50018. Writes steered by the broadcasts seen at the port put 34
       ReadUniques and 5 ReadShared on the line between cycles 53,000 and
       55,000, while ReadShared transactions of the shared line read memory
       for 133 cycles on average, so 33 entries were on the line when the
       request joined. Every one ahead of it was served first, none behind
       it, and its wake came 3 cycles after its predecessor released.
     - Test load only
     - None in the design. The chain served one ReadUnique every 61 cycles,
       and the load lies outside the workload mix, for which the 2,000-cycle
       bound is stated. The hot-line runs are held to the wait rule of a line
       (T12) in place of the fixed bound.
     - ``top_hot_line_1``, ``top_hot_line_4``
   * - T12
     - The random mix of atomics and I/O on four directory sets offers a hot
       line 9 to 12 requests per 1,000 cycles against 6 or 7 completions, so
       a ReadShared on that line waits over 2,000 cycles with every request
       served in chain order. The 2,000-cycle bound is stated only for the
       workload mix at 60% load, and nothing bounded the wait at this load.
     - Specification
     - The concurrency chapter states the wait rule of a line: a request
       waits at most for the operations ahead of it on its line, each within
       a transaction time, plus the order window, all decided at the ports.
       ``lhn_tb_wait_chk`` checks it.
     - ``top_amo_io_mix_1`` to ``_8``
   * - T13
     - With every shared write-buffer line held and the I/O class one line
       below its reserve after a release, the pipeline's offer was open to the
       I/O class while the bridge's offer was withdrawn. The bridge offered
       again in the next cycle, and the pipeline's I/O-class take of its offer
       and the bridge's take landed in one cycle on the same reserved line, so
       21 lines were held beyond the reserves against 20 shared and the
       eviction class got 3 of its 4 reserved lines until a release.
     - Minor
     - The pipeline's offer is open to the I/O class under its reserve only
       while two or more reserved lines of the class are free. The last one
       is left to the bridge, which fills the reserve alone.
     - ``mem_wdb_share``, ``mem_wdb``, ``shares_kept_a`` in every test
   * - T14
     - The same test and seeds gave other traffic on the synthesized netlist
       than on its RTL (``top_random_1``, 7,445 requests against 7,500) and on
       two builds of one RTL (``top_amo_io_mix_1``, 5,382 against 5,351). The
       testbench models drew from one random stream and exchanged messages
       and credits at the edge at which they read them, so the traffic
       followed the order in which a build ran the processes of one edge.
     - Checker only
     - Every model draws from a random source of its own, the core models
       and per-core drivers step in one process in core order, messages of
       one cycle are taken in sender order, and the models read the slice's
       outputs through copies taken at the falling edge.
     - ``+port_digest`` of ``top_random_1`` equal on the RTL and the release
       netlist, six tests equal on two builds and two simulator seeds
   * - T15
     - Cores 2 and 1 sent ReadShared misses on consecutive cycles, and the
       memory returned the first ID's beat 0, the second ID's beat 0 and then
       both beats 1. The memory interface passed R beats to data out in
       arrival order, so the mesh saw beat 0 of core 2, beat 0 of core 1 and
       then the two beats 1. The output arbiter takes the line boundary from
       the last beat it sent, so with 48 cores keeping read misses in flight,
       the memory interleaving its R beats and an AMO_ADD every 50 cycles, a
       result waited past ``amo_dat_wait_bound`` after about 6 us.
     - Serious
     - ``lhn_mem_rd`` queues a line for data out only as its two beats in
       consecutive cycles. A line whose beats arrive back to back still cuts
       through, and any other line is queued once its beat 1 is in and read
       back from the read data buffer in two consecutive cycles. The output
       arbiter is unchanged. ``lhn_mem_if_chk`` asserts the pairing at the
       output queue and on data out.
     - ``mem_rd_interleave``, ``mem_rd``, ``top_rdata_interleave``,
       ``top_rdata_interleave_amo``
   * - T16
     - The mesh returns one snoop credit after reset and then none for 3,000
       cycles, while 64 cores each send two ReadShared to lines owned
       elsewhere. The trackers issue the 128 forwards on consecutive cycles,
       and ready admitted one more operation than the 16-entry dispatch queue
       could hold, because its slack of 6 left out one of the seven
       operations that the registered count does not yet show. The queue
       refused the 17th dispatch, and its ReadShared never completed.
     - Serious
     - ``PipeSlack`` is derived from the issue stage, the dispatch stage and
       the cycle the count takes to register, which gives 7. The bound
       checker asserts that the count and the cycles with ready asserted in
       that window never exceed the queue, and the ``snoop_issue`` proof
       issues from the trackers' side in D0 and dispatches in D6.
     - ``shr_snp`` (credit hold), ``top_snoop_credit_hold``,
       ``top_snoop_credit_random_1``, ``snoop_issue``
   * - T17
     - On a reduced build with eviction reserve 1, default quota 2 and one
       tracker kept from back-invalidations, the idle slice holds the spare. A
       ``TRK_QUOTA`` write of the eviction quota to 1 was accepted, the spare
       kept the only tracker of the quota, and a core's Evict was never
       answered. At full size a quota lowered to the reserve behind a spare
       reserved after several notices left the notices one tracker short of
       what the keep rule gives them.
     - Serious
     - The pool counts the spare's place among the back-invalidations. An
       idle spare whose place leaves fewer than ``EvictKeepFromBi`` trackers
       of the current quota is not offered and is freed in the same cycle. A
       claimed spare keeps its tracker.
     - ``trk_spare_quota``, ``trk_reduced_spare_quota``,
       ``top_reduced_evict_quota``, ``trk_pool_prove``, ``trk_pool_prove_keep``
   * - T18
     - A set holds 16 lines and a tag error in way 5 makes that way a marker.
       An I/O read, I/O write or atomic of another line is served as unknown
       and leaves the unknown entry invalid, with no allocation, and its pass
       wrote the invalid entry into way 0, the way select of a miss. Line 0
       lost its entry while core 0 held it. With the error in way 0 the
       marker itself was erased, so a later read of the lost line came from
       memory without a snoop and its WriteBack was answered
       ``RSPO_WB_DONE``.
     - Serious
     - An operation writes an entry only into the way it hit or the way it
       allocated, so a marked miss that does not allocate writes no way.
       ``a_write_own_way`` checks the rule.
     - ``dir_ecc``, ``dir_pipe``, ``dir_pipe_bank``, ``top_marker_tag_way5``,
       ``top_marker_tag_way0``, ``top_marker_writeback``,
       ``top_marker_io_write``, ``top_marker_io_partial``, ``top_marker_amo``
   * - T19
     - The eviction quota is written to 64 and every snoop is held at the
       cores, so the 16 snoop credits stay in the mesh. Four directory sets
       are full of lines held in S by one core each, and 48 cores send
       ReadShared misses to those sets. Each miss claims the spare for its
       victim, and the spare is refilled while the eviction class stays
       ``EvictKeepFromBi`` (4) trackers below its quota. The victim queue of
       the back-invalidation engine has 16 entries and no ready, so the 33rd
       victim was refused and its back-invalidation lost
       (``victim_queue_no_overflow`` at cycle 1,302 of seed 1).
     - Serious
     - The tracker unit counts the victim queue's entries from its push and
       pop and offers the spare only while the queue has an entry for one
       more claim, counting a claim in D5 whose push is in D6. A miss whose
       victim finds no entry replays as if no spare were free, and a pass is
       revisited. ``lhn_tracker_chk`` asserts that every claim leaves its push
       an entry.
     - ``top_bi_queue_held``, ``trk_victim_room``
   * - T20
     - On a reduced build with eviction reserve 1 and one tracker kept from
       back-invalidations, ``TRK_QUOTA`` set the eviction quota to its
       reserve of 1, which is accepted. The spare was then taken only while
       the eviction usage plus ``EvictKeepFromBi`` was below the quota, so it
       was never taken and ``EVICT_USED`` read 0 on the idle slice. A
       ReadShared that missed in a full set was replayed with no snoop and no
       memory read for 5,000 cycles, and a sweep of one way did not finish in
       100,000 cycles. A leave scan waited for the same reason. Each waited
       for as long as the quota stayed at 1.
     - Serious
     - The package stops elaboration in both configurations unless
       ``EvictKeepFromBi`` is above zero and below ``ReserveEvict``, so every
       accepted eviction quota leaves the spare and a walk a tracker. The
       reduced build has quotas 3, 2 and 3 with reserves 1, 1 and 2.
       ``lhn_trk_pool`` checks the same rule of ``EvictKeep`` and
       ``EvictReserve``.
     - ``top_reduced_evict_reserve_victim``,
       ``top_reduced_evict_reserve_sweep``,
       ``top_reduced_evict_reserve_leave``,
       ``top_reduced_evict_reserve_notices`` and their ``top_evict_reserve_*``
       twins at full size, ``top_reduced_quota_step_all``,
       ``top_quota_step_1`` to ``_6``, ``top_reduced_random_evict_reserve_1``,
       ``top_reduced_amo_io_mix_evict_reserve_1``,
       ``top_random_evict_reserve_1``, ``trk_reduced_spare_at_reserve``,
       ``trk_spare_at_reserve``, ``no_bi_offers_spare``, and the
       end-of-test ``TRK_USAGE`` check of every top-level test
   * - T21
     - The tag word of one way of a full set is lost (uncorrectable error)
       while its line is held by four cores, at an eviction quota of 8. Four
       earlier conflict victims hold eviction-class trackers, so a ReadShared
       of the lost line finds no spare and replays while it keeps the line's
       lock. The four holders' notices replay behind that head on
       eviction-class trackers. The spare was taken only while the whole
       eviction usage, notices included, plus ``EvictKeepFromBi`` was below
       the quota, so once the victims finished the notices kept it out, and
       the read and the notices waited for each other.
     - Serious
     - Only back-invalidations that run, the spare counted, are kept from the
       last ``EvictKeepFromBi`` trackers of the quota, and ``lhn_trk_pool``
       counts them apart from notices. While no spare is held and the counted
       back-invalidations leave it room, notices never take the last tracker
       of the quota, and the other classes and the notices leave the spare a
       tracker of the pool. Notices otherwise keep ``EvictKeepFromBi``
       trackers against the counted back-invalidations. The spare may take a
       tracker beyond a lowered quota while the class holds no counted
       back-invalidation. Notices that wait behind a request that needs the
       spare can then never keep it out, so a back-invalidation can start at
       the latest once one of the counted ones ends. The tracker owed to the
       spare made the claim in D5 reach the adders of the registered class
       checks, so each check is registered with and without it and
       ``spare_valid_q`` selects in the next cycle. The notice's quota check
       selects between two compares made from flops.
     - Top level: ``top_review_marker_notice_reserve``,
       ``top_review_marker_notice_default``,
       ``top_reduced_review_marker_notice_reserve``,
       ``top_reduced_review_marker_notice_default``,
       ``top_notice_spare_low``, ``top_notice_spare_high``,
       ``top_notice_spare_large``,
       ``top_notice_spare_random_1``, ``top_reduced_notice_spare``,
       ``top_reduced_notice_spare_random_1``, ``top_notice_pool_shared``,
       ``top_notice_pool_lower_held``, ``top_notice_pool_lower_mid``,
       ``top_notice_pool_recovery_reserve``, ``_mid`` and ``_default``,
       ``top_notice_pool_recovery_random_1`` to ``_3``,
       ``top_reduced_notice_pool_shared``,
       ``top_reduced_notice_pool_lower_held``,
       ``top_reduced_notice_pool_lower_mid``. Unit: ``trk_notice_spare``,
       ``trk_notice_spare_q16``, ``trk_reduced_notice_spare``,
       ``trk_reduced_notice_spare_q3``, ``trk_spare_lowered``,
       ``trk_reduced_spare_lowered``, ``trk_spare_pool_room``,
       ``trk_reduced_spare_pool_room``. Formal: ``trk_pool_prove``,
       ``trk_pool_cover``, ``trk_pool_prove_keep``,
       ``trk_pool_cover_keep``. Mutants ``m37`` (a notice check without the
       tracker owed to the spare) and ``m38`` (the spare's keep check on the
       whole eviction usage).
   * - T22
     - Found by reading the pool once T21 was fixed, with no run. A
       back-invalidation that a sweep or leave scan queued behind a busy line
       still counted against ``EvictKeepFromBi`` while it waited in the
       line's chain. When the head of that line is a miss that needs the
       spare, queued back-invalidations that hold the quota less the keep (4
       of a quota of 8, or 1 of a quota of 2 on the reduced build, within
       the walk's half of the quota) keep the spare out, and the head and the
       queued back-invalidations wait for each other.
     - Serious
     - A back-invalidation leaves the count in the cycle a walk queues it
       (``trk_bi_q`` cleared and ``used_bi_q`` lowered). Queued
       back-invalidations stay bounded by the walk, which starts a pass only
       while the whole eviction usage plus ``EvictKeepFromBi`` is within the
       quota and it holds less than half of the quota.
     - ``trk_pool_prove`` and ``trk_pool_prove_keep``, whose harness drops a
       queued back-invalidation from its own count and checks ``used_bi_q``
       against it. No simulation test was written for this case.
