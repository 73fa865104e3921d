XOR parity across dies
======================

``idn_xor`` (``rtl/xor``) keeps the parity of stripes of pages written across dies and
rebuilds a page of a stripe from the others. This chapter is its specification: the stripe
model and its limits, the descriptor, completion and register fields, where the
accumulators live and what they cost, the behaviour on every path, and the unit's ports,
latency and handshakes, from which its bench is written. The unit is built and checked on
its own (``make lint``, ``make elab``); it is not yet instantiated in ``idn_top``. The
integration at the top ("Integration at the top", below) is a design for the front end,
the DMA and the buffer manager, not yet built.

Stripe model
------------

* A stripe is a set of pages on distinct dies: up to ``dies - 1`` data pages and one parity
  page. The parity page holds, for each sector ``k`` of the page, the XOR of sector ``k`` of
  every data page, taken over the sector's data and metadata before encoding
  (``sector_bytes + meta_bytes`` bytes). The parity page is then encoded and programmed
  like any page, at its own t: it is itself BCH protected, with its own CRC.
* Firmware opens a stripe by adding its first data page to it, adds program descriptors
  to it in any order on any ring (``XOR_ARG_ADD`` with the stripe id), and closes it with a
  parity-program descriptor (opcode ``DESC_OP_XOR_PARITY``) that carries the stripe id and
  the number of data pages. The close waits until that many data pages have been added and
  their data has been accumulated, then the parity page is read out of the accumulator into
  the parity program's frame and programmed. The read-out clears the accumulator; the
  stripe id is then free for the next stripe.
* Every page of a stripe is a whole page (every sector, as for any program) of one plane;
  two-plane merging and cache programs are those of ordinary programs.
* Rebuild. A rebuild descriptor (opcode ``DESC_OP_REBUILD``) names the page to rebuild
  (die, block, page, sector mask, t and the scatter list of the host buffer, as a read) and
  a stripe-table entry (a register, below) that lists the dies of the stripe. The stripe's
  pages share the block and page address (one page per die, as firmware lays out
  superpages). The block reads the same block and page of every other die of the entry
  with ECC (reads on different dies run in parallel), XORs the corrected sectors, in any
  order, into a rebuild accumulator, and delivers each rebuilt sector (data and, with
  ``meta_en``, metadata) to host memory when all members have contributed to it. The
  completion says that the data was rebuilt.
* Automatic rebuild. A read with ``XOR_ARG_AUTO`` whose sectors stay failed
  (uncorrectable, CRC error, buffer ECC error) after its retries rebuilds those sectors
  from the stripe-table entry ``idx``; the sectors read well were delivered already.
* A rebuild that meets a second failed page (a member sector that stays failed after its
  retries, a member read that times out or is flushed, or a buffer ECC error on a member
  word) rebuilds the sectors it can and completes with an error that names the first such
  member die.

Limits per configuration
------------------------

The limits follow from the configuration (``rtl/xor/idn_xor_pkg.sv``): one open stripe per
four dies, at most four; one rebuild at a time; four stripe-table entries (the descriptor's
two-bit index).

================================== ===================== =====================
item                               datacenter            boot
================================== ===================== =====================
open stripes ``S``                 4                     1
rebuilds at a time ``R``           1                     1
stripe-table entries               4                     4
pages per stripe                   2 .. 32 (1 .. 31      2 .. 4 (1 .. 3 data
                                   data, 1 parity)       pages, 1 parity)
XOR words per sector ``XW``        17 (1,036 bytes)      66 (524 bytes)
data words per sector ``DW``       16                    64
bytes used of word ``XW - 1``      12                    4
accumulator entry (one page)       16 x 17 = 272 words   4 x 66 = 264 words
accumulator RAM (``S + R``         1,360 x 512 bits      528 x 64 bits
entries)                           (696,320 bits)        (33,792 bits)
address-record RAM (``S`` pages)   64 x 96 bits          4 x 96 bits
================================== ===================== =====================

``XW = ceil((sector_bytes + meta_bytes) / word_bytes)`` and ``DW = sector_bytes /
word_bytes``: word ``w < DW`` holds data, words ``DW .. XW - 1`` hold the metadata bytes
(byte ``sector_bytes + i`` of the slot is metadata byte ``i``). Bytes of word ``XW - 1``
past the metadata (CRC, parity or padding in a slot) are never accumulated (a constant
byte mask), and a read-out writes them as zero.

Descriptor fields
-----------------

Dword 2 bits [31:25] (``desc_t.rsvd2``, of type ``desc_xor_t``: ``arg`` in [31:27], ``idx``
in [26:25]; the member keeps its old name while the front end reads it so), and two
opcodes:

============================ ============================================================
field                        meaning
============================ ============================================================
``idx`` [26:25]              program and parity program: the stripe id (below ``S``);
                             read and rebuild: the stripe-table entry
``arg`` [31:27]              by opcode, below
``DESC_OP_REBUILD`` (5)      rebuild the page named by die, block, page and mask into the
                             scatter list (ECC only; t is the data pages' t); ``arg``
                             zero
``DESC_OP_XOR_PARITY`` (6)   program the parity page of stripe ``idx`` at the
                             descriptor's die, block, page and t; ``arg`` = the number
                             of data pages (1 .. ``dies - 1``); no host data (the scatter
                             list is ignored), ``raw`` and ``meta_en`` zero, mask full
============================ ============================================================

``arg`` of a PROGRAM: bit 0 (``XOR_ARG_ADD``, dword 2 bit 27) the page is a data page
of stripe ``idx``; bits 4:1 zero. Of a READ: bit 0 (``XOR_ARG_AUTO``) rebuild the
sectors that stay failed after the retries from stripe-table entry ``idx``; bits 4:1
zero. ERASE and RESET ignore both fields. A raw program or read with a non-zero
``arg`` is refused.

Validation by the front end (after the existing checks, first failure wins; the completion
carries ``ST_XOR_ERROR`` with the cause in ``xor_info``): ``XE_BAD_INDEX`` (stripe id at or
above ``S``); ``XE_BAD_FIELDS`` (reserved bits of ``arg`` set, raw with XOR, a parity
program with ``meta_en`` or a count of 0 or above ``dies - 1``); ``XE_TABLE`` (a rebuild or
an automatic-rebuild read whose table entry does not list its die or lists fewer than two
dies).

Completion fields
-----------------

Dword 0 bits [30:25] (``cpl_t.xor_info``, ``cpl_t.xor_rebuild``), and one status:

============================ ============================================================
field                        meaning
============================ ============================================================
``xor_rebuild`` [25]         the command's data was rebuilt from its stripe (a rebuild, or
                             a read with ``XOR_ARG_AUTO`` that rebuilt sectors); with
                             ``ST_SUCCESS`` every selected sector was delivered
``xor_info`` [30:26]         with ``ST_XOR_ERROR``: the cause (``xor_cause_e``); with
                             ``xor_rebuild`` and another status than ``ST_SUCCESS``: the
                             die of the first member page that stopped the rebuild of a
                             sector (``failed_mask`` lists the sectors not rebuilt);
                             zero otherwise
``ST_XOR_ERROR`` (0Ch)       the XOR part of the command failed; nothing was programmed
                             (a parity program) or the page was not added (a data page,
                             which is then not programmed either)
============================ ============================================================

Causes (``idn_enc_pkg::xor_cause_e``): ``XE_NONE`` (0), ``XE_BAD_INDEX`` (1),
``XE_BAD_FIELDS`` (2), ``XE_DUP_DIE`` (3: the die of a data page is already in the stripe,
or the parity die is one of its data dies), ``XE_COUNT`` (4: more data pages than the
close's count, or a second close), ``XE_BROKEN`` (5: a data page of the stripe was stopped
after its data was accumulated, so the parity would not match the flash), ``XE_DROPPED``
(6: the stripe was dropped while its close waited), ``XE_TABLE`` (7), ``XE_BUF_ECC`` (8:
a member word of a rebuild had a double-bit buffer error).

Registers (described, not built)
--------------------------------

Not in ``rtl/regs/idn_regs.rdl`` yet; added with the integration. Addresses are assigned
there.

* ``XOR_TABLE_MASK[k]``, k = 0..3 (RW): bit ``d`` set when die ``d`` holds a page of the
  stripe (data or parity). ``XOR_TABLE_T[k]`` (RW): [6:0] t of the data pages, [14:8] t of
  the parity page, [20:16] the parity die. Firmware loads an entry before it posts a
  rebuild or an automatic-rebuild read that names it, and changes it only while no command
  naming it is in flight (as for the opcode table).
* ``XOR_STATUS`` (RO): [3:0] stripe open (a data page added or a close accepted), [7:4]
  stripe closing (close accepted, waiting for its data pages), [11:8] stripe broken,
  [16] rebuild busy, [31] accumulators cleared after reset (``init_done_o``).
* Counters (RO, wrap): ``XOR_STAT_PARITY`` parity pages read out, ``XOR_STAT_REBUILT``
  sectors rebuilt, ``XOR_STAT_ERR`` XOR commands refused or ended with a cause.

Where the accumulators live
---------------------------

In a RAM of the XOR unit (``idn_ram_2p``, one read and one write per cycle), one entry of
one page (``page_sectors x XW`` words of ``axi_data_bits``) per open stripe and per
rebuild, and a small RAM of the address records (metadata built by the front end when a
program has no ``meta_en``), one ``8 meta_bytes``-bit word per sector of each open
stripe.

At the program figure (24 bytes per cycle from AXI, datacenter): 0.375 data words per
cycle reach the buffer through the DMA's buffer write port (peak one per cycle, the DMA's
R path). The unit takes a copy of each (the tap) and does one read-modify-write of its own
RAM per word: 0.375 of the RAM's one operation per cycle, with no buffer or AXI cycle, and
it never stalls the DMA. The address records cost one operation of the small RAM per
sector (0.023 per cycle). The parity read-out adds ``page_sectors x XW`` buffer writes per
stripe (272 datacenter), 1/n of the stripe's data traffic for n data pages, and then the
parity page is encoded and programmed like a data page (1/(n+1) of the flash program
bandwidth, the price of the parity itself).

The other places, for the record:

* Buffer frames reserved per open stripe: each program word costs a read and a write of
  the accumulator frame besides its own write (0.75 more words per cycle on a buffer whose
  program path uses 1.2), and one buffer port with two accesses per word follows the DMA
  at 0.5 words per cycle at most, so the program path would stall or need two ports and a
  reorder of the read latency; it also takes ``S`` frames of 24 (datacenter), and boot has
  four frames, the least a two-plane read and program need.
* Host memory through the DMA: a read and a write of the accumulator over AXI per word
  would turn the 24 bytes per cycle of program data into 72 (48 of reads), against 80 per
  core cycle on the bus that also carries the reads' 26, with a round trip of about 125
  host cycles per read-modify-write.

Cost: 0.68 Mbit in datacenter (18 % of the 3.8 Mbit sector buffer with its check bits),
34 kbit in boot; the address-record RAM 6,144 and 384 bits. The accumulator words carry no
check bits: a stored-bit error is not detected (known limit).

Behaviour on every path
-----------------------

Every stripe resource (the stripe id with its accumulator entry, the rebuild context, the
frames the unit writes or reads) is returned on every path:

* Completion: a stripe is freed by its read-out (``XRSP_PARITY``); a rebuild context by
  ``XRSP_RB_END``. A data page's frame is unbound by ``XCMD_ADD_END``.
* Abort. A data page aborted after ``XCMD_ADD`` (stopped in the front end: abort or AXI
  error before its scheduler command) is ended with ``XCMD_ADD_END`` and ``keep = 0``: its
  data may be in the accumulator, so the stripe is broken, its close answers ``XE_BROKEN``
  (the accumulator is cleared by a discard pass) and nothing is programmed. A data page
  dropped later (NST_ABORTED from a die queue, a program FAIL, a time-out or a flush) was
  accumulated: the parity is that of the data firmware posted, and firmware learns from the
  page's own completion that its page is not on the flash. A parity program aborted while
  its close waits: the front end sends ``XCMD_DROP``; the unit waits until no data page of
  the stripe is bound, clears the entry and answers ``XRSP_DROP`` (completion
  ``ST_ABORTED``). A parity program aborted after its read-out is an ordinary program (its
  frame is the front end's). Firmware that drops a stripe also aborts its data programs
  still in flight. A rebuild aborted: its member reads run to their end or are dropped as
  any read; the front end sends ``XCMD_RB_END`` once all have ended.
* AXI error. On a data page's host copy: as an abort (``keep = 0``, stripe broken). On a
  rebuild's host copy of a rebuilt sector: the rebuild completes ``ST_AXI_ERROR``; the unit
  is not involved.
* Channel reset. A member read ended by a time-out or a flush: the front end sends
  ``XCMD_RB_FAIL`` with the member's die and the sectors it did not deliver; those sectors
  are not rebuilt. A data page's program flushed after its data was accumulated: as a
  program FAIL above.
* Reset (``rst_ni``): every stripe and rebuild is forgotten; the unit clears both RAMs
  (one word per cycle, ``init_done_o`` when done) before it accepts a command.
* Bounded waits. The unit's own waits end by themselves: a buffer access waits for the
  buffer's round robin, a read-out for the buffer port, an absorb for the read data. A
  close waits for data pages that firmware posts: the count is firmware's, and an abort of
  the parity program ends the wait.
* Cache program. A parity program leaves the read-out as an ordinary program with its
  frame: it may chain as a cache program or merge as a two-plane program with a program of
  its die. The data pages chain and merge as any program; the unit sees only their data.
* Block-order CAM. A rebuild's member reads are ordinary reads: each keeps command order
  with the programs and erases of its block on its die, so a member read queued behind the
  program of that page reads the programmed data. Firmware rebuilds only stripes whose
  parity program has completed; a member read of an erased page counts as a failed member
  (``XCMD_RB_FAIL``).

Unit ``idn_xor``
----------------

``idn_xor #(CFG, xor_cmd_t, xor_rsp_t, buf_req_t, buf_rsp_t, codec_job_t)``; types from
``IDN_TYPEDEF_XOR(CFG)`` and ``IDN_TYPEDEF_ALL(CFG)``.

============================ ===== ===================================================
port                         dir   meaning
============================ ===== ===================================================
clk_i, rst_ni                in    core clock, reset
cmd_valid_i, cmd_ready_o     in    xor_cmd_t from the front end (valid/ready)
cmd_i                        in
rsp_valid_o, rsp_ready_i     out   xor_rsp_t to the front end (valid/ready)
rsp_o                        out
tap_valid_i                  in    a buffer write of the DMA's H2B port was accepted
tap_i                        in    buf_req_t of that write (we set)
enc_valid_i                  in    an encode job was accepted by the codec
enc_i                        in    codec_job_t of that job
buf_req_valid_o              out   the unit's buffer port (reads for absorbs,
buf_req_ready_i              in    writes for read-outs), valid/ready
buf_req_o                    out   buf_req_t
buf_rsp_valid_i              in    read data, in request order, no ready
buf_rsp_i                    in    buf_rsp_t
init_done_o                  out   both RAMs cleared after reset (level)
stripe_open_o [S]            out   stripe s holds a data page or a close (level)
stripe_closing_o [S]         out   stripe s has a close waiting (level)
stripe_broken_o [S]          out   stripe s lost a data page after its data (level)
rebuild_busy_o [R]           out   rebuild context r started, not yet ended (level)
parity_done_o                out   a parity page was read out (pulse)
sector_rebuilt_o             out   a rebuilt sector was written (pulse)
err_o                        out   a command was refused or ended with a cause (pulse)
============================ ===== ===================================================

Commands (``xor_cmd_t``, kind ``idn_enc_pkg::xor_cmd_e``). Fields not named are zero.
``idx`` is the stripe id (stripe commands) or the rebuild context (rebuild commands);
``tag`` is returned in the response the command causes.

================ =========================================== ===========================
kind             fields and effect                           response
================ =========================================== ===========================
XCMD_ADD         ``idx``, ``die``, ``frame``: the data page  XRSP_ADD (immediate path):
                 of ``die`` in ``frame`` belongs to stripe   XE_NONE, the frame is bound
                 ``idx``; taps of the frame count from the   and the die counted; or a
                 next cycle; the first add opens the stripe  refusal, nothing changes:
                                                             XE_DROPPED (a drop waits),
                                                             XE_COUNT (the stripe is
                                                             ready or busy, or
                                                             added and bound pages reach
                                                             ``dies - 1`` or the waiting
                                                             close's count), XE_DUP_DIE
                                                             (the die is in the stripe)
XCMD_ADD_END     ``idx``, ``frame``, ``keep``: the page's    none (may decide a waiting
                 data and address records are in (every      close or drop, below)
                 H2B word written, every encode job taken),
                 or it was stopped (``keep = 0``: the
                 stripe is broken); the frame is unbound
XCMD_CLOSE       ``idx``, ``die`` (parity die), ``count``    XRSP_READY when decided
                 (data pages, at least 1): the close waits   (below); a second close of
                 until it is decided                         a stripe that has one, or
                                                             of a ready or reading-out
                                                             stripe: XRSP_READY XE_COUNT
                                                             at once, the first close
                                                             unchanged
XCMD_PARITY      ``idx``, ``frame``: read the parity page    XRSP_PARITY (job path)
                 out into every slot of ``frame``, words     after the last buffer write
                 ``0 .. XW - 1``, clearing the entry; only   is accepted; the stripe is
                 for a ready stripe (otherwise XE_COUNT,     free
                 nothing written)
XCMD_DROP        ``idx``: discard the stripe (a waiting or   XRSP_DROP (job path) after
                 decided close included) once no page of it  the clear; the stripe is
                 is bound; a drop of a free stripe, or of a  free; for a free or busy
                 busy one (its read-out or clear queued),    stripe, after the jobs
                 changes nothing                             queued before it
XCMD_RB_START    ``idx`` (context), ``frame`` (output),      none
                 ``mask`` (sectors), ``count`` (members:
                 the pages of the table entry but the
                 lost one, parity included)
XCMD_RB_MEMBER   ``idx``, ``die`` (member), ``slot``: a      XRSP_TAKEN when its words
                 corrected sector of a member read is in     are read (cause XE_BUF_ECC
                 ``slot`` (the sector is the slot's sector   if one had ``ecc_err``: the
                 bits); absorbed into the context            sector fails); then
                                                             XRSP_SECTOR (``slot`` =
                                                             {frame, sector}) when this
                                                             member completed a sector
                                                             of the mask that did not
                                                             fail, after its write
XCMD_RB_FAIL     ``idx``, ``die``, ``mask``: that member     none
                 will not deliver these sectors: they fail
XCMD_RB_END      ``idx``: every member read has ended;       XRSP_RB_END (job path):
                 clear the partial sums, free the context    ``mask`` = sectors of the
                                                             start mask not rebuilt,
                                                             ``die`` = first failed
                                                             member (zero if none),
                                                             cause XE_BUF_ECC if a
                                                             member word had one
================ =========================================== ===========================

A close is decided in the first cycle in which no page of its stripe is bound and the
pages added reach its count. Its cause is, first match: XE_BROKEN (a page was ended with
``keep = 0``), XE_COUNT (more pages added than the count), XE_DUP_DIE (the parity die is a
data die), XE_NONE. With XE_NONE the response goes on the immediate path and the stripe is
ready (it waits for XCMD_PARITY or XCMD_DROP); with a cause the entry is cleared first (a
job) and the stripe is free with the response. A drop is decided likewise when no page is
bound. A sector fails when a member failed it (XCMD_RB_FAIL) or a word of its absorb had
``ecc_err``; the first failing member's die is kept for XRSP_RB_END.

Two response paths, merged round robin into ``rsp_o``: the immediate path (XRSP_ADD, a
XRSP_READY with XE_NONE or a second close's XE_COUNT, the XE_COUNT of an XCMD_PARITY
for a stripe that is not ready) in command order, and the job path
(every other response) in job order, jobs in command order. Each response carries ``idx``
and ``tag`` (the tag of the command it answers; XRSP_SECTOR and XRSP_TAKEN: the
XCMD_RB_MEMBER's; XRSP_READY: the XCMD_CLOSE's).

The front end keeps to: an XCMD_ADD_END for every XCMD_ADD answered XE_NONE, after its
last tap; XCMD_PARITY only after XRSP_READY with XE_NONE; XCMD_RB_START only for a free
context, with ``count`` at least 1; at most one XCMD_RB_MEMBER per member die and sector
of a context; XCMD_RB_END once, after every XCMD_RB_MEMBER of the context (assertions check
each).

Responses (``xor_rsp_t``): ``kind`` (``xor_rsp_e``), ``idx``, ``tag``, ``cause``, ``die``
(XRSP_RB_END), ``slot`` (XRSP_TAKEN: the member slot; XRSP_SECTOR: the rebuilt slot),
``mask`` (XRSP_RB_END).

Accumulate paths:

* Tap: every cycle with ``tap_valid_i``, if the frame of ``tap_i.slot`` is bound to a
  stripe and ``tap_i.word < XW``, the word (masked past the metadata in word ``XW - 1``) is
  XORed into the stripe's entry at sector ``slot``'s sector bits and word ``word``. The tap
  has no ready: one word per cycle is always taken.
* Encode tap: with ``enc_valid_i``, mode ``CODEC_ENC``, ``meta_in_slot`` clear and the
  frame of ``enc_i.slot`` bound, ``enc_i.meta`` is XORed into the address-record entry of
  that stripe and sector. No ready either. (With ``meta_in_slot`` the metadata came through
  the tap, in words ``DW ..``.)
* A read-out word ``w`` of a stripe's sector is the accumulator word, XOR, for
  ``DW <= w < XW``, the sector's address record placed at byte ``sector_bytes``; both are
  cleared.
* Absorb: an XCMD_RB_MEMBER reads words ``0 .. XW - 1`` of the slot and XORs them
  (masked as above) into the context's entry; a sector counts one member per absorb, and
  when the count reaches ``count`` and no member failed it, the sector is read out into
  {frame, sector} and cleared. XCMD_RB_END clears the sectors that hold partial sums.

Latency and handshakes
----------------------

* All handshakes are valid/ready as in doc/interfaces.rst ("Conventions"). ``cmd_ready_o``
  does not depend on ``cmd_valid_i`` or ``cmd_i`` (flops only); it is low until
  ``init_done_o`` and while the job queue or the response space is short. A command takes
  effect at the edge of its handshake. ``rsp_valid_o`` stays high with a stable ``rsp_o``
  until ``rsp_ready_i``.
* XRSP_ADD: ``rsp_valid_o`` one cycle after the command's handshake at the earliest.
* Tap and encode tap: a word taken in cycle t is in the accumulator for every read-out or
  absorb whose command is accepted in cycle t + 1 or later.
* Accumulate pipeline (``idn_xor_rmw``): an operation is taken in cycle t into the stage
  registers and its bank's read address register, reads the RAM in t + 1, its new value is
  formed in t + 2 (the RAM data, or the value being written by one of the two operations
  before it to the same address, forwarded) and written in t + 3; the old value of a
  read-out leaves in t + 3. One operation per cycle; the tap has priority, absorbs and
  read-outs take the cycles it leaves (at the program figure, 0.625 of them).
* Jobs run one at a time in command order: an absorb issues its ``XW`` buffer reads at up
  to one per cycle (at most 6 outstanding, the space of its receive queue) and answers
  XRSP_TAKEN when its last word has entered the accumulate pipeline; a read-out issues its
  words at up to one per cycle and answers when its last buffer write is accepted. An
  absorb of a sector takes ``XW`` + about 5 cycles (buffer read latency), a sector's read-out
  ``XW + 3`` (``XW + 4`` with its address record), with an idle buffer port and no tap.
* After reset: ``init_done_o`` rises ``S + R`` entries x ``page_sectors x XW`` cycles
  after reset (1,360 datacenter, 528 boot); the address-record RAM is cleared in the same
  cycles.

Structure
---------

::

   tap_i, enc_i --> idn_xor_tap (frame lookup, address, byte mask) --port A--+
                                                                             v
   cmd_i --> idn_xor_ctrl --jobs--> idn_xor_engine --port B--> idn_xor_rmw (accumulator)
   rsp_o <-- (stripes, frames,  <--ends--    |   |  --port B--> idn_xor_rmw (address
              contexts, queues)              |   |                           records)
                                 buffer port v   ^ read data

* ``idn_xor_pkg``: limits and sizes. ``idn_xor_typedef.svh``: the job struct.
* ``idn_xor_tap``: the frame binding of the tap's slot (one-hot select over the frames),
  the accumulator address ``(stripe x page_sectors + sector) x XW + word`` (constant
  multiplies) and the byte mask of word ``XW - 1``, registered.
* ``idn_xor_rmw`` (two instances): the RAM in banks of 128 words (one ``idn_ram_2p``
  each, with its own registered read and write address and enable, so that no address net
  drives more than one bank's macros; 11 banks in datacenter, 5 in boot, one for the
  address records), the four-stage read-modify-write pipeline with two forwarding
  registers (the forwarding decided a cycle ahead and registered), and the clear after
  reset.
* ``idn_xor_ctrl``: per stripe its state (free, open, ready, busy), die bitmap, pages
  added and bound, close (count, parity die, tag), drop and broken flags; the frame
  bindings; the job queue (4), the immediate response queue (4) and the job-response
  queue (2) with the round robin.
* ``idn_xor_rbctx`` (in ``idn_xor_ctrl``): per rebuild context its output frame, mask,
  member count, a count per sector, the failed and read-out sectors and the first failed
  die.
* ``idn_xor_engine``: one job at a time; the absorb receive queue (6 words) and the
  read-out queue (5 words: three read-outs in the accumulate pipeline and one queued word
  at one word per cycle) towards the buffer port.

Assertions (at the end of each module): every handshake (valid held, payload stable), no
tap before the clear after reset, addresses in range, no page counted twice in a stripe
(the die bitmap counts the pages), no member sector absorbed twice (an assertion-only
bitmap per context), no member count above the context's, a frame bound once and ended
once by its own stripe, a stripe freed only from busy, job and response queues never
pushed full, buffer read data only for absorb reads in flight, read-out data only while
a read-out runs.

Integration at the top (design, not built)
------------------------------------------

* Buffer: one more word port, ``C + L + 3`` (after the DMA reader): 16 ports in
  datacenter, 7 in boot.
* Tap: the DMA's buffer write port (port ``C + L + 1``) handshake, ``bufw_req_valid &&
  bufw_req_ready`` with ``bufw_req``, into ``tap_valid_i`` and ``tap_i``. Encode tap: the
  front end's encode-job handshake into the codec.
* Front end: validation of the fields above; XCMD_ADD when a data page has its
  frame (before its first H2B job), waiting for XRSP_ADD; XCMD_ADD_END when its last H2B
  response and encode job are in (or ``keep = 0`` when it stops); a parity program sends
  XCMD_CLOSE at validation without a frame and enters the program issue path (frame
  allocation, XCMD_PARITY, then encode jobs with ``meta_in_slot`` set) only after
  XRSP_READY, so a close waiting for its pages holds no frame and no program issue entry;
  a rebuild takes the context, allocates its output frame, queues one read per member die
  (its own tag in the tag table, member reads carry the rebuild's tag and die), sends
  XCMD_RB_MEMBER for each good member sector instead of a host copy, releases a member's
  frame after its XRSP_TAKEN, copies each XRSP_SECTOR slot to the host, and completes after
  XRSP_RB_END. Registers ``XOR_*`` through ``idn_regs_t``.

Known limits
------------

* The accumulator words carry no check bits (a stored-bit error is not detected).
* Jobs run one at a time: an absorb waits for its last buffer read (about ``XW + 5``
  cycles per member sector with an idle port), so a rebuild absorbs about 47 bytes per
  cycle at most in datacenter; the accumulate pipeline is shared with the taps.
* A close waits for its data pages without a time-out (firmware's count; an abort of the
  parity program ends it).
* Synthesized and timed alone only (``make synth-unit-xor``, datacenter, before placement;
  doc/synthesis.rst): 59,908 cells, 33,183 um^2, WC setup +880.2 ps (an input port into
  the immediate response queue), register to register +1,489.3 ps, BC hold -21.4 ps into
  a data pin of the address-record RAM's macro (before the clock tree, left to the
  layout's hold repair). Before the RAM was banked, one address net drove all 88 macros
  of the accumulator and the unit missed by -1,763.8 ps. Not laid out; not timed inside a
  top.
* Not instantiated in ``idn_top``; the registers are not built; the front end, DMA and
  buffer manager sides of the integration (above) are not built.

What was run
------------

* ``make lint``: ``lint-verilator-xor-<config>`` and ``lint-slang-xor-<config>`` lint the
  unit through ``lint/idn_elab_units.sv`` (``IDN_ELAB_UNIT_XOR``, the top's types) with
  ``lint/idn_xor_unit.f`` and ``rtl/xor/idn_xor.f``, in both configurations: no warning.
* ``make elab``: ``elab-<config>-xor`` reads the unit with ``read_slang`` and runs the checks
  of the top's elaboration (no process left, no latch, ``check -assert``): no problem in
  either configuration.
* A throwaway Verilator bench (not committed), assertions on, with a buffer model of
  random ready and 3 to 5 cycles of read latency and random response back-pressure: a
  stripe of three data pages (one with its metadata through the tap and garbage past it,
  two with address records through the encode tap) with the taps of all pages shuffled,
  its parity page compared with the XOR of the pages; a rebuild of the first page from the
  others and the parity, sectors in random order; a refused duplicate die and (boot) a
  page past ``dies - 1``; a broken stripe (XE_BROKEN, then the entry found clear); the
  same word of two pages in consecutive cycles and two cycles apart (forwarding); a
  rebuild with a double-bit error on one member word and a failed member sector
  (XE_BUF_ECC, the two sectors not rebuilt or written, the others right) followed by a
  rebuild in the same context (the entry found clear); a drop while a close waits for a
  bound page, a drop of a free stripe and a second close; in datacenter (four stripes)
  also a read-out of one stripe while another stripe's taps arrive every cycle. Boot from
  random initial state on five seeds, datacenter on three (1, 5, 9). All checks passed.
  This is not the unit's bench: the committed bench (``dv/xor/``) is written from this
  chapter, not from the RTL.
* The shared fields changed ``idn_enc_pkg`` and ``idn_typedef.svh``: ``make lint`` and
  ``make elab`` (every part, both configurations) pass, and the boot top-level tests
  smoke, bad_desc, random, ref_selftest, prog_read_errors, abort, axi_error,
  axi_meta_error, mixed_t, raw, erase, meta, regs, retry, status_fail, irq_coal and
  doorbell_err pass (seed 1). The datacenter top-level tests were not run on this change.
* The banked accumulator RAM (registered per-bank addresses, forwarding decided a cycle
  ahead, read-out queue limit 5): ``make test-xor-boot`` and ``make test-xor-datacenter``
  (every run, seeds 1, 7, 13) pass, 8 of 8 in each configuration; ``make
  lint-verilator-xor-<config>``, ``lint-slang-xor-<config>`` and ``elab-<config>-xor``
  clean in both; ``make synth-unit-xor`` above.
* Not run: any top-level test with the unit (it is not in the top), coverage, formal.
