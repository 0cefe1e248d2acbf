Interface
=========

Longitude-HN is the home node of one address slice. It is seen through four
credited mesh channels, a 256-bit AXI4 memory master, a 256-bit AXI4 I/O slave,
an APB register block and one interrupt. All ports are synchronous to ``clk``.
The types named below are defined in ``rtl/lhn_pkg.sv``.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``clk``
     - 1
     - Clock, 533 MHz.
   * - ``rst_n``
     - 1
     - Asynchronous active-low reset. It is synchronized inside the block, so
       logic leaves reset on the second rising edge of ``clk`` after ``rst_n``
       rises.

The block has one clock domain and one reset. Reset clears every queue,
tracker, completion entry, credit counter and register. After reset the
directory is cleared by writing all 256 rows of all eight banks in parallel,
which takes 256 cycles. No link credit is returned before this has finished,
so no request, response or data flit can be sent to the block earlier. While
in reset every output valid is low, every AXI ready is low and the outbound
credit counters are zero. Outbound channels need credits from the mesh, which
the mesh returns after its own reset.

Mesh channels
-------------

Every channel is a valid, a flit and a credit return. A sender may assert
valid only while it holds a credit for that channel, and one credit is used per
flit. A receiver returns one credit per cycle at most by pulsing the credit
signal for one cycle. The sender's counter starts at zero after reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``mesh_hn_req_valid``
     - in
     - 1
     - Request flit valid.
   * - ``mesh_hn_req_flit``
     - in
     - ``req_flit_t``
     - Request flit.
   * - ``hn_mesh_req_credit``
     - out
     - 2
     - Credit return for the request channel, bit 0 for the CORE class and
       bit 1 for the EVICT class. The initial credits are ``CoreQueueDepth``
       and ``EvictQueueDepth``.
   * - ``hn_mesh_snp_valid``
     - out
     - 1
     - Snoop flit valid.
   * - ``hn_mesh_snp_flit``
     - out
     - ``snp_flit_t``
     - Snoop flit.
   * - ``mesh_hn_snp_credit``
     - in
     - 1
     - Credit return for the snoop channel.
   * - ``mesh_hn_rsp_valid``
     - in
     - 1
     - Response flit valid, cores to home.
   * - ``mesh_hn_rsp_flit``
     - in
     - ``rspi_flit_t``
     - Response flit.
   * - ``hn_mesh_rsp_credit``
     - out
     - 1
     - Credit return, ``RspInCredits`` initial credits.
   * - ``hn_mesh_rsp_valid``
     - out
     - 1
     - Response flit valid, home to cores.
   * - ``hn_mesh_rsp_flit``
     - out
     - ``rspo_flit_t``
     - Response flit.
   * - ``mesh_hn_rsp_credit``
     - in
     - 1
     - Credit return.
   * - ``mesh_hn_dat_valid``
     - in
     - 1
     - Data flit valid, cores to home.
   * - ``mesh_hn_dat_flit``
     - in
     - ``dat_flit_t``
     - Data flit.
   * - ``hn_mesh_dat_credit``
     - out
     - 1
     - Credit return, ``DatInCredits`` initial credits.
   * - ``hn_mesh_dat_valid``
     - out
     - 1
     - Data flit valid, home to cores.
   * - ``hn_mesh_dat_flit``
     - out
     - ``dat_flit_t``
     - Data flit.
   * - ``mesh_hn_dat_credit``
     - in
     - 1
     - Credit return.

The request channel has separate credits and queues for the CORE class
(``REQ_READ_SHARED``, ``REQ_READ_UNIQUE``, ``REQ_AMO``) and the EVICT class
(``REQ_EVICT``, ``REQ_WRITEBACK``). A core has at most ``NoticesPerCore`` (one)
eviction notice outstanding, from the cycle it is sent until the home's
``RSPO_EVICT_ACK``, ``RSPO_WB_PULL`` or ``RSPO_WB_DONE`` for it has arrived,
and the eviction queue has ``EvictQueueDepth`` (64) entries, one per core. A
notice therefore never waits for queue space, and the home can answer a queued
notice out of order. The response-in and data-in channels are
always sunk, and their credits are returned in the cycle after each flit.

Flit formats
------------

Request (``req_flit_t``), core to home:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - ``req_op_e``.
   * - ``src``
     - 6
     - Requesting core.
   * - ``txn``
     - 4
     - Requester's transaction number, returned in the answer.
   * - ``granted``
     - 1
     - The request is a resend that uses a ``RSPO_CREDIT_GRANT``.
   * - ``addr``
     - 48
     - Physical byte address. Bits [5:0] are zero except for ``REQ_AMO``.
   * - ``amo_op``, ``amo_size``
     - 4, 1
     - Atomic operation and size, ``REQ_AMO`` only.
   * - ``amo_data``, ``amo_compare``
     - 64, 64
     - Operand and compare value, ``REQ_AMO`` only.

Atomics
~~~~~~~

A ``REQ_AMO`` is executed at the home. The home recalls the line from every
core that holds it, the requester included, reads the old value from the
owner's data or from memory, writes the new value to memory and leaves the
line held by no core. The requester receives one ``DAT_AMO_RESULT`` beat and
then sends ``RSPI_COMP_ACK`` with the beat's ``htag``, as for read data. The
result arrives only after every other copy of the line has been invalidated.

The operation is on the naturally aligned word (``AMO_SIZE_W``, 4 bytes) or
doubleword (``AMO_SIZE_D``, 8 bytes) at ``addr``. ``amo_data`` is the
operand (rs2), of which a word operation uses bits [31:0]. Signed and
unsigned compares follow the RISC-V A extension, and a word operation
compares its 32-bit values.

.. list-table::
   :header-rows: 1

   * - ``amo_op``
     - Value written
   * - ``AMO_SWAP``
     - ``amo_data``
   * - ``AMO_ADD``
     - old + ``amo_data``, modulo the size
   * - ``AMO_XOR``, ``AMO_AND``, ``AMO_OR``
     - old combined bitwise with ``amo_data``
   * - ``AMO_MIN``, ``AMO_MAX``
     - the smaller or larger of old and ``amo_data``, signed
   * - ``AMO_MINU``, ``AMO_MAXU``
     - the smaller or larger of old and ``amo_data``, unsigned
   * - ``AMO_CAS``
     - ``amo_data`` if old equals ``amo_compare`` (bits [31:0] for a word),
       else old unchanged

The result beat carries ``dst`` and ``txn`` of the request, the home tag in
``htag`` and the old value in ``data[63:0]``. A doubleword operation returns
the old doubleword. A word operation returns the old word sign-extended to 64
bits, for every operation, as RISC-V does. ``data[255:64]``, ``state``,
``slot``, ``comp_follows`` and ``beat`` are zero.

An atomic whose ``addr`` is not a multiple of its size, or whose ``amo_op``
is not one of the values above, is answered ``RSPO_ERROR`` with its ``txn``
and has no effect. The core sends no ``RSPI_COMP_ACK`` for it. The check is
made at the core queue head, before a tracker is allocated.

Snoop (``snp_flit_t``), home to cores:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - ``snp_op_e``.
   * - ``form``
     - 2
     - ``DEST_UNICAST`` (one bit of ``dest``), ``DEST_MULTICAST`` (two to four
       bits) or ``DEST_BROADCAST``.
   * - ``dest``
     - 64
     - Destination cores, one bit per core. The mesh delivers one copy to each.
   * - ``line``
     - 42
     - Line address (physical address bits [47:6]).
   * - ``htag``
     - 8
     - Home tag, returned in the snoop ack and any data.
   * - ``req_core``, ``req_txn``
     - 6, 4
     - Requester and its transaction number. Forwarded data goes there.
   * - ``comp_follows``
     - 1
     - Copied into forwarded data. The requester must also wait for
       ``RSPO_COMP``.
   * - ``slot``
     - 5
     - Write data buffer slot for data sent to the home.
   * - ``bslot``
     - 3
     - Broadcast slot, broadcast forms only.

A broadcast (``SNP_BCAST_COUNTED`` or ``SNP_BCAST_FULL``, form
``DEST_BROADCAST``) is one flit. For a counted broadcast ``dest`` is the domain
mask less the owner of the counted entry, when the entry has an owner. For a
full-ack broadcast it is the whole domain mask. The mask is taken in the cycle
the flit is registered, and it holds all 64 cores after reset. No broadcast is
sent while a core joins. The mesh delivers one copy to each core in ``dest``. Once every copy has
been accepted it sends one ``RSPI_BCAST_DONE`` with the flit's ``bslot`` to the
home. It does so for every broadcast flit, including one whose ``dest`` is
empty. The home has at most ``NumBcastSlots`` (8) broadcasts in flight and uses
a ``bslot`` again only after its report has arrived.

Response, core to home (``rspi_flit_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 2
     - ``RSPI_SNP_ACK``, ``RSPI_COMP_ACK`` or ``RSPI_BCAST_DONE``.
   * - ``src``
     - 6
     - Responding core.
   * - ``htag``
     - 8
     - Home tag of the snoop, or of the data or Comp being acknowledged.
   * - ``held``
     - 1
     - Snoop ack only. The core held the line (in its cache or eviction
       buffer) when the snoop arrived.
   * - ``evict_pending``
     - 1
     - Snoop ack only. The core has an unanswered notice for the line and
       served the snoop from its eviction buffer.
   * - ``data_follows``
     - 1
     - Snoop ack only. Two data beats for the home follow on the data channel.
   * - ``bslot``
     - 3
     - ``RSPI_BCAST_DONE`` only. Sent by the mesh, not a core.

Response, home to core (``rspo_flit_t``):

.. list-table::
   :header-rows: 1

   * - ``op``
     - Meaning
   * - ``RSPO_COMP``
     - Every snoop ack of the transaction has arrived. Sent only when the data
       carried ``comp_follows``.
   * - ``RSPO_GRANT``
     - The request is complete without data, in ``state``. Answers a
       ``REQ_READ_UNIQUE`` from a core that the directory lists as a holder.
   * - ``RSPO_RETRY``
     - No tracker was free. The core keeps the request and resends it with
       ``granted`` set after a ``RSPO_CREDIT_GRANT``.
   * - ``RSPO_CREDIT_GRANT``
     - The core may resend its oldest retried request, with ``granted`` set.
   * - ``RSPO_EVICT_ACK``
     - The notice is complete. The core frees its eviction buffer entry.
   * - ``RSPO_WB_PULL``
     - The core sends the line from its eviction buffer, two ``DAT_WRITEBACK``
       beats carrying ``slot`` and ``htag``, then frees the entry.
   * - ``RSPO_WB_DONE``
     - No data is wanted. The core frees its eviction buffer entry.
   * - ``RSPO_ERROR``
     - The request was refused and has no effect.

Every home-to-core response carries ``dst``, ``txn``, ``htag``, ``state``,
``slot`` and ``line``. ``txn`` is the request's transaction number. ``line``
lets a core match answers to notices, which carry no transaction number of
their own.

Data (``dat_flit_t``), both directions, two beats per line:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - ``DAT_READ`` (home to requester), ``DAT_FWD`` (owner to requester, never
       seen by the home), ``DAT_AMO_RESULT``, ``DAT_SNOOP`` and
       ``DAT_WRITEBACK`` (core to home).
   * - ``src``, ``dst``
     - 6, 6
     - Sending and receiving core. The home fills ``src`` with zero.
   * - ``txn``
     - 4
     - Requester's transaction number.
   * - ``htag``
     - 8
     - Home tag.
   * - ``slot``
     - 5
     - Write data buffer slot, data to the home only.
   * - ``state``
     - 2
     - Granted state, data to a requester only.
   * - ``comp_follows``
     - 1
     - The requester must also wait for ``RSPO_COMP``.
   * - ``beat``
     - 1
     - Beat 0 holds line bytes 0 to 31, beat 1 bytes 32 to 63.
   * - ``data``
     - 256
     - Line data, byte 0 in bits [7:0].

AXI4 memory master
------------------

The ``hn_mem_*`` and ``mem_hn_*`` ports are an AXI4 master with 48-bit
addresses, 256-bit data and 7-bit IDs. Every transfer is one 64-byte line, an
INCR burst of two beats (``AxLEN`` 1, ``AxSIZE`` 5). ARID is the tracker number
and ``hn_mem_rready`` is held high, so the memory may return read data of
different IDs in any order and interleaved. AWID is the write data buffer slot.
Writes to one line are issued one at a time, and a read of a line waits while
a write to it awaits BRESP. A non-OKAY response is not expected and is ignored.

AXI4 I/O slave and APB
----------------------

The I/O bridge is not built in this
release. The I/O slave accepts no transfer (every ready and valid is held low).

The ``apb_hn_*`` and ``hn_apb_*`` ports are an APB slave with 12-bit addresses
and 32-bit data, without ``PPROT`` and ``PSTRB``. Every access completes in its
first access cycle, with ``hn_apb_pslverr`` asserted when it is refused. The
registers, the refusal rules and ``hn_irq`` are given under Control
registers.

Idle latency
------------

The idle latency is counted from the cycle in which a request flit is valid
at ``mesh_hn_req_flit`` to the cycle in which the first resulting snoop flit
or ARVALID is presented. On an idle slice it is seven cycles. The limit is
eight.

.. include:: protocol.rst

.. include:: registers.rst

.. include:: concurrency.rst

Home actions in pointer mode
----------------------------

In pointer mode an entry lists its holders in up to four pointers. When the
state is ``DST_EM`` or ``DST_O`` the owner is in pointer 0. ``count`` is the
number of valid pointers. R is the requester, O the owner and S the set of
sharers other than the owner.

.. list-table::
   :header-rows: 1

   * - Request
     - Entry
     - Snoops
     - Answer to R
     - Final entry
   * - ReadShared
     - Miss
     - None, memory read
     - ``DAT_READ`` in E
     - EM, owner R
   * - ReadShared
     - S, fewer than four sharers
     - None, memory read
     - ``DAT_READ`` in S
     - S, R added
   * - ReadShared
     - S, four sharers
     - None, memory read
     - ``DAT_READ`` in S
     - S, counted, five sharers
   * - ReadShared
     - EM
     - SnpFwdShared to O
     - ``DAT_FWD`` in S from O
     - O, owner O, R added
   * - ReadShared
     - O, fewer than four holders
     - SnpFwdShared to O
     - ``DAT_FWD`` in S from O
     - O, R added
   * - ReadShared
     - O, four holders
     - SnpFwdShared to O
     - ``DAT_FWD`` in S from O
     - O, owner O, counted, four sharers
   * - ReadUnique
     - Miss
     - None, memory read
     - ``DAT_READ`` in E
     - EM, owner R
   * - ReadUnique
     - S, R not listed
     - SnpInv to S, memory read
     - ``DAT_READ`` in E, ``RSPO_COMP`` if S was not empty
     - EM, owner R
   * - ReadUnique
     - S, R listed
     - SnpInv to S less R
     - ``RSPO_GRANT`` in E after the acks
     - EM, owner R
   * - ReadUnique
     - EM or O, O is not R, R not listed
     - SnpFwdUnique to O, SnpInv to S
     - ``DAT_FWD`` from O in M (dirty) or E, ``RSPO_COMP`` if S was not empty
     - EM, owner R
   * - ReadUnique
     - O, R is O or in S
     - SnpInv to every other holder
     - ``RSPO_GRANT`` in M after the acks
     - EM, owner R
   * - Evict
     - Sender listed
     - None
     - ``RSPO_EVICT_ACK``
     - Sender removed. An owner's removal leaves S. An entry with no holder is
       invalidated.
   * - WriteBack
     - Sender is the owner
     - None
     - ``RSPO_WB_PULL``, data written to memory
     - Owner removed, as for Evict
   * - Evict or WriteBack
     - Miss, or sender not listed (or a WriteBack from a sharer)
     - None
     - ``RSPO_EVICT_ACK`` or ``RSPO_WB_DONE``
     - Unchanged

A request that misses allocates a way in its set: an invalid way if there is
one, otherwise the way that is neither locked by a transaction nor retired and
has the fewest holders, ties broken round-robin. A counted entry has its
counted sharers and its owner as holders, and an unknown entry counts as 64. A
valid victim is back-invalidated: its owner gets SnpToHome, which returns dirty
data to the home for a memory write, and its sharers get SnpInv, or the
counted broadcast of a counted entry. An unknown victim gets a full-ack
broadcast, and any dirty data it returns is written to memory. A request to
the victim line waits until that back-invalidation has finished.

A ReadShared from a core that the entry already lists, or a ReadUnique from an
owner in EM, does not occur when cores follow the protocol. The home serves it
as if the requester were not listed and never snoops the requester.

The fifth holder of a line turns the entry to counted mode, and the home
actions for counted and unknown entries are given in the protocol chapter.
