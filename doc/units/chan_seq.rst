Channel sequencer
=================

``idn_chan_seq`` (``rtl/chanseq/``) turns the die scheduler's ``nand_op_t`` operations into
the command, address, wait and data operations (``phy_op_t``) that the PHY adapter of its
channel executes in order. One sequencer serves one channel (parameter ``CHANNEL``); its
port list is the one of ``doc/interfaces.rst``.

Structure
---------

``idn_seq_die_ctx`` (one per die of the channel)
  Connects the units of one die below and offers one bus op at a time: from the phase
  engine (through the confirm hold), the poller or the suspend phase.

``idn_seq_die_flow`` (in each die context)
  The operation flow of the die: the flow state (start, command job, busy wait, frame
  allocation, data out, sector reports, frame release, completions, per-plane status, the
  suspend phase, the cache sequence wait, the end of a dropped program, the wait for a
  channel reset), which operation the jobs run for (the main op, a preempting read, a
  cache predecessor), the events that end a busy wait, and how a channel flush cuts the
  job in progress. Next-state logic in blocks by function: events, cut, flow state,
  operation select, cache data out select, the dropped program's steps, the reset request.

``idn_seq_die_jobs`` (in each die's flow)
  Which bus job follows what, what the die is busy with after it (so what follows its
  ready), whether its busy wait loads a time-out, the feature write's kind, and the busy
  purpose as the poller reads it.

``idn_seq_die_phase`` (in each die context)
  The phase engine: runs one bus job handed to it by the flow (set features, page read
  command of one plane, a single command, the data out of every sector of the read, a
  program, an erase), one ``phy_op_t`` per accepted cycle, and holds the position in the
  job (plane, sector, address cycle). Command jobs end with ``t_wb`` and ``POP_CE_OFF``;
  ``done_o`` marks the accepted last op. Next-state logic per job kind, plus blocks for the
  address cycle, plane and sector walk, and the bus op.

``idn_seq_die_frames`` (in each die context)
  Frame accounting: the read's frames (one per plane, plane 0 first) and the program's
  ``PEV_DIN_END`` count and frame releases.

``idn_seq_die_chain`` (in each die context)
  Cache sequence decisions, from what the die's next slot holds when each is due: which
  ops chain (a read at the end of its tR; a program at its confirm, which the phase engine
  samples as it enters the confirm), the wait for an announced continuation (``t_rcbsy`` /
  ``t_cbsy``), 31h or 00h-address-31h, and how a sequence ends (3Fh, a plain data out, a
  wait for SR_ARDY) or is cut by a channel reset.

``idn_seq_die_status`` (in each die context)
  Completion statuses of the main op, a preempting read and a cache sequence's prior op,
  their status bytes and FAIL bits per plane, and the completions pending.

``idn_seq_die_susp`` (in each die context)
  Suspend limits (``suspend_max`` per operation, ``resume_min`` after a resume, only while
  the die is seen busy) and the suspend phase: the suspend command, decided on R/B in the
  cycle it is committed to the bus, and the status read in the same bus phase; the status
  read after the suspend's busy tells whether the die suspended (see Busy wait).

``idn_seq_die_din`` (in each die context, between the phase engine and the bus)
  Confirm hold of a program: a confirm (11h, 15h, 10h) goes to the bus only once every
  data-in sent before it has ended (``PEV_DIN_END``); while it waits the die keeps the bus
  with one-cycle ``POP_WAIT`` ops. A data-in end with ``PEV_DATA_BUF_ECC`` turns the
  confirm into a ``POP_CE_OFF`` (see Completions and frames).

``idn_seq_die_slots`` (in each die context)
  The die's operation (the *main* slot), a read that preempts the die's program or erase
  (the *preempt* slot), a cache sequence's continuation (the *next* slot) and its
  predecessor (the *prior* slot), the intake ready, and the completions built from the
  slots and the statuses.

``idn_seq_die_poll`` (in each die context)
  The busy wait: status polling every ``poll_interval`` cycles, R/B and its cross-check
  with the status register (``rb_fault_o``, see R/B cross-check), and the two time-out
  counters (the die's operation, a preempting read), which count the ticks of the
  channel's prescaler (see Time-outs). It emits the poll phase ops itself while the
  operation flow waits in its busy state.

``idn_seq_bus_arb``
  Grants the bus to one die for a whole bus phase (from its first op to its ``POP_CE_OFF``),
  so the ops of a phase reach the adapter contiguously. When the bus is free: control
  phases (command phases, status polls) first, round-robin; then the die that owns the data
  transfer in progress; then round-robin. Control first starts the other dies' array
  operations early; the data owner rule lets one die's page leave before the next die's,
  otherwise the dies' data phases interleave, keep the dies in step and the bus idles
  during their common tR.

``idn_seq_op_enc`` (once per channel, after the bus multiplexer)
  Puts in the opcode of a command (the die contexts send its opcode table index), the
  length ``sector_pitch(t)`` of a sector's data transfer (sent as ``LEN_PITCH``, length
  zero), the column bytes of a sector's column address (an address op sent with
  ``LEN_COL_LO`` or ``LEN_COL_HI`` in its length field gets byte 0 or 1 of
  ``sector * sector_pitch(t)`` from a constant table indexed by ``{t, sector}``, 2,048
  entries of 16 bits datacenter, 512 boot; no multiplier), the scrambler state at the
  sector's first column (the die sends the page's seed; the encoder advances it by
  ``M^(8 col)`` as the sum of ``c_k M^k seed``, k < 16, with ``c`` from a constant table
  of the same index: ``x^(8 col) mod x^16 + x^12 + x^3 + x + 1``, the characteristic
  polynomial of the LFSR's step matrix, so the jump is an AND-XOR of 16 shifted copies of
  the seed), and the feature parameters of a set features (sent as the retry table entry
  plus one, zero for ``retry_default``), so these lookups exist once per channel. A t
  above t_max (a raw command's t is not checked) takes t_max's pitch.

Channel glue (in ``idn_chan_seq``)
  Op routing by the die on the channel (low ``ldie_bits`` of ``plane[0].die``),
  ``op_ready_o`` is the addressed context's intake ready. Event routing by ``pevt_i.die``.
  A register slice (``idn_stream_reg``) in front of ``pop_o``. Frame allocation: a
  registered owner (round-robin pick) drives ``alloc_req_o`` as a level until
  ``alloc_gnt_i``, with ``alloc_two_o`` its read's plane count; the buffer manager grants
  the request whole, and the grant with ``alloc_frame_i`` and ``alloc_frame_p1_i`` (plane 0's and
  plane 1's frame) goes to the owner, so no read ever holds part of its frames (doc/units/bufmgr.rst, "Frame
  credits"). Frame release and
  completions: ``idn_stream_arb`` among the dies, the completions through a register slice.
  Split requests: a die is asked to end its data out phase at the next sector boundary
  while another die requests the bus for a control phase. Channel reset: a bus fault
  (``PEV_TIMEOUT`` of any die) pulses ``chan_rst_o`` and reaches every die context; a die
  time-out stays in its context (see Time-outs). Offline dies: each context's offline level
  goes out on ``die_offline_o[d]``, ``die_online_i[d]`` goes to context ``d`` (see Dies
  taken offline). R/B faults: context ``d``'s pulse goes out on ``rb_fault_o[d]`` (the top
  connects it to bit ``c * dies_per_channel + d`` of ``idn_regfile.rb_fault_i``). The
  time-out prescaler: one counter of ``idn_seq_pkg::TMO_TICK_LOG2`` bits and a registered
  tick, shared by every die context of the channel.

Intake
------

A die takes an op into its main slot when the main, preempt and next slots are empty. It
takes a read marked ``preempt`` into the preempt slot when the main slot holds a program or
erase. It takes an op of the main op's kind (not marked ``preempt``) into the next slot
when the main op is a read or program that is not a preempting read and no completion of
the die is leaving. Otherwise ``op_ready_o`` is low for that die (the scheduler never
sends such an op: it dispatches to a die only after the die's dones, or a continuation
while a read or program of the die is in flight, announced by ``cache_next`` or not). A preempt read that arrives when no program or erase is in its busy
phase waits; if the program or erase ends first, the read moves to the main slot and runs
as a normal read. An op in the next slot that does not continue the cache sequence (it
came too late, or differs in plane count) moves to the main slot when the main op ends
and runs as the head of a new sequence. While the phase engine runs a job with the main
slot empty (the recovery FFh of an idle die, or of a die whose operation has ended) the
die takes no op (``op_ready_o`` low): the job's ops take their fields from the main slot
and are held unchanged until the bus takes them, which a channel reset's flush delays for
its whole length; the op is taken once the engine is idle and waits in the main slot for
the rest of the reset.

Cache sequences
---------------

The decisions are taken from what the next slot holds when they are due, so a
continuation that the scheduler sends at any time while its predecessor is in flight
chains if it is there in time. A read (no retry feature write, 31h and 3Fh valid in the
opcode table) whose next slot holds its continuation at the end of its tR, or that is
marked ``cache_next``, waits there for its continuation: at once when it is in the slot,
else at most ``t_rcbsy`` cycles for a ``cache_next`` read (without ``cache_next`` the wait
ends at once). When the continuation is in the next slot (same kind and plane count, no
retry; without 06h in the prior op's plane, below), it starts: the
slots shift (the main op becomes the *prior* op, the continuation the main op) and the die
gets 31h alone when the continuation is the next page of the prior op's block on every
plane, otherwise 00h-address-31h (two-plane: 00h-address-32h, t_dbsy, 00h-address-31h),
then t_wb and CE off; the busy wait polls first after ``t_rcbsy`` and waits for SR_RDY.
Then the prior op's frames are allocated and its data out runs from the cache register
while the array reads the continuation; its dones leave, and the main op waits for its own
continuation the same way. Without one in time (or with ``cache_next`` clear and the slot
empty), a read in the sequence gets 3Fh, the same busy wait, and its own data out; the
head read, which was read with 30h, runs its plain data out.

The prior op's data out is the data out job run on the prior op (``idn_seq_die_phase``,
``DO_CMD1``). While Change Read Column Enhanced (06h) is valid in the opcode table, the
first sector of each plane, one-plane and two-plane alike, starts with 06h, the two column
cycles of that sector, the three cycles of the prior op's row of that plane and E0h; a
later column change within the plane (at a gap of the mask, or where a split data phase
resumes) is Change Read Column, 05h, the two column cycles and E0h, in the plane the 06h
selected. The die outputs it from its cache register. The row names the plane and the
page whatever page the die was given last: after 31h the continuation is the next page of
the prior op's block, in the same plane; after a one-plane 00h-address-31h it may name a
page in the other plane (block bit 0 differs), and the 06h selects the prior op's plane
all the same. The row is the prior
op's: the die context gives the phase engine the prior op for the whole job
(``cur_prior``, set at the ready of the cache busy wait, before the prior op's frames are
allocated), the same op that gives the sectors' tags and the scrambler seed, and an
assertion of the phase engine checks that the op's rows and tags do not change during a
data out job. Every data out of a read starts each plane the same way: the main op's own
after 3Fh and a plain read's after 30h, where the die was last given the op's own page,
take the same 06h (three address cycles more per one-plane data out than a 05h start).
The bench's die model outputs the cache register of the plane that the 06h row names.

While 06h is not valid no 06h is issued: every data out, of each plane and each column
change, starts with 05h, the two column cycles and E0h, and the die outputs the cache
register of the plane it was last given a row in. That is the op's own plane, because no
operation is formed whose data out would need 06h to name its plane: the die scheduler
forms no two-plane read and neither announces nor offers a read continuation whose block
differs from its predecessor's in bit 0 (die scheduler chapter), and a read continuation
of the other plane that reaches the next slot all the same does not fit
(``idn_seq_die_chain``): the sequence ends (3Fh, or the head read's plain data out) and the
op runs as its own read after 30h. So a one-plane sequence stays in one plane; the prior
op's data out follows a 31h or a 00h-address-31h of a page in the prior op's plane, and the
main op's after 3Fh and a plain read's after 30h follow the op's own row.

A program (15h valid) is confirmed with 15h instead of 10h when its next slot holds its
continuation as the phase engine enters the confirm of the last plane (the engine samples
the decision there and keeps the confirm op stable until the bus takes it; the operation
flow's busy purpose follows the decision, the cache busy or the array program). The
decision is taken after the last data-in op of the plane, so a continuation that arrives
during the whole data-in of its predecessor chains; ``cache_next`` no longer decides the
confirm. After a 15h the busy
wait polls first after ``t_cbsy`` for SR_RDY (the cache register is free), the program's
frames are released after its data in, and the continuation, already in the next slot,
starts. The continuation's 80h, address, data and 15h (or 10h when its own next slot is
empty at its confirm) follow; its confirm is taken once the prior program's array operation
ended, so the status at its ready gives the prior op's result: SR_FAIL after a 15h,
SR_FAILC (with SR_FAIL the main op's) after the 10h that ends the sequence, by 78h per
plane for two-plane programs (FAIL or FAILC of each plane). A status read after a 15h
can come after the main op's own array program has ended too (the read waits for the bus,
a whole page's data-in of another die can take longer than tPROG): the byte then shows
SR_ARDY and FAIL is already the main op's, so the prior op takes SR_FAILC; when the last
78h byte of the per-plane reads shows SR_ARDY (the program may have ended between the
two reads) both planes are read again and their FAILC taken. The prior op's dones then
leave. A sequence ends with a 10h; the chain wait's end for a program (the die polled for
SR_ARDY, R/B showing only the cache register, SR_FAIL the main op's result) is reached
only when the continuation that was in the slot at the 15h is no longer there to start;
nothing takes an op out of the next slot before it starts, and a channel reset at the wait
ends the sequence first (below). Every op of a
sequence ends with its own done; a suspend is never sent while a prior op is pending.

Confirm wait (doc/interfaces.rst, "Cache-program confirm wait"). When the last data-in of
a program's last plane has been sent, its next slot is empty and the wait is allowed
(``idn_seq_die_chain.pg_wait_o``: the op of the jobs is a program, not a preempting read,
15h valid, ``regs_i.cache_wait`` not zero, no channel reset waiting, and the die
scheduler's program-pending hint ``prog_pend_i[d]``, registered once in the context, set),
the phase engine ends the data phase with CE off in place of the confirm (state
``PG_CW_CEOFF``) and waits off the bus (``PG_CW_WAIT``, no bus request; the bus goes to
the other dies, whose phases go on). The die keeps its data-in open across CE high, as it
does for a split data phase. The wait ends when the continuation is in the next slot
(the confirm is 15h), when the wait is no longer allowed (the hint fell, for the causes
listed in doc/interfaces.rst, "Cache-program confirm wait", among which the abort of the
waiting program itself is not; an op that does not fit in the next slot; a channel reset
waiting) or when ``cache_wait`` cycles have passed since the last data-in (10h).
The confirm then goes with t_wb and CE off as a control phase of its own (a
one-command phase, ahead of data phases at the bus arbiter); the operation flow's busy
purpose follows it as for a confirm in the data phase, and the confirm hold
(``idn_seq_die_din``) still checks its data-in's buffer errors. A channel flush during
the wait ends the job at once, as during the data-in (the program ends NST_FLUSHED, its
frames released). The decision and the count are registers of the phase engine; the
wait adds no path beyond the existing confirm decision (the registered hint gates it).
The program's frames go back during its data-in (per plane, above), so while it waits
the front end can take, copy and encode the continuation in the frames it freed: a
two-plane cache program forms without four program frames of one die at once.

Bus priority of a continuation: a program that continues a cache sequence (started by the
chain's promote, its predecessor in the array after a 15h) asks for the bus with its first
op (80h) as a control phase (``bus_data_o`` low), so another die's data phase is split at
its next sector boundary and the control-first arbitration gives the bus to it; from its
address on it is a data phase like any other (split by control phases, not by other data
phases). Without it the continuation's data-in waits for the whole data phase of another
die of the channel (up to a two-plane page at t_max, over 9,000 cycles in datacenter) and
its confirm comes after the predecessor's tPROG, so the cache register hides nothing. The
split data phase resumes with 85h after the continuation's phase; plain programs and reads
keep their order.

A time-out in a sequence, the die's own or a bus fault whose event names the die, ends
the main op and the prior op with NST_TIMEOUT (not re-issued; see Time-outs); a channel
reset for a bus fault of another die ends them with NST_FLUSHED at the next point off the
bus (the wait for the continuation included: a head read that has not started its
successor runs its data out first). The op in the next slot has not started: it runs
after the reset.

Phase sequences
---------------

Opcodes come from ``regs_i.opcode[]`` indexed by ``idn_enc_pkg::opc_idx_e`` (ONFI reset
values shown). Row address ``{block, page}`` is three address cycles, least significant
byte first; column ``s * sector_pitch(t)`` for sector ``s`` (the packed page, the table of
``idn_seq_op_enc``) is two cycles, least significant first. ``POP_WAIT`` values are the timing registers in core cycles; t_wc between command
and address cycles is the adapter's. Every bus phase ends with ``POP_CE_OFF``. From a
command or address cycle to the first read strobe the sequencer waits ``t_whr`` (after
70h and after the last row cycle of 78h) or ``t_ccs`` (after E0h), counted from that
cycle's strobe; CLE (ALE) stays high for the ``t_calh`` entries after it, and the adapter
writes the read strobe only after ``t_clr`` entries with CLE low and ``t_ar`` entries with
ALE low (doc/units/phy_adapter.rst, "PHY-cycle timings"). So at least max(``t_whr``,
``t_calh`` + ``t_clr``) entries separate 70h from its status read, max(``t_ccs``,
``t_calh`` + ``t_clr``) separate E0h from the first data out strobe, and max(``t_whr``,
``t_calh`` + ``t_ar``) separate the last row cycle of 78h from its status read. A read's
data out starts with WAIT ``t_rr`` (ready to the first read strobe); after reset the channel sends its first cycle ``t_ww`` cycles
late (write protect high to the first WE).

===================== =====================================================================
operation             phases
===================== =====================================================================
status poll           70h, WAIT t_whr, STATUS, WAIT t_rhw, CE_OFF; the byte returns as
                      ``PEV_STATUS``
page read             00h, col 0, col 0, row x3, 30h, WAIT t_wb, CE_OFF; busy wait; frame
                      allocation; one data phase: 06h, col(first sector) x2, row x3, E0h
                      (06h not valid: 05h, col x2, E0h),
                      WAIT t_ccs, DOUT of each sector of the mask back to back; at a gap
                      of the mask WAIT t_rhw, 05h, col x2, E0h, WAIT t_ccs in the same
                      phase; at the end WAIT t_rhw, CE_OFF. Split (WAIT t_rhw, CE_OFF)
                      after a sector when another die's control phase waits; the next
                      phase starts with 05h
two-plane read        00h, addr(p0), 32h, WAIT t_dbsy, 00h, addr(p1), 30h, WAIT t_wb,
                      CE_OFF (one phase: tDBSY is a plain timed wait); busy wait; two
                      frames; one data phase per
                      plane as for a page read, its first column address with 06h, col x2,
                      row x3 (the plane's row), E0h; later ones with 05h
program               80h, col(first sector) x2, row x3, WAIT t_adl, DIN of each sector
                      of the mask back to back; at a gap of the mask and after a split:
                      85h, col x2, WAIT t_ccs; DIN; then (once every
                      DIN has ended, one-cycle WAITs until then) 10h, WAIT t_wb, CE_OFF;
                      busy
                      wait, status, SR_FAIL decides NST_FAIL or NST_OK. Two-plane: after
                      plane 0 11h, WAIT t_dbsy, then plane 1 from 80h, in the same phase;
                      after the busy wait each plane's status (below)
erase                 60h, row x3, D0h, WAIT t_wb, CE_OFF; busy wait. Two-plane: 60h,
                      row(p0), D1h, WAIT t_dbsy, 60h, row(p1), D0h, WAIT t_wb, CE_OFF;
                      busy wait; each plane's status (below)
plane status          per plane, plane 0 first: 78h, row x3 (the plane's row), WAIT t_whr,
                      STATUS, WAIT t_rhw, CE_OFF (read status enhanced), bounded by
                      ``timeout_misc``; the die scheduler forms two-plane programs and
                      erases only while 78h is valid
reset                 FFh, WAIT t_wb, CE_OFF; busy wait, first poll after ``t_rst`` (time-out
                      ``timeout_misc``; not ready in time: NST_RST_FAIL)
recovery reset        FFh, WAIT t_wb, CE_OFF; with ``reset_lun`` (and ``OPC_RESET_LUN``
                      valid) the reset after the die's own time-out is RESET LUN instead:
                      FAh, row x3 (the row of the operation that timed out), WAIT t_wb,
                      CE_OFF; busy wait as for reset (``t_rst``, ``timeout_misc``); then,
                      with ``retry_feat_valid``, the set features of ``retry_default``
                      (as after a retry read) before the dones leave
read with retry       EFh, feature address ``retry_feat_addr``, WAIT t_adl, FEAT
                      ``retry_table[retry_idx-1]``, WAIT t_feat, CE_OFF; busy wait (tFEAT,
                      ``timeout_misc``); the read; then the same with ``retry_default``;
                      skipped when ``retry_feat_valid`` is clear
preempting read       OPC_SUSPEND (70h instead when R/B shows the die ready in the cycle the
                      command is committed), WAIT t_wb, 70h, WAIT t_whr, STATUS, WAIT t_rhw,
                      CE_OFF; status ready with SR_ARDY: the program or erase has ended
                      and the byte is its result (no read first, no resume); otherwise
                      (suspend sent) the busy wait of the suspend (``timeout_misc``) and
                      its status byte: SR_ARDY low, suspended: the read (with its retry
                      feature writes), its dones, OPC_RESUME, WAIT t_wb, CE_OFF, and the
                      program or erase busy wait continues; SR_ARDY high, the operation
                      ended in the suspend latency: the byte is its result (78h per plane
                      for two-plane), no read first, no resume
===================== =====================================================================

DOUT moves ``sector_pitch(t)`` bytes, ECC and raw alike (the encoder's table indexed by
t), into slot ``{frame, sector}`` with tag, sector, t, raw, ``scramble = scramble_en &&
!raw`` and the seed of the sector's column (the die sends the page's seed
``scramble_seed({block, page}, 0, scramble_key)``; the encoder advances it). DIN carries
the same fields from the command's frame; the adapter sends the pad of an ECC sector (the
pitch's bytes past ``codeword_bytes(t)``) as FFh. Pages are packed (doc/interfaces.rst,
"Sector layout, buffer and flash"): since every data transfer moves its sector's pitch,
the die's column is at the next sector's start after it, so the sectors of a run of the
mask follow each other in one data phase, reads and programs alike, and only a gap in the
mask (05h-E0h or 85h) or a split costs a change column. A data phase ends early only at a
sector boundary and only while another die's control phase (command, address or status
poll) waits for the bus, so that command waits at most one sector's transfer. Pacing
offers each next sector ``sector_pitch(t_min) / 4 - 8`` cycles after the previous one was
taken (254 datacenter, 126 boot), before the previous one ends on the bus at any t.

Busy wait
---------

On the ``POP_CE_OFF`` of a confirm phase the context loads the operation's time-out
(``timeout_read``, ``timeout_prog``, ``timeout_erase``; ``timeout_misc`` for reset,
suspend, the recovery reset and the feature busy time after a set features phase) and
counts it down in the busy and poll states, so every wait of the busy wait is bounded by
it: the wait for ready, for R/B, and for the status byte of a poll (a poll whose byte has
not come when the count runs out times out; the byte, if it comes later, is dropped). The
first status poll comes ``poll_interval`` cycles after the confirm phase (``t_rst`` after
FFh), then every
``poll_interval`` cycles until ``SR_RDY``. Where R/B is wired (``rb_wired`` bit of the
channel, or ``poll_rb``) and trusted (no R/B fault of the die, see R/B cross-check),
completion is by R/B: R/B low, or a not-ready answer to a poll,
proves that the confirm command has run in the adapter (the adapter may still execute
older ops of other dies when the phase is queued, so R/B high alone could show the old
ready); from then on the context waits for R/B high (four guard cycles for the
synchronizer) and, for program and erase, reads the status once more for SR_FAIL. A die
that has not been seen busy by the time the first poll is due is polled, so a busy time
too short to be seen on R/B still completes.

R/B cross-check
---------------

R/B is trusted only where it agrees with the die's status register (doc/interfaces.rst,
"R/B cross-check"). With R/B wired and trusted for the die (``rb_wired`` bit of the
channel or ``poll_rb``, and the die's global bit of ``regs_i.rb_fault`` clear) the busy
wait reads the status at two points, and compares:

* At the first sample. R/B high before the first poll is due proves nothing (the confirm
  may still wait in the adapter), so the first R/B sample that counts is the one taken
  when the first poll is due (``poll_interval``, ``t_rcbsy`` or ``t_cbsy`` after the
  confirm phase, so always after ``t_wb``). A die whose R/B has shown busy by then is
  waited on by R/B and gets no status read; one whose R/B still shows ready gets the
  first poll, the one status read. Ready: the busy time was too short to be seen on R/B
  (a cache busy) and the wait ends, as before. Busy, while R/B has not shown the die busy
  at any cycle of the wait up to that byte: R/B stuck high. The same holds for the status
  read that follows R/B high for SR_FAIL (program, erase, suspend): busy there is R/B
  stuck high too. An array operation lasts longer than R/B's synchronizer and the status
  byte's return path, so a die busy at the status strobe has shown R/B low before its
  byte comes back; an operation that ends in that window has shown R/B low as well.
* Before a time-out. A wait on R/B (the die was seen busy, R/B is awaited high) whose
  time-out count runs out reads the status once more, with its own bound of
  ``timeout_misc`` (the count is loaded again for that read). Busy: the time-out stands
  (the die is reset alone, see Time-outs). Ready while R/B still shows busy: R/B stuck
  low; the wait ends ready with that byte (SR_FAIL of a program or erase included), so a
  die that answered ready never ends ``NST_TIMEOUT``. A ready byte while R/B has just gone
  high ends the wait without a fault. A busy wait by status polling alone times out as
  before, without the extra read.

A disagreement pulses ``rb_fault_o[d]`` (registered, one cycle), which sets the die's bit
of ``REG_RB_FAULT`` and the error cause ``ERR_RB_FAULT``. The wait in progress goes on by
status polling every ``poll_interval`` cycles and completes with the status it reads: a
read whose R/B is stuck high is read only after a poll shows ``SR_RDY``, never while the
die is in tR. While the die's bit of ``regs_i.rb_fault`` is set, each busy wait of the die
is a polled one and the suspend decision takes the die as busy (as where R/B is not
wired; the status after the suspend decides); the context keeps the fault itself until the
register shows the bit, so no wait in between uses R/B. Writing 1 to the bit puts R/B back
in use for the die's next busy wait. The cross-check costs no bus time where R/B works:
no status read is added to a wait whose R/B shows busy at its first sample and ready
before its time-out, and a cache busy shorter than the first sample ends at the first
poll as it did before the check.

Every time that separates two bus cycles of one die is a ``POP_WAIT`` inside the phase
(t_feat too): the adapter may still be executing older ops of other dies when a phase is
queued, so a count off the bus does not space the cycles on the NAND bus. The set features
phase ends in a busy wait like a confirm phase, because the die is busy for tFEAT after the
last parameter; ready leads to the read, or, after the default is restored, to the dones.

In the busy state, in priority order: time-out, ready, channel reset, suspend, R/B, next
poll. A suspend phase starts when a preempt read waits, the main operation is a program or
erase in its busy wait, ``suspend_en`` is set and both opcodes are valid, the die is still
busy (where R/B is wired, R/B low; otherwise the last poll answered not ready), the
operation has been suspended fewer than ``suspend_max`` times, and at least
``resume_min`` cycles have passed since the die was seen busy after its last resume.
Otherwise the read waits in the preempt slot and runs as a normal read after the program
or erase.

The end of tPROG or tBERS can overtake the decision, so the die is asked again at the
bus. Where R/B is wired (and trusted), the first command of the suspend phase is decided in the cycle it
is committed to the bus (accepted by the channel): ``OPC_SUSPEND`` while R/B is low, 70h
when R/B shows the die ready (no suspend is sent for an operation that has ended; this is
the one op whose payload, its opcode, may change while it waits for the bus). In the same
bus phase the status is read t_wb after the command. Ready with SR_ARDY: the operation
ended before the suspend took effect. Otherwise, after a suspend sent, the suspend's busy
wait (``timeout_misc``) follows, and the die is suspended only when the status that ends
it (the ready poll, or where R/B is wired the status read after R/B high) shows the array
idle with the operation unfinished: SR_RDY high, SR_ARDY low. Then the read, its dones and
the resume follow. When the status byte of the suspend phase itself already shows SR_RDY
high and SR_ARDY low (the suspend latency was over when the byte was read), that byte is
the suspend's ready: the poller takes it as its result the cycle after its start (no poll
interval, no further status read), and the read starts at once. When that status shows SR_ARDY high, the program or erase ended in the
suspend latency: as when the first byte shows it ended, the byte is its result (SR_FAIL,
and for a two-plane operation the 78h reads per plane follow), the read stays in the
preempt slot and runs as a normal read after the operation's dones, and no resume is sent.
So a program or erase keeps its own status, never the read's, and a FAIL that ends in the
suspend latency is reported. A suspend byte that is not ready after a 70h (no suspend
sent) continues the busy wait. The decision reads the synchronized R/B, two to three
cycles old, and the command reaches the die a few cycles after it is committed (register
slice, adapter, PHY transmit FIFO): an operation that ends inside that window gets a
suspend command while ready (ONFI dies ignore it; the status byte then reads ready with
SR_ARDY and the operation completes with its result). While the preempting read runs,
the main operation's time-out count holds; the read has its own, so the operation's
time-out counts only its own (resumed) time.

Time-outs
---------

A time-out of an operation (its busy wait, or ``PEV_TIMEOUT`` from the adapter: a status
byte, data-out bytes or a transmit credit that did not come within ``timeout_misc``) sets
NST_TIMEOUT for the main operation's tags and, when the preempting read is in progress
(from its suspend phase on, the status byte of the suspend phase included), for the
read's tags too (the reset ends the suspended program or erase), and for a cache
sequence's predecessor.

Time-out granularity. The time-out counters count ticks of one prescaler per channel in
``idn_chan_seq``: a free-running counter of ``idn_seq_pkg::TMO_TICK_LOG2`` (8) bits whose
wrap gives a registered tick every 256 core cycles, shared by every die context of the
channel. Each context's two counters (the operation, a preempting read) hold
``TMO_TICK_BITS`` (24) bits of whole ticks and ``TMO_EXTRA_BITS`` (5) bits of extra
ticks instead of 32-bit cycle counts. A load of a time-out of ``T`` cycles (a 32-bit
register, ``timeout_read``, ``timeout_prog``, ``timeout_erase`` or ``timeout_misc``)
takes ``floor(T / 256)`` whole ticks and one extra tick, two when ``T`` is not a multiple
of 256 (the count is rounded up, and the first tick after the load may come the next
cycle); the count runs down one per tick while the wait runs, the extra ticks first. So a
busy wait times out after more than ``T`` and fewer than ``T + 512`` of its own cycles:
never earlier than its register says, at most 511 cycles (1.28 us at 400 MHz) later. A
program or erase whose count was held while a preempting read ran takes one more extra
tick when its wait goes on (the resume, or a suspend that was not taken), since its next
tick may come at once: each suspend can make its time-out up to 256 cycles later, never
earlier. The registers keep their meaning in core cycles (doc/registers.rst); a time-out
below 256 cycles ends after one or two ticks, between 2 and 512 cycles. The wait's own
intervals (``poll_interval``, ``t_rst``, ``t_rcbsy``, ``t_cbsy``, the R/B guard) stay
exact cycle counts. An assertion in ``idn_seq_die_poll`` checks, in every simulation,
that no count runs out before the cycles it was loaded with have passed in its wait.

A busy wait past its time-out (tR, tPROG, tBERS, the suspend, tFEAT, the per-plane status
reads, the FFh after a dropped program) resets that die alone. The context leaves the busy
wait for its reset wait and asks for FFh itself: the FFh phase (FFh, WAIT t_wb, CE_OFF
under the die's CE; with ``reset_lun`` RESET LUN, FAh and the operation's three row
cycles, see Phase sequences) waits for the bus like any control phase, so it goes between other
dies' phases (a data phase in progress splits at its next sector boundary for it), then
``t_rst`` and a ready poll bounded by ``timeout_misc``, then the dones. Nothing else on the
channel changes: no flush, no ``chan_rst_o``, no FFh to another die, and their busy waits
and data phases go on. A poll whose byte had not come when the count ran out leaves that
byte owed: it comes before the FFh (the adapter keeps the order of one channel's ops) and
is dropped. The poller reports the time-out with a not-ready byte that comes after the
count ran out, in the same cycle (not one poll interval later), so a channel reset that
asks to abandon the wait in that cycle finds the time-out first.

``PEV_TIMEOUT`` from the adapter is a fault of the bus (the adapter stopped waiting for
bytes or credits, so what is queued for the channel is no longer known to match the bus)
and starts a channel reset: ``idn_chan_seq`` pulses ``chan_rst_o`` the cycle after and
signals every die context. The die named in the event ends NST_TIMEOUT: its main
operation, a preempting read in progress with the program or erase it suspended, and a
cache sequence's prior op (the event is kept until the die's operation has ended,
whichever way the flush reaches it); a die whose busy wait has expired in the cycle the
flush reaches it ends NST_TIMEOUT too (in the busy state the time-out comes before the
channel reset). Two points off the bus end the named die's operation NST_FLUSHED all the
same, as for any die: the chain wait of a cache sequence (the main op; the prior op has
ended) and a program or erase whose preempting read has completed (it gets NST_FLUSHED
instead of its resume). The event names a die there only when an op of its last bus phase
was still in the adapter (a transmit credit that did not come); read from the RTL, not
run.

The channel reset first flushes the adapter: ``flush_o`` rises with the reset and stays
high until ``flush_done_i``; meanwhile the bus sends no op, and the bus phase in progress
ends (the arbiter's phase lock is cleared). The adapter drops the ops it still held, so
every bus job in progress or starting when the flush begins is cut: a cut FFh is sent
again; a cut first job of an operation (or a reset command) runs again after the reset; a
cut default feature write after a complete read leaves the read's completions as they
are; any other cut job ends its operation with NST_FLUSHED (NST_TIMEOUT for the die that
timed out). A read cut in its data out, or waiting for its sectors to be reported, ends
so, and each of its dones carries ``frame_valid``, its plane's ``frame`` and ``sec_jobs``,
the ``PEV_DOUT_END`` events counted for its tag: the front end releases the frame after
that many sector results. A poll cut on the bus, or whose byte was dropped, is sent
again. At the end of the flush a program's frames still held are released (the adapter
dropped the data-in that was left). Then each context ends the operation it holds at its
next point off the bus:

* in its busy wait (tR, tPROG, tBERS, suspend, tFEAT; the poller off the bus, in its wait
  or waiting for a poll's byte) or at the end of a command job: NST_FLUSHED for the main
  operation (and the preempting read, when it runs), then FFh;
* an operation past its array phase (data out, frame release, completions, the default
  feature write after a complete read) finishes as it would and the FFh follows it; a
  program or erase whose preempting read has completed gets NST_FLUSHED instead of its
  resume;
* an idle die, or one whose operation has not started yet, gets FFh; the operation then
  starts after the reset;
* an offline die gets no FFh (only a request to bring it back resets it).

The FFh phases wait for the end of the flush. A channel reset that comes while a die waits
for its recovery FFh (the FFh may still be queued in the adapter, which drops it) sends
that die FFh again, once the poller is off the bus (a channel reset also turns a pending
RESET LUN into FFh). Every recovery reset is followed by ``t_rst`` and a ready poll bounded
by ``timeout_misc``; when it ends ready and ``retry_feat_valid`` is set, the context writes
``retry_default`` to the die's read-retry feature (the set features phase and its tFEAT
busy wait, bounded by ``timeout_misc``), since the reset may leave the die's read levels
away from the default; then the context sends the dones and takes new work, so the
scheduler never sends an op to a die that is being reset and no operation after a reset
runs at a retry step. A time-out of the recovery reset (a die's own or the channel's), or
of the feature write after it, ends the wait, the dones leave with the status already set,
and the die is offline (below); the feature write's time-out starts no further reset. A
channel flush that cuts that feature write on the bus sends the die FFh again and the
write follows that reset; one that comes during its busy wait lets the wait end first. A
reset command (from the scheduler) that
does not become ready ends with NST_RST_FAIL, starts no reset of its own and leaves the die
in service. A time-out and a
suspend request in the same cycle: the time-out wins; the waiting read stays in the
preempt slot and runs after the reset as a normal read.

Dies taken offline
------------------

The flow keeps an offline flag per die, set when a recovery reset ends by its time-out and
cleared when one ends ready; it drives ``die_offline_o[d]``. While the die is offline, an
op that reaches the main slot (from the intake, or a read waiting in the preempt slot, or
an op in the next slot when the main op ends) ends at once: the flow goes from idle to
its offline state (no bus job, no bus request), sets NST_OFFLINE for the op's tags (one
done per plane, ``sr`` zero, no ``plane_fail``, ``frame_valid`` clear, ``sec_jobs``
zero), and for a program releases its frames (plane 0, then plane 1) before the dones
leave, as a program that ran would; then the slot empties and the next op comes. The
scheduler so gets its dones and returns its queue entries and credits as for any done, and
the ops it still queues for the die end the same way as they are sent. A ``die_online_i``
pulse is taken only while the die is offline (ignored otherwise) and acted on when the flow
is idle: FFh, ``t_rst``, ready poll (``timeout_misc``) and the retry default feature
write, as a recovery reset with no dones;
an op that arrives meanwhile waits in the main slot and runs normally if the die came back,
or ends NST_OFFLINE if it did not. A channel reset does not reset an offline die.

Completions and frames
----------------------

One ``nand_done_t`` per tag (two for a two-plane operation, plane 0 first), with ``sr`` the
last status byte. ``plane_fail`` carries the FAIL bit of each plane of a program or erase:
from the 78h reads of a two-plane operation, from the 70h status (plane 0) of a one-plane
one; both dones of a two-plane pair carry both bits. When a plane failed, each plane's done
has its own plane's status (NST_FAIL or NST_OK); otherwise the operation's status. A preempting read's dones leave before its resume; after a time-out the
main operation's dones leave first, then the read's. Program and erase: NST_FAIL when SR_FAIL is set, else NST_OK; reads and
reset: NST_OK. A read's dones leave when a ``PEV_DOUT_END`` has come for every sector of
its mask (from then on each sector's codec job is certain), then the retry default is
restored when the read used retry; the front end learns that each sector is in the buffer
from the codec response. A read allocates its frames (one per plane, plane 0 first) when the die is ready,
never during tR. A program releases plane 0's frame when as many ``PEV_DIN_END`` events as
plane 0 has sectors have arrived, then plane 1's; the program's dones wait for the
releases.

``read_sent`` is set on the dones of a read whose array read was seen to start on the die:
an event of the busy wait that follows the command starting its page read (30h, after 32h
for plane 0 of a two-plane read; 31h or 00h-address-31h of a cache read step), namely a
status byte of that wait's poll, R/B low where R/B is trusted, or a ``PEV_TIMEOUT`` for the
die with ``PEV_DATA_BYTES_OWED`` (read bytes strobed on the PHY interface did not come)
while the byte of that wait's status read is owed. The adapter runs a die's ops in order
and the PHY plays every entry it takes, so each of these comes after the command; a
time-out of transmit credits alone is no proof (the command may still be in the adapter,
which the flush drops). The bit is kept per slot (main, preempting
read, prior op), cleared when an op enters the slot and moved with the op, so a cache
step's predecessor and its continuation each report their own; once set it stays set
whatever ends the read afterwards (data out, a time-out of the array read, a channel
reset). It is clear on the dones of a read that ended before such an event (a time-out of
its retry feature write, a channel reset, an offline die) and on every done of a program,
erase or reset. A channel reset that comes after the command was handed to the adapter and
before such an event leaves it clear although the die may have run the command; the die
then gets FFh, which ends an array read in progress, and no data of that read is
transferred.

Program data-in with a double-bit buffer error (``PEV_DIN_END`` with
``data[PEV_DATA_BUF_ECC]``): each confirm (11h, 15h, 10h) waits until every data-in of the
program sent before it has ended, so the error is known before the die is told to
program. With the error the confirm is not sent: ``POP_CE_OFF`` ends the bus phase in its
place, the frames still held are released (those of a plane whose data-in was not sent
too), and the die gets FFh (its page register is cleared) with the ``t_rst`` first poll
and a ``timeout_misc`` ready wait; then the program's dones leave with
``NST_BUF_ECC`` (the done of each plane of a two-plane program). The 11h of a two-plane
program whose plane 1 data met the error has been sent already (it programs nothing; the
FFh clears the queued plane). In a cache program sequence whose predecessor's array
program still runs, the die is first polled for SR_ARDY and the predecessor's status read
(SR_FAIL, 78h per plane for two-plane), so the FFh does not abort it; the predecessor
completes with its own status. A die that does not become ready after that FFh times out
(its own reset, NST_TIMEOUT); a channel reset that cuts the FFh phase ends the program
with NST_FLUSHED. Each confirm waits for the adapter's data-in end latency, a few cycles
per confirm.

Latency and throughput
----------------------

An op accepted on ``op_valid_i`` raises its first bus request three cycles later (slot,
idle, start); a phy op leaves one cycle after the context offers it (register
slice); a context offers one op per cycle while granted. The throwaway bench named below
measured, with its own simple adapter and die models (command and address cycles two core
cycles, tR 4,000 cycles, t_ccs 16, t_whr 8, t_rhw 8, t_wb 8, random 4 KiB reads at t = 40,
one outstanding per die, 20,000 cycles after a 10,000-cycle warm-up, datacenter): 83 % of
cycles with DQ data transfer per channel with ``poll_rb``, 72-73 % with status polling
at intervals of 200 and 1,000 cycles. Polling costs bus time (about 25 cycles per poll) and
up to one interval of latency per read.

Bus-time budget
---------------

Workload of ``random_4k_dq_busy_percent`` (``make top-datacenter-fig_random_4k``, seed 1):
four dies per channel, each with one random 4 KiB read (four contiguous sectors at
t = 40) outstanding, tR 4,000 cycles; the figure counts the cycles whose PHY entry carries a
strobe. Timings as the test sets them (the firmware driver writes t_wc 2, t_adl 8, t_whr 6,
t_rhw 6, t_wb 8, t_ccs 8, t_rr 4; the register reset values of t_whr and t_rhw are 8), the
PHY-cycle timings at their reset values (t_cs 8, t_ch 2, t_cals 6, t_calh 2, t_rpre 6,
t_rpst 4, t_ceh 8, t_clr 4), R/B wired (``RB_WIRED`` reset value): no status poll.

===================== ======= ======= ===================================================
bus phase             entries strobes where the entries go
===================== ======= ======= ===================================================
read command          44      7       t_cs 8 (t_cals inside), 00h, CLE to ALE 8 (t_calh 2
                                      and t_cals 6), 5 address cycles with 4 t_wc fillers,
                                      ALE to CLE 8, 30h, t_wb 8, CE release
data out              1,234   1,194   t_rr 4 and 4 more for t_cs, 05h, 8, 2 address
                                      cycles and a t_wc filler, 8, E0h, t_ccs 8 (t_rpre
                                      inside), 1,190 read strobes (3 x 304 for a whole
                                      stride, 278 for the last codeword), t_rhw 6 (t_rpst
                                      inside), CE release
split of a data out   44      4       t_rhw 6, CE release, and the resume: t_cs 8, 05h, 8,
                                      3, 8, E0h, t_ccs 8
===================== ======= ======= ===================================================

The table is of the stride layout that preceded packed pages. On packed pages the data
out of this workload moves 4 x 278 = 1,112 read strobes at t = 40 (each sector its pitch
of 1,112 bytes), 78 fewer than above, so a read's strobes and its loop both shrink by about
78 cycles (counted from the layout, not measured with the probe); the analysis below is of
the stride layout. The table's data out also starts with 05h and two address cycles; as
built it starts with 06h and five (the row too, Cache sequences; 06h valid, as after
reset), 6 entries and 3 strobes
more per read (counted, not measured with the probe).

A read takes 1,278 bus cycles, 1,201 of them strobes (94 %); the bus itself could be 94 %
busy. Per die the loop is: read command (44), tR (4,000), ready to the first data strobe
(R/B synchronizer, guard, frame allocation: about 20), data out (1,234, plus 44 for each
split), the host loop (last sector reported, decode, DMA, completion, firmware, doorbell,
descriptor fetch, dispatch: about 360 cycles measured as the context's idle time), and the
command's wait for the bus. The figure is ``4 x 1,201 / P`` for a loop of ``P`` cycles:
80 % needs ``P <= 6,005``; the fixed parts add up to 5,658, which leaves about 350 cycles per
read for the command's wait for the bus and the splits. The loop, not the bus, bounds the
figure: the host loop and tR are outside the sequencer, so what the bus arbitration controls
is how long a read command waits while another die's data out runs.

Measured with a probe that classifies each played PHY entry of the 20,000-cycle window
(channel 0; not committed):

========================================= ======== ======
cycles of the window                      before   after
========================================= ======== ======
command and address strobes               135      183
data out strobes                          14,580   15,990
status poll strobes, data in strobes      0        0
waits and PHY-cycle fillers (CE low)      923      1,365
CE release entries                        24       64
no entry, a die asking for the bus        36       44
no entry, no die asking for the bus       4,302    2,354
figure (lowest channel)                   73.31    80.77
========================================= ======== ======

Before: a read command waited about 930 cycles for the bus. The data out's sector ops went
to the adapter as fast as it took them, so three sectors were committed ahead (the bus
register slice holds two ops, the adapter one) and a command issued during a data out
waited until its end; the dies fell into step, four data outs back to back and then about
1,500 cycles without any die ready. After: the phase engine paces a data phase (it offers a
sector's op only shortly before the previous one ends on the bus) and decides the split at
that boundary, so a command waits for the rest of one sector (about 270 cycles measured,
its own 29 included); a program's data phase splits the same way (CE release, resumed with
85h), so status polls and commands no longer wait behind a whole program. ``t_ceh`` costs
0.04 points here (80.81 with the rule off). The "after" column is of the first form of the
pacing, which paced every sector for the shortest codeword; the form in the RTL paces a
sector followed by the next one for its whole stride, so the next op is committed only
about a margin's worth of cycles before it is due: 80.94 (``make
top-datacenter-fig_random_4k``, seed 1, no probe in that build). Two-plane cache reads,
``read_2plane_cache_bytes_per_cycle`` (``make top-datacenter-fig_read_2plane``): 27.40 (27.46
before); what still bounds the random-read figure is the host loop and the command's wait of
up to one sector.

Not built
---------

* A continuation that reaches the next slot after its predecessor's decision (a read's
  end of tR, a program's confirm) does not chain; it runs as a plain op once the
  predecessor has ended. An op marked ``cache_next`` whose continuation is not in the slot
  at its confirm gets 10h (the program's ``t_cbsy`` wait for a late continuation is gone).
* The R/B cross-check reads the status at the first sample and before a time-out only
  (the contract's two points). An R/B that goes high too early after it has shown the die
  busy (a fault that starts in the middle of tR) ends a read's wait without a status read,
  so that read's data out runs while the die may still be busy; a program's or erase's
  status read after R/B high does catch it (R/B stuck high, polled from then on).
* Get features and read ID are not used. ``t_ceh`` (CE high between two bus phases of one
  die) is not applied: the adapter plays the phases back to back.
* The suspend decision reads R/B once more when the command is committed to the bus, but
  an operation that ends in the few cycles between that R/B sample and the command's
  arrival at the die still gets the suspend command while ready (see Busy wait); the
  status byte that follows handles it, but a die model that treats such a command as an
  error reports it.
* A bus phase that the flush drops after its context saw it complete (a command phase
  still queued in the adapter) is not sent again: the context ends its operation at its
  next point off the bus as for any channel reset.
* RESET LUN is used only for the reset after a die's own time-out; the channel reset and
  the reset of ``REG_DIE_ONLINE`` stay FFh, and a channel reset that cuts a pending RESET
  LUN sends FFh. A read cut by a channel reset (NST_FLUSHED) is issued again by the front
  end (doc/units/recovery.rst); the sequencer runs it as a new operation and allocates new
  frames for it. A read ended by a die reset (NST_TIMEOUT) is not re-issued.
* A fault of the bus that persists makes every recovery poll of the channel fail, so every
  die of the channel goes offline; the dies come back only through ``REG_DIE_ONLINE``.

Tests run
---------

With the intake held while the phase engine runs a job with the main slot empty (this
tree, with the PHY guard's flush waits counted from the flush's start): the boot runs
listed in doc/units/phy_adapter.rst ("What was run", the last paragraph) pass, among them
die_timeout_local, die_offline, reset_lun, retry_default_after_reset, reissue, the
suspend, cache and random tests and thirteen kinds of the fault campaign (phy_credit_loss
on seeds 1 to 6, two rounds each, and in 20 rounds); fig_random_4k, fig_read_2plane and
fig_program_2plane (boot) give the figures of the tree before. Not run in datacenter (its
build did not fit the time of this change).

On this version (the R/B cross-check, the time-outs in prescaler ticks, the suspend's own
status byte taken at once): ``make -j2 JOBS=2 TOP_COVERAGE= test-top-boot`` ran 138 runs:
135 pass, among them die_timeout_local, die_offline, reset_lun, reset_traffic, the
suspend, retry, random and random_full tests and every kind of the fault campaign (two
rounds each) but one; ``faults_rb_stuck_high`` passes (it was a known failure: both reads
and programs with R/B stuck high now complete with the status the polls read, nothing
lost, duplicated, wrong or leaked); cache_program fails as listed in
dv/known_failures.txt; ``faults_rb_stuck_low`` fails as listed there: the test expects
ST_TIMEOUT, while the status read before the time-out finds the die ready, so the read
completes SUCCESS with its data, the contract's outcome. A throwaway copy of the tree
(boot, seed 1, not committed) that printed the cross-check's events showed in
faults_rb_stuck_high two R/B faults at the first poll (byte 80h: busy while R/B never
showed busy), in faults_rb_stuck_low two status reads before a time-out that each found
the die ready (byte E0h) with R/B still low and reported the fault, and in
die_timeout_local (4), suspend_timeout (8) and suspend (1) a status read before each time-out
of a wait on R/B that found the die busy, so each of those time-outs stood; the
assertion that no count runs out before its loaded cycles held in every run. No test
reaches a suspend whose own status byte already shows the die suspended (suspend,
suspend_race, suspend_latency, suspend_timeout and suspend_aging: none in that copy; the
die model's suspend busy outlasts the suspend phase's status read), so the path that
takes that byte at once ran in no test. ``make lint`` and ``make elab-boot-top
elab-datacenter-top`` pass. ``make synth-unit-chan_seq`` (one datacenter sequencer,
ASAP7, before placement): 38,709 cells, 4,734 um2; worst WC setup slack +255.2 ps on the
port path from a register field (``regs_i``) into a die's busy-purpose register
(``u_flow/u_jobs.bp_o``), register to register +488.7 ps (``u_flow.cur_pre_o`` to
``u_susp.resume_wait_q``); BC hold +16.5 ps (WC +58.0 ps), on the time-out extra-tick
counter of a die's preempting read. The datacenter top-level runs of this version
(smoke, suspend, suspend_latency, die_timeout_local, the two R/B fault kinds,
fig_read_2plane, fig_random_4k) were not run on this version, so the two-plane cache read
figure with the cross-check is not measured.

On the version before it (RESET LUN after a die's own time-out, the retry default after every
recovery reset, suspend decided by the status after the suspend's busy; with the front
end's re-issue of reads a channel reset cut): ``make -j2 JOBS=2 TOP_COVERAGE=
test-top-boot`` ran 82 runs: 80 pass, among them die_timeout_local, die_offline,
reset_traffic, the suspend, retry and random tests and every kind of the fault campaign
(two rounds each); cache_program fails as listed in dv/known_failures.txt, and
flush_decode_phases fails as listed there: the neighbour read the flush cuts is now
issued again and completes SUCCESS (seed 1 with ``+IDN_VERBOSE=1``: 15 of die 1's 60
reads ran a second array read, every sector of both dies matched the reference model),
so the test's count of CHAN_RESET completions stays 0. ``make lint-verilator-boot
lint-verilator-datacenter lint-slang-boot lint-slang-datacenter lint-format`` and ``make
elab-boot-top`` pass. Not reached by any committed test: RESET LUN (``reset_lun`` is off
in every test, and the die model of this tree takes FAh as an unknown command) and a
program or erase that ends in the suspend latency (the die model of this tree ends the
suspend latency suspended); their directed tests and die-model changes were written
separately, from doc/interfaces.rst. The firmware driver of the bench sets
``retry_feat_valid``, so every recovery reset in these runs was followed by the default
feature write; no test checks that write itself. In datacenter (``make -j2 JOBS=2
TOP_COVERAGE= top-datacenter-<test>``, seed 1): smoke, suspend, suspend_race,
die_timeout_local, retry, random, fig_read_2plane (``read_2plane_cache_bytes_per_cycle``
26.57, ``axi_writes_outstanding_peak`` 11 as listed in dv/known_failures.txt) and
fig_random_4k (``random_4k_dq_busy_percent`` 86.48), die_offline and suspend_timeout pass;
flush_decode_phases was not run in datacenter. A throwaway print in a copy of the tree
(boot, seed 1, not committed) showed
in die_timeout_local, die_offline, suspend and suspend_timeout that every recovery reset
(FFh: ``reset_lun`` is off) that ended ready was followed by the default feature write,
which ended ready (4, 2, 1 and 8 of them); in suspend, suspend_race and suspend_timeout
every suspend sent (3, 9 and 4) was busy at its first byte and read SR_ARDY low after its
busy, so the read ran; no suspend found its operation ended. A second throwaway copy
whose die model let a program that had at most its suspend latency (set to 600 cycles)
left run to its end in that latency, instead of suspending (busy, then ready with SR_ARDY
high and the program's FAIL bit), ran suspend_race on seeds 1 and 7 (boot): 9 and 10
suspends each found the program ended after the suspend's busy; every program completed
with its own status as the test checks it against the die's log (on seed 1 four
PROGRAM_FAIL where FAIL was injected), every read SUCCESS with its data, no resume was
sent; the test's only
error was its own "no read suspended a program" (that die model suspended none). The
suspend test passed in that copy (no suspend there lands in the latency). A third
throwaway copy whose die model took FAh followed by three address cycles as its reset, and
whose firmware driver set ``reset_lun``, ran die_timeout_local, die_offline and four
rounds of the fault campaign's die_stuck_busy (boot, seed 1): every reset after a die's
own time-out was FAh with the row of the timed-out operation (4, 2 and 4 of them), the
resets of ``REG_DIE_ONLINE`` were FFh, each reset was followed by the default feature
write, and die_offline and die_stuck_busy passed (nothing lost, duplicated, wrong, leaked
or hung); die_timeout_local reported only its own checks that the stuck die got FFh.
With the continuation's bus priority (above): boot ``make -j1 JOBS=1 TOP_COVERAGE=
test-top-boot`` 137 of 138 runs pass (faults_rb_stuck_high as listed); boot cache_program
on seeds 1, 7 and 13 as before; a throwaway run with the test's one- and two-plane chains
put on one channel (a scratch edit of the test, not committed) passed in boot; ``make
lint`` passes. Datacenter ``cache_program`` passes on seeds 1 and 7 (dies 1, 5, 0 and 2:
two 15h, two overlapped data-ins and two chains ended by 10h each; its entry taken off
dv/known_failures.txt); seed 13 and every other datacenter test were not run on this
version (the figure workloads form no 15h, so the priority does not act there; not
measured).

On this version (the confirm wait of Cache sequences, under the die scheduler's
program-pending hint): ``make lint``; ``make -j2 JOBS=2 TOP_COVERAGE= test-top-boot`` (137 of
138 runs pass, faults_rb_stuck_high as listed); boot cache_program on seeds 1, 7 and 13 and
datacenter fig_program_2plane, fig_read_2plane and cache_program (seed 1): results and
figures in the die scheduler chapter ("Checks run"). The new assertions (the wait off the
bus, only for the last plane, ending in the confirm; no wait with a continuation in the
slot) ran in every one of these runs without a failure. No test targets the wait's
end by a channel flush, by an abort or by a buffer error in the waiting program's
data-in; ``make elab-*``, synthesis and timing of the changed units were not run.

On this version (cache decisions from the next slot, with the die scheduler's late
continuations and read merge window): ``make -j2 JOBS=2 TOP_COVERAGE= test-top-boot`` ran
82 runs, all pass, cache_program among them (two-plane cache programs at the top level:
one 15h on each two-plane die, two on each one-plane die, each with an overlapped data-in
and a chain ended by 10h); seeds 7, 13 and 20 of cache_program, cache_read,
fig_read_2plane, fig_program_2plane, suspend, abort and die_offline pass in boot. ``make
lint`` and ``make elab-boot-top`` pass. In datacenter cache_program (two-plane cache
programs included), cache_read, smoke, random, order_same_block, suspend and the three
figure tests pass (seed 1; figures and counts in the die scheduler chapter).

On this version (per-die recovery, offline dies): ``make -j2 JOBS=2 TOP_COVERAGE=
test-top-boot`` ran 72 runs: 71 pass (every test on seed 1, random also on seeds 7, 13, 20,
25 and 33, and every kind of the fault campaign, two rounds each, each ``faults:`` line
with nothing lost, duplicated, wrong, leaked or hung), cache_program fails as listed in
dv/known_failures.txt (its dies see no 15h). In datacenter (``make
top-datacenter-<test>``): smoke, random (seeds 1, 7, 13, 20, 25, 33), suspend_timeout,
suspend_race, status_fail and reset_traffic pass. No existing test checked the channel-wide
rule of a die time-out: the tests that posted a read beside a stuck or timed-out die
accept CHAN_RESET or SUCCESS for it, and with a per-die reset it now completes SUCCESS.
The top-level tests die_timeout_local and die_offline (doc/test_plan.rst), written from
this document and doc/interfaces.rst, check per-die recovery and offline dies in both
configurations. ``make lint``, ``make elab-boot-top``
and ``make elab-datacenter-top`` pass.

Probe runs on a copy of the tree (boot, seed 1, not committed; the die model of the copy
had a knob that keeps a stuck die busy through FFh): a read to a stuck die 0 (R/B wired)
completed TIMEOUT after one FFh to die 0 while die 1 of the same channel ran four programs
(tPROG 9,000 cycles, one of them in tPROG at the time-out) and an erase: all SUCCESS, die 1
saw no FFh and no reset that aborted an array operation, ``REG_ERR_CAUSE`` and
``REG_ERR_CHAN`` stayed 0. With status polling (``RB_WIRED`` 0) an erase stuck on die 0
timed out (TIMEOUT, one FFh) while six reads on die 1 posted around it all completed
SUCCESS with their data, none of them flushed. With the die kept busy through FFh: the
read completed TIMEOUT, ``REG_DIE_OFFLINE`` read 1 and ``ERR_CAUSE.DIE_OFFLINE`` was set;
a read, a program, an erase and a read posted then completed DIE_OFFLINE (113 to 3,381
cycles after the post, the program's including its host copy and encoding) with no FFh
or other cycle to the die and every frame free at the end; after the knob was cleared a
write of ``REG_DIE_ONLINE`` bit 0 reset the die once, ``REG_DIE_OFFLINE`` read 0 and the
next read completed SUCCESS. Not probed: a flush that comes in the cycle a busy wait
expires (the case the time-out with a late not-ready byte covers) and two dies of one
channel timing out together.

On the version before per-die recovery (``make top-boot-<test>``, seed 1 unless named):
smoke, erase, raw,
mixed_t, prog_read_errors, cache_read, plane_status, status_fail, retry, abort,
reset_traffic, random (also seeds 7, 13, 20, 25, 33), suspend, suspend_aging and
suspend_timeout (seeds 1 and 7) pass, and every kind of the fault campaign
(``make top-boot-faults_<kind>``, one round each) passes. suspend_race passes on seed 1;
on seed 7 one program ended 9 cycles before its suspend command reached the die (the
window of Busy wait): the die model reports the suspend as an error, while the status
read after it found the die ready and the program completed with its own status, no
resume sent. cache_program fails as before: the two-plane dies get no operation marked
``cache_next`` in boot, so they see no 15h.

On the datacenter configuration (``make top-datacenter-<test>``, seed 1, on the version
before the SR_ARDY rule of the cache program statuses): smoke, prog_read_errors, random,
cache_read, plane_status, status_fail, retry, abort, reset_traffic, suspend,
suspend_race, suspend_aging and suspend_timeout pass. cache_program failed: in a
two-plane chain a page reported its successor's plane 0 FAIL (the status reads after the
successor's 15h waited for the bus longer than the successor's tPROG). With the SR_ARDY
rule of Cache sequences, cache_program (seed 1), plane_status, status_fail and random
ran again in datacenter: every completion of cache_program has its own status and planes;
the test still fails because on all four of its dies no data-in overlapped a running
program (a 16 KiB page's data-in, over 4,100 cycles at four bytes per cycle, is longer
than the test's tPROG of 4,000 cycles, and the scheduler chains few of the programs).
Seed 7 of the four suspend tests passes in datacenter. ``make lint`` and
``make elab-boot-top elab-datacenter-top`` pass.

The program path with a double-bit buffer error has no committed test yet (the fault
campaign's buffer flips hit reads). A throwaway run (not committed) on a copy of the
design that marked the k-th ``PEV_DIN_END`` of a channel with ``PEV_DATA_BUF_ECC`` ran
smoke, plane_status and cache_program in boot: the one-plane program ended without 10h
(FFh, ready poll, ``NST_BUF_ECC``), the two-plane program without 11h (error in plane 0)
or without 10h after its 11h (error in plane 1), both dones ``NST_BUF_ECC``; a
continuation in a one-plane cache program sequence waited for SR_ARDY, its predecessor
completed OK, then FFh and ``NST_BUF_ECC``; no ONFI rule error of the die model, every
frame free at the end.

Checks run
----------

Run during design, not committed: a throwaway Verilator bench of one boot sequencer with
the top-level die model behind a one-op-per-cycle adapter ran sequential, random and
two-plane cache reads, one- and two-plane cache programs, a continuation that comes too
late (read and program), a plane 1 program FAIL inside a two-plane cache program, a die
stuck at the head of a read sequence while the other die runs a program sequence, and a
die stuck in a continuation's array read, a PEV_TIMEOUT of one die while the other is in
a two-plane data out (flush: the read ends NST_FLUSHED with its frames and reported sector
counts), with status polling and with R/B: every done once, the expected statuses, no
ONFI rule error of the die model. Also
``verilator --lint-only -Wall``, ``slang`` and Yosys
``read_slang``, ``proc``, ``check -assert`` (no latch) on wrapper tops in both
configurations: no warning from these files. A throwaway Verilator bench (scheduler, eight
sequencers, behavioral adapter and die models) ran in both configurations: reset, read,
erase, program, all dies mixed, two-plane read and erase merges, suspend with a read, retry
feature writes, a time-out with recovery reset, a program FAIL, an abort, same-block
ordering, a die that hangs while a read preempts its program (both time out, one reset),
with assertions on: all dones with the expected status and no protocol error of the die model. This
is not verification: the committed tests come from this document and the interfaces.
