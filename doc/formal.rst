Formal proofs of the control blocks
===================================

SymbiYosys proves a set of small control blocks against their contract, and every proved
property also runs as concurrent SVA in a Verilator bench under random legal stimulus. The
properties are written from the blocks' headers, ``doc/units/common.rst`` (the common
cells), ``doc/units/bufmgr.rst`` (the free list and the frame credits),
``doc/units/frontend.rst`` (the tag table), ``doc/units/phy_adapter.rst`` (the transmit
credits) and the handshake rules of
``doc/interfaces.rst``, not from the implementation.

Blocks: ``idn_fifo_sync``, ``idn_stream_reg``, ``idn_rr_arb``, ``idn_wrr_arb``,
``idn_credit_cnt`` (``rtl/common``), ``idn_buf_freelist`` (``rtl/bufmgr``, with the
``idn_fifo_sync``, ``idn_stream_arb`` and ``idn_rr_arb`` inside it), ``idn_buf_credit``
(the buffer manager's frame economy: ``idn_buf_credit`` with the free list, connected as in
``idn_bufmgr``, a reduced model of its allocation path), ``idn_buf_bank`` (the
buffer bank arbiter and its read return, ``rtl/bufmgr``, with ``idn_rr_arb``,
``idn_ram_1p`` and the SECDED encoder and decoder), ``idn_secded`` (the buffer words'
SECDED code, ``idn_secded_enc`` and ``idn_secded_dec``, ``rtl/common``, at the boot width)
and ``idn_secded_wide`` (the same code at the datacenter width, in three parts),
``idn_sched_cam`` (the die scheduler's in-flight block CAM, ``rtl/sched``),
``idn_sched_dieq`` (a die queue of the die scheduler, ``rtl/sched``, with its block CAM),
``idn_fe_tagtab`` (the front end's tag table, its allocation and release,
``rtl/frontend``, with ``idn_stream_reg``, ``idn_stream_arb``, ``idn_rr_arb`` and
``idn_ram_2p`` on ``idn_ram_2clk`` inside it) and the transmit credits of ``idn_phy_tx``
(the PHY adapter's transmit side with its ``idn_phy_tx_timing``, ``idn_fifo_sync`` and
``idn_scrambler``, ``rtl/phy``).

Running
-------

``make formal`` runs every task of every ``dv/formal/<block>.sby``, one make target per
block (``formal-<block>``, so ``make -j`` runs them side by side, each printing its wall
time); a task that fails, times out (900 s per task, 2,400 s for the tag table's) or ends
undecided fails the target, and
so does a block without a result. Outputs are under
``build/formal/``: the sby work folder of each task (``<block>_<task>/``, with
counterexample traces as VCD), ``<block>.log``, ``<block>.csv`` (the status of every
property, from ``sby --statusfmt csv``) and ``formal.result`` (one line
``formal-<block>-<task> PASS|FAIL`` per task).

``make formal-sim`` builds each ``dv/formal/tb_<block>.sv`` with Verilator (``--assert``,
``-Wall`` with every warning fatal; waivers with their reasons in ``lint/verilator.vlt`` and
``dv/formal/formal_sim.vlt``), runs it from random initial state on seed 1
(``FORMAL_SEED``) and fails on any assertion or assumption failure, on an ``%Error`` line or
without ``TEST PASSED``. Outputs are under ``build/formal_sim/<block>/``, results in
``build/formal_sim/formal_sim.result``. ``make formal-<block>`` and
``make formal-sim-<block>`` run one block. Both targets are in ``dv/formal/formal.mk``.

Method
------

Each block has a proof wrapper ``dv/formal/<block>_props.sv`` that instantiates the block,
keeps a small reference model of its contract (fill levels, a tracked entry, credit count,
wait and burst counters, the set of allocated frames) and states the properties on the
block's ports against the model. The same wrapper is the top of the proof and of the bench.

* Under ``FORMAL`` (``read_slang -D FORMAL``) the properties are immediate ``assert`` /
  ``assume`` / ``cover`` statements in ``always_comb`` blocks, gated by ``rst_ni``; values
  of the previous cycle come from explicit registers (Yosys ``read_slang`` takes no SVA
  implication or sequence). Otherwise the same properties are concurrent SVA (``|->``,
  ``|=>``, ``##1``, ``$stable``) under ``default disable iff (!rst_ni)``, with the same
  labels; the input rules are ``assume property``, which Verilator checks like an assertion,
  so the benches also check that their stimulus is legal.
* The first cycle of every formal trace is in reset; afterwards ``rst_ni`` is free, so
  reset can come back at any cycle (resets under traffic are included). The asynchronous
  reset is modelled by SymbiYosys' ``async2sync``. Registers without reset start at any
  value.
* Data ordering is checked with a tracked entry: a free input ``track_i`` marks one write;
  the model counts the entries ahead of it and checks the data when it reaches the output.
  As the marked write is any write, the proof covers every entry.
* Bounded liveness is a safety property on a counter: a held request may see at most a
  fixed number of used grants to others before its own.
* Engines: ``abc --keep-going pdr`` (property-directed reachability: an unbounded proof
  that reports each property separately and keeps going after a failure) for all blocks
  except the credit counter and the PHY transmit credits, which are proved by k-induction
  (``smtbmc yices``, induction depth 4), and one task of the block CAM (also k-induction).
  The SECDED code's proof is combinational (abc pdr on a circuit without state). Each
  ``.sby`` file also has a ``cover`` task (``smtbmc yices``, bounded at 2 to 24 cycles)
  with cover statements for the hard situations (a full FIFO read while a write waits, a
  grant at the wait bound, every frame allocated, and so on): all are reached, so the
  assumptions do not rule them out. Every ``prove`` task is an unbounded
  proof; no result below is a bounded check only.

Properties
----------

``idn_fifo_sync`` (tasks: ``DEPTH`` 4, 3, 1 on 2-bit entries, 8 on 4-bit entries)
  Assumed: the write side keeps valid and data until ready (except across a flush).
  Proved: ``count_o`` equals writes minus reads since reset or flush
  (``assert_count_is_fill_level``) and never exceeds ``DEPTH``; ``in_ready_o`` is low
  exactly when full (no overflow, no write into a full FIFO that is read in the same
  cycle); ``out_valid_o`` is high exactly when not empty (no underflow, no fall-through:
  an entry is readable from the cycle after its write); every entry leaves in write order
  with its data (``assert_data_in_order``); a waiting output keeps valid and data. A write
  in the cycle of a flush is discarded with the rest (the contract says only that the
  flush empties the FIFO).

``idn_stream_reg`` (tasks: 2-bit and 8-bit payloads)
  Assumed: the input keeps valid and data until ready (except across a flush). Proved: at
  most two entries are held; ``in_ready_o`` is high exactly while fewer than two are held
  and ``out_valid_o`` exactly while any is held, so both follow registered state (ready and
  valid are cut) with one cycle latency and one transfer per cycle; entries leave in order
  with their data; a waiting output keeps valid and data.

``idn_rr_arb`` (tasks: ``N`` 3, 4, 1, 8)
  No assumption on ``req_i`` or ``ack_i``. Proved: grant one-hot, only to requesters, given
  whenever any request is high, ``valid_o`` is "any request", ``idx_o`` names the grant; a
  grant not acknowledged is held in the next cycle while its request stays high
  (``assert_gnt_held_until_ack``); a request held high is granted within ``N - 1`` used
  grants to others (``assert_held_request_granted_in_time``, ``assert_wait_within_bound``).

``idn_wrr_arb``
  Tasks: ``N`` 3 with 2-bit weights, ``N`` 2 with 3-bit weights, ``N`` 4 with 3-bit weights;
  the weights are free constants. Assumed: the weights change only in reset. Proved: the
  properties of ``idn_rr_arb`` above (one-hot, only to requesters, always one, index, held
  until acknowledged); a requester gets at most its weight (0 counts as 1) consecutive used
  grants decided while another requester asked (``assert_at_most_weight_grants_in_a_row``; a
  grant held over a stall counts as decided in the cycle it was first given); a held request
  waits at most the sum of the other requesters' weights in used grants to others
  (``assert_wait_within_others_weights``). Fails: ``assert_burst_owner_keeps_gnt``, see
  below.

``idn_credit_cnt`` (tasks: ``MAX``/``INIT`` 5/3, 4/4, 7/0)
  Assumed: a take only with a credit left or a give in the same cycle, a give only below
  ``MAX`` or with a take. Proved: ``count_o`` equals ``INIT`` minus takes plus gives (a model
  one bit wider, so it cannot wrap), never below zero nor above ``MAX``; ``has_credit_o`` is
  high exactly when the count is above zero.

``idn_buf_freelist`` (boot configuration, 4 frames; tasks: 3 ports as in boot, and 2 ports)
  Assumed: releases keep valid and frame until ready, release only frames they hold (from
  the grant pulse on) and never one frame on two ports at once; a port changes its frame
  count (one or two) only after three cycles without a request. Proved: no grant and no
  release during the fill after reset, while ``free_frames_o`` counts up to ``num_frames``;
  afterwards ``free_frames_o`` is ``num_frames`` minus the frames held, being granted, or
  popped for a two-frame grant of the next cycle; a granted frame is never one that is held
  and the two frames of a two-frame grant differ (no double allocation; with the count this
  also means no frame is lost); the first ``num_frames`` frames granted after reset are 0,
  1, 2, ... in order; grants are one-hot, registered (one frame only to a port that asked
  for one in the cycle before, two only to a port that asked for two two cycles before),
  never to one port in two cycles in a row, and some grant follows within two cycles
  whenever a port asks (and is not granted in this cycle) for no more frames than are
  free; a port that keeps asking for one frame waits at most ``NUM_ALLOC - 1`` grants to
  others; at most one release is accepted per cycle and a pending release is never refused
  after the fill.

``idn_buf_credit`` (boot configuration; tasks: 3 ports as in boot, and 2 ports)
  Reduced model: 4 frames, 4 dies, read share 2, program pool 2, two program frames per
  die; the front end and two channel ports, or one; the free list replaced by its
  contract, proved above. Assumed: requests stay, with their frame count and (front end) die, until their grant;
  the front end asks for one frame; releases keep valid and frame until ready, release only
  held frames and never one frame on two ports; every read frame is offered for release
  within 8 cycles of its grant; program frames may be held for ever; the free list grants
  frames that are free, whole, one or two cycles after its pick. Proved: grants one-hot,
  only to a port that asks, whole and never of a held frame; program frames within the
  program pool and within each die's credit; the credit shown for a die never above what
  is left; a waiting request (the front end's while its die and the pool have room) passed
  over by at most ``NUM_ALLOC - 1`` grants. Checked in the bench only (on the RTL free
  list): no read request waits 96 cycles or more, no program request 96 cycles or more
  while its die and the pool have room (a prove task on these bounds, with the RTL free
  list, had not finished after 16 minutes and was stopped).
  The deadlock argument built on these steps is in doc/units/bufmgr.rst ("Frame
  credits").

``idn_buf_bank`` (boot data width, 64 bits; tasks: 3 ports and 2 rows, 2 ports and 4 rows)
  Assumed: rows in range; the tracked row (a free input) is constant. Proved: grants
  one-hot, only to requesters, given whenever a port asks (the bank takes one request
  every cycle); a port that keeps its request waits at most ``NUM_PORTS - 1`` grants to
  others (``assert_wait_within_bound``); ``rd_valid_o`` is high exactly two cycles after a
  granted read (a write returns nothing) and ``rd_port_o`` names the port of that read; the
  stored word that a read of the tracked row returns from the RAM (before the decoder) is
  the last write granted to that row before the read, its data with the check bits of the
  code's encoder (``assert_read_word_is_last_write``). As the tracked row is any row, the
  check covers every row. The read data ``rdata_o`` is the decoder of that word, and the
  ``idn_secded`` proof below shows that such a word decodes to its data with neither
  flag; the two proofs together give the read data of the last write. The proof states
  its property on the stored word because the read data of ``rdata_o`` needs the
  invariant that the stored check bits are the encoder of the stored data, an XOR
  relation that bit-level PDR did not find (with the property on ``rdata_o`` both tasks
  ran into the 900 s time-out). The bench checks ``rdata_o`` itself too
  (``assert_read_data_is_last_write``, concurrent SVA only: the data of the last write and
  no ECC flag). Planted fault (a copy, not committed): a check bit stored as the XOR with
  a data bit; ``p3_r2`` fails ``assert_read_word_is_last_write``, four cycles deep.

``idn_secded`` (the boot word, 64 data bits and 8 check bits, ``d64``)
  Combinational, no assumption: a free data word is encoded, and three decoders read the
  stored word as written, with one flipped bit and with two different flipped bits (free
  positions over the whole word, check bits included). Proved: a word as written decodes
  to its data with neither ``corr_o`` nor ``err_o`` (``assert_written_word_decodes_clean``);
  a single flip is corrected, ``corr_o`` without ``err_o``
  (``assert_single_flip_corrected``); a double flip is flagged, ``err_o`` without
  ``corr_o`` (``assert_double_flip_flagged``). Planted fault (a copy, not committed): the
  decoder's position range one short; ``d64`` fails ``assert_single_flip_corrected`` and
  the bench stops on the decoder's own assertion.

``idn_secded_wide`` (the datacenter word, 512 data bits and 11 check bits)
  One proof with free data and free flip positions over the 523-bit word (the
  ``idn_secded`` wrapper at 512 bits) found no result in 7 minutes (abc pdr) or 5 minutes
  (``smtbmc bitwuzla``). The proof is split into three parts that each finish, on the
  wrapper ``dv/formal/idn_secded_wide_props.sv``. With ``S(w) = enc(w.data) ^ w.check``,
  the syndrome of a stored word ``w`` (every check bit, the overall parity included), and
  ``e_p`` the word with only bit ``p`` set:

  * ``lin_0`` .. ``lin_8``: for a free word ``w`` (free data and free check bits) and every
    position ``p`` of the word, 64 positions per task: ``S(w ^ e_p) == S(w) ^ S(e_p)``
    (``assert_syndrome_of_one_more_flip``; the position is a constant in each assertion,
    so each proof compares two copies of the encoder that differ in one input).
  * ``syn``: for a free word ``w``, the decoder reads ``w`` as it reads the word with check
    bits ``S(w)`` and data 0: the same ``corr_o`` and ``err_o``, and ``data_o ^ w.data``
    equal to that word's ``data_o`` (``assert_decode_by_syndrome``).
  * ``pat``: the ``idn_secded`` wrapper at 512 bits with its data tied to 0, free positions
    ``a`` and ``b``: the zero word decodes clean, ``e_a`` decodes to data 0 with ``corr_o``
    and not ``err_o``, ``e_a ^ e_b`` (``a != b``) gives ``err_o`` and not ``corr_o``.

  Together they give the ``idn_secded`` properties for every data word: for the codeword
  ``c = {enc(d), d}``, ``S(c) = 0``, so ``S(c ^ e) = S(e)`` for ``e = e_a`` or
  ``e_a ^ e_b`` (``lin`` once or twice, with ``w = c`` and ``w = c ^ e_a``, and with
  ``w = e_a``); by ``syn`` the decoder reads ``c ^ e`` as it reads ``{S(e), 0}``, and so
  as it reads ``e``: the same flags, which ``pat`` gives, and
  ``data_o(c ^ e) = d ^ e.data ^ data_o({S(e), 0}) = d ^ data_o(e)``, which is ``d`` when
  ``pat`` gives ``data_o(e) = 0`` (a single flip). The composition is this argument, not a
  proof run by the tools. Planted faults (copies, not committed): the decoder not
  correcting data bit 300 fails ``pat``; check bit 0 of the encoder with the AND of two
  data bits added (not linear) fails ``lin_0``.

``idn_sched_cam``
  Boot configuration reduced to 4 tags and 8 blocks, and to 8 tags and 4 blocks; two
  lookups. The reference model holds the die's commands in flight indexed by tag (in flight,
  block, preempting read, program or erase), a structure unlike the CAM's four entries.
  Assumed: an insert goes into a free class (the die's operation, or a preempting read) with
  tags not in flight and distinct planes; a done comes only for a tag in flight. Proved: a
  lookup hits exactly when a command in flight has that block
  (``assert_lookup_hits_block_in_flight``: no missing hit, which would let a later command
  to the block overtake, and no stale hit after the done, which would hold the block back
  for ever), ``empty_o``, ``pre_busy_o`` and ``main_pe_o`` match the model. Helper invariant
  for the proof only (``assert_entries_map_to_model``, under ``FORMAL``): every valid CAM
  entry is a command in flight with its block, class and kind, every command in flight has
  its entry, and no tag is in two entries; it is proved with the properties and makes them
  inductive (without it abc pdr left the lookup property undecided after 900 s). Planted
  fault (a copy, not committed): entries never deleted; the proof fails
  (``assert_lookup_hits_block_in_flight`` and three more, four cycles deep).

``idn_fe_tagtab`` (boot configuration reduced to 4 tags, and with its 16 tags)
  The static fields and the progress are opaque to the table, so the wrapper gives them
  two bits and a marker bit (set on every write, so a value from the RAMs' start state is
  told apart). The reference model holds the tags in flight (set by acceptance, cleared by
  release), the abort, abort-pending and AXI-error bits, and for one watched tag (any
  constant tag) its last written progress and static fields. Assumed (the rules the table
  itself asserts on its users): acceptance only of a tag not in flight and without a
  pending abort; a pending abort applied (``abort_apply_i``) only to a tag whose abort is
  pending and not in a cycle of acceptance; release only of a tag in flight and never of
  the tag accepted in the same cycle; sources keep valid and the event until ready.
  Proved: ``busy_o`` is exactly the set of tags accepted and not released
  (``assert_busy_is_accepted_not_released``: a tag is given out once and returned once);
  ``stop_o`` is the abort or AXI-error bit of the tag's current command, set at
  acceptance only by an abort of the tag in that cycle; an abort of a tag neither in
  flight nor being accepted is held in ``abort_pend_o`` until applied
  (``assert_pending_is_held_abort``) and ``abort_miss_o`` pulses only for one whose tag's
  abort is already pending (``assert_abort_miss_only_when_pending``); the update stage shows the busy and abort bits of its tag, the watched tag's
  latest progress (the write-back of the event just before it included:
  ``assert_update_sees_latest_progress``) and the static fields of its acceptance as the
  RAM returns them; events reach the update stage no more often than they are taken, and
  at most the source queues' capacity waits. Planted fault (a copy, not committed): busy
  cleared by the release of another tag; the proof fails (three assertions, at once).

``idn_sched_dieq`` (boot configuration: eight entries, 16 tags; k-induction, depth 3)
  The ageing counts never saturate: when a picked read or read pair adds its passes to a
  queued program or erase, the sum stays within the 8-bit count, so the count's
  saturating branch is unreachable (the one-line fault on that branch, mutant m07 of
  ``dv/mutants/mutants.tsv``, is judged equivalent by this proof). A read passes a program
  or erase only while its count is below ``read_pass_max`` (at most 254), a pair only while
  the count plus one is below it, and a program or erase with a count above zero has no
  older read left (reads leave oldest first); these, the queue's count, distinct tags and
  distinct payload slots in use, and the registered proposal's consistency with the queue
  are helper invariants proved with the property, which makes it inductive. Assumed (the
  unit's contract): a pick only of a valid proposal and never with an abort, a slot
  released only while no queued entry uses it, no push of a queued tag; pushes, aborts,
  dones and register values are free. The Verilator bench ``tb_idn_sched_dieq`` runs the
  same properties as concurrent SVA. The register values are free in the proof; the unit's
  own assertion that no read passes an aged program or erase assumes ``read_pass_max``
  static while commands are queued, as the register chapter requires (registers change
  only while the block is idle).

``idn_phy_tx`` transmit credits (boot and datacenter configurations, 8 credits)
  The model is the PHY's transmit FIFO: entries written on ``phy_tx_valid_o`` and not yet
  returned by ``phy_tx_credit_i``. A credit resync (``credit_resync_i``: the guard's
  answer to a flush whose credits do not come back within the time-out) sets the counter
  to its reset value; the model then takes the PHY's FIFO as empty, the entry written in
  that cycle included, so the PHY returns no credit of an entry written before it.
  Assumed: the PHY returns a credit only for an entry it holds; stop, flush and resync
  come as the guard (``idn_phy_guard``) gives them: a flush stops the adapter (the guard's
  ``stop_o`` includes its flush) and a resync comes only during a flush; every other input
  (the registers, ``stop_i`` and ``flush_i`` otherwise, operations, buffer responses,
  receive-side handshakes, status bytes, event acknowledges, reset) is free. Proved: the
  FIFO never holds more than the credits (``assert_fifo_never_over_credits``: no entry
  without a credit), the adapter's credit counter ``credit_q`` always equals the credits
  minus the entries written and not returned (``assert_credits_are_free_entries``: no
  credit lost or made up), and ``credits_full_o`` is high exactly when the FIFO is empty
  (``assert_credits_full_when_fifo_empty``, what the guard's flush waits for). The cover
  task reaches a full FIFO, an entry written as a credit returns, and a resync while the
  PHY holds entries. Planted fault (in a copy of the wrapper, not committed): the guard
  assumption removed, so a resync may come while an entry is written; ``boot`` fails
  ``assert_credits_are_free_entries`` and ``assert_credits_full_when_fifo_empty``.

Results
-------

With the frame economy (``idn_buf_credit`` added, ``idn_buf_freelist`` granting one or two
frames): ``make -j2 JOBS=2 formal formal-sim`` on a shared machine (load about 20): 53 of
53 tasks pass and 13 of 13 benches pass. ``idn_buf_credit`` 162 s wall for the block
(``boot_a3`` 22 s, ``boot_a2`` 52 s, ``cover`` 53 s of sby time), ``idn_buf_freelist``
287 s (``boot_a3`` 57 s, ``boot_a2`` 99 s), ``idn_fe_tagtab`` 756 s, ``idn_secded_wide``
379 s. The paragraphs below are of earlier runs.

``make formal`` (SymbiYosys 0.68, Yosys 0.69): 39 of 39 tasks pass. The last run was
``make -j4 formal formal-sim`` on a shared machine at a load of about 11 to 13 (426 s wall
for both targets): the longest target ``idn_fe_tagtab``, 351 s wall, its ``t4`` task
251 s and ``t16`` 583 s of process time; ``idn_wrr_arb`` 83 s; ``idn_sched_cam`` 74 s;
``idn_secded`` 40 s (``d64`` 36 s); ``idn_buf_bank`` 19 s (``p3_r2`` 6 s, ``p2_r4``
15 s); ``idn_phy_tx`` 10 s (``boot`` 3 s, ``datacenter`` 4 s). Before the bank's read
property was moved to the stored word, ``p3_r2`` and ``p2_r4`` timed out at 900 s.

===================== ================================ ========================== ======
block                 task                             engine                     result
===================== ================================ ========================== ======
idn_fifo_sync         depth4, depth3, depth1,          abc pdr                    proved
                      depth8_data4
idn_stream_reg        data2, data8                     abc pdr                    proved
idn_rr_arb            n3, n4, n1, n8                   abc pdr                    proved
idn_wrr_arb           n3_w2, n2_w3, n4_w3              abc pdr                    proved
idn_credit_cnt        max5_init3, max4_init4,          smtbmc yices, k-induction  proved
                      max7_init0
idn_buf_freelist      boot_a3, boot_a2                 abc pdr                    proved
idn_buf_credit        boot_a3, boot_a2                 abc pdr                    proved
idn_buf_bank          p3_r2, p2_r4                     abc pdr                    proved
idn_secded            d64                              abc pdr (combinational)    proved
idn_secded_wide       lin_0 .. lin_8, syn, pat         abc pdr (combinational)    proved
idn_sched_cam         boot_kind                        smtbmc yices, k-induction  proved
idn_sched_cam         t4_b8, t8_b4                     abc pdr                    proved
idn_fe_tagtab         t4, t16                          abc pdr                    proved
idn_phy_tx            boot, datacenter                 smtbmc yices, k-induction  proved
every block           cover                            smtbmc yices, bounded      reached
===================== ================================ ========================== ======

The wide SECDED proof was added after that run. On its tree only ``make
formal-idn_secded formal-idn_secded_wide formal-sim-idn_secded formal-sim-idn_secded_wide``
ran (at a machine load of about 18 to 21): ``idn_secded_wide`` 11 of 11 tasks proved,
254 s wall for the block (its tasks' sby times: ``lin_0`` .. ``lin_8`` 47 to 138 s,
``syn`` 60 s, ``pat`` 152 s); ``idn_secded`` ``d64`` and ``cover`` pass (125 s wall);
both benches pass (``tb_idn_secded_wide`` 58 s with its build). The other blocks were not
run again on that tree.

Every task but the tag table's two takes under 110 s of process time in that run (the
longest ``boot_kind`` of ``idn_sched_cam``, 105 s); the tag table's ``t16`` is the
longest task of ``make formal``.

Counterexample found and fixed: ``idn_wrr_arb``, ``assert_burst_owner_keeps_gnt``
  The first version of the arbiter kept the owner and burst count of a burst while no
  other requester was served, so a requester that dropped its request and came back
  continued its old burst and lost grants (trace, ``N`` 3, every weight 2: cycle 1 only
  requester 2 asks and is served; cycle 2 no request; cycle 3 all ask and requester 2 is
  served; cycle 4 requester 2 still asks but requester 0 is granted). Clearing only the
  burst count broke ``assert_wait_within_others_weights`` instead. The arbiter now moves
  the priority past an owner that drops its request during a burst (on a cycle without a
  used grant, when the owner's request is low and its burst count is not zero, the mask
  moves past the owner and the count clears); every property of the three tasks is
  proved and the bench passes.

``make formal-sim`` (Verilator 5.052, seed 1): 11 of 11 benches pass. Figures of the runs:

=================== ====== ===============================================================
bench               cycles events
=================== ====== ===============================================================
tb_idn_fifo_sync    20,000 7,582 writes, 7,459 reads, 4,745 full and 4,336 empty cycles,
                           1,391 tracked reads (``DEPTH`` 4)
tb_idn_stream_reg   20,000 7,714 transfers, 5,874 full and 5,258 empty cycles, 1,588
                           tracked reads, 3,748 cycles with a transfer in and out
tb_idn_rr_arb       20,000 10,111 used and 7,861 stalled grants, 4,458 grants at the wait
                           bound (``N`` 3)
tb_idn_credit_cnt   20,000 5,799 cycles at zero, 5,820 at ``MAX``, 2,586 take-and-give at
                           a limit (``MAX`` 5, ``INIT`` 3)
tb_idn_buf_freelist 20,000 11,558 grants, 11,551 releases, 2,900 cycles with a request and
                           no free frame (boot, 3 ports)
tb_idn_buf_bank     20,000 2,248 cycles at the wait bound, 2,263 reads of the tracked row,
                           stored word and decoded data checked (3 ports, 4 rows)
tb_idn_sched_cam    20,000 8,341 cycles with a lookup hit, 663 with four commands in
                           flight, 1,174 inserts beside a done (16 tags, 1,024 blocks)
tb_idn_fe_tagtab    20,000 2,878 releases, 724 aborts that missed and 1,278 that hit, 493
                           cycles with every tag busy (16 tags)
tb_idn_secded       20,000 2,216 flips of a check bit, 17,784 of a data bit, 19,726 double
                           flips (64 data bits)
tb_idn_secded_wide  6,000  121 positions in the check bits, 5,879 in the data bits, 5,987
                           distinct pairs (512 data bits: the full-width properties on
                           random data, and the ``lin`` and ``syn`` parts on random words)
tb_idn_phy_tx       40,000 1,985 operations, 14,907 cycles with every credit spent, 10,703
                           entries written beside a credit return, 102 flushes, 27 resyncs
                           with entries held (boot)
=================== ====== ===============================================================

Each bench has one reset under traffic (the ``idn_wrr_arb`` bench one every 2,000 cycles,
with new weights) and requires minimum counts of its events, so a run that does not reach
the checked situations fails. Before the ``idn_wrr_arb`` fix above its bench failed
``assert_burst_owner_keeps_gnt`` 161 times in 40,000 cycles; after it, none.

As a check of the checks (not committed), one-line faults were planted in copies of the
RTL: a FIFO read pointer replaced by the write pointer, a pointer wrap off by one, a FIFO
ready that ignores full when read, a round-robin mask that does not move past the winner,
a grant hold removed, a credit give that ignores a simultaneous take, a stream register that
loads the input instead of the spill entry, a stream register ready combinational from the
output ready, a free list that grants one port in consecutive cycles and a free list fill
one short. Each failed the proof. Five were also run in the benches (the FIFO read
pointer, the round-robin mask, the credit give, the free list fill, and a stream register
that loads the spill entry only while the output is stalled) and failed there too. One
more, a free list that accepts releases during the fill, passed: under the assumed release
rules no frame is held during the fill, so no release can be offered; it is equivalent
under the assumptions.

Not proved
----------

* Larger sizes: the proofs use small parameters (FIFO depth up to 8, up to 8 requesters,
  weights up to 3 bits, 4 frames). The datacenter free list (24 frames, 9 ports) is not
  proved and ``make formal`` does not run it. One manual run with the same wrapper
  (``-G CFG=idn_cfg_pkg::CFG_DATACENTER -G NUM_ALLOC=9``): abc pdr proved 31 of its 36
  assertions in 300 s and left 5 undecided (first frames in order, free count after the
  fill, grant when requested and free, granted frame not held, pending release taken);
  a bounded check (smtbmc yices) found no failure in the first 37 cycles (reset, the
  24-cycle fill and 12 cycles of traffic) before its 300 s limit.
* The SECDED code at the datacenter width (512 data bits) is proved in the three parts of
  ``idn_secded_wide``, composed by the argument given there; the property over free data
  and free positions is not proved in one run at that width. The buffer bank's
  ``rdata_o`` is proved by
  the composition described under ``idn_buf_bank`` (the stored word of the last write,
  and its decoder), not by one property on ``rdata_o``; the bench checks ``rdata_o``
  directly.
* The PHY transmit credits are proved under the guard's stop, flush and resync rules
  (a flush stops the adapter, a resync comes only in a flush), not for any input pattern;
  the guard itself (``idn_phy_guard``) has no proof.
* ``idn_stream_arb`` has no proof of its own; it is proved only as part of the free list's
  release path (one release per cycle, a pending release taken). The free list's release
  arbitration is not checked for fairness between ports.
* The clock-domain crossing cells (``idn_fifo_async``, ``idn_pulse_sync``,
  ``idn_hs_sync``, ``idn_sync``, ``idn_rst_sync``), the RAM wrappers and the clock gate are
  not proved.
* The blocks' own concurrent assertions are not part of the proofs (``read_slang`` defines
  ``SYNTHESIS``, which removes them); the contract properties above take their place.
* The asynchronous reset is proved only in the ``async2sync`` model (reset takes effect
  within the cycle it is asserted); reset recovery timing is a matter of timing analysis.
* Liveness is proved only in the bounded form above; the arbiters' weights are assumed
  static outside reset.
