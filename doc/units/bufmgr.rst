Buffer manager
==============

``idn_bufmgr`` (``rtl/bufmgr``) holds the sector buffer of the block: a banked SRAM of
``buf_sectors`` slots of ``slot_words`` words of ``axi_data_bits`` bits, shared by all word
ports, and the free list of frames. Its port list is the one of doc/interfaces.rst ("Buffer
manager"). Sub-modules: ``idn_buf_bank`` (one bank: arbiter, request register, RAM) and
``idn_buf_freelist`` (frame allocation and release), ``idn_buf_port`` (the request stage and
issue register of one word port) and ``idn_buf_credit`` (frame credits).

Sizes
-----

================================== ===================== =====================
item                               datacenter            boot
================================== ===================== =====================
word                               512 bits (64 B)       64 bits (8 B)
slot                               19 words (1,216 B)    72 words (576 B)
slots, frames                      384, 24 of 16 slots   16, 4 of 4 slots
words in the buffer                7,296                 1,152
banks (``buf_banks``)              4                     2
rows per bank                      1,824                 576
stored word (data + check bits)     523 bits              72 bits
bits per bank                      953,952               41,472
ASAP7 macros per bank (see below)  14 fakeram7_2048x39   9 fakeram7_256x32
                                   (1 deep, 14 wide)     (3 deep, 3 wide)
ports at the top (C + L + 3)       15                    6
alloc/free ports (1 + C)           9                     3
================================== ===================== =====================

The macro choice is made at elaboration by ``idn_ram_1p`` (doc/units/common.rst); the
figures above are what it picks for these bank sizes with the check bits (macro area
56 x 3,354 um^2 in datacenter, 18 x 344 um^2 in boot, from the platform's liberty files;
without the check bits it picked 64 fakeram7_256x256 and 10 fakeram7_128x64).

Address mapping
---------------

The global word address is ``g = slot * slot_words + word`` (a multiply by a constant, done
before the port stage's registers). The bank is ``g mod buf_banks`` (the low bits of ``g``) and the row in
the bank is ``g / buf_banks`` (the remaining bits). Consecutive words of a slot, and the last
word of a slot and the first of the next, fall in consecutive banks, so a port that streams
a slot visits the banks in turn whatever ``slot_words`` is.

Microarchitecture
-----------------

::

   req_i[p] --> addr map --> port stage p --+--> bank 0: RR arbiter -> grant reg --+
               (slot*SW+word, (2 entries,    |                                     |
                bank, row)    read fence)    |    issue reg p --> AND-OR select <--+
                                             |                    -> request reg -> RAM
                                             +--> bank 1 ... bank B-1
   req_ready_o[p] <-- port stage not full (registered)
   rsp_o[p]       <-- OR of the banks whose read of this cycle belongs to port p

* Port stage (``idn_buf_port``, one per port): a two-entry in-order queue that takes the
  request with its bank and row already split from the global address. ``req_ready_o`` is
  its registered not-full, so nothing returns combinationally to the requester; a push and
  a pop in one cycle keep one request per cycle. Its head (valid, bank, read fence) goes
  to the ``idn_rr_arb`` of its bank; a grant pops it into the port's issue register, where
  it stays for the next cycle (one register per port: a port pops at most one head per
  cycle).
* Read fence: a write is accepted when it enters a port stage, before it reaches its bank,
  so a read of another port accepted later could reach the bank first. When a read enters
  a port stage it records, for every other port, how many writes to its bank that port's
  stage holds (less one granted in that cycle); the counts fall as those writes are
  granted (a port's writes leave in order), and the read's head competes for the bank only
  when all of its counts are zero. Writes never wait. A read waits at most for the writes
  held when it arrived, each granted within the bank's round robin, so the wait is bounded.
* Per-bank arbitration, two cycles: in the grant cycle the ``NUM_PORTS``-way round robin
  grants one head (its request inputs are the heads' flops: valid, bank compare, fence);
  the grant is registered one-hot. In the next cycle the bank selects the issue register
  of the granted port by a one-hot AND-OR multiplexer into its request register. So the
  round robin and the 540-bit select (datacenter) sit in different cycles, and a bank
  still takes one request per cycle (the grant cycle of one request is the select cycle of
  the one before). After its scrub a bank never stalls, so every bank has the same fixed
  latency after a grant.
* Scrub after reset: from the release of reset each bank writes every one of its rows
  once, row 0 up to the last, one per cycle, with zero data and the check bits of zero
  (the scrub write enters the request register through the same AND-OR select), and grants
  nothing meanwhile. The bank is busy for its depth in cycles: 1,824 cycles in datacenter
  and 576 in boot (every bank at once); its first grant comes in the cycle after its last
  scrub write. Requests accepted meanwhile wait in the port stages (``req_ready_o`` falls
  once a stage is full). So every word has been written with its check bits before any
  reader sees it, and no read can raise an ECC flag on a word never written since
  power-up.
* Bank: ``idn_ram_1p`` of ``rows`` words, driven from the request register; read data
  appears one cycle later together with the registered port number of the read. Every
  word is stored with the check bits of a SECDED code (below).
* Read return: port ``p`` takes the read data of the bank whose read of this cycle belongs
  to ``p``. A port's stage pops at most one request per cycle, so at most one bank answers
  it per cycle (an assertion checks it).

Buffer ECC
----------

Each bank stores every word with its check bits: an extended Hamming code
(doc/units/common.rst, "Buffer word ECC"), 8 check bits per 64-bit word in boot and 11
per 512-bit word in datacenter, so the bank RAM is ``axi_data_bits`` plus that wide.

* Write: ``idn_secded_enc`` computes the check bits from the write data of the request
  register, in the RAM access cycle (the arbiter's select and the encoder's XOR trees
  sit in different cycles); the RAM writes ``{check bits, data}``. Every write is a whole
  word, so the check bits always belong to the data stored with them.
* Read: ``idn_secded_dec`` decodes the word the RAM returns, in the read data cycle
  (combinational after the RAM, before the read return multiplexer): the read data come
  three cycles after the grant (grant register, request register, RAM). A single-bit error (in the data or the check bits) is
  corrected in ``rdata_o`` and raises ``ecc_corr_o``; a double-bit error leaves the stored
  data in ``rdata_o`` and raises ``ecc_err_o``. Both are one-cycle pulses with
  ``rd_valid_o`` of that read and are exclusive. The stored word is not rewritten: a
  corrected word stays wrong in the RAM until its slot is written again, and each read of
  it counts again.
* ``ecc_err_o`` of a bank is the ``buf_rsp_t.ecc_err`` of the response that carries that
  read (to the port of ``rd_port_o``); ``idn_bufmgr`` reports ``ecc_corr_o`` and
  ``ecc_err_o`` of the banks to the top (doc/interfaces.rst, "Cache operations, flush,
  buffer ECC and host metadata"). Several banks can raise a pulse in the same cycle, one
  per read.
* A word not written since power-up holds the scrub's zero data with its check bits (the
  scrub after reset, above), so a read of it returns zero and raises no flag. A reader
  that reads a word it did not write gets stale but consistent data, never a false ECC
  event.
* Tests inject an error by flipping bits of a stored word in the bank RAM
  (``gen_bank[b].u_bank.u_ram.gen_array.mem_q`` without the macro mapping); the data are
  bits ``axi_data_bits - 1`` to 0 of the word, the check bits above them.
* Cost: in datacenter 11 more bits per row of each bank (the macro tiling changes, see
  "Sizes"), the encoder's 11 XOR trees of about 256 inputs (the parity bit about 512), and
  the decoder's trees with 512 compares of a 10-bit syndrome; in boot 8 more bits per row
  and trees of about 32 inputs. ``idn_bufmgr`` carries a bank's ``ecc_err_o`` in the
  ``buf_rsp_t.ecc_err`` of the response of that read and puts the pulses of every bank
  out on ``ecc_corr_o`` and ``ecc_err_o``; the top level counts them in the register
  file.

Ordering
--------

A port stage issues its requests in request order, and every bank returns read data a fixed
three cycles after its grant, so a port's read data come back in request order without a
reorder buffer, even when consecutive reads hit different banks with different waits.

A read of any port accepted in a later cycle than a write reaches the RAM after that write
(the read fence above). So a unit may hand a slot to another unit as soon as its last
write is accepted: the requesters need no write fence of their own. A read's data returns
before its requester can release the slot, so a write after the hand-over never overtakes
a read of the previous owner. (``idn_phy_adapter`` still reads one word after each received sector; the read
costs one bank access per sector and is no longer required by the buffer.)

Latency and throughput
----------------------

* Read latency: a read accepted in cycle ``k`` (into the port stage) is granted in
  ``k + 1`` at best and returns with ``rsp_valid_o`` in cycle ``k + 4`` at best (port
  stage, grant register, request register, RAM). A head waits at most ``NUM_PORTS - 1``
  grants of its bank, after its read fence has cleared, and after reset the bank's scrub
  (bank depth in cycles).
* ``rsp_valid_o`` has no ready: a requester issues reads only for receive space it holds.
* Per port: one word per cycle at most. Per bank: one word per cycle.
* Fairness: a port that keeps requesting a bank gets at least one of every ``NUM_PORTS``
  grants of that bank (round robin). A port streaming sequential words therefore gets at
  least ``1/NUM_PORTS`` of each bank.
* Timing: the address map (slot times ``slot_words`` plus word) ends in the port stage's
  registers; the grant cycle starts from registered heads (bank compare, read fence test,
  ``NUM_PORTS``-way round robin, 15 in datacenter) and ends in the grant register and the
  port stage's next state (pop, issue register enable); the select cycle starts from the
  grant register and the issue registers (the AND-OR select of the granted request, 540
  bits wide in datacenter) and ends in the request register; ``req_ready_o`` is a flop.
  Neither cycle has been timed on this RTL.
* Cost: two entries and an issue register of ``bank_req_t`` per port (datacenter: 15
  ports of 3 x 524 bits), a read fence of ``NUM_PORTS`` two-bit counts per entry, a
  ``NUM_PORTS``-bit grant register and a row counter per bank.

Bandwidth budget (datacenter)
-----------------------------

Words of 64 bytes per core cycle, for the read figure of the requirements (26 bytes of
corrected data per cycle at t = 40, codeword 1,110 bytes per 1,024 data bytes, so the
codeword rate is 28.2 bytes per cycle and one sector every 39.4 cycles) and 20 errors per
sector:

=================================== ============ ===============================
traffic                             words/cycle  note
=================================== ============ ===============================
PHY adapters, writes (8 channels)   0.44         28.2 B/cycle of codewords
codec lanes, reads (4 lanes)        0.44         the same codewords
DMA buffer reader (B2H)             0.41         26 B/cycle of data
PHY fence reads                     0.03         one per sector
correction, read-modify-write       0.61         20 errors in the ~17.3 words of
                                                 a codeword hit about 12.1
                                                 distinct words; one read and one
                                                 write each, 24 accesses per 39.4
                                                 cycles (1.02 if the flips of one
                                                 word are not merged)
total                               1.93         (1.32 without correction)
capacity (4 banks)                  4.00
bank utilisation                    48 %         33 % without correction
=================================== ============ ===============================

The program path (24 bytes per cycle from AXI) needs about 0.38 (DMA writes) + 0.38 (lane
reads of the data) + 0.03 (lane writes of metadata, CRC and parity) + 0.41 (PHY reads of
the codewords) = 1.2 words per cycle. A single port issues at most one word per cycle: the
correction port at 20 errors per sector needs 0.61 words per cycle if it merges the flips of
a word into one read-modify-write, and 1.02 (more than one port can take) if it does not.

Measured in a throwaway bench (not committed; the committed tests are written from this
document): every port streaming sequential reads, writes or a mix at
one request per cycle reached 4.0 words per cycle (datacenter, all four banks busy every
cycle) and 2.0 (boot), each port receiving 0.267 (datacenter, 4/15) and 0.334 (boot, 2/6)
words per cycle; with the per-port rates of the table above (channels 1/16, lanes 1/8,
correction 0.05, the two DMA ports 0.41 each, random arrival) every request was served:
1.56 words per cycle offered and delivered. Read data of written words were compared with a
reference memory in both configurations, with the behavioural RAM and with the ASAP7 macro
mapping and its macro models, and with random initial state.

Free list
---------

``idn_buf_freelist`` keeps the ids of the free frames in an ``idn_fifo_sync`` of
``num_frames`` entries (24 datacenter, 4 boot).

* Reset: the FIFO starts empty; a counter pushes ids 0 .. ``num_frames - 1``, one per cycle,
  in the ``num_frames`` cycles after reset. No grant and no release happen during the fill;
  ``free_frames_o`` counts up while it runs. Nothing relies on initial values.
* Allocation: ``alloc_req_i[a]`` is a level and ``alloc_two_i[a]`` its frame count (one or
  two, held with the request). One ``idn_rr_arb`` pick per cycle among the requesting ports
  whose count is in the FIFO (a two-frame request takes part only while two ids are
  there). A pick pops one id in its cycle and, for two frames, the second in the next
  cycle, in which no pick happens (releases only add ids, so the second pop always finds
  one). The grant is registered: ``alloc_gnt_o[a]`` is a one-cycle pulse one cycle after
  the last pop, with ``alloc_frame_o[0]`` (and ``alloc_frame_o[1]`` for two frames) in the
  same cycle: a request is granted whole, never in part. The port granted in a cycle is
  masked in that cycle, because it has not seen its grant before; a requester that lowers
  its level in the cycle after it sees ``alloc_gnt_o`` receives one grant.
* Release: ``free_valid_i/free_ready_o`` with ``free_frame_i``, one release accepted per
  cycle (``idn_stream_arb``, round robin). A released frame was allocated, so the FIFO has
  room for it; the ready also requires room.
* ``free_frames_o``: the FIFO count, ``clog2(num_frames + 1)`` bits (5 datacenter, 3 boot).

Frame credits
-------------

``idn_buf_credit`` sits between the frame requests and the free list and decides which
request the free list sees. Alloc port 0 is the front end, which asks for one frame per
program, naming the program's die (``alloc_die_i``), before the program's data is fetched
from the host; alloc port ``c + 1`` is the sequencer of channel ``c``, which asks for the
frames of a read after tR in one request, one frame or two (``alloc_two_i``, a two-plane
read). A program frame goes back once the data-in of its plane has put every sector of it
on the bus (the sequencer releases it; the die has the data from then on, and a program
FAIL is reported, never replayed from the buffer), and a read frame once the DMA master
has written its sectors to the host (the front end releases it).

Shares, from ``idn_cfg_pkg``:

====================================== ===================== =====================
share                                  datacenter            boot
====================================== ===================== =====================
frames (``num_frames``)                24                    4
read share (``read_frames``)           4                     2
program pool (``prog_pool_frames``)    20                    2
per die (``CFG.prog_die_frames``)      2                     2
====================================== ===================== =====================

The read share is two frames per four channels, two at least; the program pool is the
frames less the read share.

``cfg_valid`` checks at elaboration that the read share leaves room for a two-plane
program, and that ``prog_die_frames`` is at least the plane count, at most the pool and at
most 3 (the per-die counters are two bits).

Rule
  * Program credits: the frames granted to port 0 and not yet released (programs not yet
    through data-in, or dropped before it) number at most ``prog_die_frames`` per die and
    at most the program pool in all. A frame is counted from its grant, with the die the
    request named (a table of ``num_frames`` die numbers), until its release; the release
    is registered first, so a frame counts one cycle longer, which only delays the next
    program grant. ``prog_credit_o[d]`` shows that die ``d`` may take one more frame; the
    front end takes a parked program only for a die whose credit it shows (doc/units/
    frontend.rst), so a program for a die whose programs already hold frames never holds
    frames ahead of one for an idle die, and never waits in the front end's way.
  * The read share is never held by programs: reads may take any free frame, programs at
    most the pool.
  * Whole grants: a request is for all the frames it needs (one, or two for a two-plane
    read) and is granted in one pulse once the free list holds that many, never in part.
    No request depends on another, so there is no lock and no timing rule between
    requests.
  * Order: a request is present when it is raised, and for port 0 only while its die's
    credit and the pool have room. The present requests are taken one at a time in
    round-robin order (``idn_rr_arb`` over the ports); the taken request is passed to the
    free list as soon as the free list holds its frame count, and nothing else is taken
    until its grant. While it waits, the count it waits for can only grow (frames only
    return), and the credit and pool room of a taken program request can only grow (only
    program grants use them). A request that stays present is taken after at most
    ``NUM_ALLOC - 1`` others.
  * Requests stay, with their frame count and die, until their grant: a taken request's
    grant may already be on its way. The front end keeps a stopped program's request
    until the grant and posts the frame with no job (the tag table releases it); the
    sequencer's allocation state ends only at the grant.

Why no mix of reads and programs deadlocks. Suppose requests wait and no frame is
returned any more. A frame is held by (a) a program not yet through data-in, (b) a read.
(b) returns once its data out, the codec and the DMA master have moved its sectors, which
needs no other frame; so (b) frames all return, and eventually every frame not held by
(a) is free. (a) frames number at most the program pool, so at least the read share
(two or more) is then free. The taken request waits only for its frame count: a read
asks for two at most and is granted; a program request is only taken with pool room, so
the frames not held by programs are more than the read share and one is free. So the
taken request is granted and the round robin takes every present request in turn: every
read obtains its frames whatever the programs hold. Each read then completes; a program
queued behind a read in a die queue is dispatched in turn and goes through data-in, which
needs only the bus (kind (a) returns); the front end's next program waits at most until
one of them has. The formal proof (below) checks the steps of the first half on a reduced
model, with program frames held for ever.

Formal proof (``make formal-idn_buf_credit``, ``dv/formal/idn_buf_credit.sby``, reduced
model): ``idn_buf_credit`` in the boot configuration (4 frames, 4 dies, read share 2, pool
2, two program frames per die) with the front end and two channel ports (task
``boot_a3``) and with one channel port (``boot_a2``); the free list is replaced by its
contract, which ``formal-idn_buf_freelist`` proves (frames chosen freely among the free
ones, granted whole one or two cycles after the pick, the granted port not picked again in
its grant cycle, one release accepted per cycle). The environment is free within its
contract: requests stay with their count and die until the grant, the front end asks for
one frame, releases keep valid and frame until ready and release only held frames, every
read frame is offered for release within 8 cycles of its grant, and program frames may be
held for ever. Proved with ``abc pdr`` (unbounded): grants one-hot, only to a port that
asks, whole and never of a held frame; program frames within the pool and within each
die's credit; the credit shown for a die never above what is left; and a waiting request
(the front end's while its die and the pool have room) passed over by at most
``NUM_ALLOC - 1`` grants. With the pool bound, a taken read always finds its frames among
those programs do not hold, and with the free list's proved grant of a request that fits,
these are the steps of the argument above. The cycle bounds themselves (no read request
waits 96 cycles, no program request 96 cycles while it has room) are not proved: a prove
task on them (with the RTL free list) had not finished after 16 minutes and was stopped;
they are checked only as concurrent SVA in
``make formal-sim-idn_buf_credit`` (Verilator, the RTL free list, random legal stimulus,
phases that hold program frames for ever, one reset under traffic), with every other
property. The cover task reaches every frame held while a read asks, a two-frame read
waiting with the program pool full, a two-frame grant and a program grant while reads hold
frames.

Cost: a grant every three cycles at most (four for two frames); a NAND page takes
thousands of cycles, so the grant rate does not limit throughput. A taken request that
waits for frames holds up the requests behind it (the taken one is the oldest in the round
robin), for as long as a read in progress takes to return a frame.

The program path checked for use of frames after data-in: the sequencer releases a
program's frame once its plane's ``PEV_DIN_END`` events are all in; the PHY adapter sends
``PEV_DIN_END`` after the sector's last beat has left it for the PHY (every word of the
sector read from the buffer before), with the double-bit buffer-ECC flag in the event,
and the sequencer decides on FFh instead of the confirm from that flag alone; nothing
reads a program's frame after its data-in (read in ``idn_phy_tx``,
``idn_seq_die_frames`` and ``idn_seq_die_flow``; no test targets it).

Assertions
----------

At the end of each module under ``ifndef SYNTHESIS``: request valid held until ready and the
request unchanged while it waits, slot and word in range, one grant per head, one bank
answering a port per cycle, bank grants one-hot and only to requesters, bank row in range;
free list: a bitmap of allocated frames (assertion code only) checks that a frame is never
freed twice nor allocated while allocated, freed ids in range, release valid held and stable,
one-hot grants, no allocation from an empty list, no push into a full list, count in range.
The free list also checks that the second pop of a two-frame grant happens alone and for
one port. Frame credits: one request passed at a time, grants only to the taken request,
the taken request one-hot and held (with its frame count and, for the front end, its die)
until its grant, one release per cycle, program frames within the pool, per die within
``prog_die_frames``, their count equal to the frames marked held, a program frame never
granted while held and a program grant only with room; at the buffer manager's ports,
requests held with their frame count until the grant, the front end asking for one frame
of a die in range. Front end: pops one-hot and only for a die with credit, pushes of a die
in range, the frame request held until its grant. The FIFO and arbiter cells carry their
own (overflow, underflow, one-hot).

What was run
------------

On the RTL with the per-die program credits, the read share and whole grants (seed 1):

* ``make lint`` (both configurations, Verilator ``-Wall``, slang, the bench lint, Verible's
  format check) and ``make elab-boot-top``: pass. ``make elab-datacenter-top`` was not run.
* ``make formal formal-sim``: 53 of 53 tasks and 13 of 13 benches pass, the new
  ``idn_buf_credit`` proof and bench and the free list's updated ones included (see
  doc/formal.rst).
* ``make test-top-boot``: 81 of 82 runs pass; ``top-boot-cache_program`` fails as listed in
  the known failures (no 15h at dies 2 and 3). Boot figures (no targets):
  ``program_2plane_bytes_per_cycle_boot`` 1.20 (1.36 on the tree before; 0.55 on this RTL
  before the front end kept a die's pair together), ``read_2plane_cache_bytes_per_cycle_boot``
  1.74, ``random_4k_dq_busy_percent_boot`` 17.11.
* Datacenter (``build/top_datacenter``, no coverage): ``top-datacenter-fig_program_2plane``
  gives ``program_2plane_bytes_per_cycle`` 25.84 (24.81 before; completed 25.57, first post
  to last completion 24.12, ``axi_reads_outstanding_peak`` 32); the same with
  ``TOP_ARGS=+FIG_FILL_DIE_FIRST`` (run as ``build/top_datacenter/sim
  +TEST=fig_program_2plane +FIG_FILL_DIE_FIRST`` on that build) 25.78 (10.18 before;
  completed 25.81, first post to last completion 23.97). ``top-datacenter-fig_random_4k``:
  ``random_4k_dq_busy_percent`` 86.48. ``top-datacenter-fig_read_2plane``:
  ``read_2plane_cache_bytes_per_cycle`` 26.57 (first post to last completion 26.15) and
  ``axi_writes_outstanding_peak`` 10, one below the best listed in the known failures (11),
  which ``dv/summarize.py`` reports as a failed figure. ``top-datacenter-smoke``,
  ``random``, ``prog_read_errors`` and ``reset_traffic`` pass. These datacenter runs were
  made before plane 1's frame got its own sequencer port (``alloc_frame_p1_i``) and the
  top's declarations were put back in their alignment, a change of wiring only; the boot
  suite and lint were run again after it, with the same results and figures.
* Not run on this RTL: ``make elab-datacenter-top``, the other datacenter tests, the
  random test's other seeds in datacenter, coverage, mutants, synthesis and timing of the
  changed units.

The entries below are of earlier versions of the unit.

On the RTL with the scrub, the registered grant and the chained lock (seed 1 unless
named):

* ``make lint`` (both configurations): passes. ``make formal-idn_buf_freelist`` and
  ``formal-sim-idn_buf_freelist``: pass. The buffer bank proof (``formal-idn_buf_bank``,
  ``formal-sim-idn_buf_bank``) does not elaborate on this RTL: its wrapper drives the
  bank's former ``head_i`` and models a read returning two cycles after the grant with no
  scrub. A wrapper that models the ports' issue registers, the scrub and the three-cycle
  return was run on a copy (not committed here): ``p3_r2``, ``p2_r4`` and ``cover`` pass,
  and its Verilator bench passes.
* Boot top-level tests: smoke, random (seeds 1, 7, 13, 20, 25, 33), prog_read_errors,
  faults_buf_flip_single, faults_buf_flip_double, reset_traffic, abort, cache_read,
  plane_status, suspend, suspend_aging, suspend_race, suspend_timeout, retry, erase,
  mixed_t, raw, axi_error, status_fail, rx_timing, meta and the three figure workloads
  pass (boot figures as before: ``program_2plane_bytes_per_cycle_boot`` 1.36,
  ``read_2plane_cache_bytes_per_cycle_boot`` 1.63, ``random_4k_dq_busy_percent_boot``
  12.28); cache_program and hol fail as listed in the known failures. With the scrub and
  the registered grant but the earlier lock by pairs alone, boot ``random`` (seed 1)
  stopped with every frame held (two partial reads, two programs not dispatched): the
  case the lock by pairs did not cover (below); the chained lock fixed it.
* Datacenter top-level tests on this RTL: smoke, random, prog_read_errors, abort,
  reset_traffic, cache_read and the three figure tests pass;
  ``program_2plane_bytes_per_cycle`` 20.25 (``top-datacenter-fig_program_2plane``; 19.80
  on the tree before), ``read_2plane_cache_bytes_per_cycle`` 27.39
  (``top-datacenter-fig_read_2plane``; 27.46 before, and 27.46 with the scrub and the
  registered grant under the lock by pairs alone), ``random_4k_dq_busy_percent`` 73.31
  (``top-datacenter-fig_random_4k``; 73.30 before), ``axi_writes_outstanding_peak`` 10.
  The random test's other seeds were not run in datacenter.
* ``make elab-boot-top`` and ``make elab-datacenter-top`` pass.

* ``verilator --lint-only -Wall`` (only SYNCASYNCNET from the assertion resets), ``slang``
  and Yosys ``read_slang; proc; check -assert`` in both configurations, with the
  behavioural RAMs and with ``IDN_ASAP7_MACROS`` / ``IDN_ASAP7_MACROS_SIM`` (macro mapping);
  with the macros taken from the platform's liberty files as black boxes, the boot buffer
  elaborates to 10 ``fakeram7_128x64`` instances.
* The throwaway benches above (Verilator, assertions on).
* A rough timing look, not a sign-off: boot configuration, Yosys ``synth`` and ABC
  (``-D 2500``) on the ASAP7 RVT slow-corner libraries with the macros as liberty black
  boxes, OpenSTA at 2.5 ns with 0.5 ns of input and output delay, no wires, no buffering:
  worst path a read-data output (bank port register to ``rsp_o``), 983 ps of slack;
  5,704 cells, 946 um^2 of logic besides the 10 macros. The datacenter buffer was not timed
  (the same rough flow cannot buffer its 512-bit enables without a placement). This look
  was taken on the buffer with per-port two-entry request queues, before requests went
  straight to the bank arbiters; it was not repeated on the current RTL, whose request
  cycle is longer (see the timing hazard above).
* Port stages and read fence (``idn_buf_port``): ``make lint`` (both configurations),
  ``make elab-boot``, and the boot top-level tests smoke, random, abort, suspend,
  suspend_aging, prog_read_errors, mixed_t, raw, reset_traffic, erase, retry, axi_error,
  status_fail, plane_status and rx_timing pass (seed 1; hol fails as before). No test
  targets the read fence directly (a read of a slot handed over in the cycle after its last
  write while that write waits for its bank); the datacenter figures were not measured on
  this version when it was committed.
* Frame credits by pairs: ``top-datacenter-fig_read_2plane`` (seed 1) gave 26.90 bytes per
  cycle with this rule, on the tree before the port stages, the cache sequences and the
  sequencer's cache work were added (21.25 with the lock held while a channel kept asking;
  21.26 with pending pairs on the tree with all three). The current tree with this rule has
  not been measured in datacenter. Boot top-level tests with this rule on the current tree
  (seed 1): smoke, random, cache_read, abort, suspend and prog_read_errors pass;
  cache_program fails on its two-plane case (frames, see the die scheduler chapter). hol
  fails as before: its read waits in the front end behind programs that wait for frames,
  not in the buffer manager.
* Frame credits (``idn_buf_credit``), first version: ``make lint`` checks of both configurations
  (Verilator -Wall, slang), ``make elab-boot``, and the boot top-level tests (18 of 18 pass;
  the figure workloads run by hand in boot: program workload 0.38 bytes per cycle before,
  0.99 after with the scheduler's merge window, three of its eight programs two-plane). The
  datacenter figure tests were not run on this version (no datacenter build slot free in
  time); the deadlock argument above is a proof sketch, not a formal proof, and no test
  targets a deadlock mix directly.
* No unit-level committed test (the buffer runs in every top-level test,
  doc/test_plan.rst); the frame free list is proved by ``make formal``; no coverage and no
  OpenROAD flow run of this unit yet.

Not built yet, known limits
---------------------------

* A stored word with a corrected single-bit error is not rewritten (each read of it counts
  again) until its slot is written again.
* A port issues one word per cycle. A port whose request waits for a busy bank blocks its
  later requests to other banks (in-order issue).
* Frames are returned whole: a sector slot is not reused before the rest of its frame is
  free, and a program's credit returns with its frame, at the end of its plane's data-in,
  not sector by sector.
* A taken request that waits for frames holds up every request behind it in the round
  robin (reads of other channels included) until a read in progress returns a frame.
  Letting requests of other dies pass it was not built. Only one case gains: a two-frame
  read taken while one frame is free, which a one-frame request (a program of another die,
  a one-plane read) could take; a taken one-frame request waits only while no frame is
  free, when nothing else fits either. Such a pass needs a bound of its own (a taken
  request passed at most a fixed number of times, then nothing passes, so the count it
  waits for only grows again), and it breaks a proved property as stated: that a waiting
  request sees at most ``NUM_ALLOC - 1`` grants before its own (``formal-idn_buf_credit``,
  ``gwait``), which would become ``NUM_ALLOC - 1`` times one plus that bound. The proof
  and its bench would need that property restated first.
* The program pool bounds every program frame not yet through data-in, dispatched or not
  (20 datacenter, 2 boot): in boot only one two-plane program holds frames at a time, so
  the boot program workload moves fewer bytes per cycle (see "What was run").
