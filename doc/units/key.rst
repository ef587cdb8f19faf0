Key and translation unit
========================

``rtl/key`` (top module ``omr_key_unit``). Checks a DMA access against the key table in DRAM
(protection domain, bounds, access rights) and translates its address to a DRAM address,
through a key cache (``KEY_ENTRIES``, 4-way) over the key table and a page cache
(``PAGE_ENTRIES``, 4-way) over the page tables (4 KB pages). Misses are served by up to
``WALKS`` table reads in flight through the unit's own DMA read client; a miss parks only its
own lookup, and lookups that hit pass it, so responses leave out of request order (the tag tells
them apart). One lookup is accepted per cycle. Uses ``omr_ram_1r1w``, ``omr_fifo_sync`` and
``omr_prio_enc``. Entry formats: :doc:`../data_structures`, "Key table entry" and "Page table
entry".

The unit is built and checked alone (``make lint`` and ``make elab`` take it alone on both
configurations, ``make synth`` synthesizes it); it is not yet instantiated in ``omr_top`` (no
caller looks a key up yet, and its registers are not yet in the register file: see
"Registers").

Parameters
----------

==================== ================ ============ ===============================================
Parameter            enclosure-100g   boot-25g     Meaning
==================== ================ ============ ===============================================
``DATA_W``           512              128          DMA data width (128 to 1024, power of two)
``KEY_ENTRIES``      128              16           key cache entries (power of two, >= 8)
``PAGE_ENTRIES``     256              32           page cache entries (power of two, >= 8)
``WALKS``            4                4            table reads in flight (2 to 4, power of
                                                   two; see "Landing")
``REQ_SLOTS``        16               16           lookups inside the unit at a time (8 to 64,
                                                   power of two): pipeline, parked and response
                                                   FIFO together
==================== ================ ============ ===============================================

Both caches are 4-way set-associative: ``KEY_SETS = KEY_ENTRIES / 4`` and
``PAGE_SETS = PAGE_ENTRIES / 4`` sets. Every parameter is checked at elaboration (undefined
``omr_param_error_*`` module).

Ports
-----

========================================== ======================================================
Port                                       Function
========================================== ======================================================
``clk``, ``rst``                           core_clk, synchronous active-high reset
``s_req_valid``, ``s_req_ready``           lookup request (valid/ready)
``s_req_key[31:0]``                        key (local key of an SGE, or remote key of a request)
``s_req_pd[15:0]``                         protection domain of the QP (context words 3 and 5)
``s_req_acc[1:0]``                         access kind (``OMR_ACC_*``): 0 local write, 1 remote
                                           read, 2 remote write, 3 local read
``s_req_va[63:0]``                         address of the first byte, in the region's address space
``s_req_len[31:0]``                        bytes, 0 to 2^32 - 1
``s_req_tag[7:0]``                         caller's tag, returned with the response
``m_rsp_valid``, ``m_rsp_ready``           lookup response (valid/ready), one per request
``m_rsp_tag[7:0]``                         the request's tag
``m_rsp_code[3:0]``                        0 granted, else the violation code (below)
``m_rsp_addr[47:0]``                       DRAM address of byte ``va`` (0 when ``code`` is not 0)
``m_rsp_xlen[31:0]``                       bytes from ``va`` that ``addr`` translates (0 when
                                           ``code`` is not 0)
``s_inv_valid``, ``s_inv_ready``           invalidation command (valid/ready)
``s_inv_op[1:0]``                          0 one key, 1 all keys, 2 all pages, 3 all keys and pages
``s_inv_index[23:0]``                      key index (``key[31:8]``) for op 0
``inv_busy``                               an accepted invalidation has not yet taken effect
``m_rd_req_valid``, ``m_rd_req_ready``     DMA read client requests, the form of every read client
``m_rd_req_addr[47:0]``                    (Architecture, "DMA read client"): entry address
``m_rd_req_len[12:0]``                     32 (key entry) or 8 (page table entry)
``m_rd_req_tag[7:0]``                      walk slot (0 to ``WALKS`` - 1)
``s_rd_data_valid``, ``s_rd_data_ready``   DMA read data, packed, in request order
``s_rd_data_data[DATA_W-1:0]``,
``s_rd_data_last``, ``s_rd_data_tag``,
``s_rd_data_err``
``cfg_key_en``                             1: check and translate; 0: pass-through (below)
``cfg_key_base[47:0]``                     key table base (bits 4:0 taken as zero)
``cfg_key_log[4:0]``                       the key table holds ``2^cfg_key_log`` entries (values
                                           above 24 taken as 24)
``evt[7:0]``                               counter events (below)
========================================== ======================================================

``s_req_ready`` is a function of registers only (no path from ``s_req_valid``); it is low
during reset, while ``REQ_SLOTS`` lookups are inside the unit, in a cycle in which a parked
lookup re-enters the pipeline, and from the acceptance of an invalidation until it has taken
effect. ``s_rd_data_ready`` is always high outside reset. ``s_inv_ready`` is high when no
invalidation is pending. The ``cfg_`` inputs change only while the unit is idle (no lookup
inside, no invalidation pending).

Lookup
------

Notation, in unbounded integers: ``V = va``, ``N = len``, ``I = key[31:8]`` (key index),
``T = key[7:0]`` (key variant); from the key table entry of index ``I``: ``valid``, ``rights``,
``paged``, ``tag``, ``pd``, ``S = start``, ``L = length``, ``B = base``. The entry is read at
``(cfg_key_base + 32 * I) mod 2^48``.

Checks, in this order; the first that fails gives the response's code, and the lookup ends
there (no page table entry is read after a failed check):

==== ============= ==============================================================================
Code Name          Failing condition
==== ============= ==============================================================================
1    ``RANGE``     ``I >= 2^cfg_key_log`` (no table read)
8    ``KEY_ERR``   the read of the key table entry returned SLVERR or DECERR
2    ``INVALID``   entry ``valid`` is 0
3    ``TAG``       entry ``tag`` differs from ``T``
4    ``PD``        entry ``pd`` differs from ``s_req_pd``
5    ``RIGHTS``    entry ``rights`` bit ``acc`` is 0
6    ``BOUNDS``    not (``S <= V`` and ``V + N <= S + L`` and ``V + N <= 2^64``)
9    ``PTE_ERR``   paged only: the read of the page table entry returned SLVERR or DECERR
7    ``PAGE``      paged only: the page table entry's ``valid`` is 0
==== ============= ==============================================================================

The bounds check covers the whole access, ``N`` bytes from ``V``, with no wrap: an access that
would pass the end of the 64-bit address space fails, whatever the entry says. ``N = 0``
passes when ``S <= V <= S + L``.

Translation of a granted lookup (code 0):

- Unpaged entry: ``addr = (B + (V - S)) mod 2^48``, ``xlen = N``. Firmware keeps
  ``B + L <= 2^48`` for an unpaged region (the unit does not check it).
- Paged entry: the page table entry is read at
  ``(B' + 8 * (floor(V / 4096) - floor(S / 4096))) mod 2^48``, ``B'`` = ``B`` with bits 2:0
  zero (the first entry maps the page that holds ``S``); ``addr = P * 4096 + (V mod 4096)``
  where ``P * 4096`` is the entry's page address (bits 47:12), and
  ``xlen = min(N, 4096 - (V mod 4096))``: one lookup translates up to the end of ``V``'s page.
  A caller with ``xlen < N`` looks up ``V + xlen`` for the remaining ``N - xlen`` bytes (the
  bounds of the rest were already checked).

A DMA request made from a response stays inside ``[addr, addr + xlen)``; the DMA engine's
burst split keeps every burst inside a 4 KB page, so no burst crosses a page.

Pass-through (``cfg_key_en`` 0): every lookup answers code 0, ``addr = V mod 2^48``,
``xlen = N``, with the same latency as a hit; no table is read, no event pulses and the
caches are not changed.

Violation codes and callers
---------------------------

Codes 1 to 7 are protection violations, codes 8 and 9 AXI errors on a table read. The
callers (not yet wired) answer them as :doc:`../transport` requires: a remote access
(``acc`` 1 or 2) with NAK remote access error (0x62) for codes 1 to 7 and NAK remote
operational error (0x63) for 8 and 9, placing nothing; a local access (``acc`` 0 or 3)
completes the WQE with an error CQE, status 2 (local protection error) for codes 1 to 7 and
8 (local DMA error) for 8 and 9, and the QP moves to the error state.

Pipeline
--------

::

   s_req --+                                          park (request slot state) <--+----------+
           v                                                                       |          |
   replay -> A -> B: key tag RAMs out, tag compare, -> C: checks on the entry; key miss -+    |
   (record        entry RAM read; va + len             parks or starts a walk            |    |
   RAM read)                                        -> D: code; page tag RAM read           |    |
                                                    -> E: page tag compare, entry RAM read; -+----+
                                                          page miss parks
                                                    -> F: response (page address from the
                                                          entry RAM) -> response FIFO -> m_rsp

- **A**: the request register, loaded from ``s_req`` or from a parked lookup's record (read
  from the record RAM in the cycle before). The key cache's tag RAMs (one per way) are read at
  set ``I mod KEY_SETS``; the set's valid bits are read from flops in the same cycle.
- **B**: per way, the stored tag (``I / KEY_SETS``) is compared with the request's, and the
  entry RAM is read at the hit way (a lookup replayed after its key walk hits the way its
  walk filled, or takes the walk slot's error and ``valid`` flags when the walk cached
  nothing); ``V + N`` is computed beside it.
- **C**: on the entry RAM's output, ``RANGE``, the entry checks and the bounds compare (``V >= S``, ``V + N <= S + L``
  and the carry of ``V + N``), each one compare of at most 65 bits; the page table entry
  address and the unpaged address (one 48-bit add each, from a base the fill stored
  pre-subtracted). A key miss parks here.
- **D**: the code from the check results (the order above); a granted paged lookup reads the
  page cache's tag RAMs at set ``(pte_addr / 8) mod PAGE_SETS``.
- **E**: page tag compare (``pte_addr / (8 * PAGE_SETS)``) and the entry RAM read at the hit
  way (a lookup replayed after its page walk hits the way its walk filled, or takes the walk
  slot's flags), page valid check. A page miss parks here.
- **F**: the response register, its paged address composed from the page entry RAM's output,
  pushed into the response FIFO.

Cache storage: each cache keeps its tags in one RAM per way (``SETS`` words), its entries in
one RAM of ``ENTRIES`` words at ``{set, way}`` (key entries of 206 bits: the pre-subtracted
base, ``S + L``, ``S``, protection domain, variant, paged, rights; page entries of 36 bits:
the page address), and the valid bits and replacement pointers in flops. Entry RAMs and the
record RAM of more than 1,024 bits are RAM macros (the RAM policy of about 1 Kbit), and so are
tag RAMs of more than 256 bits (at boot-25g the page tag RAMs, 8 x 42 bits: this keeps the
unit within the 40,000 cells of a layout run, :doc:`../synthesis`). A fill writes the tag, the entry
and the valid bit in one cycle; a lookup whose tag compare falls in the cycle after a fill
and finds the filled way's old tag (an entry just evicted) is taken as a miss, since its entry
read comes after the fill's write.

Latency: a lookup accepted in cycle ``t`` that hits (or needs no page table entry, or fails a
check before it) has ``m_rsp_valid`` in cycle ``t + 7`` when the response FIFO is empty, and
the unit takes one lookup per cycle. A miss adds one DMA read latency per walk and a few cycles
(landing 2, replay selection and record read 2, and the stages from A to the miss stage that
the replay passes again).

Request slots. A lookup takes a free request slot at acceptance (lowest free index) and keeps it
until its response leaves the response FIFO; its request fields are written into the record
RAM (``REQ_SLOTS`` x 154 bits) at the slot. The response FIFO holds ``REQ_SLOTS`` entries, so
every accepted lookup finds room there and the pipeline never stalls.

Misses and walks
----------------

A walk slot (``WALKS`` of them) is one table read in flight: its kind (key or page), the
entry's identity (key index, or page table entry address bits 47:3), and, once landed, the
cache way it filled (if any), its error flag and the entry's ``valid`` bit. The entry itself
is kept only in the cache. A lookup that misses at C (key) or E (page):

1. if a walk slot of the same kind and identity is busy, parks on it (a merge: no second read);
   if that walk has already landed, the lookup is ready to replay at once;
2. else, if a walk slot is free, takes it (the lowest free index; a page miss at E takes its slot
   before a key miss at C in the same cycle), the read is issued (``m_rd_req``, tag = walk
   slot, lowest pending slot first) and the lookup parks on it;
3. else parks waiting for a walk slot; it is ready to replay whenever some walk slot is free,
   and then looks both caches up again from the start.

A parked lookup holds no pipeline stage. Ready lookups re-enter at A, the lowest request slot
first, ahead of new requests. A lookup replayed after its walk reads the cache again (after a
page walk, at the walk's page table entry address, without repeating the key checks it passed)
and hits the way its walk filled, which stays pinned until the walk slot is freed, so it never
misses again on the entry it waited for; when the walk cached nothing (read error, or
``valid`` 0) it takes the walk slot's flags, which give code ``KEY_ERR``, ``INVALID``,
``PTE_ERR`` or ``PAGE``. After a key walk it goes on to the page cache like a new lookup.

Landing: the read data (one beat for 32 bytes at ``DATA_W`` 512, two at 128; one beat for a
page table entry) is gathered in request order (the tag names the walk slot); in the cycle of
the last beat the fill fields are computed (region end ``S + L``, the pre-subtracted base) and
registered; in the next cycle the entry is written into the cache unless the read had an error
or the entry's ``valid`` bit is 0, and the walk slot records the way, the error and the
``valid`` bit; it is landed from the cycle after. Victim: the lowest-index invalid way of the
set, else the first way that is not pinned, from the way named by the set's replacement
pointer on; the pointer then names the way after the victim (modulo 4). A way is pinned while
the walk that filled it is busy. When a walk fills, at most ``WALKS - 1`` other walks are
landed, so with ``WALKS`` at most 4 at most three ways of a set are pinned and a victim always
exists (hence the parameter's limit). Entries read with an error or with ``valid`` 0 are not
cached (a later lookup reads them again), so registering a key or a page needs no
invalidation.

A walk slot is freed when its walk has landed and no parked lookup or replay in flight refers to
it (a replay refers to its walk slot from its selection until it has read the cache: stage B
after a key walk, stage E after a page walk). Since every lookup that read the cache before the
fill reaches its miss stage before the last waiting lookup's replay has read the cache, such a
lookup merges onto the still busy slot: one entry is never cached twice, and no set holds two
ways with one tag.

Reset clears every cache valid bit, replacement pointer, request slot and walk slot (no
initialization walk); a walk's data still arriving after a reset of the unit alone is the DMA
engine's to drop (both are reset together in the block).

Invalidation
------------

Firmware changes a table entry in DRAM, then sends an invalidation: op 0 drops the key cache
entry of index ``s_inv_index`` (if cached), op 1 every key cache entry, op 2 every page cache
entry, op 3 both. From its acceptance no new lookup is accepted; when no lookup is inside the
pipeline, none is parked and no walk slot is busy (responses may wait in the response FIFO), it
takes effect (op 0 through the pipeline, A to C: 3 cycles; ops 1 to 3 in one cycle) and
``inv_busy`` falls; lookups accepted from then on see only entries read after the invalidation.
Lookups accepted before it may use the old entries. Required of firmware: after deregistering
or changing a valid key entry, op 0 or 1; after removing or changing a valid page table entry,
op 2 (the page cache is tagged by the page table entry's address, not by key).

Registers
---------

Specified here and not yet built: the register file does not carry them, and the unit's
``cfg_`` and ``s_inv`` ports are not connected. Offsets are assigned when they are added to the
register map (:doc:`../registers`).

================ ======================================================================
Register         Fields
================ ======================================================================
``KEY_BASE_LO``  [31:5] key table base bits 31:5 (``cfg_key_base``)
``KEY_BASE_HI``  [15:0] key table base bits 47:32
``KEY_CFG``      [0] enable (``cfg_key_en``, reset 0), [12:8] log_size (``cfg_key_log``)
``KEY_INV``      write: [23:0] index, [25:24] op; one ``s_inv`` command per write
``KEY_STATUS``   [0] inv_busy (read-only)
================ ======================================================================

Counter events
--------------

``evt[n]`` is event index ``120 + n`` (``OMR_EVT_KEY_LSB``) when wired. A pass is one trip of
a lookup through the pipeline (a replay is a new pass), so the hit and miss counts depend on
timing (merges, walk-slot waits); each response counts once in events 6 and 7.

=== ===========================================================================
Bit Event
=== ===========================================================================
0   key cache hit (a pass at C that read the key cache and found its index)
1   key cache miss (a pass at C that read the key cache and did not)
2   page cache hit (a pass at E that read the page cache and found its entry)
3   page cache miss
4   key table read issued (``m_rd_req`` handshake of a key walk)
5   page table read issued
6   response with a protection violation (code 1 to 7)
7   response with a table read error (code 8 or 9)
=== ===========================================================================

Passes of replays after their walk and of ``RANGE`` lookups count in neither 0 nor 1;
in pass-through mode no event pulses.

Checks
------

``dv/assertions/omr_key_unit_chk.sv`` (bound): handshake rules on every stream; table reads
of 32 bytes at 32-byte aligned addresses or 8 bytes at 8-byte aligned addresses, tagged with a
busy walk slot, and table data only for a busy walk slot; at most ``WALKS`` reads in flight;
one response per accepted lookup, matched by tag in any order; no lookup accepted while
``inv_busy``; at most one way hit per key or page cache lookup (an entry is never cached
twice); a lookup replayed after a walk that cached its entry hits it (pinned way); room in
the response FIFO for every push; a request slot allocated only when one is free and released
only when in use.

Tests: ``unit/key_unit`` checks every response and table read against a model of this
document (misses, merges, evictions, four walks in flight, every code, invalidation);
``unit/key_rate`` checks one lookup per cycle and the latency of 7 cycles in pass-through mode
and on hits of an unpaged and a paged key, with the bound checker.

Decisions and limits
--------------------

- Responses leave out of request order; a caller that needs order keeps it with its tags.
- A lookup waiting for a walk slot is retried whenever one is free and may lose the slot to a
  newer miss again; its wait is not bounded by the unit (only by the traffic).
- An invalidation waits for the unit to drain (one walk latency at most under full load) and
  holds new lookups meanwhile.
- The debug window read of key entries is not built.
