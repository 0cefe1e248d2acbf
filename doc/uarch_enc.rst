Sharer encoder and directory pipeline
-------------------------------------

``lhn_sharer_enc`` is combinational. The pipeline uses two copies: one in D4
for the issued operation, fed with the hit way's corrected sharer word, and
one in D5 for the back-invalidation of a victim, fed with the victim's sharer
word registered at the end of D4. The encoder computes the next sharer word,
the snoop dispatch, the memory read dispatch and the disposition fields of
the home action tables in the protocol chapter, for pointer, counted and
unknown entries.

Entry encoding
~~~~~~~~~~~~~~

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
     - Only ``ptr[0]`` is meaningful, and only with an owner. The encoder
       writes every other pointer as zero.
   * - ``MODE_UNKNOWN``
     - Not trusted
     - Not trusted
     - Not trusted

The fifth holder of a pointer entry makes it counted. The new count is four
for a ``DST_S`` entry (five sharers) and three for a ``DST_O`` entry (the
owner and four sharers). A ReadShared of a counted entry raises the count and
saturates at 63. An Evict from a counted sharer lowers the count, and the
entry stays counted while one sharer or more remains, even when four or fewer
are left. The Evict of the last counted sharer (count zero) leaves a pointer
entry holding the owner alone, in its ``DST_O`` state, or invalidates an entry
without an owner. An Evict or WriteBack from the owner of a counted entry
changes the state to ``DST_S`` and leaves the count unchanged. A ReadUnique,
or a ReadShared of an unknown entry, writes a pointer entry in ``DST_EM`` with
the requester as its owner.

Cases outside the protocol are answered as follows. A WriteBack from a core
that is not the owner of a counted entry is pulled and changes nothing,
because the data may be the only copy. A ReadShared from the owner of a
counted entry is served as from a new reader after the owner's removal (the
entry becomes ``DST_S``, the count rises by one and memory is read), as the
pointer-mode table states for a listed requester. A counted entry in
``DST_EM`` is treated as ``DST_O``, except that a forward from it records
``GRANT_E``.

Unknown-tag sets
~~~~~~~~~~~~~~~~

A way whose tag word has an uncorrectable error is kept out of hit and victim
choice and written back unchanged. The pipeline registers in D3 whether any
way of the set has such a tag word and passes it to the encoder as
``unknown_tag``. A WriteBack that misses in such a set is answered
``ANS_WB_PULL`` with a write data buffer slot, because the line may be the one
whose tag was lost. Every other miss in such a set is served as an ordinary
miss, because unknown-tag markers and their clearing are not built.

Expected acks
~~~~~~~~~~~~~

``acks`` counts the named snoops of the pass (SnpFwdShared, SnpFwdUnique,
SnpToHome and every SnpInv) and, for a counted broadcast, the counted sharers
(``count + 1``). A counted ReadUnique from a requester that is one of the
sharers needs no correction, because that requester acks its own broadcast.
A full-ack broadcast adds nothing, and an unknown entry gets no named snoop,
so its ``acks`` is zero. Snoop issue reports the population of the mask when
it sends the broadcast, and the tracker adds it.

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

The acks are formed by one 7-bit add of the count (or the number of named
invalidations in pointer mode) and a 2-bit term.

Dispositions
~~~~~~~~~~~~

The normal disposition (``dir_trk_disp_d5``) and the back-invalidation
disposition (``dir_trk_bi_d5``) carry the fields below. They are zero for an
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
     - The tracker issues the memory read itself after every ack, every
       awaited notice and every captured line has been handed to memory. Set
       for a counted ReadUnique of a ``DST_S`` entry and for a ReadShared or
       ReadUnique of an unknown entry. ``mem_read`` is then clear, and
       ``state`` and ``comp_follows`` give the read's grant.
   * - ``owner_valid``, ``owner``
     - The owner of a counted entry that is sent a counted broadcast. Its
       notice is never absorbed by the broadcast. Zero for every other pass.
   * - ``inv_valid``, ``inv_core``
     - Bit ``i`` of ``inv_valid`` is set when the core in pointer ``i`` is
       removed by SnpInv, SnpFwdUnique or SnpToHome in this pass, and
       ``inv_core[i]`` then holds that core (otherwise zero). In counted mode
       only bit 0 (the owner) can be set. SnpFwdShared keeps the owner and
       does not set a bit.
   * - ``data_capture``, ``slot``
     - Also set for every full-ack broadcast, which can return dirty data.

A ReadShared or ReadUnique of an unknown entry has ``answer`` ``ANS_NONE``,
``state`` ``GRANT_E`` or ``GRANT_M`` and ``mem_defer`` set. A counted
ReadUnique of a ``DST_S`` entry has ``ANS_NONE``, ``GRANT_M`` and
``mem_defer``. With the requester as owner it has ``ANS_GRANT`` and
``GRANT_M``, and with another owner it has ``ANS_COMP`` and ``comp_follows``,
with SnpFwdUnique to that owner. A back-invalidation of a counted entry sends
SnpToHome to the owner, if any, with a capture slot.

Snoop dispatch
~~~~~~~~~~~~~~

In the snoop dispatch (``dir_snp_disp_d5`` and ``dir_bi_snp_d5``) ``bcast``
repeats the disposition's broadcast form, and ``inv_mask`` is zero whenever a
broadcast is sent. ``bcast_excl_valid`` and ``bcast_excl`` name the owner of a
counted entry, which the counted broadcast leaves out of the domain mask. A
full-ack broadcast excludes no core and is never combined with a named snoop.
``slot`` is the capture slot when ``data_capture`` is set.

Victim weights
~~~~~~~~~~~~~~

Victim choice takes an invalid way first, and otherwise the unlocked,
unretired way with the fewest holders, ties broken round-robin. The weight of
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

Timing
~~~~~~

D4 holds the 16-way hit select, the encoder and, in parallel, the victim's
16-way compare-and-select. The encoder's arithmetic is one 7-bit add for the
acks and a 6-bit increment and decrement of the count, with no population
count wider than the four pointers. The unknown-tag flag and the victim
weights are computed in D3. The encoder for the victim runs in D5 from
registers, and the stage timing and the idle latency of seven cycles are
unchanged.

Checks
~~~~~~

``lhn_dir_pipe_chk`` checks the following for both dispositions in D5:

* a counted disposition has ``acks`` equal to ``count + 1`` plus its named
  invalidations, names the entry's owner exactly when the entry has one, and
  names no pointer other than the owner;
* a full-ack disposition has no acks, no named core and no owner, and
  captures data;
* ``owner_valid`` is set only with a counted broadcast, ``mem_defer`` only
  with ``mem_read`` clear and never for a back-invalidation, and every bit of
  ``inv_valid`` names the core in its pointer;
* the snoop dispatch has the broadcast form of its disposition, a counted
  broadcast excludes exactly the owner and sends a named snoop only to it, a
  full-ack broadcast excludes nobody, and a broadcast has no multicast mask;
* a counted entry written to the directory holds no pointer but the owner's.
