Chien search pool
=================

Files: ``rtl/codec/idn_chien_pool.sv`` (dispatcher, bypass, output merge) and
``rtl/codec/idn_chien.sv`` (one engine).

Function
--------

For each ``loc_t`` the pool evaluates the reversed error locator ``sigma~(alpha^j)`` for
``j = 0 .. N-1`` only, ``N = n + z`` the shortened length padded to whole lane words
(``n = msg_bits + P(t)``, ``z = W ceil(n/W) - n``); the positions cut off by shortening are
never visited. A root ``alpha^j`` is the error at codeword bit index ``i = N - 1 - j``; a
root at ``j < z`` (the zero pad the lane appends) is a failure. The stream
(``chien_out_t``) carries, per locator, one group entry per searched group that has roots,
``done = 0``: ``pos`` is the lowest codeword bit index of the group (a multiple of
``P = chien_par``, so ``pos / axi_data_bits`` is the buffer word and the group lies inside
it), ``mask`` bit ``k`` marks a root at codeword bit ``pos + k``, ``count`` the roots of the
group; groups in descending order. Then one entry with ``done = 1``, ``count`` = roots
found, ``fail`` = solver fail, count different from the degree, or a pad root. However many
roots a group holds, it leaves in one cycle, so clustered errors add no cycles.

Locators of degree 0 or marked failed by the solver take no search time: their done entry
(``count = 0``, ``fail`` as given) goes into a two-entry bypass FIFO ahead of the pool's
input register, so it never waits behind a locator that waits for an engine.
(Zero-syndrome sectors never reach the pool: the codec top releases them directly.)

Per-t constants (``N - 1``, ``N/P - 1``, ``z``) come from a table of ``t_max + 1`` entries
built at elaboration from ``idn_cfg_pkg::parity_bits``: datacenter t = 72: n = 9,321,
N = 9,344, z = 23, 146 cycles; t = 40: n = 8,880, N = 8,896, z = 16, 139 cycles.

MPCN-based evaluation with a grouped basis transformer
------------------------------------------------------

Following "An MPCN-Based BCH Codec Architecture With Arbitrary Error Correcting
Capability", Section V (equations (27) to (33), Fig. 13):

* Each coefficient ``sigma~_j`` (j = 1 .. t_max) is held as ``T_j(x)``: its coordinates in
  the basis ``{1, alpha^j, ..., alpha^(j(m-1))}``, loaded through the inverse basis
  transformer ``IBT_j`` (a constant m x m matrix). Because ``T_j(alpha^j) = sigma~_j``,
  ``sigma~_j alpha^(i j) = (x^i T_j(x) mod M_j(x))`` evaluated at ``alpha^j``, with ``M_j`` the
  minimal polynomial of ``alpha^j``.
* The state of coefficient j is ``D_j = x^i T_j mod M_j`` (m bits). Per cycle it advances by
  ``x^P mod M_j``: the P-fold MPCN step, written as a flattened constant XOR matrix, not a
  ripple of P single steps.
* Position ``q`` of a cycle needs ``sum_j D_j^(q)(alpha^j) + sigma~_0``. The x^q shift of
  every ``D_j`` and the basis transform back to the standard basis are merged into one
  grouped basis transformer per position: an ``m x (t_max m)`` constant XOR matrix over all
  state bits, so the sum over j is done before, not after, the transform (equation (33)).
  Each output bit is one XOR of masked state bits (about ``t_max m / 2`` inputs, a
  balanced tree of about 10 levels), then a 14-bit zero detect.
* Every ``alpha^j`` for ``j <= t_max`` must span the field (no subfield element); the engine
  checks this at elaboration (it holds for both configurations: in GF(2^14) the first
  subfield power is ``alpha^129``).

Constants are built by constant functions of the engine at elaboration (no generated file).
Each position's masks come from one constant-function call (one call per position keeps
every evaluation within slang's default constant-evaluation step limit). The ``P m`` masks
drive an array of constant nets that a single loop reads; synthesis unrolls the loop, and
the Verilator model keeps it as a loop (written as ``P m`` separate assignments it produced
ten times the C++ and four times the build time).

Engine pipeline
---------------

::

  load (IBT) -> staging register -> search state D, sigma~_0, group g
             -> root register (P root flags) -> pad mask, push if roots or last group
             -> root FIFO (4 entries) -> output register (group entry, then done entry)

* The staging register holds the next locator while the current one is searched, so the
  next search starts in the cycle after the last group: an engine is busy ``N / P``
  cycles per locator with no gap.
* The search advances only while the root FIFO has room for the root register and the
  group evaluated now. The output register takes one FIFO entry per cycle; only a last
  group with roots takes two cycles (its group entry, then the done entry), so the search
  never waits on the output while it is taken.
* Group base: ``N - 1 - gP`` has its low ``log2 P`` bits all ones, so the group's lowest
  bit is ``{top[15:log2 P], 0}`` (no subtractor), and flag ``q`` of the search (position
  ``top - q``) is mask bit ``P - 1 - q``.
* The root count adds each group's bit count at the output register (at most
  ``degree <= t`` roots: ``sigma~`` is nonzero of degree ``L`` because ``Lambda_0 != 0``).

Pool
----

A locator to search enters an ``idn_stream_reg`` and goes to the lowest-numbered idle
engine (``idle_o``: no search running and the staging register empty), so a second t = 72
sector never waits a whole search while another engine idles. Only when no engine is idle
is it staged behind a running search, in the lowest-numbered engine whose staging register
is free (``free_o``). Outputs of the engines and the bypass merge round-robin
(``idn_stream_arb``) into an ``idn_stream_reg``. An engine emits a context's group entries
and then its done entry before the next context, so at most ``chien_engines`` contexts are
open at once in the merged stream (``idn_corr`` relies on this).

Latency and throughput (core cycles)
------------------------------------

============================================== ======================================
locator in to done entry, bypass               3
locator in to first group, idle engine         3
locator in to done entry, searched             N/P + 8 (+1 when the last group has roots)
engine occupancy per locator                   N/P (t = 40: 139; t = 72: 146)
four engines, t = 40                           one sector per 34.75 cycles
============================================== ======================================

Area: the per-position matrices dominate. Counted from the same constants (ones minus one
per row), the grouped basis transformers of one datacenter engine hold 441,872 two-input
XORs before sharing (896 rows of 494 inputs on average over the 1,008 state bits); the
update matrices and the inverse basis transformers add a few thousand.

Synthesis of one datacenter engine (``make synth-units``, unit ``idn_unit_chien``, one
engine, not the pool; the codec figure multiplies by ``chien_engines``): 156,847 cells,
24,585 um^2, of which 139,525 XOR2 and XNOR2 cells (ABC shares about two thirds of the
XOR inputs) and 2,686 flops. The run takes 21 minutes on the loaded machine with a peak of
1.4 GB; 15 minutes of it (902 s) are one ABC call on the flattened engine, the only step
that grows with the matrices. An earlier run of the target was stopped while it was in
that call; nothing in it stalls. Timing before placement (ideal clocks, no wire load): WC
setup +1,052.2 ps (``u_root_fifo`` read pointer into the root count, register to
register), BC setup +1,462.4 ps, hold +61.7 ps at WC and +18.2 ps at BC.

What was run
------------

* Throwaway bench with galois-computed syndromes through the solver and Chien pools (see
  the KES chapter): exact positions and counts in every correctable case, both
  configurations; datacenter t = 72 with 72 errors: 301 cycles from the solver pool input
  to the done entry.
* Lint (Verilator ``-Wall``, slang, Yosys ``read_slang; proc; check``) in both
  configurations. Elaboration of the datacenter engine constants takes about 20 s in
  Verilator; the solver and Chien pools of the datacenter build in 81 s (``-j 4``).
* ``make synth-units`` for the engine alone (figures above); placed timing of this version
  was not run.
* With the group-mask output and idle-first dispatch: the committed codec bench in both
  configurations and the boot top-level tests (see the correction and check chapter for
  the results); no test yet measures the dispatch order itself.

Area restructuring: designed, not built
---------------------------------------

The grouped basis transformers scale with the coefficients an engine holds times the
positions it evaluates, and every engine holds all ``t_max`` coefficients although the
acceptance load (t = 40) uses 40 of them. The restructuring below keeps the engine of
"An MPCN-Based BCH Codec Architecture With Arbitrary Error Correcting Capability",
Section V (equations (27) to (33)); it was worked out but not built, so the figures of
this chapter are those of the engine above.

* Each engine holds ``H = 40`` coefficient slots (``sigma~_1 .. sigma~_40``) at 64
  positions per cycle; a locator of degree up to 40 uses one engine, so four engines
  still give 256 positions per cycle at t = 40.
* A locator of larger degree uses two engines that start in the same cycle: the low
  engine holds ``sigma~_0 .. sigma~_40`` as now; the high engine loads
  ``sigma~_(40+j')`` into its slot ``j'`` (j' = 1 .. 32) through the same ``IBT_j'``.
  Then ``sigma~_(40+j') alpha^((40+j') i) = alpha^(40 i) (sigma~_(40+j') alpha^(j' i))``.
  The factor is split as ``alpha^(40 P c)`` per cycle c and ``alpha^(40 q)`` per
  position q: in pair mode the high engine's slot update is the constant map "x^P mod
  M_j', then times alpha^(40 P)" (a second m x m matrix per slot, ``IBT_j' . mul . BT_j'``,
  behind a 2-input select), and its grouped sum for position q is multiplied by the
  constant ``alpha^(40 q)`` (an m x m matrix per position) before it is added to the low
  engine's sum. The zero detect and the root register stay in the low engine; the high
  engine's sums reach it through a register in both engines, so both stay aligned.
* The pool dispatches a large-degree locator only to a free pair (engines 0 and 1, or 2
  and 3), so two such locators are searched at once; the t = 72 search time per locator
  (146 cycles) and so the t = 72 latency do not change; t = 72 throughput halves.
* Expected area (XOR2 before sharing, from the same constants): the grouped basis
  transformers fall from 441,872 to about 245,500 per engine (40 of 72 coefficients);
  the pair-mode slot matrices (40 of m x m), the position scaling (64 of m x m), the
  pair sum and the selects add about 13,000; flops fall from 2,686 to about 1,800. Scaled
  from the synthesized engine (24,585 um^2), about 14,300 um^2 per engine, about 57,000
  um^2 for four instead of 98,300, which would bring ``codec_nand2_gates_per_gbps`` of the
  four datapath units from 44,098 to about 36,600 at the same throughput.
