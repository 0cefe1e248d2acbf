Interface
=========

Longitude-HN is the home node of one address slice. It is seen through four
credited mesh channels, a 256-bit AXI4 memory master, a 256-bit AXI4 I/O slave,
an APB register block and one interrupt. All ports are synchronous to ``clk``.
The types named below are defined in ``rtl/lhn_pkg.sv``. The reduced layout
configuration (``LHN_LAYOUT_REDUCED``) has 8 trackers, 4 completion entries,
``CoreQueueDepth`` and ``GrantBufDepth`` of 2, default quotas of 3, 2 and 3,
reserves of 1, 1 and 2 and ``EvictKeepFromBi`` of 1. Everything else is as in
this chapter.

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
     - Home tag, returned in the snoop ack and any data. Bits [6:0] are the
       number of the tracker that serves the transaction, and bit 7 tells
       successive transactions of one tracker apart.
   * - ``req_kind``
     - 2
     - ``snp_req_e``, whom the snoop serves (table below).
   * - ``req_core``, ``req_txn``
     - 6, 4
     - Requester and its transaction number, as ``req_kind`` gives them.
       Forwarded data goes there.
   * - ``comp_follows``
     - 1
     - Copied into forwarded data. The requester must also wait for
       ``RSPO_COMP``. Every snoop of one transaction carries the same value,
       broadcast forms included, and it is 1 exactly when the requester is
       sent ``RSPO_COMP``.
   * - ``slot``
     - 5
     - Write data buffer slot for data sent to the home.
   * - ``bslot``
     - 3
     - Broadcast slot, broadcast forms only.

Every snoop of one transaction carries the same ``req_kind``, ``req_core``
and ``req_txn``. A core acts on ``req_core`` and ``req_txn`` only when
``req_kind`` is ``SREQ_CORE``, so a snoop that the home sends for itself can
never be taken for one of a core's own requests.

.. list-table::
   :header-rows: 1

   * - ``req_kind``
     - Serves
     - ``req_core``
     - ``req_txn``
   * - ``SREQ_CORE`` (0)
     - A core's ``REQ_READ_SHARED``, ``REQ_READ_UNIQUE`` or ``REQ_AMO``
     - The requesting core
     - Its ``txn``
   * - ``SREQ_IO`` (1)
     - An I/O line operation (read or write)
     - The bridge's operation number, 0 to 31. The bridge can give a number
       to a new operation before every snoop of the last one to carry it has
       been acked, but only for another line, because an operation holds
       its line until its last ack. Line and number together therefore name
       one operation.
     - 0
   * - ``SREQ_HOME`` (2)
     - A back-invalidation (conflict victim, way sweep or domain-leave scan)
     - 0
     - 0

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
     - ``RSPI_BCAST_DONE`` only. Sent by the mesh, not a core. The home ignores
       the other fields of ``RSPI_BCAST_DONE``.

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
     - Beat 0 holds line bytes 0 to 31, beat 1 bytes 32 to 63. The home
       accepts the two beats of data sent to it apart, in either order and
       between other flits.
   * - ``data``
     - 256
     - Line data, byte 0 in bits [7:0].

AXI4 memory master
------------------

The ``hn_mem_*`` and ``mem_hn_*`` ports are an AXI4 master with 48-bit
addresses, 256-bit data and 7-bit IDs. Every transfer is one 64-byte line, an
INCR burst of two beats (``AxLEN`` 1, ``AxSIZE`` 5). ARID is the tracker number,
bits [6:0] of the transaction's ``htag``, and ``hn_mem_rready`` is held high, so the memory may return read data of
different IDs in any order and interleaved. ``hn_mem_rready`` is high from the
third rising edge of ``clk`` after ``rst_n`` rises, as the I/O address
readies. AWID is the write data buffer
slot. WSTRB marks the bytes written into that slot (a partial I/O write
without an owner leaves the other bytes clear), and the memory must keep the
bytes whose strobe is clear. Writes to one line are issued one at a time, and a read of a line waits while
a write to it awaits BRESP. A non-OKAY response is not expected and is ignored.

AXI4 I/O slave
--------------

The ``io_hn_*`` and ``hn_io_*`` ports are an AXI4 slave for the PCIe root
complex and DMA masters, with 48-bit addresses, 256-bit data and ``IoIdW``
(4) bit IDs. Reads are coherent and writes invalidate every cached copy, so
an I/O master sees the same memory as the cores. Every address is taken to
belong to this slice. The signals of AXI4 that are not listed (``AxLOCK``,
``AxCACHE``, ``AxPROT``, ``AxQOS``, ``AxREGION``, user signals) are not
present and the block behaves as for a normal, non-exclusive access.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``io_hn_awvalid``, ``hn_io_awready``
     - in, out
     - 1, 1
     - Write address handshake.
   * - ``io_hn_awid``
     - in
     - ``IoIdW``
     - Write ID.
   * - ``io_hn_awaddr``
     - in
     - 48
     - Byte address of the first beat.
   * - ``io_hn_awlen``, ``io_hn_awsize``, ``io_hn_awburst``
     - in
     - 8, 3, 2
     - Burst length less one, beat size and burst type.
   * - ``io_hn_wvalid``, ``hn_io_wready``
     - in, out
     - 1, 1
     - Write data handshake.
   * - ``io_hn_wdata``, ``io_hn_wstrb``
     - in
     - 256, 32
     - Write data and byte strobes, byte 0 in bits [7:0].
   * - ``io_hn_wlast``
     - in
     - 1
     - Last beat. The block counts beats from ``io_hn_awlen`` and does not
       check this signal.
   * - ``hn_io_bvalid``, ``io_hn_bready``
     - out, in
     - 1, 1
     - Write response handshake.
   * - ``hn_io_bid``, ``hn_io_bresp``
     - out
     - ``IoIdW``, 2
     - Write ID and response, OKAY (0) or SLVERR (2).
   * - ``io_hn_arvalid``, ``hn_io_arready``
     - in, out
     - 1, 1
     - Read address handshake.
   * - ``io_hn_arid``, ``io_hn_araddr``
     - in
     - ``IoIdW``, 48
     - Read ID and byte address of the first beat.
   * - ``io_hn_arlen``, ``io_hn_arsize``, ``io_hn_arburst``
     - in
     - 8, 3, 2
     - Burst length less one, beat size and burst type.
   * - ``hn_io_rvalid``, ``io_hn_rready``
     - out, in
     - 1, 1
     - Read data handshake.
   * - ``hn_io_rid``, ``hn_io_rdata``
     - out
     - ``IoIdW``, 256
     - Read ID and data.
   * - ``hn_io_rresp``, ``hn_io_rlast``
     - out
     - 2, 1
     - Read response, OKAY (0) or SLVERR (2), and last beat of the burst.

Bursts
~~~~~~

A burst is served when all of the following hold:

- ``AxBURST`` is INCR (1);
- ``AxSIZE`` is 5 (32-byte beats);
- the address is a multiple of 32;
- ``AxLEN`` is at most ``IoMaxLen`` (7), so a burst carries up to 256 bytes;
- the burst does not cross a 4 KiB boundary.

Every other burst (FIXED or WRAP, a narrow or reserved size, an unaligned
address, a length above ``IoMaxLen``, a 4 KiB crossing) is refused. A refused
burst has no effect on memory, on the directory or on any cache. A refused
write still has all ``AWLEN`` + 1 data beats accepted and discarded, and is
answered with one B response of SLVERR. A refused read returns ``ARLEN`` + 1
beats with SLVERR, zero data and ``RLAST`` on the last beat. A refused burst
takes its place in the order of responses of its ID like any other burst.

A served burst is split into line operations at 64-byte line boundaries, so a
burst of up to eight beats makes one to five line operations. Beat ``k`` holds
bytes ``addr + 32k`` to ``addr + 32k + 31``. A line operation covers the one
or two beats of the burst that fall in its line.

Reads
~~~~~

A read returns the current value of every byte, as ordered by the home. If a
core owns the line, the data is taken from the owner with a non-invasive
snoop (SnpCopy) and no cache changes state. Otherwise it is read from memory,
which includes every write already made visible. A read never changes a
cached copy or the directory entry. The line is read whole, and only the
beats that the burst asked for are returned.

Writes
~~~~~~

A write changes only the bytes whose strobe is set, and the other bytes of
the line keep their value. A line operation whose strobes cover all 64 bytes
is a full-line write: every cached copy is invalidated and an owner's dirty
data is discarded. Any other line operation is a partial write: every cached
copy is invalidated, and the bytes that were not written are taken from an
owner's dirty data if there is an owner, or else left unchanged in memory
(the memory write carries the strobes). A line operation whose strobes are
all zero still invalidates every cached copy and changes no byte. After the
write no core holds the line.

A line operation is visible when a later read of the line, from any core or
from the I/O port, returns its bytes. The B response of a burst is sent only
after every line operation of the burst is visible.

Ordering
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Accesses
     - Order
   * - Line operations of one write burst
     - Become visible one after the other in address order.
   * - Write bursts with the same ID
     - Become visible in AW order. A later burst's line operations become
       visible only after every line operation of the earlier burst. B
       responses are returned in AW order.
   * - Write bursts with different IDs
     - The order of visibility and of B responses is free.
   * - Read bursts with the same ID
     - Returned in AR order.
   * - Read bursts with different IDs
     - The order is free. The beats of one burst are returned together, never
       interleaved with the beats of another burst.
   * - A read and a write
     - The order is free, whatever their IDs. Where they touch the same line,
       each line operation sees the state that the home's order of that line
       gives it, so a read line operation returns either all or none of the
       bytes of one write line operation.

A same-ID write is passed to the home once the write ahead of it holds its
line. Their invalidations then run concurrently and only their commits are
ordered, so a stream of same-ID writes to different lines overlaps its
coherence work.

Outstanding transfers and backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Limit
     - Value
   * - Write bursts accepted and not yet answered on B
     - ``IoWrBursts`` (16)
   * - Read bursts accepted whose last beat has not yet moved to the R output
       queue
     - ``IoRdBursts`` (8)
   * - Write line operations in flight
     - ``NumIoOps`` / 2 (16)
   * - Read line operations in flight
     - ``NumIoOps`` / 2 (16)

``hn_io_awready`` and ``hn_io_arready`` are low while their limit is reached.
Write data is accepted only after the burst's AW, one beat per cycle at most,
and at most four accepted write bursts (the one whose data is being taken
included) can wait for their data, so ``hn_io_awready`` can also be low while
write data lags.
``hn_io_wready`` can be low between beats while the block waits for a write
data buffer line or a line operation number. The block never waits for a B or
R handshake before it accepts an address or data on another channel. The R
output queue holds three beats, so up to 11 read bursts can be accepted and
not yet returned in full on R. A held B response keeps its burst counted
against the write limit. B and
R outputs follow AXI4 and stay unchanged until accepted. The I/O traffic
shares the home's trackers with the cores and is limited by the I/O quota
(``TRK_QUOTA``) and the I/O share of the write data buffer.

Reset
~~~~~

While reset is asserted every ready and valid output of the port is low.
``hn_io_awready`` and ``hn_io_arready`` rise after the third rising edge of
``clk`` after ``rst_n`` rises, one edge after the internal reset ends, so the
first address is taken on the fourth edge at the earliest. An address or data beat presented earlier
is held by the master, as AXI4 requires, and is accepted then. Line operations
wait inside the block while the directory is cleared after reset and run once
the clear has finished. A reset in mid-traffic drops every burst in flight
without a response (see Reset under Concurrent requests).

APB
---

The ``apb_hn_*`` and ``hn_apb_*`` ports are an APB slave with 12-bit addresses
and 32-bit data, without ``PPROT`` and ``PSTRB``. Every access completes in its
first access cycle, with ``hn_apb_pslverr`` asserted when it is refused. The
registers, the refusal rules and ``hn_irq`` are given under Control
registers.

Idle latency
------------

The idle latency is counted from the cycle in which a request flit is valid
at ``mesh_hn_req_flit`` to the cycle in which the first resulting snoop flit
or ARVALID is presented. On an idle slice it is eight cycles, which is the
limit.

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

The set of a line is line address bits [14:4], physical address bits [20:10].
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
