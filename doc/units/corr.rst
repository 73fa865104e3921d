Correction and check
====================

File: ``rtl/codec/idn_corr.sv``.

Function
--------

``idn_corr`` applies the Chien positions of a decoded sector to its buffer slot, checks the
CRC-32 of data and metadata after correction, and produces the sector's ``codec_rsp_t``.
Inputs:

* the job record of each decode context, written by the codec top at allocation
  (``job_valid_i``, ``job_ctx_i``, ``job_i``): tag, slot, sector and the erased decision
  ``zero_count <= regs_i.erased_thresh``, kept in a 32-entry ``idn_ram_2p``;
* the lanes' ``lane_chk_t`` (CRC computed over the received data and metadata, the received
  CRC field with its first byte in bits 31..24), kept in a second 32-entry RAM with a
  present flag per context;
* the Chien stream ``chien_out_t``.

Bit mapping (doc/interfaces.rst): codeword bit ``i`` is byte ``i/8``, bit ``7 - i%8``; buffer
word ``i / axi_data_bits``, bit ``8 ((i/8) mod word_bytes) + 7 - i%8`` of that word. The CRC
covers ``L = 8 (sector_bytes + meta_bytes)`` message bits (8,288 datacenter, 4,192 boot);
bits ``L .. L+31`` are the stored CRC, the rest parity.

Per-sector status
-----------------

Decided at the context's done entry, first match wins:

=============== ===========================================================================
SEC_ERASED      job zero count at or below ``erased_thresh``, whatever the decode gave; no
                bit of the slot is written
SEC_UNCORR      Chien fail: solver length above t, root count different from the degree, or
                a root in the pad
SEC_CRC_ERR     decoded, but ``crc_calc ^ delta != crc_stored ^ flips`` (a miscorrection)
SEC_CLEAN       no roots (zero syndromes) and the CRC matches
SEC_CORRECTED   roots found and flipped, CRC matches after correction
=============== ===========================================================================

``corrected`` is the number of bits flipped in the buffer (roots found), 0 for ERASED. An
UNCORR sector whose failure is only known at the done entry (root count) has had its found
positions flipped already; its data is not delivered as good.

CRC update without a second pass
--------------------------------

The CRC is linear: flipping message bit ``i`` changes the CRC register by
``delta_i = x^(L-1-i+32) mod G`` (G the CRC-32 polynomial 0x04C11DB7; the initial value and
final XOR cancel). With ``u = L-1-i = 64 a + b``:

* stage 1 to 2: ``TAB[a] = x^(64 a + 32) mod G`` from a constant table of ``ceil(L/64)``
  entries (130 datacenter), shifted left by ``b`` (0..63) into a 95-bit remainder;
* stage 3: reduction of the 95 bits by a constant matrix (``x^k mod G`` for k >= 32), XOR
  into the context's ``delta``.

A corrected CRC-field bit ``L + c`` flips bit ``31 - c`` of the stored CRC (``flips``).

Merging and hazards
-------------------

An open-context table of ``chien_engines`` entries (allocated by the first position,
freed at the done entry) holds per context the pending buffer word and its flip mask, the
CRC ``delta``, the stored-CRC ``flips`` and the count. A context's positions arrive in
descending ``i``, so its pending word only moves down: each buffer word of a sector is
read, flipped and written exactly once, and two RMWs of one sector never touch the same
word. Different open contexts are different sectors in different slots. There is therefore
no read-after-write hazard on a word and no forwarding.

Pipeline
--------

::

  C0 accept, RAM reads by ctx -> C1 table + shift -> C2 reduce, table update, decision
     -> op FIFO (4) -> buffer read (at most 4 reads in flight, their data FIFO reserved)
     -> in-flight FIFO (6) -> buffer write of read data XOR mask -> response FIFO (2)

* A done entry waits in C0 until its check data is present (the lane normally sends it
  with the syndromes, long before).
* The buffer request is a register; writes have priority over reads. A sector's response
  enters the response FIFO only when the write of its last word is accepted by the buffer
  port, so the corrected data is in place before the codec reports the sector. Sectors
  without positions need no write.
* The whole C0..C2 pipeline stalls while the op FIFO is full.

Latency and throughput (core cycles)
------------------------------------

================================================= ========================================
done entry, no pending word, to ``rsp_valid_o``   6
done entry with a pending word                    6 + buffer read latency + write accept
positions                                         one per cycle
buffer port                                       2 transfers per flipped word
================================================= ========================================

At t = 40 with 20 random errors per 1 KiB sector (about 12 distinct buffer words), the
port carries about 24 transfers per sector, 70% of one port at one sector per 35 cycles;
20 errors in 20 distinct words would need 40 transfers per sector, beyond one port at that
rate. This is the unit's throughput limit.

What was run
------------

Throwaway end-to-end bench of ``idn_codec`` (not committed) with a buffer model (random
request backpressure, 3-cycle read latency): galois-encoded codewords with a CRC-32/BZIP2
field, random errors (0, 3 in parity, t/2, t, t+1); the slot after correction compared
byte for byte with the galois codeword; erased, raw and encode jobs. Boot: 12 and 40
mixed sectors, serial and overlapped, all pass. Datacenter: see the codec chapter (t = 72
with 72 errors, t = 40 with 20 errors at full rate, mixed sets). Lint in both
configurations. Not run: the committed testbench.
