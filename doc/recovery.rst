Faults and recovery
===================

This chapter specifies every fault that Idaho-NFC can see, what the block does about it,
what the completion of each affected command says, and which resources (tags, frames,
scheduler and sequencer slots, AXI IDs, credits) are returned. It is the reference for the
fault tests; the units' own documents describe how each part is built (doc/units/
frontend.rst, recovery.rst, chan_seq.rst, phy_adapter.rst, die_sched.rst, dma.rst). The
section "What is built" at the end says which parts of this chapter the RTL implements
today.

Principles
----------

* One completion per accepted command, on every path: never none and never two. A
  descriptor that fails validation completes at once and reaches no other unit
  (doc/interfaces.rst, "Descriptor and completion").
* The completion status says what happened on the flash. ``ST_ABORTED`` is reported only
  for a command that never reached its die or that the die did not execute (dropped from a
  queue before the sequencer issued its first command cycle). A command the die executed
  reports its NAND result; if an abort was asked for it, ``cpl_t.abort_late`` is set.
* Every resource is returned exactly once, by the unit that holds it when the command
  ends: a frame by its owner (below), a tag when its completion is queued, a die-queue
  entry when the operation leaves the queue, a sequencer slot when its done leaves, an AXI
  ID with its last response.
* Every wait is bounded. A die that stays busy past its time-out costs only its own
  operations: it is reset alone, under its own CE, and the channel's other dies keep
  working. A fault of the bus itself (a status byte, data bytes or a transmit credit that
  does not come) costs its channel one channel reset (bounded by the time-out registers)
  and ends only the operations of that channel; the other channels keep running. A die
  that does not come back from its recovery reset is taken offline, so it costs no further
  time-outs.
* The error interrupt is raised for every fault that firmware must act on outside the
  completion of one command: a channel reset, a die taken offline, a descriptor that
  could not be read, a completion that could not be written, a double-bit buffer error, a
  doorbell error, a codec pairing error, a PHY adapter flush in which a wait expired
  (``REG_ERR_CAUSE``, doc/registers.rst).

Frame ownership
---------------

A frame (one page of buffer slots) has exactly one owner at any time, and only the owner
releases it.

================ =========================================================================
operation        owner
================ =========================================================================
read             the sequencer allocates the frame after tR; from the allocation on the
                 frame belongs to the command and the front end releases it, once, when the
                 NAND completion has arrived and every sector job issued for the attempt
                 has come back from the codec and every host copy (B2H) has its response,
                 whatever the NAND status. The sequencer never releases a read frame.
program          the front end allocates the frame before the host copy; it releases it if
                 the program ends before the die scheduler accepted it (stopped, or dropped
                 from the scheduler with ``NST_ABORTED``). Once the sequencer has taken
                 the operation, the sequencer releases the frame after the data transfer
                 or, if the operation ends before the transfer finished (time-out, flush),
                 when it ends the operation. It never releases it twice.
erase, reset     no frame.
================ =========================================================================

For a read that ends early (time-out, flush), the NAND completion carries the number of
decode jobs the PHY adapter issued for the tag in this attempt (``nand_done_t.sec_jobs``)
and the frame the sequencer allocated (``nand_done_t.frame_valid``, ``nand_done_t.frame``;
for a two-plane read each plane's done carries its own frame). The front end then waits
for exactly ``sec_jobs`` sector results before it releases the frame, so no frame is
released while the codec's correction unit may still write it. A read that completes with
``NST_OK`` returns one result per selected sector, as before.

Completion fields
-----------------

``cpl_t`` (doc/interfaces.rst and ``idn_enc_pkg``): ``status``, ``retries``,
``abort_late``, ``plane_fail``, ``failed_mask``, ``erased_mask``, corrected-bit counts,
ring and descriptor index.

``retries`` counts the read retries whose array read reached the die: a retry counts once
the NAND completion of its attempt has ``nand_done_t.read_sent`` (doc/interfaces.rst,
"Fault, recovery and scheduling fields"), whatever ended the attempt afterwards (its data
out, a time-out of its array read, a channel reset, a fault). A retry whose attempt ended
before its read command was sent is not counted: a time-out of its feature write, a
channel reset before its read, a drop by an abort (``NST_ABORTED``), an offline die
(``NST_OFFLINE``). A re-issue after a channel reset reads at the same retry step and adds
no retry; a retry cut before its read and then re-issued counts once, when the re-issue's
read reaches the die.

Status of a command, first match wins:

==================== ====================================================================
status               condition
==================== ====================================================================
ST_AXI_ERROR         SLVERR or DECERR on a host copy of the command (H2B of a program,
                     B2H of a read, also during a retry)
ST_ABORTED           aborted before the die executed it: an abort held for its tag before
                     its descriptor was accepted, stopped in the front end before the die
                     scheduler accepted it, or dropped from a die queue (``NST_ABORTED``)
                     on its first attempt (a read whose retry is dropped: "Abort by tag")
ST_DIE_OFFLINE       ``NST_OFFLINE``: the die is offline, the operation was not sent to it;
                     not retried
ST_RESET_FAIL        a reset command whose die did not become ready (``NST_RST_FAIL``,
                     ``NST_FAIL`` or ``NST_TIMEOUT`` on a reset)
ST_TIMEOUT           ``NST_TIMEOUT``: this command's die stayed busy past its time-out and
                     was reset alone, or the die met a fault of the bus and the channel was
                     reset (every operation of that die in progress, the other operation
                     of a cache sequence included); not re-issued, not retried
ST_CHAN_RESET        ``NST_FLUSHED``: another die's operation met a fault of the channel's
                     bus and the channel reset ended this operation (for a read: cut more
                     often than ``reissue_max``; a read whose sector the codec answered
                     during the channel's flush counts as cut, below)
ST_PROGRAM_FAIL      program with ``NST_FAIL`` (``plane_fail`` says which planes)
ST_ERASE_FAIL        erase with ``NST_FAIL`` (``plane_fail`` says which planes)
ST_BUF_ECC           program: ``NST_BUF_ECC`` (data-in met it; not confirmed)
ST_PAIR_ERROR        read: a sector's result was ``SEC_PAIR_ERR`` for a pairing mismatch
                     outside a flush (its codec records did not pair with its job): that
                     sector was neither corrected nor delivered to host memory; not
                     retried
ST_BUF_ECC           read: a sector of the last attempt hit a double-bit buffer error
ST_UNCORRECTABLE     read: a sector of the last attempt failed decoding
ST_CRC_ERROR         read: a sector of the last attempt failed its CRC, none uncorrectable
ST_ERASED            read: every selected sector read as erased
ST_SUCCESS           otherwise
==================== ====================================================================

``abort_late`` is set when an abort was asked for the tag and the command was not ended
as ``ST_ABORTED`` (the die had taken it). ``plane_fail`` is copied from
``nand_done_t.plane_fail`` of the command's NAND completion (bit 0 for a one-plane
operation that failed; for a two-plane operation each tag of the pair gets the pair's
bits).

What a flushed operation becomes
--------------------------------

A channel reset (a fault of the channel's bus) ends every operation of the channel that
the sequencer holds with ``NST_FLUSHED``, other than those of the die named in the fault
and of any die whose own busy wait had already expired, which end ``NST_TIMEOUT`` ("Channel
reset" below); an operation already
past its array phase (data out, frame release, completions) finishes as it would, and its
die's FFh follows (doc/units/chan_seq.rst). A die time-out resets
that die alone and flushes nothing. A read that ends ``NST_FLUSHED`` is issued again by
the front end, for its selected sectors not yet delivered to host memory (nor read
erased), up to ``regs.reissue_max`` times (``REG_RECOV_CTRL[3:0]``), each re-issue
pulsing ``idn_regfile.reissue_i[c]`` (``REG_STAT_REISSUE``); it keeps its tag and its place
in its block's order, runs at the retry step of the cut attempt and counts no retry, and
the sectors already delivered are neither read nor copied again. A read cut more often
completes ``ST_CHAN_RESET``, as does every program or erase cut by a channel reset: a
program or erase may have been partly executed by the die (the reset may have cut it
short), so firmware treats the block as suspect. For a read that completes
``ST_CHAN_RESET``, sector data that had already reached the host is not defined: the
completion's masks describe the attempts up to the last flush only. Operations still in
the die scheduler's queues are not touched by a
channel reset; they are dispatched after it, in order.

Flush results. A decode sector of a read attempt that a channel reset cut is never that
read's result: whatever the codec answers for it counts as not delivered, and the re-issue
reads it again. An attempt counts as cut when its NAND completion is ``NST_FLUSHED``, or
when the codec answered one of its sectors during the channel's flush (the sector's job
was still in the PHY adapter when the flush came, its drain into the codec having
expired, while the die finished the read with ``NST_OK`` or ``NST_FAIL``). The codec
answers such a job ``SEC_PAIR_ERR`` with ``corrected`` = ``PAIR_FLUSHED``
(``idn_enc_pkg``), raises no ``ERR_CODEC_PAIR`` for it, and the front end records it in
the command's progress (``fe_prog_t.flush_cut``) instead of a pairing error; a flushed
sector's slot is never copied to the host. ``idn_recovery`` then decides as for
``NST_FLUSHED``: a re-issue of the sectors not yet delivered while ``reissues <
reissue_max``, else ``ST_CHAN_RESET``; never a retry and never ``ST_PAIR_ERROR``.
``ST_PAIR_ERROR`` and ``ERR_CODEC_PAIR`` are left to a pairing mismatch outside a flush
(``corrected`` = ``PAIR_MISMATCH``). A sector result that came in before a cut, decoded
from a whole codeword (a job the codec took before its channel's flush request), is
delivered as usual and not read again. A read whose own die timed out keeps
``ST_TIMEOUT``; an abort or an AXI error ends the command as before.

Faults and actions
------------------

Die busy too long (R/B low or status not ready past the time-out)
  Time-outs: ``timeout_read`` (tR), ``timeout_prog`` (tPROG), ``timeout_erase`` (tBERS),
  ``timeout_misc`` (reset, set features, suspend, per-plane status). The sequencer resets
  that die alone: once the bus is free (between other dies' bus phases, like any command
  phase), FFh under the die's own CE, ``t_rst``, then a ready poll bounded by
  ``timeout_misc``; the channel's other dies keep working (their programs, erases and
  reads are not flushed, and they get no FFh). With ``regs.reset_lun``
  (``REG_RECOV_CTRL[8]``) that reset is RESET LUN (``OPC_RESET_LUN``, FAh, and the three
  row-address cycles of the operation) instead of FFh; the channel reset and the reset of
  ``REG_DIE_ONLINE`` stay FFh. After every recovery reset that ends ready, with
  ``retry_feat_valid``, the sequencer writes ``retry_default`` to the die's read-retry
  feature before the dones leave and the die takes its next operation; a time-out of that
  write takes the die offline like a failed reset. Then it ends the operation with
  ``NST_TIMEOUT`` (a preempting read in progress and a suspended program or erase under it,
  or a cache sequence's predecessor, end with it). Completion: ``ST_TIMEOUT``; a read that
  times out is not retried. Frames: a read timed out before data out has no frame; a
  program's frame is released by the sequencer (the data transfer had finished, so it was
  already released). A status byte of the timed-out poll that comes later is dropped (the
  adapter returns status bytes in order, before the FFh). Reporting: the completion alone;
  a die reset is not a channel reset, so neither ``ERR_CAUSE.CHAN_RESET`` nor
  ``REG_ERR_CHAN`` is set (``chan_rst_o`` does not pulse). If the die is not ready after
  the FFh it is taken offline (below).

R/B disagrees with the status register (R/B stuck high or stuck low)
  Where R/B is wired (``regs.rb_wired`` of the channel, or ``poll_rb``) the sequencer
  trusts R/B only where the status register agrees (doc/interfaces.rst, "R/B
  cross-check"; doc/units/chan_seq.rst, "R/B cross-check"): it reads the status once when
  R/B still shows ready at the first sample of a busy wait (when the first poll is due),
  and once more before a time-out ends a wait on R/B. A busy status while R/B has not
  shown the die busy (R/B stuck high), or a ready status while R/B still shows busy at the
  time-out (R/B stuck low), is an R/B fault: the sequencer pulses ``rb_fault_o[d]``, which
  sets the die's bit of ``REG_RB_FAULT`` (2C8h, write 1 to clear) and ``ERR_RB_FAULT``
  (10) in ``REG_ERR_CAUSE`` and raises the error interrupt. The operation is then waited on
  by status polling and completes with the status it reads: a read with R/B stuck high is
  read only once its status shows ready (``ST_SUCCESS`` with its data, never
  ``ST_UNCORRECTABLE`` for data read during tR), and a die with R/B stuck low that answers
  ready completes with that status instead of ``ST_TIMEOUT`` (no die reset). A die with
  R/B stuck low whose status is still busy at the check times out as in "Die busy too
  long". While the die's bit of ``REG_RB_FAULT`` is set, all its busy waits use status
  polling (and the suspend decision takes the die as busy; the status after the suspend
  decides), so the die costs poll bus time but no wrong result; firmware clears the bit
  once the R/B line is repaired. Resources: none beyond the operation's own, returned as
  for any completion.

No status byte (a status read whose byte does not arrive)
  The PHY adapter's receive wait is bounded by ``timeout_misc`` cycles without a byte
  (``idn_phy_guard``). The sequencer
  ends the operation with ``NST_TIMEOUT`` and resets the channel; the adapter is flushed
  (its queues emptied, its credits resynchronized with the PHY). Completion: ``ST_TIMEOUT``.

Data bytes missing (a die that stops in data out)
  The adapter's wait for the bytes of a ``POP_DOUT`` is bounded by ``timeout_misc`` cycles
  without a byte. The sector in progress issues no decode job, unless its receive stream
  has passed its codeword's last lane word (a stride read stopped in the stride's tail):
  the codec has then closed it, and the adapter reports it (``PEV_DOUT_END`` before
  ``PEV_TIMEOUT``) and issues its job. The sequencer ends the read with
  ``NST_TIMEOUT``, ``sec_jobs`` = decode jobs already issued, and the frame; the front end
  takes those results (they are counted, not copied after the completion status is fixed,
  and may be copied before) and then releases the frame. Completion: ``ST_TIMEOUT``.

Channel reset
  Started by a fault of the bus itself: ``PEV_TIMEOUT`` from the PHY adapter (a status
  byte, data-out bytes or a transmit credit that did not come within ``timeout_misc``).
  The sequencer stops issuing, flushes the adapter, ends the operations of the die named
  in the event with ``NST_TIMEOUT`` (the operation whose wait expired, with the other
  operation of a cache sequence on that die, or a preempting read and the program or erase
  it suspended; doc/units/chan_seq.rst, "Time-outs", names the two points off the bus at
  which the named die's operation ends ``NST_FLUSHED`` instead) and every other operation
  it holds on the channel with ``NST_FLUSHED`` (one ``nand_done_t`` per tag); an
  ``NST_TIMEOUT`` read is not re-issued (``ST_TIMEOUT``). It issues FFh to every die of
  the channel (offline dies excepted), waits ``t_rst`` and polls each die ready (bounded
  by ``timeout_misc``), then resumes. A die whose own busy wait had expired when the flush
  came (its time-out not yet acted on) still ends ``NST_TIMEOUT``: a flush never turns a
  time-out into ``NST_FLUSHED``. The sequencer pulses ``chan_rst_o``; the register file
  sets ``ERR_CHAN_RESET`` in ``REG_ERR_CAUSE`` and bit c of ``REG_ERR_CHAN`` and raises the
  error interrupt. A die that does not become ready after the channel reset is taken
  offline (below); if the bus stays broken, its ready polls fail too and every die of the
  channel goes offline, which ends the channel's further commands at once.

Dies taken offline
  A die whose recovery reset (FFh after its time-out, after a channel reset, or at a
  request to bring it back) is not ready within ``t_rst`` and ``timeout_misc`` is marked
  offline by its sequencer (``idn_chan_seq.die_offline_o``, bit d of ``REG_DIE_OFFLINE``;
  the rising edge sets ``ERR_DIE_OFFLINE`` and raises the error interrupt). The operation
  whose time-out started the reset completes ``ST_TIMEOUT`` as above. Every operation the
  scheduler sends to the die from then on (its queued ones and new ones) ends at once with
  ``NST_OFFLINE`` and no bus cycle: completion ``ST_DIE_OFFLINE``. Resources: each such
  operation takes and returns its sequencer slot and its scheduler queue entry and credit
  like any completed operation (one ``nand_done_t`` per tag); a read has no frame yet
  (``frame_valid`` clear, ``sec_jobs`` zero, so the front end waits for no sector result);
  a program's frames are released by the sequencer, once, before its done leaves, as for a
  program that ran; an erase or reset has none. A channel reset sends the offline die no
  FFh. Firmware brings the die back by writing 1 to bit d of ``REG_DIE_ONLINE``: the
  sequencer, once the die is idle (an operation ending offline finishes first), resets it
  (FFh, ``t_rst``, a ready poll bounded by ``timeout_misc``); ready clears the offline bit
  and the operations that arrive after it run normally; otherwise the die stays offline. A
  write for a die in service is ignored.

Reset command (descriptor opcode RESET)
  FFh, ``t_rst``, then ready polling bounded by ``timeout_misc``. Not ready in time:
  ``NST_RST_FAIL``, completion ``ST_RESET_FAIL`` (never ``ST_ERASE_FAIL``).

Status FAIL after program or erase, per plane
  After a two-plane program or erase the sequencer reads the status of each plane with
  78h and fills ``plane_fail``; a one-plane operation uses the 70h status. Completion:
  ``ST_PROGRAM_FAIL`` or ``ST_ERASE_FAIL`` with ``plane_fail``; the two tags of a merged
  pair each complete with their own status (a tag whose plane passed completes
  ``ST_SUCCESS`` with the pair's ``plane_fail``). No retry; firmware retires the block.

Uncorrectable after retries (read retry)
  A read retries when all of these hold after its attempt drained: ECC read (not raw), not
  stopped, NAND status ``NST_OK``, at least one sector failed (uncorrectable, CRC error or
  double-bit buffer error), ``retry_feat_valid``, and retries used < the descriptor's
  ``retry_max``. Retry ``k`` (1 .. ``retry_max``) uses read-retry table entry
  ``(retry_first + k - 1) mod 16``, where ``retry_first`` is the descriptor's first entry
  (dword 2 bits 23:20), so every one of the 16 entries can be used; the scheduler command
  carries ``retry_idx`` = entry + 1 (0: no retry feature). The sequencer writes the entry's
  feature parameters before the read and ``retry_default`` after it. Only the failed
  sectors are read again, into a new frame; the previous frame is released first. Sectors
  that succeed on a retry are copied to their own scatter offsets; the erased mask and the
  corrected counts carry over; the failed mask and flags are those of the last attempt.
  After the last retry the command completes with the last attempt's status and
  ``retries``.

Double-bit buffer error
  A double-bit error found while a sector is read from the buffer marks the sector
  ``SEC_BUF_ECC`` (decode) and sets ``ERR_BUF_ECC``. The sector is not copied to the host
  and counts as failed, so it is retried like an uncorrectable sector (the flash copy is
  read again). Without a retry the completion is ``ST_BUF_ECC``. A double-bit error found
  on the way to the host (B2H) or to the flash (program data) is reported the same way
  for that command: a B2H copy has already written the word to the host when the error
  is seen, so the DMA reports it on the job's response (``dma_wr_rsp_t.buf_ecc``) and the
  front end marks the sector failed (retried like an uncorrectable sector, completion
  ``ST_BUF_ECC`` without a retry). A program whose data-in met the error is not
  confirmed: the sequencer sends FFh to the die instead of the confirm command (the page is
  not programmed), ends it with ``NST_BUF_ECC``, and the front end completes it with
  ``ST_BUF_ECC``.

AXI SLVERR or DECERR, per kind of transfer
  ============== ==========================================================================
  transfer       action and completion
  ============== ==========================================================================
  descriptor     The descriptor's bytes are not trusted, so its tag is not known. The
  fetch          front end drops it and the descriptors after it in the same fetch job
                 (those wholly before the failing beat are kept and run), writes the ring
                 and index of the first dropped one into ``REG_DESC_ERR`` (one report per
                 failed fetch; the register keeps the last report, doc/interfaces.rst,
                 "Fault, recovery and scheduling fields"), sets ``ERR_DESC_AXI`` and
                 raises the error interrupt. The ring head moves past the dropped ones:
                 firmware re-posts them. No tag, frame or completion is involved.
  H2B (program   The program stops: no further H2B or encode job starts; it waits for
  data read)     its outstanding jobs, releases its frame, never reaches the scheduler,
                 completes ``ST_AXI_ERROR``.
  B2H (read      The read stops copying; it waits for its NAND completion, its sector
  data write)    results and outstanding copies, releases its frame, is not retried,
                 completes ``ST_AXI_ERROR`` with the retries counted so far (also when
                 the error hits a copy of a retry).
  completion     The completion writer keeps a copy of every entry until its write
  write          response. An error response re-issues the write of that slot once;
                 if the retry fails too, the completion ring freezes: no further entry is
                 written, the failing slot is latched in ``REG_CPL_ERR``, ``ERR_CPL_AXI``
                 is set and the error interrupt raised. Entries already in flight after
                 the failing slot may land; firmware's phase-bit reaping stops at the
                 failing slot, so it never sees a hole. The block then stops accepting
                 completions (commands wait with their tags held) until it is reset.
  ============== ==========================================================================

Abort by tag (``REG_ABORT``)
  The front end looks the tag up in its tag table.

  ========================== ==============================================================
  state of the command       what happens, completion
  ========================== ==============================================================
  not yet accepted (not      held: the tag's abort-pending bit is set. The tag's next
  fetched, or not validated) valid descriptor completes ``ST_ABORTED`` at validation (no
                             DMA job, never sent to the die scheduler) and clears the
                             bit; an invalid one completes with its error and leaves the
                             bit set. A second abort while the bit is set, or an abort of
                             a tag at or above ``num_tags``, can be neither applied nor
                             held: the front end pulses ``abort_miss_o``, counted in
                             ``REG_STAT_ABORT_MISS``
  accepted in the cycle of   the new command's abort bit is set at its acceptance: as
  the abort                  "in the front end" below
  in the front end (program  stops: no further H2B or encode; the frame is released; the
  copy or encode, or queued  scheduler command is never sent (a command waiting in the
  for the scheduler)         front end's per-die scheduler-command lists is dropped when
                             it is picked); ``ST_ABORTED``
  queued at a die            the die scheduler removes it and answers ``NST_ABORTED``
                             (backpressured, never lost); a program's frame is released
                             by the front end; ``ST_ABORTED``
  waiting for the bus, die   the sequencer has taken it: the die executes it. The command
  busy, mid data-out, in     runs to its end and reports its NAND result (data of a read
  the codec, during DMA      still copied to the host; a program's or erase's status
                             after its confirm) with ``abort_late = 1``
  between a read's attempts  a retry not yet taken by the sequencer is dropped (not
  (a retry decided, or its   started when the abort is held at the retry decision; removed
  scheduler command in the   from the front end's lists or the die queue, ``NST_ABORTED``,
  front end or queued at a   otherwise). The read completes with the result of the
  die)                       attempts the die executed and ``abort_late = 1`` (after a
                             retry dropped from a list or queue, the sectors it was to
                             read stay failed: ``ST_UNCORRECTABLE``,
                             doc/units/recovery.rst, "Completion status"); the dropped
                             retry is not in ``retries`` ("Completion fields")
  ========================== ==============================================================

  An abort is a request to drop work that has not started on the die; it never cuts a
  die operation short (only a channel reset does). The abort of a tag in flight is held
  in the front end (one pending bit per tag, offered to the die scheduler in round-robin
  order) until the die scheduler's ``abort_ready`` takes it, so any number of aborts may
  be asked for at once; it is withdrawn if the command completes first. An abort that
  arrives after its command's completion was queued finds the tag free and is held for
  the tag's next descriptor: firmware that aborts a tag reuses it only after it has seen
  a ``ST_ABORTED`` completion for it, or knows the abort was applied to nothing else.

Pairing error and die offline
  A sector result ``SEC_PAIR_ERR`` for a mismatch (the codec could not pair the sector's
  receive records with its job outside a flush, doc/interfaces.rst) fails that sector: it
  is not copied to the host and the read completes ``ST_PAIR_ERROR`` (after the NAND
  statuses above, before buffer ECC and the decode results). It is not retried: the fault
  is in the controller's receive path, not in the flash, and a retry through the
  read-retry table would change the die's read levels for nothing; firmware posts the read
  again. ``NST_OFFLINE`` (the die's recovery reset failed and the sequencer took it
  offline) completes any command with ``ST_DIE_OFFLINE``; a read expects no sector result
  (``sec_jobs`` zero) and is not retried; an abort asked for it does not set
  ``abort_late`` (the die took nothing). A program's frame is returned by the sequencer
  that took the operation, as for any program it ends.

Reset under traffic
  ``rst_ni`` or ``hrst_ni`` resets both clock domains: each domain's reset synchronizer is
  asserted by either pin and releases, synchronously to its own clock, only when both are
  released, so no asynchronous FIFO runs with one side in reset. Every tag, frame, queue
  and credit returns to its reset state; nothing in flight completes; the AXI valids drop
  where their handshakes stand and the PHY adapters' transmit credits restart. A pin is
  therefore asserted under traffic only together with the resets of the block's AXI and
  APB interconnect ports and of its PHYs, as doc/integration.rst ("Clocks and resets")
  states. Firmware re-initializes the rings and re-posts.

What is built
-------------

Built in the front end and the recovery engine: the status table above (including
``ST_RESET_FAIL``, ``ST_CHAN_RESET``, ``ST_BUF_ECC``, ``ST_PAIR_ERROR`` and
``ST_DIE_OFFLINE``), ``abort_late``, ``plane_fail`` copied from the NAND completion,
``retry_first``, a read's frame held until the ``sec_jobs`` results of an ended read are
in, per-die scheduler-command lists with credits (a die with a full scheduler queue holds
only its own commands) and the drop of a stopped command when it is picked from them,
block order from acceptance (``idn_fe_order``: a command is linked into its die's list
only after every older accepted read, program or erase of its die and block; resets are
not ordered), aborts of tags not yet accepted held as a pending bit per tag and applied at
validation (``ST_ABORTED``, no DMA, never sent to the die scheduler), the scheduler abort
queue as a pending bit per tag with a round-robin pick, ``abort_miss_o`` only for an abort
that can be neither applied nor held, ``SEC_PAIR_ERR`` completing the read
``ST_PAIR_ERROR`` (not delivered, not retried), ``NST_OFFLINE`` ending a read without
waiting for sector results (``ST_DIE_OFFLINE``), the tag table's completion-queue room
asked only by events that may finish a command (``EVT_INIT`` asks none), data writes
leaving only within the DMA write engine's data entries, programs waiting for a frame
parked so that validation goes on, completion writes retried once and the ring frozen with
the failing slot (``cpl_frozen_o``, ``cpl_err_slot_o``), the ring and index of each
descriptor whose fetch failed (``desc_err_valid_o``, ``desc_err_ring_o``,
``desc_err_index_o``, one pulse per failed fetch with its first failed descriptor; the
register file keeps the last), both-domain reset release and registered interrupt lines.

Built in the DMA write engine: job entries of their own for completion writes and data
writes and write IDs kept for completion bursts (doc/units/dma.rst), and on a bus narrower
than a completion entry the dword-0 beat (phase bit) written in a burst of its own after
the B response of the entry's other beats.

Built in the channel sequencer: ``sec_jobs`` and the frame in the NAND completion,
per-plane 78h status, the per-die reset of a die whose busy wait timed out (FFh under its
own CE, ``t_rst``, a bounded ready poll; no flush, no FFh to the channel's other dies, no
``chan_rst_o``), the channel reset for ``PEV_TIMEOUT`` only, the time-out reported with a
not-ready status byte that comes after the count ran out (so a flush in that cycle does
not turn it into ``NST_FLUSHED``), dies taken offline when a recovery reset fails
(``die_offline_o``, ``NST_OFFLINE`` without a bus cycle, a program's frames released by
the sequencer, no FFh from a channel reset), and ``die_online_i`` resetting an offline
die. A reset command (opcode RESET) that fails ends ``NST_RST_FAIL`` and does not take the
die offline. The R/B cross-check (doc/interfaces.rst, "R/B cross-check"): the status read
at the first sample and before a time-out of a wait on R/B, ``rb_fault_o`` per die into
``REG_RB_FAULT`` and ``ERR_RB_FAULT`` through ``idn_top``, the operation completed by
polling with the status it reads, and polling for every wait of a die while its
``REG_RB_FAULT`` bit is set. The die time-outs count ticks of one prescaler per channel
(256 cycles a tick), rounded up: a time-out ends more than its register's cycles and
fewer than 512 cycles more after its wait began, up to 256 more for each suspend of a
program or erase (doc/units/chan_seq.rst, "Time-outs").

Built in the PHY adapter and the codec: sector numbers on the receive stream and on the
jobs, ``CODEC_DISCARD`` jobs for closed sectors cut by a flush (a time-out stop ends such a
sector with its decode job instead), the pairing check (``SEC_PAIR_ERR``, ``pair_err_o``,
the purge of the channel's stale records), the flush agreed with the codec
(``strm_flush_o`` / ``rx_flush_i`` and ``rx_flush_ack_o``), every wait of the flush
bounded by ``timeout_misc`` with ``flush_timeout_o`` when one expired, the buffer SECDED
reports (``ecc_corr_o``, ``ecc_err_o``, ``SEC_BUF_ECC`` from the codec for a decode or an
encode that read a double-bit error).

Built in the register file and ``idn_top``: ``REG_DESC_ERR``, ``REG_CPL_ERR``,
``REG_STAT_BUF_ECC``, ``REG_DIE_OFFLINE``, ``REG_DIE_ONLINE``, ``REG_STAT_ABORT_MISS`` and
the causes ``ERR_BUF_ECC``, ``ERR_DIE_OFFLINE``, ``ERR_CODEC_PAIR`` and ``ERR_FLUSH``;
``idn_top`` drives every fault input of the register file from its unit (none is tied
off).

Built for reads re-issued, the recovery reset command and suspend decided by status
(doc/interfaces.rst, "Late aborts, command-memory checks, host time-outs, read re-issue
and frame economy"): the re-issue of a read that ends ``NST_FLUSHED`` (idn_recovery's
decision, the delivered-sector mask and re-issue count in the tag table's progress,
``reissue_o`` of the front end to ``idn_regfile.reissue_i``); RESET LUN for the reset after
a die's own time-out with ``reset_lun``; the retry default written after every recovery
reset with ``retry_feat_valid``; a suspend counted as suspended only when the status read
after the suspend's busy shows SR_ARDY low, and an operation that ended in the suspend
latency completed with that status's result and no resume (doc/units/chan_seq.rst, "Busy
wait"). Not built: a re-issued read does not keep the cut attempt's frames (they are
released and the sequencer allocates new ones, as for a retry); a read that timed out is
not re-issued (``ST_TIMEOUT``). These were built from the contract; their directed tests
and the die model's RESET LUN and suspend latency were written separately and were not run
with this change; RESET LUN and an operation ending in the suspend latency ran only against
throwaway die models (doc/units/chan_seq.rst, "Tests run"). After a flush whose drain into the codec
expired, every reported sector still gets its codec response: the adapter's jobs left go
to the codec with the flush request high and are answered ``PAIR_FLUSHED``, also after
the flush when its last step expired (doc/units/phy_adapter.rst, "Flush"). No committed
test lets a drain expire with jobs queued, so the flush answer, ``flush_cut`` and the
re-issue it starts have run in no top-level or codec bench test (doc/units/recovery.rst,
"What was run").
