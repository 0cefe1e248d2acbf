Control registers
-----------------

Software reaches the control block through an APB slave with 32-bit data
(``ApbDataW``) and a 12-bit byte address (``ApbAddrW``). Every register is one
32-bit word at a word-aligned offset. ``hn_apb_pready`` is low while the block
is in reset and in the first cycle after it, and high at all other times. An
access needs a setup cycle before its access cycle, so every access outside
reset completes in its first access cycle, including one whose setup cycle is
the first cycle after reset. A write takes effect at the rising edge
that ends its access cycle, and "the cycle after the write" below is the first
cycle after that edge. A read returns the state at the start of its access
cycle.

An access is refused when ``hn_apb_pslverr`` is asserted in its access cycle. A
refused write has no effect, and a refused read, like every write, returns
zero on ``hn_apb_prdata``. The following accesses are refused in every
register:

* an address with bits [1:0] not zero
* an offset that is not in the map
* a write to a register whose fields are all read-only (RO)

Reserved bits read as zero, and writes to them are ignored. Register writes
are accepted while the directory is being cleared after reset. An operation
that they start (a domain operation, a way sweep or a marker clear) begins
once the clear has finished, and its busy flag reads 1 until then.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Offset
     - Register
     - Function
   * - 0x000
     - ``DOMAIN_CTL``
     - Start a core join or leave
   * - 0x004
     - ``DOMAIN_STS``
     - Domain operation status
   * - 0x008
     - ``DOMAIN_MASK_LO``
     - Domain mask, cores 0 to 31
   * - 0x00C
     - ``DOMAIN_MASK_HI``
     - Domain mask, cores 32 to 63
   * - 0x010
     - ``WAY_RETIRE``
     - Retired-way mask
   * - 0x014
     - ``WAY_STS``
     - Way sweep status
   * - 0x020
     - ``TRK_QUOTA``
     - Set the tracker quota of one class
   * - 0x024
     - ``TRK_QUOTA_STS``
     - Tracker quotas in force
   * - 0x028
     - ``TRK_USAGE``
     - Trackers in use per class
   * - 0x030
     - ``ECC_STS``
     - Directory error counters
   * - 0x034
     - ``ECC_LOG``
     - First uncorrectable directory error
   * - 0x038
     - ``ECC_CTL``
     - Unknown-tag marker clear
   * - 0x03C
     - ``ECC_INJECT``
     - Directory error injection
   * - 0x040
     - ``IRQ_STS``
     - Interrupt status
   * - 0x044
     - ``IRQ_EN``
     - Interrupt enable

DOMAIN_CTL
~~~~~~~~~~

A write starts a domain operation on one core. The fields hold the last
accepted operation.

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [5:0]
     - ``CORE``
     - RW
     - 0
     - Core number.
   * - [7:6]
     - ``OP``
     - RW
     - 0
     - ``OP_JOIN`` (1) adds the core to the domain, ``OP_LEAVE`` (2) removes
       it. The values 0 and 3 are refused.

A write is refused when ``DOMAIN_STS.BUSY`` is 1, when ``OP`` is 0 or 3, when
it joins a core that is already in the domain mask, when it removes a core that
is not in the mask, and when it removes the last core of the mask.
An accepted write sets ``BUSY`` and clears ``DONE`` in the cycle after the
write.

DOMAIN_STS
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [0]
     - ``DONE``
     - RO
     - 0
     - The last accepted domain operation has finished.
   * - [1]
     - ``BUSY``
     - RO
     - 0
     - A domain operation is running.

The register reads 0x0 before the first operation, 0x2 while one runs and 0x1
after it has finished.

DOMAIN_MASK_LO and DOMAIN_MASK_HI
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 14 56

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [31:0]
     - ``MASK``
     - RO
     - 0xFFFFFFFF
     - One bit per core in the domain. ``DOMAIN_MASK_LO`` holds cores 0 to 31
       and ``DOMAIN_MASK_HI`` cores 32 to 63, core 0 in bit 0.

The mask is the one that new broadcasts use. A core's bit changes in the cycle
in which a join adds it or a leave removes it, which is before ``DONE`` is set.

WAY_RETIRE
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - ``RETIRED``
     - RW
     - 0
     - One bit per directory way. A set bit keeps that way from allocating.

From the cycle after the write, no allocation chooses a retired way. A write
that sets a bit that was clear also starts a sweep, and ``WAY_STS`` reads
``BUSY`` from the cycle after it. The sweep visits every set once and
back-invalidates each valid entry in a way that is retired at the time of the
visit. Clearing a bit re-enables the way for allocation from the cycle after
the write, without a sweep.

A write is refused when ``RETIRED`` would be 0xFFFF, and when it sets a bit
that was clear while ``WAY_STS.BUSY`` is 1. A write that only clears bits is
accepted during a sweep.

WAY_STS
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [0]
     - ``SWEPT``
     - RO
     - 1
     - No sweep is running or waiting, so no valid entry remains in a retired
       way.
   * - [1]
     - ``BUSY``
     - RO
     - 0
     - A sweep is running or waiting to start.

The register reads 0x1 when every retired way is empty and 0x2 while a sweep
runs.

TRK_QUOTA
~~~~~~~~~

A write sets the quota of one tracker class, which is the most trackers that
class may hold at once. Reads return zero.

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [7:0]
     - ``QUOTA``
     - WO
     - 0
     - New quota for the class.
   * - [9:8]
     - ``CLASS``
     - WO
     - 0
     - ``CORE_CLASS`` (0), ``IO_CLASS`` (1) or ``EVICT_CLASS`` (2). The
       eviction class also holds back-invalidations.

A write is refused when ``CLASS`` is 3, when ``QUOTA`` is below the fixed
reserve of the class, and when ``QUOTA`` is above ``NumTrk`` (96).

.. list-table::
   :header-rows: 1

   * - Class
     - Reserve
     - Default quota
   * - ``CORE_CLASS``
     - ``ReserveCore`` (8)
     - ``QuotaCoreDefault`` (64)
   * - ``IO_CLASS``
     - ``ReserveIo`` (2)
     - ``QuotaIoDefault`` (16)
   * - ``EVICT_CLASS``
     - ``ReserveEvict`` (8)
     - ``QuotaEvictDefault`` (16)

The pool always keeps enough trackers free to bring every class up to its
reserve, so no class can be starved by the others. The sum of
the quotas may exceed 96, in which case the classes compete for the shared pool
up to their quotas.

The eviction class holds notices and back-invalidations (conflict victims,
sweeps and leave scans). Every back-invalidation starts from a spare tracker
that the class keeps ready. Back-invalidations, the spare counted, never take
the last ``EvictKeepFromBi`` (4) trackers of the eviction quota, and notices do
not count against this limit. While no spare is held, notices never take the
last tracker of the quota, and the pool keeps one tracker free for the spare
beyond the reserves of the core and I/O classes. A spare can therefore be taken
whenever the class holds no back-invalidation, and otherwise at the latest once
one of its back-invalidations ends, whatever notices are waiting. Sweeps and
leave scans start only while the whole eviction usage leaves
``EvictKeepFromBi`` trackers of the quota free, and never hold more than half
of it. ``EvictKeepFromBi`` is below ``ReserveEvict``, so every accepted
eviction quota leaves conflict victims, sweeps and leave scans at least one
tracker. Whatever the quota, a new conflict victim or walk back-invalidation
also waits while ``VictimQueueDepth`` (16) others are waiting to send their
snoops.

A new quota is applied to allocations from the cycle after the write. No
transaction is aborted, so a class above a lowered quota allocates nothing
until its usage has fallen below the new quota. The one exception is the
spare, which may be taken beyond the eviction quota when the class holds no
back-invalidation, so notices left above a lowered quota never keep it out.
An idle spare is given back when a lowered quota leaves fewer than
``EvictKeepFromBi`` trackers of it above the back-invalidations, the spare
counted.

TRK_QUOTA_STS
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 8 60

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [7:0]
     - ``CORE_QUOTA``
     - RO
     - 64
     - Quota of the core class.
   * - [15:8]
     - ``IO_QUOTA``
     - RO
     - 16
     - Quota of the I/O class.
   * - [23:16]
     - ``EVICT_QUOTA``
     - RO
     - 16
     - Quota of the eviction class.

TRK_USAGE
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 8 60

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [7:0]
     - ``CORE_USED``
     - RO
     - 0
     - Trackers held by the core class.
   * - [15:8]
     - ``IO_USED``
     - RO
     - 0
     - Trackers held by the I/O class.
   * - [23:16]
     - ``EVICT_USED``
     - RO
     - 0
     - Trackers held by the eviction class, including the one kept ready for
       the next conflict victim.

Completion entries are not counted. An idle slice reads ``EVICT_USED`` as 1
once the victim tracker has been taken, a few cycles after reset.

ECC_STS
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 8 60

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [15:0]
     - ``CORR_COUNT``
     - W1C
     - 0
     - Codewords corrected. Saturates at 0xFFFF.
   * - [31:16]
     - ``UNCORR_COUNT``
     - W1C
     - 0
     - Codewords found uncorrectable. Saturates at 0xFFFF.

Writing a value with any bit of a field set clears the whole field. An error is
counted by the first directory pass that reads it and becomes active in its
set, because that pass writes the corrected row back. Passes that are replayed
or join a wait chain write nothing and count nothing, so each error is counted
exactly once. Two flipped bits in different codewords of one entry count as two
corrected codewords.

ECC_LOG
~~~~~~~

The log holds the first uncorrectable error found while ``VALID`` was 0. Later
errors are counted in ``ECC_STS`` and raise the interrupt, but are not logged
until ``VALID`` has been cleared.

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [10:0]
     - ``SET``
     - RO
     - 0
     - Directory set.
   * - [15:12]
     - ``WAY``
     - RO
     - 0
     - Directory way.
   * - [16]
     - ``WORD``
     - RO
     - 0
     - 0 for the tag word, 1 for the sharer word.
   * - [17]
     - ``MARKER``
     - RO
     - 0
     - The way is an unknown-tag marker after the error. It is 1 for a tag
       word error on a way that no tracker or completion entry holds, and for
       a sharer word error on an invalid way, which may have been a marker. It
       is 0 for a tag word error whose tag was rebuilt from a held line and
       for a sharer word error on a valid way.
   * - [30:24]
     - ``SYNDROME``
     - RO
     - 0
     - Syndrome of the failing codeword.
   * - [31]
     - ``VALID``
     - W1C
     - 0
     - The other fields hold a logged error. Writing 1 clears ``VALID`` alone.
       The other fields keep the last error until the next is logged.

When one pass finds several uncorrectable codewords, the lowest way is logged,
and within a way the tag word. The syndrome is the check bits recomputed from
the stored data, XORed with the stored check bits. The code is a Hsiao SECDED
code in which data bit i has as its column the i-th 7-bit value of weight
three in ascending order (7, 11, 13, 14, 19 and so on), and check bit j has the
column with only bit j set. All-zero data encodes to all-zero check bits.

ECC_CTL
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [10:0]
     - ``SET``
     - RW
     - 0
     - Set whose unknown-tag markers are to be cleared.
   * - [30]
     - ``BUSY``
     - RO
     - 0
     - A marker clear is running.
   * - [31]
     - ``CLEAR``
     - WO
     - 0
     - Writing 1 starts a marker clear of set ``SET``. Reads return zero.

A marker clear is one directory pass that makes every unknown-tag marker of
the set an invalid way, so the way allocates again and misses in the set are
served normally. Other ways of the set are unchanged, and a set without a
marker is left as it is. A write with ``CLEAR`` set is refused while ``BUSY``
is 1. A write with ``CLEAR`` clear only updates ``SET``.

ECC_INJECT
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [6:0]
     - ``BIT0``
     - RW
     - 0
     - Entry bit to invert.
   * - [14:8]
     - ``BIT1``
     - RW
     - 0
     - Second entry bit to invert, used when ``TWO`` is 1.
   * - [15]
     - ``TWO``
     - RW
     - 0
     - Invert ``BIT1`` as well as ``BIT0``.
   * - [19:16]
     - ``WAY``
     - RW
     - 0
     - Way whose entry is changed.
   * - [31]
     - ``ARM``
     - RW
     - 0
     - Injection armed. Cleared by the block in the cycle after the injection.

While ``ARM`` is 1, the next directory row write posted from the cycle after
the write is changed. The chosen bits of the entry in way ``WAY`` are inverted
after its check bits have been computed. The operation that writes the row is
not affected, and the error is found by the next read of that set. Row writes
of the directory clear after reset are never changed. Writing ``ARM`` as 0
disarms a pending injection.

A write with ``ARM`` set is refused when ``BIT0`` is 80 or more, or when
``TWO`` is 1 and ``BIT1`` is 80 or more or equal to ``BIT0``.

Bits of one 80-bit directory entry:

.. list-table::
   :header-rows: 1

   * - Bits
     - Contents
   * - [79:73]
     - Tag word check bits 6 to 0
   * - [72]
     - Valid (tag word data bit 31)
   * - [71:41]
     - Tag (tag word data bits 30 to 0)
   * - [40:34]
     - Sharer word check bits 6 to 0
   * - [33:32]
     - State (``dir_state_e``)
   * - [31:30]
     - Mode (``dir_mode_e``)
   * - [29:24]
     - Count
   * - [23:0]
     - Pointers 3 to 0, six bits each, pointer 0 in bits [5:0]

One inverted bit gives a correctable error. Two inverted bits in the same
codeword give an uncorrectable error, and two in different codewords give one
correctable error in each.

IRQ_STS and IRQ_EN
~~~~~~~~~~~~~~~~~~

``IRQ_STS`` has the following bits, each W1C with reset value 0. ``IRQ_EN`` has
the same bits, each RW with reset value 0.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bit
     - Field
     - Set when
   * - [0]
     - ``ECC_UNCORR``
     - An uncorrectable directory error is counted.
   * - [1]
     - ``DOMAIN_DONE``
     - A domain operation finishes.
   * - [2]
     - ``SWEEP_DONE``
     - A way sweep finishes.

``hn_irq`` is driven from a flop. It is asserted in the cycle after some
``IRQ_STS`` bit and its ``IRQ_EN`` bit are both 1, and is deasserted in the
cycle after no such pair remains. A status bit that is set and cleared by a
write in the same cycle stays set.

Reconfiguration
~~~~~~~~~~~~~~~

Every setting can be changed while traffic runs. The sequences below are seen
from software. All 64 cores are in the domain after reset.

.. list-table::
   :header-rows: 1
   :widths: 12 26 44 18

   * - Operation
     - Software first
     - Block
     - Finished when
   * - Core leave
     - Stops the core issuing requests, flushes its cache and waits until
       every eviction notice of the core has been answered (``RSPO_EVICT_ACK``
       or ``RSPO_WB_DONE``, or the pulled data sent). Then writes
       ``DOMAIN_CTL`` with ``OP_LEAVE``.
     - Answers every core-class request of the core that has no tracker yet
       with ``RSPO_ERROR``, including granted resends, and sends the core no
       further ``RSPO_CREDIT_GRANT``. Cancels the grants the core holds, so a
       grant that the stopped core never uses does not delay the leave. A
       resend that still arrives for a cancelled grant is answered with
       ``RSPO_ERROR``. Waits until no transaction of the core remains queued,
       chained, active or in a completion entry. Scans every set and back-invalidates each entry whose owner or pointer names the
       core. Waits until the core has no named snoop outstanding, then clears
       its mask bit. Waits until every broadcast whose mask included the core
       has been reported delivered.
     - ``DOMAIN_STS`` reads ``DONE``.
   * - Core join
     - Makes sure that the core holds no line and has no request outstanding.
       Writes ``DOMAIN_CTL`` with ``OP_JOIN``.
     - Holds new broadcasts, waits until every broadcast in flight has been
       reported delivered, sets the core's mask bit and lets broadcasts
       resume.
     - ``DOMAIN_STS`` reads ``DONE``.
   * - Way retirement
     - Writes ``WAY_RETIRE`` with the way's bit added to the mask.
     - Stops allocating the way in the cycle after the write. Sweeps every
       set, back-invalidating each valid entry in the way at once, or by a
       back-invalidation queued on the line's wait chain when a transaction
       holds the line. The sweep is paced to leave room for requests.
     - ``WAY_STS`` reads ``SWEPT``.
   * - Way re-enable
     - Writes ``WAY_RETIRE`` with the way's bit removed.
     - Allocates the way again from the cycle after the write.
     - At once.
   * - Quota change
     - Writes ``TRK_QUOTA``.
     - Applies the quota to new allocations. Trackers already held finish
       normally.
     - ``TRK_USAGE`` shows the class within its quota.
   * - Uncorrectable error
     - Services the interrupt, reads ``ECC_LOG`` and writes 1 to
       ``ECC_LOG.VALID`` and ``IRQ_STS.ECC_UNCORR``.
     - Has already set the entry unknown (sharer word), rebuilt the tag and
       set the entry unknown (tag word of a held line), or made the way an
       unknown-tag marker. An unknown entry heals on its next access.
     - At once.
   * - Marker clear
     - After ``ECC_LOG.MARKER`` has read 1, has every core in the domain flush
       every line of the slice that maps to the logged set, in practice its
       whole cache. Then writes ``ECC_CTL`` with ``CLEAR`` and the set.
     - Makes every marker of the set an invalid way.
     - ``ECC_CTL.BUSY`` reads 0.
   * - Error injection
     - Writes ``ECC_INJECT`` with ``ARM``, then makes a request that writes a
       directory row.
     - Inverts the chosen bits in the next row written.
     - ``ECC_INJECT.ARM`` reads 0.

Once a leave has finished, every core-class request from that core is answered
with ``RSPO_ERROR`` and has no effect. The core receives no snoop, because no
entry names it and no broadcast includes it. Its eviction notices are still
accepted and answered, and change no entry. If the core still holds a line
when the leave is written, the outcome is undefined, because a counted entry
that counts the core would wait for an ack that never comes.

A core-class request of the leaving core that is allocated a tracker before
``ctrl_ing_refuse`` rises is served, and the leave finishes only after its
tracker and completion entry have finished. On an idle slice a request that
is valid at ``mesh_hn_req_flit`` in cycle a is allocated in cycle a+1. It is
therefore served when the leave is written in cycle a+1 or later, and answered
with ``RSPO_ERROR`` when the leave is written in cycle a or earlier.

Leave quiet window
~~~~~~~~~~~~~~~~~~

The sequencer learns that the leaving core has no transaction left from two
reports on the query core, ``ing_ctrl_core_busy`` from the ingress and
``trk_ctrl_core_busy`` from the trackers. It ignores them for three cycles
after the query core changes and then waits for four consecutive cycles in
which both are low (the quiet window). The window is correct only if a request
can never hide from both reports for four cycles. The block must therefore
meet the following bound for every core-class request (ReadShared,
ReadUnique or AMO) of the query core.

* The request is shown by at least one report from the second cycle after it
  is valid at ``mesh_hn_req_flit`` until its tracker and completion entry
  have finished, or until it leaves the ingress without a tracker (answered
  with ``RSPO_ERROR``, or its grant cancelled by the refusal).
* A request presented to the trackers in cycle h is shown in cycle h+1 (held
  by the ingress at the start of h) and in cycle h+2 (held by a tracker at the
  start of h+1), so the hand-off from the ingress to a tracker leaves no gap.
* Any run of cycles in which the request exists and neither report is high
  is shorter than the window, that is, at most three cycles.

The first two rules describe the design, in which the run is zero cycles. The
third is the margin that the window needs, which would still hold if the two
reports lagged by different amounts. The bound checker ``lhn_quiet_chk``
asserts all three at the port arrival and at the hand-off.

A join takes effect for requests in the cycle in which the core's mask bit is
set. Until then every core-class request from the core is answered with
``RSPO_ERROR``, so software starts the core only after ``DONE`` reads 1.
