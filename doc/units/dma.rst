AXI DMA master
==============

``idn_dma`` (``rtl/dma``) moves all data between host memory and the block: descriptor
fetches and program data from the host (AXI reads), read data and completions to the host
(AXI writes). It is an AXI4 master in the core clock domain; ``idn_axi_cdc`` carries the bus
into the host clock domain. Its port list is the one of doc/interfaces.rst ("AXI DMA
master"); job and response formats are ``dma_rd_req_t``, ``dma_rd_rsp_t``, ``dma_wr_req_t``
and ``dma_wr_rsp_t`` of ``rtl/include/idn_typedef.svh``.

Sub-modules, one file each:

=========================== ===============================================================
module                      function
=========================== ===============================================================
``idn_dma``                 the two engines side by side; merges their AXI request fields;
                            the time-out prescaler, the bridge's handshake counts decoded
                            from Gray, the stall reports
``idn_dma_rd``              read engine: DESC_RD and H2B jobs on AR and R
``idn_dma_rd_r``            R path of the read engine: R slice, per-ID destination context,
                            buffer write port, late-beat drop
``idn_dma_wr``              write engine: B2H and CPL_WR jobs on AW, W and B; job
                            acceptance, B path and responses
``idn_dma_wr_aw``           AW stage of the write engine: service order, B2H job being
                            walked, B2H ID limit, AW register, push into the W queue
``idn_dma_wr_cpl``          completion path of the write engine: completion job queue,
                            dword-0 bursts of narrow completions
``idn_dma_wr_data``         data stage of the write engine: W queue, buffer reads, W FIFO,
                            W channel
``idn_dma_jobs``            job bookkeeping, the same cell in both engines: ID allocator,
                            per-ID job index, response timers, job table, ID-wait bounds,
                            done FIFOs
``idn_dma_ax_reg``          AR or AW register (one per engine)
``idn_dma_walk``            scatter-list walker and burst splitter (one per engine)
``idn_dma_id_alloc``        AXI ID allocator (in ``idn_dma_jobs``)
``idn_dma_tmo``             response timers started at the host's acceptance of the
                            address, and ID quarantine (in ``idn_dma_jobs``)
``idn_dma_presc``           time-out prescaler (one in ``idn_dma``, one in the host
                            domain of ``idn_axi_cdc``)
``idn_dma_wait``            bounded-wait timers on the prescaler ticks (response timers,
                            ID waits, the bridge's host-side ready waits)
``idn_dma_desc_rob``        descriptor reorder buffer of the read engine
``idn_axi_cdc``             AXI4 clock-domain bridge, one ``idn_fifo_async`` per channel;
                            host-side ready-wait timers and AR and AW handshake counts
``idn_apb_cdc``             APB4 clock-domain bridge (``rtl/regs``), two ``idn_hs_sync``
=========================== ===============================================================

The read and write engines share nothing but the bus: each drives only its own channels of
``axi_req_t`` and leaves the other fields zero, and ``idn_dma`` ORs the two requests (an
assertion checks that each engine leaves the other's channels zero).

Sizes
-----

================================== ===================== =====================
item                               datacenter            boot
================================== ===================== =====================
bus word (``axi_data_bits``)       64 bytes              8 bytes
beats per 64-byte granule          1                     8
read IDs / write IDs               32 / 16               8 / 4
H2B jobs in flight (read engine)   32                    8
B2H jobs in flight (write engine)  16                    4
CPL_WR jobs in flight              8                     2
write IDs B2H bursts may hold      15                    3
W queue (bursts with AW loaded)    16                    4
completion queue                   4                     4
completion job queue               2                     2
time-out counters (per ID)         48 x 4 bits           12 x 4 bits
host acceptance (per ID: place in  48 x 8 bits           12 x 6 bits
the AR or AW order, waiting bit)
host handshake counts (AR, AW)     2 x 7 bits            2 x 5 bits
ID-wait counters (per waiter)      4 x 4 bits            4 x 4 bits
ready-wait counters (AR, AW, W;    3 x 4 bits            3 x 4 bits
host domain, in the bridge)
descriptor reorder entries         16 (16 x 514 bits)    8 (64 x 66 bits)
W FIFO (write engine)              8 beats               8 beats
largest burst                      64 beats (4 KiB)      256 beats (2 KiB)
slot (one H2B or B2H job at most)  19 words, 19 granules 72 words, 9 granules
================================== ===================== =====================

The numbers of H2B and B2H jobs in flight are ``axi_max_reads`` and ``axi_max_writes`` (at
least 2, ``idn_cfg_pkg::dma_b2h_jobs``), so every outstanding burst may belong to a
different job. CPL_WR jobs have job entries of their own, ``axi_max_writes / 2`` (at least
2, ``idn_cfg_pkg::dma_cpl_jobs``), the most the front end's completion writer keeps in
flight (doc/units/frontend.rst, "Completion writer"), and B2H bursts leave
``idn_cfg_pkg::DMA_CPL_IDS`` (1) write IDs to completion bursts ("Completion writes and
data writes" below); the reorder buffer holds ``num_rings * desc_prefetch`` descriptors
rounded up to a power of two, at least 8 (the largest ``count``).

Jobs
----

DESC_RD
  Reads ``count`` descriptors (64 bytes each, ``count`` 1 to 7) from ``addr`` (64-byte
  aligned). Returns one ``dma_rd_rsp_t`` per descriptor, in address order, with the
  descriptor in ``data`` (byte k in bits ``[8k+7:8k]``), ``tag``, ``ring`` and ``slot`` of the
  job, and ``last`` on the final one.
H2B
  Reads ``len`` granules of the scatter space from granule ``sg_off`` on and writes them into
  words 0, 1, ... of ``slot`` through the buffer write port. One ``dma_rd_rsp_t`` (``last``
  set, ``data`` zero) once the job's last buffer word has been accepted by the port.
B2H
  Reads words 0, 1, ... of ``slot`` through the buffer read port and writes them to ``len``
  granules of the scatter space from granule ``sg_off`` on. One ``dma_wr_rsp_t`` after the
  B responses of all the job's bursts.
CPL_WR
  Writes the 16 bytes of ``data`` at ``addr`` (16-byte aligned). Datacenter: one beat whose
  strobes select the 16 bytes at ``addr[5:4]`` within the 64-byte word (the data is
  replicated in all four 16-byte lanes), so the entry is written whole by one beat. Boot
  (8-byte bus): two bursts of one full beat each, the beat of bytes 8 to 15 first and,
  after its B response, the beat of bytes 0 to 7 (dword 0, with the phase bit) at
  ``addr``, so firmware polling the phase never sees the new phase beside an old second
  half. One ``dma_wr_rsp_t`` after the last B response; an error response to the first
  burst ends the job with that response and the dword-0 burst is not written (the entry
  keeps its old phase; the completion writer writes the entry again or freezes the ring).

``resp`` of every response is the worst AXI response seen (DECERR above SLVERR above
EXOKAY above OKAY): for H2B and B2H over all beats or B responses of the job, for a
descriptor over the job's descriptors up to and including it, so the last one carries the
job's worst. An error response does not stop the engine: the job's remaining bursts are
issued and completed, and the job reports the error once all of them have finished; the
data of an errored read is written to the buffer like any other.

``buf_ecc`` of a B2H response is set when any buffer word the job read came back with
``buf_rsp_t.ecc_err`` (a double-bit error in the sector buffer); the data is written to the
host all the same, and the front end completes the command with BUF_ECC.

Host metadata
-------------

A read or program descriptor with ``meta_en`` (dword 2, bit 24; ignored for raw commands,
which move whole slots) moves each sector's ``meta_bytes`` metadata bytes (12 in both
configurations) between host memory and the sector's slot. Layout of the command's scatter
space (the segments laid end to end, in granules of 64 bytes), for ``n`` sectors (the set
bits of the sector mask, in mask order; ``n = page_sectors`` for a program):

======================================= ===============================================
scatter space                           contents
======================================= ===============================================
granules ``0 .. n * G - 1``             sector data, sector of rank ``r`` at ``r * G``
                                        (``G = sector_bytes / 64``: 16 datacenter, 8 boot)
granules ``n * G .. n * G + n - 1``     metadata, sector of rank ``r`` at ``n * G + r``:
                                        bytes 0 to ``meta_bytes - 1`` of the granule
======================================= ===============================================

So the scatter list covers ``n * (G + 1)`` granules (``n * (sector_bytes + 64)`` bytes);
any other length is rejected with BAD_SGL, as for a command without metadata. The
metadata bytes are the sector's in little-endian order, as the encoder puts them in the
codeword after the data. Bytes ``meta_bytes`` to 63 of a metadata granule are padding: a
program ignores them, and a read writes them as zero. The slot words of a read's metadata
granule past the metadata bytes (the end of the codeword, or words the flash transfer
never wrote) are read but not delivered, and a buffer ECC error in a word that holds no
data or metadata byte is not reported.

An H2B or B2H job with ``meta`` set moves its ``len`` data granules from ``sg_off`` and then
one more granule at ``meta_off``, to or from the slot words that follow the data, that is
at byte ``sector_bytes`` of the slot: the engine hands the walker a second one-granule job
after the data walk (about five more cycles per sector) and one job response covers both.
The front end sets ``meta_off = n * G + r`` and, for a program, ``codec_job_t.meta_in_slot``
on the sector's encode job, so the encoder takes the metadata from the slot instead of the
front end's address record; a read delivers the metadata as it stands in the slot after
correction.

Assumptions on the jobs (each checked by an assertion, not handled): ``len`` is 1 to the
slot size in granules (below it with ``meta``), so a job lies in one slot; ``count`` is not zero; ``sg_off + len``
lies within the first ``seg_count`` segments, which the front end passes with zeros after
them; a job is held with a stable payload until accepted.

Scatter walk and burst splitting (``idn_dma_walk``)
----------------------------------------------------

A scatter list has up to eight segments, each ``len_gran`` granules of 64 bytes (0 meaning
64, a 4 KiB page) at granule address ``addr_gran`` (host address ``addr_gran << 6``). The
scatter space is the segments laid end to end; its byte offset advances continuously across
segments. A DESC_RD job is walked as one segment of ``count`` granules at ``addr``.

The walker takes one job at a time and needs four cycles from the job handshake to its
first burst:

1. capture the segments, ``sg_off`` and ``len`` (IDLE);
2. prefix sums ``P[i] = len[0] + ... + len[i]`` of the eight lengths, once per job
   (PREFIX);
3. the start segment ``s`` is the first with ``sg_off < P[s]``, found by eight comparisons in
   parallel (the sums increase, so the hits form a thermometer), with the offset
   ``sg_off - P[s-1]`` inside it (LOCATE);
4. the first granule address ``addr_gran[s] + offset`` and the granules left in the segment
   (LOAD);
5. one burst per cycle (WALK).

Each burst takes ``n = min(job_left, seg_left, to_page, max_grans)`` granules from the current
address ``g``, where ``to_page = 64 - (g mod 64)`` granules are left in the 4 KiB page and
``max_grans = 256 / beats_per_granule`` (64 datacenter, 32 boot). With ``B`` bytes per beat
the burst is ``n * 64 / B`` beats at byte address ``g * 64``, so
``(addr mod 4096) + beats * B <= 4096`` and beats ``<= 256`` always hold. After the burst the
walk continues in the same segment (``g + n``: since ``n <= to_page`` only the low six bits
add, and the page number is incremented in parallel when the burst ends on the page end) or
at the next segment's address. There is no per-byte or per-beat loop: the walk costs one
cycle per burst. Segments from a valid descriptor never cross a 4 KiB boundary (the front end
rejects such lists with BAD_SGL), so a burst normally covers the rest of a segment or of the
job; the page split still applies to any list (a throwaway run with segments crossing pages
checked it) and to descriptor fetches, which may cross a page. The buffer side needs no
splitting: segment boundaries are 64-byte multiples and a buffer word is at most 64 bytes,
so no buffer word straddles two segments, and the slot word index simply advances by the
beats of each burst.

ID allocation and outstanding limits (``idn_dma_id_alloc``)
-----------------------------------------------------------

Each engine has a busy bit per ID: read bursts use IDs ``0 .. axi_max_reads - 1``, write
bursts IDs ``0 .. axi_max_writes - 1``. The write engine counts the IDs held by B2H bursts
and issues a B2H burst only while fewer than ``axi_max_writes - DMA_CPL_IDS`` are held, so
a completion burst finds an ID once the burst ahead of it in the AW stage has one. A burst is
issued only with a free ID, the lowest one
(a priority encoder over at most 32 bits); the ID stays busy until the burst's last R beat
(read) or its B response (write) and can be taken again one cycle after the last beat's
handshake (two after the B handshake, which is registered first). So each ID is held by one
outstanding burst at a time, and at most 32 reads and 16 writes (8 and 4 in boot) are
outstanding. Because an ID is never shared, responses need no ordering between IDs: R beats
of different bursts may interleave and B responses may come in any order; the data of one ID
arrives in order.

Per ID the engine keeps the context written when the burst is issued: the job index, and for
reads the kind (descriptor or H2B), the slot and the next destination word (slot word for
H2B, reorder-buffer word for DESC_RD), advanced per R beat. The context is a flop array (32
entries of about 20 bits in datacenter) because it is written at issue and read-modified-
written by the R beat of another ID in the same cycle; a RAM would need forwarding.

Per job the engine keeps a job-table entry: tag, ring, slot, kind, the count of outstanding
bursts (issued minus finished), an all-issued flag set with the job's last burst, and the
worst response. A job is done when one of its bursts finishes while it is the only one
outstanding and all were issued. Only one burst finishes per cycle (one R beat or one B per
cycle), so at most one job finishes per cycle (a job ended by a time-out is entered only in
a cycle in which no burst finishes a job, "AXI response time-out" below); finished jobs
queue in a FIFO as deep as the job table (in the write engine one per kind, each as deep
as that kind's entries; neither can overflow, since a job enters it once) and leave as
responses in finishing order. The entry is freed when its
response is taken. In the write engine entries ``0 .. dma_b2h_jobs - 1`` take B2H jobs and
the next ``dma_cpl_jobs`` take CPL_WR jobs; a job waits only for a free entry of its own
kind.

Read engine (``idn_dma_rd``)
----------------------------

Flow: job handshake (a free job-table entry for H2B, reorder space for DESC_RD, and the
walker idle) -> walker -> AR register (a burst is taken when an ID is free and the AR
register is empty or draining) -> bus. The AR is valid five cycles after the job handshake;
the next job is taken in the cycle after the previous job's last burst leaves the walker, so
several jobs are in flight at once, limited by the job table and the IDs.

R path: a register slice (``idn_stream_reg``) on the R channel, then the per-ID context of
the beat's ID selects the destination. H2B beats go to the buffer write port (``we`` set,
``slot``, ``word``, ``wdata``) and wait for its ready, which back-pressures R (the slice's
ready is ``r_ready``); descriptor beats are always accepted into the reorder buffer. A beat
reaches the buffer port one cycle after its R handshake; one beat per cycle.

Descriptor reorder buffer (``idn_dma_desc_rob``): a DESC_RD job reserves ``count``
consecutive descriptor entries at acceptance, in job order, and records its tag, ring, slot
and count in a FIFO. R beats are written at their word address (entry times the bus words
per descriptor, plus the beat index) into an ``idn_ram_2p`` together with their response
code. An entry is complete when its final word is written (a descriptor lies in one burst,
as bursts split on 64-byte multiples, and the beats of one ID arrive in order). Complete
entries are read out in order, one descriptor at a time, into the output register (one RAM
read per bus word: one cycle in datacenter, eight in boot) and leave as responses; an entry
is released when read. So descriptors leave in address order and jobs in acceptance order,
whatever order the bursts return in. Rate: one descriptor per two cycles in datacenter.

Responses: the descriptor responses and the H2B completions share ``rd_rsp``; when both
wait they alternate; a response once offered stays selected until taken, so ``rd_rsp_o`` is
stable while valid. H2B responses leave in completion order, not in job order.

Write engine (``idn_dma_wr``)
-----------------------------

The write engine has two stages joined by the W queue (one entry per burst whose AW is
loaded and whose data is not yet issued, as deep as there are write IDs). ``idn_dma_wr``
holds the AW stage with the walker, the ID allocator, the job table, the B path and the
response queues; ``idn_dma_wr_data`` holds the data stage from the W queue and the
completion queue to the W channel. The two meet at the push into the W queue (a burst
record and, for a completion, its 16 bytes, pushed in the cycle the AW register is loaded,
only with room: the queue's ready for a B2H burst, the ready of both queues for a
completion burst), at the AW register's valid and AWREADY (the W order below, kept in the
data stage) and at one event per buffer response with a double-bit error in a delivered
word (the job entry, for ``buf_ecc`` in the job table). Assertions at that boundary check
that a push always finds room and that the AW valid is held until AWREADY. The stages:

* AW stage. B2H: the walker offers the job's bursts; for each, with a free ID, the AW
  register empty or draining and room in the W queue, the AW register is loaded (AW valid
  five cycles after the job handshake) and the burst (slot, first word, beats) is queued.
  Once the walker has handed over the job's last burst the stage takes the next B2H job,
  so a job's set-up cycles overlap the data of the jobs before it and AWs run ahead of the
  data by up to ``axi_max_writes`` bursts. CPL_WR: the job is taken into the completion
  job queue (two entries of entry index, ``addr`` and data) whenever it has a CPL_WR entry
  and queue room, whatever the B2H side is doing; from the queue head the AW register is
  loaded with ``addr`` (AW valid two cycles after the job handshake), the completion is
  queued in the W queue and its 16 bytes in the completion queue (four entries).
  Completions share the write IDs (with ``DMA_CPL_IDS`` of them kept from B2H bursts) and
  queue behind the data already queued; they do not wait for the data to finish. Boot:
  the AW carries ``addr + 8`` and one beat (bytes 8 to 15); each CPL_WR job keeps its
  address and entry, and when the B of that burst is OKAY the job enters a FIFO of dword-0
  bursts: the AW at ``addr``, one beat (bytes 0 to 7), queued like any completion burst.
  The AW register serves, in each cycle, a dword-0 burst if one waits, else the head of
  the completion job queue, else a B2H burst. The first two need a free ID, the AW
  register and room in the W and completion queues; a B2H burst needs in addition an ID
  below the B2H limit and is not served in a cycle a completion burst takes the register.
  So a B2H burst that waits for a data ID (the host holding B responses) or for W queue
  room keeps no completion behind it. Completion bursts are few (one or two per command)
  and each needs a B round trip before its entry is used again, so B2H bursts get the
  register in the other cycles.
* Data stage. The head of the W queue is loaded in the cycle the current burst issues its
  last buffer read or completion beat, so bursts follow back to back: a B2H burst issues
  its buffer reads one word per cycle; a completion pushes its beats into the W FIFO once
  no buffer read is in flight.

Earlier jobs wait for their B responses in the job table meanwhile.

Buffer reads are issued only while the W FIFO has room for every read in flight (W FIFO
entries plus reads in flight below its depth of 8), since buffer read responses cannot be
stalled; a FIFO of one bit per read in flight carries the W ``last`` flag to the response.
With 8 places one beat per cycle is sustained for a buffer read latency up to 8 cycles.

W ordering: AXI4 has no write interleaving, so the W FIFO holds beats in AW order (buffer
data in read order, completion beats only behind all reads in flight). A W beat is offered
only for a burst whose AW is already accepted or is in the AW register at that moment
(offered): the engine counts accepted AWs minus finished W bursts; W is allowed when the
count is positive, or zero with the AW register valid (the next W burst is then the one in
the AW register). So W never precedes its AW on the bus, and W does not wait for AWREADY,
which avoids a deadlock with a slave that waits for W before accepting AW. With the issue
order above (a burst's buffer reads start only when its AW enters the register, and buffer
data arrives at least two cycles later) this gate never closes in practice: a throwaway run
with it removed passed as well. It is kept so that the rule holds whatever the buffer
latency. ``b_ready`` is
always high; B responses are registered and matched to their job through the per-ID job
index.

B responses and the job response: the response of a job is produced only after the B
responses of all its bursts have arrived (the job's outstanding count reached zero with all bursts
issued), at least one cycle after the last of them, and carries the worst of them. The engine
keeps no order between jobs: a CPL_WR issued after a B2H may complete first. A completion
therefore reaches host memory after the command's data only if the front end issues the
CPL_WR after it has received the ``wr_rsp`` of every B2H of the command. Finished jobs
queue by kind: B2H responses leave on ``wr_rsp`` (valid/ready, the front end may hold them
while its tag-table queue is full), CPL_WR responses on ``cpl_rsp`` to the completion
writer, which always takes them, so a completion-write response never waits behind a
buffer-to-host response. Likewise an H2B
response means the buffer port accepted every word; that the words are readable by other
buffer ports from then on is the buffer manager's ordering.

Completion writes and data writes: no cycle of waits
----------------------------------------------------

The front end frees a B2H job's entry only by taking its response into the tag table's
B2H queue, and the tag table takes a B2H response (an event that may finish a command)
only while the front end's completion queue has room; that queue drains only through
CPL_WR jobs. Before this rule the two kinds shared the four entries of boot: with four
reads on one die, erases on the other three and the write responses held about 15,000 host
cycles, all four entries held finished B2H jobs whose responses waited for the tag table,
the completion queue waited for an entry, and the block never recovered. The waits are
now:

1. A CPL_WR job waits for a CPL_WR entry and a place in the completion job queue, then for
   an ID (``DMA_CPL_IDS`` kept from B2H bursts; the others are freed by B responses,
   including the late responses of timed-out bursts), the AW register (AWREADY) and room
   in the W queue and the completion queue (freed by the data stage, that is by the W
   channel). It does not wait for a B2H burst in the AW stage: completion bursts are
   served first. Its CPL_WR entry is freed when its response is taken by the completion
   writer, which always takes it. Its dword-0 burst (boot) waits for its first burst's B
   only. None of these waits for the tag table, and a wait for a B is bounded by the
   time-out.
2. The front end's write-job register ahead of the engine holds a B2H job only while the
   engine has a B2H entry for it: idn_fe_flow lets a B2H job out only while fewer than
   ``dma_b2h_jobs`` B2H jobs are between its queue and their response's event in the tag
   table (a count the engine's own never exceeds, since the engine frees the entry before
   the event), so a B2H job in the register waits only for the AW stage (the host), never
   for a response to be taken. A CPL_WR job behind it in the round-robin merge is
   therefore never held by the tag table.
3. The completion queue drains through the completion writer, which waits for ring space
   (firmware's reaping) and for CPL_WR jobs (step 1) only; so the tag table's room for
   events that may finish a command comes back without the tag table taking any event.
4. B2H responses wait for that room only; B2H entries come back when they are taken.

No step waits for a later one, so no cycle remains between the write engine, the tag
table and the completion queue. EVT_INIT, which finishes no command, needs no completion
queue room at all (doc/units/frontend.rst, "Tag table").

What remains in front of the engine: the front end merges B2H and CPL_WR jobs round-robin
into one job register (``idn_frontend``), and the engine takes a B2H job only once the
walker has handed over the previous B2H job's last burst. A B2H job in that register while
the AW stage waits for a data ID therefore still keeps a CPL_WR job behind it in the
merge (a wait on the host's B responses, bounded by their time-out, not a cycle); a
CPL_WR job that reaches the register first passes the waiting B2H burst.

AXI response time-out and ID quarantine (``idn_dma_tmo``)
----------------------------------------------------------

Every AXI read is timed from the host's acceptance of its address (AR handshake at the
host side of ``idn_axi_cdc``) to its last R beat, every write from the host's acceptance of
both its address and its last W beat (AW and last-W handshakes there) to its B, against
``regs.timeout_axi`` (``REG_TIMEOUT_AXI``, core cycles, at least 256 as the register file
clamps it; reset 1,048,576). A transaction still queued in the bridge, address or write
data, is never timed as a missing response (a slave answers a write only after its last W
beat). The waits before the handshake (for AR or AW ready and for W ready, at
the host side, and for a free ID) are bounded by the same register, "AXI ready waits and
ID waits" below.

Host acceptance. The bridge's FIFOs take the DMA's addresses and data at once, so the
DMA's own handshake says nothing about the host. The bridge counts the AR, AW and last-W
handshakes at its host side, modulo ``2**AXI_ACC_BITS`` (``idn_cfg_pkg::dma_acc_bits``: 7
bits datacenter, 5 boot), and hands each count to the core domain Gray-coded (a host
register, then ``idn_sync``); ``idn_dma`` turns them back into binary in a register, for
the write engine the one of the AW and last-W counts that is behind (W bursts follow AW
order, so that is the number of writes the host has taken whole; the two differ by less
than the write IDs). Each channel of the bridge keeps its order, so the n-th address the
engine gave the bridge is the n-th the host accepts. Per ID ``idn_dma_tmo`` records, at the engine's handshake with the bridge,
the address's place ``n`` in its channel's order (a count of those handshakes) and a
waiting bit; the ID's timer starts in the cycle after the count has passed ``n``. The
addresses not yet seen accepted each hold an ID, so while an address waits the count is
behind its place by less than the engine's IDs, and once past it leads by a few (at most
two host handshakes per core cycle): modulo ``2**AXI_ACC_BITS``, whose half range is twice
the IDs, a difference in the lower half (not zero) means accepted. The count reaches the
core domain three to four core cycles after the host's handshake, and the response
crosses the R or B FIFO in about as many, so a response can come first; it then ends the
wait (the timer never starts, and the ID is free as usual). With the register the timer
starts four to five core cycles after the host's handshake: the time-out ends a
transaction later than before by that much, never earlier.

Counters. One prescaler (``idn_dma_presc``) in ``idn_dma``, shared by both engines, ticks
every ``P = floor(timeout_axi / 8) + 1`` core cycles (a 29-bit down-counter reloaded from
``timeout_axi >> 3``). Each engine keeps per ID a run bit and a 4-bit counter of ticks,
cleared when the host's acceptance is seen; a transaction expires at its ninth tick,
between ``8P + 1`` and ``9P`` cycles after that, so after more than ``timeout_axi`` cycles
and at most about ``1.125 * timeout_axi + 9`` (resolution one eighth of the time-out).
That is 48 x 5 flops in datacenter (12 x 5 in boot) instead of a 32-bit counter per ID,
plus the acceptance state above (48 x 8 and 12 x 6 flops). A shorter ``timeout_axi`` takes effect at once (the prescaler count is cut to the
new period), a longer one at the prescaler's next tick.

Taking a time-out. The lowest expired ID (a priority encoder over the engine's IDs) is
taken in a cycle in which its own response is not in the engine's R or B register (that
response goes first, and a last beat or a B ends the transaction) and no burst finishes a
job (so a job enters the done FIFO once per cycle at most); neither can last, so the wait
is a few cycles. Each take pulses ``axi_timeout_o`` once (a take of both engines in one
cycle is reported over two cycles), which the top connects to
``idn_regfile.axi_timeout_i`` (``REG_STAT_AXI_TIMEOUT``) and ORs into the front end's
``err_set[ERR_AXI_TIMEOUT]`` ahead of the register file.

* H2B, B2H and CPL_WR. The job ends: it enters its done FIFO, and its response carries
  ``timeout`` set and ``resp`` the worst of SLVERR and the responses seen before (so SLVERR
  unless a DECERR came first), for consumers that only look at ``resp``. Every ID of the job
  that is outstanding, or loaded into the AR/AW register in that cycle, is quarantined; a
  burst still in the AR/AW register is sent (an address valid is not withdrawn) but its
  timer does not start. The job's bursts that the walker has not handed over yet are taken
  from it without an address or an ID. The job entry is freed when its response is taken,
  as always, and may then take a new job while the quarantined IDs are still out.
* DESC_RD. The burst alone ends: the descriptors of the burst not yet complete, from the
  one holding the next word through the burst's last one (an end index per ID, 4 bits in
  datacenter, 3 in boot), are marked complete and timed out in the reorder buffer. They
  leave in order with ``timeout`` set, SLVERR and zero data, and the job's later
  descriptors carry the time-out as they carry the worst response; the front end drops
  every descriptor of the fetch. Another burst of the same fetch is timed and ended on its
  own.

Quarantine. A quarantined ID stays busy in the ID allocator (and counted among the B2H IDs
for a B2H burst) until its real last response arrives; that response frees the ID and ends
the quarantine, and is otherwise dropped: late R beats are accepted at once and reach
neither the buffer, nor the reorder buffer, nor a job entry (a beat already offered to the
buffer port when the quarantine begins is still written, since a request is held until
accepted, but changes no job entry); a late B changes no job entry and queues no dword-0
burst. So each job entry, ID, reorder entry and done-FIFO place is
returned once: the entry and the reorder entries when the time-out's response is taken,
the ID when the late response comes. If the late response never comes, the ID stays
reserved; a job that then waits for an ID ends by the ID-wait bound below, so with every ID
so held each later job of that engine ends as timed out instead of waiting.

Write data of a quarantined burst. AXI needs all W beats of an accepted AW. The data stage
reads no more buffer words for a burst whose ID is quarantined: from the cycle after the
quarantine (once no buffer read request waits for its ready) its remaining beats enter the
W FIFO behind the reads in flight with no strobe set, so they write nothing to host
memory. A completion burst quarantined before its beat is sent is likewise sent without
strobes, so a timed-out completion entry is not written later. Buffer ECC events of reads
of a quarantined ID are not counted (its job entry may have been taken again). At most the
reads already requested reach the buffer after the time-out's response; the front end
frees the frame after that response, and a frame is written again only after a NAND read
or an H2B AXI read into it, which take far longer than the buffer read latency.

AXI ready waits and ID waits (``idn_dma_wait``)
-----------------------------------------------

The waits before an address handshake and the W beats are bounded by ``regs.timeout_axi``
on the ticks of a prescaler: ``idn_dma_wait`` keeps per waiter a 4-bit count of ticks,
cleared in any cycle the waiter is not waiting, and a wait expires at its ninth tick,
between ``8P + 1`` and ``9P`` cycles after it began (``P`` the prescaler period), as for the
response timers (``idn_dma_tmo`` uses the same cell).

* Ready waits, timed where they happen. ``idn_axi_cdc`` times ``ARVALID`` without
  ``ARREADY``, ``AWVALID`` without ``AWREADY`` and ``WVALID`` without ``WREADY`` at its host
  side, in host cycles, with a prescaler of its own (``idn_dma_presc``) on a copy of
  ``timeout_axi`` in the host domain; a W wait is per beat. The copy comes through an
  ``idn_hs_sync``: the core side sends the register's value whenever it differs from the
  last value sent (both sides start from the reset value, 1,048,576), holding the value
  while a transfer waits. AXI forbids withdrawing a valid, so a wait past the bound is only
  reported: one pulse per wait, however long it lasts (the count saturates until the
  handshake clears it), into the core domain through an ``idn_pulse_sync`` per channel
  (``s_stall_o``; two reports of one channel are a time-out apart at least, far more than
  the pulse synchronizer needs). ``idn_dma`` registers them into ``axi_stall_o``
  (``AXI_STALL_AR``, ``AXI_STALL_AW``, ``AXI_STALL_W``), which the top connects to
  ``idn_regfile.axi_stall_i`` (``REG_AXI_STALL``, ``ERR_AXI_STALL``). The bound is in host
  cycles (2 ns) against a register in core cycles (2.5 ns): a host-side wait is reported
  after 0.8 of the time the same count means in the core domain. The DMA's side of the
  bridge has no ready-wait timer: a wait there ends only when a bridge FIFO is full, that
  is behind a host-side wait that is reported already.
  A W beat withheld past the bound does not end its burst by the response time-out: the
  write's timer starts only once its last W beat is taken.
* ID waits. A burst that waits while none of the IDs it may take is free (every ID held,
  for instance by transfers whose late responses never came) is bounded too. Waiters: in
  the read engine the walker's burst; in the write engine a dword-0 burst, the head of the
  completion job queue, and the walker's B2H burst (a data ID: fewer than
  ``axi_max_writes - DMA_CPL_IDS`` held by B2H bursts). A wait for the AR or AW register,
  for W queue room or behind a completion is not an ID wait. Nor is a wait while a
  transaction of the engine waits for the host to take it: the IDs are then held by
  addresses or write data queued towards a host that is not taking them (boot: four write
  IDs, a four-entry AW FIFO), a ready wait the bridge reports, and the IDs come back once
  the host takes them and answers. So an ID wait is timed only while every transaction of
  the engine has been taken by the host (``idn_dma_tmo``'s waiting bits all clear), from
  the last such acceptance: a wait for responses that do not come. A waiter past the bound ends
  its job as a time-out does (``idn_dma_jobs`` takes it in a cycle with no burst end and no
  response time-out, lowest waiter first): an H2B, B2H or CPL_WR job enters its done FIFO
  with ``timeout`` set and ``resp`` at least SLVERR, its outstanding IDs are quarantined and
  its bursts not yet issued are taken from the walker without an address; a descriptor
  fetch marks its descriptors from the waiting burst's first to the fetch's last as timed
  out in the reorder buffer (they leave as a timed-out fetch, which the front end drops);
  a completion job leaves the completion job queue (or a dword-0 burst its FIFO) without an
  address and its response reports the failed completion write, which the completion
  writer writes again once and then freezes the ring. Each such end pulses
  ``AXI_STALL_RID`` (read engine) or ``AXI_STALL_WID`` (write engine), registered in
  ``idn_dma``; ``axi_timeout_o`` is not pulsed for it.

So a host that never answers, or never accepts, holds only the transfers it holds: every
other job ends, and the commands complete ``ST_AXI_TIMEOUT`` and return their resources.
What is not bounded: an address or W valid that the host never accepts stays valid (the
engine's channel then stays blocked, reported once), and an ID whose late response never
comes stays reserved until reset.

Shared job cell (``idn_dma_jobs``)
----------------------------------

The read and write engines use one parameterized cell for what they had written out
twice: the ID allocator, the per-ID job index (and whether the ID's burst has a job: a
descriptor burst has none), the response timers, the job table (entries of kind 0, then of
kind 1: H2B only in the read engine, B2H then CPL_WR in the write engine; per entry the
outstanding count, the all-issued flag, the worst response, the time-out bit, a flag bit
for the buffer ECC of B2H jobs and the job's info, a type parameter), the ID-wait timers
and one done FIFO per kind. The cell decides each job end: by the last response of the
job's last outstanding burst (or with ``end_i``, the error on a narrow completion's first
burst), by a response time-out, or by a wait end, one per cycle in that priority, and
quarantines the ended job's outstanding IDs. The engines keep their own destination
context (read engine) and completion path (write engine).

Bandwidth
---------

The acceptance figures are at datacenter with 100-cycle AXI latency: at least 26 bytes per
core cycle of read data to the host (B2H, AXI writes) and 24 bytes per core cycle of program
data from the host (H2B, AXI reads). At 400 MHz these are 10.4 and 9.6 GB/s, that is 20.8 and
19.2 bytes per 500 MHz host cycle, against 64 bytes per host cycle on the bus.

Reads (H2B). By Little's law the bytes outstanding must cover rate times round trip. A
1 KiB sector burst of 16 beats takes about 4 host cycles for AR through the bridge, 100
cycles of latency, 16 data beats and about 5 host cycles for R through the bridge back:
about 125 host cycles. 19.2 bytes per cycle x 125 cycles = 2.4 KB, under three sector bursts
in flight. The engine allows 32 bursts (IDs) and 8 H2B jobs: with one-sector jobs that is
8 KiB outstanding, 8,192 / 125 = 65 bytes per host cycle, above the bus rate, so the bus and
the one-beat-per-core-cycle R path (64 bytes per core cycle) are the limits. The ID limit
matters for small bursts only: 32 bursts of one 64-byte beat are 2 KiB per about 110 cycles
(18.6 bytes per host cycle, 23 per core cycle, below the target); bursts of two or more
beats (128 bytes) reach it with 32 IDs. Segments shorter than 128 bytes are not expected
for sector data.

Writes (B2H). The W data is pushed by the engine, so the latency matters for the B
responses only: an ID is held from AW to B, about 16 host cycles of data plus 100 cycles of
latency plus about 8 cycles for the bridges, about 125 host cycles. At 20.8 bytes per host
cycle that is 2.6 KB in flight, three sector bursts; 16 IDs and 8 jobs allow 16 KiB. The
limit is the engine's issue rate: per one-segment 1 KiB job, 4 cycles of walker set-up, one
cycle to load the AW and 16 cycles of buffer reads, 21 core cycles per 1,024 bytes =
48.8 bytes per core cycle; split over more segments each further burst costs one cycle more.
The buffer read latency must stay below 8 cycles for one word per cycle (0.41 word per cycle
is needed for 26 bytes per cycle, so up to about 19 cycles of latency still meet it).

Measured in a throwaway Verilator bench (not committed) with the DMA behind
``idn_axi_cdc``, core clock 400 MHz, host clock 500 MHz, a memory model with a fixed latency
of 100 host cycles, always-ready buffer ports (read latency 2), 300 one-sector (1,024-byte)
jobs back to back: H2B 62.8 bytes per core cycle (31 read IDs in use at most with 1 to 8
segments per sector; 8 with one segment per sector), B2H 48.1 bytes per core cycle with one
segment per sector and 41.6 with 1 to 8 segments per sector (16 write IDs in use at most).
These are unit figures: the top-level acceptance runs (codec, buffer arbitration, NAND
timing) are not run here.

Clock-domain bridges
--------------------

``idn_axi_cdc #(CFG, axi_req_t, axi_rsp_t, axi_ax_t, axi_w_t, axi_b_t, axi_r_t)``: the slave
side (``s_*``) in the core domain faces ``idn_dma``, the master side (``m_*``) drives the host
AXI. One ``idn_fifo_async`` per channel: AW, W and AR from core to host, B and R from host to
core; 8 entries on W and R (one beat per cycle across the pointer round trip), 4 on AW, AR
and B. Each channel keeps its order; three to four edges of the receiving clock per channel.
AW and W cross in separate FIFOs, so a W beat may reach the host side before its AW, which
AXI4 permits. Beside the FIFOs, for the DMA's time-outs: the host-side ready-wait timers of
AR, AW and W and the host-side AR and AW handshake counts ("AXI response time-out and ID
quarantine" and "AXI ready waits and ID waits" above; ports in doc/interfaces.rst,
"Clock-domain bridges"). The Gray counts are registers of the host clock read only by the
two flops of an ``idn_sync`` and the time-out copy is the payload register of an
``idn_hs_sync``, the two kinds of crossing ``syn/idn.sdc`` constrains.

``idn_apb_cdc #(apb_req_t, apb_rsp_t)``: the host-domain APB4 slave (``s_*``) and the
core-domain APB4 master (``m_*``) to the register file. One transfer at a time: a selected
host transfer (setup or access phase) is sent once through an ``idn_hs_sync`` carrying the
whole ``apb_req_t``; the core side runs a setup phase and an access phase until
``m_rsp_i.pready``, registers the response and sends it back through a second
``idn_hs_sync``; the host side holds ``pready`` low until then and raises it (with
``prdata``, ``pslverr``) for one access-phase cycle. The host access phase lasts about 10
host cycles plus the core-side wait states (10 to 15 seen with 0 to 3 wait states).

The crossing cells are described in doc/units/common.rst ("Clock-domain crossing cells").

Timing
------

The time-out adds the expired-ID priority encoder (32 bits in the read engine) followed by
the per-ID job compare that forms the quarantine mask, and the 29-bit prescaler compare;
the quarantine reaches the data stage through a register. ``make synth-unit-dma``
(datacenter, synthesis and OpenSTA only) on this change before ``axi_timeout_o`` was
registered: WC setup slack core clock +448.4 ps (an input-to-output path,
``bufw_req_ready_i`` -> ``axi_timeout_o``, which the output register then removed),
host clock +752.8 ps; worst core register-to-register path +1,000.9 ps
(``u_rd/u_tmo/cnt_q`` -> ``u_rd/u_rob/full_q``); BC hold -21.9 ps on the path
doc/synthesis.rst already lists (R slice -> reorder RAM macro), so the run ends FAIL as
before. Not synthesized again after the output register. The paths expected to
be longest at 400 MHz: in the walker, the
minimum of four 7- to 10-bit values followed by the 6-bit address add (the 36-bit page
increment runs in parallel); the 32-bit lowest-free-ID priority encoder feeding the AR
register and the context write; the R path from the register slice through the 32-to-1
context multiplexer to the buffer port and to the job-table decrement; the LOCATE
comparison and the 42-bit LOAD add each have their own cycle.

The bounded waits add, in ``idn_dma_jobs``, the wait end behind the time-out take (the
lowest expired waiter, gated by the time-out take and the burst's job end) and a 2-to-1
multiplexer on the killed job ahead of the quarantine compare; in the read engine a 2-to-1
multiplexer on the reorder buffer's time-out range; in the write engine the completion
queue pop on a wait end. The ready-wait reports and the ID-wait pulses are registered in
``idn_dma``. ``make synth-unit-dma`` on this tree (datacenter, synthesis and OpenSTA
only): WC setup slack core clock +472.3 ps (the input-to-output path ``wr_req_i`` ->
``wr_req_ready_o``), host clock +752.7 ps; worst core register-to-register path +714.5 ps
(``u_rd/u_jobs/u_tmo/u_timers/cnt_q`` -> ``u_rd/u_rob/tmo_q``, the time-out take through
the reorder buffer's time-out range; +1,000.9 ps before); BC hold core clock -21.9 ps on
the path doc/synthesis.rst lists (R slice -> reorder RAM macro), host clock +10.8 ps, so
the run ends FAIL as before, on that hold path only.

The host-side ready timing adds, in the core domain, per ID of each engine a 7-bit
(boot 5-bit) subtract and compare of the handshake count against the recorded place (in
parallel, into the run bit), and in ``idn_dma`` a Gray-to-binary chain of 7 bits per
count and the 7-bit compare that picks the AW or last-W count, each ending in a register;
in the host domain three 4-bit wait counters, a 29-bit prescaler and three 7-bit counters
with their Gray registers, each behind at most the AXI ready inputs. ``make synth-unit-dma``
(datacenter, synthesis and OpenSTA only) on this tree: 63,205 cells, 12,594.5 um2; WC
setup slack core clock +444.8 ps (the input-to-output path ``wr_req_i`` ->
``wr_req_ready_o``, +472.3 ps before), host clock +638.8 ps (``m_axi_rsp_i`` into
``u_axi_cdc/u_w_fifo.rptr_bin_q``; +752.7 ps before, the W ready now also drives the
host-side wait timer and the last-W count); worst core register-to-register path
+636.8 ps (``u_rd/u_jobs/u_tmo/u_timers/cnt_q`` -> ``u_rd/u_rob/full_q``), host
+1,053.1 ps; WC hold core +27.9 ps, host +47.2 ps; BC hold host +10.8 ps and core
-21.9 ps, the path doc/synthesis.rst lists (R slice ``u_rd/u_r.u_r_reg/out_data_o`` into
a data pin of the reorder buffer's register-file macro, before the clock tree), so the run
ends FAIL on that hold path only, as before. The hold path is a flop driving a macro pin
directly, unchanged by this work and not changed in the RTL (no delay is added by hand;
it is left to the flow's hold repair after the clock tree). The run before the last-W
count gave 63,299 cells, core +471.4 ps, host +638.8 ps and the same hold figures.

Assertions
----------

Each module ends with concurrent assertions: job, response, buffer-port, AR and AW
handshakes held and stable until ready; AR and AW inside a 4 KiB page, at most 256 beats,
IDs below the limit; R and B only for busy IDs; no ID allocated twice or freed while free;
W FIFO, done FIFOs, the dword-0 FIFO, the completion job queue and the read-in-flight FIFO
never overflow; a job finishes once (never both by its bursts and by a time-out, never
twice by a time-out, only while its entry is busy); late R beats never reach the buffer or
the reorder buffer; a quarantined burst reads no buffer word and its beats carry no
strobe; the timers start only on idle IDs and an expired ID is never quarantined; a
time-out marks only reorder entries not yet complete; a buffer
response only for a read in flight; completion beats never pushed beside buffer data; a
job entry of the job's own kind; B2H bursts within their IDs; a dword-0 beat only after
every B of its entry's other beats; a wide completion one beat with exactly its 16 byte
strobes, a narrow one full beats; W never ahead of its AW;
reorder entries written once and within their size; walker bursts inside the page and the
segment list; the two engines leave each other's channels zero. For the bounded waits and
the shared cell: wait counters within their expiry and one pulse per wait; at most one wait
end per cycle, only while its waiter waits, for a live job; a job ends once (never by its
bursts and by a kill in one cycle) and a killed job is live and not yet timed out; an
issue only with a free ID and for a live job not all issued; the job count never
underflows; done FIFOs within their kind's depth, their jobs busy and of their kind;
the flag bit only of a busy job; the completion job queue and the dword-0 FIFO taken
(loaded or dropped) once and only while valid; one load source of the AW register per
cycle and the W queue push with room; an AR or AW load only with the register free. For
the host-side ready timing: each host-side count changes one bit of its Gray register per
host cycle and equals the Gray code of its binary count; a stall report only after a
cycle of waiting; the time-out value sent to the host held while its handshake waits;
the prescaler count within its period and reloaded at each tick; an address handed to
the bridge only on an ID that neither waits for the host nor runs its timer; a timer
started only on an idle one; and, while an ID waits for the host, the count behind its
place by less than half the count's range or just past it (the assumption that tells a
taken transaction from a pending one).

What was run
------------

* ``verilator --lint-only -Wall`` with ``lint/verilator.vlt``, ``slang`` with the project's
  lint options, and Yosys ``read_slang -D SYNTHESIS --keep-hierarchy``, ``hierarchy``,
  ``proc``, ``check -assert`` on a wrapper holding ``idn_dma``, ``idn_axi_cdc``,
  ``idn_apb_cdc`` and ``idn_pulse_sync``, in both configurations: no warning in these files,
  no problem found by ``check``.
* Throwaway Verilator benches (not committed), assertions on, in both configurations, with
  the AXI model in the core domain and behind ``idn_axi_cdc`` (400/500 MHz): random H2B,
  B2H, DESC_RD and CPL_WR jobs (400 of each engine per run, seven seeds per configuration
  and bus, two of them with segments crossing 4 KiB pages), random latencies of 5 to 40
  cycles, random ready on every channel and port, R beats interleaved across IDs, B in
  random order, SLVERR on reads and DECERR on writes in an address region. Checked against
  the bench's own byte map of the scatter list: buffer and host memory contents, responses
  and their error codes, descriptor order and ``last``, strobes of completions, burst type,
  size, cache and protection fields, 4 KiB and 256-beat limits, IDs below the limit and
  never reused while outstanding, W ``last`` and W never before its AW. All runs passed.
* The bandwidth runs above; 300 random APB transfers through ``idn_apb_cdc`` and 50 pulses
  through ``idn_pulse_sync``, without error.
* Completion job entries and IDs of their own, the B2H limit of the front end and the
  dword-0 burst of boot: ``make lint`` (both configurations), ``make elab-boot-top``, the
  datacenter top elaboration, and the committed top-level tests with the assertions above
  on: ``make test-top-boot`` (71 of 72 runs pass, the known failure cache_program of
  ``dv/known_failures.txt`` the other; the 28 fault kinds two rounds each) and, in
  datacenter, smoke, abort, axi_error, retry_slverr, random on seeds 1, 7, 13, 20, 25 and
  33, and the figure tests (figures unchanged from the tree before: see doc/test_plan.rst
  and the README). Throwaway probe tests (boot, not committed), seeds 1 to 4: twelve reads
  with the AXI model's AW log recorded: each completion's burst at ``addr + 8`` was
  accepted before its burst at ``addr`` (12 of 12; before the change every completion was
  one two-beat burst at ``addr``); four reads on one die and nine erases on the other three
  dies with every B withheld for 12,000 core cycles, and with 15,000 extra host cycles on
  each write response for 4,000 core cycles: all 13 commands completed. The same probes on
  the tree before the change did not hang either (24 and 8 seeds): the hang reported for
  that tree was not reproduced here, so the fix rests on the argument of "Completion
  writes and data writes" and on its assertions, not on a reproduced failure.

Runs of the time-out and the completion path
--------------------------------------------

Runs on this tree (assertions on, Verilator 5.052, coverage off):

* ``make lint`` (Verilator ``-Wall`` and slang in both configurations, the common cells,
  the XOR unit, ``verible-verilog-format --verify``, the C driver) and
  ``make elab-boot-top`` (Yosys ``read_slang``, ``check -assert``): no warning, no error.
* ``make test-top-boot``: 81 of 82 runs pass; the other is the known failure
  cache_program of ``dv/known_failures.txt`` (its listed signature); 12 boot figures
  printed. Run four times on successive versions of this change, the last on the
  committed RTL (with ``axi_timeout_o`` registered).
* Datacenter top-level tests (smoke, axi_error, cpl_wr_deadlock, cpl_whole,
  slverr_after_retry, fig_read_2plane, fig_program_2plane), seed 1: 7 of 7 pass, on the
  RTL before ``axi_timeout_o`` was registered (one flop on that output).
  ``read_2plane_cache_bytes_per_cycle`` 26.57 (target 26; the README's figure of the tree
  before, 26.57), ``program_2plane_bytes_per_cycle`` 24.36 (target 24; 24.81 in the
  README, 24.29 completed against 25.00; the cause of the difference was not looked
  into), ``axi_writes_outstanding_peak`` 11 (its known miss, best 11) and
  ``axi_reads_outstanding_peak`` 32. The other datacenter tests and seeds were not run.
* Throwaway probe test in boot (not committed; ``REG_TIMEOUT_AXI`` = 256), seeds 1 to 4,
  with event prints in a copy of the RTL: (A) the host reads of a program's data held for
  3,000 cycles: all four sector jobs ended by the time-out, the program completed once
  with an AXI error (264 late R beats dropped in phases A and C together); (B) B responses
  held 700 host cycles after the first data write of a read: one or two write time-outs,
  the late B responses dropped, the read completed once with an AXI error; (C) a
  descriptor's read held: one reorder entry marked, the descriptor left with ``timeout``
  set and was reported in ``REG_DESC_ERR`` with ``ERR_DESC_AXI``; (D) the W channel slowed
  to 2 % ready during a read: the time-out came with data not yet sent, 38 to 86 beats
  went out with no strobe, the late B responses were dropped and the read completed once
  with an AXI error. In every phase ``REG_STAT_AXI_TIMEOUT`` counted the time-outs and
  ``ERR_AXI_TIMEOUT`` was set; two reads (one of phase B's page) and a program afterwards
  completed normally with their data checked. Not reached by the probe: a B2H or H2B job
  with bursts still in the walker at its time-out (every probe job was one burst), a
  time-out in the same cycle as a job's finish or its own response, an H2B beat waiting
  for the buffer port when its ID is quarantined.
* The committed boot test cpl_wr_deadlock (seed 1) on the same instrumented copy: 23
  completion bursts took the AW register in a cycle in which a B2H burst of the job being
  walked was offered and waiting; it passed, as did cpl_whole.

Runs of the stall bounds and the shared job cell
------------------------------------------------

Runs on this tree (assertions on, Verilator 5.052, coverage off):

* ``make lint`` (Verilator ``-Wall`` and slang in both configurations, the bench, the
  synthesis wrappers, the cells, ``verible-verilog-format --verify``, the C driver),
  ``make elab-boot-top elab-datacenter-top`` (Yosys ``read_slang``, ``check -assert``): no
  warning, no error, no problem found by ``check``.
* ``make test-top-boot``: 136 of 138 runs pass; the other two are the known failures
  cache_program and faults_rb_stuck_high of ``dv/known_failures.txt`` (their listed
  signatures); 14 boot figures met or printed. Run three times on successive versions of
  this change, the last on the committed RTL before the ready-wait channels of ``idn_dma``
  were named (no logic change).
* Datacenter top-level tests, seed 1, on the committed RTL: smoke, axi_timeout,
  faults_axi_no_response_read, axi_error, cpl_wr_deadlock, fig_axi_writes,
  fig_read_2plane, fig_program_2plane: 8 of 8 pass. ``axi_writes_outstanding_peak`` 16
  (average 15.56), ``read_2plane_cache_bytes_per_cycle`` 26.56 (26.08 first post to last
  completion), ``program_2plane_bytes_per_cycle`` 25.84 (25.57 completed, 24.12 first
  post to last completion) and ``axi_reads_outstanding_peak`` 32, as in the README. The
  other datacenter tests and seeds were not run.
* Throwaway probe test in boot (not committed; ``REG_TIMEOUT_AXI`` = 256, seed 1; on the
  RTL before the dword-0 head became one struct port and the ready-wait channels were
  named, no logic change), reading ``REG_AXI_STALL`` and ``REG_ERR_CAUSE``: (A) eight
  host reads of two programs never answered, so every read ID is held: a read posted after them set ``AXI_STALL_RID`` and
  ``ERR_AXI_STALL``, its descriptor fetch ended by its ID wait and was dropped
  (``ERR_DESC_AXI``); (B) four host writes never answered, so every write ID is held: a
  read posted after them set ``AXI_STALL_WID``; (C) WREADY withheld 20,000 cycles during a
  read: ``AXI_STALL_W`` set, the read's writes ended by the response time-out; (D) AWREADY
  withheld at the host during two reads: ``AXI_STALL_AW`` was not set, since with 4 write
  IDs and a 4-entry AW FIFO in the bridge no AW waits at the DMA (the writes ended by the
  response time-out and the ID waits, ``AXI_STALL_WID``); (E) ARREADY withheld with four
  descriptor fetches: not set either (four ARs fit the bridge FIFO; no H2B read was
  issued). No assertion fired in any phase. Not reached: ``AXI_STALL_AR`` and
  ``AXI_STALL_AW`` (no committed or throwaway run withheld a ready long enough with more
  transactions than the bridge FIFO holds), a wait end in the same cycle as a burst end or
  a response time-out, a dword-0 burst ended by its ID wait, a B2H job ended by its ID wait
  with bursts of it outstanding. The commands of phases A to D whose completions could no
  longer be written (the ring frozen) were reported by the bench as never completed, as
  the probe expected.
* ``make synth-unit-dma`` on the committed RTL: no negative setup slack in either corner;
  the one negative slack is the listed BC hold path (figures in "Timing").

Runs of the host-side ready timing
----------------------------------

Runs on this tree (assertions on, Verilator 5.052, top-level benches built without line
coverage, ``TOP_COVERAGE= CODEC_COVERAGE=``):

* ``make lint-verilator-boot lint-verilator-datacenter lint-slang-boot
  lint-slang-datacenter lint-syn-units-boot lint-syn-units-datacenter lint-format``: no
  warning, no error.
* Boot top-level tests (seed 1 unless named): ``axi_stall`` (every case: long and short
  ARREADY holds, long AWREADY hold, long and short WREADY holds, every data-write ID
  held), ``axi_timeout`` (seeds 1, 7, 13, 20, 25, 33), ``random`` (the same seeds),
  ``smoke``, ``fig_axi_writes``, ``axi_error``, ``axi_meta_error``, ``cpl_whole``,
  ``cpl_wr_deadlock`` and the fault kinds ``axi_desc_slverr``, ``axi_desc_decerr``,
  ``axi_data_read_slverr``, ``axi_data_read_decerr``, ``axi_data_write_slverr``,
  ``axi_data_write_decerr``, ``axi_cpl_write_slverr``, ``axi_cpl_write_decerr``,
  ``axi_no_response_read``, ``axi_no_response_write``, ``slverr_during_retry``,
  ``slverr_after_retry_start``, ``host_reset_traffic``, ``core_reset_traffic``: 33 of 33
  pass. ``AXI_STALL_AW`` is now set in boot. Before the last-W count was added (the AR
  and AW counts of the interface contract alone) the same 33 runs passed but for
  ``axi_stall``'s long WREADY hold: the host took the AW and held WREADY, the write ended
  by its response time-out (the read completed ``ST_AXI_TIMEOUT``, its completion written
  before the late B) and ``AXI_STALL_WID`` was set beside ``AXI_STALL_W``. ``axi_stall``
  also passes on seeds 7 and 13. With the default build flags (line coverage on):
  ``axi_stall``, ``axi_timeout``, ``smoke``, ``random`` and ``fig_axi_writes`` pass.
* Datacenter (bench built without line coverage), seed 1: ``axi_stall`` (every case, 24 of
  24 frames free and no tag busy after each), ``axi_timeout``, ``smoke`` and
  ``fig_axi_writes`` (``axi_writes_outstanding_peak`` 16, average 15.56, as before): 4 of
  4 pass. The other datacenter tests and seeds were not run on this change.
* ``make synth-unit-dma`` on this tree and on the RTL before the last-W count: figures in
  "Timing" (no negative setup slack in either corner or clock; BC hold -21.9 ps on the
  listed macro data-pin path, the run's one failure).

Not built or not done
---------------------

* No unit-level committed test (the DMA runs in every top-level test, doc/test_plan.rst);
  no formal proof; synthesis and OpenSTA only, no layout.
* The committed tests axi_timeout and faults_axi_no_response_read reach the response
  time-out and the quarantine; no committed test reaches a ready-wait or ID-wait bound
  (the throwaway probe above did, in boot only). No test holds a
  B2H burst in the AW stage for a data ID while a completion passes it; that path rests on
  the argument above and the committed tests that run completions beside held responses.
* The waits for ARREADY, AWREADY and WREADY are timed at the host side of ``idn_axi_cdc``
  and reported, not ended: a host that never accepts an address or a W beat keeps that
  channel blocked (reported once per wait), and a timed-out burst's remaining
  (strobe-less) beats still need the W channel. While an address waits for the host, no
  ID wait of its engine is timed, so a host that never accepts an address also holds the
  jobs waiting for an ID behind it (they are not ended as timed out).
* The last-W count (``s_w_acc_o``) is a port beyond the table of the interface contract
  ("Host-side AXI ready timing"), which counts AR and AW only; without it a write whose
  AW the host accepted while it held WREADY past the time-out ended as timed out.
* An ID whose late response never comes stays reserved until reset; with all of an
  engine's IDs so held every later job of that engine ends as timed out after its ID wait
  (descriptor fetches dropped, completion writes failing and the ring frozen), so the
  engine completes nothing more, but holds no command for good.
* The destination context of the read engine and the completion path of the write engine
  are each in their engine only; the per-beat job-response update of the read engine and
  the per-B update of the write engine are the same cell input.
* No committed test holds write responses long enough to fill the job entries, and no
  committed test checks that a completion's dword 0 follows the B of its other beats (an
  assertion and a throwaway probe do); the absence of a cycle of waits is argued, not
  proved.
* The walker of each engine takes one job at a time: its four set-up cycles overlap the
  data of earlier jobs but not the bursts of the job before (the AW stage waits for the
  walker's first burst of the next job).
* No abort or flush of jobs in flight: a job runs to completion (an aborted command's DMA
  jobs finish and the front end discards their results). No reset under traffic was tried.
* Jobs longer than one slot, zero-length jobs and ``count = 0`` are not supported
  (assertions).
* Scatter lists of 64-byte segments cannot reach the read target with 32 IDs (see
  Bandwidth).
* The W FIFO (8 x 577 bits in datacenter) and the bridge FIFOs are flop arrays through
  ``idn_fifo_sync`` and ``idn_fifo_async``.
