Testbench
=========

The top-level testbench (``tb_top``) places the slice among behavioural models
of its surroundings: 64 MOESI core models, a mesh model, an AXI memory model,
an AXI I/O master and an APB master. A transaction-level reference model of
the home and a global checker watch every port. All models are SystemVerilog
modules with tasks, written from the interface and protocol chapters, and run
on Verilator. Tests are selected with ``+test=<name>`` and print one line,
``RESULT <name> PASS`` or ``RESULT <name> FAIL <reason>``.

Models
------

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
       channel. Its contents start from a fixed pattern per line.
   * - I/O master
     - ``io``
     - AXI4 master with ``axi_wr`` and ``axi_rd`` tasks and a time-out.
   * - APB master
     - ``apb``
     - ``wr``, ``rd`` and ``poll`` tasks, with the wait states and PSLVERR of
       the last access.
   * - Reference model
     - ``u_ref``
     - Predicts and checks every output of the slice (see below).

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
       ReadUnique (``req_core`` names the core)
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
the request cannot take and a second beat of one data half are protocol
errors. A request or notice open for more than 2,000 cycles is an error.

Mesh model
~~~~~~~~~~

Every message gets its own delay, drawn between ``mesh_cfg.delay_min`` and
``mesh_cfg.delay_max``, and a core or the home takes any message whose delay
has passed, so messages between one pair of endpoints are reordered. A snoop
is copied to every core set in ``dest``, each copy with its own delay. When
every copy of a broadcast has been accepted, the mesh returns one snoop credit
and sends ``RSPI_BCAST_DONE`` with the flit's ``bslot`` to the home. A
broadcast slot reused before its delivery report has reached the home, a
broadcast opcode in a named form and a named opcode in the broadcast form are
errors.

The mesh returns ``mesh_cfg.out_credits`` credits per outbound channel after
reset and one credit per accepted flit, held back at random with
``mesh_cfg.credit_bp_pct``. It counts the credits that the home returns and
flags more than ``CoreQueueDepth``, ``EvictQueueDepth`` (64),
``RspInCredits`` or ``DatInCredits``. Every flit that the slice sends is
counted by channel and opcode, and every broadcast is logged with its send
cycle and the cycle of its delivery report.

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
the requester as owner by its next ReadShared or ReadUnique.

.. list-table:: Checks of the reference model
   :header-rows: 1

   * - Output
     - Checked
   * - named snoop
     - opcode, destination, ``comp_follows``, requester, one snoop per core
   * - counted broadcast
     - form, mask (domain mask less the owner), requester and ``req_txn``,
       broadcast slot free, expected acks handed to the global checker
   * - full-ack broadcast
     - form, mask (domain mask), requester, slot free, one ack from every core
       in the mask, at most one core with dirty data, data to the flit's slot
   * - Comp, Grant
     - after every named ack, every counted ack and the broadcast, granted
       state
   * - read data
     - state, ``comp_follows``, data equal to memory at the time of the read
   * - memory read
     - one per read that needs it, never ahead of a captured or pulled write,
       and for a deferred read (counted ReadUnique of a DST_S entry, every
       read of an unknown entry) only after every ack, awaited notice,
       captured line and pulled write-back
   * - memory write
     - data equal to the captured or pulled line merged by strobes
   * - notice answer
     - opcode from the entry, or as the transaction that takes the notice
       (awaited, absorbed by a counted or by a full-ack broadcast); a pulled
       notice during a full-ack broadcast carries that broadcast's home tag
       and slot
   * - line lock
     - no transaction on a line starts while another holds it, and a
       transaction that broadcast holds the line until its delivery report
   * - victim
     - a back-invalidation only in a full set, on the entry with the fewest
       holders (counted: sharers and owner, unknown: 64)

A counted broadcast expects the entry's count, lowered by one for each Evict
from a core other than the requester and the owner that the home answers
while the broadcast is active. A notice answered while a transaction holds
its line is taken by that transaction: awaited if the transaction removed the
sender with a named snoop, absorbed by a full-ack broadcast if the sender is
not the requester, and absorbed by a counted broadcast if it is an Evict from
neither the requester nor the owner. Any other notice answered while the line
is held is an error. At the end of a test every transaction must have
finished, every Retry must have been followed by a CreditGrant and every
captured line must have been written.

The model resolves a notice answered before the first output of the counted
broadcast that absorbs it as a notice that ran on its own. Both lower the
expected acks by one, so the prediction differs only when that notice takes
the count to zero, which the model then reports as a mismatch of the
broadcast.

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
   * - ``amo(op, addr, operand)``
     - Send an AMO and wait for its answer.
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
