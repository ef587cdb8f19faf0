Raw-queue RX steering
=====================

``rtl/raw`` (top module ``omr_raw_steer``). Classifies each received frame as the transport, a
drop, or firmware traffic for the raw Ethernet queues (``RAW_QUEUES``: 64, 4 in boot-25g), and
steers raw frames to a raw queue by a Toeplitz hash (``omr_toeplitz``, Microsoft RSS definition)
over the IPv4 addresses and ports through an indirection table (``RSS_ENTRIES`` entries: 128 in
both configurations, as the requirements give it). The secret key (320 bits) and the table are written from the register side
into a staging copy and take effect together at a commit, so a rewrite under traffic never
sends a frame to a wrong or torn entry. One frame per cycle, no backpressure, fixed latency.
This is the "Raw queues and hashed steering" function of :doc:`rxp`.

The unit is built and checked alone (``make lint`` and ``make elab`` take it alone on both
configurations, ``make synth`` synthesizes it); it is not yet instantiated in ``omr_top``: the
RX parser does not yet present its header records to it, the raw receive rings are not built,
and the key and table are not yet in the register map. Until then frames that are not the
transport are dropped by the RX parser with the reason of the check they fail.

Parameters
----------

==================== ================ ============ ===============================================
Parameter            enclosure-100g   boot-25g     Meaning
==================== ================ ============ ===============================================
``RAW_QUEUES``       64               4            raw queues (power of two, 2 to 256)
``RSS_ENTRIES``      128              128          indirection table entries (power of two, 4 to
                                                   128)
``MAX_MTU``          4096             1024         largest transport payload; sets the too-long
                                                   limit 78 + ``MAX_MTU`` + 4 bytes (256 to 4096)
``TAG_W``            9                6            width of the frame handle carried through
                                                   (1 to 16; the RX header slot index)
==================== ================ ============ ===============================================

Derived: ``QUEUE_W = log2(RAW_QUEUES)``, ``IDX_W = log2(RSS_ENTRIES)``, ``TBL_WORDS =
RSS_ENTRIES / 4``. ``HDR_BYTES`` = 82 is fixed: the furthest byte the unit reads is the last
destination-port byte of a tagged frame with a 60-byte IPv4 header (18 + 60 + 4). Every
parameter is checked at elaboration (undefined ``omr_param_error_raw_steer_*`` module).

Ports
-----

============================================== ==================================================
Port                                           Function
============================================== ==================================================
``clk``, ``rst``                               core_clk, synchronous active-high reset
**Configuration**
``cfg_udp_port[15:0]``                         the transport's UDP destination port (register
                                               ``UDP_PORT``), a quasi-static level
**Frame header records** (no backpressure)
``s_hdr_valid``                                one frame's record this cycle (any cycle, back to
                                               back)
``s_hdr_data[8*HDR_BYTES-1:0]``                the frame's first 82 bytes: byte ``k`` of the
                                               frame (byte 0 = first byte of the destination
                                               MAC) in bits ``[8k+7:8k]``, as on the stream.
                                               Bytes at or past ``s_hdr_len`` are ignored
                                               (any value)
``s_hdr_len[15:0]``                            frame length in bytes as received on the stream
                                               (FCS already stripped by the MAC; CRC-32 trailer
                                               of a transport frame included)
``s_hdr_err``                                  the frame had the ``tuser`` error flag on a beat
``s_hdr_tag[TAG_W-1:0]``                       frame handle, returned unchanged
**Steering result** (no backpressure)
``m_steer_valid``                              the result of the record presented ``LATENCY``
                                               cycles earlier
``m_steer_tag[TAG_W-1:0]``                     that record's ``s_hdr_tag``
``m_steer_class[2:0]``                         frame class (table below)
``m_steer_raw``                                1 for the raw classes (2 to 5): the frame goes
                                               to raw queue ``m_steer_queue``
``m_steer_queue[QUEUE_W-1:0]``                 raw queue; 0 for classes 0, 1 and 2
``m_steer_hash[31:0]``                         Toeplitz hash; 0 for classes 0, 1 and 2
**Register-side write port**
``s_reg_wr_valid``, ``s_reg_wr_ready``         write (valid/ready; valid, address and data held
                                               until ready)
``s_reg_wr_addr[5:0]``                         word address (map below)
``s_reg_wr_data[31:0]``                        word
**Register-side read port** (no backpressure)
``s_reg_rd_valid``                             read this cycle
``s_reg_rd_addr[5:0]``                         word address (map below)
``m_reg_rd_valid``                             read data, one cycle after ``s_reg_rd_valid``
``m_reg_rd_data[31:0]``                        word read; held until the next read
============================================== ==================================================

``LATENCY`` = 5: ``m_steer_valid`` is high exactly 5 cycles after each cycle with
``s_hdr_valid`` high, and low otherwise; results leave in record order. ``m_steer_*`` other than
``m_steer_valid`` are meaningful only with it. Nothing stalls: a record every cycle gives a
result every cycle.

Classification
--------------

All fields are big-endian on the wire. Let ``L`` = ``s_hdr_len`` and ``B[k]`` = byte ``k``. The
conditions are evaluated in this order:

1. **Drop** (class 1): ``s_hdr_err`` is 1, or ``L`` > 78 + ``MAX_MTU`` + 4. Such a frame is
   dropped by the RX parser with reason ``MAC_ERR`` or ``TOO_LONG`` (:doc:`../transport`,
   checks 1 and 2); it is not a raw frame, whatever its content.
2. **Tag**: the frame is tagged when ``L`` >= 14 and ``B[12..13]`` = 0x8100; then ``o`` = 4,
   else ``o`` = 0. Only one 802.1Q tag is recognized (0x88A8 or a second tag is simply another
   EtherType).
3. **IPv4**: the frame is IPv4 when all of: ``L`` >= 14 + ``o``; ``B[12+o..13+o]`` = 0x0800;
   ``L`` >= 34 + ``o``; the version (high nibble of ``B[14+o]``) is 4; the IHL (low nibble of
   ``B[14+o]``) is at least 5; ``L`` >= 14 + ``o`` + 4 x IHL. Otherwise the frame is **not
   IPv4** (class 2, "L2"): raw queue 0, hash 0. This includes frames with EtherType 0x0800 whose
   IPv4 header is malformed or cut short.
4. For an IPv4 frame: protocol ``P`` = ``B[23+o]``; the fragment field is
   ``B[20+o..21+o]``: MF = bit 13, fragment offset = bits 12:0. The layer-4 offset is
   ``p`` = 14 + ``o`` + 4 x IHL. The **ports are present** when fragment offset = 0, MF = 0,
   ``P`` is 6 (TCP) or 17 (UDP), and ``L`` >= ``p`` + 4; then the source port is
   ``B[p..p+1]`` and the destination port ``B[p+2..p+3]``.
5. **Transport** (class 0): IPv4, ``P`` = 17, fragment offset 0 (MF any), ``L`` >= ``p`` + 4,
   and the destination port ``B[p+2..p+3]`` = ``cfg_udp_port``. It is not a raw frame; the
   RX parser's transport checks judge it (a first fragment or a frame with options is dropped
   there as ``IP_HDR``).
6. Otherwise the IPv4 frame is raw: class 4 (IPv4 TCP) or 5 (IPv4 UDP) when the ports are
   present and ``P`` is 6 or 17, else class 3 (IPv4 without ports: another protocol, any
   fragment, or a frame cut inside the ports).

The IPv4 total length, header checksum, TTL and every other field are not looked at; Ethernet
padding is allowed.

====== ============== ======= ====================================================================
Class  Name           Raw     Hash input (96 bits, first bit = bit 95)
====== ============== ======= ====================================================================
0      TRANSPORT      no      none (hash 0, queue 0)
1      DROP           no      none (hash 0, queue 0)
2      L2             yes     none: raw queue 0, hash 0 (not IPv4)
3      IPV4           yes     source address, destination address, 32 zero bits
4      IPV4_TCP       yes     source address, destination address, source port, destination port
5      IPV4_UDP       yes     source address, destination address, source port, destination port
====== ============== ======= ====================================================================

Codes 6 and 7 are not used. The source address is ``B[26+o..29+o]``, the destination address
``B[30+o..33+o]``. The hash input is the RSS order: source address in bits 95:64 (its first
byte in 95:88), destination address in 63:32, source port in 31:16, destination port in 15:0.
Zero bits do not change a Toeplitz hash, so class 3's hash equals the RSS IPv4 2-tuple hash
(64 input bits) and classes 4 and 5 give the RSS IPv4 4-tuple hash (the same definition serves
TCP and UDP).

Hash and queue
--------------

Hash: the Toeplitz hash of the Microsoft RSS definition: for every set input bit ``i`` (``i`` =
0 being the most significant bit of the first byte), the 32 key bits starting at key bit ``i``
(key bit 0 = most significant bit of key byte 0) are XORed into the result, the first of them
being ``m_steer_hash[31]``. Key bytes 0 to 39 are the 40-byte RSS key as usually written
(bytes 16 to 39 reach only inputs longer than 96 bits; they are stored and read back, and the
hash uses key bits 0 to 126).

Queue (classes 3 to 5): ``m_steer_queue`` = table entry number ``m_steer_hash[IDX_W-1:0]`` (the
low bits of the hash, as in RSS). For classes 0 to 2, the queue and the hash are 0.

Register-side port
------------------

Word addresses (``s_reg_wr_addr``, ``s_reg_rd_addr``):

============ ===================================================================================
Address      Word
============ ===================================================================================
0 to 9       staging key word ``w``: key bytes 4w to 4w + 3, byte 4w in bits 31:24
10 to 15     reserved: writes ignored, reads 0
16           write: **commit** (data ignored). Read: bit 0 = a commit is in progress
             (``s_reg_wr_ready`` low), other bits 0
17 to 31     reserved: writes ignored, reads 0
32 + j       staging table word ``j`` (``j`` < ``TBL_WORDS``): entries 4j to 4j + 3, entry 4j + i
             in bits 8i + ``QUEUE_W`` - 1 to 8i; the other bits are ignored on write and read 0
             (addresses from 32 + ``TBL_WORDS`` to 63: writes ignored, reads 0)
============ ===================================================================================

Reads return the staging copy (what was last written, committed or not), one cycle after
``s_reg_rd_valid``. A read and an accepted write of the same word in one cycle return the old
word.

Update rule (torn-free). Frames are steered by the **active** key and table; writes change only
the **staging** copy. A commit accepted in cycle ``t`` makes the staging key and table, as they
are in cycle ``t`` (after the writes accepted before ``t``), active together:

- every record presented (``s_hdr_valid``) in cycle ``t`` or earlier is steered entirely with
  the old active key and table;
- every record presented in cycle ``t`` + 1 or later is steered entirely with the new ones.

No frame is hashed under one key and looked up in the other table, or under a key or table of
which only some words were written. The unit holds ``s_reg_wr_ready`` low in the
``COMMIT_BUSY`` = 4 cycles after an accepted commit (cycles ``t`` + 1 to ``t`` + 4) while it
copies the key and then the table into their pipeline stages; a write or commit presented then
waits. ``s_reg_wr_ready`` is also low while ``rst`` is high, and high in every other cycle.

Reset: the staging and active keys are 0 (every hash is 0), and entry ``e`` of both tables is
``e`` mod ``RAW_QUEUES``; so until firmware writes a key and commits, every raw frame goes to
queue 0. Firmware programs the key words and the table words and then commits; rewriting only
the table (for example to move load between queues) and committing is allowed at any time under
traffic.

Pipeline
--------

============ ===================================================================================
Stage        Work
============ ===================================================================================
P1           from the record: tag offset, EtherType, IPv4 version and IHL, the length
             conditions (``L`` against the fixed bounds and against ``p`` + 4 for each IHL), the
             addresses, and the ports at the IHL's offset (a 12-way select of 32 bits)
P2           class, raw flag and the 96-bit hash input (zero for classes 0 to 2)
H1, H2       ``omr_toeplitz`` (``IN_W`` 96, ``KEY_W`` 320) under the active key
T            table read: ``RSS_ENTRIES``-way select of the active table by the hash's low bits,
             registered to the outputs
============ ===================================================================================

The record enters P1 in the cycle after ``s_hdr_valid``; the key is applied in the cycle the
record is in P2 (2 cycles after presentation) and the table in the cycle it leaves H2 (4 cycles
after). The commit is delayed accordingly: the active key is loaded from staging at the end of
cycle ``t`` + 2 and the active table at the end of cycle ``t`` + 4, which gives the rule above;
the staging copy cannot change in between because writes wait.

Storage
-------

Flops: staging and active key (2 x 320 bits), staging and active table (2 x ``RSS_ENTRIES`` x
``QUEUE_W`` bits: 2 x 768 at enclosure-100g, 2 x 256 at boot-25g), the pipeline registers. Each
array is below the RAM policy's 1 Kbit, so none is in a macro; the table is a flop array
because its read (stage T) must have no RAM latency in the commit rule.

Checks
------

A bound checker (``dv/assertions/omr_raw_steer_chk.sv``) checks: the write port's valid,
address and data held until ready; ``m_steer_valid`` exactly ``LATENCY`` cycles after each
``s_hdr_valid``; ``m_steer_raw`` equal to (class 2 to 5); queue and hash 0 for classes 0 to 2;
class below 6; ``s_reg_wr_ready`` low for exactly ``COMMIT_BUSY`` cycles after a commit.

Test
----

``dv/tests/unit/raw_steer`` (written from this document, independently of the RTL):
its own Toeplitz hash from the Microsoft RSS definition checked against the published RSS
verification vectors, random frames of every class (tagged and untagged, IPv4 options, TCP, UDP
on and off the transport port, fragments, other protocols, non-IP, short, MAC error, too long),
and table and key rewrites with commits under back-to-back traffic, every result checked
against a model of this document.

What was run
------------

- ``verilator --lint-only -Wall`` and slang with ``-Werror`` on ``omr_raw_steer`` alone with the
  parameters of each configuration (``LINT_UNITS`` of the ``Makefile``, run by ``make lint``):
  clean. Yosys ``read_slang`` elaboration of the unit alone on both (as ``make elab`` does):
  no latch, loop, undriven or multiply driven net. Verible's format check: clean.
- ``make synth SYN_UNITS=raw``: figures in :doc:`../synthesis` (boot-25g 14,770 cells with its 128-entry table,
  enclosure-100g 20,449 cells, no negative slack on either).
- A smoke simulation outside the repository (Verilator, checker bound, a few
  directed records including the RSS verification vector for 66.9.149.187:2794 to
  161.142.100.80:1766 and a commit under back-to-back records) agreed with this document. It is
  not the unit test; the unit testbench above is written separately from this document.
