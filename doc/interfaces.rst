Interfaces and shared definitions
=================================

This chapter is the contract between the units of Idaho-NFC. The configuration struct is
``idn_cfg_pkg::idn_cfg_t``; the fixed encodings are in ``idn_enc_pkg``; every inter-unit
struct is built from one configuration by the macro ``IDN_TYPEDEF_ALL(CFG)`` of
``rtl/include/idn_typedef.svh``. A unit's port list below is the port list of its RTL, in
order, with the same names.

Conventions
-----------

* Clocks ``clk_i`` (core, 400 MHz) and ``hclk_i`` (host AXI and APB, 500 MHz). Resets
  ``rst_ni`` and ``hrst_ni`` are active low, asserted asynchronously, released
  synchronously to their clock (the reset synchronizers of ``rtl/common`` do this at the top).
* Handshakes are valid/ready: a transfer happens on a rising edge with both high; valid
  never depends on ready; once valid is high, the payload is stable and valid stays high
  until the transfer. A port named ``*_valid_o`` without a ready is a one-cycle event the
  receiver always accepts.
* Every module takes ``parameter idn_cfg_pkg::idn_cfg_t CFG`` and its struct types as type
  parameters defaulting to ``logic``; it checks ``idn_cfg_pkg::cfg_valid(CFG)`` and that each
  type parameter was overridden (``$bits(t) > 1``) at elaboration.
* Port suffixes ``_i``, ``_o``, ``_ni``; arrays of per-channel or per-port signals are unpacked
  arrays ``[N]``.

Bit and byte order
------------------

* A sector codeword is the byte string ``data | metadata | CRC | parity``: ``sector_bytes``
  data bytes, ``meta_bytes`` (12) metadata bytes, 4 CRC bytes (most significant first) and
  ``ceil(P(t)/8)`` parity bytes. ``P(t)`` is the sum of the degrees of the distinct minimal
  polynomials M1, M3, ..., M(2t-1): 14 t in GF(2^14) for t up to 64 and 14 t - 7 from 65
  (alpha^129 lies in a subfield, its minimal polynomial has degree 7); 13 t in GF(2^13).
  At t = 40 datacenter: 560 parity bits, 70 bytes; at t = 72: 1,001 bits, 126 bytes with 7
  pad bits.
* Bits are sent byte 0 first, each byte bit 7 first. Codeword bit index ``i`` (0 first) is
  byte ``i/8``, bit ``7 - i%8``, and the coefficient of degree ``n - 1 - i`` of the codeword
  polynomial, ``n = msg_bits + P(t)`` (the shortened length). Message bits
  ``msg_bits = 8 (sector_bytes + meta_bytes + 4)``: 8,320 datacenter, 4,224 boot, both whole
  lane words, so the parity starts on a lane-word boundary.
* Pad bits of the last parity byte are written as zero and ignored on read.
* Words (buffer words, lane words, AXI data) are little-endian: byte ``k`` of a word sits in
  bits ``[8k+7:8k]``. Within a lane word the bit order is therefore: byte 0 bit 7 first.
* The four DQ beats of a core cycle carry consecutive bytes, beat 0 first.
* The CRC is CRC-32 with polynomial 0x04C11DB7, not reflected, initial value 0xFFFFFFFF,
  final XOR 0xFFFFFFFF (the CRC-32/BZIP2 parameters; check value of "123456789" is
  0xFC891918), over data and metadata bytes in order.
* Decoder padding: the syndrome lanes consume whole lane words. The codeword is decoded as
  ``r(x) x^z`` with ``z = W ceil(n / W) - n`` (W = lane_bits): the bits past the codeword in
  the final word are forced to zero by the lane controller. The Chien search evaluates
  degrees ``j = 0 .. N-1`` with ``N = n + z``; a root at ``j < z`` is a decoding failure; a root
  at ``j`` is the error at codeword bit index ``i = N - 1 - j``.

Sector layout, buffer and flash
-------------------------------

* A buffer slot is ``slot_bytes`` = the largest codeword rounded up to 64 bytes: 1,216
  bytes (19 words of 64 bytes) datacenter, 576 bytes (72 words of 8 bytes) boot. The
  buffer word is ``axi_data_bits`` wide. A raw sector is held in host memory in a slot of
  ``slot_bytes`` too.
* Pages are packed on flash. A flash page of one plane is ``CFG.page_bytes`` bytes
  including spare (18,688 datacenter, 2,176 boot; ``idn_cfg_pkg::flash_page_bytes``).
  Sector ``s`` of a page sits at column ``s * sector_pitch(t)``, where t is the command's
  (the descriptor's t for a raw command, t_max's pitch above t_max) and
  ``sector_pitch(t)`` is ``codeword_bytes(t)`` rounded up to ``pack_bytes`` (8 datacenter,
  4 boot): at t = 40 datacenter 1,112 bytes, at t = 72 1,168; at t = 8 boot 544. Every
  data transfer of a sector moves its pitch: an ECC transfer its codeword and then the
  pad (at most ``pack_bytes - 1`` bytes, sent FFh unscrambled, ignored on read); a raw
  transfer the pitch's bytes, unscrambled and uncoded, from or to the start of the slot.
  Contiguous sectors of the mask follow each other in one data phase; a gap in the mask
  (or a split of the data phase) costs a change column. The sequencer's encoder takes the
  column ``s * sector_pitch(t)`` from a constant table indexed by t and s (no multiplier).
  On read, the codec closes a decode sector at the lane word that holds its codeword's
  last byte (datacenter: the pitch's last byte; boot: up to 2 pad bytes follow, dropped by
  the codec); the pad bytes land in the slot past the codeword and are not counted in the
  zero count.
* The buffer has ``buf_sectors`` slots grouped in frames of ``page_sectors`` slots. The frame
  is the unit of allocation: a page is reserved whole before any data transfer.
  Slot number = ``{frame, sector}``. Two-plane operations hold two frames.
* Metadata written by a program (12 bytes): bytes 0-3 the descriptor's user metadata word
  (little-endian), byte 4 the die, byte 5 the sector index, bytes 6-7 the block, bytes 8-9
  the page (little-endian), bytes 10-11 zero. Built by the front end into
  ``codec_job_t.meta`` with byte k in bits ``[8k+7:8k]``.
* The scrambler runs on every codeword byte of an ECC transfer (``CTRL.SCRAMBLE`` set). Its
  seed is the page's, ``idn_enc_pkg::scramble_seed({block, page}, 0, key)``: with ``row`` =
  ``{block, page}`` (24 bits, page in the low ``page_bits``), the sector argument 0 and
  ``key`` = ``REG_SCRAMBLE_KEY`` (reset 5A5Ah), the seed is
  ``row[15:0] ^ {4'h0, row[23:16], 4'h0} ^ key``, or 1 when that is 0, the same for every
  sector of the page (the function's form is ``row[15:0] ^ {sector, row[23:16], 4'h0} ^
  key``; the sequencer always passes sector 0). The LFSR is the 16-bit Fibonacci LFSR
  x^16 + x^15 + x^13 + x^4 + 1: one step outputs ``s[15]`` and sets
  ``s = {s[14:0], s[15] ^ s[14] ^ s[12] ^ s[3]}``; a byte takes eight steps, the first
  output bit is the keystream byte's bit 7, and each codeword byte is XORed with its
  keystream byte. Its position is the byte's column on flash: the keystream byte of column
  c comes from the LFSR started at the seed and advanced 8 c steps, so firmware that reads
  a page raw descrambles the bytes at columns ``s * sector_pitch(t)`` to
  ``s * sector_pitch(t) + codeword_bytes(t) - 1`` of each sector ``s`` with the keystream
  bytes of those columns. Each sector's op carries the LFSR state at the sector's first
  column, computed by the sequencer's encoder (the seed times ``M^(8 s pitch)``, with the
  coefficients of ``x^(8 s pitch) mod x^16 + x^12 + x^3 + x + 1`` from a constant table
  indexed by t and s). The pad bytes and raw transfers bypass it. Erased detection counts
  zero bits of the codeword bytes before descrambling.

Descriptor and completion
-------------------------

Formats are ``idn_enc_pkg::desc_t`` (64 bytes) and ``idn_enc_pkg::cpl_t`` (16 bytes); see
the comments there. Scatter segments are 64-byte aligned, at most 4 KiB, never cross a 4 KiB
boundary, and their lengths (the first ``seg_count``) sum to the command's data:
``popcount(mask) * sector_bytes`` (ECC) or ``popcount(mask) * slot_bytes`` (raw), in
64-byte granules. Sector data is laid out in the scatter space in mask order, lowest
sector first. Erase and reset carry no data and ignore the scatter list.

Validation order, first failure wins: opcode (BAD_OPCODE), tag in flight (TAG_BUSY), die,
block and page range (BAD_ADDRESS; reset checks only the die), t in
``[t_min, t_max]`` for non-raw reads and programs (BAD_T), mask non-empty and within
``page_sectors``, and a program's mask full (BAD_MASK), scatter list (BAD_SGL). A failed
descriptor completes at once with its code and reaches no other unit.

Global die index ``d``: channel ``d / dies_per_channel``, die on the channel
``d % dies_per_channel``. Block bit 0 is the plane. The NAND row address is
``{block, page}`` (page in the low ``page_bits``) in three address cycles, least significant
byte first; the column address is two cycles, least significant byte first. A die has
2,048 blocks of 512 pages in datacenter (11 block bits, 9 page bits) and 1,024 blocks of
64 pages in boot (10 block bits, 6 page bits): ``blocks_per_die``, ``pages_per_block`` and
``idn_cfg_pkg::page_bits``.

Fault, recovery and scheduling fields
-------------------------------------

These shared fields are fixed here so that the units that produce and consume them agree.

* ``nand_done_t.plane_fail[1:0]``: after a two-plane program or erase, the planes whose read
  status enhanced (78h) reported FAIL; bit 0 for a one-plane operation that failed.
  ``nand_done_t.abort_late``: the front end asked to abort this tag after the die had taken
  the operation's confirm command; the status is the NAND result.
* ``nand_done_t.read_sent``: set on the done of a read whose array read reached the die:
  the sequencer saw proof that the command starting that page's array read (30h, after 32h
  for plane 0 of a two-plane read; 31h or 00h-address-31h for a cache continuation) ran on
  the bus, namely an event of the busy wait that follows it (a status byte, R/B low, or an
  adapter time-out of that wait's status byte, ``PEV_TIMEOUT`` with
  ``PEV_DATA_BYTES_OWED``), whatever ends the operation afterwards (data
  out, a time-out of the array read, a channel reset). Clear when the read ended before
  that proof (a time-out of its retry feature write, a channel reset, ``NST_ABORTED``,
  ``NST_OFFLINE``) and on every done of a program, erase or reset. The front end counts a
  read's retry in ``cpl_t.retries`` only from a done with it set (doc/recovery.rst,
  "Completion fields").
* ``nand_done_t.sec_jobs``, ``frame_valid``, ``frame``: for a read that ends with a status
  other than ``NST_OK``, the number of decode jobs the PHY adapter issued for the tag in
  this attempt and the frame the sequencer allocated for it (``frame_valid`` clear when
  none was). The front end owns a read's frame from its allocation and releases it once,
  after that many sector results (doc/recovery.rst, "Frame ownership"). Zero for every
  other done.
* ``desc_t.retry_first`` (descriptor dword 2, bits 23:20): read-retry table entry of the
  first retry; retry ``k`` uses entry ``(retry_first + k - 1) mod 16`` and carries
  ``sched_cmd_t.retry_idx`` = entry + 1.
* Front-end fault reports for the register file (``idn_frontend`` outputs, carried by
  ``idn_top``): ``abort_miss_o`` (pulse: an abort that can be neither applied nor held,
  because its tag is not in flight and already has an abort pending, or the tag is past
  ``num_tags``; counted in ``REG_STAT_ABORT_MISS``),
  ``cpl_frozen_o`` (level: the completion ring stopped after a completion write failed
  twice) and ``cpl_err_slot_o`` (that slot, for ``REG_CPL_ERR``); ``desc_err_valid_o``
  with ``desc_err_ring_o`` and ``desc_err_index_o`` (``idn_fe_desc_err``): one pulse per
  failed descriptor fetch, with the ring and index of the fetch's first failed descriptor
  (the descriptors after it in the fetch are dropped and counted, not reported), and one
  per descriptor dropped for an uncorrectable header word. ``REG_DESC_ERR`` keeps the last
  report: each pulse overwrites it, whether ``ERR_DESC_AXI`` is set or not.
* ``nand_status_e``: ``NST_FLUSHED`` ends an operation that a channel reset cut short (its
  die is reset, its frames are returned); ``NST_RST_FAIL`` ends a reset (FFh) whose die did not
  become ready within ``t_rst`` and the operation time-out.
  ``NST_BUF_ECC`` ends a program whose data-in met a double-bit buffer error
  (``PEV_DIN_END`` with ``data[PEV_DATA_BUF_ECC]``): the sequencer sends no confirm command
  (10h, 15h or 11h), sends FFh to the die (its page register is cleared; the ``t_rst`` ready
  wait follows) and ends the program with this status; the front end completes it with
  ``ST_BUF_ECC``. Its frames return once, after data-in, as for every program.
* ``cpl_t`` dword 0: bit 22 ``abort_late``, bits 24:23 ``plane_fail``. Statuses
  ``ST_RESET_FAIL``, ``ST_CHAN_RESET`` (the command was on a channel that was reset because
  another of its dies timed out; the die may have executed part of it) and ``ST_BUF_ECC``
  (a double-bit error in the sector buffer) complete the list of ``cpl_status_e``.
* ``sec_status_e``: ``SEC_BUF_ECC``, a double-bit buffer error found while a sector was read
  from the buffer.
* Error causes ``ERR_CHAN_RESET`` (3) and ``ERR_BUF_ECC`` (4), reported through
  ``REG_ERR_CAUSE`` and the error interrupt.
* Opcode table entry ``OPC_READ_STATUS_ENH`` (78h, with an ONFI default).
* Registers in ``idn_regs_t`` (addresses in ``idn_enc_pkg``, reset values ``RST_*`` there):
  the ONFI bus timings ``t_cs``, ``t_ch``, ``t_cals``, ``t_calh``, ``t_clr``, ``t_ar``,
  ``t_rpre``, ``t_rpst``, ``t_wpre``, ``t_wpst``, ``t_ceh``, ``t_ww``, ``t_rst``, ``t_cbsy``
  (cache program busy) and ``t_rcbsy`` (cache read busy), in core cycles; ``rb_wired``
  (bit c: channel c completes busy waits on R/B, otherwise it polls status every
  ``poll_interval``); ``suspend_max`` (suspends one program or erase accepts);
  ``resume_min`` (cycles a resumed operation runs before the next suspend);
  ``read_pass_max`` (younger reads that may pass a queued program or erase of their die).
  The fault registers ``REG_ERR_CHAN``, ``REG_DESC_ERR``, ``REG_CPL_ERR`` and
  ``REG_STAT_BUF_ECC`` report channel resets, a descriptor whose fetch failed, a completion
  slot whose write failed, and corrected single-bit buffer errors.

Cache operations, flush, buffer ECC and host metadata
-----------------------------------------------------

These fields and ports are fixed here before the units that produce and consume them are
changed, so that each side can be built and reviewed on its own.

* Cache operations: ``nand_op_t.cache_next`` set on an operation means that the die
  scheduler holds that die's next operation, of the same kind and plane count (a read for a
  cache read, a program for a cache program), and sends it to the same sequencer as the
  next operation of that die. The sequencer takes the continuation into a second operation
  slot of the die while its predecessor is still in flight, and runs the pair as one cache
  sequence: for reads, 31h (sequential, next page of the block) or 00h-address-31h (random
  cache read) after the predecessor's tR, the predecessor's data-out during the
  continuation's array read, and 3Fh after the last read of a chain (``cache_next`` clear);
  for programs, 80h-address-data-15h with a ``t_cbsy`` wait, and 10h for the last page of
  a chain. Every operation of a chain ends with its own ``nand_done_t``. A continuation that
  has not arrived ``t_rcbsy`` (reads) or ``t_cbsy`` (programs) cycles after the sequencer
  could use it ends the chain as if ``cache_next`` were clear; it then runs as a plain
  operation. In the RTL the scheduler also sends a continuation without ``cache_next`` (the
  next page of the same block, same kind and plane count) at any time while a read or
  program of the die is in flight; the sequencer chains whatever its next slot holds when
  the decision is due (the end of the read's tR, the program's confirm) and runs a
  continuation that came later as a plain operation after its predecessor. The
  block-address CAM lets a read pass a read of the same block (reads only;
  any pair with a program or an erase keeps its order).
* Flush of a channel: ``idn_chan_seq.flush_o`` (level) drives ``idn_phy_adapter.flush_i``;
  ``idn_phy_adapter.flush_done_o`` (level) drives ``idn_chan_seq.flush_done_i``. From the
  cycle after ``flush_i`` rises the adapter takes and drops every operation (``pop_ready_o``
  high; in the first cycle, stopped by the time-out that started the reset, it takes none),
  drops its queued operations, issues no strobes, raises no events and no codec jobs, ends
  its receive context and waits (bounded by ``timeout_misc``) until the PHY has returned
  every transmit credit; ``flush_done_o`` then says that it is empty with its credits at
  their reset count. It pulses ``strm_flush_o`` once per flush into
  ``idn_codec.rx_flush_i[c]`` (replaced by the level request and acknowledge of "Flush
  agreed with the codec" below, which the RTL implements), which drops channel ``c``'s
  partial receive-stream state (the syndrome state bank of a sector whose job was not
  issued). A sector whose job was issued before the flush completes normally. The sequencer
  raises ``flush_o`` when a channel reset starts, holds it until ``flush_done_i``, then
  sends FFh to every die (in the RTL, every die not offline). A sector counts as issued once
  its ``PEV_DOUT_END`` has been sent, which the adapter does with the sector's last received
  word, before the buffer write fence: the jobs of sectors reported before the flush (or
  before a ``PEV_TIMEOUT``) still leave during the flush, and no other sector gets a decode
  job (a closed sector cut by the flush gets a ``CODEC_DISCARD``, below), so the
  ``PEV_DOUT_END`` events of an op are its codec decode jobs.
* ``PEV_DIN_END``: bit ``idn_enc_pkg::PEV_DATA_BUF_ECC`` of ``phy_evt_t.data`` is set when a
  buffer word of the data sent had ``buf_rsp_t.ecc_err`` (the program data is not to be
  trusted); the other data bits are zero.
* ``PEV_TIMEOUT`` (``phy_evt_e``): a bounded wait of the adapter expired: a status byte of
  ``POP_STATUS``, the data bytes of ``POP_DOUT`` or a transmit credit did not arrive within
  ``timeout_misc`` cycles. The event carries the die and tag of the operation; the adapter
  stops issuing until it is flushed. The sequencer ends that operation with
  ``NST_TIMEOUT`` and resets the channel. Bit ``idn_enc_pkg::PEV_DATA_BYTES_OWED`` of
  ``phy_evt_t.data`` is set when read bytes strobed on the PHY interface (a status byte,
  data-out bytes) did not arrive, clear when only a transmit credit did not: with it set,
  every op before the strobing one had been taken by the PHY, which plays every entry it
  takes; the other data bits are zero.
* Buffer ECC: ``buf_rsp_t.ecc_err`` is set on a read response whose word had a double-bit
  error (``rdata`` is then not to be trusted); single-bit errors are corrected in
  ``rdata``. ``idn_bufmgr`` reports each corrected word (``ecc_corr_o``, pulse) and each
  double-bit error (``ecc_err_o``, pulse) for ``REG_STAT_BUF_ECC`` and ``ERR_BUF_ECC``. A
  reader that sees ``ecc_err`` reports it: the DMA buffer reader sets
  ``dma_wr_rsp_t.buf_ecc`` on the job (the front end completes the command with
  ``ST_BUF_ECC``); the codec returns ``SEC_BUF_ECC`` for the sector.
* Host metadata: ``desc_t.meta_en`` (descriptor dword 2, bit 24) says that the command
  moves per-sector metadata to and from host memory, laid out in the scatter space after
  the data of the command's sectors (doc/units/dma.rst gives the layout). For a program
  with ``meta_en`` the DMA writes each sector's ``meta_bytes`` metadata bytes into the slot
  at byte ``sector_bytes`` and the front end sets ``codec_job_t.meta_in_slot``: the encoder
  then takes the metadata from the slot instead of ``codec_job_t.meta``. For a read with
  ``meta_en`` the DMA delivers each sector's metadata bytes from its slot after correction.
  Without ``meta_en`` the metadata is the address record below, built by the front end.
* ``idn_regs_t.merge_wait`` (``REG_SCHED_CTRL`` bits 31:16, reset 2,048): core cycles a lone
  program or erase at an idle die waits for a command to the other plane of its page.

Sector pairing, per-die recovery, block order and completion integrity
----------------------------------------------------------------------

These fields, ports and rules are fixed here before the units that produce and consume them
are changed, so that each side can be built and reviewed on its own.

* Sector sequence numbers. Each PHY adapter numbers the decode sectors it streams to the
  codec, modulo ``2^RX_SEQ_BITS`` (``idn_cfg_pkg::RX_SEQ_BITS``, 8), starting at zero after
  reset and after every flush. ``rx_strm_t.seq`` carries the number on every group of the
  sector; ``codec_job_t.seq`` carries it on the sector's decode or raw job from the adapter
  (don't care on encode jobs from the front end). The codec keeps the number with the
  sector's syndrome and check records and compares it with the job's at pairing. A
  mismatch is never corrected or released as data: the sector's response carries
  ``SEC_PAIR_ERR`` (the front end completes the command with ``ST_PAIR_ERROR``), the
  codec pulses ``pair_err_o`` (``ERR_CODEC_PAIR`` in ``REG_ERR_CAUSE``, the error
  interrupt), the stale records are dropped so the channel pairs again from its next
  sector, and an assertion fires in simulation. In the RTL a raw sector takes no number
  (its job carries the last decode sector's, which the codec ignores); an unpaired
  decode job is answered ``SEC_PAIR_ERR`` through the raw response path; the purge drops
  the channel's records whose number is at or before the job's (modulo ``2^RX_SEQ_BITS``,
  half the range either way); a ``CODEC_DISCARD`` whose number differs pulses
  ``pair_err_o`` and is dropped without a response.
* Every decode sector the codec has closed (its last group taken) gets exactly one of: its
  job, or a ``CODEC_DISCARD`` job (``codec_mode_e`` 3) with the sector's ``seq`` from the
  adapter, which drops that sector's records and returns no response. The adapter sends a
  discard for a sector whose data-out was cut (time-out stop, flush) after the sector's
  last group reached the codec but before its job was issued. In the RTL only a flush
  ends such a sector with a discard; a time-out stop ends it with its decode job (its
  codeword was received whole) and its ``PEV_DOUT_END`` (doc/units/phy_adapter.rst,
  "Sector numbers and discards").
* Flush agreed with the codec: ``idn_codec.rx_flush_i[c]`` is a level request from channel
  ``c``'s adapter; the codec drops channel ``c``'s partial receive-stream state and every
  closed, unpaired record of that channel (jobs already taken complete normally), then
  raises ``rx_flush_ack_o[c]`` (level, held until the request falls). The adapter's flush
  waits for the acknowledge and the transmit credits within ``timeout_misc`` cycles; if
  either does not come, the flush still ends (``flush_done_o``) and the adapter pulses
  ``flush_timeout_o`` (``ERR_FLUSH`` in ``REG_ERR_CAUSE``); no wait of a flush is unbounded.
  In the RTL the adapter's flush has a drain step between the credits and the request:
  the sectors reported before the flush and the stream queue drain into the codec, at
  most ``timeout_misc`` cycles without progress, and an expired drain also pulses
  ``flush_timeout_o``; the end step is bounded the same way. Jobs an expired drain or end
  step leaves in the adapter are not dropped: the codec request stays high after
  ``flush_done_o`` until they have reached the codec, which answers each with
  ``SEC_PAIR_ERR`` marked ``PAIR_FLUSHED`` (``codec_rsp_t.corrected``), and no data-out of
  the channel starts meanwhile. The codec raises ``rx_flush_ack_o[c]`` one cycle after the
  request (doc/units/phy_adapter.rst, "Flush").
* Per-die recovery. An operation whose die stays busy past its time-out (R/B or status
  polling) resets that die alone: FFh under that die's CE, the ``t_rst`` wait and a bounded
  ready poll; the channel's other dies keep working and their operations are not flushed.
  The operation ends ``NST_TIMEOUT``. The channel-wide reset (flush, FFh to every die,
  ``NST_FLUSHED`` for the others) is kept for faults of the bus itself: ``PEV_TIMEOUT``
  (status or data bytes, transmit credits) from the adapter. A pending time-out event of a
  die is never dropped by a flush: the die whose wait expired reports ``NST_TIMEOUT``, not
  ``NST_FLUSHED``, for its operations in progress, a cache sequence's other operation
  included (doc/recovery.rst, "Channel reset"). In the RTL a channel reset ends each
  die's operation in progress at its next point off the bus, and an operation past its
  array phase finishes first (``idn_seq_die_flow``).
* Dies taken offline. A die whose recovery reset fails (not ready within ``t_rst`` and the
  time-out) is marked offline by its sequencer: ``idn_chan_seq.die_offline_o[d]`` (level),
  gathered by ``idn_top`` into ``idn_regfile.die_offline_i[num_dies]`` (``REG_DIE_OFFLINE``
  bit per die; the rising edge sets ``ERR_DIE_OFFLINE``). Every queued and new operation to
  an offline die ends at once with ``NST_OFFLINE`` (completion ``ST_DIE_OFFLINE``), with
  no bus cycle. Firmware writes bit ``d`` of ``REG_DIE_ONLINE``; the register file pulses
  ``die_online_o[d]`` into the die's sequencer (``die_online_i``), which resets the die
  (FFh, ``t_rst``, ready poll): ready returns it to service, otherwise it stays offline.
  In the RTL a ``REG_DIE_ONLINE`` bit written for a die in service is ignored, and a
  program that ends ``NST_OFFLINE`` has its frames released by the sequencer.
* Block order from acceptance. The front end gives every accepted command its place in its
  die's order when the command is accepted: a read, program or erase of a block is handed
  to the die scheduler only after every older accepted command to the same die and block
  has been handed to it (a program waiting for its host data and encoding holds back the
  younger commands of its block, and only those). The die scheduler's block CAM then keeps
  that order on the die. In the RTL (``idn_fe_order``) "handed to the die scheduler" is
  the link of the command into its die's scheduler-command list (``idn_fe_schedq``);
  a reset of a die is linked only after every older read, program and erase of that die
  has been linked or has left its chain, and the younger commands of the die wait for the
  reset's link (``idn_fe_rstord``; one reset per die pending at a time, a second waits in
  validation); a held command that is stopped is linked at once and dropped by the list
  unit, so it never reaches the scheduler.
* Aborts before fetch. An abort of a tag that is not in the tag table is held as pending
  for that tag (one bit per tag) and applied when a descriptor with that tag is accepted:
  the command completes ``ST_ABORTED`` without reaching the die scheduler. A pending abort
  is cleared when it is applied; it stays until that tag's next descriptor is accepted.
  ``abort_miss_o`` pulses only for an abort that can be neither applied nor held (its
  tag's pending bit is already set); the register file counts the pulses in
  ``REG_STAT_ABORT_MISS``. In the RTL the pending abort is applied at validation, to the
  tag's next descriptor that passes every check (one that fails a check completes with
  its own code and leaves the bit set), and an abort whose tag is past ``num_tags`` also
  pulses ``abort_miss_o``.
* DMA write entries for completions. The DMA write engine keeps job entries and AXI IDs
  reserved for completion writes (``DMA_CPL_WR``), so buffer-to-host writes can never hold
  every entry while the completion queue waits for one; the tag table checks completion
  queue room only for events that finish a command. In the RTL data writes and
  completion writes have job entries of their own (``idn_cfg_pkg::dma_b2h_jobs``,
  ``dma_cpl_jobs``), data bursts leave ``DMA_CPL_IDS`` (1) write IDs to completion
  bursts, and ``EVT_INIT`` is the one event kind that asks no room (``idn_fe_flow``).
* Whole completions. No completion's phase bit is visible in host memory before the rest of
  its 16 bytes: where an entry takes more than one AXI beat (64-bit AXI), the beat that
  carries dword 0 is written in a later burst, after the response of the burst with the
  other dwords. In the RTL a 128-bit or wider bus writes the entry as one beat with its 16
  byte strobes, and an AXI error on the first burst ends the write without the dword-0
  burst (the front end's retry then writes the entry again).
* ``ST_DIE_OFFLINE`` (0Dh), ``ST_PAIR_ERROR`` (0Eh), ``NST_OFFLINE`` (7),
  ``SEC_PAIR_ERR`` (7), ``CODEC_DISCARD`` (3), error causes ``ERR_DIE_OFFLINE`` (5),
  ``ERR_CODEC_PAIR`` (6), ``ERR_FLUSH`` (7), and the registers ``REG_DIE_OFFLINE``
  (29Ch), ``REG_DIE_ONLINE`` (2A0h), ``REG_STAT_ABORT_MISS`` (2A4h) are in
  ``idn_enc_pkg``.

Late aborts, command-memory checks, host time-outs, read re-issue and frame economy
--------------------------------------------------------------------------------------

These rules, fields and registers are fixed here before the units that produce and consume
them are changed. The registers are in ``rtl/regs/idn_regs.rdl`` and ``idn_enc_pkg``; the
register file drives the new control fields in ``idn_regs_t`` and counts the new statistics
(``idn_regs_stats``).

* Late aborts. A tag whose completion has been written to the completion ring and not yet
  consumed by firmware (its slot is in ``[REG_CPL_HEAD, REG_CPL_TAIL)``) is not free: an
  abort of it is a late abort. It is neither applied nor held; it pulses
  ``idn_regfile.abort_late_i`` (``REG_STAT_ABORT_LATE``). Only an abort of a tag that is
  neither in the tag table nor waiting to be consumed is held as pending for the tag's next
  descriptor. Firmware reuses a tag only after it has consumed the tag's completion and
  moved ``REG_CPL_HEAD`` past it, so a held abort always belongs to a descriptor posted
  after the abort's tag was free. In the RTL (``idn_fe_late``) an abort that arrives while
  its command's completion is queued but not yet written is late too: counted in
  ``REG_STAT_ABORT_LATE``, and that completion is written with its ``abort_late`` bit set.
* Command-memory check bits. The tag table, the scheduler-command payload memory and the
  descriptor buffers keep a SECDED code on every word (``idn_secded_enc``,
  ``idn_secded_dec``). A single-bit error is corrected on the read and pulses
  ``idn_regfile.ctrl_ecc_fix_i`` (``REG_STAT_CTRL_ECC``). A double-bit error ends the
  command the word belongs to with ``ST_CTRL_ECC`` (0Fh) and sets ``ERR_CTRL_ECC`` (8);
  nothing more of that command is sent to the die, and every resource it holds (tag,
  frames, list entry, credit) is returned once. A descriptor whose tag cannot be trusted
  (a double-bit error in the word that holds the tag) completes nothing: it is dropped,
  reported in ``REG_DESC_ERR`` (ring and index) with ``ERR_CTRL_ECC``, and counted in
  ``REG_STAT_DESC_DROP``. Each protected memory names its storage instance in its unit
  chapter, so that a test can flip a stored bit. The tag table keeps second copies of
  the words a command cannot lose (below, "Command-memory words that stay trusted").
* AXI response time-out. The DMA times every AXI transaction from the host's acceptance of
  its address (a write: of its address and its last W beat) to the block's taking of its
  last read beat, or to its write response, against ``regs.timeout_axi``
  (``REG_TIMEOUT_AXI``, 2A8h, core cycles, at least 256; reset 1,048,576; the least value
  that ends no healthy transfer is derived in doc/integration.rst, "AXI response
  time-out"). A transaction past it is ended by the
  DMA: the job's response goes to its requester with ``resp`` SLVERR and ``timeout`` set
  (``dma_rd_rsp_t.timeout``, ``dma_wr_rsp_t.timeout``), and the DMA pulses
  ``idn_regfile.axi_timeout_i`` (``REG_STAT_AXI_TIMEOUT``, ``ERR_AXI_TIMEOUT`` 9). The
  transaction's AXI ID is not reused until its real response arrives; that late response
  is dropped. The front end ends a command whose data transfer timed out with
  ``ST_AXI_TIMEOUT`` (20h), and treats a timed-out descriptor fetch or completion write
  as it treats an AXI error on them (``ERR_DESC_AXI``, ``ERR_CPL_AXI``).
* Descriptors dropped by a failed fetch. When a descriptor fetch ends with an AXI error or
  a time-out, the descriptor that holds the failing beat and every descriptor after it in
  the fetch are dropped (each descriptor's response carries the worst response of the
  fetch so far); the descriptors wholly before the failing beat are kept and run. The front
  end adds the number dropped to ``REG_STAT_DESC_DROP`` (``idn_regfile.desc_drop_i``, a
  count per cycle) and reports the first dropped one in ``REG_DESC_ERR`` (front-end fault
  reports in "Fault, recovery and scheduling fields" above).
* Reads re-issued after a channel reset. A read that ends ``NST_FLUSHED`` (a channel reset
  for a bus fault cut it) is issued again, all its selected sectors, up to
  ``regs.reissue_max`` times (``REG_RECOV_CTRL[3:0]``, reset 2), each time pulsing
  ``idn_regfile.reissue_i[c]`` for its channel (``REG_STAT_REISSUE``); a read cut more
  often completes ``ST_CHAN_RESET``. Programs and erases cut by a channel reset are not
  re-issued and complete ``ST_CHAN_RESET``. A re-issued read keeps its tag and its place in
  its block's order, and its host copies of sectors already delivered are not repeated. In
  the RTL the re-issue is decided by ``idn_recovery`` like a retry (same retry step, no
  retry counted) and, like a retry, releases the cut attempt's frames and allocates new
  ones.
* Recovery reset command. With ``regs.reset_lun`` (``REG_RECOV_CTRL[8]``) a die's recovery
  reset after its time-out is RESET LUN (``OPC_RESET_LUN``, FAh, followed by the die's
  three row-address cycles), otherwise RESET (FFh). After any recovery reset of a die, with
  ``regs.retry_feat_valid``, the sequencer writes ``regs.retry_default`` to the die's
  read-retry feature before the die takes its next operation, so a reset never leaves a
  die at a retry step.
* Suspend decided by status. A suspend counts as having suspended its program or erase only
  when the status read after the suspend's busy shows the array idle with the operation
  unfinished (the die model's suspended bit, ``SR_ARDY`` low with ``SR_RDY`` high); an
  operation that ended during the suspend latency completes with the status read's result
  and gets no resume.
* Read plane-pair merge window. A lone read at an idle die waits up to
  ``regs.read_merge_wait`` core cycles (``REG_READ_MERGE``, 2BCh, reset 256) for a read of
  the other plane of its page before it is issued as a one-plane read; a read queued behind
  it, or any other command to the die, ends the wait at once.
* ``ST_CTRL_ECC`` (0Fh), ``ST_AXI_TIMEOUT`` (20h), ``OPC_RESET_LUN`` (24, FAh), error causes
  ``ERR_CTRL_ECC`` (8) and ``ERR_AXI_TIMEOUT`` (9), and the registers ``REG_TIMEOUT_AXI``
  (2A8h), ``REG_RECOV_CTRL`` (2ACh), ``REG_STAT_ABORT_LATE`` (2B0h), ``REG_STAT_CTRL_ECC``
  (2B4h), ``REG_STAT_DESC_DROP`` (2B8h), ``REG_READ_MERGE`` (2BCh), ``REG_STAT_REISSUE``
  (2C0h) and ``REG_STAT_AXI_TIMEOUT`` (2C4h) are in ``idn_enc_pkg``; the register file's
  new inputs ``abort_late_i``, ``ctrl_ecc_fix_i``, ``desc_drop_i[7:0]``,
  ``reissue_i[num_channels]`` and ``axi_timeout_i`` are tied to zero at the top until their
  producers drive them.

R/B cross-check, AXI stalls, command-memory copies, flush results and cache-program waits
-------------------------------------------------------------------------------------------

These rules, fields, ports and registers are fixed here before the units that produce and
consume them are changed. The registers are in ``rtl/regs/idn_regs.rdl`` and
``idn_enc_pkg``; the register file holds them and drives ``regs.cache_wait`` and
``regs.rb_fault``.

* R/B cross-check. R/B is trusted only where it agrees with the die's status register.
  With R/B wired for the channel (``regs.rb_wired``) the sequencer reads the status once
  when an operation's R/B shows ready at the first sample after ``t_wb`` (an array
  operation is never that short, so this costs a status read only on a fault or a very
  short cache busy), and once more before a time-out ends a busy wait on R/B. A status
  showing the die busy while R/B shows ready (R/B stuck high), or showing it ready while
  R/B still shows busy at the time-out (R/B stuck low), is an R/B fault: the sequencer
  pulses ``rb_fault_o[d]`` (``idn_chan_seq``, one bit per die of its channel; the top
  concatenates them per global die into ``idn_regfile.rb_fault_i``), which sets the die's
  bit of ``REG_RB_FAULT`` (2C8h, write 1 to clear) and ``ERR_RB_FAULT`` (10). The
  operation is then waited on by status polling and completes with the status it reads
  (never ``ST_UNCORRECTABLE`` for data read while the die was busy, never a time-out for a
  die that answered ready). While the die's bit of ``regs.rb_fault`` is set every
  operation of that die is waited on by status polling, as if R/B were not wired.
* AXI stalls. Each ready wait on the address and write-data channels (``ARVALID``
  without ``ARREADY``, ``AWVALID`` without ``AWREADY``, ``WVALID`` without ``WREADY``) is
  timed against ``regs.timeout_axi`` at the host side of the clock bridge (the next
  section, "AXI ready waits timed where they happen", replaces the DMA-side timing first
  fixed here). AXI forbids withdrawing a valid, so a wait past
  it is not abandoned: it is reported, a pulse on ``idn_dma.axi_stall_o`` (bits
  ``AXI_STALL_AR``, ``AXI_STALL_AW``, ``AXI_STALL_W``) that sets ``REG_AXI_STALL`` (2CCh,
  write 1 to clear) and ``ERR_AXI_STALL`` (11). A job's wait for a free AXI ID (every ID
  of its engine held, for instance by transfers whose late responses never came) is
  bounded by the same register: a job that waited past it ends with ``resp`` SLVERR and
  ``timeout`` set, like a transfer that timed out, and pulses ``AXI_STALL_RID`` or
  ``AXI_STALL_WID``. So a host that never answers stops only the transfers it holds;
  every other command ends, with ``ST_AXI_TIMEOUT``, and returns its resources.
* Command-memory words that stay trusted. A double-bit error in one stored word of the tag
  table never leaves a tag busy for good and never gives a completion an untrusted ring or
  index. The tag table keeps a second copy, in a memory of its own and each copy with its
  SECDED code, of every tag's progress word (outstanding-job counts and state) whole, and
  of the fields of its static word that its completion carries (ring and descriptor
  index); where one copy is uncorrectable the other is used and written back (a corrected
  or replaced word pulses ``ctrl_ecc_fix_i``). A double-bit error in the rest of the
  static word (address, scatter list, mask, metadata) ends the command ``ST_CTRL_ECC``
  with the trusted ring and index, as does an uncorrectable error in both copies of a
  word; every resource the command holds is then returned as for any command end, and an
  event that arrives for the tag after that end is dropped.
* Flush results. A decode sector of a read attempt that ends ``NST_FLUSHED`` is never that
  read's result: whatever the codec answers for it (``SEC_PAIR_ERR`` while the adapter's
  flush is in progress, or a discard) counts as not delivered, the re-issue reads it again,
  and only a read cut more than ``reissue_max`` times completes ``ST_CHAN_RESET``.
  ``ST_PAIR_ERROR`` and ``ERR_CODEC_PAIR`` are reserved for a pairing mismatch outside a
  flush. Every step of a flush, the codec's answer to every reported sector included, is
  bounded by ``timeout_misc`` and ends, past it, with ``ERR_FLUSH``.
* Cache-program confirm wait. ``REG_CACHE_WAIT`` (2D0h, ``[15:0]`` core cycles, reset
  4,096; 0 turns it off). The front end reports per global die a level ``prog_pend_o[d]``
  (``idn_frontend``): the die has a program accepted and not yet handed to the die
  scheduler (waiting for frame credit, host data or encoding); the die scheduler passes it
  per channel to its sequencer (``idn_die_sched.prog_pend_o``, one bit per die of the
  channel; ``idn_chan_seq.prog_pend_i``). A program (15h valid) whose next slot is empty
  when its last plane's confirm is due, while its die's ``prog_pend`` is set, may wait up
  to ``regs.cache_wait`` cycles for its continuation before the confirm is decided (15h if
  it came, 10h otherwise); the wait holds the die, not the bus. It ends at once with 10h
  when the die scheduler's hint falls (doc/units/die_sched.rst, "Program-pending hint"):
  another command to the die (a read, erase or reset queued for it, or a queued program
  that does not continue the sequence), an abort that removes a queued command of the die,
  the die's CAM full, or no program of the die left pending in the front end or queued in
  the scheduler (the pending one handed over without continuing the sequence, completed,
  or aborted: an aborted program still fetching host data leaves when its host reads are
  answered); it ends with 10h too for an op in the sequencer's next slot that does not
  fit, and a channel reset ends it at once with the program (``NST_FLUSHED``). The abort
  of the waiting program itself does not end it: that program is in the sequencer, runs
  to its end and completes with ``abort_late``. With it a two-plane cache program forms in
  both configurations without four program frames of one die at once.
* ``ERR_RB_FAULT`` (10), ``ERR_AXI_STALL`` (11), ``ERR_BITS`` 12, the ``AXI_STALL_*`` bit
  numbers and ``AXI_STALL_BITS``, the registers ``REG_RB_FAULT`` (2C8h), ``REG_AXI_STALL``
  (2CCh) and ``REG_CACHE_WAIT`` (2D0h) and ``RST_CACHE_WAIT`` are in ``idn_enc_pkg``; the
  register file's new inputs ``rb_fault_i[num_dies]`` and ``axi_stall_i[AXI_STALL_BITS]``
  are tied to zero at the top until their producers drive them.

Host-side AXI ready timing, fail-stop, packed pages and ring regulators
-----------------------------------------------------------------------

These rules, fields, ports and registers are fixed here before the units that produce and
consume them are changed. The registers are in ``rtl/regs/idn_regs.rdl`` (with the
generated header, map and IP-XACT) and ``idn_enc_pkg``; the register file holds them and
drives them in ``idn_regs_t``.

* AXI ready waits timed where they happen. A host that holds ``ARREADY``, ``AWREADY`` or
  ``WREADY`` low is seen at the host side of the clock bridge, not at the DMA: the bridge's
  FIFOs accept the DMA's address and data at once, so a wait timed at the DMA side ends
  only when a FIFO is full, and a transaction still queued in the bridge must never be
  timed as a missing response. ``idn_axi_cdc`` times each of its host-side valids held
  without ready (AR, AW, W) in host cycles against ``regs.timeout_axi`` (carried into the
  host domain by an ``idn_hs_sync`` that re-sends the value whenever it changes; the
  register is static while the block is enabled) and reports a wait past it once per wait
  as a pulse in the core domain (``idn_pulse_sync``). It also counts the host-side address
  handshakes of AR and AW and the last W beat of each write burst, modulo
  ``2**AXI_ACC_BITS``, and gives the counts to the core domain Gray-coded through
  ``idn_sync``. The DMA starts a transaction's response time-out only once the counts show
  it taken whole by the host: a read's address, a write's address and its last data beat
  (the bridge keeps each channel in order, so the n-th address the DMA issued is accepted
  when the count has passed n; W bursts leave in AW order); a response that then does not come within ``regs.timeout_axi`` ends as
  before (``ST_AXI_TIMEOUT``, ``ERR_AXI_TIMEOUT``, the ID kept until its late response).
  ``AXI_STALL_AR``, ``AXI_STALL_AW`` and ``AXI_STALL_W`` come from the bridge; the DMA's
  own ready-wait timers (between the DMA and the bridge) are removed, its ID-wait bounds
  (``AXI_STALL_RID``, ``AXI_STALL_WID``) stay. New ports of ``idn_axi_cdc`` (core domain
  unless noted):

  ============================ ===== ===================================================
  port                         dir   meaning
  ============================ ===== ===================================================
  s_timeout_axi_i [32]         in    ``regs.timeout_axi`` (core domain, static)
  s_stall_o [3]                out   pulse: a host-side AR, AW or W valid waited past
                                     the time-out (bit order ``AXI_STALL_AR``, ``_AW``,
                                     ``_W``), once per wait
  s_ar_acc_o [AXI_ACC_BITS]    out   host-side AR handshakes modulo 2**AXI_ACC_BITS,
                                     Gray-coded, synchronized
  s_aw_acc_o [AXI_ACC_BITS]    out   the same for AW
  s_w_acc_o [AXI_ACC_BITS]     out   the same for the last W beat of each burst
  ============================ ===== ===================================================

  ``AXI_ACC_BITS`` (a localparam of the DMA, wider than log2 of the outstanding
  transactions of an engine plus the bridge's address FIFO depth) is the DMA's choice.
* Fail-stop on a lost progress word. A tag's progress word uncorrectable in both of its
  copies leaves the front end unable to tell which of the tag's jobs are still out and
  which frames it holds. The tag is then held out of use until reset (so no late response
  can reach a new command on it), its command completes ``ST_CTRL_ECC``, and the block
  fail-stops: ``ERR_CTRL_FATAL`` (12, ``ERR_BITS`` 13) is raised, ``STATUS.fatal`` (bit
  ``STATUS_FATAL`` = 1, a level from ``idn_fe_status_t.fatal``) is set until reset, and
  no descriptor is fetched after it; the commands already in flight run to their ends as
  far as their resources allow, every bounded wait still ends, and firmware resets the
  block to return the held tag and frames. This is the one path on which a resource is
  returned by reset alone, and the only one that stops the block.
* Packed flash pages. ``CFG.page_bytes`` is the flash page of one plane, data and spare
  area (datacenter 18,688, boot 2,176), checked at elaboration to hold ``page_sectors``
  sectors at the pitch of ``t_max``; ``idn_cfg_pkg::flash_page_bytes(cfg)`` returns it. On
  flash the sectors of a page lie back to back at the pitch of the command's t,
  ``idn_cfg_pkg::sector_pitch(cfg, t)``: ``codeword_bytes(cfg, t)`` rounded up to the
  packing unit ``pack_bytes(cfg)`` (the larger of a codec lane word and the DQ bytes of one
  core cycle: 8 bytes datacenter, 4 boot), so that each sector starts on a bus entry and
  a lane word. Sector s of a page starts at column ``s * sector_pitch``, reads and programs
  alike; a data phase moves the pitch of each of its sectors and nothing else (the at most
  ``pack_bytes - 1`` pad bytes after a codeword are written FFh and ignored on read; at
  t = 40 datacenter the pitch is the codeword, 1,112 bytes). A raw command uses the pitch
  of its descriptor's t: sector s of a raw transfer is the pitch's bytes at column
  ``s * sector_pitch(t)``, held in host memory in a slot of ``slot_bytes`` whose bytes past
  the pitch are ignored on a raw program and undefined after a raw read (not compared). The column of a sector comes from an accumulation (or a table),
  never from a multiplier on the bus path. The buffer keeps its slot layout (one slot of
  ``slot_bytes`` per sector). The scrambler's seed is per page and its position runs over
  the page's bytes as they lie on flash.
* Ring arbitration burst and bandwidth regulators. ``REG_ARB_BURST`` (2D4h, four 4-bit
  fields, reset 1 each; 0 counts as 1): the descriptors a ring may hand over to validation
  in one turn of the weighted round-robin. ``REG_RING_RATE[r]`` (2E0h + 4r): ``[15:0]``
  bytes added to ring r's token bucket every ``RING_RATE_PERIOD`` (256) core cycles, 0 (the
  reset value) for a ring that is not regulated, ``[16]`` work conserving. ``REG_RING_BURST[r]``
  (2F0h + 4r, ``[23:0]``, reset 64 KiB): the bucket's depth. A command is charged at its
  hand-over to validation by its data bytes (sectors in its mask times ``sector_bytes``;
  erase and reset 0); a regulated ring whose bucket is not positive is passed over, unless
  its ``work_conserving`` bit is set and no other ring has a descriptor ready to hand over.
  The bucket may go negative by one command's charge. ``idn_regs_t`` carries
  ``arb_burst``, ``ring_rate``, ``ring_rate_wc`` and ``ring_burst``.

Units and port lists
--------------------

All per-unit ports below come after ``clk_i`` and ``rst_ni`` unless noted.

Buffer manager ``idn_bufmgr``
  ``#(CFG, NUM_PORTS, NUM_ALLOC, buf_req_t, buf_rsp_t)``

  ============================ ===== ===================================================
  port                         dir   meaning
  ============================ ===== ===================================================
  req_valid_i [NUM_PORTS]      in    word request
  req_ready_o [NUM_PORTS]      out   request accepted
  req_i [NUM_PORTS]            in    buf_req_t
  rsp_valid_o [NUM_PORTS]      out   read data, in request order per port, no ready
  rsp_o [NUM_PORTS]            out   buf_rsp_t
  alloc_req_i [NUM_ALLOC]      in    level: wants frames, held until the grant
  alloc_two_i [NUM_ALLOC]      in    the request is for two frames (a two-plane read;
                                     0 on port 0), held with it
  alloc_die_i                  in    die of port 0's program frame, held with it
  alloc_gnt_o [NUM_ALLOC]      out   one-cycle grant of the whole request, one port per
                                     cycle
  alloc_frame_o [2]            out   frame ids, valid with the grant: [0] the first
                                     (plane 0), [1] the second of a two-frame grant
  free_valid_i [NUM_ALLOC]     in    return a frame
  free_ready_o [NUM_ALLOC]     out
  free_frame_i [NUM_ALLOC]     in
  prog_credit_o [num_dies]     out   level per die: the die may take a program frame
  free_frames_o                out   count of free frames
  prog_frames_o                out   frames held by programs not yet through data-in
  ecc_corr_o [buf_banks]       out   pulse per bank: a read word had a corrected error
  ecc_err_o [buf_banks]        out   pulse per bank: a read word had a double-bit error
  ============================ ===== ===================================================

  Port map at the top: ports 0..C-1 the PHY adapters, C..C+L-1 the codec lanes, C+L the
  correction unit, C+L+1 the DMA buffer writer (host to buffer), C+L+2 the DMA buffer
  reader. Alloc/free port 0 the front end, 1..C the channel sequencers. Frame credits
  (doc/units/bufmgr.rst, "Frame credits"): a request asks for all its frames (one, or two
  for a two-plane read) and is granted whole; requests are taken one at a time in round
  robin. The frames of programs not yet through data-in (granted, not released) number at
  most ``CFG.prog_die_frames`` per die and ``idn_cfg_pkg::prog_pool_frames`` in all; the
  read share ``idn_cfg_pkg::read_frames`` (two per four channels, two at least) is never
  held by programs. The front end takes a program for a die only while
  ``prog_credit_o`` shows the die's credit. Frame requests stay until their grant. A
  requester keeps
  its outstanding reads within its own receive space: responses cannot be stalled.
  Read latency is at least 4 cycles (port stage, grant register, request register, RAM)
  and bounded by the arbitration; after reset every bank first scrubs its rows (its depth
  in cycles: 1,824 datacenter, 576 boot) and grants nothing meanwhile; a write accepted
  before a read of another port reaches the RAM first.

PHY adapter ``idn_phy_adapter``
  ``#(CFG, phy_op_t, phy_evt_t, phy_tx_t, phy_rx_t, buf_req_t, buf_rsp_t, codec_job_t,
  rx_strm_t)``,
  one per channel.

  ============================ ===== ===================================================
  regs_i                       in    idn_regs_t (scramble enable, key)
  pop_valid_i/ready_o, pop_i   in    phy_op_t from the sequencer, executed in order
  pevt_valid_o, pevt_o         out   phy_evt_t events, always accepted
  flush_i                      in    level from the sequencer (channel reset), held
                                     until flush_done_o
  flush_done_o                 out   level: flush finished, held until flush_i falls
  flush_timeout_o              out   pulse when flush_done_o rises: a wait of the flush
                                     expired (credits, drain or codec acknowledge)
  job_valid_o/ready_i, job_o   out   codec_job_t: a decode (or raw) job per finished
                                     POP_DOUT that has a tag (sector ready in its slot),
                                     or a CODEC_DISCARD job (a closed sector cut by a
                                     flush)
  strm_valid_o/ready_i, strm_o out   rx_strm_t: the descrambled bytes of each POP_DOUT
                                     (the same bytes as written), one group of dq_beats
                                     bytes per transfer, in order (first and last group
                                     marked,
                                     the sector's t and dec = not raw on every group);
                                     a sector's groups come before its job; seq on
                                     every group
  strm_flush_o                 out   level: the codec's flush request (rx_flush_i[c]),
                                     held until codec_ack_i or the time-out
  codec_ack_i                  in    the codec's acknowledge (rx_flush_ack_o[c])
  buf_req_valid_o/ready_i      out   buffer port (writes for DOUT, reads for DIN)
  buf_req_o                    out
  buf_rsp_valid_i, buf_rsp_i   in
  phy_tx_valid_o, phy_tx_o     out   one phy_tx_t per cycle when valid
  phy_tx_credit_i              in    PHY consumed one transmit entry
  phy_rx_i                     in    phy_rx_t read beats returned by the PHY
  rb_n_i [dies_per_channel]    in    R/B from the dies, asynchronous
  rb_n_sync_o [dies_per_ch]    out   R/B synchronized to clk_i (two-flop common cell)
  ============================ ===== ===================================================

  The adapter starts with ``phy_tx_credits`` credits. It issues read strobes (``re``) only for
  bytes it has receive space for. Command and address cycles use beat 0 only, one per core
  cycle, spaced ``t_wc`` cycles apart; ``POP_WAIT`` idles the bus. CE of the operation's die is
  low from its first cycle until ``POP_CE_OFF``. ``dqs_gate`` is high while read data of a
  ``POP_DOUT`` or ``POP_STATUS`` is expected. ``POP_DOUT`` and ``POP_DIN`` move ``len`` bytes
  from or to slot byte 0 onward; the last buffer word of a DOUT is written whole (bytes
  past ``len`` are don't-care). ``zero_count`` of the job is the number of zero bits in the
  codeword bytes (the first ``codeword_bytes(t)`` of the ``len`` received bytes; a raw
  sector's ``len``) before descrambling. A ``POP_DIN`` of an ECC sector sends the bytes of
  ``len`` past ``codeword_bytes(t)`` (the pitch's pad) as FFh, unscrambled.

Channel sequencer ``idn_chan_seq``
  ``#(CFG, CHANNEL, nand_op_t, nand_done_t, phy_op_t, phy_evt_t)``, one per channel.

  ============================ ===== ===================================================
  regs_i                       in    idn_regs_t (opcode table, timings, time-outs, retry)
  op_valid_i/ready_o, op_i     in    nand_op_t from the die scheduler
  done_valid_o/ready_i         out   nand_done_t, one per tag (two for two-plane)
  done_o                       out
  pop_valid_o/ready_i, pop_o   out   phy_op_t to the adapter
  pevt_valid_i, pevt_i         in    phy_evt_t from the adapter
  rb_n_i [dies_per_channel]    in    synchronized R/B
  alloc_req_o                  out   frame allocation (reads, before data out), held
                                     until the grant
  alloc_two_o                  out   the request is for two frames (two-plane read)
  alloc_gnt_i, alloc_frame_i   in    whole grant; alloc_frame_i plane 0's frame,
  alloc_frame_p1_i             in    plane 1's (a two-plane read)
  free_valid_o/ready_i         out   frame release (programs, after data in)
  free_frame_o                 out
  chan_rst_o                   out   pulse: a channel reset started (a bus fault,
                                     PEV_TIMEOUT; not a die time-out)
  die_offline_o [dies_per_ch]  out   level per die: offline (its recovery reset failed)
  die_online_i [dies_per_ch]   in    pulse per die: reset an offline die and return it to
                                     service if it becomes ready
  flush_o                      out   level: flush the adapter (to its flush_i), held
                                     until flush_done_i
  flush_done_i                 in    the adapter's flush_done_o
  ============================ ===== ===================================================

  Keeps one operation per die in flight (two when a read preempts a program or erase by
  suspend), interleaves dies on the bus, polls status every ``poll_interval`` cycles (or
  waits on R/B when ``poll_rb``), and times out each operation. A busy wait past its
  time-out resets that die alone; only a ``PEV_TIMEOUT`` of the adapter resets the channel
  (``chan_rst_o``, ``flush_o``, FFh to every die not offline).

Die scheduler ``idn_die_sched``
  ``#(CFG, sched_cmd_t, nand_op_t, nand_done_t)``

  ============================ ===== ===================================================
  regs_i                       in    idn_regs_t (suspend enable, read_pass_max,
                                     merge_wait)
  cmd_valid_i/ready_o, cmd_i   in    sched_cmd_t from the front end
  abort_valid_i/ready_o        in    drop a queued command by tag (done with ABORTED);
                                     ready: room for an abort (four wait at most)
  abort_tag_i                  in
  op_valid_o/ready_i [C]       out   nand_op_t per channel
  op_o [C]                     out
  seq_done_valid_i/ready_o [C] in    nand_done_t from the sequencers
  seq_done_i [C]               in
  done_valid_o/ready_i         out   nand_done_t to the front end (all channels merged)
  done_o                       out
  chan_rd_one_o [C]            out   level: a one-plane read of a die of channel c is
                                     dispatched and has no done (not used at the top:
                                     frame requests carry their frame count)
  ============================ ===== ===================================================

  ``op_o.cache_next`` is set only when the die's queue holds the continuation (a read
  without a retry index after a read without one; a program of the next page of the same
  block or block pair), which is then the die's next op on that channel, with the same
  plane count, sent while its predecessor may still be in flight. At most two ops per die
  are in flight.

Codec ``idn_codec``
  ``#(CFG, codec_job_t, codec_rsp_t, buf_req_t, buf_rsp_t, syn_t, loc_t, chien_out_t,
  rx_strm_t)``

  ============================ ===== ===================================================
  regs_i                       in    idn_regs_t (erased threshold)
  dec_job_valid_i/ready_o [C]  in    decode or raw jobs from the PHY adapters
  dec_job_i [C]                in
  rx_strm_valid_i/ready_o [C]  in    receive streams of the PHY adapters (rx_strm_t)
  rx_strm_i [C]                in
  rx_flush_i [C]               in    level: adapter c's flush request (strm_flush_o)
  rx_flush_ack_o [C]           out   level: channel c's stream state and unpaired records
                                     dropped; one cycle after the request, until it falls
  enc_job_valid_i/ready_o      in    encode jobs from the front end
  enc_job_i                    in
  rsp_valid_o/ready_i, rsp_o   out   codec_rsp_t, one per job, any order
  lane_buf_req_valid_o [L]     out   buffer port per lane, then the correction port
  lane_buf_req_ready_i [L]     in
  lane_buf_req_o [L]           out
  lane_buf_rsp_valid_i [L]     in
  lane_buf_rsp_i [L]           in
  corr_buf_req_valid_o         out
  corr_buf_req_ready_i         in
  corr_buf_req_o               out
  corr_buf_rsp_valid_i         in
  corr_buf_rsp_i               in
  pair_err_o                   out   pulse: a decode or discard job's seq differed from
                                     its channel's records (ERR_CODEC_PAIR)
  ============================ ===== ===================================================

  The decode syndromes are computed on the receive streams (channel c: lane c / B, bank
  c % B, B = num_channels / codec_lanes), each entering through a register slice
  (``idn_stream_reg``) before its ``idn_codec_rx_chan``; a decode job is taken once its
  lane holds the sector's syndromes and check data, and pairs only if its ``seq`` equals
  theirs. Dispatch is by class: raw jobs (and unpaired decode jobs, answered
  ``SEC_PAIR_ERR``) merge into the raw response queue; encode jobs and paired decode jobs,
  each gated by the room of its own destination (a lane, release, or the solvers), merge
  round-robin, one per cycle, so no full destination stops another class. The codec's
  type parameters add ``rx_strm_t`` after ``chien_out_t``.

  Codec lane controller ``idn_codec_lane_ctrl #(CFG, codec_job_t, syn_t, buf_req_t,
  buf_rsp_t)``, one per lane, wraps one ``idn_bch_encsyn``:

  ============================ ===== ===================================================
  job_valid_i/ready_o          in    codec_job_t (ENC only) with its context
  job_i, job_ctx_i             in
  buf_req_valid_o/ready_i      out   the lane's buffer port
  buf_req_o                    out
  buf_rsp_valid_i, buf_rsp_i   in
  rx_valid_i/ready_o [B]       in    receive banks, passed to the lane (below)
  rx_data/first/last/t_i [B]   in
  rx_seq_i [B]                 in    sector number of the bank's words
  rx_flush_i [B]               in    level: drop the bank's closed sectors' syndromes
  syn_valid_o/ready_i, syn_o   out   syn_t of a received sector (ctx zero), its bank
  syn_bank_o, syn_seq_o        out   and its sector number
  enc_done_valid_o/ready_i     out   ENC: metadata, CRC and parity written to the slot
  enc_done_ctx_o               out
  enc_done_buf_ecc_o           out   a data word read for the encode had a double-bit
                                     buffer error (the codec answers SEC_BUF_ECC)
  ============================ ===== ===================================================

  ENC reads the data words of the slot, inserts the job's metadata, computes the CRC, feeds
  data, metadata and CRC to the lane and writes the buffer words from byte ``sector_bytes``
  on (metadata, CRC, parity, zero pad to the slot end of the codeword). The check data of
  a decode sector (``lane_chk_t``: CRC computed over the received data and metadata, CRC
  field as received) comes from the channel's ``idn_codec_rx_chan``, which also zeroes the
  bits past the codeword in the final lane word.

  Internal stages (each its own module): ``idn_bch_encsyn`` (combined encoder and syndrome
  lane), ``idn_codec_lane_ctrl`` (buffer reads and writes, CRC, metadata insertion, masking of
  the final word), ``idn_kes_pool`` with ``idn_kes_ibm`` solvers, ``idn_chien_pool`` with
  ``idn_chien`` engines, ``idn_corr`` (correction and check).

Combined encoder and syndrome lane ``idn_bch_encsyn``
  ``#(CFG, syn_t)``

  ============================ ===== ===================================================
  start_valid_i/ready_o        in    begin a sector
  start_t_i                    in    t of the (encode) sector
  in_valid_i/ready_o           in    lane words of the message
  in_data_i [lane_bits]        in
  in_last_i                    in
  par_valid_o/ready_i          out   encode: parity words, first parity bit in bit 7 of
  par_data_o [lane_bits]       out   byte 0; the final word zero past P(t)
  par_last_o                   out
  rx_valid_i/ready_o [B]       in    receive bank b: codeword lane words (final word zero
  rx_data_i [B]                in    past n), first and last word of the sector and its t
  rx_first_i, rx_last_i [B]    in    on every word; ready is the bank's grant
  rx_t_i [B]                   in
  syn_valid_o/ready_i, syn_o   out   syn_t, syn[i] = S(i+1), i = 0..2 t_max-1, entries
  syn_bank_o                   out   above 2t zero; zero = all 2t are zero; ctx zero (the
                                     codec names it); the bank of the sector
  ============================ ===== ===================================================

  An encode sector's start is accepted before its first word; words stream one per cycle
  with no bubble inside a sector or between sectors. Encode and receive words are taken in
  the same cycle (separate matrices); the banks share the residue matrix round-robin.

Key equation solver pool ``idn_kes_pool``
  ``#(CFG, syn_t, loc_t)``: ``syn_valid_i/ready_o, syn_i``; ``loc_valid_o/ready_i, loc_o``.
  Zero-syndrome sectors never enter the pool: the codec top sends them straight to the
  correction unit; every other sector enters it, whatever its zero count. ``sigma[k]`` is
  the coefficient of ``x^k`` of the reversed error locator
  ``sigma~(x) = x^v Lambda(1/x)``, v = ``degree``; its roots ``alpha^j`` are the error degrees
  ``j``. ``fail`` is set when the degree exceeds t or when the locator's leading coefficient
  Lambda[L] is zero. Results leave in any order, matched by
  ``ctx``.

Chien search pool ``idn_chien_pool``
  ``#(CFG, loc_t, chien_out_t)``: ``loc_valid_i/ready_o, loc_i``;
  ``out_valid_o/ready_i, out_o``. For each locator: zero or more group entries with
  ``done = 0``, in descending order: ``pos`` = codeword bit index of the group's lowest bit
  (a multiple of ``chien_par``, so the group lies inside buffer word
  ``pos / axi_data_bits``), ``mask`` bit ``k`` = an error at codeword bit ``pos + k``
  (never all zero), ``count`` = the group's roots; then one entry with ``done = 1``,
  ``count`` = roots found, ``fail`` = locator failed, root count differs from the degree, or
  a root lies in the pad. Entries of different contexts may interleave, from at most
  ``chien_engines`` contexts open at once; a context's done entry comes after all its
  groups.

Correction and check ``idn_corr``
  Receives the lane controller's per-sector check data (``lane_chk_t``: computed CRC and
  stored CRC), the Chien stream (with a done-only entry for a sector sent straight to
  release), and the job with its threshold flag (``job_under_i``: zero count at most
  ``erased_thresh``); flips error bits in the buffer by read-modify-write a whole group mask
  at a time, updates the computed CRC linearly from each group mask and the stored CRC for
  each corrected CRC bit, and produces ``codec_rsp_t``. A sector that decodes (CRC good) is
  CLEAN or CORRECTED whatever its zero count; one that fails to decode is ERASED (its
  codeword bytes set to 0xFF) when its flag is set, else UNCORR or CRC_ERR, leaving its slot
  holding the data as read from the flash (doc/units/corr.rst, "Per-sector status").
  ``corrected`` is 0 for every status but CLEAN and CORRECTED.

AXI DMA master ``idn_dma``
  ``#(CFG, axi_req_t, axi_rsp_t, dma_rd_req_t, dma_rd_rsp_t, dma_wr_req_t, dma_wr_rsp_t,
  buf_req_t, buf_rsp_t)``

  ============================ ===== ===================================================
  regs_i                       in    idn_regs_t (timeout_axi)
  axi_timeout_o                out   pulse per AXI transaction past its time-out (to
                                     idn_regfile.axi_timeout_i and, at the top, OR-ed
                                     into err_set[ERR_AXI_TIMEOUT])
  axi_stall_o [AXI_STALL_BITS] out   pulses (registered) to idn_regfile.axi_stall_i:
                                     AXI_STALL_AR, _AW, _W from cdc_stall_i, AXI_STALL_RID
                                     and _WID from the engines' ID waits
  cdc_stall_i [3]              in    idn_axi_cdc.s_stall_o
  cdc_ar_acc_i [AXI_ACC_BITS]  in    idn_axi_cdc.s_ar_acc_o (Gray); the read engine
                                     starts a burst's response time-out once this count
                                     has passed the burst's place in the AR order
  cdc_aw_acc_i [AXI_ACC_BITS]  in    idn_axi_cdc.s_aw_acc_o, the same for AW
  cdc_w_acc_i [AXI_ACC_BITS]   in    idn_axi_cdc.s_w_acc_o (Gray): the write engine
                                     starts a burst's response time-out once this count
                                     and cdc_aw_acc_i have both passed its place (its AW
                                     and its last W beat taken by the host)
  rd_req_valid_i/ready_o       in    dma_rd_req_t: DESC_RD (addr, count) or H2B
  rd_req_i                     in
  rd_rsp_valid_o/ready_i       out   dma_rd_rsp_t: one per descriptor (DESC_RD, last on
  rd_rsp_o                     out   the final one) or one per H2B job (after its data is
                                     written to the buffer); resp = worst AXI response
  wr_req_valid_i/ready_o       in    dma_wr_req_t: B2H or CPL_WR
  wr_req_i                     in
  wr_rsp_valid_o/ready_i       out   dma_wr_rsp_t of a B2H job: after every B response
  wr_rsp_o                     out   of the job; buf_ecc if a buffer word had ecc_err
  cpl_rsp_valid_o/ready_i      out   dma_wr_rsp_t of a CPL_WR job: after its B response,
  cpl_rsp_o                    out   never behind a B2H response
  bufw_req_valid_o/ready_i     out   buffer writes (H2B)
  bufw_req_o                   out
  bufr_req_valid_o/ready_i     out   buffer reads (B2H)
  bufr_req_o                   out
  bufr_rsp_valid_i, bufr_rsp_i in
  axi_req_o, axi_rsp_i         out   AXI4 master in the core domain (to idn_axi_cdc)
  ============================ ===== ===================================================

  H2B and B2H move ``len`` granules between slot byte 0 onward and scatter offset
  ``sg_off`` granules onward; with ``meta`` one more granule, at scatter offset
  ``meta_off``, follows in the slot (the sector's metadata at byte ``sector_bytes``).
  Bursts are INCR, full width, never cross 4 KiB, at most 256 beats; read IDs below
  ``axi_max_reads`` and write IDs below ``axi_max_writes``, each ID used by one burst at a
  time. B2H bursts hold at most ``axi_max_writes - DMA_CPL_IDS`` write IDs at once (the
  others stay for completion bursts), and B2H and CPL_WR jobs have job entries of their
  own. A CPL_WR entry on a bus narrower than 128 bits is written as the beats after
  dword 0, then, after their B response, the dword-0 beat in a burst of its own.
  Completion bursts take the AW register before B2H bursts, so a B2H burst waiting for a
  data ID never holds one. A read is timed from the host's acceptance of its address, a
  write from the host's acceptance of both its address and its last W beat (the bridge's
  handshake counts); a transaction past ``timeout_axi`` ends its job (``resp``
  SLVERR, ``timeout`` set; for DESC_RD the burst's descriptors) and its ID stays reserved
  until its late response, which is dropped (doc/units/dma.rst, "AXI response time-out
  and ID quarantine"). ``AXI_ACC_BITS`` is ``idn_cfg_pkg::dma_acc_bits(CFG)`` (7
  datacenter, 5 boot). A job's wait for a free ID is timed only while every transaction
  of its engine has been taken by the host: IDs held by addresses or write data still
  queued towards the host are a ready wait, which the bridge reports (``AXI_STALL_AR``,
  ``_AW``, ``_W``), and come back once the host takes them; so ``AXI_STALL_RID`` and ``_WID`` mean IDs held by transfers
  whose responses do not come.

Front end ``idn_frontend``
  ``#(CFG, dma_rd_req_t, dma_rd_rsp_t, dma_wr_req_t, dma_wr_rsp_t, sched_cmd_t,
  nand_done_t, codec_job_t, codec_rsp_t)``

  ============================ ===== ===================================================
  regs_i, reg_cmd_i            in    idn_regs_t, idn_reg_cmd_t (doorbells, abort)
  status_o                     out   idn_fe_status_t
  dma_rd_req_*/dma_rd_rsp_*    out   DMA read jobs (descriptor fetch, program data)
  dma_wr_req_*/dma_wr_rsp_*    out   DMA write jobs (read data, completions), B2H
                                     responses
  dma_cpl_rsp_valid_i/ready_o  in    CPL_WR responses (always accepted)
  dma_cpl_rsp_i                in
  sched_cmd_valid_o/ready_i    out   sched_cmd_t to the die scheduler
  sched_cmd_o                  out
  sched_abort_valid_o/ready_i  out   abort by tag into the scheduler, held until taken
  sched_abort_tag_o            out
  nand_done_valid_i/ready_o    in    nand_done_t from the scheduler
  nand_done_i                  in
  enc_job_valid_o/ready_i      out   codec_job_t encode jobs
  enc_job_o                    out
  codec_rsp_valid_i/ready_o    in    codec_rsp_t
  codec_rsp_i                  in
  alloc_req_o                  out   frame allocation (programs), one frame, held until
                                     the grant
  alloc_die_o                  out   die of the program, held with the request
  prog_credit_i [num_dies]     in    the buffer manager's program credit per die
  alloc_gnt_i, alloc_frame_i   in
  free_valid_o/ready_i         out   frame release (reads, after the host copy)
  free_frame_o                 out
  abort_miss_o                 out   pulse: an abort that can be neither applied nor
                                     held (its tag's pending abort already set, or a
                                     tag past num_tags)
  cpl_frozen_o                 out   completion ring frozen after a failed write
  cpl_err_slot_o               out   the completion slot whose write failed
  desc_err_valid_o             out   a descriptor fetch failed, first failed descriptor
                                     of its job, or a descriptor dropped for an
                                     uncorrectable header word (pulse)
  desc_err_ring_o, _index_o    out   its ring and index
  reissue_o [num_channels]     out   pulse per channel: a read a channel reset cut was
                                     issued again (``idn_regfile.reissue_i``)
  abort_late_o                 out   pulse: a late abort (its tag's completion queued,
                                     or written and not yet consumed); neither applied
                                     nor held
  ctrl_ecc_fix_o               out   pulse: one corrected command-memory word (a count
                                     of corrections, one per cycle)
  desc_drop_o                  out   [7:0] descriptors dropped in this cycle (failed or
                                     cut fetches, uncorrectable header words)
  ============================ ===== ===================================================

  Sub-units: ``idn_fe_fetch`` (weighted round-robin ring fetch with prefetch),
  ``idn_fe_desc_err`` (reports of failed descriptor fetches), ``idn_fe_ctrl``
  (validation and dispatch; a descriptor whose tag has an abort pending completes
  ``ST_ABORTED``), ``idn_fe_prog`` (program frame allocation and host copies),
  ``idn_fe_abortq`` (scheduler aborts, a pending bit per tag), ``idn_fe_tagtab`` (tag
  table, with the pending abort bit per tag), ``idn_fe_flow`` (per-command flow, with
  ``idn_recovery``: retry, status failure, time-out and AXI error decisions),
  ``idn_fe_order`` (block order from acceptance), ``idn_fe_schedq`` (per-die
  scheduler-command lists), ``idn_fe_cpl`` (completion writer with phase bit).

Register file ``idn_regfile``
  ``#(CFG, apb_req_t, apb_rsp_t)``, ports in this order: ``apb_req_i, apb_rsp_o`` (core
  domain, after ``idn_apb_cdc``), ``regs_o``, ``reg_cmd_o``, ``fe_status_i``; fault reports
  (core domain): ``chan_rst_i [num_channels]`` (pulse: channel c starts a channel reset;
  sets ``ERR_CAUSE.CHAN_RESET`` and bit c of ``REG_ERR_CHAN``), ``desc_err_valid_i`` with
  ``desc_err_ring_i [1:0]`` and ``desc_err_index_i`` (a descriptor whose fetch ended with an
  AXI error, into ``REG_DESC_ERR``), ``cpl_err_valid_i`` with ``cpl_err_slot_i`` (a
  completion slot whose write failed, into ``REG_CPL_ERR``; ``idn_top`` drives the valid
  with the front end's level ``cpl_frozen_o``), ``buf_ecc_corr_i [buf_banks]`` (pulse per
  bank: a corrected single-bit buffer error, counted in ``REG_STAT_BUF_ECC``),
  ``buf_ecc_err_i [buf_banks]`` (pulse per bank: a double-bit buffer error, sets
  ``ERR_BUF_ECC``), ``die_offline_i [num_dies]`` (level per global die
  ``c * dies_per_channel + d`` from the sequencers' ``die_offline_o``: read in
  ``REG_DIE_OFFLINE``, a rising edge sets ``ERR_DIE_OFFLINE``), ``die_online_o [num_dies]``
  (one-cycle pulse of the bits written as 1 to ``REG_DIE_ONLINE``, into the sequencers'
  ``die_online_i``), ``abort_miss_i`` (pulse, the front end's ``abort_miss_o``, counted in
  ``REG_STAT_ABORT_MISS``), ``codec_pair_err_i`` (pulse, the codec's ``pair_err_o``, sets
  ``ERR_CODEC_PAIR``), ``flush_timeout_i [num_channels]`` (pulses, the adapters'
  ``flush_timeout_o``, set ``ERR_FLUSH``); then ``irq_cpl_o``, ``irq_err_o`` (core domain,
  level). The cause bits ``ERR_DESC_AXI`` and ``ERR_CPL_AXI`` come through
  ``fe_status_i.err_set``. ``idn_top`` drives every one of these inputs from its unit.

Clock-domain bridges
  ``idn_apb_cdc #(apb_req_t, apb_rsp_t)``: ``s_clk_i, s_rst_ni, s_req_i, s_rsp_o`` (host),
  ``m_clk_i, m_rst_ni, m_req_o, m_rsp_i`` (core). ``idn_axi_cdc #(CFG, axi_req_t, axi_rsp_t,
  axi_ax_t, axi_w_t, axi_b_t, axi_r_t)``: ``s_clk_i, s_rst_ni, s_req_i, s_rsp_o`` (core),
  ``s_timeout_axi_i``, ``s_stall_o``, ``s_ar_acc_o``, ``s_aw_acc_o``, ``s_w_acc_o`` (core,
  below),
  ``m_clk_i, m_rst_ni, m_req_o, m_rsp_i`` (host), one asynchronous FIFO per channel.

  ============================ ===== ===================================================
  s_timeout_axi_i [32]         in    ``regs.timeout_axi``, sent to the host domain by an
                                     ``idn_hs_sync`` whenever it changes
  s_stall_o [3]                out   pulse (``idn_pulse_sync``): a host-side AR, AW or W
                                     valid waited past the time-out in host cycles, once
                                     per wait, bits ``AXI_STALL_AR``, ``_AW``, ``_W``; to
                                     ``idn_dma.cdc_stall_i``
  s_ar_acc_o [AXI_ACC_BITS]    out   host-side AR handshakes modulo 2**AXI_ACC_BITS,
                                     Gray-coded in a host register, through ``idn_sync``;
                                     to ``idn_dma.cdc_ar_acc_i``
  s_aw_acc_o [AXI_ACC_BITS]    out   the same for AW, to ``idn_dma.cdc_aw_acc_i``
  s_w_acc_o [AXI_ACC_BITS]     out   the same for the last W beat of each burst (W
                                     bursts follow AW order), to ``idn_dma.cdc_w_acc_i``;
                                     a port beyond the table of "Host-side AXI ready
                                     timing", so that a write whose data is still queued
                                     in the bridge is not timed as a missing response
  ============================ ===== ===================================================

Top ``idn_top``
  ``#(CFG, axi_req_t, axi_rsp_t, apb_req_t, apb_rsp_t, phy_tx_t, phy_rx_t)``

  ============================ ===== ===================================================
  clk_i, rst_ni                in    core clock and reset
  hclk_i, hrst_ni              in    host clock and reset
  axi_req_o, axi_rsp_i         out   AXI4 master (host domain)
  apb_req_i, apb_rsp_o         in    APB4 slave (host domain)
  irq_cpl_o, irq_err_o         out   interrupts (host domain, level)
  phy_tx_valid_o [C]           out   per channel PHY interface (core domain)
  phy_tx_o [C]                 out
  phy_tx_credit_i [C]          in
  phy_rx_i [C]                 in
  phy_rb_n_i [C]               in    [dies_per_channel] R/B, asynchronous
  ============================ ===== ===================================================

  ``idn_top_datacenter`` and ``idn_top_boot`` bind the two shipped configurations.

PHY interface protocol
----------------------

The digital NAND PHY interface of each channel, between ``idn_phy_adapter`` and the PHY
(a testbench model here):

* Transmit entries. Each core cycle the adapter may push one ``phy_tx_t`` entry
  (``phy_tx_valid_o``). The PHY keeps a transmit FIFO of ``phy_tx_credits`` entries (8 in
  both configurations), plays
  exactly one entry per core cycle on the NAND bus in order, and returns one credit
  (``phy_tx_credit_i`` high for one cycle) per entry played. The adapter starts with
  ``phy_tx_credits`` credits and never pushes without one. One entry is one bus cycle of
  four beats; idle time is sent as entries with no strobes, so every gap the sequencer or
  the adapter times (``t_wc``, ``POP_WAIT``) is an exact number of played entries. With its
  FIFO empty the PHY keeps the bus idle with the last ``ce_n``.
* In an entry: ``ce_n[d]`` low selects die ``d`` for the whole entry; ``cle = 1``: each beat
  with ``we`` set is a command byte; ``ale = 1``: each beat with ``we`` set is an address byte;
  ``cle = ale = 0`` with ``we`` set: data bytes into the die (program data, feature
  parameters); ``re`` set: one byte read from the die per set beat. ``we`` and ``re`` are never
  both non-zero in an entry, and ``cle`` and ``ale`` are never both set. Beats play in order
  0, 1, 2, 3. ``dq_oe`` is high when ``dq`` drives bytes to the die. ``dqs_gate`` is high in
  every entry of a read window (from the first ``re`` entry to the last).
* Receive. Each byte requested by an ``re`` beat comes back on ``phy_rx_i`` a fixed number of
  cycles after its entry is played (the PHY's receive latency, at least one cycle), in
  request order, with ``valid[b]`` set for the beats that carry a byte (beat 0 first). The
  adapter cannot stall this stream: it requests only bytes it has room for.
* ``rb_n`` is the die's ready/busy pin, asynchronous to ``clk_i`` (low while busy).
* Timing registers are in core cycles (played entries): ``t_wc`` is the minimum spacing from
  one command or address cycle to the next; ``t_adl`` from the last address cycle to the first
  data-in byte; ``t_whr`` from a command cycle to the first ``re`` of its status or data;
  ``t_rhw`` from the last ``re`` to the next command cycle; ``t_wb`` from a confirm command to
  the first status poll; ``t_ccs`` from a change-column confirm to its first data byte;
  ``t_rr`` from ready to the first ``re``; ``t_feat`` from the last feature parameter to the
  next command; ``t_dbsy`` the dummy busy after a two-plane first-plane confirm.

XOR parity
----------

Shared fields of the XOR parity across dies (doc/units/xor.rst gives the behaviour):

* ``desc_t.rsvd2`` (descriptor dword 2 bits [31:25], type ``idn_enc_pkg::desc_xor_t``):
  ``idx`` [26:25], the stripe id of a program or parity program, the stripe-table entry of
  a read or rebuild; ``arg`` [31:27], by opcode: PROGRAM bit 0 ``XOR_ARG_ADD`` (a data page
  of stripe ``idx``), READ bit 0 ``XOR_ARG_AUTO`` (rebuild the sectors that stay failed
  after the retries), XOR_PARITY the number of data pages, REBUILD zero. The member keeps
  the name ``rsvd2`` while the front end still reads it under that name.
* Opcodes ``DESC_OP_REBUILD`` (5) and ``DESC_OP_XOR_PARITY`` (6).
* ``cpl_t`` dword 0: bit 25 ``xor_rebuild`` (the data was rebuilt from its stripe), bits
  30:26 ``xor_info`` (the ``xor_cause_e`` with ``ST_XOR_ERROR``; the die of the first
  member page that stopped a sector's rebuild otherwise). Status ``ST_XOR_ERROR`` (0Ch).
* ``xor_cause_e``, ``xor_cmd_e``, ``xor_rsp_e`` in ``idn_enc_pkg``; ``xor_cmd_t`` and
  ``xor_rsp_t`` from ``IDN_TYPEDEF_XOR(CFG)`` (part of ``IDN_TYPEDEF_ALL``).

XOR unit ``idn_xor``
  ``#(CFG, xor_cmd_t, xor_rsp_t, buf_req_t, buf_rsp_t, codec_job_t)``; not yet
  instantiated in ``idn_top``.

  ============================ ===== ===================================================
  cmd_valid_i/ready_o, cmd_i   in    xor_cmd_t from the front end
  rsp_valid_o/ready_i, rsp_o   out   xor_rsp_t to the front end
  tap_valid_i, tap_i           in    buf_req_t of each accepted write of the DMA's
                                     buffer write port (H2B), no ready
  enc_valid_i, enc_i           in    codec_job_t of each encode job the codec accepts,
                                     no ready
  buf_req_valid_o/ready_i      out   the unit's buffer port: reads (absorbs), writes
  buf_req_o                    out   (parity and rebuilt sectors)
  buf_rsp_valid_i, buf_rsp_i   in
  init_done_o                  out   accumulators cleared after reset
  stripe_open_o [S]            out   stripe status, one bit per open stripe
  stripe_closing_o [S]         out
  stripe_broken_o [S]          out
  rebuild_busy_o [R]           out   rebuild context status
  parity_done_o                out   pulse: a parity page read out
  sector_rebuilt_o             out   pulse: a rebuilt sector written
  err_o                        out   pulse: a command refused or ended with a cause
  ============================ ===== ===================================================

  At the top (design): buffer port ``C + L + 3``; the tap from the DMA's buffer write
  port (``C + L + 1``); the encode tap from the front end's encode-job handshake.
