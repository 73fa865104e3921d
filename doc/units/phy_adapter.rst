PHY adapter
===========

``idn_phy_adapter`` (``rtl/phy``), one per channel, turns the channel sequencer's
``phy_op_t`` operations into NAND bus cycles on the digital PHY interface, moves sector data
between the bus and the buffer, and reports events and decode jobs. Its port list is the one
of doc/interfaces.rst ("PHY adapter"). Sub-modules:

* ``idn_phy_tx``: executes the operations in order and writes the transmit entries; reads
  the buffer for ``POP_DIN``.
* ``idn_phy_tx_timing``: the PHY-cycle timings of the entries (CE, CLE/ALE, DQS and DQ
  output enable setup and hold, below).
* ``idn_phy_rx``: receives read data, counts zero bits, descrambles and packs buffer words
  for ``POP_DOUT``; returns status bytes.
* ``idn_phy_rx_wr``: writes the packed words to the buffer, emits ``PEV_DOUT_END`` with the
  last word of each sector, issues the sector's write fence and then queues its codec job.
* ``idn_phy_guard``: the bounded waits (``PEV_TIMEOUT``) and the flush sequence.
* ``idn_scrambler`` (two instances): the keystream of the page-seeded scrambler.
* ``idn_sync``: two-flop synchronizer of ``rb_n_i`` onto ``rb_n_sync_o`` (reset value all
  ones).

Transmit entries and credits
----------------------------

Every NAND bus cycle the adapter cares about is one ``phy_tx_t`` entry written with
``phy_tx_valid_o`` into the PHY's transmit FIFO. The adapter starts with ``phy_tx_credits``
credits (``idn_credit_cnt``), spends one for each entry it writes and gets one back per
``phy_tx_credit_i`` (the PHY consumed an entry). It writes an entry only with a credit, so the
PHY FIFO never overflows. Because gaps that matter for NAND timing are themselves entries
(idle entries: CE as in the operation, no strobe, ``dq_oe`` low), the spacing on the bus
does not depend on when the entries were written; a PHY that stalls only stretches it.

The adapter assumes this of the PHY (the PHY is a testbench model): it plays one entry per
cycle in order; between entries, when its FIFO is empty, it keeps CE as in the last entry and
drives no strobe; it returns read bytes only for ``re`` strobes, in strobe order.

The entry register is reset to all CE high and no strobe.

Operations
----------

Operations are executed in order, one at a time; an operation accepted in cycle k has its
first entry on ``phy_tx_valid_o`` in cycle k + 2, given a credit. The next operation is
accepted in the cycle that decides the last entry of the current one (``pop_ready_o`` is
high in the idle state and in that cycle), so the entries of consecutive operations follow
each other with no idle entry between them. ``POP_STATUS`` and ``POP_DOUT`` write their
first strobe in their first cycle; ``POP_DIN`` has the buffer read latency before its first
data entry.

============ ===============================================================================
op           entries and behaviour
============ ===============================================================================
POP_CMD      one entry, beat 0 only: ``cle``, ``we = 0001``, ``dq[0] = byte_val``,
POP_ADDR     ``dq_oe``; ``ale`` instead of ``cle`` for an address. Consecutive command or
             address entries are ``t_wc`` entries apart: after one, a counter of
             ``t_wc - 1`` entries runs down on every entry written, and a command or address
             waiting for it writes idle entries.
POP_WAIT     ``wait_cycles`` idle entries (none for 0).
POP_CE_OFF   one entry with every CE high.
POP_FEAT     one entry with ``we = 1111`` and the four bytes of ``feat_data``, least
             significant byte on beat 0.
POP_STATUS   waits until the receive side has nothing left to do (so that events stay in
             order), writes one entry with ``re = 0001`` and ``dqs_gate``, waits for the byte
             and sends ``PEV_STATUS`` with it.
POP_DIN      waits until the receive side has nothing left to write, then reads the slot's
             words 0 .. ceil(len / word bytes) - 1 and sends ``len`` bytes, four per entry
             (the last entry has ``we`` only for its bytes), scrambled when the op's
             ``scramble`` flag and ``regs_i.scramble_en`` are set and ``raw`` is clear.
             ``len`` is the sector's pitch on the packed page; in an ECC sector the bytes
             from ``codeword_bytes(t)`` on (the pad, at most ``pack_bytes - 1``, from a
             constant table indexed by t) are sent as FFh, unscrambled, whatever the slot
             holds there; a raw sector sends its ``len`` slot bytes.
             Sends ``PEV_DIN_END`` after the last entry.
POP_DOUT     takes a receive context (two: the sector being received and the next one)
             and writes read-strobe entries with ``dqs_gate`` for ``len`` bytes, four per
             entry, the last with ``re`` only for its bytes, the first in the cycle the
             context is taken. The op ends with its last strobe; the receive side finishes
             the sector in the background (below), so the strobes of the next
             ``POP_DOUT`` follow without a gap.
============ ===============================================================================

CE: every entry of every operation except ``POP_CE_OFF`` drives CE low for the operation's
die and high for the others; ``POP_CE_OFF``'s entry drives all CE high. With the PHY holding
the last entry, CE of the die is therefore low from the first entry of a phase until
``POP_CE_OFF``.

``dqs_gate`` is high on the strobe entries of ``POP_DOUT`` and ``POP_STATUS``, and on their
preamble and postamble entries (below).

PHY-cycle timings
-----------------

``idn_phy_tx_timing`` checks each entry an op wants to write against the timing registers,
counted in written entries (bus cycles). When a rule is not met it writes a filler entry
instead (no strobe, CE as the op's) that carries the levels the rule needs, and the op
writes its entry later; idle entries (``POP_WAIT`` and the ``t_wc`` spacing) carry the hold
and postamble levels still running and then the setup levels of the entry that follows
(while a ``POP_WAIT`` runs, the adapter looks at the next op offered on ``pop_i``), so a
setup or preamble that fits in a wait costs no cycle. Strobe entries of one kind that
follow each other (a data phase, consecutive address cycles) meet every rule without a
filler.

============ ===============================================================================
register     where it applies
============ ===============================================================================
``t_cs``     CE setup: a strobe entry (``we`` or ``re``) is written only after ``t_cs``
             entries with the same CE (the die's CE low), so after a change of CE, the
             first command of a phase waits ``t_cs`` entries.
``t_ch``     CE hold: the CE release of ``POP_CE_OFF`` comes ``t_ch`` entries after the last
             strobe entry at the earliest (the fillers keep the die's CE low).
``t_cals``   CLE/ALE setup: a command (address) entry is written only after ``t_cals``
             entries with CLE (ALE) set and no strobe; the fillers of the ``t_wc`` spacing
             carry the next latch level, so within the spacing it costs nothing.
``t_calh``   CLE/ALE hold: for ``t_calh`` entries after a command (address) entry the
             fillers and idle entries keep CLE (ALE) set; a strobe of another kind or
             latch level, or a CE release, waits for the end of the hold. Hold before
             setup, so CLE and ALE are never set together.
``t_clr``    CLE low to RE (tCLR): a read strobe entry (``POP_DOUT``, ``POP_STATUS``) is
             written only after ``t_clr`` entries with CLE low. The ``t_calh`` hold entries
             of the command before it have CLE high and do not count, so at least
             ``t_calh`` + ``t_clr`` entries separate a command (70h, E0h) from the first
             read strobe after it, whatever wait the sequencer puts between them.
``t_ar``     ALE low to RE (tAR): the same with ALE, after an address cycle (the last row
             cycle of 78h).
``t_rpre``   Read preamble: the first read strobe of a read window (``POP_DOUT``,
             ``POP_STATUS``) follows ``t_rpre`` entries with ``dqs_gate`` high and no strobe.
``t_rpst``   Read postamble: ``dqs_gate`` stays high for ``t_rpst`` entries after the last
             read strobe; a strobe of another kind or a CE release waits for its end.
``t_wpre``   Write preamble: the first data-in strobe of a write window (``POP_DIN``,
             ``POP_FEAT``) follows ``t_wpre`` entries with ``dq_oe`` high and no strobe.
``t_wpst``   Write postamble: ``dq_oe`` stays high for ``t_wpst`` entries after the last
             data-in strobe; a strobe of another kind or a CE release waits for its end.
``t_ceh``    CE high hold: a die's CE goes low again only ``t_ceh`` entries after it went
             high (the ``POP_CE_OFF`` of its last bus phase); until then the entries keep
             every CE high (a ``POP_WAIT`` at the start of the phase counts them as its
             own). Each die has its own count, so a phase of another die follows a CE
             release at once; the rule costs time only when one die's phases follow each
             other closely (a status poll right after a command phase, a split data phase
             resumed after a short phase of another die).
============ ===============================================================================

Fillers count as entries for the ``t_wc`` spacing and for the time-outs, and all the
sequencer's own waits (``t_whr``, ``t_rhw``, ``t_adl``, ``t_ccs``, ...) only lengthen by them.
A register of zero disables its rule.

The rules compare with a registered copy of the eleven registers above (``tim_q``, one cycle
after ``regs_i``), so the op handshake (``pop_ready_o``, which the rules decide through the
current op's last entry) starts from flops, not from the register file's outputs. The
delay is harmless: timings may be changed only while the block is idle (doc/registers.rst),
with no op in execution, and a write against that rule would only be applied one entry
later, between two values firmware chose. The copy resets to zero (rules off) and holds the
registers' values from the first cycle after reset, before any op's first entry (two cycles
after its accept).

Data in (program)
-----------------

::

   buffer --rsp--> prefetch FIFO (words) --> group select (4 bytes) --> XOR keystream --> entry

Reads are issued while ``outstanding reads + FIFO entries < FIFO depth``, so a read response
always has room (responses cannot be stalled). The FIFO depth is ``max(4, ceil(24 / groups
per word) + 2)``: 4 words (datacenter, a word lasts 16 entries) and 14 words (boot, a word
lasts 2 entries), which covers a buffer read latency of 24 cycles at full rate.

Data out (read)
---------------

::

   phy_rx_i --> input reg --> compact valid beats --> aligner (holds <= 3 bytes) --> group reg
   group reg --> zero count, XOR keystream --> pack into word --> write queue --> buffer port
                                                                   |
   end-of-sector queue (tag, sector, slot, t, raw, zero count)   +--> fence read --> codec job
   last word of the sector ----------------------------------------------------> PEV_DOUT_END

* The valid beats of a cycle carry consecutive bytes, beat 0 first; any number of them
  (0 to 4) may be valid in a cycle, at any positions.
* Receive contexts: a queue of two (length, scramble flag and seed, die, tag, sector, slot,
  t, raw), pushed when a ``POP_DOUT`` starts; the head is the sector being aligned and
  leaves with its last group. A new ``POP_DOUT`` starts while a context is free and the
  sectors in the contexts and in the end-of-sector queue are fewer than its two entries.
* The aligner forms groups of four bytes; the last group of a sector may be shorter. A
  group never mixes sectors: the bytes of a cycle are split at the head's end, and the
  next sector's first bytes wait in the hold (up to seven bytes: a partial group of the
  head and, at a sector boundary, the bytes that arrived with or before the head's short
  last group). The sector fields of the group register are taken from the head with the
  sector's first group, and the descrambler is seeded then.
* Zero count: the zero bits of the sector's codeword bytes, before descrambling, summed
  over the sector (16 bits): in a decode sector the first ``codeword_bytes(t)`` of the
  ``len`` (pitch) bytes (a constant table), so the pad bytes are not counted; in a raw
  sector all ``len``.
* The descrambler is reseeded with the op's ``seed`` at the start of the sector and advances
  by 32 steps per group. The seed is the LFSR state at the sector's column (the page's
  seed advanced by the sequencer's encoder), so the keystream position is the column on
  flash.
* Packing: groups fill the word from byte 0; a full word, or the sector's last word (written
  whole, the bytes past ``len`` are left from the previous word and are don't-care), goes
  into the write queue as a write of slot word 0, 1, ...
* Receive space: a word of the write queue is reserved with the first read strobe of the
  word and released when the word is accepted by the buffer; strobes of a new word wait for
  a free reservation. The write queue holds ``max(4, ceil(24 / groups per word) + 2)``
  words (4 datacenter, 14 boot), enough for a strobe-to-word round trip of 24 cycles at full
  rate. The receive path itself never stalls.
* End of sector: the cycle the sector's last word is packed, the adapter sends
  ``PEV_DOUT_END`` (die, tag, sector): from then on the sector's job is certain to be
  issued, whatever follows (a stop or a flush ends only sectors not yet reported). After
  the last write of the sector the adapter reads word 0 of the slot through its own port (a
  write fence: once the fence has entered the port's register slice, the sector's last
  write has been accepted by the buffer manager, which makes it visible to every port; see
  the buffer manager chapter). Then, when the job queue (2 entries) has room, it pushes the
  codec job: ``mode`` CODEC_RAW if ``raw`` else CODEC_DEC, ``tag``, ``slot``, ``sector``,
  ``t``, ``zero_count``, ``meta`` zero. The end-of-sector queue has two entries; a new
  ``POP_DOUT`` starts only with room in it.

Scrambler
---------

The 16-bit Fibonacci LFSR of ``idn_enc_pkg`` (comment above ``scramble_seed``; its
polynomial, seed and keystream position are in doc/interfaces.rst, "Sector layout, buffer
and flash"): one step outputs ``s[15]`` and shifts in ``s[15] ^ s[14] ^ s[12] ^ s[3]``.
``idn_scrambler`` computes
the 32-step output and next-state functions at elaboration as masks of the 16 state bits
(a constant function that runs the LFSR symbolically) and implements them as XOR trees: each
keystream bit and each next-state bit is the parity of the state ANDed with its mask. Output
step ``i`` is byte ``i/8``, bit ``7 - i%8`` of the keystream word, so byte 0 bit 7 is the
first output bit, as the specification requires. The state is never zero (the seed
function never returns zero; an assertion checks the state).

Events and ordering
-------------------

``pevt_valid_o``/``pevt_o`` are one register. ``PEV_DOUT_END`` comes from the receive side,
which cannot wait; ``PEV_TIMEOUT`` from the guard and ``PEV_STATUS`` and ``PEV_DIN_END``
from the transmit side wait a cycle if the receive side has one (the time-out goes before
the transmit side's event). No event leaves during a flush. Events leave in operation
order except that command, address, wait, feature and CE operations and the strobes of the
next ``POP_DOUT`` after a ``POP_DOUT`` execute before that sector's ``PEV_DOUT_END`` (the
data-out events themselves stay in sector order). ``POP_STATUS`` and ``POP_DIN`` wait until every
earlier sector has been reported.

Bounded waits
-------------

``idn_phy_guard`` bounds every wait of the adapter by ``timeout_misc`` cycles without
progress:

* Read bytes: the guard counts the bytes requested by read strobes (one for
  ``POP_STATUS``, the strobed bytes of ``POP_DOUT``) and the bytes received. While some are
  outstanding, a counter runs and restarts with every byte received; at ``timeout_misc`` the
  wait has expired. The event names the data-out sector being received (its die and tag),
  or, with no data-out in reception, the ``POP_STATUS`` in execution.
* Transmit credits: while the PHY holds credits, a counter runs and restarts with every
  credit returned; at ``timeout_misc`` the wait has expired. The event names the op in
  execution.

On expiry the guard sends ``PEV_TIMEOUT`` (die, tag; ``data[PEV_DATA_BYTES_OWED]`` set when
the byte watchdog expired, clear when only the credit watchdog did) and stops the adapter
until a flush:
no entry is written, no op is taken (``pop_ready_o`` low), the receive context is ended
and received bytes are dropped, so no sector is reported after the time-out. Sectors
reported before it still finish (buffer writes, fence, codec job, receive stream), so the
count of ``PEV_DOUT_END`` events up to the time-out is the count of codec jobs of the op.

One sector is reported in the stop's first cycle itself: a decode sector whose receive
stream has already passed the lane word that holds its codeword's last byte. A sector's
data-out moves its pitch on the packed page (the chapter of the channel sequencer), which
in boot (2-byte lane words, 4-byte packing unit) can go on up to two pad bytes past that
lane word (in datacenter the lane word and the packing unit are both 8 bytes, so the
pitch ends with it), while the codec closes a decode sector at its codeword's last lane
word: its syndromes and check
data are then ready and wait for the sector's job, and they hold the syndrome lane (which
in boot serves both channels) until a job takes them. When a die stops in that pad,
``idn_phy_rx`` (input ``kill_close_i``, the stop not being a flush) ends the sector at the
stop: its word in progress, or its last whole word again, goes to the write queue as the
sector's last word (its space is reserved, since a byte of it was strobed), followed by
the fence, ``PEV_DOUT_END`` (it leaves before ``PEV_TIMEOUT``) and the codec job with the
zero count of the bytes received. The sector's bytes in the buffer past the codeword are
don't-care. The stream bytes count from the sector's first group; the codec closes at
``codeword_bytes(t)`` rounded up to ``max(lane bytes, dq_beats)`` (a constant table).
A stop that comes with a flush (another die's time-out) reports nothing: no event leaves
during a flush. Such a sector, when the codec has closed it, gets a ``CODEC_DISCARD`` job
instead (below, "Sector numbers and discards").

Sector numbers and discards
---------------------------

``idn_phy_rx`` numbers the decode sectors it sends on the receive stream, modulo
``2^RX_SEQ_BITS`` (256), from zero after reset and after every flush: the number is taken
with a decode sector's first group into the group register (``next_seq_q``, which then
counts on; a raw sector takes no number) and goes on every group of the sector
(``rx_strm_t.seq``) and on its job (``codec_job_t.seq``; a raw job carries the number of
the last decode sector, which the codec ignores). The codec compares it with the number of
the records it pairs the job with (doc/units/codec.rst, "Pairing").

Every decode sector that the codec has closed gets exactly one job: its decode job, or a
``CODEC_DISCARD`` job. The codec closes a sector at the lane word that holds its
codeword's last byte, so a sector whose stream has passed ``close_at`` (the constant of
"Bounded waits") when its receive context is ended is closed there (its last groups are in
the stream queue or in the codec). A time-out stop ends it with its decode job (above); a
flush ends it with a discard: the job fields of the sector with ``mode = CODEC_DISCARD``
and its number enter the end-of-sector queue behind the reported sectors (the slot the
sector had reserved there), without a buffer word, a fence or an event, and leave for the
codec in queue order, so the codec meets them in sector order. The codec drops that
sector's records and sends no response.

Flush
-----

``flush_i`` is a level from the sequencer (a channel reset), held until ``flush_done_o``.
The adapter's units take it registered: the guard's ``flushing_o`` (its state out of
``FL_RUN``) follows ``flush_i`` by one cycle, so no combinational path runs from
``flush_i`` to ``pop_ready_o`` or any other output. From the cycle after ``flush_i`` rises
through the last cycle of ``flush_done_o`` the adapter takes and drops every op (``pop_ready_o``
high), drops the op in execution and the prefetched data-in words, writes no entry, ends
its receive context and drops received bytes. No event leaves from the cycle after
``flush_i`` rises (the event register takes ``flush_i`` itself), so one pending in the
flush's first cycle is dropped as before.

In the flush's first cycle (``flush_i`` high, ``flushing_o`` not yet) the adapter is
already stopped: the sequencer raises ``flush_o`` only for a channel reset, which only a
``PEV_TIMEOUT`` of this adapter starts, and the expiry that raised that event set the
guard's stop in the same cycle; the stop falls only at the end of a flush. So in that cycle
``pop_ready_o`` is low, no op is taken and no entry or strobe is written. The sequencer
sends no new op once ``flush_o`` is high (its bus is held), but its output register may
still offer one it loaded before; that op is held one cycle and then taken and dropped.
Assertions in the adapter and the guard check that a flush starts only on a stopped
adapter and that its first cycle takes no op and writes no entry. The guard
(``idn_phy_guard``) then runs these steps:

1. Credits and read bytes (state ``FL_DRAIN``): it waits until the PHY has returned every
   transmit credit, at most ``timeout_misc`` cycles without a credit returned. The credit
   wait of the flush starts with the flush: the credit counter of "Bounded waits" counts
   from zero from the first cycle of ``FL_DRAIN`` (the cycle after ``flush_i`` rises), so a
   credit time-out that started the flush leaves the PHY ``timeout_misc`` cycles more to
   return its credits. Only when this wait expires is the count set back to
   ``phy_tx_credits`` (the PHY is taken as empty); a credit returned while the count is at
   ``phy_tx_credits`` is not counted, so the count never exceeds the PHY FIFO's depth. The
   step also waits until every strobed byte has been received and dropped; bytes that a
   die does not drive are given up after 64 cycles without a byte, counted once every
   credit is back (a byte comes only after its entry is played; 64 cycles is longer than
   the PHY's fixed receive latency and any pause inside a data phase).
2. Drain into the codec (``FL_CODEC``): the sectors reported before the flush finish their
   buffer writes and fences, their codec jobs leave (the codec takes a decode job once its
   syndromes are ready), a discard of the cut sector (above) leaves after them, and the
   stream queue empties into the codec. The step ends when nothing is left (no buffer
   access outstanding; write, end-of-sector, job and stream queues empty) or after
   ``timeout_misc`` cycles without progress (no stream group, job, buffer request or
   buffer response moved).
3. Codec flush (``FL_REQ``): ``strm_flush_o`` (the codec's ``rx_flush_i[c]``) rises and
   the guard waits for ``codec_ack_i`` (the codec's ``rx_flush_ack_o[c]``), at most
   ``timeout_misc`` cycles. The codec drops the channel's partial stream state and every
   closed record no job has taken, then acknowledges (doc/units/codec.rst, "Flush").
   From the request on, the codec answers every job of the channel it takes without
   pairing it: a decode job ``SEC_PAIR_ERR`` with ``corrected`` = ``PAIR_FLUSHED`` (never
   corrected or released as data, no ``ERR_CODEC_PAIR``; the front end reads the sector
   again, doc/recovery.rst, "What a flushed operation becomes"), a raw job as usual, a
   discard is dropped.
4. End (``FL_FIN``): with the request still high, whatever step 2 left in the stream queue
   is dropped (only after an expired wait), the sector numbers restart from zero, and the
   jobs still in the job and end-of-sector queues (only after an expired drain) go on to
   the codec, which answers them as in step 3. The guard waits until the buffer port is
   idle (writes and fence reads already accepted, and ``POP_DIN`` reads cut short, whose
   data is dropped; the buffer manager answers every accepted request) and the queues are
   empty, at most ``timeout_misc`` cycles without progress (no stream group, job, buffer
   request or buffer response moved). Then the request falls (unless the step expired,
   below), ``flush_done_o`` rises and stays high until ``flush_i`` falls; the adapter runs
   again from its reset state (space reservations restart from zero once the queues are
   empty).

A wait of steps 1 to 4 that expires (credits resynchronized, the drain, the acknowledge or
the end not complete within ``timeout_misc``) does not stop the flush: it goes on to the
next step, and ``flush_timeout_o`` pulses once in the cycle ``flush_done_o`` rises
(``ERR_FLUSH`` in ``REG_ERR_CAUSE`` where the top wires it to the register file). Every
step is bounded: the flush takes at most about ``4 x timeout_misc`` cycles plus 64 while
nothing moves (each wait restarts with progress, and what can move is bounded by the work
queued: the end-of-sector queue's two sectors, two jobs and the stream queue). After a
normal flush, every transmit credit is at its reset count, every reported sector's job has
been issued, and neither the adapter nor the codec holds a partial sector or an unpaired
record of the channel.

Tail of an expired end (step 4 past ``timeout_misc``, which needs the codec's response path
to the front end stopped that long, for instance by a host that holds the read data's AXI
writes): the flush ends, but the jobs still queued are not dropped. The guard keeps the
codec's request high (``tail_q``, with the stream queue held empty and the sector numbers
at zero) until the job and end-of-sector queues are empty and the buffer port is idle, so
each of those jobs still reaches the codec and is answered ``PAIR_FLUSHED``: every
reported sector's result comes, and the front end's read waits for no result that never
comes. While the tail lasts the adapter runs the ops it is given (FFh, status, data-in),
except that no ``POP_DOUT`` takes a receive context (``hold_dout_o`` gates
``rx_dout_space``): a new sector's records, numbered from zero, would otherwise reach the
codec while jobs of the old numbering are still queued. The tail is bounded by the codec's
take of the jobs left (at most the two jobs and two end-of-sector entries), that is by the
front end's intake of codec results (itself bounded by the AXI time-outs), not by
``timeout_misc``; a ``POP_DOUT`` waits for it. A new flush during the tail runs as usual
(the request is already high, so the acknowledge comes at once).

Every reported sector gets exactly one codec response, whatever the flush does:

* A sector is reported (``PEV_DOUT_END``, counted by the sequencer in
  ``nand_done_t.sec_jobs``) in the cycle its last word enters the write queue, and its
  job enters the end-of-sector queue in the same cycle (``idn_phy_rx_wr``). From then the
  job is in exactly one place: the end-of-sector queue, the job queue, or the codec.
  Nothing drops either queue (a discard, which is never reported, is the only other entry,
  and the codec answers it with nothing); a job leaves the end-of-sector queue when its
  fence has been issued, which the buffer port does for every sector it wrote.
* The adapter's codec request falls only with both queues empty (step 4, or the tail
  after it), so every reported job has been taken by the codec by then, and the adapter's
  reset state afterwards holds none.
* The codec answers every job it takes exactly once: a paired decode job through the
  correction unit, an unpaired one (a mismatch, or a job of a flushing channel) and a raw
  job through its raw response queue.
* The take is bounded: with the flush request high, a job of the channel needs no records,
  context or solver, only a place in the codec's raw response queue (round-robin over the
  channels), which drains into the codec's response merge. So after the drain of step 2
  has expired, the flush waits only on the codec's response path to the front end, which
  every channel shares, not on the die, the bus or the codec's records; step 4 waits for
  it at most ``timeout_misc`` cycles without progress, and the tail takes the rest.

A sector of an expired drain is therefore answered ``SEC_PAIR_ERR`` marked
``PAIR_FLUSHED`` (``flush_timeout_o`` has raised ``ERR_FLUSH``), unless it reached the
correction unit before the request; the front end does not complete its read
``ST_PAIR_ERROR`` but reads the sector again (doc/recovery.rst).

In the codec, the stream's register slice and ``idn_codec_rx_chan`` of channel ``c`` take
the flush as a level (doc/units/codec.rst, "Flush"). While it is high they drop their
contents and every group of the stream, the unit sends no lane word, clears its
gearbox and lane-word register (a final word not yet taken by the lane has not closed its
sector) and its check data in work, and empties its check queue; after it, words are
dropped up to the next sector's first word. The lane leaves the bank's state alone (the
residue restarts with the next sector's first word, and a partial sector never reaches the
lane's last-word step, so it yields no syndromes) and drops the syndromes of the channel's
closed sectors when they reach its output.

A final word waits only while an earlier sector's check data is held for want of queue room
(the queue has two entries and the codec takes one with each decode job); in steady
streaming the check data enters the queue in the cycle the final word is taken.

Buffer ECC on data-in
---------------------

A ``POP_DIN`` response with ``buf_rsp_t.ecc_err`` (a double-bit error in the buffer word)
sets a flag that ``PEV_DIN_END`` carries in bit ``PEV_DATA_BUF_ECC`` of its ``data`` byte
(the other bits zero): the program data sent to the die contained a word that is not to be
trusted, and the sequencer can complete the program with a failed status.

Buffer port
-----------

``POP_DIN`` reads, ``POP_DOUT`` writes and fence reads use the one port; a ``POP_DIN`` starts
only when the receive side has nothing left to write, and no ``POP_DOUT`` starts during a
``POP_DIN``, so the two never share a cycle. Read responses during a ``POP_DIN``, and until
every read of a ``POP_DIN`` cut short by a flush has returned, are its data; at other times
they are fence responses.

The port's request side leaves through an ``idn_stream_reg``, so ``buf_req_valid_o`` and
``buf_req_o`` come from flops (the buffer manager computes the word address from them in the
same cycle). The register adds one cycle to every buffer access; the prefetch FIFO and the
write queue sizes include it.

Latency and throughput
----------------------

* Data phases: one entry of four bytes per cycle with a credit, in both directions.
* ``POP_DIN``: the first data entry leaves two cycles after the first buffer read returns
  (the buffer's read latency is at least three cycles); then the prefetch FIFO keeps the
  entries back to back.
* ``POP_DOUT``: strobes back to back, also across consecutive ``POP_DOUT`` operations (the
  next sector's strobes start in the cycle after the previous sector's last strobe, while
  its bytes are still in flight).

Measured in a throwaway bench (not committed): PHY model consuming one entry per cycle, read
latency 5 cycles, full-rate returns, the other buffer ports loaded at random:

* ``POP_DIN`` of 1,210 bytes (datacenter): 303 data entries in 303 consecutive cycles (no
  gap) at 10 %, 30 % and 100 % load of the other 14 ports; boot, 570 bytes: 143 entries in
  143 cycles at 10 % and 30 % load, 35 gaps at 100 % load (6 ports each asking one word per
  cycle of 2 banks, far beyond the budget).
* Two ``POP_DOUT`` of 1,206 and 37 bytes (datacenter): 312 strobe entries over 322 cycles
  (the 10 free cycles were the gap between the two sectors, which the single receive
  context of that version imposed; that bench was not rerun on the two-context form).
* Data, zero counts, job and event fields, ``t_wc`` spacing (3 entries), status byte,
  feature bytes and CE release were compared with an independent model in the bench
  (scrambler in the bench written step by step), with random beat grouping on the receive
  side, in both configurations.
* Random sequences of 400 operations (data-out of 1 to ``slot_bytes`` bytes, scrambled or
  raw; data-in; status; wait; command and address; CE release), PHY stalls on 20 % of the
  cycles, random receive grouping, ``job_ready_i`` low half the time, the other buffer ports
  loaded at 10 % and 60 %: every data-out sector read back from the buffer and compared,
  with its job, every data-in byte compared; 8 seeds per load and configuration, all
  passing, and 4 more seeds per configuration with random initial state
  (``--x-initial unique``).

Assertions
----------

Operation and job valid held and stable until ready; buffer request held and stable; an
entry only with a credit; one CE low at most; never ``we`` and ``re`` in one entry; DIN
prefetch FIFO never overflows and responses are expected; receive side: no bytes while idle,
no bytes past ``len``, one byte for a status, starts only when idle, write and end-of-sector
queues never overflow, reservations cover the write queue, fence responses expected;
transmit events held until accepted; data lengths non-zero and within a slot; the
scrambler state never zero; the credit counter and FIFOs carry their own.

What was run
------------

``verilator --lint-only -Wall`` (only SYNCASYNCNET from the assertion resets), ``slang`` and
Yosys ``read_slang; proc; check -assert`` in both configurations, and the throwaway benches
above (Verilator, assertions on).

A rough timing look, not a sign-off: Yosys ``synth`` and ABC (``-D 2500``) on the ASAP7 RVT
slow-corner libraries, then OpenROAD ``repair_design`` and ``repair_timing`` without
placement, 2.5 ns clock, 0.5 ns of input and output delay. Boot: 9,152 cells, 2,110 um^2,
all paths met, worst slack 72 ps (``buf_rsp_valid_i`` into the prefetch FIFO write
enables). Datacenter: 4,452 um^2; the flow left -651 ps on write enables that fan out to
512-bit registers, which it did not buffer without a placement (it reported 115 fanout
violations unrepaired); this is not a timing result either way.

No unit-level committed test (the adapter runs in every top-level test, doc/test_plan.rst),
no formal proof, no coverage and no OpenROAD flow run of this unit yet.

Bounded waits, flush, two receive contexts and the PHY-cycle timings: ``make lint`` targets
``lint-verilator-boot``, ``lint-slang-boot`` and ``lint-slang-datacenter``, ``make elab-boot``,
and the top-level boot tests smoke, rx_timing, random, erase, prog_read_errors, raw, retry,
status_fail, suspend, plane_status, reset_traffic, abort and mixed_t (seed 1) pass;
cache_read, suspend_race and faults fail as their known-failure entries say. The codec
boot bench (galois, reset, t_switch, stress) passes with the receive channel's flush logic
in place. Neither bench drives a flush yet: the sequencer's ``flush_o`` is not built, so
``idn_top`` ties ``flush_i`` low; the flush sequence, the time-out event and
``rx_flush_i`` have not run in any simulation, and faults (die_silent_status,
die_stop_data_out) still hangs its channel because the sequencer does not yet answer
``PEV_TIMEOUT``.

Sector numbers, discards and the flush agreed with the codec: ``make lint`` (both
configurations, clean), ``make elab-boot-top`` and the other boot elab parts, and ``make
test-top-boot`` (71 of 72 runs pass, the failure being the known cache_program entry; the
fault kinds die_stop_data_out, die_stuck_busy, die_silent_status, reset_traffic and
suspend_timeout among the passes) run on this tree; the datacenter runs are listed in
doc/units/codec.rst. ``flush_timeout_o`` is not yet wired to the register file, and no
test checks it or measures how often a top-level test reaches a discard (a flush in the
stride tail of a decode sector) or a flush time-out; the codec's side of both was driven by
a throwaway copy of the codec bench (doc/units/codec.rst).

The codec request held to the end of the flush and the jobs of an expired drain answered
by the codec (no reported job dropped): ``make lint`` (every target but ``lint-format``,
which lists three files of ``dv/top`` outside this change), ``make elab-boot-top`` and the
other boot elab parts, ``make test-top-boot`` (79 of 81 pass: cache_program as its
known-failure entry says, cpl_wr_deadlock on the test side), and on the datacenter top
smoke, random, fig_decode_latency and flush_decode_phases (doc/units/codec.rst). No test lets a drain expire
with reported jobs queued, so the answer ``SEC_PAIR_ERR`` to such a job and the wait of
step 4 for the job queue have not run; the top-level flush tests (flush_decode_phases, the
fault kinds) run the changed steps 3 and 4 only with empty queues.

``random_4k_dq_busy_percent`` (``make top-datacenter-fig_random_4k``, seed 1, lowest
channel): 73.45 before the two receive contexts and the early op accept, 74.84 with them
(without the PHY-cycle timings).

The end step bounded by ``timeout_misc``, its tail, and the registered copy of the timing
registers (this tree): ``make lint`` (every target, both configurations, clean), ``make
elab-boot-top``, ``make -j2 JOBS=2 TOP_COVERAGE= test-top-boot`` (136 of 138 runs pass;
cache_program and faults_rb_stuck_high fail as their known-failure entries say; among the
passes flush_decode_phases, reissue and its seeds, faults_flush_decode_phase,
faults_timeout_*, faults_phy_credit_loss, die_timeout_local, reset_traffic, random and its
seeds and random_full on its four seeds; the same counts again with
``assert_no_dout_during_codec_flush`` added), ``make -j2 test-codec-boot`` (18 of 18).
``make synth-unit-phy_adapter`` (through the big-build slot): 61,947 cells, 8,484.6 um^2;
WC setup +88.8 ps (worst the port path ``flush_i`` to ``pop_ready_o``; -27.8 ps before,
from ``regs_i`` to ``pop_ready_o``), register to register +581.9 ps (the timing copy
through the rules into the guard's strobed-byte count, a path that started at the
``regs_i`` port before), WC hold +47.2 ps, BC setup +496.3 ps, BC hold +10.8 ps (the R/B
synchronizer, before the clock tree). ``make test-codec-datacenter`` (big-build slot): 18
of 18; ``make elab-datacenter-top``: clean. Not run on this tree: the datacenter top tests
(queued behind other large builds and not reached in the time of this change).
A throwaway bench of ``idn_phy_guard`` alone (not committed; ``timeout_misc`` 50, the
codec's acknowledge one cycle after the request): an idle flush ends in 9 cycles with no
``flush_timeout_o``; with ``idle_i`` held low and no progress (a job the codec never
takes) the drain and the end each expire after 50 cycles, ``flush_done_o`` rises with the
``flush_timeout_o`` pulse in the same cycle, and the request, ``queue_drop_o`` and
``hold_dout_o`` stay high after the flush until ``idle_i`` rises, then fall together; a
job taken 30 cycles into the end step ends it without a tail. No committed test lets the
end step expire or reaches the tail, and none has a timing register written while the
block runs; the tail's hold of a ``POP_DOUT`` has run in no top-level simulation.

The flush's credit and byte waits counted from the flush's start, and a credit returned
at a full count not counted (this tree): ``make lint-format lint-verilator-boot
lint-verilator-datacenter lint-slang-boot lint-slang-datacenter`` pass; ``make
formal-idn_phy_tx`` (tasks boot, datacenter and cover) and ``make formal-sim-idn_phy_tx``
pass. Boot top-level runs (``make JOBS=3 -j3 top-boot-<run>``, seed 1 unless named), all
passing: smoke, random and its seeds 7, 13, 20, 25 and 33, random_full on seeds 1, 2, 3
and 5, flush_decode_phases, flush_results, die_timeout_local, die_offline, reset_lun,
retry_default_after_reset, reissue, rb_fault, reset_traffic, cache_read, cache_late,
read_merge, suspend, suspend_race, suspend_near_timeout, abort, late_abort,
fig_random_4k, fig_read_2plane and fig_program_2plane (their figures equal to those of
the tree before), and the fault kinds phy_credit_loss, rb_stuck_low, rb_stuck_high,
timeout_retry_feat, timeout_two_dies, timeout_two_channels, flush_decode_phase,
die_silent_status, die_stop_data_out, die_stuck_busy, suspend_timeout, reset_traffic and
core_reset_traffic; ``make TOP_FAULTS_PER_KIND=20 faults-phy_credit_loss``: 20 of 20
rounds complete once, nothing lost, duplicated or wrong, and the same with 10 rounds each
of die_silent_status, die_stop_data_out and flush_decode_phase (these runs include the die
context's intake hold, doc/units/chan_seq.rst, "Intake"). Datacenter (``make JOBS=3 -j2
top-datacenter-smoke top-datacenter-flush_results``, seed 1): both pass on the guard's
change without the intake hold; not run with it (its build did not fit the time of this
change). A throwaway bench of
``idn_phy_guard`` alone (boot, not committed; ``timeout_misc`` 1,000, a PHY that holds
ten entries and one strobed byte and returns no credit, the flush raised five cycles
after ``PEV_TIMEOUT``): with the ten credits returned one per cycle from 400 cycles into
the flush and the byte five cycles after the last, no resynchronization, no
``flush_timeout_o``, the byte counted and ``flush_done_o`` 417 cycles after the flush's
start; with the credits returned only about 2,000 cycles after the flush's start, one
resynchronization ``timeout_misc`` cycles into the flush, ``flush_timeout_o``, and the
ten late credits all came at a full count.

The flush taken a cycle after ``flush_i`` (``flushing_o`` from the guard's state, the
event register gated by ``flush_i`` itself, the two assertions of the flush's first
cycle): ``make lint-verilator-boot lint-verilator-datacenter lint-slang-boot
lint-slang-datacenter lint-format`` clean; boot top-level tests (seed 1) smoke,
flush_results, flush_decode_phases, die_timeout_local, rb_fault, reset_traffic, random,
fig_read_2plane and the fault kinds phy_credit_loss, rb_stuck_low, rb_stuck_high,
timeout_retry_feat, timeout_two_dies, timeout_two_channels, flush_decode_phase,
die_silent_status, die_stop_data_out and reset_traffic pass; ``make
TOP_FAULTS_PER_KIND=20`` on phy_credit_loss, die_silent_status, die_stop_data_out,
flush_decode_phase and timeout_two_channels: every round completes once, nothing lost,
duplicated or wrong, no assertion fails. ``make synth-unit-phy_adapter`` (datacenter):
63,838 cells, 8,709.6 um^2; WC setup +297.3 ps, the worst path from the transmit side's
op register through the PHY-cycle rules and ``op_done`` to ``pop_ready_o`` (register to
port); register to register +766.3 ps; BC setup +1,001.3 ps; hold before the clock tree
-34.7 ps WC and -28.6 ps BC from ``regs_i`` into the timing copy (the target fails on
these). OpenSTA on the same netlist finds no path from any input port to any output port.
Not run for this change: the datacenter top-level tests and the formal targets
(``idn_phy_tx`` is unchanged).

Bus time
--------

The adapter's share of a bus phase is its PHY-cycle fillers and the waits the sequencer
puts in the phase; the data strobes of consecutive ``POP_DOUT`` (and ``POP_DIN``) follow
each other without a gap. Measured in ``random_4k_dq_busy_percent``
(``make top-datacenter-fig_random_4k``, seed 1, a probe counting each played entry of the
20,000-cycle window of channel 0, not committed): 15,990 data out strobes, 183 command and
address strobes, 1,365 waits and fillers with a die's CE low (6.8 %), 64 CE release
entries, 44 cycles without an entry while a die asked for the bus and 2,354 without an
entry and no die asking (all four dies in tR or waiting for the host): figure 80.77 (73.31
before the sequencer paced its data phases, 80.94 with the pacing as built; see the
bus-time budget of the channel sequencer chapter). At the test's timings one read command phase costs 37 filler and
wait entries, a data out phase 40 and each split of a data out 40 (t_cs, the CLE/ALE
changes at t_calh plus t_cals, t_ccs, t_rhw); ``t_ceh`` costs 0.04 points (80.81 with the
rule off in the same build). In ``program_2plane_bytes_per_cycle``
(``make top-datacenter-fig_program_2plane``, seed 1: 20.05, 19.80 before) channel 0 plays
71,168 data-in strobes, 862 command and address strobes and 6,654 fillers and waits in
151,014 cycles, and 70,781 cycles without an entry and no die asking for the bus: the
figure is bound by the programs reaching the dies, not by the bus. Each further ECC sector
of a program costs about 33 cycles besides its data (85h with its CLE/ALE changes, t_ccs,
and the first buffer read of the ``POP_DIN``, which starts only when the op does).

Not built yet, known limits
---------------------------

* ``phy_op_t`` has no flag saying whether a ``POP_DOUT`` carries a tag: every ``POP_DOUT``
  produces a codec job. A data-out without a job (for example a read-ID string) needs such a
  flag in the shared struct.
* The scramble key register is not used here: the sequencer passes the seed (the state
  at the sector's column, from ``scramble_seed`` of row and key) in the op.
* ``t_wc`` spacing is counted in entries, not in cycles: a command after a long idle time
  may still write up to ``t_wc - 1`` idle entries first.
