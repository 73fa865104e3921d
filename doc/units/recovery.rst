Recovery engine
===============

``idn_recovery`` (``rtl/recovery``) holds the recovery decisions of the block. It is
combinational logic inside stage 1 of the front end's tag table (doc/units/frontend.rst):
``idn_fe_flow`` gives it the command's static fields, its progress after the current event
and its abort bit, and uses its outputs in the same cycle. The actions themselves (queued
scheduler commands, frame releases, completions) are issued by ``idn_fe_flow``; the NAND
side of a retry (the feature writes from the read-retry table) and of a time-out (the die
reset) belongs to the channel sequencer.

Ports
-----

============================ ===== ===================================================
port                         dir   meaning
============================ ===== ===================================================
clk_i, rst_ni                in    for the assertions only
regs_i                       in    idn_regs_t (``retry_feat_valid``)
decide_i                     in    the caller uses the decision this cycle (assertions)
abort_i                      in    the command's abort bit
stat_i                       in    fe_static_t: operation, raw, mask, retry_max
prog_i                       in    fe_prog_t after the current event
stop_o                       out   no further data job may start
retry_o                      out   retry the read
retry_idx_o                  out   retry table entry for the scheduler: retries + 1
retry_mask_o                 out   sectors to read again: the failed mask
status_o                     out   completion status when no retry
============================ ===== ===================================================

Parameters: ``CFG``, ``fe_static_t``, ``fe_prog_t`` (checked at elaboration).

Decisions
---------

Stop
  ``stop_o = abort || AXI error``. An AXI error is a SLVERR or DECERR response to any H2B
  or B2H job of the command. While stopped, the front end starts no B2H, H2B or encode job
  for the command; the command completes when its outstanding jobs, sector results and
  NAND completion have drained.

Read retry
  Asked once per read whose NAND completion, sector results and copies have all drained.
  ``retry_o`` is set when all hold: ECC read (not raw), not stopped, NAND status NST_OK,
  at least one failed sector (UNCORR or CRC_ERR), ``regs_i.retry_feat_valid``, and
  ``retries < retry_max`` of the descriptor. The front end then releases the frame, sends
  a ``sched_cmd_t`` for the failed sectors only with ``retry_idx = retries + 1`` (entries 1
  to 15 of the 16-entry table), counts the retry and clears the failed mask and flags. The
  erased mask and the corrected-bit counts carry over. Sectors that succeed on a retry are
  copied to their own scatter offsets (rank in the descriptor's mask).

Completion status (first match)
  =================== =====================================================================
  ST_AXI_ERROR        an AXI error on a data job of the command (also during a retry)
  ST_ABORTED          aborted by tag, or NST_ABORTED (dropped from a scheduler queue)
  ST_TIMEOUT          NST_TIMEOUT: the die did not become ready in time; the sequencer has
                      reset it
  ST_PROGRAM_FAIL     program with NST_FAIL
  ST_ERASE_FAIL       erase or reset with NST_FAIL
  ST_UNCORRECTABLE    read: a sector of the last attempt failed decoding
  ST_CRC_ERROR        read: a sector of the last attempt failed its CRC, none uncorrectable
  ST_ERASED           read: every selected sector read as erased
  ST_SUCCESS          otherwise
  =================== =====================================================================

  (The abort check comes before the NAND status, so an aborted command reports
  ST_ABORTED even when its NAND operation timed out.) A read's NST_FAIL has no code of its
  own; the sector results decide.

Latency: zero (combinational). Size: a few comparators and a priority encoder.

Corner cases
------------

* SLVERR during a retry: the copy of a retried sector fails, the command stops, waits for
  the retry's remaining results and its NAND completion, releases the frame and completes
  ST_AXI_ERROR with the retries counted so far.
* Abort mid data-out: the read completes at the sequencer; the remaining sector results
  arrive, none is copied, the frame is released, ST_ABORTED.
* Time-out: a read that times out returns no sector results; it completes ST_TIMEOUT at
  once (after any copies in flight) and is not retried.
* A failed sector that reads as erased on a retry counts as erased.

What is not built
-----------------

* No retry of programs or erases, and no retry of raw reads.
* No per-command choice of the retry entries beyond ``retry_max`` (entries are used in
  order 1, 2, ...).
* The channel reset after a time-out and the retry feature writes are the sequencer's;
  this unit only maps the outcome to a status.

What was run
------------

Linted with the front end (Verilator ``-Wall``, slang, Yosys ``check``, both
configurations) and exercised through the front end's throwaway benches (retry then
success, CRC error after a retry, time-out, abort, AXI errors; random sector results with
``retry_max`` 0 to 2 checked against the bench's own retry model). No bench of its own.
