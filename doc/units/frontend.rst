Front end
=========

``idn_frontend`` (``rtl/frontend``) fetches descriptors from the four submission rings in
host memory, validates them, tracks every command in a tag table of ``num_tags`` entries,
runs the per-command flows (read, program, erase, reset, abort) and writes completions.
Its port list is the one of doc/interfaces.rst ("Front end"), plus the fault reports for
the register file (``abort_miss_o``, ``cpl_frozen_o``, ``cpl_err_slot_o``,
``desc_err_valid_o``, ``desc_err_ring_o``, ``desc_err_index_o``, ``abort_late_o``,
``ctrl_ecc_fix_o``, ``desc_drop_o``, ``reissue_o``) and the program-pending hint
``prog_pend_o``. The recovery
decisions are in ``idn_recovery`` (doc/units/recovery.rst); the behaviour under every
fault is specified in doc/recovery.rst.

Files, in compile order: ``idn_fe_pkg.sv`` (event kinds and source numbers),
``idn_fe_typedef.svh`` (the macro ``IDN_FE_TYPEDEF(CFG)`` that builds the internal structs
``fe_stage_t``, ``fe_evt_t``, ``fe_static_t``, ``fe_prog_t``; included by
``idn_frontend.sv``, which passes the types to its sub-units as type parameters),
``rtl/recovery/idn_recovery.sv``, ``idn_fe_drr.sv``, ``idn_fe_regul.sv``,
``idn_fe_fetch.sv``,
``idn_fe_ctrl.sv``, ``idn_fe_desc_err.sv``, ``idn_fe_prog.sv``, ``idn_fe_tagtab.sv``,
``idn_fe_late.sv``, ``idn_fe_abort.sv`` (the abort register, ``idn_fe_late`` and
``idn_fe_abortq``), ``idn_fe_merge.sv`` (a round-robin merge of two job streams with its
register slice, for the DMA read and write jobs), ``idn_fe_evtsrc.sv`` (the events into
the tag table's source queues), ``idn_fe_actq.sv`` (the flow's action queues and the
space check), ``idn_fe_flow.sv``, ``idn_fe_rstord.sv``, ``idn_fe_order.sv``, ``idn_fe_ppend.sv``,
``idn_fe_schedq.sv``, ``idn_fe_abortq.sv``,
``idn_fe_cpl.sv``,
``idn_frontend.sv``. Common cells used: ``idn_rr_arb``, ``idn_stream_arb``,
``idn_stream_reg``, ``idn_fifo_sync``, ``idn_fifo_sync_ram``, ``idn_ram_2p``,
``idn_secded_enc``, ``idn_secded_dec``.

Block diagram
-------------

::

   regs/doorbells --> idn_fe_fetch --DESC_RD--+                      +--> dma_rd_req (reg slice)
                       (RR fetch, jobs,       +--> rd arbiter -------+
                        buffers, DRR,  H2B ---+
                        regulators)
                           | staged descriptor
                           v
                      idn_fe_ctrl --static, busy set--> idn_fe_tagtab
                   (validate, program      EVT_INIT/ISSUED   (source queues, priority
                    alloc + H2B issue)  ----------------->    + RR arbiter, static RAM,
                           | failed descriptors               progress RAM, stage 1)
                           v                                       | stage 1  ^ write-back
                        cpl arbiter <------- completions ----- idn_fe_flow -+
                           |                 (queues: sched, B2H, enc, free, cpl)
                           v                      |  uses idn_recovery
                      idn_fe_cpl --CPL_WR--+      +--> sched_cmd, enc_job, free_frame
                                           +--> wr arbiter (B2H, CPL_WR) --> dma_wr_req
   codec_rsp, nand_done, H2B responses, B2H responses --> source queues of idn_fe_tagtab

Descriptor fetch (``idn_fe_fetch``)
-----------------------------------

* Per ring: tail (taken from ``reg_cmd_i.ring_tail`` on ``doorbell``; the register file has
  range-checked it), fetch pointer, reported head. Ring size ``1 << ring_size_log2``,
  weight ``ring_weight`` (a weight of 0 counts as 1).
* The fetch keeps every ring's buffer topped up, whatever the weights; the rings' shares
  are decided where descriptors are handed over to ``idn_fe_ctrl`` (see "Hand-over to
  validation" below). A ring is ready to fetch when descriptors are posted, the block is
  enabled and its buffer has room for the whole next job (its size: ``desc_prefetch``, or
  what is posted up to the wrap, if less); the ready rings are served round robin
  (``idn_rr_arb``, the grant held while the job waits for a free job id and the job
  register). So each job is as large as the ring allows, several rings' jobs are in flight
  at once, and a ring whose descriptors wait (a program waiting for room, a backlog) fills
  only its own buffer.
* Descriptor buffer per ring: ``4 * desc_prefetch`` entries rounded up to a power of two
  (16 datacenter, 8 boot; 64 and 32 in all), regions of one ``idn_ram_2p`` of 531 bits: the
  descriptor and the SECDED check bits of its two words (see "Command-memory check
  bits"), and beside each position, in flops, the number of sectors its descriptor's
  mask selects (a read or program; 0 for any other opcode) for the regulators' charge.
  The ring and index of the descriptor in the read register are not stored: they are the
  granted ring and its reported head, registered with the read.
* Prefetch depth: the AXI latency times the command rate. A fetch's round trip is the
  AXI latency (100 cycles in the acceptance workloads) plus the clock bridge, the DMA and
  this unit's pipeline (a few tens of cycles, not measured separately); the control unit
  takes at most one descriptor every four cycles, so 25 or more descriptors are handed
  over during one round trip at its full rate. The DMA's descriptor reorder buffer holds
  ``num_rings * desc_prefetch`` (16 datacenter) descriptors in flight, as many as
  ``FETCH_JOBS`` (4) full jobs; the four buffers here hold 64. A ring's buffer takes a
  new job whenever a job's worth of it is free, so a busy ring still holds twelve
  descriptors (datacenter; six boot) when its refill is issued: 48 cycles of the control
  unit's full rate for one ring alone, four times that for each of four rings sharing
  it. The commands of the figure workloads each take far longer than that to be served
  (a 16 KiB page read delivers its data in hundreds of cycles), so in steady state the
  hand-over does not wait for a fetch. What bounds a ring alone at the control unit's
  full rate is the reorder buffer (16 descriptors per round trip), and in boot the 64-bit
  bus (a descriptor is eight beats), not the buffers here.
* One ``DMA_DESC_RD`` job fetches ``min(desc_prefetch, posted, entries to the wrap, room in
  the ring's buffer)`` descriptors from the fetch pointer; it never crosses the ring wrap.
  The per-ring job size and address (``ring_base + 64 * pointer``) are registered one cycle
  ahead; the job register holds a request for at least one cycle, so a ring is never
  granted on stale values. One job can be issued every second cycle.
* Up to ``FETCH_JOBS`` (4) jobs are in flight. The job id is sent in
  ``dma_rd_req_t.slot`` and read back from ``dma_rd_rsp_t.slot`` (``idn_dma_rd`` returns
  the job's tag, ring and slot with every descriptor, in order within the job).
* A job reserves consecutive positions of its ring's buffer at issue; each response fills
  the next position of its job. Each ring's buffer is read strictly in reservation order,
  so a ring's descriptors leave in ring order whatever the response order between jobs.
  The RAM read register is the output register: one descriptor per cycle, offered two
  cycles after its response.
* A response with SLVERR or DECERR (a DMA time-out comes as SLVERR with ``timeout``)
  marks its position dropped and pulses ``err_set[ERR_DESC_AXI]``; the head of its ring's
  buffer skips it in the cycle it is seen. ``idn_dma_rd`` reports the worst response of
  the job so far, so the descriptors after a failed one in the same job are dropped too.
  A response with ``last`` that comes before the job's count (a fetch the DMA ended
  early) also marks the job's remaining positions filled and dropped, so no reserved
  position waits for a response that never comes. The dropped descriptors of each cycle
  (one per failed response, plus the positions cut) go to ``desc_drop_o``
  (``REG_STAT_DESC_DROP``), with the descriptors dropped by the control unit for an
  uncorrectable header word. The descriptors of a failed fetch before the failed one
  were fetched whole and are not dropped: they may have left for the control unit before
  the failure was known.
* Failed descriptors (``idn_fe_desc_err``): for each fetch job issued, the ring and the
  index of its first descriptor (request address minus ring base, in descriptors) are
  kept by job id; each descriptor response counts. The first SLVERR or DECERR response of
  a job pulses ``desc_err_valid_o`` one cycle later with the ring and index of that
  descriptor (first index plus count; a job never crosses the wrap), so
  ``REG_DESC_ERR`` holds the first failed index of the last failed fetch. The
  descriptor's tag is not trusted, so it gets no completion. A descriptor dropped by the
  control unit for an uncorrectable header word is reported the same way (in a cycle in
  which a fetch failure is also reported, the fetch failure is the one kept).
* Reported head (``status_o.ring_head``): the entry after the last descriptor of the ring
  that left its buffer or was dropped. It trails the fetch pointer, so firmware never overwrites a
  ring entry the block has not finished reading (the DMA reads host memory after the job
  is issued, with any latency).

Hand-over to validation (``idn_fe_drr``, ``idn_fe_regul``)
-----------------------------------------------------------

The rings' shares are decided where the descriptor buffers' output hands a descriptor to
``idn_fe_ctrl`` (one read of the buffer RAM into its read register, the output register,
when that register is empty or being taken). A ring is ready for the hand-over when the
descriptor at the head of its buffer has arrived (a dropped one is skipped) and its
regulator passes it.

* Deficit round-robin by descriptors (``idn_fe_drr``). A round gives every ring with
  descriptors on the way (posted, in flight or buffered) its weight ``ring_weight`` (0
  counts as 1) on top of what it has left, capped at twice the weight; the round ends when
  no ready ring has allowance left (the next round starts in the following cycle, without
  a hand-over in it). Within a round the turn visits the ready rings with allowance in
  ring order; a turn hands over up to ``arb_burst`` (``REG_ARB_BURST``, 0 counts as 1)
  consecutive descriptors of its ring and ends early when the ring's allowance is used or
  the ring is not ready; a turn that ends the round passes the turn to the next ring, so
  the next round does not start with the ring just served. Each descriptor takes one off its ring's allowance and a
  descriptor is handed over only with allowance left, so a ring never overdraws: each
  ring that stays ready hands over exactly its weight per round, in turns of up to its
  burst. A ring that is not ready when the round ends keeps what it has left (up to the
  cap) while it has descriptors on the way, and drops it otherwise, so an idle ring saves
  no credit. Asserted: a hand-over only with the grant and allowance left, none in the
  cycle a round starts, none while the ring is held.
* Bandwidth regulators (``idn_fe_regul``, one token bucket per ring, doc/interfaces.rst,
  "Host-side AXI ready timing, fail-stop, packed pages and ring regulators"). Ring ``r``
  is regulated while ``ring_rate[r]`` is not zero; every ``RING_RATE_PERIOD`` (256) core
  cycles its bucket gains ``ring_rate[r]`` bytes, up to ``ring_burst[r]``. A hand-over of
  the ring is charged its command's data bytes: the sectors of the descriptor's mask (kept
  beside its buffer position from the fetch response, a read or program; 0 for an erase,
  a reset or any other opcode) shifted by ``log2(sector_bytes)`` (``sector_bytes`` is
  checked at elaboration to be a power of two). A regulated ring whose bucket is not
  positive is passed over (not ready for the round-robin), unless its ``ring_rate_wc`` bit
  is set and no other ring is ready with a positive bucket or unregulated; a hand-over
  under that work-conserving rule is not charged, so a bucket goes below zero by at most
  one command's charge (the charge of a hand-over made with a positive bucket). The bucket
  is kept as its distance below the depth (the deficit), clamped at zero (a full bucket)
  at a refill; an unregulated ring's bucket is held full, so a ring starts regulated with
  a full bucket. A depth of 0 keeps a regulated ring's bucket at zero: the ring is then
  served only under the work-conserving rule (or not at all without it) until firmware
  changes its rate or depth. Timing: the hand-over is registered, the charge less the tick's refill
  is registered per ring, the deficit takes it in the next cycle and the bucket's sign
  (deficit below the depth) is registered once more: three cycles from a hand-over to its
  charge in the pass decision. For those three cycles the regulated ring's turn is held
  (``hold``: its grant low without ending its turn), so its next hand-over sees the
  charge. The control unit takes a descriptor at most every four cycles, so the hold
  costs no throughput. No divide or modulo: the charge is a shift, the period a free-running
  8-bit counter. Asserted per ring: the deficit never wraps below zero (the bucket never
  above its depth), the deficit at most the depth plus the largest charge, an
  unregulated bucket full, no hand-over of a ring passed over or held.

Validation and dispatch (``idn_fe_ctrl``)
-----------------------------------------

A staged descriptor is registered, checked in two cycles and decided in a fourth, so
``idn_fe_ctrl`` takes one descriptor every four cycles (programs longer, see below). The
checks follow doc/interfaces.rst ("Descriptor and completion"), first failure wins:

================ ============================================================================
status           condition
================ ============================================================================
(dropped)        an uncorrectable error in the descriptor's header word (the word with the
                 tag) in the descriptor buffer: no completion, ``desc_err_valid_o`` with its
                 ring and index, one descriptor on ``desc_drop_o``, ``ERR_CTRL_ECC``
ST_CTRL_ECC      an uncorrectable error in the descriptor's scatter-list word (the header is
                 good): completes at once, ``ERR_CTRL_ECC``; a pending abort stays
ST_BAD_OPCODE    opcode not READ, PROGRAM, ERASE or RESET
ST_TAG_BUSY      tag in flight (live busy vector in the deciding cycle), or tag >= num_tags
ST_BAD_ADDRESS   die >= dies; for read, program, erase also block or page out of range
ST_BAD_T         read or program without raw, t outside [t_min, t_max]
ST_BAD_MASK      read or program: mask zero, bits at or above page_sectors, program not full
ST_BAD_SGL       read or program: seg_count 0 or above 8, a used segment crossing 4 KiB
                 (``addr_gran[5:0] + len > 64``, len 0 meaning 64), or the used lengths not
                 summing to ``popcount(mask) * sector_bytes/64`` (``slot_bytes/64`` raw)
ST_XOR_ERROR     any opcode: the XOR fields (``desc_t.rsvd2``, dword 2 bits 31:25, ``arg``
                 and ``idx``) not zero; ``cpl_t.xor_info`` = ``XE_BAD_FIELDS``
ST_ABORTED       none of the above, and an abort is pending for the tag (held by the tag
                 table, ``abort_pend_o``): the descriptor is not accepted
================ ============================================================================

Erase and reset do not check mask, t or the scatter list. The XOR parity is not built in
the front end: a program with ``XOR_ARG_ADD``, a read with ``XOR_ARG_AUTO``, or any other
non-zero XOR field (also on an erase or a reset) is refused with ``ST_XOR_ERROR`` rather
than run as a plain command, so firmware is never told a page is protected when it is not;
opcodes 5 (``DESC_OP_REBUILD``) and 6 (``DESC_OP_XOR_PARITY``) stay ``ST_BAD_OPCODE``, the
first check. The XOR check comes after the scatter list, as doc/units/xor.rst orders its
checks after the existing ones. A failed descriptor leaves at once as a completion (tag,
status, ring, descriptor index, ``xor_info`` with ``ST_XOR_ERROR``, all other fields zero;
the completion writer adds only the phase bit) and reaches no other unit; ST_TAG_BUSY does
not touch the busy tag's state. A valid descriptor whose tag has an abort pending leaves
the same way with ST_ABORTED (no DMA job, nothing to the die scheduler, ``abort_late``
clear), and ``abort_apply_o`` clears the pending bit in that cycle. An invalid descriptor
leaves the pending abort in place: it applies to the tag's next valid descriptor.

An accepted descriptor writes its static fields (``fe_static_t``: scatter list, user
metadata, die, block, page, mask, t, raw, operation, retry_max, ring, descriptor index;
494 bits datacenter) into the tag table, sets the tag's busy bit (clearing its abort and
AXI-error bits) and posts ``EVT_INIT`` with the number of sector results to expect
(the mask's sectors for a read, ``page_sectors`` for a program, zero for erase and reset,
whose descriptor mask is ignored). A program's tag is handed to the program issue unit
(``idn_fe_prog``) in the cycle its ``EVT_INIT`` enters the tag table's queue; the control
unit then goes on with the next descriptor. A program is decided only while that unit
has room to park it, which it always has (one entry per tag), so the control unit never
waits for a program.

Program issue (``idn_fe_prog``)
-------------------------------

Accepted programs are parked by tag in a list per die: the control unit hands over the
tag with the descriptor's die (``prog_die_o``). The lists share one next-tag table of
``num_tags`` entries (flops, 256 x 8 bits datacenter, 16 x 4 boot) and keep a head, a tail
and a non-empty flag per die; tags are unique, so a list holds one program when its head
is its tail. Every parked program holds a busy tag, so the lists are never full and a
program never holds up the control unit: reads, erases and resets behind any number of
programs that wait for frames are validated and scheduled meanwhile. The scatter list
and flags are not copied into the lists: they are in the tag table's static RAM.

A program is taken from the head of a die's list only while the buffer manager shows the
die's program credit (``credit_i``, its ``prog_credit_o``: the die's programs not yet
through data-in hold fewer than ``CFG.prog_die_frames`` frames; registered in this unit
before the pick, so a take sees the credit one cycle late: it falls only by this unit's
own grant, at least three cycles before its next take, and a credit that rises is seen a
cycle later; asserted at every take), round robin over the dies
with credit in channel-interleaved order (position ``i`` is die ``(i mod channels) *
dies_per_channel + i / channels``), so consecutive takes go to different channels and a
die whose programs already hold frames never keeps a program of an idle die waiting.
Programs of one die keep their acceptance order. For the program taken the unit

1. reads its static fields through the tag table's read slot (``st_rd_req_o``: the tag
   table takes no event in that cycle, so the static RAM's read port serves the program
   issue unit; one cycle per program) and keeps the scatter list, ring, raw and
   ``meta_en`` in its head register;
2. raises ``alloc_req_o`` with ``alloc_die_o`` until ``alloc_gnt_i`` and keeps
   ``alloc_frame_i``; a program stopped (abort or AXI error) before the request takes no
   frame; one stopped while it waits keeps its request until the grant (the buffer
   manager may have taken it, its grant then on its way) and issues no job;
3. issues one ``DMA_H2B`` job per sector ``k`` (slot ``{frame, k}``, ``sg_off = k *
   sector granules``, ``len`` = sector granules, slot granules for raw), one per cycle while
   the DMA accepts, and stops early when the tag's stop bit is set;
4. posts ``EVT_ISSUED`` with the number of jobs issued, the frame and whether a frame was
   taken (a stopped program's frame is released by the tag table's flow). ``EVT_ISSUED``
   and the control unit's ``EVT_INIT`` share the control source queue through a
   round-robin merge; a program's ``EVT_ISSUED`` always follows its ``EVT_INIT``.

The credit seen at the take cannot fall before the request: only the front end's program
grants use it, one program at a time. The wait in step 2 is for a free frame or for room
in the program pool; both return without any other program (doc/units/bufmgr.rst, "Frame
credits"). The static read of a program happens at least two cycles after its acceptance
wrote the static RAM (the control unit's output register, then the list), and the static
fields are not written again while the tag is busy.

Program-pending hint (``idn_fe_ppend``)
---------------------------------------

``prog_pend_o[d]`` (one flop per global die) is set while die ``d`` has a program accepted
and not yet handed to the die scheduler: parked for frame credit, waiting for host data
or encoding, or held in its block order or in its die's scheduler-command list. It is a
hint for the sequencer's cache-program confirm wait (doc/interfaces.rst, "Cache-program
confirm wait"). Per tag the unit keeps a pending flag and the program's die (written at
acceptance, 256 x 5 flops datacenter, 16 x 2 boot); per die, a count of pending programs
(``$clog2(num_tags + 1)`` bits). A program leaves at the first of: its scheduler command
taken by the scheduler (``sched_cmd_valid_o`` and ``sched_cmd_ready_i``), dropped at the
list output (its tag stopped), or its tag released without a scheduler command (stopped
before its push). The four events are registered first; in the next cycle each leave reads
the flag and die of its tag (a read by index, no search), each count is updated by a
compare per event and one add, and the hint flop takes ``count != 0``. So the hint follows
an acceptance or a leave by two cycles. The flag makes a second leave of a tag a no-op, so
a count never drops below the programs of its die that are pending (asserted: no count
wraps, the hint equals ``count != 0``, no tag leaves twice in a cycle).

Tag table (``idn_fe_tagtab``)
-----------------------------

Storage:

================= ========================= ======================= ======================
item              contents                  datacenter              boot
================= ========================= ======================= ======================
static RAM        ``fe_static_t`` per tag   256 x (494 + 10)        16 x (475 + 10)
                  and check bits            (idn_ram_2p)
progress RAM      ``fe_prog_t`` per tag     256 x (105 + 8)         16 x (78 + 8)
                  and check bits            (idn_ram_2p)
progress copy     the same, second copy     256 x (105 + 8)         16 x (78 + 8)
RAM               with its own check bits   (idn_ram_2p)
completion-field  ring and descriptor       256 x (18 + 6)          16 x (18 + 6)
copy RAM          index of the static word  (idn_ram_2p)
                  and their check bits
busy, abort,      one bit each per tag      6 x 256 flops           6 x 16 flops
abort-pending,
AXI-error,
command-memory
error, hold bits
source queues     ``fe_evt_t``, 2 entries   5 x idn_stream_reg      5 x idn_stream_reg
================= ========================= ======================= ======================

Progress (``fe_prog_t``): the command's operation (a copy the flow uses instead of the
static word's, taken from ``EVT_INIT``), issue phase open, scheduler command sent, NAND completion seen and
its status, frame and frame valid, sector results still expected, data jobs outstanding
(signed), failed-sector count, failed and erased masks, uncorrectable, CRC, buffer-ECC and
pairing-error flags, AXI error and whether it was a time-out, largest and total corrected
bits, retries queued and whether the last of them is still open (not yet taken by the
die), the sectors delivered to host memory or read erased, and re-issues used
(doc/units/recovery.rst, "Read retry" and "Read re-issue").

Events (``fe_evt_t``, ``idn_fe_pkg::fe_evt_e``): ``EVT_INIT`` and ``EVT_ISSUED`` from the
control unit, ``EVT_CODEC`` (``codec_rsp_t``), ``EVT_H2B`` (``dma_rd_rsp_t`` of an H2B job),
``EVT_B2H`` (``dma_wr_rsp_t`` of a B2H job), ``EVT_DONE`` (``nand_done_t``). Each source has
its own two-entry queue (``idn_stream_reg``), so a source is back-pressured, never lost.

Pipeline, one event per cycle:

* Stage 0: the control unit's queue has priority, the four response queues follow
  in round-robin order (``idn_stream_arb``); in a cycle in which the program issue unit
  reads the static fields of a parked program (``st_rd_req_i``) no event is taken. The event is taken when ``room_i`` of its kind
  is high; both RAMs are read at the event's tag. A control event without room lets the
  response events pass, except H2B responses (they may belong to the program whose
  ``EVT_INIT`` waits): the responses that complete dispatched commands free the frame
  and completion queues the control event waits for. A response queue requests the round-robin
  arbiter only while its head can be taken (room for its kind, and the rule above): the
  arbiter holds a grant while the request stays high, and an H2B response held without
  encode-queue room would block the codec responses that free the codec for those encodes.
* Stage 1: the static word and the progress word are decoded (``idn_secded_dec``), each
  beside its second copy (the progress copy whole, the completion-field copy of the
  static word's ring and descriptor index; see "Command-memory words that stay trusted"),
  then
  the event, the static fields and the progress go to ``idn_fe_flow``; its result is
  loaded into the write-back register and written into the progress RAM from there in the
  next cycle (with its check bits from ``idn_secded_enc`` on the register, so the encoder
  is not behind the flow); the actions go into the action queues.

Hazards and how they are closed:

* Read after write of one tag: the RAM returns old data for a read in the cycle of a write
  to the same address, and a stage-1 result reaches the RAM from the write-back register
  one cycle later. An event in stage 1 was read in the cycle its predecessor was in stage
  1, so it missed the results of the two events before it: the write-back register (the
  event just before) and a second write-back register (the one before that, being written
  to the RAM in this cycle) replace the RAM data when their tag matches, the later first.
  A forwarded progress is not checked (it comes from flops).
* ``EVT_INIT`` before any response of its command: reads, erases and resets are scheduled
  by the tag table itself from ``EVT_INIT``. A program's first data job starts only after
  its ``EVT_INIT`` has entered the control unit's queue, and that queue has strict
  priority, so no response of the command can be taken first.
* ``EVT_ISSUED`` after H2B responses: the outstanding-job count may go below zero until
  ``EVT_ISSUED`` adds the jobs issued; the drain test requires the issue phase closed.
* Static fields: written by the control unit at least two cycles before its ``EVT_INIT``
  reaches stage 0 (output register, then source queue), and never again while the tag is
  busy.
* Events of a tag not in flight (busy bit clear; e.g. a sector result after a time-out
  completion) are dropped without state change or action.
* Busy bit: set at acceptance, cleared in the cycle the completion is queued. The control
  unit checks it in its deciding cycle, so a tag is never accepted and released in one
  cycle. Firmware reuses a tag only after reading its completion.
* Abort bit: set directly from ``reg_cmd_i`` (two cycles later: the abort register, then
  the late-abort check), not through the pipeline, so an abort is never lost behind a
  full queue: for a tag in flight, and for the command
  accepted in the same cycle as the abort of its tag (acceptance sets the new command's
  abort bit from that abort instead of clearing it).
* Aborts before fetch: firmware knows a tag from the moment it posts it, so an abort
  usually arrives before the descriptor is fetched. An abort of a tag neither in flight
  nor being accepted sets the tag's pending bit (``abort_pend_o``). The control unit
  completes the tag's next valid descriptor with ST_ABORTED instead of accepting it
  (``abort_apply_i`` clears the bit), so a pending bit and a command in flight never share
  a tag (asserted). An abort of a tag whose bit is already set can be neither applied nor
  held: it gives a one-cycle ``abort_miss_o``, and so does an abort of a tag at or above
  ``num_tags`` (``idn_frontend``); the register file counts the pulses in
  ``REG_STAT_ABORT_MISS``.
* Late aborts (``idn_fe_late``, between the abort register and the tag table): a tag that is
  not in flight but whose completion is queued for the writer, or written to the
  completion ring and not yet consumed (its slot in ``[REG_CPL_HEAD, cpl_tail)``), is not
  free. An abort of it is late: ``abort_late_o`` pulses (``REG_STAT_ABORT_LATE``) and the
  abort is neither applied nor held, so a held abort never kills a later command of a tag
  that was aborted too late. Per tag: a queued bit (set when the flow queues the tag's
  completion at its release, or the control unit queues a failed descriptor's completion
  for a tag not in flight; cleared when the completion writer takes a completion of the
  tag), a taken bit, and in an ``idn_ram_2p`` (32 bits per tag, 8,192 bits datacenter)
  the sequence number of the tag's last completion taken by the writer, from a 32-bit
  count of completions taken. The entries in ``[REG_CPL_HEAD, cpl_tail)`` are the last
  ``(cpl_tail - REG_CPL_HEAD) mod ring size`` completions taken, so the abort reads the
  tag's number once (in the cycle after the abort register) and compares the count minus
  the number with that length once, in the next cycle; no search. A take of the tag in
  the read cycle (the RAM returns the old number) is remembered beside the read. Every
  abort therefore reaches the tag table and the scheduler abort queue one cycle later
  than before. The compare is exact while the tag's last completion is fewer than 2^32
  completions old. An abort that arrives while the command is still in flight is applied
  as before (``abort_late`` in the completion when the die executed the command); one
  that arrives after the command's completion was queued, but before it was written, is
  answered as late and marks the tag (a bit per tag, set only while the tag's completion
  is queued): when the completion writer takes that completion, ``take_late_o`` sets its
  ``abort_late`` bit (in the take's cycle, also for a take in the check cycle itself) and
  the mark clears. The mark uses only the queued part of the late check, so the take path
  is a read of the mark by the taken tag and an OR. The flow's completion (its release,
  valid and tag) is registered in the unit before it reaches the per-tag bits, so the
  tag table's update path (static-word decode, flow decision) ends at that register: the
  queued bit is set one cycle after the completion is queued, and in that cycle the
  registered completion counts as queued for the late check and the mark. A take of the
  tag in that cycle (the earliest, the completion queue's output being registered) wins
  over it, so the bit stays clear as when the take follows the set. A failed
  descriptor's completion sets its bit in its own cycle. The queued state thus equals in
  every cycle the bit set in the completion's own cycle (asserted against a shadow), and
  an abort checked in the cycle after a completion of its tag not in flight is late
  (asserted).
* Abort to the die scheduler (``idn_fe_abortq``): a pending bit per tag, set by an abort
  of a tag in flight (or accepted in that cycle); a second abort while the bit is set is
  already covered. A round-robin arbiter over the pending tags (``idn_rr_arb``, the tag by
  an AND-OR encoder of the one-hot grant) loads an output register offered on
  ``sched_abort_valid_o`` until the scheduler's ``abort_ready`` takes it. A tag's bit
  clears when the scheduler takes its abort or in any cycle the tag is not busy (its
  release, and the cycle of its next acceptance); an output whose tag was released is
  withdrawn, so a later command with that tag never receives the old abort. Nothing can
  overflow: there is one bit per tag.
* Queue space, by event kind: an event is taken only while every action queue it may push
  has room for it and for what the event in stage 1 may push (counted by the stage-1
  event's kind, a registered signal). Every kind but ``EVT_INIT`` may finish a command
  and so push a frame release and a completion: it needs one free entry in the frame and
  completion queues, two when the event in stage 1 is also of such a kind. ``EVT_INIT``
  pushes only its scheduler command, never a frame release or completion (asserted), so
  it needs no room and a full completion queue (firmware not reaping) never holds up
  acceptances. The B2H queue needs one more than a stage-1 sector result may take for a
  sector result, the encode queue likewise for an H2B response. A push never finds a
  queue full (asserted). Scheduler commands need no space check: the per-die lists hold
  one command of every tag.

Per-command flows (``idn_fe_flow``)
-----------------------------------

Read (ECC or raw)
  ``EVT_INIT`` queues the ``sched_cmd_t`` (frame 0, retry_idx 0). Each sector result
  records the frame (``slot >> sector_bits``). CLEAN, CORRECTED and DONE (raw) queue one
  ``DMA_B2H`` job: slot of the result, the command's scatter list, ``sg_off = k *
  sector granules`` with ``k`` the sector's rank in the descriptor mask (slot granules for
  raw), ``len`` one sector (one slot raw). The corrected bits of CLEAN and CORRECTED
  results alone update the largest and total counts and ``status_o.corrected_bits``
  (``STAT_CORR``), so over a run ``STAT_CORR`` is the sum of the completions' total
  corrected counts (a command whose record is lost reports none); a failed sector has no
  bit corrected, whatever count the codec gives it. ERASED sets the erased-mask bit; UNCORR and
  CRC_ERR set the failed-mask bit (and the uncorrectable or CRC flag); PAIR_ERR (the
  codec's records of the sector did not pair with its job) sets the failed-mask bit and
  the pairing-error flag; none of them is copied. ``EVT_DONE`` with NST_TIMEOUT,
  NST_FLUSHED, NST_ABORTED or NST_OFFLINE means no (further) sector results.
  When the NAND completion, every expected result and every copy response are in, the
  frame is released (``free_valid_o``) if a result named one, then ``idn_recovery``
  decides: a retry queues a new ``sched_cmd_t`` with the failed mask and
  ``retry_idx = retries + 1`` and clears the failed state; a re-issue (a read a channel
  reset cut) queues one with the sectors not yet delivered at the cut attempt's retry step
  and pulses ``reissue_o`` for the die's channel; otherwise the completion is queued.

Program
  After ``EVT_ISSUED``, each H2B response queues one ``CODEC_ENC`` job (slot of the
  response, t, metadata: user word, die, sector, block, page little-endian, two zero
  bytes); raw programs skip the encode. When every issued job is encoded (or copied, raw),
  the ``sched_cmd_t`` leaves with the frame; the channel sequencer releases the frame
  after the data transfer. ``EVT_DONE`` completes it (FAIL gives ST_PROGRAM_FAIL). A
  program dropped from a scheduler queue (NST_ABORTED) never reached the sequencer: the
  front end releases its frame. A program stopped before the scheduler (abort or AXI
  error) releases its frame and completes once its jobs drain.

Erase, reset
  ``EVT_INIT`` queues the ``sched_cmd_t``; ``EVT_DONE`` completes (FAIL gives
  ST_ERASE_FAIL; any failure of a reset gives ST_RESET_FAIL).

Read ended early
  A read whose NAND completion is NST_TIMEOUT, NST_FLUSHED, NST_ABORTED or NST_OFFLINE
  (none: the die was never addressed) expects
  ``nand_done_t.sec_jobs`` sector results in all for the attempt (the ones already taken
  count) and takes the frame from the completion when it carries one; it copies none of
  the later results and releases the frame once all are in, so no frame is released
  while the codec may still write it.

Abort and AXI errors
  ``reg_cmd_i.abort_req`` (tag below ``num_tags``, tag in flight) gives a one-cycle
  ``sched_abort_valid_o`` and sets the tag's abort bit. A SLVERR/DECERR response to an H2B
  or B2H job sets the command's AXI-error flag and bit; when the command's first AXI error
  is a response with ``timeout`` set (the DMA ended the transfer after ``REG_TIMEOUT_AXI``),
  the progress records it and the command completes ``ST_AXI_TIMEOUT`` instead of
  ``ST_AXI_ERROR`` (``ERR_AXI_TIMEOUT`` is set by the DMA's report, not here). A time-out
  on a descriptor fetch or a completion write comes as SLVERR and is handled as their AXI
  errors (``ERR_DESC_AXI``, ``ERR_CPL_AXI``). An AXI error stops the command: no
  further B2H, H2B or encode job starts; results still arrive and are counted; the command
  completes once its outstanding jobs and results drain. An abort stops a program still
  in its data copy or encode (its frame is released, ST_ABORTED). A command whose tag is
  stopped when it is picked from its die's scheduler-command list is dropped there: it
  never reaches the scheduler and an NST_ABORTED completion event for it enters the
  NAND-completion source queue (ahead of the scheduler's completions), so it ends like a
  command the scheduler dropped from a die queue. A command the scheduler has accepted is
  either dropped by the scheduler's own abort search (NST_ABORTED) or executed by the die:
  it then runs to its end (a read's sectors are still copied) and completes with its NAND
  result and ``abort_late``. The lists are followed by a register slice
  (``idn_stream_reg``), so a command in that slice is sent.

Scheduler-command lists (``idn_fe_schedq``)
  One first-in, first-out list per die, linked through a next-tag table (one entry per tag,
  flops) with the payload in an ``idn_ram_2p`` at the tag, and a head, tail and non-empty
  flag per die: a tag has at most one command waiting (a retry is queued only after the
  previous attempt's NAND completion), so the lists cannot overflow and a push is never
  refused. A push from the flow writes the payload only; the command joins its die's list
  when the block-order unit links it (below), at the earliest the next cycle, so a die's
  list holds its commands in block order. Each die has ``die_queue_depth`` credits, one per
  entry of its scheduler queue; a command leaves only with a credit, which comes back with
  each NAND completion of the die (also NST_ABORTED from the scheduler) or when the command
  is dropped. A round-robin arbiter (``idn_rr_arb``) picks among the dies with a command and
  a credit; the picked payload is read into the output stage (one command per cycle), where
  a stopped tag is dropped and the others go through the register slice to the scheduler. A
  die whose scheduler queue is full therefore holds only its own commands. The payload
  carries SECDED check bits: a push is registered and written with its check bits one cycle
  later (a link follows its push by a cycle at least and the pick its link, so the RAM
  holds the word before it is read), and the output stage decodes it. A payload with an
  uncorrectable error is dropped like a stopped command (its NST_ABORTED event), and its
  tag's command-memory error bit is set in the tag table, so it completes ``ST_CTRL_ECC``.
  The output stage takes the tag from the list head and the die from the grant, never from
  the payload, so the drop's event and credit name the right tag and die.

Block order from acceptance (``idn_fe_order``)
  Every accepted read, program and erase takes its place in its die and block's order at
  acceptance, and is linked into its die's list only after every older accepted command of
  the same die and block has been linked (doc/interfaces.rst, "Block order from
  acceptance"). Reads and erases are pushed by the flow at their ``EVT_INIT``, a program
  only once its data is in and encoded, so without this a read of a page or an erase of a
  block posted behind a program of it would reach the die first. "Same block" is the block
  address with its plane bit: the two blocks of a plane pair are different blocks, so a
  pair of programs or reads is never ordered against itself and the scheduler still merges
  it.

  A read stays in its block's order until its final completion, not only until its first
  link: ``idn_recovery`` decides a retry after the read's NAND completion and the retry is
  a new scheduler command of the same tag, linked at once, so a younger program or erase
  of the block linked after the first attempt would otherwise reach the die before the
  retry and the retry would read a page the younger command changed. A younger program or
  erase of a block is therefore linked only when every older read of the block has been
  released (its completion queued, its tag freed: no retry follows). Younger reads of the
  block are still linked at the older read's link: the die scheduler lets reads of one
  block pass each other, and sequential and cache reads of a block must not wait for each
  other's completions.

  State, one entry per tag: pending (in its chain), held (its link waits for an older
  command), head (oldest of its chain), read, linked (a read linked, still in its chain),
  parked (pushed while held), youngest of its block (the chain's tail), a successor flag,
  successor and predecessor tags, and the command's die and block. The pending commands of
  one die and block form a chain in acceptance order: first the linked reads, then the
  commands not yet linked. A command is released (not held) when it is the head, or when it
  is a read that follows a linked read; a program or erase is released only as the head,
  that is once every older command of its block has left the chain.

  * Insert: the acceptance is registered; the next cycle its die and block are compared
    with those of every tag (``num_tags`` equality compares, registered); the cycle after,
    the compare masked with the youngest flags names the block's youngest pending command
    (at most one, a one-hot AND-OR encode; the same vector ANDed with the linked flags
    tells whether it is a linked read): the new command becomes its successor, released if
    it is a read behind a linked read and held otherwise, or it is the head of a new chain.
    The insert is done two cycles after the acceptance; the command's first push comes no
    earlier than three cycles after it (asserted). Acceptances are at least four cycles
    apart.
  * Push (registered): a command that is not held (also a retry, whose read is linked
    already, or a reset, which is never pending) is linked in the next cycle; a held one is
    parked (its payload waits in the list RAM). A held command that is stopped (abort, AXI
    error) is linked at once: the list output drops it, it never reaches the scheduler, and
    it completes ``ST_ABORTED`` without waiting for the older command. Only a pending
    command's first link is a chain event; a retry's link is not.
  * Chain events, applied the cycle after the link or the release. The first link of a
    released read marks it linked; it stays in its chain, and a read that follows it is
    released. Any other first link (a program or erase, which is the head, or a held
    command that is stopped) and the release of a pending tag (a read's final completion
    on every path: good, failed, aborted, AXI error, time-out, ``ST_DIE_OFFLINE``; or a
    command that ended without a link, such as a program stopped before its push) are
    exits. A head that leaves makes its successor the head and releases it; a command
    that is not the head is spliced out, its successor following its predecessor (and
    released if it is a read that now follows a linked read), or its predecessor becoming
    the youngest again. A tag leaves its chain once: a release finds a tag that has left
    no longer pending. One event per cycle: the flow gives at most one push or release per
    cycle (asserted), and the picked links below wait for a cycle without either. An
    insert and an event of its tail in the same cycle are merged (the new command is the
    head if the tail was the head and left, follows the tail's predecessor if the tail was
    spliced out, and counts the tail as linked if it is a read linked in that cycle).
  * Picked links: parked commands that are no longer held (or are stopped) are found by a
    lowest-set-bit search over a registered vector, the pick registered with its die (an
    AND-OR select), checked again and linked in a cycle without a direct link; the tag in
    the pick register is masked from the next pick, so a burst links one per cycle.

  Cost (datacenter, 256 tags, 5 die and 11 block bits): 2,048 control flops (eight flags
  per tag), 4,096 flops of successor and predecessor tags, 4,096 address flops (two arrays
  of 1,280 and 2,816 bits), 256 compare-result flops, 512 pick flops; 256 16-bit equality
  compares (about 4,100 XNOR gates and 256 16-input ANDs), a 256-bit AND-OR of the linked
  flags, single-bit and 8-bit 256:1 selects at the registered push, event and pick tags
  (the successor's read flag and the predecessor's linked flag are two selects in series:
  the tag from the event tag, then the flag), two 256-way one-hot encoders and the
  picked die's AND-OR select (each output bit one OR reduction over the tags, a balanced
  tree) and one 256-bit lowest-set-bit search, each between registers. Boot (16 tags): about 520 flops. Latency:
  one cycle more from push to list than without the unit; a command held behind a
  program is linked four cycles after the program's link at best, a read held behind an
  unlinked read four cycles after that read's link, and a program or erase behind a read
  four cycles after the read's tag is released, which comes after its sector copies to
  host memory.

  Bounds: the table has one entry per tag, so it cannot fill and never refuses an
  acceptance; a chain is at most ``num_tags`` long. A command waits only for the older
  commands of its own die and block; commands of other blocks of the die and of other dies
  are linked as before, and nothing in the unit stops the control unit or the flow.

  Freedom from deadlock: a held command waits only for older commands (acceptance order),
  so the waits form no cycle, and none of the older command's own progress needs a younger
  command: programs take frames, issue their host copies and are encoded in acceptance
  order (``idn_fe_prog``), so an older program has its frame before any younger one; a held
  read or erase holds no frame, no die credit and no scheduler-queue entry (credits are
  taken at the list output, read frames by the sequencer at dispatch); a held program holds
  only its own frame. Reads and erases become ready at their ``EVT_INIT``, a program when
  its encode ends, or it ends without a push when stopped, which releases its successors
  as a chain exit; a stopped held command links at once. A linked read's retries and
  completion need no younger command of its block: its retries are linked at once (it is
  not held), its die credit comes back with each NAND completion, and its sector copies
  use the B2H queue, which a held command never enters. Every held command is therefore
  linked within the time its older commands of the block take to be ready, and, behind
  a read, to complete.

  Die order of resets (``idn_fe_rstord``, inside ``idn_fe_order``). A reset is linked
  into its die's list only once every older read, program and erase of its die has been
  linked for the first time or has left its chain without a link (ended before its push),
  and no younger command of the die is linked before the reset. So a reset is a fence on
  its die for the commands not yet handed to the die scheduler, as it already was for
  those handed to it (the die scheduler keeps every entry younger than a reset behind it
  and runs the reset only when the die has nothing in flight). Retries and re-issues of an
  older read are not held: they belong to a command the die has already started, and they
  may enter the list before or after the reset.

  State per die: a pending-reset flag with the reset's tag (one pending reset per die), a
  parked flag (the reset's push waits here), and two counts of tracked commands of the
  die not yet linked: the ones older than the pending reset and the younger ones
  (``$clog2(num_tags + 1)`` bits each; datacenter 32 dies: 32 x (2 + 8 + 2 x 9) flops).
  Per tag: counted, and younger than its die's pending reset (the hold). A tracked
  command is counted at its chain insert (as older, or as younger while a reset of its
  die is pending) and uncounted at its first chain event (its first link, or its exit
  without one), one of each per cycle; no search. The reset's push (at its ``EVT_INIT``)
  links at once when the older count is zero or the reset is stopped; otherwise it is
  parked, and a registered vector of parked resets whose count has reached zero (or that
  are stopped) is picked lowest die first into a request register, linked in a cycle
  without another link. The link, registered, moves the younger count into the older one
  and clears the holds of the die's tags (one compare of the die per tag, registered, so
  the holds end two cycles after the reset's link); a held command's push is parked like
  one held in its block chain and picked by the same search. A stopped held command is
  linked at once as before (the list unit drops it).

  One pending reset per die: the control unit decides a reset only while no other reset
  of its die is pending (``rst_pend_o``), so a second reset of a die waits in the control
  unit (and the descriptors behind it with it) until the first is linked. The wait is
  bounded: the first reset waits only for older commands of its die, whose links need
  nothing from the control unit (programs take frames and host data through
  ``idn_fe_prog``, held reads and erases wait for older commands of their block). Before
  this unit a reset was not held: it entered its die's list at its ``EVT_INIT``, before
  older programs still waiting for host data, so a reset did not fence them.


  Checks (assertions), against a simulation-only reference by acceptance number that
  includes resets: a command is linked for the first time, unless stopped, only when no
  older command of its die and block is still live (accepted, not yet linked or
  released); a program or erase is so linked only when no older read of its block is
  still unreleased; no command is so linked while an older reset of its die is live; a
  reset is linked, unless stopped, only when no older read, program or erase of its die is
  live. In the unit: a held command (in its block chain or behind a reset) links only
  when stopped; one pending reset per die; the counts never wrap, and a younger count only
  beside a pending reset; reset holds only on counted, pending tags; a program or erase links, unless
  stopped, only as the head; the linked flags are reads only, and a read linked behind a
  predecessor follows a linked read; a retry push is a linked read's, never held; head,
  linked, parked, youngest and held flags only on pending tags, head never held; at most
  one youngest command per block; inserts of free tags only, before the command's first
  push; one push or release per cycle; a parked command is released only when stopped
  (a lost record; it then leaves at its link); each link names a payload pushed earlier
  for that die (``idn_fe_schedq``).

Command-memory check bits
  The descriptor buffers, the tag table's static and progress RAMs and the
  scheduler-command payload RAM keep a SECDED code (``idn_secded_enc``, ``idn_secded_dec``,
  the extended Hamming code of doc/units/common.rst) on every word, stored beside the data
  in the same RAM word. Each word is decoded where it is read, in its consumer's first
  stage: the descriptor in the control unit's capture cycle, the tag-table words in stage
  1 before ``idn_fe_flow``, the read slot's static word in the program issue unit's load
  cycle, the payload in the list output stage. Written words are encoded from registers
  (the accepted static fields, the write-back register, the registered push, the DMA
  response), never behind the flow.

  A single-bit error is corrected in the data used. Corrected words are counted: up to
  seven in a cycle (two descriptor words, the four tag-table words: static word, its
  completion-field copy and the two progress copies, each counted when corrected or
  replaced by its other copy; a payload) are
  added to a four-bit count of corrections waiting, which ``ctrl_ecc_fix_o`` pulses out one
  per cycle (``REG_STAT_CTRL_ECC``); the count saturates at 15 waiting, so only a burst of
  more than 15 corrections in a few cycles is undercounted. A word is counted each time it
  is read, used and corrected. Descriptor and payload words are read once. The progress
  word is rewritten, corrected, at every event. A corrected static word is written back
  (scrubbed) in the cycle after its read when no acceptance takes the write port (and
  not when an acceptance of its tag rewrote it in the read's cycle), so it is counted
  once, or twice when the tag's next event was read in the cycle of the scrub. A word
  counts only where it belongs to a command in flight: events of tags not in flight, an
  ``EVT_INIT``'s progress read and forwarded progress are not checked, so RAM words never
  written after reset raise nothing.

  A double-bit error: a descriptor's header word drops the descriptor (above), its
  scatter-list word completes it ``ST_CTRL_ECC``. A tag-table word or a payload sets the
  tag's command-memory error bit (a stop bit beside the abort and AXI-error bits; cleared
  at acceptance) and pulses ``err_set[ERR_CTRL_ECC]`` (a tag-table word once per
  command: not while the bit is already set); a static word read by the program
  issue unit does the same, and the unit posts its ``EVT_ISSUED`` at once with no frame
  and no data job. The stopped command sends nothing more to the die (the list output
  drops it, the program issue unit issues no data job, the flow starts no copy or encode),
  is never retried, drains with the resources its progress records (frames released as
  for an abort, the list entry and die credit returned by the drop or its NAND completion,
  the tag at its completion) and completes ``ST_CTRL_ECC``. The flow takes the command's
  operation from its own copy in the progress (from ``EVT_INIT``), so an untrusted static
  word does not change which flow runs or which resources are returned. An error in an
  event's static word at its ``EVT_INIT`` still lets the flow push its scheduler command,
  which the list output drops (its fields, die included, are not trusted; the drop uses
  the die the list was linked for).

  Command-memory words that stay trusted (doc/interfaces.rst). The progress word is
  kept whole in two RAMs (``u_prog_ram``, ``u_prog_copy_ram``), written together from the
  write-back register with the same check bits and read together at the event's tag;
  the ring and descriptor index, the low 18 bits of ``fe_static_t``, are kept a second
  time in ``u_cpl_copy_ram`` with their own check bits, written with the static word at
  acceptance and read with it (the read slot included). In stage 1:

  * progress: copy 1 unless it is uncorrectable, then copy 2 (the select is one 2:1
    mux per bit behind the decoders, the forwarding mux after it unchanged). The
    event's write-back rewrites both copies, so a copy that was uncorrectable (counted
    as replaced) or corrected is repaired at the tag's next event. Both uncorrectable:
    the progress is lost (``upd_lost_o``, see "Fail-stop on a lost record" below);
  * completion fields: where the static word is uncorrectable they come from the copy
    (the rest of the word cannot be restored, so the command is stopped and completes
    ``ST_CTRL_ECC`` when its trusted progress drains, with the trusted ring and index);
    a copy that is corrected, or uncorrectable while the static word is trusted, is
    rewritten under the static word's scrub rules (from the static word where that one
    is trusted). Only the completion fields pass through this select; the fields the
    actions use come straight from the static decoder, so the path into the scheduler
    push is unchanged. The static word and its copy both uncorrectable at an event other
    than ``EVT_INIT``: no trusted ring and index exist, and the record is lost as for
    the progress (below); the completion carries zeros in its ring and index fields,
    never the untrusted ones. At ``EVT_INIT`` (which may push no completion) the error
    bit stops the command; the words are not rewritten, so its next event (the list
    output's drop, or the program issue unit's ``EVT_ISSUED``) finds them lost again.
  * An uncorrectable static word is not rewritten: its data is lost, and a rewrite with
    new check bits would make it read as trusted. It is reported once per command: the
    tag table pulses ``err_set[ERR_CTRL_ECC]`` for an uncorrectable tag-table word only
    while the tag's command-memory error bit is still clear, so the later events of the
    command, which read the same word uncorrectable again, do not report it again.

  Fail-stop on a lost record (doc/interfaces.rst, "Fail-stop on a lost progress word").
  A record is lost when, at an event of a command in flight, its progress is
  uncorrectable in both copies, or its ring and index in both the static word and the
  completion-field copy. In that event:

  * the flow completes the command at once, ``ST_CTRL_ECC`` with only its tag, ring and
    index (zero when those are the lost part), no frame release, no scheduler command, no
    data job, its result fields zero (``upd_release_o``: the completion is queued, so the
    late-abort unit, the block-order unit and the program-pending hint see the command's
    end as for any completion);
  * the tag table sets the tag's command-memory error bit (a stop bit) and its hold bit
    (one flop per tag) and does not clear its busy bit. A held tag stays busy until
    reset: no descriptor is accepted on it (``ST_TAG_BUSY``), so no response still on
    its way can reach a later command of the tag. Every later event of the tag is dropped
    in stage 1 (the flow sees it not in flight) and its words are no longer checked, so
    the loss is reported once. The frames and jobs its progress recorded are not known:
    they are returned by reset alone;
  * ``idn_frontend`` sets ``status_o.fatal`` (``STATUS.fatal``) and holds it until reset,
    and pulses ``err_set[ERR_CTRL_FATAL]`` a cycle after each loss (beside
    ``ERR_CTRL_ECC``). While fatal no descriptor fetch job is issued (the fetch keeps its
    job register; jobs already issued are answered and fill the ring buffers) and the
    control unit takes no staged descriptor (one it was already deciding is decided).
    Every command already in flight runs on as far as its resources allow.

  A scheduler command of the held tag may still be in a per-die list (linked, or parked
  in the block-order unit). It is removed with its credit returned, not run: the held tag
  is stopped, so the list output drops it like an aborted command (the die credit taken
  at the pick comes back with the drop, its ``NST_ABORTED`` event enters the
  NAND-completion queue and the tag table drops it), and a parked command is linked at once because it is stopped and then
  dropped the same way. Running it instead would send a die operation whose results can
  never be used (the tag's events are dropped) and would, for a read, hold a frame of the
  sequencer for the operation. A parked command whose tag is released by the loss stays
  in its block chain until that stopped link (``idn_fe_order`` ignores the release of a
  parked tag, asserted to happen only for a stopped tag): the link is its chain exit, so
  its payload is never left behind unlinked. A command already with the die scheduler
  runs to its end or is dropped by the scheduler's abort search, and its results are
  dropped for the held tag. So no wait of another command depends on the held tag: die
  credits return with every NAND completion and at every drop, the B2H count at every
  ``EVT_B2H`` in stage 1 (dropped events included), block chains at the release.

  Storage of each protected array (instance paths below ``idn_top``, the behavioural
  array of ``idn_ram_2clk`` in simulation; in a testbench add the path of ``idn_top``,
  e.g. ``idn_tb_top.gen_boot.u_dut.u_top_flat.u_top``). A word is ``{check bits, data}``
  with the data in the low bits; the check bits of a word of ``n`` data bits are
  ``idn_secded_pkg::check_bits(n)`` (``idn_secded_enc``'s ``check_o``):

  * Descriptor buffers: ``u_frontend.u_fetch.u_stage_ram.u_ram.gen_array.mem_q``, 64
    entries (32 boot), entry ``ring * buffer entries + position``; word
    ``{hdr_chk[8:0], seg_chk[9:0], desc_t}``, 531 bits in both configurations; the header
    word is ``desc_t`` bits [127:0], the scatter-list word bits [511:128].
  * Tag-table static fields: ``u_frontend.u_tagtab.u_static_ram.u_ram.gen_array.mem_q``,
    entry = tag; word ``{chk[9:0], fe_static_t}``, 504 bits (485 boot).
  * Tag-table progress: ``u_frontend.u_tagtab.u_prog_ram.u_ram.gen_array.mem_q``, entry =
    tag; word ``{chk[7:0], fe_prog_t}``, 113 bits (86 boot).
  * Its second copy: ``u_frontend.u_tagtab.u_prog_copy_ram.u_ram.gen_array.mem_q``, the
    same layout, written with the same word in the same cycle.
  * Completion-field copy of the static word:
    ``u_frontend.u_tagtab.u_cpl_copy_ram.u_ram.gen_array.mem_q``, entry = tag; word
    ``{chk[5:0], ring[1:0], desc_index[15:0]}``, 24 bits in both configurations (the low
    18 bits of ``fe_static_t``, written with the static word at acceptance).
  * Scheduler-command payloads: ``u_frontend.u_schedq.u_cmd_ram.u_ram.gen_array.mem_q``,
    entry = tag; word ``{chk[7:0], sched_cmd_t}``, 77 bits (``{chk[6:0], sched_cmd_t}``,
    50 bits boot).

  With the ASAP7 macro models in simulation (``IDN_ASAP7_MACROS_SIM``) the arrays over
  4,096 bits are macro tiles instead (``gen_macros``). The late-abort unit's sequence RAM
  and the flops (tag state bits, list links, queues) carry no check bits.

Action queues (``idn_fifo_sync``): B2H jobs 2, encode jobs 2, frame
releases 4, completions 4 entries. Completion status and the retry decision: see
doc/units/recovery.rst.

B2H jobs leave the B2H queue only while fewer than ``idn_cfg_pkg::dma_b2h_jobs`` (16
datacenter, 4 boot) are counted out: from their handshake to the ``EVT_B2H`` of their
response in stage 1. The DMA write engine frees a B2H entry when its response is taken,
before that event, so its count never exceeds this one and a B2H job offered to the
write-job merge always has an entry waiting; it can hold the merge register only for
as long as the engine's AW stage is busy (the host), never while the tag table holds
responses back. Completion writes (``DMA_CPL_WR``) have entries and write IDs of their
own in the engine, so the round-robin merge of B2H and completion jobs always lets a
completion write in (doc/units/dma.rst, "Completion writes and data writes").

Completion writer (``idn_fe_cpl``)
----------------------------------

* Completions of failed descriptors and of finished commands are merged round-robin.
* Entry ``tail`` is written at ``cpl_base + 16 * tail`` by one ``DMA_CPL_WR`` job whose
  data is the ``cpl_t`` with the phase bit of the current pass: 1 after reset, toggled each
  time the tail wraps to 0 (queue size ``1 << cpl_size_log2``).
* An entry is taken only while ``tail + 1 != cpl_head`` (one slot stays empty), so an entry
  firmware has not consumed is never overwritten; at most ``MAX_OUT`` writes wait for
  responses: the DMA write engine's completion job entries (``idn_cfg_pkg::dma_cpl_jobs``,
  ``axi_max_writes / 2``, at least two: 8 datacenter, 2 boot), so a completion write is
  always taken by the engine once its AW stage is free.
* Whole entries: no entry's phase bit is visible before the rest of its 16 bytes. On the
  512-bit bus of datacenter the entry is one beat with its 16 byte strobes; on the 64-bit
  bus of boot the DMA writes bytes 8 to 15 first and the beat with dword 0 (and the phase
  bit) in a burst of its own after the first burst's OKAY response (doc/units/dma.rst,
  "CPL_WR"). An error on the first burst leaves dword 0 unwritten: the old phase stays
  and the write is retried or the ring frozen as below.
* Every entry stays in a copy buffer of ``MAX_OUT`` positions (slot mod ``MAX_OUT``, carried
  in the job's ``slot`` field and returned with the response) until its write response; a
  position is reused only after its response, so responses may come in any order.
* ``status_o.cpl_written`` pulses for each OKAY write response. An error response
  re-issues the write of that slot once from the copy, ahead of new entries. A second
  error freezes the ring: no entry is taken or written again until reset,
  ``cpl_frozen_o`` is set, ``cpl_err_slot_o`` holds the failing slot and
  ``err_set[ERR_CPL_AXI]`` pulses (error interrupt). Firmware's phase-bit reaping stops at
  the failing slot, so it never skips a hole. ``status_o.cpl_tail`` is the next slot to be
  written; entries below it may still be in flight to memory: firmware detects new entries
  by their phase bit.

Status
------

``ring_head`` (see fetch), ``cpl_tail``, ``cpl_written``, ``corrected_bits`` (bits
corrected in a sector result of the previous cycle), ``err_set`` (ERR_DESC_AXI,
ERR_CPL_AXI, ERR_CTRL_ECC, ERR_CTRL_FATAL), ``idle`` (registered: no tag busy, nothing
fetched or staged, no action or completion queued or waiting for its write response),
``fatal`` (registered: a record was lost; set until reset).

Latency and throughput
----------------------

* Descriptor response to staged: 2 cycles; staged to decision: 4 cycles; decision to
  ``EVT_INIT`` in stage 0: 2 cycles; to ``sched_cmd_valid_o``: 5 more cycles (stage 1,
  registered push in the block-order unit, per-die list, RAM read, register slice).
* Tag table: one event per cycle from any source. Two sector results in consecutive
  cycles (or two H2B responses) take two cycles apart when the B2H (encode) queue is not
  empty. Measured in the throwaway random bench (random DMA and scheduler back-pressure):
  11,690 events taken with 21 cycles in which an event waited for queue space
  (datacenter), 3,994 with 41 (boot).
* Completions: one per cycle into the writer.

Interface assumptions on other units
------------------------------------

* ``idn_dma``: a DESC_RD response carries the job's ring and slot; descriptors of a job
  come in order, ``last`` on the final one; an H2B or B2H response carries the job's tag
  and slot.
* Die scheduler and channel sequencer: a read's sector results come with ``mode`` DEC or
  RAW and slot ``{frame, sector}``; a read that ends early (time-out, flush, dropped from a
  queue) reports in its NAND completion the decode jobs issued (``sec_jobs``) and its frame,
  and the front end, not the sequencer, releases a read's frame; a program's frame is
  released by the sequencer after its data transfer (or when it ends the operation).

What is not built, and known weak points
----------------------------------------

* Timing is not closed or measured. A Yosys ``abc`` depth estimate (two-input gates) puts
  the longest register-to-register paths in the 48-bit address adders of the fetch and
  completion units (about 59 levels in that generic mapping); the tag-table update path
  (forwarding multiplexer, ``idn_fe_flow``, ``idn_recovery``, queue and busy-bit write) is
  the deepest random logic. If it fails at 400 MHz the next step is a third stage with a
  same-tag stall.
* The tag table's static and progress decoders sit in stage 1, in front of
  ``idn_fe_flow``: the update path starts with the static word's syndrome (an XOR tree of
  about 250 inputs, a 9-bit compare per data bit, one XOR; 504-bit words datacenter) or
  the progress word's (113 bits), so it is longer than before by that depth. The
  decoder (``idn_secded_dec``) takes the word's parity from one XOR tree of the stored
  bits, beside the syndrome trees rather than behind them, so the correction and the
  uncorrectable flag (the second-copy select of the progress) are each about one
  syndrome tree, a compare and a gate deep. The alternative, a decode register between
  the RAM and the flow, would add a pipeline stage with a third forwarding level and a
  room count for two events ahead; it is not built.
* The control unit is one descriptor at a time (one every four cycles).
* Programs take frames one program at a time: a program waiting for a free frame or for
  room in the program pool holds up the programs of other dies behind it.
* The per-die credits assume the scheduler frees a die-queue entry no later than the
  die's NAND completion reaches the front end.
* A program or erase behind a read of its block waits for the read's completion to be
  queued (its tag release), which comes after the read's sector copies to host memory,
  not at the NAND completion where ``idn_recovery`` decides that no retry follows; a read
  followed by an erase of its block therefore takes the read's copy time more than the
  order needs.
* A second reset of a die posted while the first still waits for older commands of the
  die holds up the control unit, and every ring behind it, until the first is linked
  (see "Die order of resets"). A reset waits behind older programs still fetching their
  host data, so firmware's reset of a die comes after that host traffic.
* The block-order unit's 256 parallel address compares, 256-bit lowest-set-bit search and
  256:1 selects are each between registers, but their timing at 400 MHz is not measured.
* The B2H and encode queues are 2-entry flop FIFOs (about 520 bits per B2H entry).
* Ring and completion pointers reset only with ``rst_ni``; reprogramming a ring while the
  block runs is not handled.
* A lost record (a progress, or a ring and index, uncorrectable in both copies at one
  read: two double-bit errors of one tag between two of its events) fail-stops the block
  (see "Fail-stop on a lost record"): the held tag and the frames its command held come
  back only with reset, and programs of a die whose frame credit the lost command held
  may wait for it until then. A reset is the only way out. No committed test of this tree
  loses a record (the fail-stop test is written beside this change); the paths were run
  in throwaway probes only (see "What was run").
* An uncorrectable static word is not rewritten; its later events read it uncorrectable
  again (they no longer report it).
* A corrected static word whose scrub meets an acceptance is not written back; it is
  corrected and counted again at its command's next event.
* Late aborts: a tag whose last completion is 2^32 or more completions old can alias
  into the window and an abort of it be answered late; an abort whose command's
  completion is queued but not yet written is late, and that completion's ``abort_late``
  bit is not set by it.
* The descriptors of a failed fetch before the failing one are delivered (they may have
  left before the failure came); only the failing one and the rest of its job are dropped
  and counted.
* After the completion ring freezes, commands keep their tags until the block is reset.
* No check that a ring's tail moves only forward; posted counts come from ``tail - head``.

What was run
------------

Run during design (not committed): ``verilator --lint-only -Wall`` with
``lint/verilator.vlt`` (no other waiver), ``slang`` with ``-Werror``, and Yosys
``read_slang``, ``proc``, ``check -assert`` on wrapper tops of both configurations: clean.
``verible-verilog-format --verify``: clean. Throwaway Verilator simulations with
assertions on: a directed bench (boot) with 21 descriptors covering a clean read, a read
retried then good, a program, erase FAIL, reset, bad opcode, all-erased read, B2H DECERR,
bad t, bad scatter list, abort of a queued read, partial-program mask, raw read, CRC error
after a retry, H2B SLVERR in a program, read time-out, a second completion pass (phase 0),
abort mid data-out, tag busy and SLVERR on the copy of a retried sector; and a random
bench (600 commands, reads with random sector results and retry limits, programs,
erases, random back-pressure) in both configurations, 5 seeds boot and 3 seeds
datacenter, checking every completion status and retry count, phase bits, B2H offsets
and frame releases against the bench's own model, also from random initial state
(``--x-initial unique``, 3 seeds boot, 2 datacenter). Not run: any bench with the real DMA,
scheduler, sequencer or codec; throughput measurement; reset under traffic.
These benches are not the committed tests; the committed tests come from doc/.

The fault-containment changes (statuses of doc/recovery.rst, late aborts, read frames of
ended reads, per-die scheduler-command lists, program issue unit, completion-write retry
and freeze, failed-descriptor reports) were run in the committed top-level tests of the
boot configuration (``make test-top-boot``, seeds 1 and 2) and linted (``make lint``) and
elaborated (``make elab-boot``); no bench of the front end's own was run for them, and
the completion-write retry that succeeds on its second try, the freeze with writes of
later slots in flight, and a read ended early with decode jobs outstanding are not
reached by any committed test.

Aborts before fetch, the pending-bit abort queue, the B2H limit, the room by event kind
and the mapping of SEC_PAIR_ERR and NST_OFFLINE: ``make lint``, ``make elab-boot-top``,
the tag-table proof and its bench with the pending bits (``make formal-idn_fe_tagtab
formal-sim-idn_fe_tagtab``: t4, t16 and cover pass; the t16 proof took 198 to 221 s and
once ran into its 900 s limit on the loaded machine), ``make test-top-boot`` (71 of 72, the
known failure cache_program the other) and the datacenter runs listed in
doc/units/dma.rst. Throwaway probes (boot, not committed, seeds 1 to 4): an abort written
right after the doorbell completed ST_ABORTED with no die read (SUCCESS with a die read
before the change); an abort, and a second one, of a tag before its descriptor was posted
completed that descriptor ST_ABORTED with no die read, and the tag's next read completed
SUCCESS. The fault kind abort_queued at 200 rounds (boot, seed 1): no error (three reads
completed without abort_late on the tree before). Not run: a top-level test of
``abort_miss_o`` (not yet counted by the register file at this tree), of ST_PAIR_ERROR
and ST_DIE_OFFLINE (no unit produces SEC_PAIR_ERR or NST_OFFLINE at this tree), and of an
abort in the cycle of its tag's acceptance (the proof covers the tag table's side).

Why the weights act at the hand-over and not at the fetch: a fetch that followed the
weights exactly (an issue never larger than the ring's allowance left, a quantum scaled
so the heaviest ring fills a job, the turn passed only when a job could issue) was built
and measured: ``wrr_share_error_percent`` 0.00 in both configurations, but
``read_2plane_cache_bytes_per_cycle`` fell from 27.39 to 25.14 (``make
top-datacenter-fig_read_2plane``, seed 1): holding a ring's fetch for its turn starves its
buffer. A fetch by weights that lets a job overdraw the allowance keeps the buffers full
but gives shares that follow the job size over a few turns (25.00 %). So the fetch only
keeps the buffers topped up and the round-robin at the buffers' output, one descriptor
at a time, sets the shares.

Program parking by tag, the completion writer sized by ``axi_max_writes`` and the
NST_BUF_ECC status were linted
(``make lint``: Verilator ``-Wall``, slang, Verible), elaborated (``make elab``: 8 of 8
parts, no problem found), the tag table proved again with its new read slot tied off by
its port defaults (``make formal-idn_fe_tagtab``: t4, t16 and cover pass; ``make
formal-sim-idn_fe_tagtab`` passes), and run in the committed top-level tests of this
tree (``make test``, seed 1 and the random seeds, builds without line coverage,
assertions on): every test passes except the known failures ``cache_program`` (both
configurations); ``hol`` passes in both. Not run: a bench of the front end's own.

Block order from acceptance and the refusal of XOR fields were linted (``make
lint-verilator-boot lint-slang-boot lint-verilator-datacenter lint-slang-datacenter
lint-format``: clean) and elaborated (``make elab-boot-top elab-datacenter-top``: no
problem found), and run with assertions on, builds without line coverage: ``make
test-top-boot`` (seed 1 and the random seeds): 71 of 72 pass, the failure the listed
``cache_program``; datacenter ``smoke``, ``random`` (seed 1 and seeds 7, 13, 20, 25, 33),
``hol``, ``cache_read``, ``fig_read_2plane``, ``fig_program_2plane`` and ``fig_random_4k``
(seed 1): all pass. Figures on the same tree without and with block order (datacenter,
seed 1): ``read_2plane_cache_bytes_per_cycle`` 27.39 and 27.38,
``program_2plane_bytes_per_cycle``
24.68 and 24.67, ``random_4k_dq_busy_percent`` 80.85 and 80.52 (lowest channel; the mean
of the eight channels 81.09 and 80.99), ``axi_writes_outstanding_peak`` 11 and 11,
``axi_reads_outstanding_peak`` 32 and 32; boot prints the same figures with and without it.
The random 4 KiB workload has no block hazard; the difference is the one cycle the
registered push adds between a read's ``EVT_INIT`` and its die's list, inside each die's
loop, which moves the interleaving of the dies' command phases on the bus: a copy of the
tree with the push and release taken unregistered (the list link in the push cycle, as
without the unit) printed 80.85 again (not kept: it adds the unit's select to the flow's
push path, already the front end's deepest). The boot fault campaign's abort and AXI kinds
at 100 rounds each (``make faults-<kind> TOP_FAULTS_PER_KIND=100``; ``abort_burst`` 1,200
aborts): ``abort_in_array``, ``abort_data_out``, ``abort_codec_dma``,
``abort_program_late``, ``abort_erase_late``, ``abort_burst``, ``axi_data_read_slverr``
clean; ``abort_queued`` reports one read completed without ``abort_late`` after an abort
that arrived nine cycles before the read was accepted (answered as a miss, see the weak
points above), as the tree without the unit does twice in its 100 rounds. Throwaway
benches (not committed) showed the defect and its absence: a program followed in one
doorbell by a read of the same page and by an erase of the same block (three rounds on
two dies) failed 12 of 12 checks without the unit and passed in both configurations with
it; random programs, reads and erases of two plane pairs of blocks on two dies (400
commands, one ring) gave 60 and 55 errors on two seeds without it and none on three seeds
with it (boot); descriptors with non-zero XOR fields (a read, a program, an erase, a reset)
completed ``ST_XOR_ERROR`` with ``xor_info`` 2 and a read after them ran (boot). Not run:
the datacenter tests outside this list, the fault campaign at length, a formal proof or a
bench of ``idn_fe_order`` of its own; no committed test reaches a held command that is
spliced out (a program stopped before its push while younger commands wait behind it).

The release of programs and erases at the final completion of older reads of their block
(and the reset assertions) were linted (``make lint-verilator-boot lint-slang-boot
lint-verilator-datacenter lint-slang-datacenter lint-format``: clean) and elaborated
(``make elab-boot-top``: no problem found; ``elab-datacenter-top`` not run), and run with
assertions on, builds without line coverage: ``make test-top-boot`` (seed 1 and the
random seeds): 71 of 72 pass, the failure the listed ``cache_program``; datacenter
``smoke``, ``random`` (seed 1 and seeds 7, 13, 20, 25, 33), ``cache_read``,
``fig_read_2plane`` and ``fig_random_4k`` (seed 1): all pass, with
``read_2plane_cache_bytes_per_cycle`` 27.38, ``random_4k_dq_busy_percent`` 80.52 and
``axi_writes_outstanding_peak`` 11, the figures of the tree before the change (above).
Not run in datacenter: ``hol``, ``fig_program_2plane`` and the other tests. The boot fault
campaign at 100 rounds per kind (``make faults-<kind> TOP_FAULTS_PER_KIND=100``):
``retry_corrected``, ``retry_exhausted``, ``slverr_during_retry`` and ``abort_in_array``
clean; ``abort_queued`` reports one read completed without ``abort_late`` after a late
abort, and the tree before the change reports the same read at the same cycle (seed 1);
``abort_data_out``, ``abort_codec_dma``, ``abort_erase_late``, ``die_stuck_busy``,
``axi_data_read_slverr``, ``axi_data_write_slverr`` and ``reset_traffic``: clean.
A throwaway probe (not committed; the retry test's body replaced, boot) posts in one
doorbell a read with ``t + 1`` bit errors in one sector on its first attempt only
(``retry_max`` 2) and an erase of its block, and on a second die two reads of the block
(the first retried the same way) and an erase of it: on the tree before the change it
fails with six scoreboard errors (the retried sectors of both dies come back erased: the
erase ran between the read's first attempt and its retry); on this tree it passes with no
assertion. The same probe on a copy with a planted bug (a program or erase released
behind a linked read, at insert and at the read's link) stops on the assertion that a
program or erase is released only as the head of its chain, and with that assertion
taken out on the reference assertion that no program or erase is linked while an older
read of its block is unreleased. No committed test posts a
retried read and a younger program or erase of its block; a test of it is not written
here.

Late aborts, the command-memory check bits, the dropped-descriptor count and the AXI
time-out statuses were linted (``make lint-verilator-boot lint-slang-boot
lint-verilator-datacenter lint-slang-datacenter lint-format``: clean) and elaborated
(``make elab-boot-top``: no problem found; ``elab-datacenter-top`` not run), the tag table
proved again (``make formal-idn_fe_tagtab``: t4, t16 and cover pass, t16 in 233 s;
``make formal-sim-idn_fe_tagtab`` passes; the proof wrapper only connects the new
outputs, and the tag-table proof does not corrupt stored words), and run with assertions
on, builds without line coverage: ``make test-top-boot`` (seed 1 and the random seeds):
81 of 82 pass, the failure the listed ``cache_program``; datacenter ``smoke``, ``abort``,
``random``, ``order_same_block`` and ``fig_read_2plane`` (seed 1): all pass, with
``read_2plane_cache_bytes_per_cycle`` 26.57 (26.15 from first post to last completion)
and ``axi_writes_outstanding_peak`` 11, the figures of the tree before the change. The
datacenter runs used a build of the first of these changes, before the static-word
scrub and the separate command-memory stop output; ``smoke`` passed again on a build with
them (before the abort outputs were registered); the boot runs used the final tree.
No committed test corrupts a stored word, times out an AXI transfer (the DMA's time-out
is being built beside this change) or sends a late abort.

A throwaway probe (not committed; boot, ``random``, seed 1) flipped stored bits of one
array at a time, one cycle after every fifth write of a row (one bit) or every twentieth
(two bits), through the storage variables above. One bit: the test passed in each of the
four arrays; ``ctrl_ecc_fix_o`` pulsed 31 times for 31 flips of descriptor words, 30 for
30 payload flips, 202 for 242 progress flips (the others were overwritten by the next
event's write or bypassed by forwarding before a read), and 39 for 39 static flips
(217 for 31 on a build before the static-word scrub, when every event of the command
counted the same error again). Two bits (the final tree and the build before the scrub
alike): commands completed ``ST_CTRL_ECC`` (3 of 159 with descriptor words, 7
of 151 with payloads, 5 of 120 with static words), every posted descriptor completed, and
no assertion fired; the test failed on those statuses and on their effects on later reads
(a page whose program ended ``ST_CTRL_ECC`` read erased), and with static words also on a
completion whose ring and index came from the corrupted word (the test then waited for the
original descriptor until its watchdog). With progress words, 16 of 72 posted commands
never completed: a corrupted count keeps its tag busy, and with 16 tags the block stopped
taking commands (see the weak points).

``make synth-unit-frontend`` (datacenter, through the machine's build slots, on the tree
with the scrub, before the abort outputs were registered): 191,107 cells, 34,170 um^2
(167,912 cells and 30,451 um^2 before this change, doc/synthesis.rst); WC setup -52.3 ps
on ``regs_i`` (``REG_CPL_HEAD``) through the late check's subtract and compare, the tag
table's abort decision and ``abort_miss_o`` to the output port, so the target failed;
WC register to register +213.3 ps (the static RAM macro of the tag table through the
static decode and ``idn_fe_flow`` into the list unit's registered push; +510.2 ps
before the change); BC hold -18.1 ps into a register-file macro of the list unit before
the clock tree (the kind the flow's hold repair fixes). After that run the late check
takes the ring occupancy and the count registered, and ``abort_miss_o`` and
``abort_late_o`` are registered (one cycle later than before): linted and run in
``make test-top-boot`` as above, not synthesized again. Not run: the datacenter tests
outside the list above, the boot fault campaign at length, and a probe of the late-abort
window or of a cut fetch.

The fail-stop on a lost record, the static word reported once, the die order of resets and
the decoder's parity tree were linted (``make lint-verilator-boot lint-slang-boot
lint-verilator-datacenter lint-slang-datacenter lint-format``: clean), the decoder proved
equal to the one before it at 18, 78, 105 and 494 data bits (a throwaway Yosys ``sat``
miter, not committed; a planted difference failed it) and ``make formal-idn_secded``
passed. The tag-table proof and its bench were adapted to the held tag (a lost record's
release keeps its tag busy; the proof's progress RAM starts arbitrary, so its first read
of a row can be lost): ``make formal-sim-idn_fe_tagtab`` passes; ``make
formal-idn_fe_tagtab`` ran into its 900 s limit on the loaded machine with no
counterexample (t4: 7 of its 8 proof outputs proved, one open; t16: 5 of 8;
cover passes). Boot, builds without line coverage, assertions on, seed 1 unless named:
``ctrl_ecc``, ``ctrl_ecc_copies``, ``smoke``, ``random`` (and seeds 7, 13, 20, 25, 33),
``abort``, ``abort_before_fetch``, ``late_abort``, ``order_same_block``,
``order_chain_collide``, ``order_insert_event``, ``cpl_whole``, ``cpl_wr_deadlock``,
``reset_traffic``, ``reset_lun``, ``prog_buf_ecc``, ``faults_buf_flip_single``,
``faults_buf_flip_double`` pass on the final tree; ``random_full`` (seed 1) and
``faults_reset_traffic`` passed on the tree before the decoder change. Throwaway probes
(boot, not committed): both progress copies of a read, both of a program, and the static
word's completion fields with their copy, each flipped two bits after the command's first
write: the command completed ``ST_CTRL_ECC``, ``STATUS.fatal`` read 1,
``ERR_CTRL_FATAL`` was set, the reads of two other dies posted before completed exact, a
read posted afterwards was not taken in 100,000 cycles, and no assertion fired. A program
with slow host data (AXI latency 1,500 to 2,500 host cycles), a reset, a read and a
program of the same die posted in one doorbell, three rounds: the die model ran the
program, then the reset, then the read and the second program, in every round. No
committed test reaches a lost record, a reset held behind an older command or a second
reset of a die waiting in the control unit. The same probe on the tree before the die
order of resets: the die ran the reset first in every round, then the read, then both
programs (the probe reports the reset completing before the older program). ``make synth-unit-frontend`` (datacenter) was started on the tree before the
change and stopped after 55 minutes of the loaded machine inside its ``abc`` run of the
block-order unit; on the final tree neither the datacenter synthesis nor a datacenter
Verilator build ran (no build slot of the machine came free in the 45 minutes they
waited), so no datacenter test was run on this change. The same
flow in the boot configuration (``IDN_CFG=boot``, not a make target) on the final tree:
93,168 cells, 15,216 um^2, WC setup +184.9 ps (``regs_i`` into the late-abort unit's
sequence count), WC register to register +365.2 ps (the static RAM macro through the
decoder and ``idn_fe_flow`` into the completion queue's write pointer), BC hold +0.2 ps.
