Die scheduler
=============

``idn_die_sched`` (``rtl/sched/``) takes ``sched_cmd_t`` commands from the front end,
queues them per die, decides which command each channel sequencer gets next and forwards
every sequencer done, and the dones of aborted commands, to the front end. Its port list
is the one of ``doc/interfaces.rst``.

Structure
---------

``idn_sched_dieq`` (one per die)
  The die's queue of ``die_queue_depth`` (8) entries in age order (entry 0 oldest), with
  the search fields of each command (tag, op, block, page, retry index, payload slot) in
  flops, and the die's in-flight CAM. The payload (mask, t, raw, frame) sits in the
  channel's payload RAM at ``{die on channel, slot}``; each die owns eight slots and a slot
  is free again once the dispatch has read it (or the entry was aborted). A command is
  accepted when its die has a free slot.

``idn_sched_cam`` (one per die)
  The block addresses and tags of the die's dispatched commands without a done: entries 0
  and 1 for the die's operation (planes 0 and 1), 2 and 3 for a read that preempts it or
  for the second operation of a cache sequence (whichever class is free). Each
  queue entry looks up its block in parallel; a done deletes the entry with its tag. It
  also tells whether the die is idle (empty), runs a program or erase with no preempting
  read (main P/E), or has a preempting read in flight. Beside the CAM the queue follows
  both classes as the CAM does (planes without a done, read or not, from the pick to the
  dones), so it tells whether a one-plane read of the die is in flight (a class holding a
  read whose plane 0 alone has no done; a two-plane read whose plane 1 done came first
  counts too). ``chan_rd_one_o[c]`` is the OR of that over the dies of channel ``c``; the top
  does not use it (the buffer manager's frame requests carry their frame count,
  doc/units/bufmgr.rst, "Frame credits").

``idn_sched_chan`` (one per channel)
  Picks one die among the dies of the channel that have a proposal: reads first, then
  round-robin (``idn_rr_arb``). It reads the payload of the picked command(s) from the
  channel's payload RAM (``idn_ram_2p``, ``dies_per_channel * die_queue_depth`` entries),
  builds the ``nand_op_t`` and holds it on ``op_valid_o`` until ``op_ready_i``.

Done merge
  ``idn_stream_arb`` over the channel done streams and the abort-done FIFO, then a register
  slice to ``done_o``. A sequencer done is forwarded unchanged; when it is accepted it
  deletes its tag from the CAM of ``done.die``, whatever its status: a time-out
  (NST_TIMEOUT) or an operation ended by a channel reset (NST_FLUSHED, one done per tag)
  frees its CAM entry like a completed one (an assertion checks that every done names an
  in-flight tag). The die's payload slot was freed at the dispatch already.

Ordering rules
--------------

Per die, each cycle, on the registered queue entries:

* The oldest read is a candidate if no older entry is a read or a reset, no older entry
  has its block, no older program or erase has been passed by ``read_pass_max`` reads
  already (ageing, below), its block is not in the CAM, and the die is idle or runs a
  program or erase with suspend usable (``suspend_en`` and the OPC_SUSPEND and OPC_RESUME
  opcode entries valid).
* Otherwise the oldest entry is a candidate if it is a program, erase or reset and the die
  is idle.

* Inside a cache sequence (below), the continuation at entry 0 is the only candidate, and
  it may go while its predecessor is in flight.

So reads keep their order among themselves, a read goes before programs and erases to
other blocks, programs, erases and resets keep their order, a reset waits for everything
older and holds everything younger, and no command leaves while an older command to its
block is queued or in flight (the CAM keeps one block's commands in command order across
the dispatch). The die gets a new operation only after the dones of the previous one, except
for a cache continuation, and at most one preempting read beside a program or erase: at
most two operations per die are in flight, the sequencer's limit.

Ageing: every queued program or erase carries a count of the younger reads dispatched
before it (it moves with the entry as the queue collapses; a two-plane read counts two;
the count saturates at 255). A pick of a read adds to the count of each program or erase
older than the read. Once a count has reached ``regs_i.read_pass_max``, no read younger than
that entry is a candidate, so at most ``read_pass_max`` younger reads pass a queued program
or erase (zero: none). A read partner is not taken when an older program or erase has one
pass left (the pair would pass it twice). Reads older than the program or erase still go
first; when they have left, the program or erase reaches entry 0 and goes as soon as the
die is idle.

Two-plane merge: commands of a kind merge only while the opcode table has the opcodes
that the kind's two-plane operation needs valid. For reads that is Two-Plane Read (32h)
and Change Read Column Enhanced (06h), with which the sequencer's data out names each
plane's page; with either not valid no two-plane read forms and no read waits in the read
merge window (below). For programs it is Two-Plane Program (11h) and for erases Two-Plane
Erase (D1h), each with Read Status Enhanced (78h), by which the sequencer reads each
plane's status after the busy wait (channel sequencer chapter, plane status); with one of
them not valid no two-plane program (erase) forms and no program (erase) waits in the
merge window. The scheduler takes the valid bits (static registers) into one register per
rule and gives them to every die queue (``rd_two_ok_i``, ``rd_plane_ok_i``,
``pg_two_ok_i``, ``er_two_ok_i``).
The read candidate merges with the second-oldest read when that read has
the same page and retry index, its block differs only in bit 0, nothing else older blocks
it and its block is not in the CAM. The program or erase candidate (entry 0) merges with
entry 1 when it has the same op and page and its block differs only in bit 0. The merged
op has ``two_plane`` set and ``plane[0]`` is the command whose block has bit 0 clear.
Merging needs both commands in the queue when the proposal is made. Merge window: a program
or erase that is alone in the queue of an idle die waits up to ``regs_i.merge_wait`` cycles
(``REG_SCHED_CTRL``, reset 2,048; zero: no wait) for its partner
(the front end sends the two halves of a two-plane write one after the other, each once its
data is copied from the host and encoded). Any other command ends the wait at once (the
partner merges; anything else lets the entry go alone, or a read goes first), and an entry
waits at most once. Read merge window: a read that is alone in the queue of an idle die
waits up to ``regs_i.read_merge_wait`` cycles (``REG_READ_MERGE``, reset 256; zero: no
wait) for a read of the other plane of its page; a read queued behind it (its partner or
not) or any other command ends the wait at once, and an entry waits at most once (the
count restarts when the head leaves, by pick or abort). The window counts from the cycle
the read is alone in the queue, while the die is still busy too, and holds the read only
at an idle die: a read that was queued alone behind the die's operation for the window's
length goes as soon as the die is idle (a firmware that keeps the next read of a die queued
behind the running one pays no wait). The wait is a term of the read candidate's
condition, from a registered count and the registered queue.

Cache sequences: the die scheduler offers a continuation at any time while its predecessor
is in flight, and the sequencer decides at the confirm whether it chains (31h or 3Fh for
reads at the end of the predecessor's tR or cache busy, 15h or 10h for programs; see the
channel sequencer chapter). A pick of a read without retry index or of a program, at an
idle die or as a continuation, and not a preempting read, opens the die's chain (a
program only while no read is queued); any other pick closes it, and so does an empty CAM
without a pick. While the chain is open the die's only candidate is its continuation at
entry 0, with the plane count of the last op (a two-plane chain needs its pair; a
one-plane chain does not take an entry 0 that pairs with entry 1: that pair goes two-plane
once the chain has ended):

* a continuation offered after the op left (late): the next page of the same block (the
  same block pair for two planes), of the same kind, a read without retry index;
* a continuation that the op announced (``nand_op_t.cache_next``, below): any read of the
  die without retry index (sequential or random), or the next page's program.

While 06h is not valid a read continuation, late or announced, is in its predecessor's
plane (block bit 0 the same): the predecessor's data out after the cache read step could
not name the other plane (channel sequencer chapter, "Cache sequences"). A read of the
other plane then waits in the queue until the chain has ended and goes as a plain read.
The sequencer applies the same rule (it does not chain such a read), so no continuation is
announced or offered that it would refuse, and no read waits ``t_rcbsy`` for one.

It is proposed while one CAM class is free and goes into that class, ignoring the CAM's
hits, which are then the chain's own operations (a read may pass a read of its block;
programs of one block go in order to the one sequencer). The continuation may itself
chain; its successor waits for a free class, that is the done of the op before it.

An op announces its continuation (``cache_next``, early binding) when it starts at the head
of the queue of an idle die, or continues a chain, and the queue holds its continuation
right behind it: for one plane, entry 1; for a two-plane op at entries 0 and 1, a two-plane
pair at entries 2 and 3. Nothing else sits between, so a sequence passes no queued command.
With ``cache_next`` the sequencer waits up to ``t_rcbsy`` / ``t_cbsy`` for the
continuation; without it, it decides from what its next slot holds at that moment. A late
continuation that reaches the sequencer after the decision runs there as a plain op once
its predecessor has ended. A read queued behind a read of another block, or of another
page, is offered only when announced: a read that stays in the queue can still be aborted
there.

Reads beside a program chain: a program chain does not grow while a read is queued (no
read preempts a sequence's program, so the read would wait for the whole sequence). A
read that reaches the queue while a program chain is open and no continuation was
announced or sent closes the chain; the read may then preempt the program (the sequencer
confirms that program with 10h, its next slot being empty). Once a continuation went, or
was announced, the die runs a cache sequence until its CAM empties, and no read preempts
it (a late program continuation picked in the cycle the chain closes counts as sent).

Program-pending hint (the cache-program confirm wait, doc/interfaces.rst): the front end's
level ``prog_pend_i[d]`` per global die (a program of the die accepted and not yet handed
here) is registered once at the input. Per die the scheduler drives
``prog_pend_o[c][k]`` (channel ``c``, die ``k`` of the channel), a register, high when the
running program's continuation may still come:

* a program picked for the die and not yet taken by its sequencer (from the pick to the
  channel's op handshake, so the hint does not fall while the continuation is on its way
  from the queue to the sequencer's next slot), or
* the die's program chain open with a free CAM class (``chain_slot``: a continuation may
  go now), nothing but programs queued for the die, entry 0 (if any) continuing the chain
  (the next page of its block, or block pair), and a program queued or pending in the
  front end.

A read, erase or reset queued for the die, a pick of anything else (the chain closes),
a full CAM (the continuation's successor waits for the done of the op before it, which
comes after the continuation's confirm, so it cannot come in time), and an abort whose
search hits a command of the die (the hint is low the cycle after) end it; the sequencer
ends its wait when the hint falls. The hint is built from registered queue entries, chain
state and the registered input, and registered again before it leaves for the eight
sequencers, so it adds no path through the scheduler.

Preempt: a read picked while the die's CAM holds a program or erase outside a cache
sequence (the chain closed, no continuation announced or sent) is dispatched with
``preempt`` set and enters the CAM's preempting-read entries. A proposal made with the die
busy and picked after the die's done arrived goes as a normal read.

Pipeline
--------

The proposal of a die (candidate positions, read flag, two-plane flag) is registered. The
channel's pick uses it the next cycle. Any removal from the queue (pick or abort) withdraws
the proposal made in the same cycle, because entries move; the die proposes again one cycle
later. A push appends at the tail and never moves entries. After the pick: cycle 1 reads
the plane 0 payload, cycle 2 takes it (and reads plane 1 for a two-plane op), then
``op_valid_o`` rises (3 cycles from the pick for one plane, 4 for two). One op is in work per
channel at a time; NAND operations last thousands of cycles. Command accepted to
``op_valid_o``: 5 cycles at best.

The removal collapses the queue: entry ``i`` moves down by the number of removed entries
below it (at most two: a pick of a two-plane pair, or an abort alone).

Selects: every one-hot select is an AND-OR multiplexer, none a priority chain. The queue
registers its proposal positions one-hot (beside their binary indices, which the ageing
compares use); the proposed entries, the removal vector and the chain key come from them
by AND-OR. The collapse takes, for each position, the one kept entry that lands there (at
most three candidates, exclusive) by AND-OR. The channel selects the picked die's proposal
(commands, slots, flags) by AND-OR on the grant. An accepted command's die is decoded
one-hot once; its queue's ready and free slot (for the payload RAM address) are AND-OR
selects on that decode, over the 32 dies in datacenter.

Abort
-----

``abort_valid_i`` enters a four-entry abort request FIFO (``abort_ready_o`` is its room; the
top level asserts that the front end's abort events always find room). The head starts a
search only when the abort-done FIFO has room and no other search runs; in the search
cycle every queue compares the tag, the command being accepted in that cycle is compared
too, and no channel picks. Each die queue and each channel's dispatch holds its own copy of
the search register (the search flag, and the tag in the die queues), loaded from the
launch: one flag register read by all of them was a single net into 32 queues and 8
channels, too slow for the core clock (``make synth-unit-die_sched``, doc/synthesis.rst).
A queued hit is
removed and its slot freed; an accepted command with the tag is taken and dropped. Either
way a done with NST_ABORTED (tag, die, op, retry index of the command, ``sr`` zero) goes
into the four-entry abort-done FIFO that feeds the done merge. A front end that holds off
dones therefore holds off the searches (and, past four, its own aborts) and never loses a
done. A tag that is neither queued nor being
accepted (already dispatched, or unknown) gives nothing here: the command completes
normally through the sequencer.

Not built and known limits
--------------------------

* Ageing bounds the reads that pass a queued program or erase; a program or erase that
  runs can still be suspended by preempting reads, which the sequencer bounds
  (``suspend_max``, ``resume_min``).
* A continuation offered late chains only if it reaches the sequencer's next slot before
  the decision (a program's confirm, the end of a read's tR); the scheduler does not know
  when that falls, and one that comes after it runs as a plain op behind its predecessor.
* A late read continuation is the next page of the same block only; a random cache read
  (another block or page) forms only when the read is queued as its predecessor leaves.
* The successor of a continuation waits for the done of the op before it (two CAM
  classes), although the sequencer could take it earlier. For reads that done comes after
  the predecessor's data out, after the continuation's own decision point in most cases,
  so a read chain grows past two reads only where its continuations were announced.
* A one-plane program chain offers the next page of its block as soon as it is at the
  head, without waiting for that page's other-plane half, which then goes alone as well
  (the chain does not take an entry 0 that pairs with entry 1, but the half that came
  first has left). A program whose continuation is not in the sequencer's slot at its
  confirm waits there only under the program-pending hint (above); without the hint
  it gets 10h at once.
* The hint cannot tell whether the program pending in the front end is the running
  program's continuation (the next page of its block): a pending program of another
  block of the die makes the confirm wait up to ``cache_wait`` cycles for nothing
  (10h then). Cache programs stay at most two pages long (the full-CAM rule above).
* The read merge window delays every lone read at an idle die by up to
  ``read_merge_wait`` cycles when no partner follows (firmware sets the register to zero
  for a workload of one-plane reads).
* Merging looks at the two oldest candidates only (the oldest two reads, or entries 0
  and 1 for programs and erases).
* Aborts have no ready towards the front end yet: more than four aborts requested while
  the front end holds off the dones would overflow the abort request FIFO (an assertion in
  the top level catches it). The front end raises aborts from register writes.

Checks run
----------

Run during design, not committed: ``verilator --lint-only -Wall``, ``slang`` and Yosys
``read_slang``, ``proc``, ``check -assert`` (no latch) on wrapper tops in both
configurations: no warning from these files. The throwaway bench of the channel sequencer
chapter exercised the scheduler with it (ordering by block, read priority, two-plane
merges, preempt, abort). The committed tests come from this document and the interfaces.
Cache sequences, with the sequencer's cache sequences: ``make lint`` (both
configurations) and the boot top-level tests (``make top-boot-<test>``, seed 1):
cache_read passes (die 0: four 31h and a 3Fh; die 2: four random cache reads; the
two-plane and block-end cases pass their checks); cache_program fails on its two-plane die
(no 15h: with four frames in boot at most two programs wait before their dispatch, and a
two-plane sequence needs its continuation pair queued behind a pair, four programs), its
one-plane die has one 15h; smoke, random, suspend, suspend_aging, suspend_race,
suspend_timeout, abort, plane_status, retry, erase, prog_read_errors, reset_traffic,
mixed_t, raw, axi_error, status_fail and rx_timing pass; hol fails as before (its read
waits in the front end). Ageing, the merge window, the abort request FIFO and the AND-OR
selects were checked with
``make lint`` (both configurations), ``make elab-boot`` and the boot top-level tests (18 of
18); no committed test targets the ageing bound or the abort backpressure yet, and the
datacenter top-level tests were not run on this version.

The AND-OR selects of every one-hot select and the one-plane read flag per channel:
``make lint`` (both configurations) and the boot top-level tests listed in the buffer
manager chapter ("What was run") pass, cache_program and hol failing as listed in the
known failures; ``make formal-idn_sched_cam`` and ``formal-sim-idn_sched_cam`` pass (the
CAM is unchanged).

Cache program in datacenter (``top-datacenter-cache_program``, seed 1, on the AND-OR
selects with the buffer's registered grant): the dies report 5 programs each; die 1 (one
plane, t_max) no 15h, die 5 (two planes, t_min) three 15h, die 0 (one plane, t_min) one
15h and die 2 (two planes, t_max) three 15h, and none a data-in that overlapped a running
program. Chains that form cannot overlap here: the die model counts an overlap when the
confirm of page n+1 arrives while page n still programs, and the test's tPROG (4,000
cycles) is shorter than the data-in of one datacenter page at four bytes per cycle
(16 codewords of 1,047 bytes at t = 4, 4,188 cycles; of 1,166 bytes at t = 72, 4,664
cycles; twice that for a two-plane pair). A chain also forms only when the next page is
queued behind the head when the head is proposed; the test's programs reach the scheduler
one at a time, after their host copy and encoding, and no 15h on die 1 means that none of
its programs found the next page queued behind it, within the merge window
(``merge_wait``, 2,048 cycles) of a lone program or otherwise (not traced further).

Program-pending hint and the sequencer's confirm wait (this version, with the front end's
``prog_pend_o`` merged, seed 1 unless named): ``make lint`` passes; ``make -j2 JOBS=2
TOP_COVERAGE= test-top-boot``: 137 of 138 runs pass, faults_rb_stuck_high failing as
listed in dv/known_failures.txt; cache_program passes in boot on seeds 1, 7 and 13 (its
entry taken off the list): the one-plane dies 1 and 0 two 15h each of five programs (two
overlapped data-ins, two chains ended by 10h), the two-plane dies 3 and 2 one 15h each
(one overlapped data-in, one chain ended by 10h). Boot figures (printed, not gated):
``program_2plane_bytes_per_cycle_boot`` 0.96 (1.21 on the tree before, measured in another
worktree of the same base; not traced: with a program pool of two frames the continuation
of a waiting die often cannot get frames within ``cache_wait``, and the die's array is
idle meanwhile), ``read_2plane_cache_bytes_per_cycle_boot`` 1.86,
``random_4k_dq_busy_percent_boot`` 17.11. A first run with the hint tied high at the top (a
scratch edit, not committed) passed the same suite but block_walk, whose lone programs
each waited ``cache_wait`` cycles for nothing and outlasted the watchdog; with the front
end's hint block_walk passes. Datacenter (one build of this RTL before the synthesis
wrappers got the new ports): ``fig_program_2plane`` ``program_2plane_bytes_per_cycle``
25.77 (target 24; 25.84 before; confirms 10h 256, 11h 256, 15h 0: no cache program forms
in that workload), ``fig_read_2plane`` ``read_2plane_cache_bytes_per_cycle`` 26.56
(target 26; 26.56 before). ``cache_program`` fails as listed in dv/known_failures.txt:
every die forms cache programs (dies 1 and 5, one and two planes, two 15h each with two
overlapped data-ins; dies 0 and 2 two 15h each) but dies 0 and 2, on one channel, overlap
no data-in with a running program: die 2's second pair confirmed 14,343 cycles after its
first pair's 15h (tPROG 12,000), its data-in having waited for die 0's data phase, and die
0's second page 15,237 cycles after its first.

Late-bound continuations and the read merge window (this version, with the sequencer's
decisions from its next slot): ``make lint`` (both configurations), ``make elab-boot-top``
and ``make -j2 JOBS=2 TOP_COVERAGE= test-top-boot``: 82 of 82 runs pass, cache_program
among them (its entry taken off dv/known_failures.txt). In cache_program (boot, seed 1)
the one-plane dies 1 and 0 give two 15h each of five programs (two overlapped data-ins,
two chains ended by 10h), the two-plane dies 3 and 2 one 15h each: with four frames the
third pair of a die is copied and encoded only after the first pair's frames are free,
too late for the second pair's confirm. Seeds 7, 13 and 20 of cache_program, cache_read,
fig_read_2plane, fig_program_2plane, suspend, abort and die_offline (boot) pass, 21 of 21.
Boot figures (seed 1, printed, not gated): ``program_2plane_bytes_per_cycle_boot`` 1.16
(0.62 on the tree before), ``read_2plane_cache_bytes_per_cycle_boot`` 1.85 (1.74 before;
confirms 30h 16, 31h 16, 3Fh 16, 32h 16: every read two-plane, every page pair read in a
cache read), ``random_4k_dq_busy_percent_boot`` 17.11 (17.11 before; 16.20 with a first form
of the read merge window that counted only at an idle die). die_offline queued a read of
the other plane of its stuck read's page, which the read merge window joins to the stuck
read as one two-plane read (both then end TIMEOUT): the test now queues a read of another
page. No committed test targets the late offer, the chain closed by a read, or the read
merge window directly.

Datacenter (``make top-datacenter-<test>``, seed 1, one build of the RTL before the last
change of the module headers' comments): cache_program, cache_read, smoke, random,
order_same_block, suspend, fig_read_2plane, fig_program_2plane and fig_random_4k pass.
cache_program: dies 1 and 5 (one and two planes) two 15h each of five programs, two
overlapped data-ins, two chains ended by 10h; dies 0 and 2 (the chains with status
failures) two 15h, one overlapped data-in, two chains ended by 10h (the entry taken off
dv/known_failures.txt). Chains are two programs long: the successor of a continuation is
offered only after the done of the op before it, which comes at the continuation's own
ready, after the continuation's confirm. cache_read: die 0 five 31h and a 3Fh, die 2 four
random cache reads. Figures: ``read_2plane_cache_bytes_per_cycle`` 26.57 (target 26;
confirms 30h 64, 31h 192, 3Fh 64, 32h 64: every one of the 256 page pairs went in a cache
read, 64 chains of four pairs, and every die's first page went two-plane),
``axi_writes_outstanding_peak`` 9 in the same run (target 16; dv/known_failures.txt lists
a best of 11, so ``make test`` reports this run as a figure failure; the tree before was
not run in datacenter here, so the drop is not attributed), ``program_2plane_bytes_per_cycle``
24.76 (target 24; confirms 10h 264, 11h 245, 15h 3: three cache programs, and 22 of the 512
programs went one-plane, not traced: a one-plane chain offers the next page of its block
before that page's other-plane half arrives), ``random_4k_dq_busy_percent`` 86.49 (target 80; no 31h, 3Fh or 32h).
With the same build abort, die_offline, abort_before_fetch, suspend_race, suspend_aging,
suspend_timeout, plane_status and status_fail (seed 1) and cache_program and cache_read on
seed 7 pass in datacenter. Not run in datacenter: the rest of the suite, other seeds of
the figure tests, coverage.

