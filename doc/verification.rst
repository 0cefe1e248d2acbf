Verification
============

The top-level testbench (``tb_top``) places the slice among behavioural models
of its surroundings: 64 MOESI core models, a mesh model, an AXI memory model,
an AXI I/O master and an APB master. A transaction-level reference model of
the home and a global checker watch every port. All models are SystemVerilog
modules with tasks, written from the interface and protocol chapters, and run
on Verilator. Tests are selected with ``+test=<name>`` and print one line,
``RESULT <name> PASS`` or ``RESULT <name> FAIL <reason>``.

Testbench models
----------------

.. list-table::
   :header-rows: 1

   * - Model
     - Instance
     - Behaviour
   * - Core
     - ``core[0]`` to ``core[63]``
     - Private cache with the core states and transitions of the protocol
       chapter, random traffic and random evictions, at most four requests
       and one eviction notice outstanding.
   * - Mesh
     - ``u_mesh``
     - Credited channels in both directions, a random delay per message and
       per destination, delivery in any order, fan-out of multicast and
       broadcast snoops, and the broadcast delivery report.
   * - Memory
     - ``u_mem``
     - AXI4 slave with random read latency and random backpressure on every
       channel. It returns read data a burst at a time, or with the beats of
       different IDs interleaved (``u_mem.r_order``). Its contents start
       from a fixed pattern per line.
   * - I/O master
     - ``io``
     - AXI4 master with bursts of any type, size and length, several IDs
       outstanding, random R and B backpressure and per-ID order checks.
   * - APB master
     - ``apb``
     - ``wr``, ``rd`` and ``poll`` tasks, with the wait states and PSLVERR of
       the last access. ``expect_wr`` and ``expect_rd`` check the outcome of
       one access, and ``poll_bits`` polls masked bits up to a limit.
   * - Reference model
     - ``u_ref``
     - Predicts and checks every output of the slice (see below).

The traffic of a test depends only on the test, its seed (``+seed=``) and the
design, not on the build or the simulator seed. Every model draws from a
random source of its own, a splitmix64 generator seeded from the test seed and
a fixed source number: one for the test processes, one each for the mesh,
memory and I/O models and the load driver, and one for every core model and
every per-core test driver. Verilator's ``$urandom`` is not used. The core
models and the per-core test drivers are clocked from one process of
``tb_top``, the drivers first and then the cores, each in core order, and
messages that different processes send in one cycle are taken by the mesh and
by a core in sender order (the mesh first, then by core number). A credit
owed to the slice for a copy that a core took is returned from the next cycle
on. The mesh, memory and I/O models read the slice's outputs through copies
taken at the falling edge, where they have settled whatever order a build
gives the slice's flops and the models. Test processes draw from the test
source and rely on the simulator resuming them in a fixed order, which
Verilator does. With ``+port_digest`` a test prints, before its result line,
the number of events and two 64-bit digests per port group (mesh in, mesh
out, memory, I/O, APB): one of the cycle and kind of every valid flit, credit
pulse, AXI transfer and APB access, and one that adds their payloads.

Core model
~~~~~~~~~~

A core holds each line in I, S, E, M or O. A request in flight is kept
beside the copy it started from, so SM and OM are a copy in S or O with a
ReadUnique outstanding, and IS and IM are no copy with a request outstanding.
An eviction moves the line into the core's eviction buffer and sends Evict
(from S or E) or WriteBack (from M or O). The buffer keeps the data of an E,
M or O line until the home answers. A core sends a new notice only after the
previous one has been answered, so the random eviction logic, the capacity
limit and the ``evict`` tasks wait for the answer first.

A core accepts a message only when it processes it, and it processes every
due message in the cycle it becomes due, in any order. A full-ack broadcast
for a line whose notice is unanswered stays in the mesh until the answer
arrives and is then taken, so the core acks it after its notice. Snoop
service follows the core transitions table of the protocol chapter:

.. list-table::
   :header-rows: 1

   * - Snoop
     - Core state
     - Action
   * - counted broadcast
     - S, including SM with forwarded data already in
     - invalidate, ack held
   * - counted broadcast
     - I, IS, IM, any eviction state, or E or M after the core's own
       ReadUnique (``req_kind`` is ``SREQ_CORE`` and ``req_core`` names the
       core)
     - ignored
   * - counted broadcast
     - E, M or O otherwise
     - protocol error
   * - full-ack broadcast
     - I, IS, IM
     - ack, not held
   * - full-ack broadcast
     - S, E, SM (M, O, OM)
     - invalidate, ack held (with the line as two ``DAT_SNOOP`` beats to the
       flit's ``slot``)
   * - full-ack broadcast
     - notice unanswered
     - not taken until the answer
   * - SNP_INV
     - S, O, SM, OM, EV_S, EV_O, EV_INV
     - invalidate, ack (with ``evict_pending`` from an eviction state)
   * - SNP_INV
     - E, M, EV_E, EV_M
     - protocol error
   * - named forward, SnpToHome, SnpCopy
     - owner, or eviction buffer with data
     - as the protocol chapter, ``evict_pending`` from the buffer
   * - named forward, SnpToHome, SnpCopy
     - no data
     - protocol error, ack not held

``evict_pending`` is set only in acks to named snoops. Notice answers are
checked against the buffer: ``RSPO_EVICT_ACK`` only after Evict,
``RSPO_WB_PULL`` only while the buffer holds the data of a WriteBack, and
``RSPO_WB_DONE`` only after a WriteBack whose buffer a snoop has emptied.
Every other answer, a Grant to a core without a copy, data in a state that
the request cannot take, a second beat of one data half and a forward whose
``req_kind`` is not ``SREQ_CORE`` are protocol errors. A request or notice open for more than 2,000 cycles is an error.

Mesh model
~~~~~~~~~~

Every message gets its own delay, drawn between ``mesh_cfg.delay_min`` and
``mesh_cfg.delay_max``, and a core or the home takes any message whose delay
has passed, so messages between one pair of endpoints are reordered. A snoop
is copied to every core set in ``dest``, each copy with its own delay. When
every copy of a broadcast has been accepted, the mesh returns one snoop credit
and sends ``RSPI_BCAST_DONE`` with the flit's ``bslot`` to the home. A
broadcast slot reused before its delivery report has reached the home, a
broadcast opcode in a named form, a named opcode in the broadcast form and an
undefined ``req_kind`` are errors. The flit trace shows the requester fields
as ``req_kind`` defines them.

The mesh, the core models and the memory model reset with the slice, so every
message in flight is dropped when ``rst_n`` falls. A core model can still take
a message at the clock edge on which reset is asserted, and the global checker
is therefore cleared at the following falling edge.

The mesh returns ``mesh_cfg.out_credits`` credits per outbound channel after
reset and one credit per accepted flit, held back at random with
``mesh_cfg.credit_bp_pct``. The first credit is driven on the second rising
edge after ``rst_n`` rises, so that the slice samples it on its first edge out
of the synchronized reset. A pulse driven one edge earlier reaches the slice
while it is still held in reset and is lost, as the interface chapter
requires, which left an idle slice with 15 of 16 credits on every outbound
channel. It counts the credits that the home returns and
flags more than ``CoreQueueDepth``, ``EvictQueueDepth`` (64),
``RspInCredits`` or ``DatInCredits``. Every flit that the slice sends is
counted by channel and opcode, and every broadcast is logged with its send
cycle and the cycle of its delivery report.

A test can withhold snoop credits, the initial ones included. With
``u_mesh.snp_hold`` set, no snoop credit is returned once
``u_mesh.snp_hold_after`` have been returned since reset. With
``u_mesh.snp_window_max`` set, returns stop for windows of
``snp_window_min`` to ``snp_window_max`` cycles, each after
``snp_gap_min`` to ``snp_gap_max`` cycles of normal returns. The windows draw
from the mesh's random source only while they are enabled, so a test that
does not use them keeps its traffic. The reference model's limit on open
transactions pauses while ``snp_hold`` is set, as it does for a hold rule.

In every test the mesh checks the order of the data-out channel. The next
flit after a ``DAT_READ`` beat must be the other beat of the same line (same
``dst``, ``txn`` and ``htag``), and any other flit sent between them is an
error. Cycles without a flit may separate the two beats.

I/O master
~~~~~~~~~~

The I/O master (``io``) keeps a queue per AXI channel. A burst is queued by
``axi_wr_start`` or ``axi_rd_start``, which return a handle, or by ``axi_wr``
and ``axi_rd``, which wait for the response. Write data is either a given line
pattern, placed by byte address, or random, and ``byte_mask`` clears strobes
by line offset, so one mask gives the same partial write on every line of a
burst. An address is presented in the cycle after it is queued, and the data
of a write follows in AW order once its address is presented.
``valid_gap_pct`` inserts idle cycles before addresses and data beats, and
``bready_bp_pct`` and ``rready_bp_pct`` drop the response readies at random.

Every B response and R beat is matched to the oldest open burst of its ID.
The following are errors: a response for an ID with no open burst, RLAST on
the wrong beat, a B response before the last W beat, a response code other
than the one the test expects, data on a SLVERR read beat, an R beat of
another burst before the last beat of the burst being returned, a B or R
response that changes or drops before it is accepted, and a burst open
for more than ``timeout`` cycles (4,000). The OKAY read data of each line is
handed to the global checker with the bytes it carries, once the burst has
moved past the line. A reset cancels every burst already presented. Bursts
queued but not yet presented stay queued, so a test can queue an access during
reset and have it presented in the first cycle after.

Reference model
---------------

The reference model keeps the directory entry of every line as the home
action tables of the protocol chapter predict it, in pointer, counted or
unknown mode. A transaction is created when its request or notice arrives at
the request port and is ordered on its line by its first output (a snoop,
answer, data beat or memory read). Its expected snoops, answer, memory read
and final entry are predicted from the entry at that point, and the final
entry is written at once. The entry turns counted at the fifth holder, a
counted count falls with every notice from a counted sharer that runs on its
own, the entry returns to pointer mode (owner only) or becomes invalid when
the count reaches zero, and an unknown entry is rebuilt as pointer mode with
the requester as owner by its next ReadShared or ReadUnique. A miss in a set
with an unknown-tag marker is predicted as a hit on an unknown entry until the
marker clear. A ReadShared or ReadUnique then allocates its entry, an atomic
or I/O operation writes none, and a WriteBack is pulled. The entries of the
other lines of the set are unchanged.

.. list-table:: Checks of the reference model
   :header-rows: 1

   * - Output
     - Checked
   * - named snoop
     - opcode, destination, ``comp_follows``, ``req_kind`` and requester, one
       snoop per core
   * - counted broadcast
     - form, mask (domain mask less the owner), ``req_kind`` and requester,
       ``comp_follows`` set exactly when the requester gets Comp,
       broadcast slot free, expected acks handed to the global checker
   * - full-ack broadcast
     - form, mask (domain mask), ``req_kind`` and requester, ``comp_follows`` as for a counted
       broadcast, slot free, one ack from every core
       in the mask, at most one core with dirty data, data to the flit's slot
   * - Comp, Grant
     - after every named ack, every counted ack and the broadcast, granted
       state
   * - read data
     - state, ``comp_follows``, data equal to memory at the time of the read
   * - memory read
     - one per read that needs it, ARID equal to the tracker in the home tags
       of the transaction's other outputs, never ahead of a captured or
       pulled write, and for a deferred read (counted ReadUnique of a DST_S entry, every
       read of an unknown entry) only after every ack, awaited notice,
       captured line and pulled write-back
   * - memory write
     - data equal to the captured or pulled line merged by strobes
   * - notice answer
     - opcode from the entry, or as the transaction that takes the notice
       (awaited, absorbed by a counted or by a full-ack broadcast); an awaited
       notice only after its sender's ack with ``evict_pending``; a pulled
       notice during a full-ack broadcast carries that broadcast's home tag
       and slot
   * - line lock
     - no transaction on a line starts while another holds it, and a
       transaction that broadcast holds the line until its delivery report
   * - victim
     - a back-invalidation only in a full set, on the entry with the fewest
       holders (counted: sharers and owner, unknown: 64). A set is full when
       its entries and markers fill every way that is not retired.

A miss allocates its entry in the pipeline but is seen first at its memory
read, which can follow its victim's snoop and the answers to notices of the
set that were ordered after it. A back-invalidation is therefore accepted as a
victim while the set's entries, its markers and the waiting reads of lines
without an entry together fill every way that is not retired. The victim is
compared only with entries whose line has no transaction open or waiting to
start, because a woken successor or a head replayed for a resource holds its
line before it is seen at the ports.

Every snoop is bound to a transaction by its ``req_kind``. A snoop of
``SREQ_CORE`` belongs to the ReadShared, ReadUnique or AMO of ``req_core``
with ``req_txn`` on its line, a snoop of ``SREQ_IO`` to an I/O line operation,
and a snoop of ``SREQ_HOME`` to a back-invalidation. An ``SREQ_IO`` snoop
must carry zero in ``req_txn`` and an operation number below ``NumIoOps``
(32) in ``req_core``, and an ``SREQ_HOME`` snoop must carry zero in both. A
forward must be ``SREQ_CORE`` and a SnpCopy ``SREQ_IO``, and an undefined
``req_kind`` is an error. The snoop is given to the active transaction of its
line when that transaction is the one named. Otherwise it starts the named
core request, the oldest waiting I/O operation of the line whose prediction
contains the snoop, or a new back-invalidation, and a line still held by
another transaction is reported as a lock violation. A snoop that names no
waiting transaction of its kind is an error, even when its opcode and
destination would fit another transaction.

An I/O operation takes the number of its first snoop, and every later snoop
of the same operation must carry it. A first snoop whose number belongs to
another I/O operation of the same line still in flight is an error, because
the bridge may give a number to an operation of another line before the last
acks of its previous operation have arrived. The model counts an operation as
in flight until its last ack has arrived, because nothing at the ports shows
when the bridge frees the number. A number taken again after
those acks but before the earlier operation has finished is therefore not
reported.

The binding check was run against a deliberate test bug, applied to a copy of
the source, that sets ``req_kind`` to ``SREQ_CORE`` in every snoop formed by
the sharer encoder. An I/O operation's snoops then name its operation number
as a core with transaction 0, and a back-invalidation's name core 0 with
transaction 0. Both tests below failed on that copy (``make sim``, debug
build).

.. list-table::
   :header-rows: 1
   :widths: 24 62 14

   * - Test
     - First error reported
     - Errors
   * - ``top_chain_io_core0``
     - At reference-model cycle 1,008 the I/O write's counted broadcast names core 16
       with transaction 0, which has no such request on the line. The acks
       of that broadcast then match no snoop.
     - 39
   * - ``top_io_full``
     - At reference-model cycle 427 the write's SnpInv to core 5 names core 16 with
       transaction 0, which has no such request on the line. The write's
       B response before any snoop, its memory write produced by no
       transaction and a memory line older than the latest store follow.
     - 101

The check that no two I/O operations in flight share a number, and the
check of the fields that ``SREQ_IO`` and ``SREQ_HOME`` leave zero, were not
run against a deliberate test bug.

A counted broadcast expects the entry's count, lowered by one for each Evict
from a core other than the requester and the owner that the home answers
while the broadcast is active. A notice answered while a transaction holds
its line is taken by that transaction: awaited if the transaction removed the
sender with a named snoop, absorbed by a full-ack broadcast if the sender is
not the requester, and absorbed by a counted broadcast if it is an Evict from
neither the requester nor the owner. Any other notice answered while the line
is held is an error. At the end of a test every transaction must have
finished, every Retry must have been followed by a CreditGrant and every
captured line must have been written. A transaction that is open, or not
started, 5,000 cycles after its arrival is reported. While a test holds
messages in the mesh this limit is paused, and it restarts for every open
transaction when the hold is released, because a held broadcast copy can keep
its transaction open for a whole leave scan (at least 8,192 cycles).

The model resolves a notice answered before the first output of the counted
broadcast that absorbs it as a notice that ran on its own. Both lower the
expected acks by one, so the prediction differs only when that notice takes
the count to zero, which the model then reports as a mismatch of the
broadcast.

A full-ack broadcast may wait in the mesh after its transaction has become
active, and the home answers the line's notices for that transaction
meanwhile. When a notice is answered while no transaction of its line has been
seen to start, the model therefore starts the oldest operation of the line
that arrived before the notice and is predicted to send a full-ack broadcast,
and records the answer's home tag as that operation's tracker, which the
broadcast must then name. If a notice overtakes an earlier request of the line
that is still being retried and then runs on its own, the model starts that
request wrongly and reports a mismatch, never a silent pass.

The home may count an absorbed Evict before its answer leaves, and the order
of that answer and the transaction's Comp, Grant, result, memory read, memory
write or B response is free. When one of these outputs, or the start of the next
transaction on the line, finds counted acks still owed, the model therefore
takes as absorbed every Evict of the line that has reached the home
unanswered from a core in the broadcast mask that has not acked and is
neither the requester nor the owner. Its answer is then expected as
``RSPO_EVICT_ACK`` at any later time.

A SnpInv carries the ``comp_follows`` of its ReadUnique's answer, which is
set when the requester gets DAT_READ or DAT_FWD with ``comp_follows``, and
zero for every other operation. SnpToHome and SnpCopy carry zero.

AMOs and I/O line operations are predicted from the home actions for these
operations. A misaligned AMO or one with an undefined ``amo_op`` must be
answered ``RSPO_ERROR`` and changes nothing. Any other AMO invalidates every
holder: the owner with SnpToHome, pointers with SnpInv, counted sharers with
the counted broadcast to the mask less the owner, and an unknown entry with a
full-ack broadcast. Memory may be read only when no dirty data came home, and
not before the owner's ack. The result is one ``DAT_AMO_RESULT`` beat after
every ack, followed by the requester's CompAck, and the entry becomes invalid.

The I/O port is decoded by the rules of the AXI4 I/O slave section. A served
burst makes one line operation per line it touches, and any other burst must
be answered SLVERR with no snoop and no memory access. An I/O read copies from
an owner with SnpCopy or reads memory, and changes no entry, except that an
unknown entry is recalled with a full-ack broadcast, after which memory is
read, and becomes invalid. An
I/O write invalidates every holder, the owner with SnpInv for a full-line
write and with SnpToHome for a partial one, and leaves the entry invalid. Its
B response must follow every ack of each of its line operations. When a line
operation reaches memory it is visible, so every earlier line operation of its
burst and of earlier bursts of its ID must by then have every ack in. An I/O write
to a line that no core holds has no output before its memory write, so the
model starts it there.

The ARID of a memory read is the tracker number, which is bits [6:0] of the
home tag of every other output of the same transaction. The model learns the
tracker of a transaction from the first of its outputs that carries a home tag
or from its memory read, and reports a later output that names another
tracker. A memory read is bound at once to the active transaction of its line,
or to the one waiting operation that needs a read under the entry as it
stands. When several waiting operations could have issued it, the read is
kept open with its ARID and data, and it starts no operation. Open reads of a
line are kept in the order of the line, and the next output of the line
settles them. A transaction that holds its line from its memory read to that
output owns the newest open read, if that read has the tracker of the output
and the transaction needs a read. Every older open read of the line belongs
to an operation that has already let the line go. A core request answers its
core with its home tag before its line is released, so that operation is a
waiting I/O read, which is started with the read and ordered first. Trackers
are reused at once, so an older open read can have the same ARID as the
newest one. The R beats of a waiting I/O read take the oldest open read of its
line, and a notice that runs on its own or a back-invalidation settles every
open read of its line. An open read that no waiting operation can take is an
error, and one still open at the end of a test counts as an unfinished
transaction. A request answered with ``RSPO_RETRY`` never had a tracker, so it
never owns a read. The end-of-test summary gives the number of reads bound at
once and of reads left open and settled later.

An AMO or an I/O write owes one memory write of its line. The expected line
is formed when memory takes the write, from the latest value merged with the
written bytes, or for an AMO from the global checker's own AMO result. A
WriteBack pulled during the full-ack broadcast of an AMO or an I/O write goes
into that operation's slot, so it counts as the dirty data the operation
recalls (an AMO then reads no memory), and it is not written on its own. A
WriteBack pulled during any other full-ack broadcast is a captured line of its
own.

Two rules guard the visibility of I/O writes beyond their acks. A line
operation is visible once its B response has left, or once a later line
operation of its burst or of its ID has reached memory. A visible operation
whose write memory has not yet taken is remembered, and a memory read of its
line before that write is an error, because every later read must return the
written bytes. A write that holds its line lock meets this rule anyway, but
one that the bridge had not yet handed to a tracker would not. A line
operation that reaches memory while an earlier operation of the same ID on
the same line still owes its own write is also an error, since the earlier
bytes would then be laid over the later ones. The acks of the earlier
operation alone do not show this order.

The model has the following known weaknesses.

- Two I/O reads waiting on one line are alike to the model, so an open read
  that one of them issued is given to the older. Each one's data is checked
  at the I/O port against the history of the line.
- The victim check leaves out every line with a request that has arrived but
  has not been seen to start, because such a request can already hold its
  line, and nothing at the ports shows whether it does. A victim chosen
  wrongly among those lines is not reported.

For debugging, ``+trace`` also prints the transfers of the memory and I/O
ports beside the mesh model's flit trace, and ``+ref_line=<hex line>`` or
``+ref_set=<set>`` prints the model's own events for one line or one set
(starts, finishes, acks, notices taken, memory reads left open and given,
allocations and releases).

Global checker
--------------

The global checker (``lhn_tb_chk_pkg``) follows the state of every core and
line as the core models report it and enforces three rules.

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
   * - single writer
     - After every state change, a line held in E or M has no other holder,
       and at most one core holds it in O.
   * - latest value
     - Every load and every filled read returns the latest value stored, in
       the order the home granted write permission.
   * - broadcast acks
     - At every counted broadcast flit at the snoop port, the acks the home
       must collect (the reference model's count, less the notices already
       absorbed) equal the cores holding the line in S (the requester in SM
       included) plus the cores with an unanswered notice sent from S, less
       the owner. At every full-ack broadcast flit, the expected acks equal
       the population of the domain mask, which equals the flit's mask.

A notice counts as unanswered from the cycle it is sent until the home's
answer is seen at the response port. A notice sent from S stops counting
once a SNP_INV has emptied the sender's buffer. Named snoops must go to cores
that hold the line or have a notice for it in flight, a counted broadcast must
reach every core in S and no owner, and a full-ack broadcast every holder.
``bcast_checks`` returns the number of counted and full-ack checks made, and
the end-of-test summary prints both.

The latest-value rule also covers AMOs and the I/O port. An AMO is applied to
the latest value, with the checker's own implementation of the RISC-V
operations and compare-and-swap, when its result leaves the slice or its
memory write is seen, whichever comes first. The returned old value and the
line in memory must match it, and no core may hold the line at that point. An
I/O write updates the latest value when its memory write is seen, and no core
may then hold the line. The point at which the home serves an I/O read is not
visible at the ports, so the data that a read burst returns for one line must
match, on the bytes it carries, the value that was latest when its address was
accepted or any later one. The checker keeps the last 16 values of every line,
and drops none younger than 20,000 cycles.

Wait rule checker
-----------------

The wait rule checker (``lhn_tb_wait_chk``) holds every request and notice to
the rule of Waiting on one line in the concurrency chapter, and sees only the
ports. It follows each operation on a line as the rule defines it: a core
request from its accepted arrival to its ``RSPI_COMP_ACK`` or ``RSPO_ERROR``,
a notice to its answer, each line of a served I/O burst to the burst's B
response or last R beat, and a back-invalidation from its first ``SREQ_HOME``
snoop. A request's home tag is taken from its ``DAT_READ``,
``DAT_AMO_RESULT``, ``RSPO_GRANT`` or ``RSPO_COMP``, or from a snoop that
names it. When a request or notice arrives, every open operation of its line
is put ahead of it, and later arrivals are added as the rule allows. Each one
adds T, or N for a notice, to its deadline, and an arrival answered with
``RSPO_RETRY`` is taken back out of every list. The checker counts its own
cycles, which advance while the home holds a credit on each outbound mesh
channel. These stand in for the issue cycles of the re-issue wait bound, which
the ports do not show exactly, because snoop issue can also lack room in such
a cycle while it works off a backlog of dispatches. In the cycle in which a
request or notice passes its deadline it reports it with the operations ahead
of it, their acceptance cycles and their completions. An answer, a retry or a
``RSPI_COMP_ACK`` that matches no open request, a second notice of one core
and a request that never completes are errors as well, because the rule cannot
be decided for them.

A test arms the checker with ``u_wait.arm(delay, latency)``, which sets T and
N from the test's longest mesh delay and memory latency, and calls
``u_wait.report()`` once the traffic has drained. The report prints the
requests and notices checked, the longest wait with its bound and the wait
closest to its bound, and fails the test when no request was checked. The rule
replaces the 2,000-cycle check of the core models in ``top_amo_io_mix_1`` to
``_8`` (``+wait_rule_only``), and runs beside it in ``top_random_1`` to
``_3``, ``top_mix_1`` to ``_4``, ``top_hot_line_1`` and ``_4``,
``top_amo_io_wide_1`` to ``_3`` and ``top_amo_io_long_11`` and ``_12``. The
load, sweep, leave and hot-set tests keep the 2,000-cycle check alone.

With the stress settings (mesh delay of 1 to 12 cycles, memory latency of 60
to 180 cycles) T is 536 cycles and N is 64 cycles. The 64-line mixed tests
gave the results below on a debug build of this revision (``make sim
T=top_amo_io_mix_<n> SIM_OPT=-O0 BUILD=build/debug``). The wait is counted
at the ports, from the accepted arrival to the completion. The wait closest
to its bound was in every run a notice with nothing ahead of it, whose bound
is W + N (1,240 cycles).

.. list-table::
   :header-rows: 1
   :widths: 12 18 24 16 30

   * - Seed
     - Checked (requests, notices)
     - Longest wait of a request (its bound)
     - Closest to its bound
     - Result
   * - 1
     - 5,412, 1,922
     - 1,383 (6,728)
     - 528 of 1,240
     - Rule held. Fails on 8 reference-model errors from cycle 2,194
   * - 2
     - 5,450, 1,907
     - 1,432 (7,392)
     - 556 of 1,240
     - Pass
   * - 3
     - 5,314, 1,932
     - 1,381 (6,600)
     - 562 of 1,240
     - Pass
   * - 4
     - 5,423, 1,937
     - 1,401 (7,992)
     - 589 of 1,240
     - Rule held. Fails on 6 reference-model errors from cycle 18,836
   * - 5
     - 5,438, 1,916
     - 1,141 (5,312)
     - 579 of 1,304
     - Rule held. Fails on 8 reference-model errors from cycle 8,791
   * - 6
     - 5,339, 1,920
     - 1,458 (8,592)
     - 505 of 1,240
     - Rule held. Fails on 6 reference-model errors from cycle 18,993
   * - 7
     - 5,370, 1,953
     - 1,560 (8,464)
     - 464 of 1,240
     - Pass
   * - 8
     - 5,310, 1,956
     - 1,304 (5,784)
     - 603 of 1,240
     - Pass

Beside the 2,000-cycle check, ``top_random_1`` checked 7,539 requests and
5,430 notices with a longest wait of 638 cycles (bound 3,320), and
``top_mix_2`` 34,129 requests and 7,398 notices with a longest wait of 612
cycles (bound 3,920). Both passed. ``top_hot_line_4`` still fails the
2,000-cycle check of the core models at cycle 56,448, as listed in
``dv/tests/known_failures.txt``, while the rule held with a longest wait of
1,926 cycles at the ports (bound 19,936). The core models count from the
first send to the last answer, so their wait includes the mesh delays.

The reference-model errors of seeds 1, 4, 5 and 6 begin with an I/O write
reported as started while an AMO of the same line was active, followed by an
AMO result for an AMO that the model does not know. Each of them involves an
I/O snoop, which now carries the bridge's operation number in ``req_core``
(``req_kind`` ``SREQ_IO``), and the reference model does not read
``req_kind`` yet. Seeds 2 and 7 also pass with the 2,000-cycle check on
(``+wait_rule_only`` left out), although they failed it on earlier builds.

The check was shown to fail with a deliberate test bug in a copy of the
source, in which ``lhn_trk_lock`` never wakes tracker 5 as a chain successor
(``assign lock_pool_wake = wake & ~(Trackers'(1) << 5);``), run with
``+wait_rule_only``. On seed 7 of the 64-line mix the checker reported at
cycle 6,085 ``REQ_READ_SHARED core 59 txn 1 line 0000003c009 accepted at cycle
779 has waited 5306 cycles (5057 counted), over its bound of 5056 with 8
ahead``, and 41 more requests and notices of that line after it. The reference
model's limit on transactions not started had fired at cycle 5,888, first. On
seed 2 the checker reported at cycle 6,128 an Evict of core 42 on line 0x3c016
behind an I/O write of ID 3 that never completed, and the I/O master's
4,000-cycle burst limit had fired at cycle 4,416, first. Both runs stopped at
101 errors, before the cycle watchdog. The bound is loose for requests (the
longest request wait of each seed is at most 0.23 of its own bound), because
the order window and every operation that may join ahead are counted in full.
On seed 7 the first report therefore came about 5,000 cycles after the last
completion among the operations ahead (an Evict of core 1 answered at cycle
1,018).

A second deliberate test bug, in a copy of the checker, told it the wrong
order: strict arrival order, with no order window and no later arrival put
ahead. On the correct design and the same seeds 7 and 2 it reported at cycles
611 and 748, first ``REQ_EVICT core 38 line 0000003c005 accepted at cycle 544
has waited 67 cycles (65 counted), over its bound of 64 with 0 ahead`` on seed
7, and stopped at 101 errors, nearly all of them notices (58 Evicts and 41
WriteBacks on seed 7). Notices wait longer than N with nothing counted ahead.
The cause was not traced. A line can still be held by a request that has
completed at the ports and awaits its broadcast's delivery report, which the
order window of the rule covers.

End-of-test check
-----------------

Every top-level test ends in ``finish_test``, which stops the random traffic,
waits until the cores, the mesh and the memory model are idle and closes the
reference model. When no error has been counted it then checks that every
credit counter and every pool is back at its reset value, and fails the test
with ``end state not at reset value`` and a list of what is left otherwise.
Credits return one per cycle and the mesh may hold them back at random, so
the state has 2,000 cycles to settle before the check fails.

The mesh side is read from the mesh model (``u_mesh.leftovers()``). The slice
side is read through probes (``lhn_tb_slice_probe``), which are bound by
module name to the units below and copy one signal each into
``lhn_tb_pkg::probe_value``. They are the only references into the design's
internals, and no instance path is named, so renaming an instance does not
break the testbench. ``slice_leftovers()`` in ``tb_top`` reads the probes, and
also reports any probe that is not bound exactly once, so a probe lost with a
renamed module fails the check instead of passing it.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Item
     - Source (unit and signal)
     - Idle value
   * - CORE and EVICT request credits
     - mesh model, ``core_credits``, ``evict_credits``
     - ``CoreQueueDepth``, ``EvictQueueDepth``
   * - Response-in and data-in credits
     - mesh model, ``rsp_credits``, ``dat_credits``
     - ``RspInCredits``, ``DatInCredits``
   * - Snoop, response-out and data-out credits, mesh side
     - mesh model, initial credits not yet given and flits not yet credited
     - 0
   * - Snoop credits, slice side
     - ``lhn_snoop_issue``, ``credit_q``
     - the credits the mesh gave after reset
   * - Response-out and data-out credits, slice side
     - ``lhn_out_arb``, ``rsp_credit_q`` and ``dat_credit_q``
     - the credits the mesh gave after reset
   * - Trackers
     - ``lhn_trk_pool``, ``trk_valid_q``
     - only the eviction-class spare (``spare_valid_q``, ``spare_trk_q``)
   * - Completion entries
     - ``lhn_trk_lock``, ``cmp_valid_q``
     - 0
   * - Granted-request buffer
     - ``lhn_ing_grant_buf``, ``count_q``
     - 0
   * - Write data buffer lines and writes awaiting BRESP
     - ``lhn_mem_wr_alloc``, ``free_q`` and ``lhn_mem_wr_order``, ``live_q``
     - all free, none
   * - Read data buffer, read output queue and reads waiting behind a write
     - ``lhn_mem_rd``, ``spill_count``, ``out_count`` and ``wait_valid_q``
     - 0
   * - Broadcast slots
     - ``lhn_snoop_issue``, ``bslot_busy_q``, and the mesh model's slots
     - 0
   * - I/O write and read operations, I/O read bursts
     - ``lhn_io_wr``, ``op_valid_q``, and ``lhn_io_rd``, ``op_busy_q`` and
       ``valid_q``
     - 0

The data is checked first. For every line that the global checker, the
memory model or a core model has seen, every cached copy must equal the
line's latest value, at most one core may hold the line in M or O, and memory
must equal the latest value when no core holds the line in M or O. This
covers lines touched only by I/O writes, by partial writes or by AMOs, whose
latest value is formed when memory takes the write. A test whose data differs
fails with ``end data`` and the first lines that differ. ``top_ref_checker_selftest``
gives one line a latest value that memory does not hold and fails unless the
check finds exactly that line.

Finally, ``TRK_USAGE`` is read through the APB port. The registers chapter
gives an idle slice ``CORE_USED`` and ``IO_USED`` of 0 and ``EVICT_USED`` of
1, the back-invalidation spare, which is taken a few cycles after reset or
after a claim. The register must read 0x00010000 within 32 cycles of the
first read, or the test fails with ``end usage`` and the three counts. The
rule has no exception for the eviction quota, because ``lhn_pkg`` keeps
``EvictKeepFromBi`` below ``ReserveEvict``, so even a quota at the reserve
leaves the spare a tracker. The check uses only the port, so it runs
unchanged on the netlist.

A test that fails before it reaches ``finish_test`` is not checked, because
its traffic has not drained.

Before the mesh model's credit timing was corrected (see Mesh model), the
check failed ``top_smoke`` with 15 of 16 snoop, response-out and data-out
credits held by the slice, and it reported the eviction-class spare as a
tracker left valid until the spare was excluded. Every top-level test was then
run once on one build with the check in place, each test on its own fixed
seed as ``make sim`` runs it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - Result
   * - Every top-level test except the five below, ``top_leave_transit`` and
       ``top_leave_transit_new`` included
     - Pass, with the end state at its reset value
   * - ``top_amo_io_mix_1``, ``_2``, ``_3``, ``_6`` and ``_8``
     - Fail before the check, as listed in the known failures

No test failed at the new check in the clean-clone run of ``.ci/run`` on
revision ``7f200cb``. ``top_hot_line_4`` and ``top_ecc_random_1``, which
failed on their own expected values on an earlier build of the corrected
credit timing, passed in that run.

Leave quiet window
------------------

The leave sequencer takes four consecutive low samples of
``ing_ctrl_core_busy`` and ``trk_ctrl_core_busy`` as proof that the leaving
core has no transaction left. The bound that this needs is stated under Leave
quiet window in the register chapter. ``lhn_quiet_chk``, bound to ``lhn_top``,
asserts it for the query core at two points of a request's way from the port
to a tracker.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Rule
   * - ``arrival_seen``
     - A core-class request valid at ``mesh_hn_req_flit`` in cycle a is shown
       by one report in cycle a+2.
   * - ``handoff_seen``
     - A request taken by the trackers (``ing_trk_core_valid`` and
       ``trk_ing_core_ready``) in cycle h is shown in cycles h+1 and h+2.
   * - ``quiet_run_bound``
     - A run of low cycles that starts at one of these points ends within
       three cycles.

Each point counts only when the report of that cycle describes the request's
core, and a change of query core ends a run. The checker does not see a
request while it waits in the ingress between these points, nor the move
from a tracker into a completion entry. Those are covered by the ingress's own
shadow of its busy report (``lhn_ingress_chk``) and by the tracker unit.

In a copy of the source with the tracker report reduced to completion entries
(``lhn_trk_busy.sv``, one line), ``top_leave_transit`` fails on
``handoff_seen`` and ``quiet_run_bound`` as well as on ``lhn_tracker_chk``.
Its port-level checks alone did not fail, so the test depends on the checker
for this fault. In a copy with the ingress report held low, ``lhn_ingress_chk``
stops the test first.

Hooks and tasks for tests
-------------------------

.. list-table:: Core tasks and functions (``core[i]``)
   :header-rows: 1

   * - Signature
     - Action
   * - ``rd_shared(addr)``, ``rd_unique(addr)``
     - Send the request and wait for its completion.
   * - ``rd_shared_nb(addr)``, ``rd_unique_nb(addr)``
     - Send the request and return.
   * - ``store(addr)``, ``load(addr, data)``
     - Store random data, gaining ownership first, or load, reading first.
   * - ``amo(op, addr, operand, size = AMO_SIZE_D, compare = 0)``
     - Send an AMO and wait for its answer. ``model.amo_result`` holds the old
       value, and ``model.amo_refused`` is set by ``RSPO_ERROR``.
   * - ``evict(addr)``, ``evict_nb(addr)``
     - Wait until no notice of the core is outstanding, send the notice and
       wait for its answer, or return.
   * - ``wait_line(addr)``, ``wait_idle()``
     - Wait until nothing is outstanding for the line, or for the core.
   * - ``state_of(addr)``, ``data_of(addr)``
     - Cache state (``ST_I`` to ``ST_O``) and data.
   * - ``evicting(addr)``, ``pending(addr)``
     - A notice, or a request, for the line is outstanding.
   * - ``bcast_acks``, ``bcast_ignored``, ``bcast_deferred``
     - Broadcast copies acked, ignored, and taken only after a notice answer.
   * - ``core_h[i].flushing``, ``core_h[i].flushed()``
     - Start a flush, which evicts every held line one notice at a time once
       no request is outstanding, and test that it has finished.
   * - ``core_h[i].refuse_ok``, ``core_h[i].no_snoop``, ``core_h[i].refused``
     - Accept ``RSPO_ERROR`` for coherent requests and count them, and treat
       any snoop as an error, for a core outside the domain.
   * - ``core_model::wait_longest``
     - Longest wait of any request from first send to completion.

.. list-table:: I/O master tasks and functions (``io``)
   :header-rows: 1

   * - Signature
     - Action
   * - ``axi_wr(id, addr, len, size = 5, burst = 1, data, use_data, byte_mask, expect_resp = 0)``
     - Queue a write burst and wait for its B response.
   * - ``axi_rd(id, addr, len, size = 5, burst = 1, expect_resp = 0)``
     - Queue a read burst and wait for its last beat.
   * - ``axi_wr_start(...)``, ``axi_rd_start(...)``
     - The same, returning a handle at once.
   * - ``wait_done(h)``, ``done(h)``, ``done_cycle(h)``, ``resp_of(h)``
     - Wait for a burst, which is an error after twice the time-out, or ask
       about it.
   * - ``burst_line(h, line, data, mask)``
     - The bytes of one line that a burst wrote or read.
   * - ``drop_queued()``, ``abandon()``
     - Cancel the bursts not yet presented, or every burst.
   * - ``is_idle()``, ``outstanding()``
     - No burst queued or open, and the number of them.

.. list-table:: Mesh hooks (``lhn_tb_pkg``)
   :header-rows: 1

   * - Signature
     - Action
   * - ``hold(chan, op, core)``
     - Hold every message of a channel and opcode (-1 any) to or from a core
       (-1 any) until released.
   * - ``hold_line(chan, op, core, line)``
     - The same for one line.
   * - ``release_hold(chan, op, core)``, ``release_hold_line(chan, op, core, line)``, ``release_all()``
     - Release a rule, or every rule.
   * - ``flits_seen(chan, op)``
     - Flits of one opcode that the slice has sent on ``CH_SNP``, ``CH_RSPO``
       or ``CH_DATO``.
   * - ``u_mesh.check_credits_idle()``
     - With the slice idle, flag any request credit not back with the mesh
       (``CoreQueueDepth`` CORE and ``EvictQueueDepth`` EVICT credits).
   * - ``u_mesh.leftovers()``, ``slice_leftovers()``, ``check_end_state(limit)``
     - The credits and pools of the end-of-test check that are not at their
       reset value, empty when none, and the check itself.
   * - ``bcasts_of(line)``, ``bcast_log``
     - Broadcasts of a line so far, and every broadcast flit with its send
       cycle and the cycle of its delivery report (-1 while pending).

.. list-table:: Where a hold applies
   :header-rows: 1

   * - Channel
     - Held at
     - ``core``
     - Line known
   * - ``CH_REQ``
     - the mesh, before the home
     - sender
     - yes
   * - ``CH_SNP``
     - the destination core, which does not accept the copy, so its ack and
       the delivery report wait
     - destination
     - yes
   * - ``CH_RSPI``
     - the mesh, before the home
     - sender (0 for ``RSPI_BCAST_DONE``, hold it with core -1)
     - yes
   * - ``CH_RSPO``
     - the destination core
     - destination
     - yes
   * - ``CH_DATI``
     - the mesh, before the home
     - sender
     - yes
   * - ``CH_DATO``, ``CH_FWD``
     - the destination core
     - destination
     - ``CH_FWD`` only

A notice can be placed before a broadcast by holding the broadcast copies
(``CH_SNP``) and releasing them after the notice answer, inside it by holding
the notice (``CH_REQ``) until the broadcast flit has been counted with
``flits_seen``, and after it by holding the notice until the broadcast's
delivery report is logged.

.. list-table:: Directory backdoor and diagnostics (``tb_top``)
   :header-rows: 1

   * - Signature
     - Action
   * - ``dir_set_unknown(line, limit = 20000)``
     - Wait until no operation on the line's set has been seen for 16 cycles,
       then rewrite the line's entry in the directory RAM model with mode
       unknown and fresh check bits, taking an invalid way if the line has no
       entry, and tell the reference model. Fails the test if the set stays
       busy for ``limit`` cycles or has no way to take.
   * - ``dir_peek(line)``, ``dir_mode_of(line)``, ``dir_show(line)``
     - The entry as the RAM holds it (way, mode, state, count, pointers).
   * - ``u_ref.entry_show(line)``, ``u_ref.entry_count(line)``
     - The entry that the reference model predicts.
   * - ``lhn_tb_chk_pkg::bcast_checks(counted, full)``
     - Counts of the broadcast-ack checks made.

The backdoor computes the check bits itself from the code defined in the
register chapter (ECC_LOG), rather than with the design's encoder, so a
mismatch between the two shows up as a correctable error on the next read.
It is replaced by the error-injection register once that exists.

Test plan
---------

Every top-level test runs on the one ``tb_top`` build described above. A test
is chosen with ``+test=<name>`` and registered in ``dv/tests/tests.mk`` or
``dv/ref/ref_tests.mk``, so that ``make sim T=<name>`` runs it. Unit tests are
registered in ``dv/unit/*/unit.mk``.

A top-level test prints ``RESULT <name> PASS`` only if the reference model, the
global checker, the core models and the test's own checks reported no error,
every request and notice has completed, the slice has drained and the cycle
watchdog has not fired. The pass criteria in the tables below are the checks
that a test makes on top of these.

A test that fails and is not yet expected to pass is listed with its reason in
``dv/tests/known_failures.txt``. It still runs, but does not fail the suite.
The list holds ``top_wdb_race_partial``, whose trials never make a mesh fill
and an I/O fill of one write-buffer beat meet in one cycle, because the bridge
asks for its tracker only once every W beat of a line is in the buffer.
``top_hot_load_1`` left the list when the testbench's traffic changed (it had
waited up to 2,037 cycles behind ReadShared transactions that read memory
while they held their line, and now waits up to 1,670).

Ordering races
~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~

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
     - O2, O3, N1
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
~~~~~~~~~~~~~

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

Atomics
~~~~~~~

Each AMO test checks the returned value against an expectation written in the
test, and every holder of the line, the memory line and the directory entry
after the AMO.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_amo_owner_o``
     - Line dirty at core 3 in O with counted sharers 10 to 15. Core 7 sends
       AMO_ADD. SnpToHome to core 3 is held until the counted broadcast has
       been delivered.
     - AMO to a line held in O elsewhere, L5
     - The broadcast leaves core 3 in O. One SnpToHome, the old value from
       core 3's dirty data, every core in I, memory holds the sum, no entry,
       and the next read gets the sum in E.
   * - ``top_amo_states``
     - AMO_ADD on a miss, on DST_S pointer entries with the requester listed
       and not, on DST_EM with a clean and a dirty owner, on the requester's
       own dirty line, on DST_O pointer and counted entries, on DST_S counted
       entries with the requester a sharer and not, and on unknown entries
       with a dirty holder and with holders in O and S.
     - L5
     - Old value from the latest data, every holder in I, memory holds the
       sum, no entry.
   * - ``top_amo_ops``
     - Every operation on 64-bit and 32-bit words at several offsets, with
       signed and unsigned edge values (most negative, -1, wrap-around,
       upper operand bits set on word operations), and compare-and-swap with
       equal and unequal compare values.
     -
     - The old value (32-bit values sign-extended), and the dword in memory,
       as the table in the test gives them.
   * - ``top_amo_refused``
     - AMOs at offsets that are not a multiple of their size and with
       ``amo_op`` 10, 12 and 15, on a line dirty at core 5.
     -
     - ``RSPO_ERROR`` each time, no snoop, core 5 still in M with its data,
       memory unchanged, and a valid AMO afterwards returns core 5's data.
   * - ``top_amo_ops_owned``
     - Forty AMOs, every operation at both sizes twice, each on a fresh line
       dirty in M at core 4, owned in O by core 4 with five counted sharers,
       owned in O with one pointer sharer, or dirty at the requester itself.
       Operands cross the sign of the old value in every other case, and half
       of the compare-and-swaps match.
     - AMO to a line held in O elsewhere
     - The old value and the dword in memory as the test's own model of the
       operations computes them from the owner's data, every holder in I, no
       entry.

I/O port
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_io_same_id``
     - Two writes of ID 3. The first is to a line dirty at core 50, whose
       snoops are held for 500 cycles, and the second to a DST_S counted line
       with 40 sharers. Core 63 reads the second line meanwhile. Then twenty
       writes of ID 5 behind a first one held the same way.
     - Two same-ID I/O writes, the second to a line with 40 sharers, L6
     - The 40 sharers are invalidated while the first write waits, but no B
       response and no read of the second line completes before the hold is
       released. Core 63 then reads the second write's data, and a read of
       the first line returns the first write's data. B responses in AW
       order and every line written.
   * - ``top_io_quota``
     - The I/O quota is raised to 48 through ``TRK_QUOTA``, above the 32
       lines of the write data buffer. Sixteen writes of four lines each, all
       of ID 6, queue behind a first write whose owner's snoops are held.
     - L6
     - No B response while the first write waits, then every write completes
       in AW order and memory holds every line.
   * - ``top_io_partial``
     - Partial writes to lines held in M, E, O with sharers, DST_S pointer,
       counted with and without an owner, unknown with a dirty holder, and no
       holder, single beats, one byte, and a burst across a line boundary.
     -
     - Every holder in I at the B response, an I/O read issued after the B
       response returns the written bytes, memory holds the old value with
       the written bytes replaced, no entry.
   * - ``top_io_full``
     - Full-line writes to the same states, bursts of two and four lines, and
       a write whose owner's WriteBack is held in the mesh.
     -
     - As above, memory holds the written line.
   * - ``top_io_read``
     - Reads of lines in M, O with sharers, E, DST_S, counted with an owner,
       no holder, unknown with a dirty holder, single beats, a burst over five
       lines, and eight reads of one ID.
     -
     - The read returns the latest data, every holder keeps its state, and
       the unknown entry heals with its dirty data in memory.
   * - ``top_io_bursts``
     - FIXED and WRAP bursts, narrow sizes, unaligned addresses, nine and ten
       beats and a 4 KiB crossing, both directions. Then served bursts of one
       to eight beats, each ID with refused bursts in between.
     -
     - SLVERR for every refused burst with no snoop and no change of any
       cache or memory line, responses in order per ID, and memory as the
       checker expects after the served bursts.
   * - ``top_io_backpressure``
     - 400 random bursts of four IDs on eight lines, with 70% R and B
       backpressure and gaps in the valids, beside stores of eight cores.
     -
     - Memory holds the latest value of every line that no core holds dirty.
   * - ``top_io_reset``
     - Reset while I/O bursts and AMOs are in flight. A write and a read are
       queued during reset, so they are presented in the first cycle after
       it, then an AMO to the written line and more traffic.
     -
     - The bursts presented after reset complete with OKAY, the read returns
       memory's data, the AMO returns the written data, and memory holds
       the written line with the sum.
   * - ``top_io_pass``
     - A write of ID 1 and a read of ID 2 wait at owners whose snoops are
       held. Writes of IDs 3 to 6 (to DST_S pointer and counted lines, a
       partial beat of an M line and four free lines) and reads of IDs 7 to 9
       follow, then a write of ID 1 and a read of ID 2 to free lines.
     -
     - The bursts of the other IDs complete within 3,000 cycles while the
       held ones wait, with every sharer and owner of their lines in I. The
       later bursts of IDs 1 and 2 complete only after the held ones, B and R
       outputs hold while they wait, memory holds the held write.
   * - ``top_io_resp_hold``
     - BREADY held low while twenty single-line writes are queued, then
       twelve reads. Then RREADY held low while twelve four-beat reads are
       queued, then twelve writes.
     -
     - Exactly 16 write bursts and 8 read bursts are taken while their
       responses are held, the other channel's bursts complete meanwhile, B
       and R outputs hold until accepted, and every burst completes with the
       right data once the ready returns.
   * - ``top_io_refused``
     - Seventeen refused kinds (FIXED, WRAP, burst type 3, sizes 0 to 4, 6
       and 7, addresses off by 1, 16 and 31, 9, 16 and 256 beats, 4 KiB
       crossings by one and three beats), each as a write and a read on lines
       in M, O with counted sharers, DST_S counted, DST_S pointers and unknown
       with a dirty holder, with served bursts of the same IDs between them.
     -
     - SLVERR for each refused burst and OKAY for each served one, no snoop,
       every cache state, memory line and reference entry as before, the
       unknown entry still unknown.
   * - ``top_io_quota_live``
     - The core quota raised to 96 while 128 core reads wait for a 700-cycle
       memory, and eight I/O reads issued. Then the I/O quota lowered from 16
       to 4 while sixteen I/O read line operations hold trackers and more
       wait, and raised to 24 while eight partial writes wait at an owner
       whose snoops are held.
     - Quota change while traffic runs, reserves
     - The core class never takes the I/O or eviction reserve, and an I/O
       tracker is in use while the core class holds 64 or more. After the
       lowering, usage stays above 4 at first (nothing aborted), then falls
       to 4 or fewer and stays there while reads still progress. After the
       raise, usage exceeds 16 and never 24. Memory holds every merged
       write.
   * - ``top_io_reset_held``
     - Reset while a write, a read and an AMO wait at owners whose snoops are
       held and a four-line write has part of its data in. A write and a read
       of new IDs are queued during the reset, then an AMO to the written
       line.
     -
     - No memory line touched by the dropped bursts or the AMO changes, the
       dropped AMO gets no answer and the dropped bursts no response, the
       first bursts are presented in the first cycle after reset and
       complete with OKAY, and memory and an I/O read hold the written line
       with the sum.
   * - ``top_amo_io_mix_1`` to ``_8``
     - 20,000 cycles of random core traffic on 64 lines, AMOs from eight
       cores (5% of them refused) and I/O bursts of four IDs on the same
       lines, with delays and backpressure, on seeds 1 to 8.
     -
     - No error, drained, memory holds the latest value of every line that
       no core holds dirty, AMOs and I/O traffic both occurred, and every
       request and notice meets the wait rule of its line, which replaces
       the 2,000-cycle check (``+wait_rule_only``).
   * - ``top_amo_io_wide_1`` to ``_3``
     - The same mix on 256 lines in 16 directory sets (``+mix_lines=256``),
       with bursts that cross a 4 KiB page expected to be refused.
     -
     - As above.

The 64-line mixed tests offer a hot line more requests than one line can
serve, so they are held to the wait rule of a line instead of the 2,000-cycle
bound, which the specification states for the workload mix at 60% load. Under
the 2,000-cycle check seeds 2 and 7 failed on earlier builds with one core
request each and no other error. Core traffic alone on
the same lines (``+mix_no_amo +mix_no_io``) waits as long on seeds 1 to 3,
while the full mix on 256 lines has no such wait, so the waits come from the
density of requests on four directory sets and not from the atomics or the
I/O traffic. The atomic tests, the other I/O tests and the 256-line mixed
tests pass. The mixed test takes ``+mix_lines=<n>`` and
``+mix_rate=<per mille>`` for its lines and its core request rate (64 and 6
by default), and ``+mix_no_amo`` and ``+mix_no_io`` leave out the atomics or
the I/O traffic.

The random I/O traffic keeps at most one open burst per line, because the
reference model matches a snoop to a waiting I/O operation by its line.
Concurrent same-line I/O operations are tested only in ``top_io_same_id``.

Atomic and I/O data races
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run atomics and I/O against each other and against cores on the
same bytes, and check the data with a model of their own besides the
reference model and the global checker. Each ends by checking memory against
every line's latest value and that no core holds a line it should not.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_amo_io_bytes``
     - Sixty-four races of an AMO against a partial I/O write of one or two
       beats to the same line, issued up to 30 cycles apart either way. The
       write covers all of the AMO word, half of it or none of it, among
       random bytes, or is a full-line write. Word and doubleword operations
       at every offset, on lines with no holder, dirty in M, owned in O with two pointer sharers
       and owned in O with six counted sharers. One compare-and-swap in
       each group of six matches only when the AMO goes first, another only
       when the write goes first.
     - AMO and I/O partial write to the same bytes
     - The AMO's old value and the memory line both equal one of the two
       orders, as the test computes them from the line before the race.
       Both orders occur. No holder and no entry afterwards.
   * - ``top_amo_cas_race``
     - Four counters (words and doublewords) raised twelve times each by two
       compare-and-swap loops, an AMO add and a core that increments the
       counter in its own cache, while two cores store bytes of their own in
       the same lines and one reads and evicts.
     - CAS success and failure racing core writes
     - Each counter equals its start value plus every increment, and each
       stored byte holds the last value its core stored. Some
       compare-and-swaps lose a race.
   * - ``top_amo_evict_cross``
     - Forty AMO adds on lines in counted DST_S (20 sharers), counted with
       an owner in O, pointer DST_S, unknown with a dirty holder and unknown
       with eight sharers. About half of the other holders send their
       notices at random within 40 cycles of the AMO, the owner a WriteBack.
     - Eviction crossing a counted or full-ack recall
     - The old value from the latest data, memory holds the sum, no holder
       and no entry.
   * - ``top_io_read_amo``
     - Counters on three lines raised by AMO adds from eight cores, and on
       two of them by a core that holds the line in M, or in O with two
       sharers that read it again after each increment. One I/O ID per line
       reads it again and again, each read issued after the previous one
       returned.
     - I/O read of a line being AMO'd and of lines in M and O
     - Every read sees a count no lower than the read before it and no
       higher than the final one, and memory holds every increment.
   * - ``top_io_read_evict``
     - Forty-eight full-line reads of lines owned in M, in O with two sharers
       or in E, while the owner (and in O sometimes a sharer) evicts at
       random from 20 cycles before to 40 cycles after the read. Every fourth
       read is followed by an AMO add to the same line.
     - Notice crossing SnpCopy, I/O read of a line being AMO'd
     - The read returns the line as it was, or as the AMO left it when an AMO
       follows, the AMO returns the old value, and memory holds the latest
       line once every holder has gone.
   * - ``top_io_same_id_evict``
     - Four rounds of two writes of ID 3, the first to a line whose owner
       (alone or in O with two sharers) has its snoops held, the second to a
       DST_S line with 40 sharers of which half evict at random meanwhile.
       Full-line writes in two rounds, complementary partial ones in the
       others.
     - Two same-ID writes, the second to a line with 40 sharers, while the
       sharers evict
     - Every sharer gone, but neither B response and no core read of the
       second line before the hold is released. B responses in AW order, and
       reads and memory of both lines hold the merged data.
   * - ``top_io_burst_cross``
     - 120 bursts of two to eight beats from two I/O streams (writes with
       full and random strobes, and reads) across 16 lines, while 16 cores
       store random bytes of the same lines and eight cores read and evict
       them.
     - I/O bursts crossing lines while cores write them
     - Memory holds the latest value of every line. The pool probes of the
       end-of-test check show the slice busy while the bursts run.
   * - ``top_amo_io_leave_sweep``
     - The random workload, AMOs and I/O traffic on 256 lines while core 20
       leaves, way 3 is retired and swept, core 33 leaves during the sweep,
       both rejoin and the way is returned.
     - AMOs and I/O during a leave and a way sweep
     - Memory holds the latest value of every line, and AMOs, I/O writes
       and I/O reads all occurred.
   * - ``top_chain_io_core0``
     - Two rounds on a counted line with six sharers and no owner. Core 8
       reads the line with its CompAck held, so the lock waits in a
       completion entry, while a full-line I/O write and then a ReadUnique of
       core 0 (transaction 0) join the chain. The CompAck is then released.
     - I/O write woken ahead of a ReadUnique whose counted broadcast goes to
       the same cores, which named the same requester before the snoop
       carried ``req_kind``
     - Neither the write nor the read completes while the lock is held, core
       0 reads the written data, and memory holds it after core 0 evicts.
       The reference model must give the write's broadcast to the write.
   * - ``top_io_reset_2`` to ``_5``
     - ``top_io_reset`` on seeds 2 to 5.
     - Reset with AMOs and I/O in flight
     - As ``top_io_reset``.
   * - ``top_amo_io_bytes_2``, ``top_amo_cas_race_2``,
       ``top_amo_evict_cross_2``, ``top_io_burst_cross_2`` and the same on
       seed 3
     - The races above on seeds 2 and 3.
     -
     - As on seed 1.

Atomic and I/O corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests place atomics and I/O where corruption could hide behind a long
wait: settings changed under traffic, an owner's write-back in flight, heavy
backpressure, a full write data buffer and same-line write streams. Each
checks its data with the end-of-test data check, and the directed ones also
with expectations of their own.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_amo_io_settings_1``, ``_2``
     - The random workload, AMOs and I/O bursts on 256 lines. Meanwhile the
       I/O quota goes to its reserve, then to 40, the core quota to 16, then
       to 96, the eviction quota to its reserve, then to 32, core 40 leaves
       and joins, ways 4 and 9 are retired, swept and returned, and the
       quotas are restored. Eight further lines, one per set, are taken in
       turn through pointer, counted (six or seven sharers, with and without
       an owner in O) and unknown entries, each with an AMO, a partial or
       full I/O write, or an I/O read and an AMO. The 2,000-cycle wait check
       of the core models is off while the core quota is below its default.
     - Every setting changed while atomics and I/O run
     - Memory holds the latest value of every random line, at least 16 rounds
       on the mode lines, and AMOs, I/O writes and I/O reads all occurred.
   * - ``top_io_owner_wb``
     - Thirty-six cases of a line dirty at core 4 (alone, in O with two
       pointer sharers, in O with six counted sharers) whose WriteBack is
       held for 100 to 400 cycles, either its pulled data in the mesh or
       the notice itself. Meanwhile an I/O read and an AMO add, a partial
       I/O write and an AMO add, or an I/O read and a partial I/O write
       reach the line up to 20 cycles apart.
     - I/O read and AMO of a line whose owner's write-back is in flight
     - The AMO returns the owner's value, or the written one when the write
       went first, memory matches the same order, the read returns the
       owner's line or the line after the other operation, and no holder
       and no entry remain.
   * - ``top_amo_io_backpressure_1``, ``_2``
     - 15,000 cycles of core traffic, AMOs from sixteen cores and I/O bursts
       on 128 lines, with 75% R and B backpressure, 40% backpressure on
       every memory channel, memory latency of 80 to 300 cycles and 30% of
       the mesh credits held back. The 2,000-cycle wait check of the core
       models is off, because the specification sets that limit for the
       unthrottled mix, and the reference model's limit on open transactions
       stays.
     - Backpressure on R, B and memory with atomics
     - Memory holds the latest value of every line, and AMOs, I/O writes and
       I/O reads all occurred.
   * - ``top_io_wdb_full``
     - Sixteen partial I/O writes wait at owners whose snoops are held while
       twenty WriteBacks are pulled with their data held, then four reads
       and four AMOs of lines no core holds run. After both are released, 28
       WriteBacks are pulled with their data held, then eight I/O writes to
       lines no core holds, four reads and four AMOs run.
       The wait checks of the core models and the I/O master are off, because
       the holds outlast them on purpose.
     - Write data buffer full with the core, I/O and eviction classes and
       their reserves
     - No I/O write is answered while its owner is held. The reads and the
       AMOs complete within 3,000 cycles each and the eight I/O writes within
       4,000 on their reserves, and at most 24 WriteBacks are pulled. Memory
       holds every write merged under its owner's line and every
       written-back line.
   * - ``top_io_same_line``
     - Twelve rounds of eight writes of one ID to one line and the next,
       single beats, whole lines and three-beat bursts over both, with
       random and full strobes. The first line is dirty at core 4 (in O
       with a sharer in some rounds) and the second at core 6, and in every
       other round core 4's snoops are held for 200 to 400 cycles.
     - Same-ID writes to one line with overlapping strobes
     - No write is answered while the first one waits, both lines hold the
       bytes of every write laid over the earlier ones in AW order, and no
       holder and no entry remain.
   * - ``top_amo_io_long_11``, ``_12``
     - ``top_amo_io_wide`` run for 60,000 cycles (``+cycles=60000``) on
       seeds 11 and 12.
     - Long runs of the mix on new seeds
     - As ``top_amo_io_wide``.
   * - ``top_wdb_race_partial``
     - Forty-eight partial I/O writes of two beats, each to a line dirty at
       one core (in M, or in O with one sharer), so that the owner's data is
       recalled into the write's own buffer line. The mesh delay is swept
       from 1 to 12 cycles and the I/O master's idle cycles
       (``valid_gap_pct``) from 0% to 75%. A probe bound to the fill ports
       of ``lhn_mem_wr_buf`` counts mesh and I/O fills of one buffer line
       and beat in one cycle.
     - Mesh and I/O fills of one buffer beat in one cycle, the case that
       the byte-merge proof found
     - Memory holds the written bytes over the owner's line after every
       write, no core holds the line, and at least one trial filled one
       beat from both sources in one cycle. Known failure, because the
       owner's data arrived 14 cycles or more after the I/O fill of its
       beat, so no trial did.
   * - ``top_wdb_race_writeback``
     - Fifty-two full-line I/O writes against the WriteBack of the line's
       dirty owner (in M, or in O with one sharer). The pulled data, or in
       every fourth trial the notice itself, is held in the mesh and
       released from 6 cycles before to 6 cycles after the write is queued,
       with a mesh delay of 2 cycles.
     - Pulled write-back data and I/O write data entering the buffer in one
       cycle, in two buffer lines
     - Memory holds the written line, no holder and no eviction buffer
       remain, and at least one trial had a mesh fill and an I/O fill in one
       cycle.
   * - ``top_wdb_race_two_ids``
     - Forty-eight pairs of I/O writes with different IDs to one line dirty
       in M, the first partial, the second partial or full and queued 0 to
       23 cycles after the first, with a mesh delay of 1 or 2 cycles.
     - The owner's data for one write meeting the W data of the other, in
       two buffer lines
     - Memory holds both writes laid over the owner's line in one of the
       two orders and equals the latest value, no holder remains, and at
       least one trial had a mesh fill and an I/O fill in one cycle.

``top_io_wdb_full`` is a known failure. In its first part, with the I/O
and eviction classes holding every shared line and eight WriteBacks waiting
for a line, the AMOs of lines with no entry get no result within 3,000
cycles, although the core class has its reserved lines free. The likely
cause, not yet confirmed by a run, is that the WriteBacks waiting for a line
are replayed and keep the re-issue stage of the tracker unit busy, so new
core requests wait for it. The AMOs complete once the holds are released, and
no data error is seen. The AMOs of the second part used lines of held
WriteBacks in the run on ``285f13b`` and waited behind them as they must,
which was a fault of the test. The other tests in the table pass.

Atomic and I/O checklist
~~~~~~~~~~~~~~~~~~~~~~~~

Every item below is checked by the tests named against the reference model
and the global checker, besides the test's own checks.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Tests
   * - AMO to a line held in O by another core
     - ``top_amo_owner_o``, ``top_amo_ops_owned``
   * - AMO to a line in every directory state (invalid, ``DST_S``,
       ``DST_EM``, ``DST_O``) and every mode (pointer, counted, unknown)
     - ``top_amo_states``
   * - Every operation at both sizes
     - ``top_amo_ops``, ``top_amo_ops_owned``
   * - Misaligned or undefined AMO answered ``RSPO_ERROR`` with no effect
     - ``top_amo_refused``
   * - Two same-ID writes, the second to a line with 40 sharers, in order,
       with every sharer invalidated before B
     - ``top_io_same_id``
   * - Partial write to a line held in M
     - ``top_io_partial``
   * - Full-line writes
     - ``top_io_full``
   * - Reads of M and O lines
     - ``top_io_read``
   * - Bursts across line boundaries
     - ``top_io_partial``, ``top_io_full``, ``top_io_read``,
       ``top_io_bursts``
   * - R and B backpressure
     - ``top_io_backpressure``, ``top_io_resp_hold``
   * - Every refused burst kind answered SLVERR with no effect
     - ``top_io_refused``, ``top_io_bursts``
   * - Random mix of core traffic, AMOs and I/O traffic on fixed seeds
     - ``top_amo_io_wide_1`` to ``_3``, ``top_amo_io_mix_1``, ``_2``, ``_3``,
       ``_6`` and ``_8`` (known failures)
   * - Reset with I/O bursts and AMOs in flight, and an access in the first
       cycle after reset
     - ``top_io_reset``, ``top_io_reset_2`` to ``_5``, ``top_io_reset_held``
   * - AMO and partial I/O write to the same bytes, in either order
     - ``top_amo_io_bytes``
   * - Compare-and-swap success and failure racing core writes
     - ``top_amo_cas_race``
   * - AMO in counted, pointer and unknown mode while holders evict
     - ``top_amo_evict_cross``
   * - I/O read of a line being AMO'd, and of lines held in M and O
     - ``top_io_read_amo``, ``top_io_read_evict``
   * - I/O read of a line whose owner evicts, the notice crossing SnpCopy
     - ``top_io_read_evict``
   * - Same-ID writes, the second to a line with 40 sharers that evict
     - ``top_io_same_id_evict``
   * - Bursts across lines while cores write the same lines
     - ``top_io_burst_cross``
   * - AMOs and I/O traffic during a core leave and a way sweep
     - ``top_amo_io_leave_sweep``
   * - AMOs and I/O traffic while every setting changes (quotas, a leave
       and a join, a way sweep, pointer, counted and unknown entries)
     - ``top_amo_io_settings_1``, ``_2``
   * - I/O read, partial write and AMO of a line whose owner's write-back is
       in flight
     - ``top_io_owner_wb``
   * - Backpressure on R, B and every memory channel with atomics
     - ``top_amo_io_backpressure_1``, ``_2``
   * - Write data buffer full with each class and its reserve
     - ``top_io_wdb_full``
   * - Same-ID writes to one line with overlapping strobes
     - ``top_io_same_line``
   * - Long runs of the mix on new seeds
     - ``top_amo_io_long_11``, ``_12``

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each trace of a known-bad variant of the message-level model is replayed as a
directed test against the slice, which must take the correct path. The table
names the test for each run. ``msg_full_count`` needs a core to join during a
broadcast, which waits for the control block. Until then the rule it guards
(mask and full-ack count taken together) is checked by ``shr_snp``, which
changes the domain mask at random while broadcasts are sent.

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
   * - ``top_owner_wb``
     - See Counted broadcast.
     - ``msg_owner_notice``
     - See Counted broadcast.
   * - ``top_owner_wb_late``
     - See Counted broadcast.
     - ``msg_await_early``, ``msg_owner_notice``
     - See Counted broadcast.
   * - ``top_ref_evict_cross_fwd``
     - See Reference directed tests.
     - ``msg_await_every``
     - See Reference directed tests.
   * - ``top_late_bcast``
     - See Counted broadcast.
     - ``msg_release_early``
     - See Counted broadcast.

Workload mix
~~~~~~~~~~~~

The random test ``top_mix_1`` to ``top_mix_4`` (seeds 1 to 4) drives the
synthetic workload of the manycore coherence report (Efficient Cache Coherence
on Manycore Optical Networks, Table II, benchmark characteristics) with mesh
delays of 1 to 12 cycles, 10% credit backpressure, memory latency of 60 to
180 cycles and 10% memory backpressure. It runs 120,000 cycles, then drains.

Each core makes a data reference with probability 0.007 per cycle. Lines come
from 256 lines of 16 directory sets, at most 16 lines a set, so no conflict
victim is ever needed. Every eighth line is hot. Reads fill a hot line up to
ten holders and any other line up to four, so the other lines never become
counted, and one read miss in six goes to a hot line. While fewer than one
ReadUnique in ten seen at the home has broadcast, a write request is steered
to a hot line with more than four holders, which is counted, and the others
go to lines whose other holders keep the running mean at four. A write steered
to a hot line counts as broadcast from its issue until its broadcast is seen
or it completes. A write is never sent to a line on which any core already
has a write request outstanding, because the first write leaves one holder,
so the second would neither see the sharers it was chosen for nor broadcast.
The store rate is steered by the loads and stores that the global checker
counted. A reference that finds no such line becomes a load or store hit. Cores hold at most 24 lines and evict the oldest beyond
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

The specification gives the mix per write request (one write in ten causing a
broadcast, four sharers on average) and nothing that concentrates writes on
one line. An earlier form of the generator steered by the broadcasts seen at
the port alone. These lag the ReadUniques that wait on a line, so it kept
steering writes to a hot line while earlier writes waited there. On seed 1, 35
new ReadUniques reached line 0x500b8 within about 700 cycles, and only the
first could broadcast. That traffic lies outside the mix. It is kept as
``top_hot_line_1`` and ``top_hot_line_4`` (``+steer_seen``), which check the
same figures and the same 2,000-cycle wait limit as the mix tests. On seed 4,
34 ReadUniques and 5 ReadShared reach line 0x50018 between cycles 53,000 and
55,000, and one of them waits over 2,000 cycles although every request of the
line is served in chain order, so ``top_hot_line_4`` is a known failure.

Reconfiguration
~~~~~~~~~~~~~~~

The reconfiguration tests drive the control block through the APB master in
the sequences of the register chapter (Reconfiguration). A core that leaves is
first stopped and flushed by the core model's flush, which evicts every held
line one notice at a time and waits for each answer. After ``DONE`` the core
model treats any snoop to the core as an error and expects ``RSPO_ERROR`` for
its core-class requests. The directory backdoor is used only to read which
way holds a line and to count the valid entries of a way, never to change an
entry.

The reference model follows the accepted ``DOMAIN_CTL``, ``WAY_RETIRE`` and
``TRK_QUOTA`` writes seen at the APB port. From an accepted leave until
``DONE`` is read, the leaving core's mask bit may or may not be in a
broadcast, because the order of broadcasts from the pipeline and from the
back-invalidation engine is free. ``RSPO_ERROR`` is accepted for a core-class request of a refused core that has
not started, and a request that arrives after the leave write must be refused.
When ``DONE`` of a leave is read, no predicted entry may name the core and no
broadcast that included it may be undelivered. From an accepted join until
``DONE``, the first broadcast that includes the joining core must find every
older broadcast delivered, and every later broadcast must include the core
unless it owns the line. Because the mask bit is set before ``DONE``, the
joining core may receive broadcasts from the join write on, and its
core-class requests in that time may be served or refused. A
back-invalidation that no allocation needs is accepted during a sweep, and
during a leave scan when the entry names the leaving core. The model also
reports an accepted access that the register chapter refuses in the state the
model knows, and checks the read values of ``DOMAIN_MASK_LO``,
``DOMAIN_MASK_HI``, ``WAY_RETIRE``, ``TRK_QUOTA`` and ``TRK_QUOTA_STS``.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_reconf_ref_selftest``
     - Accesses that the register chapter refuses, wrong read values, and a
       leave reported done while an entry names the core, handed to the
       reference model alone. Then a flush of a core with clean and dirty
       lines, one of them shared.
     -
     - The reference model reports each, and the errors raised on purpose are
       removed again. The flushed core holds nothing and memory holds the
       dirty line.
   * - ``top_reconf_regs``
     - Reset value of every register, misaligned and unmapped offsets, writes
       to read-only registers, every refusal of ``DOMAIN_CTL``,
       ``WAY_RETIRE``, ``TRK_QUOTA`` and ``ECC_INJECT``, reserved bits, W1C of
       ``IRQ_STS``, ``ECC_STS`` and ``ECC_LOG``, ``IRQ_EN`` against
       ``hn_irq``, and an access in the first cycle after reset.
     -
     - Each access ends with the PSLVERR the register chapter gives, refused
       accesses read zero and change nothing, and ``hn_irq`` follows status
       and enable. The refusal of a leave of the last core in the mask is not
       tested, because it needs 63 leaves.
   * - ``top_reconf_leave_bcast``
     - Core 37 leaves while the copies to it of two counted broadcasts, sent
       right after the leave write, are held in the mesh.
     - A core leaving while a broadcast to it is in flight
     - The mask bit clears while the copies are held, ``DONE`` comes only
       after the delivery reports. A later broadcast leaves core 37 out, its ReadShared is
       refused, and it is served again after a join.
   * - ``top_reconf_leave_chain``
     - Core 37's ReadShared waits in the chain of a line whose active
       ReadUnique has its forward held, when the leave is written.
     - L3
     - No ``DONE`` while the request is chained. The request completes
       normally, the scan then removes the entry with the owner's dirty data
       written to memory, and a later request of core 37 is refused.
   * - ``top_reconf_join_counted``, ``top_reconf_join_full``
     - Core 40 joins while the copy of a counted (or full-ack) broadcast to
       core 50 is held, and a second broadcast is requested meanwhile. The
       unknown entries of the full-ack case are made with ``ECC_INJECT``.
     - L8
     - The second broadcast is not sent and the mask bit stays clear until
       the first is delivered. The second then includes core 40, and the
       full-ack one has all 64 cores in its mask.
   * - ``top_reconf_retire_traffic``
     - Way 11 is retired under random traffic of 32 cores while the entry in
       way 11 of a full set (set 4, early in a sweep in set order) is held by
       a completion entry whose CompAck is held.
     - L7
     - ``SWEPT`` not read while the CompAck is held. After it, no valid entry
       is left in way 11, during and after the traffic, and the held line's
       holder was back-invalidated. Returning the way starts no sweep.
   * - ``top_reconf_retire_multi``
     - Ways 4 to 7 retired in a full set, four more lines read, then way 5
       returned and one more line read.
     -
     - The lines of the retired ways are invalidated, the set keeps exactly 12
       entries in the other ways, and the next miss after the return takes
       way 5 without a back-invalidation.
   * - ``top_reconf_walks_together``
     - A retire of way 2 and a leave of core 37 written back to back over a
       full set, with a second retire and a join written while both run.
     -
     - The second retire and the join are refused, both operations finish,
       way 2 is empty, the set keeps 15 entries and core 37 is refused.
   * - ``top_walk_sweep``
     - Random traffic of 56 cores on 1,024 lines, with cores 56 to 63 keeping
       four lines busy. Ways 0 to 7 and the ways of the busy lines are retired
       through ``WAY_RETIRE`` after 40,000 cycles, the last 20,000 of which
       give the undisturbed rate, and one of ways 0 to 7 is re-enabled once
       the sweep has passed half the sets.
     - L7
     - ``SWEPT`` within 200,000 cycles, no valid entry left in a retired way
       then or after more traffic, held entries queued and free ones claimed,
       and the request rate during the sweep at least 80% of the rate before
       it with no wait over 2,000 cycles.
   * - ``top_walk_scan``
     - The same traffic. Core 5 is stopped and flushed, then leaves through
       ``DOMAIN_CTL`` while the others keep working on its former lines.
     -
     - No entry names core 5 after its flush or after ``DONE``, the scan
       passes every set, core 5 gets no snoop after ``DONE`` and its
       ReadShared is refused.
   * - ``top_reconf_quota``
     - The core quota lowered from 64 to 16 while all 64 core trackers wait
       for memory, traffic under 16, raised to 48 while 16 are busy. The
       eviction quota lowered from 16 to 8 while write-backs with held data
       fill the class, then raised again.
     -
     - ``TRK_USAGE`` keeps every busy tracker after a lowering, so nothing is
       aborted, and every transaction completes with its data. Usage stays at
       or below a lowered quota and rises above the old one after a raise.
   * - ``top_reconf_reset_sweep``, ``top_reconf_reset_leave``
     - Reset during a sweep under random traffic, and during a leave. An APB
       read and a request in the first cycle after reset. In the first test,
       a retire is also written during the directory clear after a reset.
     -
     - The first access completes, every register reads its reset value, no
       sweep or leave continues, and the leaving core is served normally. The
       retire written during the clear is accepted, reads busy and sweeps
       the way after the clear.
   * - ``top_leave_snoop_queued``
     - The mesh gives the slice four snoop credits, and five I/O reads of
       lines owned by cores 10 to 14 send SnpCopy flits that are held at the
       owners, so the slice is left with a snoop it cannot send. Core 37's
       ReadShared is in a completion entry (its data held) when its leave is
       written. Its line is then granted in E, so the leave scan must send
       core 37 a SnpToHome that has no credit.
     - A core leaving while a named snoop to it is queued inside the slice
     - At least one SnpCopy left unsent. Over 24,000 cycles with the credits
       held, either no ``DONE`` with the SnpToHome unsent and the mask bit
       set, or ``DONE`` only after the SnpToHome has been answered. After the
       release, exactly one SnpToHome reaches core 37, ``DONE`` follows, the
       mask bit is clear, no entry is left and core 37 is refused.
   * - ``top_leave_grant_unused``
     - With the core quota at its reserve of 8 and every core tracker held,
       cores 37 to 40 send four ReadShared each. The retried ones get
       grants, which the cores take but never use, and the four cores then
       leave. Sixteen other cores are then retried with the trackers held
       again.
     - A leave with credit grants outstanding and never used
     - Each leave reads ``DONE`` within 40,000 cycles. With the trackers
       held again, sixteen other cores get at least as many grants as the
       four cores did, every request completes, and the four cores are
       refused.
   * - ``top_leave_transit``
     - Core 44 leaves and joins once, so that the query core stays 44. Then,
       fifteen times, its ReadShared of a line in set 0 is held on the mesh
       and released so that it arrives at the port between 3 cycles after
       and 30 cycles before the leave's write, and the core joins again.
       Finally its resend waits in the granted-request buffer, with the core
       quota at its reserve of 8 and the core trackers held by forwards
       waiting at core 10, when the leave is written.
     - A leave while the core's last request is on the mesh, at the port, at
       issue, in D1 to D6 or active, or in the granted-request buffer
     - Every leave reads ``DONE``. A request that arrived at least one cycle
       before the write is served and any later one is answered
       ``RSPO_ERROR``, as is the buffered resend. After ``DONE`` the core
       holds no line and no entry names it. ``lhn_quiet_chk`` holds
       throughout.
   * - ``top_leave_transit_new``
     - The same fifteen offsets, each with a core that has not left before
       (45 to 59), so that every leave changes the query core.
     - The same, with the three cycles in which the sequencer ignores the
       reports
     - As ``top_leave_transit``.
   * - ``top_bi_queue_held``
     - The eviction quota raised to 64, four directory sets full of lines held
       in S by one core each, and 48 ReadShared misses to those sets while
       every snoop and every CompAck is held for 1,500 cycles, so that more
       victims wait than the mesh credits and the victim queue can take.
     - T19
     - More than 16 eviction-class trackers held during the hold. Every miss
       completes, each set keeps four of its first lines and lost the other
       twelve from every cache and the directory, and the slice drains.

Load
~~~~

Load is the offered request rate with the workload mix, as a fraction of the
accepted request rate that the same test measures at saturation. The offered
rate counts the ReadShared and ReadUnique requests that the generator places,
one third ReadUnique, on the lines and with the sharer and broadcast steering
of the workload mix (Workload mix above). A single offer stream for the whole
slice places each offer at a random core, trying up to 16 cores, and an offer
that finds no core able to take it is counted as unplaced. The accepted rate
is the number of core-class requests completed per cycle, refused requests not
counted.

Each load test runs its phases from reset on the same seed, with the mesh and
memory settings of the workload mix. The saturation phase offers one request
per cycle and measures the accepted rate over 10,000 cycles after 3,000 cycles
of warm-up. The 2,000-cycle wait check of the core models is off in this phase
only. Every later phase offers 60% of that rate and measures the accepted
rate and the longest wait from first send to completion over 20,000 cycles
after 3,000 cycles of warm-up. A disturbance starts at the beginning of the
window. A test prints every figure and fails if a 60% phase has a request
waiting over 2,000 cycles, if the offered rate is off its intended value by
more than 5%, or if the disturbed rate is below 80% of the undisturbed rate
of the same run.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Phases
     - Pass criterion
   * - ``top_load_saturation``
     - Saturation.
     - Some offers unplaced, so the phase was saturated.
   * - ``top_load_undisturbed``
     - Saturation, then 60% load.
     - No wait over 2,000 cycles.
   * - ``top_load_sweep``
     - Saturation, 60% load, then 60% load with way 11 retired at the start of
       the window.
     - Disturbed rate at least 80% of the undisturbed one, no wait over 2,000
       cycles, no valid entry in way 11 once ``SWEPT`` reads 1.
   * - ``top_load_leave``
     - As above, core 37 stopped, flushed and removed from the domain at the
       start of the window. Its share of the offers goes to the other cores.
     - As above for rate and waits. Core 37 receives no snoop after ``DONE``,
       and its ReadShared after the phase is refused.
   * - ``top_load_changes_1`` to ``_3``
     - Saturation, 60% load, then 60% load with random sweeps, leaves and
       joins, core quotas of 40 to 64 and eviction quotas of 12 to 16 during
       the window, on seeds 1 to 3.
     - No wait over 2,000 cycles. The ratio is printed but not checked,
       because the rate target does not cover a lowered quota.
   * - ``top_random_load_1`` to ``_3``
     - Saturation and 60% load with the random traffic of ``top_random``
       instead of the workload mix: 512 lines, one request in three a
       ReadUnique followed by a store, eight lines held per core, on seeds 1
       to 3.
     - No wait over 2,000 cycles.
   * - ``top_hot_load_1``, ``_2``
     - Saturation of cores 24 to 63 alone, then 60% load of the workload mix
       on them without and with cores 0 to 23 hammering one directory set as
       in ``top_hot_set``, on seeds 1 and 2.
     - No wait over 2,000 cycles in either 60% phase, some retries with the
       hot set, and the other cores' accepted rate at least 80% of the rate
       without the hot set. The 80% is the rate that the specification sets
       for a way sweep or a core leave under the same load, the only
       disturbance figure it gives.

Directory errors
~~~~~~~~~~~~~~~~

Errors are made only through ``ECC_INJECT``. A test reads the way of the
target line through the directory backdoor, arms the register and makes one
request that writes the row of the line's set (a request to the line or to
another line of its set). Once ``ARM`` reads 0, the reference model is told the
effect that the register chapter gives: the entry becomes unknown, or for a
tag word error on an idle way the entry is lost and its set gets a marker,
which serves every miss of the set as unknown and pulls a WriteBack that
misses. Expected syndromes are computed with the code of the register chapter
by the testbench's own encoder.

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_ecc_corr``
     - One flipped bit found by a read pass (owner pointer), by a WriteBack
       (owner pointer) and by a sweep (tag word).
     -
     - Every snoop and datum as without the error, ``CORR_COUNT`` 1 after the
       pass and still 1 after a second read of the set, no log, no status.
       W1C of the count.
   * - ``top_ecc_uncorr_shr``
     - Two flipped bits of the sharer word on a line in S, in M at another
       core, in O with sharers (read and write), counted, and counted with a
       dirty owner.
     - L4
     - The next access sends a full-ack broadcast and gets the latest data,
       ``UNCORR_COUNT`` 1, the log holds set, way, word and syndrome, the
       interrupt is raised, and the next read is served by name.
   * - ``top_ecc_uncorr_tag``
     - Two flipped bits of the tag word on an idle way of a dirty line, with
       the owner's WriteBack next, two misses in the marked set, a marker
       clear after a flush. Then the same on a way held by an active
       ReadUnique.
     - L4, S3
     - Marker case: the WriteBack is pulled, misses send full-ack broadcasts,
       the log has ``MARKER`` set, and after the clear a miss sends no
       broadcast. Held case: ``MARKER`` clear, the entry is served as unknown
       once and then by name.
   * - ``top_ecc_random_1`` to ``_3``
     - One flipped bit at a random entry bit and way, 24 times under random
       traffic, never in a way that still has an unfound error. Then one
       uncorrectable sharer word, armed only once every notice of the core
       models has been answered and the slice is idle, because a notice that
       follows a fill over a core model's capacity would write the next row.
     -
     - ``CORR_COUNT`` plus the damaged codewords left in the RAM equals the
       injections, no log and no interrupt until the uncorrectable error,
       which is logged and raises the interrupt.
   * - ``top_ecc_reset``
     - Reset with an injection armed.
     -
     - ``ECC_INJECT`` reads 0 in the first cycle after reset, and traffic
       afterwards leaves no damaged codeword and counts no error.
   * - ``top_marker_tag_way5``, ``top_marker_tag_way0``
     - A set of 16 lines, line k held in E by core k, with two flipped bits
       of the tag word of way 5 (way 0), found by an I/O read of another line
       of the set. Core 40 then reads the line of way 0.
     - L4
     - The I/O read gets a full-ack broadcast and the latest data. The log
       has ``MARKER`` set, ``WORD`` 0 and the way, the marker stays in its way
       and the I/O read's line gets no entry. With way 5 the line of way 0
       keeps its entry and its read is a SNP_FWD_SHARED to core 0 alone. With
       way 0 that line was the one lost, and its read gets a full-ack
       broadcast and E. After a flush and a marker clear every line reads
       back its latest value.
   * - ``top_marker_writeback``
     - The way 0 case with lines 0 to 11 in M, then the WriteBack of the lost
       line.
     - L4
     - The WriteBack is answered RSPO_WB_PULL, memory holds its data, and
       every line reads back its latest value after the marker clear.
   * - ``top_marker_io_write``, ``top_marker_io_partial``, ``top_marker_amo``
     - A set of 15 lines with two flipped bits of the sharer word of its
       invalid way, found by a full-line I/O write, a partial I/O write or an
       atomic to another line of the set. Core 40 then reads the line of way
       0.
     - L4
     - The operation gets a full-ack broadcast and writes no entry, memory
       holds its data, the log has ``MARKER`` and ``WORD`` set, the marker
       stays, and the read of the line of way 0 is a SNP_FWD_SHARED to its
       holder alone.
   * - ``top_marker_full_set``, ``top_marker_full_set_unique``
     - The set of 15 lines with two flipped bits of the sharer word of its
       invalid way, found by a read of the line of way 0 by a second core, so
       that no miss passes the set first. Each other line is read by a second
       core, then core 60 misses in the full set with a ReadShared
       (ReadUnique).
     - L4
     - The log has ``MARKER`` and ``WORD`` set, the marker stays and the
       line of way 0 keeps its entry. Every read is a SNP_FWD_SHARED to the
       holder alone. For the miss a line of
       the set is back-invalidated, and the miss gets a full-ack broadcast and
       E (M). Every request is answered within the wait rule of a line with
       nothing ahead, W + T, which is 1,528 cycles at the test's mesh delay of
       at most 4 cycles and memory latency of 120 cycles. The wait rule
       checker is armed with the same figures.
   * - ``top_marker_lost_full``
     - The way 5 case followed into a full set: the 15 lines that keep their
       entries are read by a second core, then core 60 misses with a
       ReadShared.
     - L4
     - As for ``top_marker_full_set``.
   * - ``top_review_marker_notice_reserve``,
       ``top_reduced_review_marker_notice_reserve``,
       ``top_reduced_review_marker_notice_default``,
       ``top_review_marker_notice_default``
     - A full set whose tag word of one way is lost while the line of that
       way is held by the eviction quota less ``EvictKeepFromBi`` cores.
       The snoops of that many conflict victims are held so that a ReadShared
       of the lost line finds no spare, the holders send their notices, and
       the victims are released one at a time. Eviction quota at the reserve
       (8, 2) or at the default (16, 3).
     - Notices behind a miss that waits for the spare
     - The read is served and every notice answered within 20,000 cycles of
       the last release.
   * - ``top_notice_spare_low``, ``top_notice_spare_high``,
       ``top_notice_spare_large``, ``top_notice_spare_random_1``
     - The case of ``top_review_marker_notice_reserve`` from reset at each
       eviction quota of a list, with the quota less ``EvictKeepFromBi``
       conflict victims (at most 44) and as many holders of the lost line (at
       most 63). The notices follow the read by 16 and 129 cycles at quotas 8
       to 12, by 10 and 64 cycles at 13 to 16, by 16 cycles and one random
       offset at 24, 48 and 96, and by one random offset of 10 to 129
       cycles at 8 to 16 (seed 1).
     - Notices behind a miss that waits for the spare, at every quota from
       the reserve to the default and at 24, 48 and 96
     - With every victim served and the quota less the keep held,
       ``EVICT_USED`` equals the victims. The read and every notice finish
       within the wait rule of a line after the last release, with the
       notices ahead, and fail at 20,000 cycles. Each notice is answered
       ``RSPO_WB_PULL`` or ``RSPO_EVICT_ACK`` as it was a WriteBack or an
       Evict, the reader holds the line in E with its latest data, a line of
       the lost line's set was back-invalidated, and the class usage is idle
       at the end.
   * - ``top_notice_pool_shared``
     - The case at the default eviction quota with the core quota raised to
       the pool less the eviction reserve and the I/O quota to twice its
       default. Before the notices, every second other core reads the lost
       line, each other core makes two misses in the victims' sets, and the
       I/O port makes eight reads of both.
     - Notices and the waiting miss in a pool that the other classes fill
     - The pool holds at least all but the I/O reserve and one tracker with
       the notices sent. Every request, notice and I/O read is answered
       within 20,000 cycles of the last release.
   * - ``top_notice_pool_lower_held``, ``top_notice_pool_lower_mid``
     - The case at the default eviction quota, lowered to the reserve while
       the notices wait, before the first release or once half of the held
       victim lines are released.
     - A spare beyond a lowered quota
     - As for ``top_notice_pool_shared``.
   * - ``top_notice_pool_recovery_reserve``, ``_mid`` and ``_default``
     - The recovery of the registers chapter after ``ECC_LOG.MARKER`` reads
       1, at eviction quotas 8, 12 and 16. The quota less
       ``EvictKeepFromBi`` conflict victims are held, a miss of the lost line
       waits, and every holder of a line of the logged set flushes it while
       8 other cores make 6 reads each of lines of the set (30% ReadUnique)
       and the victims are released 100 cycles apart. The set is then
       flushed again and the marker cleared.
     - The documented recovery provoking the notice and spare wait
     - Every request and notice is answered within 20,000 cycles of the last
       release, the marker clear finishes and leaves no marker, and every
       line of the set reads back its latest value.
   * - ``top_notice_pool_recovery_random_1`` to ``_3``
     - The recovery with the quota, held victims, holders, readers, reads,
       ReadUnique share, release gap and flush delay drawn from the seed.
     -
     - As for ``top_notice_pool_recovery_reserve``.

Pointer-mode tests
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_smoke``
     - The example sequence of the specification, with states and data.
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
   * - ``top_hot_set``, ``top_hot_set_2``
     - Cores 0 to 23 send ReadShared, ReadUnique and stores to 32 lines of one
       directory set beside random traffic of the other cores, with delays
       and backpressure.
     -
     - No request or notice open over 2,000 cycles, some requests retried,
       the other cores at 80% or more of their undisturbed rate, drained.

In ``top_hot_set`` (seed 1) and ``top_hot_set_2`` (seed 2) the other 40 cores
run the random traffic of ``top_random`` on 512 lines of other sets, twice
from the same seed. In the first run the hot cores are idle. In the second
each hot core issues a request with probability 0.1 per cycle while it has
fewer than four open, to 32 lines that share set index bits [14:4], half of
the requests to four of those lines. A request is a ReadShared, a ReadUnique
or a ReadUnique followed by a store, or a load or store hit where the copy
allows it. Hot cores hold at most four lines and also evict a random line
with probability 0.01 per cycle. Twice as many lines as ways force conflict
back-invalidations. Each run measures the completed requests of the other
cores per 1,000 cycles over a window of 20,000 cycles after 2,000 cycles of
warm-up, and drains. The two runs use different lines of the same layout, so
that neither starts with lines left in the caches by the other. The
blocked-set skip of the granted-request buffer is tested in isolation by
``ing_hot_sets``.

Credits, read data order and quotas
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 34 16 28

   * - Test
     - What it covers
     - Finding or corner case
     - Pass criterion
   * - ``top_snoop_credit_hold``
     - The mesh returns one snoop credit after reset and then none. Every
       core reads two lines into E, then sends ReadShared for two lines that
       other cores own, all in one cycle, which makes 128 SNP_FWD_SHARED
       dispatches. The credits return 3,000 cycles later.
     - A dispatch without a credit waits, and so do those behind it
     - At most one SNP_FWD_SHARED during the hold. Within 20,000 cycles of
       the return every ReadShared completes after exactly one
       SNP_FWD_SHARED, with the requester in S holding the line's data and
       the owner in O. The wait rule holds. The 2,000-cycle check of the
       core models is off, because the hold alone is longer.
   * - ``top_snoop_credit_random_1``
     - The traffic of ``top_random_1`` with four credits on each outbound
       channel, and snoop credit returns held back in windows of 20 to 90
       cycles, 10 to 150 cycles apart. Four credits are given so that a
       window often leaves the slice without a snoop credit while dispatches
       keep coming, which 8 or 16 credits rarely do.
     - As above, under random traffic
     - No error, drained, the wait rule held.
   * - ``top_rdata_interleave``
     - Core 2 and core 1 send ReadShared misses on consecutive cycles. The
       memory returns beat 0 of each, then beat 1 of each
       (``R_FIRST_BEATS``).
     - Read data of two IDs interleaved
     - The memory interleaved the beats. No other flit between the two beats
       of a line on data-out, and both cores in E with the memory's data.
   * - ``top_rdata_interleave_amo``
     - Cores 0 to 47 keep two read misses each in flight, as in
       ``top_read_bw``, and the memory interleaves its R beats at random
       (``R_RANDOM``). Core 60 sends AMO_ADD to one of 16 lines every 50
       cycles for 12,000 cycles.
     - Atomic results among interleaved read data
     - The memory interleaved beats. No other flit between the two beats of
       a line, and every AMO answered within the 2,000-cycle check of the
       core models. The ports show no bound on a waiting result's delay, so
       the longest time from request to result is printed only.
   * - ``top_evict_quota_reserve``
     - On an idle slice, which reads ``EVICT_USED`` 1, the eviction quota is
       written to its reserve. A core holding a line in E sends Evict, then
       16 cores send Evict together.
     - Eviction quota at its reserve, with the back-invalidation spare taken
     - The write is accepted and shown in ``TRK_QUOTA_STS``. The first Evict
       is answered with ``RSPO_EVICT_ACK`` within 2,000 cycles, then every
       other Evict, and ``EVICT_USED`` never reads above the quota.
   * - ``top_evict_reserve_victim``
     - On an idle slice ``TRK_QUOTA`` is written with the eviction quota one
       below ``ReserveEvict``, then at ``ReserveEvict``. Cores 0 to 15 each
       read one line of one set into E, one after the other, and core 50
       reads a seventeenth line of the set.
     - Conflict victim at the least accepted eviction quota
     - The first write is refused and the second accepted. One SnpToHome
       goes to the holder of one set line, core 50 is answered E with the
       line's data within 2,000 cycles, and the other 15 lines stay held.
       The idle slice then reads ``TRK_USAGE`` 0x00010000. The wait rule
       holds.
   * - ``top_evict_reserve_sweep``
     - The quota and the full set of ``top_evict_reserve_victim``, then
       ``WAY_RETIRE`` 0x0008. Once the sweep has finished, the way is
       re-enabled and core 50 reads a seventeenth line of the set.
     - Way sweep at the least accepted eviction quota
     - ``WAY_STS`` reads ``SWEPT`` within 16,384 cycles, twice the least walk
       time of 2048 sets at one pass every fourth cycle. The sweep sends one
       SnpToHome, to the holder of the line in way 3, and leaves way 3 of
       the set invalid. The read after the re-enable takes way 3 without a
       snoop, and the idle slice reads ``EVICT_USED`` 1. The wait rule holds.
   * - ``top_evict_reserve_leave``
     - At the same quota core 37 stores two lines and reads two more, flushes
       them, and leaves while one more ReadShared of it waits for its read
       data (held in the mesh), so the scan finds that line named by the
       core. The core joins again afterwards.
     - Leave scan at the least accepted eviction quota
     - Every notice of the flush is answered, ``DOMAIN_STS`` reads ``DONE``
       within 16,384 cycles of the leave write, and one SnpToHome of the read
       line has gone to core 37, which then holds no line. The mask bit is
       cleared and a later request of the core is refused.
   * - ``top_evict_reserve_notices``
     - At the same quota the set of ``top_evict_reserve_victim`` is filled
       and every snoop is held in the mesh, then core 50 misses in the set.
       While the victim's SnpToHome is held, cores 20 to 27 send four
       WriteBacks and four Evicts of lines in other sets and four holders of
       other lines of the full set send Evict.
     - Notices while a back-invalidation is in flight at the least accepted
       eviction quota
     - The SnpToHome is sent within 2,000 cycles of the miss. All twelve
       notices are answered (eight ``RSPO_EVICT_ACK``, four ``RSPO_WB_PULL``)
       within 2,000 cycles while the victim's holder still has its line, and
       ``EVICT_USED`` never reads above the quota. Once the snoops are
       released, core 50 is answered E within 2,000 cycles and memory holds
       the written-back data.
   * - ``top_quota_step_1`` to ``_6``
     - The eviction quota written to each value from 8 to 22, 23 to 37, 38
       to 52, 53 to 67, 68 to 82 and 83 to 96, while cores 32 to 47 run
       random traffic on 256 lines of 16 other sets at 4 requests per 1,000
       cycles each. At each quota cores 0 to 15 fill a fresh directory set
       and core 50 reads a 17th line of it, then cores 16 to 31 read a line
       each and send eight Evicts and eight WriteBacks together. Then way
       ``quota % 16`` is retired and swept, and one of cores 56 to 63 leaves
       while the data of a read made before the leave is held on the mesh,
       then joins again.
     - Every accepted eviction quota, conflict victims, sweeps and leave scans
       competing with notices for eviction-class trackers
     - Quotas 7 and 97 are refused. Each write is accepted and shown in
       ``TRK_QUOTA_STS``. The miss is answered in E within 5,000 cycles with
       exactly one line of the set back-invalidated by a home snoop, the
       notices are answered within 5,000 cycles with ``EVICT_USED`` never
       above the quota, the sweep reads ``SWEPT`` within 60,000 cycles with
       the way empty, and the leave reads ``DONE`` within 60,000 cycles with
       the leaving core's line back-invalidated and no entry naming the
       core. Once idle at the default quota ``TRK_USAGE`` reads 0x00010000,
       and the slice drains.
   * - ``top_random_evict_reserve_1``
     - The traffic of ``top_random_1``, with the eviction quota written to
       ``ReserveEvict`` before the traffic starts and left there
       (``+evict_quota_reserve``). The 512 lines fill 32 directory sets with
       exactly 16 lines each, so no miss needs a conflict victim, and the run
       covers notices and the idle spare at the reserve.
     - Eviction quota at its reserve under random traffic
     - The write is accepted and shown in ``TRK_QUOTA_STS``. No error,
       drained, and ``EVICT_USED`` reads 1 at the end.

The quota step tests take the range of quotas from ``+quota_from=`` and
``+quota_to=``, and ``+walk_stride=`` runs the sweep and the leave scan only at
every given quota (1 in the suite, so at every quota). The background traffic
and the notices hold at most 15 eviction-class trackers at once, so quotas
above about 16 are accepted and stepped but never reached.

Reference directed tests
~~~~~~~~~~~~~~~~~~~~~~~~

These tests, registered in ``dv/ref/ref_tests.mk``, check the pointer-mode
transitions and their races against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - What it covers
     - Finding
   * - ``top_ref_example``
     - The example sequence of the specification.
     -
   * - ``top_ref_fwd_e``, ``top_ref_fwd_m``, ``top_ref_fwd_o``
     - ReadShared and ReadUnique forwarded from an owner in E, M and O.
     -
   * - ``top_ref_upgrade_s``, ``top_ref_upgrade_o``
     - ReadUnique from a listed sharer and from the owner.
     -
   * - ``top_ref_upgrade_s_of_o``
     - A sharer of a line owned in O upgrades, and the owner gets SnpInv.
     - P4
   * - ``top_ref_evict_cross_fwd``
     - A clean E eviction crossing SnpFwdShared. The Evict is held in the
       mesh, the ReadShared completes, and the Evict then runs on its own.
     - O3, N2
   * - ``top_ref_evict_cross_fwd_unique``
     - A clean E eviction crossing SnpFwdUnique, awaited and answered by the
       transaction.
     - O3
   * - ``top_ref_evict_cross_inv``
     - An Evict crossing a named SnpInv.
     - L2
   * - ``top_ref_compack_early``
     - CompAck arriving before the owner's snoop ack.
     - O4
   * - ``top_ref_wb_order``
     - Two write-backs of one line while the first awaits BRESP.
     - O5
   * - ``top_ref_wb_race_fwd``
     - A WriteBack racing SnpFwdShared and SnpFwdUnique.
     -
   * - ``top_ref_conflict_sharers``, ``top_ref_conflict_dirty``
     - Seventeen lines in one set, the victim held by four sharers or by one
       dirty owner.
     -
   * - ``top_ref_fifth_sharer``
     - A fifth holder turns the entry counted and invalidates nobody.
     -
   * - ``top_ref_counted_upgrade``
     - Counted ReadUnique with a forwarding owner, on a ``DST_S`` entry, and
       with a crossing Evict.
     -
   * - ``top_ref_unknown_read``
     - An entry made unknown with ``dir_set_unknown`` heals on its next
       access.
     -
   * - ``top_ref_cmp_race_0`` to ``top_ref_cmp_race_8``
     - A read arrives while the first reader's completion entry is freed, with
       the CompAck released 0 to 8 cycles late.
     - S1
   * - ``top_ref_checker_selftest``
     - The checkers fire on broken input, and the errors raised on purpose are
       removed again.
     -

Reduced layout configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole tracker and the whole ingress are laid out at the reduced counts
that ``lhn_pkg`` gives under ``LHN_LAYOUT_REDUCED`` (8 trackers, 4 completion
entries, core queues and a granted-request buffer of 2). The same counts are
simulated on a ``tb_top`` build of their own (``reduced``, declared in
``dv/tests/reduced.mk``), which shares no objects with the full-size build, so
the design that is laid out is also one that is run. The tests below run on
it with the same testbench, reference model, global checker and wait rule
checker.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
   * - ``top_reduced_smoke``
     - The example sequence of ``top_smoke``
   * - ``top_reduced_random_1``
     - The traffic of ``top_random_1``
   * - ``top_reduced_amo_io_mix_1``
     - The atomic, I/O and core traffic of ``top_amo_io_mix_1``
   * - ``top_reduced_evict_quota``
     - The steps of ``top_evict_quota_reserve``, with the eviction quota at
       ``ReserveEvict`` of the reduced package
   * - ``top_reduced_evict_reserve_victim``, ``top_reduced_evict_reserve_sweep``,
       ``top_reduced_evict_reserve_leave``, ``top_reduced_evict_reserve_notices``
     - The steps of the ``top_evict_reserve`` tests, with the eviction quota at
       ``ReserveEvict`` of the reduced package
   * - ``top_reduced_quota_step_all``
     - The steps of the quota step tests at every eviction quota from the
       reserve to 8, each with a sweep and a leave scan, and the background
       traffic at 1 request per 1,000 cycles per core
   * - ``top_reduced_random_evict_reserve_1``
     - The traffic of ``top_random_1`` with the eviction quota at its reserve
       (``+evict_quota_reserve``)
   * - ``top_reduced_amo_io_mix_evict_reserve_1``
     - The traffic of ``top_amo_io_mix_1`` with the eviction quota at its
       reserve
   * - ``top_reduced_notice_spare``
     - The case of the ``top_notice_spare`` tests at every eviction quota from
       the reserve to 8, the notices 10, 16 and 129 cycles after the read
   * - ``top_reduced_notice_spare_random_1``
     - The same quotas with two random offsets each (seed 1)
   * - ``top_reduced_notice_pool_shared``,
       ``top_reduced_notice_pool_lower_held``,
       ``top_reduced_notice_pool_lower_mid``
     - The steps of the ``top_notice_pool`` tests of the same names

Each test names the tracker count it expects (``+trackers=8``) and fails when
the build or the tracker pool has another count. The traffic is that of the
full-size tests and far exceeds what four core trackers serve, so nearly
every request is retried once (838 of 847 in ``top_reduced_random_1``). The
2,000-cycle bound is stated for the full slice, so the random tests hold
requests to the wait rule of a line instead, whose re-issue term the checker
takes from ``NumTrk`` (320 issue cycles at 8 trackers). Every size that the
testbench depends on is read from ``lhn_pkg``, so the same sources serve both
builds. The reduced build is not linted in CI. Verilator reports bit-selects
of 8-entry arrays by 7-bit tracker indices there, which the full build does
not have.

Runs outside the suite on the reduced build show a gap in the wait rule. In
the workload mix (``+test=mix``, seeds 1 and 2, ``+wait_rule_only``) eviction
notices waited up to 488 cycles against a bound of 392, with up to 15 notices
queued for the two eviction trackers. The rule has no term for a notice that
waits for an eviction-class tracker. At full size, where the rule's
re-issue term is 1,112 cycles, no run has shown a notice past its bound, but
nothing in the rule bounds that wait either. The same runs miss the workload-mix targets,
which are stated for the full slice.

Unit tests
~~~~~~~~~~

Each unit test drives one unit with models of its neighbours, written from the
microarchitecture chapter, with the unit's bound checker attached.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - What it covers
     - Finding
   * - ``dir_secded``
     - SECDED encoder and decoder against a table-driven reference, clean,
       corrected and uncorrectable codewords.
     -
   * - ``dir_victim``
     - Victim choice against a reference scan, with random locked and retired
       ways.
     -
   * - ``dir_pipe``, ``dir_pipe_bank``
     - The directory pipeline with a sharer encoder stand-in, operations
       spread over the banks and concentrated on one bank, and the victim
       weight of every way.
     - B1, S5
   * - ``shr_enc``
     - The sharer encoder against the home action tables for pointer, counted
       and unknown entries, with counts of the fifth holder, the count falling
       to the pointer capacity, to one and to zero with and without an owner,
       the owner leaving, counted ReadUniques and back-invalidations, full-ack
       passes and pulls in a set with an unknown tag.
     - O2, L5
   * - ``shr_snp``
     - Snoop issue with both sources: named snoops, multicasts, counted and
       full-ack broadcasts with slots and delivery reports in any order, the
       domain mask changed at random, and the per-core named snoop counts.
     - O2, L5, L8
   * - ``shr_bi``
     - The back-invalidation engine against random offers and backpressure.
     -
   * - ``ing_random``, ``ing_scarce``, ``ing_ample``
     - The ingress at moderate, scarce and ample tracker supply, with retries,
       credit grants and the granted-request buffer.
     - B2
   * - ``ing_reset``, ``ing_blocked_reset``
     - Reset in mid-traffic and a request in the first cycle a credit allows,
       the second with blocked sets.
     -
   * - ``ing_notice_pileup``
     - Notices from most cores queued at once, claimed in and out of order and
       rarely taken for issue.
     - S2, L1
   * - ``ing_answer_mix``
     - Claimed answers on a congested response path beside retries and credit
       grants.
     -
   * - ``ing_hot_sets``
     - Granted resends on four hot sets while one of them is blocked at a
       time, so that the oldest resend is often passed over.
     -
   * - ``out_arb_random``
     - Output arbitration with random credits and sources.
     -
   * - ``mem_rd``, ``mem_wr``, ``mem_raw``
     - Memory reads from D5 and deferred reads, writes, and reads after writes
       to one line with slow responses.
     - O5
   * - ``mem_rd_interleave``
     - Memory reads whose R beats the memory model interleaves across IDs,
       with every line checked to leave as two consecutive beats.
     - T15
   * - ``rsp_collect``
     - Routing of acks, CompAcks, delivery reports and data beats.
     -
   * - ``trk_rand``, ``trk_rand_s2``, ``trk_quota``
     - Random pointer-mode transactions, with long delays, and class quotas.
     -
   * - ``trk_spare_quota``, ``trk_reduced_spare_quota``
     - The eviction quota lowered to its reserve while the idle spare is
       held, then eviction notices, at full size and on a unit build with the
       reduced sizes. Every notice under the quota must get a tracker.
     - T17
   * - ``trk_lock``
     - Line lock, chains, completion entries and the eviction-class spare.
     - O4, S1, L1
   * - ``trk_bcast``, ``trk_bcast_s2``
     - Random transactions of every broadcast form with crossing notices and
       the requester's own notices. They fail unless claims, D4 resolutions,
       deferred reads and own notices all occurred.
     - P1
   * - ``trk_notice``
     - Directed cases: counted broadcast with sharer notices before the
       broadcast is sent, between acks and after the last other ack; full-ack
       broadcast with an Evict and a WriteBack held back; named invalidations
       answered with ``evict_pending`` before and after the notice; the
       requester's and the owner's notices left alone; CompAck and delivery
       report in each order, before and after the tracker finishes; and twelve
       counted back-invalidations holding the eviction class while their
       notices are claimed.
     - O1, O2, P1, N1, L1, S2
   * - ``trk_quota_live``
     - The core quota raised and lowered while the class is full, with the
       busy report of one core.
     -
   * - ``trk_victim_room``
     - Twenty victims forced with the victim queue held at an eviction quota
       of 40. Exactly 16 are claimed, the spare stays reserved but is not
       offered, and the next victim is claimed once the queue drains.
     - T19
   * - ``trk_notice_spare``, ``trk_notice_spare_q16``,
       ``trk_reduced_notice_spare``, ``trk_reduced_notice_spare_q3``
     - Back-invalidations with held snoops fill the eviction quota less the
       keep (quotas 8 and 16 at full size, 2 and 3 on the reduced build). Two
       requests that need a victim replay with their lines locked, and as
       many notices of one of those lines as the quota less the keep wait
       behind it. The requests must not be served before the
       back-invalidations end and must be served after. The test checks the
       number of notices that took trackers, the eviction usage and the
       spare's offer beside the held back-invalidations.
     - T21
   * - ``trk_spare_lowered``, ``trk_reduced_spare_lowered``
     - Notices held beside the spare (10 of a quota of 16, 3 of 5), the quota
       lowered below them (to 8, 2), then the spare claimed and its
       back-invalidation held. No spare is taken while it is held, and once
       it ends the spare is taken beyond the lowered quota and a request that
       needs it is served while the notices are still held.
     - T21
   * - ``trk_spare_pool_room``, ``trk_reduced_spare_pool_room``
     - The default eviction quota filled by held notices and one held
       back-invalidation, then core requests beyond the pool with the core
       quota at 96 (8). The core class stops one tracker short of the pool
       less the eviction quota and the I/O reserve, and once the
       back-invalidation ends the spare is taken while core requests still
       wait.
     - T21
   * - ``dir_ecc``
     - Correctable and uncorrectable errors in both codewords on passes that
       write and passes that would not, injection, and the error reports, with
       the macros read and written through their models.
     -
   * - ``dir_pipe_take_class``, ``dir_pipe_marker_claim``
     - A class's slot offer dropped in the cycle of a take, and a sweep pass
       claiming a way while the unused victim choice names an unknown-tag
       marker.
     -
   * - ``ing_blocked_head``
     - Ample trackers beside blocks on four hot sets. A new read of the
       blocked set is retried at the queue head while requests of other sets
       issue past it.
     -
   * - ``ing_leave``, ``ing_leave_reset``
     - Cores refused and joined again under retries, grants and blocked sets,
       with the refused core's busy report checked every cycle, and the same
       beside a reset in mid-traffic.
     -
   * - ``ing_leave_unused``, ``ing_leave_stale_join``
     - Cores refused while they hold grants that they never use or resend
       late, and joins while stale resends of the joined core are still to
       come.
     -
   * - ``ing_leave_first``
     - Every refusal timed to the first cycle in which the presented register
       holds a request the ingress would present, a queue head or a buffered
       resend, with the tracker model taking whatever is presented.
     -
   * - ``ing_amo``, ``ing_amo_leave``
     - Atomics retried and waiting in the granted-request buffer, granted
       resends whose operands fail the check, and atomics beside refusals,
       joins and a reset.
     -
   * - ``amo_alu``, ``amo_alu_s2``
     - Every atomic operation at both sizes with edge values, and results back
       to back with result backpressure.
     -
   * - ``trk_home``
     - The atomic and I/O phases of one tracker through every flow of the
       home action tables.
     -
   * - ``out_amo``, ``out_amo_starve``
     - Atomic results beside saturated and scarce-credit read data on the
       data-out channel, and results back to back while data credits return
       one at a time.
     - C5
   * - ``io_bridge``
     - The I/O bridge with models of the write buffer and the trackers:
       bursts served or refused as the interface chapter lists them, B
       responses in AW order per ID after every line of the burst is
       visible, and read data in AR order per ID.
     - L6
   * - ``io_mem``
     - The I/O bridge on the real memory interface. Each ID writes its own
       region, same-ID writes must become visible in AW order, and reads are
       served from memory or from a line filled as an owner would.
     -
   * - ``mem_wdb``
     - The write buffer's byte merge in both orders of an I/O partial write
       and an owner's line, atomic bytes, fetches to the atomic unit and the
       bridge, and the class shares with the bridge's reserve.
     - L6
   * - ``ctrl_regs``, ``ctrl_random``
     - Reset values, access rules and every write refusal, an access in the
       first cycle after reset, and random accesses and reports against a
       model of the register map.
     -
   * - ``ctrl_domain``, ``ctrl_snp``
     - Leaves and joins against lagging busy signals with named snoops and
       broadcasts in flight, every core but the last leaving, reset in a
       leave, and the control block with the real snoop issue unit.
     - L8
   * - ``ctrl_walk``, ``ctrl_ecc``
     - Walks in acceptance order, writes during the directory clear, way
       retirement during a sweep and reset in one, and the error counters,
       log, injection and interrupt timing.
     -

Soak runs
---------

Before release, every top-level test whose traffic is drawn from its
``+seed=`` was run on ten test seeds that the suite does not use, 101 to 110,
and ``top_smoke`` and ``top_random_1`` to ``_3`` were run on simulator seeds
2 to 5. The soak runs used one ``-O1`` build of ``tb_top`` made with the flags of
``make sim`` on revision ``b83b35e``. A test-seed run took the arguments of
the test's entries in ``dv/tests/tests.mk`` with its own ``+seed=`` and
``+name=``, and ``+verilator+rand+reset+2 +verilator+seed+1`` as ``make test``
passes them. At most three runs shared a machine that other builds also
loaded, so a run took two to four times its processor time, and the long
kinds reached fewer seeds before the runs were stopped. The counted, full-ack
and reference directed tests take ``+seed=`` but drive fixed sequences, and
were not run.

.. list-table::
   :header-rows: 1
   :widths: 30 30 14 26

   * - Tests
     - Arguments
     - Test seeds
     - Result
   * - ``top_random_*``
     - ``+test=random``
     - 101 to 110
     - Passed
   * - ``top_reset``
     - ``+test=reset``
     - 101 to 110
     - Passed
   * - ``top_mix_*``
     - ``+test=mix``
     - 101
     - Passed
   * - ``top_hot_line_*``
     - ``+test=mix +steer_seen``
     - 101
     - Passed
   * - ``top_hot_set``
     - ``+test=hot_set``
     - 101 to 110
     - Passed
   * - ``top_walk_sweep``
     - ``+test=walk_sweep``
     - 101
     - Passed
   * - ``top_walk_scan``
     - ``+test=walk_scan``
     - 101
     - Passed
   * - ``top_reconf_regs``
     - ``+test=reconf_regs``
     - 101 to 110
     - Passed
   * - ``top_reconf_retire_traffic``
     - ``+test=reconf_retire_traffic``
     - 101 to 110
     - Passed
   * - ``top_reconf_reset_sweep``
     - ``+test=reconf_reset_sweep``
     - 101 to 110
     - Passed
   * - ``top_load_sweep``
     - ``+test=load_sweep``
     - 101
     - Passed
   * - ``top_load_leave``
     - ``+test=load_leave``
     - 101
     - Passed
   * - ``top_random_load_*``
     - ``+test=random_load``
     - 101 to 104
     - Passed
   * - ``top_load_changes_*``
     - ``+test=load_changes``
     - 101
     - Passed
   * - ``top_ecc_random_*``
     - ``+test=ecc_random``
     - 101 to 110
     - Passed
   * - ``top_amo_io_mix_*``
     - ``+test=amo_io_mix``
     - 101 to 110
     - 102 to 106 and 108 failed on the reference model's binding of I/O snoops, since changed, and 108 and 109 on a wait over 2,000 cycles
   * - ``top_amo_io_wide_*``
     - ``+test=amo_io_mix +mix_lines=256``
     - 101 to 110
     - Passed
   * - ``top_amo_io_long_*``
     - ``+test=amo_io_mix +mix_lines=256 +cycles=60000``
     - 101
     - Passed
   * - ``top_hot_load_*``
     - ``+test=hot_load``
     - 101
     - Passed
   * - ``top_io_reset``
     - ``+test=io_reset``
     - 101 to 110
     - Passed
   * - ``top_amo_io_bytes``
     - ``+test=amo_io_bytes``
     - 101 to 110
     - Passed
   * - ``top_amo_cas_race``
     - ``+test=amo_cas_race``
     - 101 to 110
     - Passed
   * - ``top_amo_evict_cross``
     - ``+test=amo_evict_cross``
     - 101 to 110
     - Passed
   * - ``top_io_burst_cross``
     - ``+test=io_burst_cross``
     - 101 to 110
     - Passed
   * - ``top_amo_io_settings_*``
     - ``+test=amo_io_settings``
     - 101 to 110
     - 102, 103 and 108 failed on the reference model's binding of I/O snoops, since changed, the others passed
   * - ``top_amo_io_backpressure_*``
     - ``+test=amo_io_backpressure``
     - 101 to 110
     - Passed
   * - ``top_load_saturation``
     - ``+test=load_saturation``
     - 101
     - Passed
   * - ``top_load_undisturbed``
     - ``+test=load_undisturbed``
     - 101
     - Passed

``top_smoke`` and ``top_random_1`` to ``_3`` passed on simulator seeds 2 to 5
with ``+verilator+rand+reset+2``.

Failures
~~~~~~~~

Nine runs failed on one error of the reference model: ``top_amo_io_settings``
on seeds 102, 103 and 108 and the 64-line ``top_amo_io_mix`` on seeds 102 to
106 and 108, and the rerun of ``top_amo_io_settings`` on seed 102 failed in
the same way. In each an I/O write and an AMO waited on one line, and the
model took the I/O write to start while the AMO was active. On seed 102 of
``top_amo_io_settings`` (line 0x2001062) the home served the I/O write first.
It sent the SnpToHome to the core holding the line at cycle 22,145, wrote
memory at 22,167 and returned the B response at 22,168, and then read memory
for the AMO at 22,199, sent its result at 22,340 and wrote memory at 22,342.
The SnpToHome named requester 17 with transaction 0, not the AMO's core 54.
Since revision ``b83b35e`` the interface chapter has an I/O snoop carry
``req_kind`` ``SREQ_IO`` and the bridge's operation number in ``req_core``.
The reference model still took an I/O snoop to name core 0 with transaction
0, found no operation named by the flit and gave the SnpToHome to the older
waiting operation, the AMO. Every later error followed from that
binding: the I/O write's memory write taken as a start while the AMO was
active, the AMO's memory read as a read that no request needs, and its result
and CompAck as matching no transaction.

The reference model now binds such a snoop by its ``req_kind`` (Reference
model above), and the core model ignores a counted broadcast on behalf of its
own ReadUnique only when ``req_kind`` is ``SREQ_CORE``. With these changes,
on a second build of the same revision, the nine failing seeds passed apart
from ``top_amo_io_mix_108`` (below). So did ``top_chain_io_core0``, whose
ambiguity ``req_kind`` removes, and every other ``tb_top`` test of the suite
that was run on that build. These were 158 runs covering all but 29 of the
suite's top-level tests, and only seeds 108 and 109 of ``top_amo_io_mix``
failed. The workload mix, hot-line, hot-set, hot-load, load,
``top_walk_scan``, ``top_ecc_random_*``, ``top_amo_io_long_*``,
``top_read_bw``, ``top_random_2`` and ``top_random_3`` tests were not run
with the changes.

``top_amo_io_mix`` on seed 109, and on seed 108 before the binding error and
alone after the change, had core requests on one hot line waiting over 2,000
cycles with no reference-model or data error. This is the known limit of the
64-line mix for which ``top_amo_io_mix_2`` and ``_7`` are listed as known
failures, although those two seeds passed on this revision with and without
the change. Every failing seed was added to the suite, and seeds 108
and 109 are listed in ``dv/tests/known_failures.txt``.

Traffic of a random test
~~~~~~~~~~~~~~~~~~~~~~~~

On the netlist of an earlier build ``top_random_1`` issued 7,445 requests
with 81 retries, against 7,500 and 57 on its RTL with the same seeds, and
``top_amo_io_mix_1`` issued 5,382 requests on a coverage build and 5,351 on an
``-O0`` build of the same RTL. Every model then drew from Verilator's one
random stream, the core models added to the mesh model's queues and credit
counts at the edge at which the mesh model read them, and the models read the
slice's outputs at the rising edge, so the traffic followed the order in which
a build ran the processes of one edge. The testbench now keeps its traffic
independent of that order (Testbench models). With the change, six tests
(``top_smoke``, ``top_random_1``, ``top_mix_1``, ``top_amo_io_mix_1``,
``top_io_bursts``, ``top_amo_io_settings_1``) gave the same log and the same
port digests (``+port_digest``) on an ``-O0`` build without coverage and an
``-O1`` build with coverage, on simulator seeds 1 and 2. In the three tests with
I/O writes only the payload digest of the memory port differs between
simulator seeds, which follows the random initial values of the slice
(identical logs with ``+verilator+rand+reset+0``), most likely, though not confirmed, write-buffer
bytes that a partial I/O write leaves unwritten and the memory write carries
with their strobes clear. On the release netlist (``make netlist-sim``)
``top_random_1`` issued 7,536 requests with 79 retries, as on the RTL.

Not run
~~~~~~~

Seeds 102 to 110 were not run for ``top_mix_*``, ``top_hot_line_*``,
``top_walk_sweep``, ``top_walk_scan``, ``top_load_sweep``, ``top_load_leave``,
``top_load_saturation``, ``top_load_undisturbed``, ``top_load_changes_*``,
``top_hot_load_*`` and ``top_amo_io_long_*``, and seeds 105 to 110 not for
``top_random_load_*``. The shorter kinds were run first, and a run of these
took 50 to 530 s on the shared machine. Only ``top_smoke`` and the ``top_random_*`` tests were run on other
simulator seeds, and no run used a build with coverage.

Seeds 111 to 120
~~~~~~~~~~~~~~~~

A second soak ran the same kinds of test on test seeds 111 to 120, which no
test of the suite uses, on revision ``efa070c``. It used one ``-O1`` build of
``tb_top`` made by ``make simbuild T=top_smoke``, and ran the binary directly
in the build directory with the arguments of each kind below, its own
``+seed=`` and ``+name=``, and ``+verilator+rand+reset+2
+verilator+seed+1``. Two runs shared a machine whose load average stayed
between about 15 and 20 from other builds, and a run took 3 to 234 s of
wall clock. Every kind ran in under five minutes, so every kind was queued
for all ten seeds, in seed order, and the runs were stopped at a fixed time.
The workload mix, hot-line, walk, load, hot-load and long mixed tests ran in
one queue and the shorter kinds in the other, so the former reached fewer
seeds.

.. list-table::
   :header-rows: 1
   :widths: 30 30 14 26

   * - Tests
     - Arguments
     - Test seeds
     - Result
   * - ``top_random_*``
     - ``+test=random``
     - 111 to 120
     - Passed
   * - ``top_reset``
     - ``+test=reset``
     - 111 to 120
     - Passed
   * - ``top_hot_set``, ``top_hot_set_2``
     - ``+test=hot_set``
     - 111 to 120
     - Passed
   * - ``top_reconf_regs``
     - ``+test=reconf_regs``
     - 111 to 120
     - Passed
   * - ``top_reconf_retire_traffic``
     - ``+test=reconf_retire_traffic``
     - 111 to 120
     - Passed
   * - ``top_reconf_reset_sweep``
     - ``+test=reconf_reset_sweep``
     - 111 to 120
     - Passed
   * - ``top_ecc_random_*``
     - ``+test=ecc_random``
     - 111 to 120
     - Passed
   * - ``top_io_reset_*``
     - ``+test=io_reset``
     - 111 to 120
     - Passed
   * - ``top_amo_io_bytes_*``
     - ``+test=amo_io_bytes``
     - 111 to 120
     - Passed
   * - ``top_amo_cas_race_*``
     - ``+test=amo_cas_race``
     - 111 to 120
     - Passed
   * - ``top_amo_evict_cross_*``
     - ``+test=amo_evict_cross``
     - 111 to 120
     - Passed
   * - ``top_io_burst_cross_*``
     - ``+test=io_burst_cross``
     - 111 to 120
     - Passed
   * - ``top_amo_io_settings_*``
     - ``+test=amo_io_settings``
     - 111 to 120
     - Passed
   * - ``top_amo_io_backpressure_*``
     - ``+test=amo_io_backpressure``
     - 111 to 120
     - Passed
   * - ``top_amo_io_mix_*``
     - ``+test=amo_io_mix +wait_rule_only``
     - 111 to 120
     - Passed
   * - ``top_amo_io_wide_*``
     - ``+test=amo_io_mix +mix_lines=256``
     - 111 to 120
     - Passed
   * - ``top_random_load_*``
     - ``+test=random_load``
     - 111 to 120
     - Passed
   * - ``top_mix_*``
     - ``+test=mix``
     - 111 to 118
     - Passed
   * - ``top_hot_line_*``
     - ``+test=mix +steer_seen +wait_rule_only``
     - 111 to 118
     - Passed
   * - ``top_walk_sweep``
     - ``+test=walk_sweep``
     - 111 to 118
     - Passed
   * - ``top_walk_scan``
     - ``+test=walk_scan``
     - 111 to 118
     - Passed
   * - ``top_load_sweep``
     - ``+test=load_sweep``
     - 111 to 118
     - Passed
   * - ``top_load_leave``
     - ``+test=load_leave``
     - 111 to 117
     - Passed
   * - ``top_load_saturation``
     - ``+test=load_saturation``
     - 111 to 117
     - Passed
   * - ``top_load_undisturbed``
     - ``+test=load_undisturbed``
     - 111 to 117
     - Passed
   * - ``top_load_changes_*``
     - ``+test=load_changes``
     - 111 to 117
     - Passed
   * - ``top_hot_load_*``
     - ``+test=hot_load``
     - 111 to 117
     - Passed
   * - ``top_amo_io_long_*``
     - ``+test=amo_io_mix +mix_lines=256 +cycles=60000``
     - 111 to 117
     - Passed

All 252 test-seed runs passed, and ``top_smoke`` and ``top_random_1`` to
``_3`` passed on simulator seeds 2 to 5. On those four simulator seeds each of
the four tests gave the same log, less Verilator's closing report, and
``top_random_1`` to ``_3`` issued the same requests and retries as in the
first soak (7,539 and 69, 7,381 and 65, 7,638 and 71).

In the runs held to the wait rule of a line, the wait closest to its bound
reached 0.531 of the bound (``top_amo_io_mix``), and the longest wait of a
request was 1,800 cycles against a bound of 5,912. In the load tests at 60%
load the accepted rate during a sweep, a leave or setting changes was at least
0.998 of the undisturbed run, and no request waited over 687 cycles. In ``top_hot_load``
the rate ratio was at least 0.999 with a longest wait of 1,698 cycles, in
``top_walk_sweep`` the rate during the sweep was at least 96.8% of the
undisturbed run, and in ``top_hot_set`` at least 96.7%, with the longest wait
of a hot core at 1,716 cycles.

The traffic of these runs is that of the testbench models of revision
``efa070c``, in which the models share one random stream and depend on the
order in which the processes of one clock edge run (Traffic of a random test
above). A change to the models that removes that dependence changes the
traffic of every test, so these seeds must be run again after it. Seeds 119
and 120 of the workload mix, hot-line, walk and ``top_load_sweep`` tests and
118 to 120 of the other load, hot-load and long mixed tests were not run.
The directed tests that take ``+seed=`` were not run, and no run used a
build with coverage.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Each ``.sby``
file proves one unit, instantiated by a harness module (``*_fv.sv``) that
drives every input port. The harness starts the proof in reset and holds reset
off afterwards, restricts the inputs with assumptions to what the unit's
neighbours can do, keeps shadow state of the neighbours where a property needs
it, and states each property as an immediate assertion, the only form that
Yosys proves. Units keep the package sizes unless a proof names smaller ones
through the unit's parameters. The engines are abc pdr and yosys-smtbmc with
yices, or with bitwuzla where the proof compares counts with the trackers or
lines held, and for snoop issue. On the pool's induction bitwuzla took a tenth
of the processor time of yices. The snoop issue induction with the requester
fields did not finish within the 900 s limit with yices and took 108 s of
wall clock with bitwuzla.

Every task of every ``.sby`` file is a make target under the shared job
limit, and ``make ci`` runs the same targets. The report gives one line per
run with its engine, kind and depth, read from the configuration that sby
wrote for the run, and fails on a run that failed, was left undecided (an
induction that does not close or an engine that gives up), did not elaborate,
timed out (``FORMAL_TIMEOUT``, 900 s) or left no result. An unbounded proof
holds in every reachable state. A bounded proof holds for every input sequence
of its depth from reset and says nothing beyond it. A cover run passes when
every cover statement is reached within its depth. ``make formal JOBS=2``
passed all 12 runs in 394 s of wall clock on a shared eight-core machine with
a load average of about 23. Most of the processor time went to ``mem_wr_aw``
(113 s), ``trk_lock`` (30 s) and ``trk_pool_prove`` (29 s).

The runs for the atomic and I/O paths were timed through their own make
targets on the same machine at a load average of about 24, two at a time.
``trk_issue_bound`` was run directly with sby on the RTL that adds the
re-issue ages, and its times are the ones sby reports. The byte-merge runs
were timed through ``make formal FORMAL_SBY=wdb_merge JOBS=1`` at a load
average of about 17.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Wall clock (s)
     - Processor (s)
   * - ``amo_arith_alu``
     - PASS
     - 39
     - 8
   * - ``amo_arith_unit``
     - PASS
     - 172
     - 39
   * - ``amo_arith_cover``
     - PASS
     - 25
     - 6
   * - ``ingress_amo_bound``
     - PASS
     - 86 (run directly with sby at a load average of about 10)
     - 90
   * - ``ingress_amo_cover``
     - PASS
     - 37
     - 13
   * - ``io_wr_prove``
     - PASS
     - 337
     - 126
   * - ``io_wr_cover``
     - PASS
     - 80
     - 21
   * - ``trk_issue_bound``
     - PASS
     - 616
     - 200
   * - ``wdb_merge_prove``
     - PASS
     - 32
     - 13
   * - ``wdb_merge_cover``
     - PASS
     - 7
     - 3

Each property is also a concurrent assertion in a bound checker, except where
the limits below say otherwise, so it is checked in every top-level and unit
test that builds the checker. Verilator
does not check ``or``, ``within`` or ``[->N]``, so a bound over time is counted
by a small counter in the checker and asserted as a plain expression. Where a
harness compares the unit with a reference (the A extension for the atomic
unit, the burst rules of the interface chapter for the bridge, the merge rule
for the write data buffer), the checker has a reference function of its own
and shadow state kept from the ports, and watches every tracker, operation or
byte at once where the harness watches one. A harness assumption that the
unit's neighbours guarantee is also asserted, so simulation checks the
environment that the proof takes for granted.

.. list-table::
   :header-rows: 1
   :widths: 14 14 38 14 20

   * - Run
     - Unit
     - Property
     - Kind
     - Concurrent assertion
   * - ``rr_arb_w4``, ``rr_arb_w5``
     - ``lhn_rr_arb``, widths 4 and 5
     - The grant is one-hot and requested, some request is granted, and a
       request that stays up is passed over by at most width minus one
       advancing grants.
     - unbounded (abc pdr)
     - ``lhn_rr_arb_chk``: ``grant_requested``, ``grant_one_hot``,
       ``grant_when_requested``, ``passed_bound``, on every instance
   * - ``out_arb_credits``
     - ``lhn_out_arb``
     - Response and data credits held, plus the flit in the port register,
       plus the credits the mesh owes, equal the mesh's buffers, for any
       number of buffers up to 127. No flit leaves without a credit and no
       credit is lost or counted twice.
     - unbounded (k-induction, depth 4)
     - ``lhn_out_arb_chk``: ``rsp_credit_matches_port``,
       ``dat_credit_matches_port``
   * - ``out_arb_order``
     - ``lhn_out_arb``
     - A waiting response (either source) and a waiting memory beat wait at
       most one cycle with a credit, and an atomic result at most two,
       counted from the cycle the offer is first made. A cycle without a
       credit pauses the count, and the atomic result also pauses while the
       memory holds a line open without offering its second beat.
     - unbounded (abc pdr)
     - ``lhn_out_arb_chk``: ``ing_rsp_wait_bound``, ``trk_rsp_wait_bound``,
       ``mem_dat_wait_bound``, ``amo_dat_wait_bound``
   * - ``snoop_issue``
     - ``lhn_snoop_issue``
     - Snoop credits are kept as on the outbound ports. A broadcast takes a
       slot that no broadcast in the mesh holds, a slot is busy exactly while
       its broadcast is at the port or in the mesh, and the delivery report
       names the home tag that the broadcast carried. For a home tag and
       requester fields chosen freely and held, where every dispatch with
       that tag carries those fields, every flit with that tag carries them
       too (``req_kind``, ``req_core``, ``req_txn``). The trackers may issue
       in every cycle with ``snp_trk_ready`` asserted, only an operation
       issued six cycles earlier dispatches, and every such dispatch finds a
       queue entry.
     - unbounded (k-induction, depth 3)
     - ``lhn_snoop_issue_chk``: ``credit_matches_port``,
       ``bslot_free_at_send``, ``bslot_busy_matches``, ``bdone_report_htag``,
       ``snp_req_fields``, ``disp_queue_no_overflow``,
       ``disp_room_for_issued``
   * - ``sharer_enc``
     - ``lhn_sharer_enc``
     - One directory entry is updated by the encoder while a shadow set holds
       the cores that have the line (six cores). Snoops remove the cores they
       invalidate, readers and notices add and remove themselves. A pointer
       entry lists every holder once and its count is the number of holders, a
       counted entry's count is the holders less the owner, less one, an
       exclusive entry has one holder, an owned entry names the owner first,
       and an entry dropped leaves no holder.
     - unbounded (k-induction, depth 2)
     - ``lhn_sharer_enc_chk`` (on the pipeline's encoder):
       ``entry_well_formed``, ``read_shared_count``, ``read_unique_owner``,
       ``notice_count``, ``read_shared_keeps_owner``
   * - ``mem_wr_offers``
     - ``lhn_mem_wr``, 32 lines
     - A write data buffer line offered is free, the two offers never name one
       line, and a line is free exactly when its user has written, discarded
       or fetched it out and its write has been answered. The offers that the
       allocator holds for the next cycles name free lines apart from each
       other.
     - unbounded (k-induction, depth 4)
     - ``lhn_mem_if_chk``: ``offer_free_a``, ``io_offer_free_a``,
       ``offers_apart_a``, ``wdb_free_matches_a``; ``lhn_mem_wr_alloc_chk``:
       ``io_offer_is_free``, ``dir_offer_is_free``, ``offers_differ``,
       ``previous_offer_kept``
   * - ``mem_wr_aw``
     - ``lhn_mem_wr``, 4 lines
     - A live line gets one write address.
     - bounded, depth 16
     - ``lhn_mem_if_chk``: ``aw_once_a``
   * - ``trk_pool_prove``
     - ``lhn_trk_pool``, 8 trackers, reserves of 2 core, 1 I/O and 2
       eviction trackers, 1 eviction tracker kept from back-invalidations
     - A tracker is handed out only while it is free and no completion entry
       holds its last generation, at most one a cycle, with a new generation.
       The pool holds exactly the trackers allocated and not yet freed, each
       with its class, and the class counts, the count of back-invalidations
       and the free count equal the trackers held. A back-invalidation is a
       tracker that the spare took, of the eviction class, until it ends or a
       walk queues it. A class gets a tracker only below its quota and while
       the free trackers exceed the reserves owed to the other classes, and
       the larger of usage and reserve, summed over the classes, never
       exceeds the pool. While no spare is held or being written and the
       counted back-invalidations leave it room, a notice also leaves the
       last tracker of the eviction quota, and while no spare is held the
       other classes and the notices leave it a tracker of the pool. The
       class checks and the ingress free count are exact, and a class below
       its reserve and its quota is never refused while a spare is held or
       the eviction class is below its reserve (a notice while the eviction
       class, the spare's tracker counted, is below its reserve), except in
       the cycle after a release, which they see one cycle late and in which
       they can only be short. Each tracker is written in the cycle after it
       is chosen, and is not offered again meanwhile. The spare
       back-invalidation tracker is a held eviction tracker, is chosen
       exactly when its definition holds, never lets the counted
       back-invalidations take the last kept trackers, goes beyond the quota
       only while the class holds no counted back-invalidation, and is
       offered in the cycle after it is written. Its place equals the count
       of back-invalidations. At every accepted eviction quota an eviction
       class that holds no counted back-invalidation but the spare, with a
       free tracker and room in the pool, holds the spare, is writing it or
       takes it, whatever notices it holds, unless an issue takes the
       tracker in that cycle. The harness assumes that the lock never frees a
       tracker in the cycle it is written, which ``alloc_not_freed`` checks
       in simulation.
     - unbounded (k-induction, depth 1)
     - ``lhn_trk_pool_chk``: ``alloc_fresh``, ``one_allocation``,
       ``usage_core_matches``, ``usage_io_matches``, ``usage_evict_matches``,
       ``usage_bi_matches``, ``bi_is_evict``, ``free_count_matches``,
       ``core_within_quota``, ``io_within_quota``, ``evict_within_quota``,
       ``notice_leaves_spare``, ``spare_room_left``, ``reserves_kept``,
       ``reserve_not_refused``, ``class_checks_exact``, ``core_free_exact``,
       ``spare_is_evict``, ``spare_keeps_last``, ``spare_within_quota``,
       ``spare_offered``, ``spare_place_counts_bi``, ``alloc_generation``,
       ``generation_kept``, ``spare_home_tag``, ``alloc_written_next``,
       ``alloc_not_freed``, ``issue_takes_offered``, ``spare_chosen``,
       ``no_bi_offers_spare``
   * - ``trk_pool_prove_keep``
     - as ``trk_pool_prove``, with an eviction reserve of 3 and 2 eviction
       trackers kept from back-invalidations
     - as ``trk_pool_prove``, with a spare behind one eviction tracker beyond
       the keep rule at the reserve quota
     - unbounded (k-induction, depth 1)
     - as ``trk_pool_prove``
   * - ``trk_pool_cover``, ``trk_pool_cover_keep``
     - as ``trk_pool_prove`` and ``trk_pool_prove_keep``
     - A full pool, the spare offered with no tracker free, the spare taken,
       held and given back with the eviction quota at the reserve, the spare
       taken beside notices that hold the quota less one, and the spare taken
       beyond a lowered quota are reached.
     - cover, depth 12
     - none, a reachability check of the harness of ``trk_pool_prove``
   * - ``trk_lock``
     - ``lhn_trk_lock``, 4 trackers and 2 completion entries
     - At most one head per line among tracker and completion entries, every
       next pointer names a waiting tracker of the same line, a request is
       woken only when no request of its line joined its chain before it,
       every home tag moved has exactly one completion entry, a completion
       entry leaves only after its CompAck and delivery report, and a tracker
       is released only when finished, without a pending report and with its
       CompAck.
     - bounded, depth 18
     - ``lhn_trk_lock_chk``: ``one_head_per_line``, ``chain_link_valid``,
       ``wait_chain_order``, ``cmp_tag_once``, ``release_after_bdone``
   * - ``bi_walk``
     - ``lhn_bi_walk``
     - Passes load at least four cycles apart, so requests keep three issue
       slots in four. A sweep or scan pass starts only with room in the
       eviction class and below the response-in limit, which stays between 1
       and 14. A pass that can go, with no walk back-invalidation held, waits
       at most three cycles.
     - unbounded (abc pdr)
     - ``lhn_bi_engine_chk``: ``walk_pass_gap``, ``walk_pass_paced``,
       ``walk_limit_range``, ``walk_pass_progress``
   * - ``amo_arith_alu``
     - ``lhn_amo``
     - Every atomic that leaves the operand stage gives a fill four cycles
       later and no other cycle gives one. The fill names the tracker's slot
       and the operand's beat, sets the strobes of exactly the operand's bytes
       and carries in them the value that the RISC-V A extension defines for
       the operation and size, and the result row holds the old value (a word
       sign-extended) with the requester's core, ``txn`` and generation. The
       expected values come from a reference function in the harness, written
       from the interface chapter, applied to the operand row and beat that
       the operand stage holds. Every operation, both sizes and every aligned
       offset are covered, because the operands are free.
     - unbounded (k-induction, depth 6)
     - ``lhn_amo_chk``: ``fill_after_operand_beat``,
       ``fill_matches_reference``, ``result_row_matches_reference``
   * - ``amo_arith_unit``
     - ``lhn_amo``, one tracker watched
     - From the allocation to the fill and the result beat: the fill of the
       watched tracker's atomic leaves four cycles after the beat that holds
       its operand, with the bytes and value above computed from the request
       and the beat at the ports, and the line's other beat gives no fill.
       The result beat leaves once, after the fill, carrying the old value,
       ``dst``, ``txn`` and the home tag, with every other field zero. The
       other trackers allocate, read and send freely meanwhile.
     - unbounded (k-induction, depth 6)
     - ``lhn_amo_chk``: ``fill_after_operand_beat``,
       ``fill_matches_reference``, ``result_after_fill``,
       ``result_matches_reference``, and for the harness's assumptions
       ``alloc_after_result``, ``beat_once_per_atomic``
   * - ``amo_arith_cover``
     - as ``amo_arith_unit``
     - A result of each size at a nonzero offset is sent (step 9).
     - cover, depth 14
     - none
   * - ``ingress_amo_bound``
     - ``lhn_ingress``
     - An atomic that is misaligned or has an undefined operation is never
       offered to the trackers, the granted-request buffer never holds one,
       and it leaves the core queue only together with an ``RSPO_ERROR`` to its
       requester with its ``txn``. It therefore allocates no tracker and
       reaches neither the atomic unit nor memory. The trackers are assumed
       to take a request only while one is presented, which ``pick_core``
       gives at the top. With the presented-request register of this build
       the induction of depth 1 to 6 no longer closes, so the run is bounded.
     - bounded, depth 20
     - ``lhn_ingress_chk``: ``refused_amo_not_buffered``,
       ``refused_amo_not_presented``, ``refused_amo_answered``,
       ``core_ready_needs_valid`` (the harness's assumption);
       ``lhn_amo_chk``: ``alloc_defined_op``, ``alloc_aligned``
   * - ``ingress_amo_cover``
     - as ``ingress_amo_bound``
     - A refused atomic is answered (step 2) and a granted atomic is offered
       (step 5).
     - cover, depth 16
     - none
   * - ``io_wr_prove``
     - ``lhn_io_wr``, 4 operation numbers, 4 bursts, 2 IDs
     - Line operations start where the interface splits a burst. A tracker
       request names a served operation whose beats are all in, once, with its
       line, slot and full mark. Every request and go tag has the write bit
       in bit ``IoTagW-1`` above the operation number. Go is given only to a
       served operation that the trackers have reported, whose fills have all
       been written, and whose ID has no older operation left, so writes of
       one ID become visible in AW order. A B response names an ID with a burst
       outstanding, is sent only after every line operation of its oldest
       burst is done (or every beat of a refused burst is taken), in AW order
       of its ID, with SLVERR exactly for a burst that the interface refuses,
       so none is sent twice. A refused burst takes no write data buffer
       line, writes no byte and issues no line operation.
     - unbounded (k-induction, depth 3)
     - ``lhn_io_wr_chk``: ``op_created_at_split``, ``wdb_take_for_served_op``,
       ``fill_matches_beat``, ``req_for_closed_op``, ``req_fields_match``,
       ``go_for_ready_op``, ``go_after_fills``, ``go_in_id_order``,
       ``b_for_open_burst``, ``b_after_burst_done``, ``b_resp_matches``,
       ``w_after_aw``, and for the harness's assumptions
       ``ready_after_request``; ``lhn_io_bridge_chk``: ``done_after_go_a``
   * - ``io_wr_cover``
     - as ``io_wr_prove``
     - A refused burst is answered (step 5), a go follows a done write of its
       ID (step 11) and a second OKAY burst of one ID is answered (step 11).
     - cover, depth 14
     - none
   * - ``trk_issue_bound``
     - ``lhn_trk_issue``, ``AgeTickW`` 1, ``AgeW`` 1, re-issues from 2
       trackers
     - A re-issue request is staged within ``(2**AgeW - 1) * 2**AgeTickW``
       plus 9 issue cycles for each tracker that can ask, here 20, a staged
       re-issue issues within 23 issue cycles, and an urgent stage within 8.
       The bounds follow the derivation of the microarchitecture chapter,
       Re-issue stage, with the number of trackers that ask in place of
       ``NumTrk``. Every other input is free.
     - bounded, depth 28
     - ``lhn_trk_issue_chk``: ``reissue_staged_in_bound``,
       ``staged_issued_in_bound``, ``urgent_stage_in_bound``, the same
       counts for every tracker at ``NumTrk`` and the package ages, and for
       the harness's assumptions ``reissue_held_until_staged``,
       ``reissue_dropped_after_stage``
   * - ``wdb_merge_prove``
     - ``lhn_mem_wr_buf``, 32 lines, one byte of one line watched
     - From the take of its line, mesh data (``rsp_mem_wdb_fill``) lands in
       the watched byte only while it is not yet written, and I/O and atomic
       fills always land, after any mesh data of the same cycle. A fetched
       beat and a beat read for memory carry the byte's value where it is
       written, as it stood before the read cycle, and the memory write
       strobes it exactly when it is written. Every input is free, except
       that no fill names a line in the cycle it is taken and that a beat
       read for memory is neither filled nor taken in its read cycle, because
       its strobes are read a cycle after its data.
     - unbounded (k-induction, depth 2)
     - ``lhn_mem_wr_buf_chk``: ``fetch_data_merged``,
       ``write_data_merged``, ``write_strb_written``, and for the harness's
       assumptions ``fill_not_on_take``, ``write_read_undisturbed``
   * - ``wdb_merge_cover``
     - as ``wdb_merge_prove``
     - A beat written to memory with the watched byte first from the mesh and
       then from a host fill (step 5), one with a host byte that a later mesh
       fill left alone (step 5), and a fetch of a mesh byte (step 4) are
       reached.
     - cover, depth 10
     - none

Every proof was checked against planted faults in a copy of the source (a
round-robin mask that keeps the winner, a missing turn for atomic results, a
broadcast slot freed on the wrong index, wrong counts and owner states in the
encoder's updates, a notice-order link for requests, a missing search
correction and a completion entry picked twice in the lock, a shortened pass
gap and a missing response-in limit in the walk, a lost discard release in the
buffer), and each fault makes its run fail. Eight faults in the pool (a spare
taken without lowering the free count, a tracker handed out while a completion
entry holds its last generation, a spare taken without the kept eviction
tracker, an eviction check that leaves out the I/O reserve, the class of a
freed tracker read at the other freed index, a written tracker offered
again, a second spare chosen while the first is still being written, an
inverted spare generation) each fail ``trk_pool_prove``, and
a bounded run of depth 12 at the same size finds each within six steps. The
directory offering the line that the bridge keeps fails ``mem_wr_offers`` and
fails ``mem_wr_aw`` at step 4. The output arbiter that let an atomic result
pass a waiting read beat in every cycle without a credit fails
``out_arb_order`` at step 6. In simulation, planted faults made
``passed_bound`` (``shr_snp`` with the checker added), ``credit_matches_port``
(``shr_snp``), ``walk_pass_gap`` and ``walk_pass_paced`` (``shr_bi``) and
``wdb_free_matches_a`` (``mem_wdb``) fire. For the wait bounds of
``lhn_out_arb_chk``, ``walk_pass_progress`` and ``aw_once_a`` the faults tried
were stopped first by a testbench check or by an older assertion, so these
have not been seen to fire.

The new runs were checked the same way. In ``amo_arith_alu`` a maximum
compared unsigned, word strobes shifted by eight bytes a word, a word result
returned without sign extension and a carry lost between the two halves of
the add each fail at step 5. With ``amo_arith_unit`` run bounded to depth 11,
a compare value stored from ``amo_data`` fails at step 2 and a result beat
carrying the core number as ``txn`` fails at step 9. With
``ingress_amo_bound`` run bounded to depth 8, a granted resend of a refused
atomic placed in the buffer fails at step 5 and a queue head offered without
the operand check fails at step 2. With ``io_wr_prove`` run bounded to depth
14, an OKAY response for a refused burst fails at step 5 and a write data
buffer line taken by a refused burst fails at step 3. A go that ignores the
older writes of its ID was not found by a bounded run within nine minutes,
and it fails the induction of ``io_wr_prove``. In a copy of the RTL with the
re-issue ages, ``trk_issue_bound`` fails at step 22 on the re-issue bound
when the overdue re-issues are not staged first, and at step 13 on the
urgent-stage bound when a walk pass of the urgent stage's set keeps its turn.

Run bounded to depth 12 on the RTL before the write bit was placed in bit
``IoTagW-1``, ``io_wr_prove`` fails at step 5 on the tag of a request. A snoop
issue that takes ``req_core`` from the pipeline's dispatch whatever the grant
fails the induction of ``snoop_issue`` and, run bounded to depth 10, fails at
step 3.

The concurrent assertions of these runs were checked in simulation. Each
deliberate test bug below was applied to a copy of the source, and the test
named was run on it with every bound checker of its build. The table gives
the assertion that stopped the run and the simulation time. Four of the bugs
needed a second change in the copy. For ``go_for_ready_op``,
``lhn_io_bridge_chk`` was left out of the build, because its
``go_after_ready_a`` checks the same go from the bridge's ports and stops the
run in the same cycle. For ``go_after_fills``, the testbench's fill ready was
lowered to an eighth of its other handshake rates (``fill_ready_pct = pct /
8``), without which ``io_bridge`` passes with the bug. For
``fill_not_on_take`` and ``write_read_undisturbed``, ``lhn_mem_if_chk`` was
left out of the build. Its ``fill_taken_a`` admits a fill only for a line
that is taken and not yet handed to memory, and ``take_offered_a`` a take only
of a free line, which together imply both, and ``fill_taken_a`` fires first.
The bugs of ``alloc_after_result``, ``beat_once_per_atomic``,
``ready_after_request``, ``fill_not_on_take`` and ``write_read_undisturbed``
are in the testbench,
because these assertions check the unit's neighbours, and those of the
re-issue assertions are in the tracker pool.

.. list-table::
   :header-rows: 1
   :widths: 18 14 26 26 10 6

   * - Assertion
     - File
     - Old text
     - New text
     - Test
     - Fired (ns)
   * - ``fill_after_operand_beat`` (``lhn_amo_chk``)
     - ``rtl/lhn_amo.sv``
     - ``assign match_s1  = valid_s1_q && (beat_s1_q == operand_s1.offset[OffsetW-1]);``
     - ``assign match_s1  = valid_s1_q;``
     - ``amo_alu``
     - 105
   * - ``fill_matches_reference`` (``lhn_amo_chk``)
     - ``rtl/lhn_amo.sv``
     - ``AMO_XOR: new_s3 = old_s3_q ^ arg_s3_q;``
     - ``AMO_XOR: new_s3 = old_s3_q | arg_s3_q;``
     - ``amo_alu``
     - 1025
   * - ``result_row_matches_reference`` (``lhn_amo_chk``)
     - ``rtl/lhn_amo.sv``
     - ``result_q.txn <= info_s3_q.txn;``
     - ``result_q.txn <= ~info_s3_q.txn;``
     - ``amo_alu``
     - 95
   * - ``result_after_fill`` (``lhn_amo_chk``)
     - ``rtl/lhn_amo.sv``
     - ``pending_q[t] <= 1'b0;``
     - ``pending_q[t] <= pending_q[t];``
     - ``amo_alu``
     - 135
   * - ``result_matches_reference`` (``lhn_amo_chk``)
     - ``rtl/lhn_amo.sv``
     - ``read_flit.htag = {read_row.gen, read_trk_q};``
     - ``read_flit.htag = {!read_row.gen, read_trk_q};``
     - ``amo_alu``
     - 125
   * - ``alloc_after_result`` (``lhn_amo_chk``)
     - ``dv/unit/amo/tb_amo.sv``
     - ``do t = $urandom_range(NumTrk - 1); while (amos[t].busy);``
     - ``t = $urandom_range(3);``
     - ``amo_alu``
     - 27545
   * - ``beat_once_per_atomic`` (``lhn_amo_chk``)
     - ``dv/unit/amo/tb_amo.sv``
     - ``mem_amo_rdat_beat  <= 1'(beat_of[i]);``
     - ``mem_amo_rdat_beat  <= 1'b0;``
     - ``amo_alu``
     - 65
   * - ``refused_amo_not_buffered`` (``lhn_ingress_chk``)
     - ``rtl/lhn_ing_grant_buf.sv``
     - ``req_q[index] <= push_flit;``
     - ``req_q[index] <= (push_flit.op == REQ_AMO) ? (push_flit | (req_flit_t'(1) << 133)) : push_flit;``
     - ``ing_amo``
     - 925
   * - ``refused_amo_answered`` (``lhn_ingress_chk``)
     - ``rtl/lhn_ingress.sv``
     - ``rsp_flit.txn  = core_head.txn;``
     - ``rsp_flit.txn  = core_head.txn ^ TxnW'(!head_is_core_op);``
     - ``ing_amo``
     - 455
   * - ``op_created_at_split`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign op_new = lowest_op(~op_valid_q);``
     - ``assign op_new = lowest_op(op_valid_q);``
     - ``io_bridge``
     - 17
   * - ``wdb_take_for_served_op`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign io_mem_wdb_take = op_create && !aw_head.err;``
     - ``assign io_mem_wdb_take = op_create;``
     - ``io_bridge``
     - 1699
   * - ``fill_matches_beat`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign fill_push.fill.data = io_hn_wdata;``
     - ``assign fill_push.fill.data = ~io_hn_wdata;``
     - ``io_bridge``
     - 17
   * - ``req_for_closed_op`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``op_pend_q <= op_pend_q & ~issue_grant;``
     - ``op_pend_q <= op_pend_q;``
     - ``io_bridge``
     - 21
   * - ``req_fields_match`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``op_line_q[beat_op] <= beat_line;``
     - ``op_line_q[beat_op] <= beat_line + 1'b1;``
     - ``io_bridge``
     - 19
   * - ``go_for_ready_op`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign go_cand = op_valid_q & ~op_err_q & ~op_wait_q & op_ready_q & op_filled_q & ~op_go_q;``
     - ``assign go_cand = op_valid_q & ~op_err_q & ~op_wait_q & op_ready_q & op_filled_q;``
     - ``io_bridge``
     - 33
   * - ``go_after_fills`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign go_cand = op_valid_q & ~op_err_q & ~op_wait_q & op_ready_q & op_filled_q & ~op_go_q;``
     - ``assign go_cand = op_valid_q & ~op_err_q & ~op_wait_q & op_ready_q & ~op_go_q;``
     - ``io_bridge``
     - 31
   * - ``go_in_id_order`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign go_cand = op_valid_q & ~op_err_q & ~op_wait_q & op_ready_q & op_filled_q & ~op_go_q;``
     - ``assign go_cand = op_valid_q & ~op_err_q & op_ready_q & op_filled_q & ~op_go_q;``
     - ``io_bridge``
     - 205
   * - ``b_after_burst_done`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign b_push_valid = done_valid && op_last_q[done_op];``
     - ``assign b_push_valid = done_valid;``
     - ``io_bridge``
     - 37
   * - ``b_resp_matches`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign b_push.resp = op_err_q[done_op] ? RespSlverr : RespOkay;``
     - ``assign b_push.resp = RespOkay;``
     - ``io_bridge``
     - 1705
   * - ``aw_shadow_room`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``localparam int unsigned AwDepth = 4;``
     - ``localparam int unsigned AwDepth = 16;``
     - ``io_bridge``
     - 109
   * - ``fill_shadow_room`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``localparam int unsigned FillDepth = 2;``
     - ``localparam int unsigned FillDepth = 8;``
     - ``io_bridge``
     - 20809
   * - ``w_after_aw`` (``lhn_io_wr_chk``)
     - ``rtl/lhn_io_wr.sv``
     - ``assign hn_io_wready = up_q && aw_head_valid && fill_push_ready &&``
     - ``assign hn_io_wready = up_q && fill_push_ready &&``
     - ``io_bridge``
     - 13
   * - ``ready_after_request`` (``lhn_io_wr_chk``)
     - ``dv/unit/io/tb_io.sv``
     - ``trk_io_ready_tag   <= ready_ev[i].tag;``
     - ``trk_io_ready_tag   <= ready_ev[i].tag ^ 1;``
     - ``io_bridge``
     - 27
   * - ``fetch_data_merged`` (``lhn_mem_wr_buf_chk``)
     - ``rtl/lhn_mem_wr_buf.sv``
     - ``assign wr_rd_fetch_data = buf_rd_data;``
     - ``assign wr_rd_fetch_data = mesh_rd_data;``
     - ``mem_wdb``
     - 1075
   * - ``write_data_merged`` (``lhn_mem_wr_buf_chk``)
     - ``rtl/lhn_mem_wr_buf.sv``
     - ``assign wout_push_beat.data = buf_rd_data;``
     - ``assign wout_push_beat.data = mesh_rd_data;``
     - ``mem_wdb``
     - 45
   * - ``write_strb_written`` (``lhn_mem_wr_buf_chk``)
     - ``rtl/lhn_mem_wr_buf.sv``
     - ``assign wout_push_beat.strb = byte_valid_q[line_index(w_rd_slot_q)][w_rd_beat_q];``
     - ``assign wout_push_beat.strb = byte_host_q[line_index(w_rd_slot_q)][w_rd_beat_q];``
     - ``mem_wdb``
     - 45
   * - ``fill_not_on_take`` (``lhn_mem_wr_buf_chk``)
     - ``dv/unit/mem/tb_mem_wdb.sv``
     - ``io_mem_wdb_take = 1'b1;``
     - ``io_mem_wdb_take = 1'b1; rsp_mem_wdb_valid = 1'b1; rsp_mem_wdb_fill.slot = mem_io_wdb_slot;``
     - ``mem_wdb``
     - 17
   * - ``write_read_undisturbed`` (``lhn_mem_wr_buf_chk``)
     - ``dv/unit/mem/tb_mem_wdb.sv``
     - ``@(negedge clk);    rsp_mem_wdb_valid = 1'b0;``
     - ``@(negedge clk);``
     - ``mem_wdb``
     - 45
   * - ``alloc_generation`` (``lhn_trk_pool_chk``)
     - ``rtl/lhn_trk_pool.sv``
     - ``assign pool_issue_alloc_gen = |(alloc_low & ~trk_gen_q);``
     - ``assign pool_issue_alloc_gen = |(alloc_low & trk_gen_q);``
     - ``trk_rand``
     - 105
   * - ``spare_home_tag`` (``lhn_trk_pool_chk``)
     - ``rtl/lhn_trk_pool.sv``
     - ``assign trk_dir_bi_htag = {trk_gen_q[spare_trk_q], spare_trk_q};``
     - ``assign trk_dir_bi_htag = {!trk_gen_q[spare_trk_q], spare_trk_q};``
     - ``trk_rand``
     - 45
   * - ``reissue_dropped_after_stage`` (``lhn_trk_issue_chk``)
     - ``rtl/lhn_trk_pool.sv``
     - ``if (issue_pool_stage_load && issue_pool_stage_grant[t]) begin          trk_reissue_q[t] <= 1'b0;``
     - ``if (issue_pool_stage_load && issue_pool_stage_grant[t]) begin          trk_reissue_q[t] <= 1'b1;``
     - ``trk_rand``
     - 185
   * - ``reissue_held_until_staged`` (``lhn_trk_issue_chk``)
     - ``rtl/lhn_trk_pool.sv``
     - ``if (issue_pool_stage_load && issue_pool_stage_grant[t]) begin``
     - ``if (issue_pool_stage_load) begin``
     - ``trk_rand``
     - 315

Some assertions were not seen to fire alone. ``refused_amo_not_presented``
was tried with an atomic head treated as a legal operation, which
``illegal_amo_is_error`` stops first, with an illegal atomic counted as an
open request, which the testbench's issue check stops first in ``ing_amo``
and ``head_open_exact`` in ``ing_amo_leave``. ``b_for_open_burst`` was tried
with a B naming the next ID and with a B queue that never pops, and
``b_after_burst_done`` stops both first, since a B for an ID without an open
burst also finds that ID's next burst incomplete until the ID has used all 16
of its sequence numbers. A bug that marks every entry of the granted-request
buffer misaligned was stopped first by the testbench's check of the issued
request, and the AMO-only version above was used. The existing re-issue
bounds ``reissue_staged_in_bound`` and ``urgent_stage_in_bound`` did not fire
in ``trk_rand`` with the overdue re-issues not staged first or with a walk
pass of the urgent stage's set keeping its turn, and the mask update of the
write data buffer without the mesh strobes passes ``mem_wdb``.

Before the re-issue ages were added, ``lhn_trk_issue`` could pass over one
re-issue for ever. A cover run of depth 30 on that version (322 s) drove a
quiet slice with re-issues from the first eight trackers alone, each on a set
of its own, every request held with its owned mark until staged. It reached
the same state of the unit twice while the request of tracker 0, not a chain
head, waited throughout. From step 8 to step 14 trackers 7, 3, 6, 4, 5 and 1
were staged in turn, so the six-cycle loop can repeat without end. The run
compared every register of the unit and of the harness's request shadow, so
the loop is exact.

Assumptions and limits
~~~~~~~~~~~~~~~~~~~~~~

* The credit proofs let the mesh return a credit only for a buffer it holds.
  The snoop issue proof takes dispatches with a named forward opcode, and a
  delivery report only for a slot whose broadcast is in the mesh.
* The output arbiter's wait bounds count only cycles with a credit, so they
  hold however the mesh spaces its credits.
* The sharer encoder proof allows the operations the protocol chapter allows:
  a reader has no copy, an Evict comes from a holder that is not a dirty
  owner, a WriteBack from the owner, and a notice from a core that no longer
  holds the line only while the entry is in pointer mode. Unknown entries and
  unknown-tag markers are not modelled. The concurrent assertions check the
  same counts per update from the entry alone, so they cannot see a reader
  that already holds a counted line. They skip an operation that replays for
  a set hazard, because its row can be stale (in ``top_mix_1`` such a row
  named the requester as the counted owner).
* ``mem_wr_offers`` runs at the package size of 32 lines. Its induction rests
  on assertions about the offers that ``lhn_mem_wr_alloc`` holds for the next
  cycles, which the harness states alongside the properties. The class shares
  of the buffer are not part of either proof. ``aw_once_a``
  depends on the queues of the write order unit and is bounded:
  ``mem_wr_aw`` runs with ``Lines`` at 4, its smallest value, to depth 16
  with bitwuzla. Each further step about doubles the solver time, and yices
  did not pass step 14 within seven minutes. Line addresses differ in two
  bits only.
* ``trk_lock`` models the pool, the pipeline set hazard, dispositions and
  replays, CompAcks and delivery reports, with two lines of one set.
  Back-invalidation claims are tied off. Depth 18 covers an allocation, a
  pass through the pipeline, a chain, a release and the next wake, and the
  solver time grows steeply beyond it.
* ``trk_pool`` sets the pool's size and reserves through its parameters
  (the build uses 96 trackers, reserves of 8, 2 and 8, and 4 kept eviction
  trackers). The harness keeps a ledger of the trackers held and their
  classes. The lock frees at most two different trackers a cycle, each held
  and in use, and never the offered spare. Issue takes at most one class a
  cycle and only where the pool allows it. Quotas change in any cycle but
  never below their class reserve, as the control block refuses such writes.
  Line, requester and transaction fields are left free. The solver time grows
  steeply with the size, because the counts are compared with the trackers
  held. With bitwuzla the induction takes under a minute at 8 trackers,
  where yices took about 2 minutes at 6. At 18 trackers with the package
  reserves, the least that they allow, the induction did not finish within
  five minutes.
* ``amo_arith`` takes allocations of defined, naturally aligned atomics
  only, because ``ingress_amo_bound`` shows that the ingress offers no other,
  and trackers numbered below ``NumTrk``. A tracker is allocated again only
  after its result is sent, memory or the fetch returns each beat of the line
  once per atomic, and the slot of the watched tracker stays put while it is
  allocated. ``amo_arith_alu`` reads the operand row in the operand stage,
  where the induction leaves it free, so it holds the row to what an
  allocation writes. The fill's strobes are checked, but the byte-masked
  write of the write data buffer, which keeps the other bytes of the line, is
  outside these runs. The induction of ``amo_arith_unit`` rests on
  assertions about the watched tracker's operand row, its result row, the
  result read and the result queue, which the harness states beside the
  properties.
* ``io_wr_prove`` lets the trackers report a write only after taking its
  request, and done only after its go, once each. Bursts use IDs 0 and 1 and
  the lowest 8 KiB, so every refusal rule including the 4 KiB crossing is
  reached, and write data, which no property reads, is zero. Visibility is
  taken at the trackers' done report, which follows the commit. The
  induction rests on assertions that tie the harness's record of bursts,
  operations, fills and responses to the unit's queues and tables, stated
  beside the properties. A refused operation leaves the table without a port
  event, so the harness reads that release from the unit.
* ``trk_issue_bound`` holds a re-issue request until it is staged and drops
  it in the next cycle, as the pool does. The small ages and the two trackers
  bring the bounds within reach of a bounded run. Depth 28 lets each count
  pass its bound, for a re-issue wait that starts by step 6, a stage loaded
  by step 3 and an urgent stage by step 18, and says nothing of waits that
  start later. A run with abc pdr at four trackers did not finish within 25
  minutes. The bound at ``NumTrk`` trackers and the package ages rests on the
  derivation alone.
* Harness assumptions that only narrow the proof are not asserted in
  simulation, where the checkers watch every case: the single watched tracker
  of ``amo_arith_unit`` and the operand row that ``amo_arith_alu`` holds to
  what an allocation writes, the IDs, addresses and zero write data of
  ``io_wr_prove``, the watched byte of ``wdb_merge_prove``, and the small
  ages and two trackers of ``trk_issue_bound``. The assumption of
  ``amo_arith_unit`` that the watched slot stays put while its tracker is
  allocated is not asserted. ``lhn_amo_chk`` compares the fill with the slot
  of the cycle before it, as ``amo_arith_alu`` does. In simulation the beat
  of an atomic's line that does not hold the operand can arrive after the
  result has left (``amo_alu`` does this), which ``amo_arith_unit`` excludes,
  so ``beat_once_per_atomic`` allows it.
* ``wdb_merge_prove`` checks the byte merge up to the push into the W queue
  and the fetch port. The W queue itself (``lhn_fifo``) is outside the run.
  Its first run, at 4 lines, failed: a mesh fill and an I/O or atomic
  fill of one line beat in the same cycle lost the mesh bytes from the
  written-byte mask, because the host update of the mask row replaced the
  mesh update, and a bounded run from reset gave a memory write without the
  mesh bytes' strobes at step 4. The host update now includes the mesh
  strobes of the same beat. No unit or top-level test makes the two fills
  meet on one beat, and ``mem_wdb`` passes with the old update.

Coverage
--------

Coverage is measured with Verilator's own counters. ``make coverage`` builds
every unit and top-level testbench with ``--coverage-line`` and
``--coverage-user``, runs every test, and each test writes its own data file
beside its log (``+verilator+coverage+file+<test>.dat``). The files are merged
with ``verilator_coverage`` and ``dv/cov/report.py`` reads the merged file. A
failing test stops without writing data, so a known failure contributes none.
``make ci`` builds its tests with coverage on and ends with the same report
(``make coverage-report``), so one run of the suite serves both the results
and the coverage.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

Only the files of ``rtl/lhn.f`` are counted. Bound checkers, testbenches and
models are left out. A point counts as hit when any instance of its module
hits it, over every test of the suite. A line is a source line inside a
procedural block (``always_ff``, ``always_comb``, a function). A branch is an
``if``, ``else if`` or ``else`` arm, a ``case`` item, or either arm of a
conditional operator, also in a continuous assignment. Other continuous
assignments and constant functions evaluated during elaboration carry no
points in Verilator, so a file of instances and plain assignments
(``lhn_dir_pipe.sv``, ``lhn_mem_if.sv``, ``lhn_top.sv``) has nothing to
count.

The target is 90% of the lines and 90% of the branches, in every unit (RTL
file) and in total. The report fails when the total or a unit is below the
target, unless the unit is listed as a known shortfall, when a test other
than a known failure left no data, when a listed file has procedural code
but no points, or when a line of the data cannot be parsed. Exclusions,
shortfalls and the reasons for unhit bins are kept in ``dv/cov/waivers.txt``.

Results
~~~~~~~

The figures below come from the clean-clone run of ``.ci/run`` on revision
7f200cb, with the coverage built into the tests of ``make ci``, and the report
was read with the present ``dv/cov/waivers.txt``. In that run 186 tests
passed and wrote their data, and the five known failures
(``top_amo_io_mix_1``, ``_2``, ``_3``, ``_6`` and ``_8``) wrote none. Every
unit and the total meet the target, and no unit is a known shortfall. The
clean-clone runs of ``7c98f53`` and ``909363d`` each gave 99.7% of lines and
99.6% of branches in total, and that of ``116ae23`` gave 99.8% and 99.6%,
with every unit at 92.9% or more (``lhn_fifo`` branches). The per-unit table
was not updated from them.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Unit
     - Lines
     - Branches
   * - ``rtl/lhn_pkg.sv``
     - 17 of 17 (100.0%)
     - 2 of 2 (100.0%)
   * - ``rtl/lhn_rst_sync.sv``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
   * - ``rtl/lhn_fifo.sv``
     - 4 of 4 (100.0%)
     - 13 of 14 (92.9%)
   * - ``rtl/lhn_rr_arb.sv``
     - 3 of 3 (100.0%)
     - 4 of 4 (100.0%)
   * - ``rtl/lhn_ram_sp.sv``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``rtl/lhn_ram_1r1w.sv``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``rtl/lhn_secded_enc.sv``
     - 4 of 4 (100.0%)
     - 0 of 0 (100.0%)
   * - ``rtl/lhn_secded_dec.sv``
     - 5 of 5 (100.0%)
     - 0 of 0 (100.0%)
   * - ``rtl/lhn_dir_ecc.sv``
     - 5 of 5 (100.0%)
     - 4 of 4 (100.0%)
   * - ``rtl/lhn_dir_ecc_log.sv``
     - 11 of 11 (100.0%)
     - 12 of 12 (100.0%)
   * - ``rtl/lhn_dir_bank.sv``
     - 13 of 13 (100.0%)
     - 12 of 12 (100.0%)
   * - ``rtl/lhn_dir_victim.sv``
     - 16 of 16 (100.0%)
     - 10 of 10 (100.0%)
   * - ``rtl/lhn_bi_walk_match.sv``
     - 15 of 15 (100.0%)
     - 8 of 8 (100.0%)
   * - ``rtl/lhn_sharer_enc.sv``
     - 183 of 183 (100.0%)
     - 65 of 66 (98.5%)
   * - ``rtl/lhn_dir_row.sv``
     - 11 of 11 (100.0%)
     - 8 of 8 (100.0%)
   * - ``rtl/lhn_dir_disp.sv``
     - 47 of 47 (100.0%)
     - 26 of 26 (100.0%)
   * - ``rtl/lhn_dir_lookup.sv``
     - 24 of 25 (96.0%)
     - 28 of 29 (96.6%)
   * - ``rtl/lhn_dir_resolve.sv``
     - 35 of 35 (100.0%)
     - 26 of 26 (100.0%)
   * - ``rtl/lhn_dir_pipe.sv``
     - no procedural code
     - no procedural code
   * - ``rtl/lhn_bi_walk.sv``
     - 30 of 30 (100.0%)
     - 30 of 30 (100.0%)
   * - ``rtl/lhn_bi_engine.sv``
     - 5 of 5 (100.0%)
     - 8 of 8 (100.0%)
   * - ``rtl/lhn_snoop_issue.sv``
     - 96 of 98 (98.0%)
     - 55 of 56 (98.2%)
   * - ``rtl/lhn_ing_notice.sv``
     - 48 of 48 (100.0%)
     - 33 of 33 (100.0%)
   * - ``rtl/lhn_ing_grant_buf.sv``
     - 30 of 30 (100.0%)
     - 6 of 6 (100.0%)
   * - ``rtl/lhn_ingress.sv``
     - 66 of 66 (100.0%)
     - 36 of 36 (100.0%)
   * - ``rtl/lhn_out_arb.sv``
     - 11 of 11 (100.0%)
     - 24 of 24 (100.0%)
   * - ``rtl/lhn_amo.sv``
     - 52 of 52 (100.0%)
     - 48 of 49 (98.0%)
   * - ``rtl/lhn_trk_notice.sv``
     - 51 of 51 (100.0%)
     - 28 of 28 (100.0%)
   * - ``rtl/lhn_trk_lock.sv``
     - 87 of 87 (100.0%)
     - 74 of 74 (100.0%)
   * - ``rtl/lhn_trk_home.sv``
     - 80 of 82 (97.6%)
     - 66 of 67 (98.5%)
   * - ``rtl/lhn_trk_state.sv``
     - 72 of 77 (93.5%)
     - 66 of 71 (93.0%)
   * - ``rtl/lhn_trk_walk.sv``
     - 17 of 17 (100.0%)
     - 20 of 20 (100.0%)
   * - ``rtl/lhn_trk_busy.sv``
     - 14 of 14 (100.0%)
     - 12 of 12 (100.0%)
   * - ``rtl/lhn_trk_pool.sv``
     - 34 of 34 (100.0%)
     - 36 of 36 (100.0%)
   * - ``rtl/lhn_trk_issue.sv``
     - 72 of 72 (100.0%)
     - 49 of 49 (100.0%)
   * - ``rtl/lhn_tracker.sv``
     - 5 of 5 (100.0%)
     - 0 of 0 (100.0%)
   * - ``rtl/lhn_rsp_collect.sv``
     - 3 of 3 (100.0%)
     - 10 of 10 (100.0%)
   * - ``rtl/lhn_mem_rd.sv``
     - 38 of 38 (100.0%)
     - 53 of 53 (100.0%)
   * - ``rtl/lhn_mem_wr.sv``
     - 63 of 63 (100.0%)
     - 95 of 96 (99.0%)
   * - ``rtl/lhn_mem_if.sv``
     - no procedural code
     - no procedural code
   * - ``rtl/lhn_ctrl_seq.sv``
     - 62 of 62 (100.0%)
     - 56 of 56 (100.0%)
   * - ``rtl/lhn_ctrl.sv``
     - 79 of 79 (100.0%)
     - 61 of 61 (100.0%)
   * - ``rtl/lhn_io_wr.sv``
     - 33 of 33 (100.0%)
     - 68 of 68 (100.0%)
   * - ``rtl/lhn_io_rd.sv``
     - 35 of 35 (100.0%)
     - 50 of 50 (100.0%)
   * - ``rtl/lhn_io_bridge.sv``
     - 5 of 5 (100.0%)
     - 8 of 8 (100.0%)
   * - ``rtl/lhn_top.sv``
     - no procedural code
     - no procedural code
   * - Total
     - 1,486 of 1,496 (99.3%)
     - 1,220 of 1,232 (99.0%)

Exclusions
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - File
     - Lines
     - Reason
   * - ``rtl/lhn_secded_enc.sv``
     - 13 to 25
     - Constant function that builds the column table of the code. It is
       evaluated during elaboration only, so no test can reach its lines.
   * - ``rtl/lhn_secded_dec.sv``
     - 17 to 29
     - As above, the decoder's copy of the column table.
   * - ``rtl/lhn_pkg.sv``
     - 79 to 83
     - Constant function of the package's eviction keep check, evaluated
       during elaboration only.
   * - ``rtl/lhn_dir_lookup.sv``
     - 85 to 87
     - Case arms of the victim-weight function. Verilator folds them into one
       expression without counters of their own. The function line counts
       every call, one for every way of every pass, and passes meet entries of
       all three modes (``cg_mode_op``).
   * - ``rtl/lhn_trk_send.sv``
     - 71 to 75
     - Case arms of the answer opcode function, folded in the same way. The
       function line counts every call, and the reference model checks every
       answer opcode at the ports.

An exclusion names lines, so an edit above it must move it too.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in four modules (``dv/cov``) that the
top-level build binds into the design when coverage is on:
``lhn_cov_port`` into ``lhn_top``, ``lhn_cov_dir_op`` into
``lhn_dir_resolve``, ``lhn_cov_dir_ecc`` into ``lhn_dir_pipe``, and
``lhn_cov_dir_victim`` into ``lhn_dir_disp``. Most are sampled at the ports of the slice, against the
cache states of the global checker and the transactions of the reference
model. The directory mode, the codeword errors and the victims are internal
events and are sampled on named signals of the pipeline. Verilator's ``get_coverage()`` returns 0 and ignores
``binsof``, so every bin is read from the data file, where a bin is named
``<covergroup>.<coverpoint or cross>.<bin>``. Crosses are plain, so a cross
bin that cannot occur appears in the data and is given a reason below.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_mode_op``
     - A D4 lookup that hits an entry, neither stalled nor a walk pass
       (``valid_d4``, ``hazard_d4``, ``pass_d4``, ``enc_hit_d4``).
     - Directory mode of the entry (pointer, counted, unknown) crossed with
       the operation given to the sharer encoder (ReadShared, ReadUnique,
       AMO, Evict, WriteBack, I/O read, I/O write, back-invalidation).
   * - ``cg_fallback``
     - The same lookup, when a counted entry is kept and returns to pointer
       mode.
     - The operation that left the count at zero (Evict, WriteBack).
   * - ``cg_back_inv``
     - A back-invalidation of a way sweep or a domain scan, at the same
       lookup when it was queued behind a held line, and at the D5 claim of
       a pass (``pass_claim_d5`` of ``lhn_dir_disp``) when no transaction
       holds the entry.
     - Mode of the entry crossed with the requests to other lines of its set
       that the reference model holds unfinished (none, some).
   * - ``cg_victim``
     - A D5 pass that claims a conflict victim for back-invalidation
       (``active_d5`` and ``needs_bi_d5`` of ``lhn_dir_disp``).
     - Mode of the victim crossed with the unfinished requests to other
       lines of its set, the allocating miss among them (one, several).
   * - ``cg_ecc``
     - A D4 lookup, for each way whose tag or sharer word was corrected or
       found uncorrectable.
     - Error kind (a single data bit, a single check bit, a double error,
       told apart by the weight of the syndrome) crossed with the codeword
       (tag, sharer).
   * - ``cg_notice_cross``
     - An Evict or WriteBack at the request port from a core that a
       broadcast of its line reached while the notice was in flight, and a
       broadcast that leaves while a notice of one of its destinations waits
       at the home.
     - Order of the notice (at the home first, before the first ack of the
       other holders, between their acks, after their last ack) crossed with
       the broadcast form (counted, full-ack). The other holders are the
       cores in S (counted) or the domain mask (full-ack) less the crossing
       notices, as the global checker holds them when the broadcast leaves.
   * - ``cg_leave``
     - An APB write of ``DOMAIN_CTL`` with ``OP_LEAVE``, and a broadcast at
       the snoop port while the reference model holds a leave open.
     - A leave written while the reference model holds a broadcast to that
       core unacked and undelivered, and a broadcast that reaches the
       leaving core during the leave.
   * - ``cg_amo``
     - An AMO at the request port.
     - Every operation crossed with both sizes, and the cache states of the
       line in the global checker (no holder, S, E or M, O).
   * - ``cg_io_burst``
     - An AW or AR handshake at the I/O port.
     - Kind of burst (one line, several lines, and each refused kind in the
       order of the interface chapter's rules: FIXED, WRAP, narrow,
       unaligned, longer than ``IoMaxLen``, 4 KiB crossing) crossed with read
       and write.
   * - ``cg_io_same_id``
     - An AW handshake.
     - A write behind an unanswered write of its ID or not, crossed with the
       holders of its first line (none, 1 to 4, 5 to 39, 40 or more).
   * - ``cg_reconf``
     - An APB write of ``DOMAIN_CTL``, ``WAY_RETIRE`` or ``TRK_QUOTA``.
     - Operation (join, leave, way retirement, quota of each class) crossed
       with the traffic (the reference model holds no transaction open, or
       some).

Cover-point results
~~~~~~~~~~~~~~~~~~~

The tables give every bin with its hits over the suite in the clean-clone
run of ``56e4961``, in which 180 of the 182 bins were hit. The two bins listed
as unreachable in ``dv/cov/waivers.txt`` stay unhit. In the clean-clone run of
``7c98f53``, after the testbench's traffic changed, and in that of
``909363d``, 179 bins were hit:
``mode_x_op.counted_x_back_inv``, which random traffic had hit once, is not
hit by the new traffic, and no directed test makes a back-invalidation
operation meet a counted entry. It is listed in ``dv/cov/waivers.txt`` as
reachable and unhit.
``cg_victim.mode_x_waiters.counted_x_one`` is hit by ``top_cov_victim_counted``,
which was written for it. It fills one set with fifteen unknown entries, which
count as 64 holders each, and a counted entry with five sharers, then sends
one miss to the set. It fails unless the counted entry is back-invalidated with
a counted broadcast to the domain mask while the reference model holds the
miss as the only request on the set, and no unknown entry is.

``top_cov_sweep_modes`` was written for the back-invalidation of counted and
unknown entries by a sweep. It builds a line with six counted sharers and a
line with five sharers whose entry is then marked unknown through the
directory backdoor, retires the ways of both entries at once and waits for
``SWEPT``. It fails unless a counted broadcast and a full-ack broadcast, each
to the domain mask, leave for the two lines, both ways end empty and every
sharer ends in I, and unless a ReadShared and a ReadUnique of the two lines
afterwards are granted E. The test passes. A pass that claims an entry no
transaction holds dispatches its back-invalidation in D5 straight from the
row, as a conflict victim is, and never reaches the sharer encoder, where
``cg_back_inv`` was sampled alone, so neither swept entry of this test was seen.
The point is now sampled at the claim as well, and a run of this test alone on
the coverage build of this revision hits the counted and unknown bins of
``cg_back_inv`` once each, with no waiting request.

``top_cov_victim_unknown`` fills the 16 ways of one set with unknown entries
through the directory backdoor, with no core holding their lines. A
ReadShared of another line of the set, alone on the set, must evict one of
them by conflict. The new entry is then marked unknown too, and three
ReadShareds of three more lines are sent together. The test fails unless
every miss is granted E and exactly one full-ack back-invalidation leaves for
the first miss and three for the three. It passes, with one unknown victim
claimed with one waiting request and three with several.

``top_cov_sweep_held_unknown`` gives two lines of neighbouring sets a dirty
owner, marks both entries unknown and holds the pulled data of both owners'
WriteBacks in the mesh, so each line stays held by its write-back. A
ReadShared of a third line, in the set of the second, waits on a held forward
from that line's owner. The ways of the two unknown entries are retired, and
the sweep queues a back-invalidation behind each write-back. The data of the
second line is released first, so that its back-invalidation runs while the
read of the third line waits, and then that of the first. The test fails
unless no back-invalidation leaves while its write-back is open, a full-ack
broadcast to the domain mask leaves for each line, both ways end empty, both
owners end in I and memory holds the written-back data. It passes, and both
back-invalidations reach the encoder with their entries still unknown, one
with a waiting request and one without.

``top_cov_notice_first_full`` builds a line with three sharers and marks its
entry unknown. The Evict of one sharer is held in the mesh, another core sends
a ReadUnique of the line, and the Evict is released in the cycle that the
ReadUnique reaches the home, with a mesh delay of one cycle. The test fails
unless the Evict reaches the home no later than the full-ack broadcast leaves
and is answered after it, the requester ends in M and every sharer in I. In
its run the ReadUnique arrived at cycle 792, the Evict at 793 and the
broadcast left at 800, so the notice waited at the home when the broadcast
left.

``cg_amo``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_hold.exclusive``
     - 2,741
     -
   * - ``cp_hold.owned``
     - 2,218
     -
   * - ``cp_hold.shared``
     - 1,489
     -
   * - ``cp_hold.uncached``
     - 6,781
     -
   * - ``cp_op.add``
     - 1,655
     -
   * - ``cp_op.bit_and``
     - 1,144
     -
   * - ``cp_op.bit_or``
     - 1,115
     -
   * - ``cp_op.bit_xor``
     - 1,228
     -
   * - ``cp_op.cas``
     - 2,040
     -
   * - ``cp_op.max``
     - 1,163
     -
   * - ``cp_op.maxu``
     - 1,165
     -
   * - ``cp_op.min``
     - 1,042
     -
   * - ``cp_op.minu``
     - 1,241
     -
   * - ``cp_op.swap``
     - 1,208
     -
   * - ``cp_size.double``
     - 6,734
     -
   * - ``cp_size.word``
     - 6,495
     -
   * - ``op_x_size.add_x_double``
     - 1,000
     -
   * - ``op_x_size.add_x_word``
     - 655
     -
   * - ``op_x_size.bit_and_x_double``
     - 546
     -
   * - ``op_x_size.bit_and_x_word``
     - 598
     -
   * - ``op_x_size.bit_or_x_double``
     - 548
     -
   * - ``op_x_size.bit_or_x_word``
     - 567
     -
   * - ``op_x_size.bit_xor_x_double``
     - 609
     -
   * - ``op_x_size.bit_xor_x_word``
     - 619
     -
   * - ``op_x_size.cas_x_double``
     - 1,011
     -
   * - ``op_x_size.cas_x_word``
     - 1,029
     -
   * - ``op_x_size.max_x_double``
     - 584
     -
   * - ``op_x_size.max_x_word``
     - 579
     -
   * - ``op_x_size.maxu_x_double``
     - 529
     -
   * - ``op_x_size.maxu_x_word``
     - 636
     -
   * - ``op_x_size.min_x_double``
     - 507
     -
   * - ``op_x_size.min_x_word``
     - 535
     -
   * - ``op_x_size.minu_x_double``
     - 656
     -
   * - ``op_x_size.minu_x_word``
     - 585
     -
   * - ``op_x_size.swap_x_double``
     - 623
     -
   * - ``op_x_size.swap_x_word``
     - 585
     -

``cg_back_inv``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_mode.counted``
     - 6
     -
   * - ``cp_mode.pointer``
     - 313
     -
   * - ``cp_mode.unknown``
     - 5
     - hit by top_cov_sweep_held_unknown alone
   * - ``cp_waiters.none``
     - 164
     -
   * - ``cp_waiters.some``
     - 160
     -
   * - ``mode_x_waiters.counted_x_none``
     - 3
     -
   * - ``mode_x_waiters.counted_x_some``
     - 3
     -
   * - ``mode_x_waiters.pointer_x_none``
     - 158
     -
   * - ``mode_x_waiters.pointer_x_some``
     - 155
     -
   * - ``mode_x_waiters.unknown_x_none``
     - 3
     - hit by top_cov_sweep_held_unknown alone
   * - ``mode_x_waiters.unknown_x_some``
     - 2
     - hit by top_cov_sweep_held_unknown alone

``cg_ecc``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_kind.check_bit``
     - 14
     -
   * - ``cp_kind.data_bit``
     - 64
     -
   * - ``cp_kind.double``
     - 13
     -
   * - ``cp_word.sharer``
     - 46
     -
   * - ``cp_word.tag``
     - 45
     -
   * - ``kind_x_word.check_bit_x_sharer``
     - 5
     -
   * - ``kind_x_word.check_bit_x_tag``
     - 9
     -
   * - ``kind_x_word.data_bit_x_sharer``
     - 30
     -
   * - ``kind_x_word.data_bit_x_tag``
     - 34
     -
   * - ``kind_x_word.double_x_sharer``
     - 11
     -
   * - ``kind_x_word.double_x_tag``
     - 2
     -

``cg_fallback``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_op.evict``
     - 30
     -
   * - ``cp_op.writeback``
     - 0
     - a WriteBack comes from the owner, which a counted entry keeps in pointer 0 outside the count, so a WriteBack never brings the count to zero

``cg_io_burst``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_dir.read``
     - 15,837
     -
   * - ``cp_dir.write``
     - 11,274
     -
   * - ``cp_kind.cross_4k``
     - 55
     -
   * - ``cp_kind.fixed``
     - 12
     -
   * - ``cp_kind.lines``
     - 2,628
     -
   * - ``cp_kind.narrow``
     - 1,361
     -
   * - ``cp_kind.one_line``
     - 21,678
     -
   * - ``cp_kind.too_long``
     - 32
     -
   * - ``cp_kind.unaligned``
     - 1,323
     -
   * - ``cp_kind.wrap``
     - 22
     -
   * - ``kind_x_dir.cross_4k_x_read``
     - 29
     -
   * - ``kind_x_dir.cross_4k_x_write``
     - 26
     -
   * - ``kind_x_dir.fixed_x_read``
     - 6
     -
   * - ``kind_x_dir.fixed_x_write``
     - 6
     -
   * - ``kind_x_dir.lines_x_read``
     - 1,223
     -
   * - ``kind_x_dir.lines_x_write``
     - 1,405
     -
   * - ``kind_x_dir.narrow_x_read``
     - 31
     -
   * - ``kind_x_dir.narrow_x_write``
     - 1,330
     -
   * - ``kind_x_dir.one_line_x_read``
     - 13,214
     -
   * - ``kind_x_dir.one_line_x_write``
     - 8,464
     -
   * - ``kind_x_dir.too_long_x_read``
     - 16
     -
   * - ``kind_x_dir.too_long_x_write``
     - 16
     -
   * - ``kind_x_dir.unaligned_x_read``
     - 1,307
     -
   * - ``kind_x_dir.unaligned_x_write``
     - 16
     -
   * - ``kind_x_dir.wrap_x_read``
     - 11
     -
   * - ``kind_x_dir.wrap_x_write``
     - 11
     -

``cg_io_same_id``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_same_id.behind``
     - 3,656
     -
   * - ``cp_same_id.first``
     - 7,618
     -
   * - ``cp_sharers.counted``
     - 172
     -
   * - ``cp_sharers.forty``
     - 3
     -
   * - ``cp_sharers.none``
     - 5,629
     -
   * - ``cp_sharers.pointers``
     - 5,470
     -
   * - ``same_id_x_sharers.behind_x_counted``
     - 37
     -
   * - ``same_id_x_sharers.behind_x_forty``
     - 3
     -
   * - ``same_id_x_sharers.behind_x_none``
     - 1,792
     -
   * - ``same_id_x_sharers.behind_x_pointers``
     - 1,824
     -
   * - ``same_id_x_sharers.first_x_counted``
     - 135
     -
   * - ``same_id_x_sharers.first_x_forty``
     - 0
     - the corner case is the second write of an ID to a line with 40 sharers (behind_x_forty), and no test makes such a line the first write of its ID
   * - ``same_id_x_sharers.first_x_none``
     - 3,837
     -
   * - ``same_id_x_sharers.first_x_pointers``
     - 3,646
     -

``cg_leave``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_kind.bcast_during_leave``
     - 227
     -
   * - ``cp_kind.leave_over_bcast``
     - 1
     -

``cg_mode_op``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_mode.counted``
     - 70,903
     -
   * - ``cp_mode.pointer``
     - 729,695
     -
   * - ``cp_mode.unknown``
     - 507
     -
   * - ``cp_op.amo``
     - 8,476
     -
   * - ``cp_op.back_inv``
     - 29
     -
   * - ``cp_op.evict``
     - 148,556
     -
   * - ``cp_op.io_read``
     - 13,388
     -
   * - ``cp_op.io_write``
     - 9,535
     -
   * - ``cp_op.read_shared``
     - 383,816
     -
   * - ``cp_op.read_unique``
     - 132,450
     -
   * - ``cp_op.writeback``
     - 104,855
     -
   * - ``mode_x_op.counted_x_amo``
     - 327
     -
   * - ``mode_x_op.counted_x_back_inv``
     - 1
     -
   * - ``mode_x_op.counted_x_evict``
     - 19,784
     -
   * - ``mode_x_op.counted_x_io_read``
     - 278
     -
   * - ``mode_x_op.counted_x_io_write``
     - 248
     -
   * - ``mode_x_op.counted_x_read_shared``
     - 40,199
     -
   * - ``mode_x_op.counted_x_read_unique``
     - 7,780
     -
   * - ``mode_x_op.counted_x_writeback``
     - 2,286
     -
   * - ``mode_x_op.pointer_x_amo``
     - 8,078
     -
   * - ``mode_x_op.pointer_x_back_inv``
     - 24
     -
   * - ``mode_x_op.pointer_x_evict``
     - 128,705
     -
   * - ``mode_x_op.pointer_x_io_read``
     - 13,101
     -
   * - ``mode_x_op.pointer_x_io_write``
     - 9,265
     -
   * - ``mode_x_op.pointer_x_read_shared``
     - 343,347
     -
   * - ``mode_x_op.pointer_x_read_unique``
     - 124,629
     -
   * - ``mode_x_op.pointer_x_writeback``
     - 102,546
     -
   * - ``mode_x_op.unknown_x_amo``
     - 71
     -
   * - ``mode_x_op.unknown_x_back_inv``
     - 4
     - hit by top_cov_sweep_held_unknown alone
   * - ``mode_x_op.unknown_x_evict``
     - 67
     -
   * - ``mode_x_op.unknown_x_io_read``
     - 9
     -
   * - ``mode_x_op.unknown_x_io_write``
     - 22
     -
   * - ``mode_x_op.unknown_x_read_shared``
     - 270
     -
   * - ``mode_x_op.unknown_x_read_unique``
     - 41
     -
   * - ``mode_x_op.unknown_x_writeback``
     - 23
     -

``cg_notice_cross``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_form.counted``
     - 822
     -
   * - ``cp_form.full``
     - 46
     -
   * - ``cp_kind.after_acks``
     - 4
     -
   * - ``cp_kind.before_acks``
     - 102
     -
   * - ``cp_kind.during_acks``
     - 17
     -
   * - ``cp_kind.notice_first``
     - 745
     -
   * - ``kind_x_form.after_acks_x_counted``
     - 2
     -
   * - ``kind_x_form.after_acks_x_full``
     - 2
     -
   * - ``kind_x_form.before_acks_x_counted``
     - 82
     -
   * - ``kind_x_form.before_acks_x_full``
     - 20
     -
   * - ``kind_x_form.during_acks_x_counted``
     - 13
     -
   * - ``kind_x_form.during_acks_x_full``
     - 4
     -
   * - ``kind_x_form.notice_first_x_counted``
     - 725
     -
   * - ``kind_x_form.notice_first_x_full``
     - 20
     - hit by top_cov_notice_first_full alone

``cg_reconf``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_op.core_join``
     - 32
     -
   * - ``cp_op.core_leave``
     - 55
     -
   * - ``cp_op.quota_core``
     - 23
     -
   * - ``cp_op.quota_evict``
     - 17
     -
   * - ``cp_op.quota_io``
     - 14
     -
   * - ``cp_op.retire``
     - 35
     -
   * - ``cp_traffic.busy``
     - 99
     -
   * - ``cp_traffic.idle``
     - 77
     -
   * - ``op_x_traffic.core_join_x_busy``
     - 9
     -
   * - ``op_x_traffic.core_join_x_idle``
     - 23
     -
   * - ``op_x_traffic.core_leave_x_busy``
     - 39
     -
   * - ``op_x_traffic.core_leave_x_idle``
     - 16
     -
   * - ``op_x_traffic.quota_core_x_busy``
     - 13
     -
   * - ``op_x_traffic.quota_core_x_idle``
     - 10
     -
   * - ``op_x_traffic.quota_evict_x_busy``
     - 12
     -
   * - ``op_x_traffic.quota_evict_x_idle``
     - 5
     -
   * - ``op_x_traffic.quota_io_x_busy``
     - 8
     -
   * - ``op_x_traffic.quota_io_x_idle``
     - 6
     -
   * - ``op_x_traffic.retire_x_busy``
     - 18
     -
   * - ``op_x_traffic.retire_x_idle``
     - 17
     -

``cg_victim``

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Bin
     - Hits
     - Reason when unhit
   * - ``cp_mode.counted``
     - 2
     -
   * - ``cp_mode.pointer``
     - 2,314
     -
   * - ``cp_mode.unknown``
     - 4
     - hit by top_cov_victim_unknown alone
   * - ``cp_waiters.one``
     - 465
     -
   * - ``cp_waiters.several``
     - 1,855
     -
   * - ``mode_x_waiters.counted_x_one``
     - 1
     -
   * - ``mode_x_waiters.counted_x_several``
     - 1
     -
   * - ``mode_x_waiters.pointer_x_one``
     - 463
     -
   * - ``mode_x_waiters.pointer_x_several``
     - 1,851
     -
   * - ``mode_x_waiters.unknown_x_one``
     - 1
     - hit by top_cov_victim_unknown alone
   * - ``mode_x_waiters.unknown_x_several``
     - 3
     - hit by top_cov_victim_unknown alone

Run time
~~~~~~~~

Coverage costs compile time and almost no run time. The figures below are
processor seconds on this machine, the coverage build made with the flags
and bound modules of ``make coverage`` and the other from the same source
without them.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Without coverage
     - With coverage
     - Change
   * - Top-level build (Verilator and C++)
     - 327
     - 488
     - +49%
   * - ``ing_tb`` build
     - 47
     - 73
     - +55%
   * - ``dir_pipe`` build
     - 33
     - 44
     - +35%
   * - ``trk`` build
     - 106
     - 128
     - +20%
   * - ``top_random_1``
     - 17.9
     - 18.4
     - +2%

Merging the data of the suite and writing the report take a few seconds. In
the run of ``make coverage`` the unit and top-level builds took 1,292
processor-seconds, of which about 350 are due to coverage at the ratios
above, and a change of 2% in the test runs adds about 2 of the 120
processor-minutes of ``make ci`` (see the implementation chapter on the run
time of continuous integration). Building the tests of ``make ci`` with
coverage therefore adds an estimated 8 processor-minutes, and about two
minutes of wall-clock time, because the top-level build, which the longest
tests wait for, takes half as long again. Mutant builds stay without
coverage. The estimate is derived from the figures above. The clean-clone
run of ``.ci/run`` on revision ``7f200cb``, the first with coverage built into
its tests, took 14.8 minutes and 5,907 processor-seconds in its timed targets
on eight jobs, with a synthesis run sharing the machine.
