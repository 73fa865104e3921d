Key equation solver pool
========================

Files: ``rtl/codec/idn_kes_pool.sv`` (dispatcher, output merge) and
``rtl/codec/idn_kes_ibm.sv`` (one solver), with ``rtl/codec/idn_gf_pkg.sv`` (field
multiplier).

Function
--------

The pool turns the syndromes of a sector (``syn_t``, ``syn[i] = S(i+1)``) into the reversed
error locator ``loc_t``: ``sigma[k]`` is the coefficient of ``x^k`` of
``sigma~(x) = x^L Lambda(1/x)`` and ``degree = L``, the length of the shortest LFSR found by
the Berlekamp-Massey iteration. The roots of ``sigma~`` are ``alpha^j`` for the error degrees
``j`` of the padded received polynomial, so the Chien search scans ``j = 0 .. N-1`` of the
shortened code and never the ``2^m - 1 - N`` positions cut off by shortening (reversed error
locator of "An MPCN-Based BCH Codec Architecture With Arbitrary Error Correcting
Capability", Section V).

``fail`` is set when ``L > t`` or when ``Lambda[L] = 0`` (``sigma~(0) = 0``: the locator has
fewer than ``L`` nonzero roots). Failed locators skip the Chien search.

Algorithm: t-iteration inversionless Berlekamp-Massey
-----------------------------------------------------

For binary BCH codes ``S(2i) = S(i)^2`` and the discrepancy of every even step is zero, so
the 2t steps fold into t iterations (Section V of the reference). Iteration ``k = 0 .. t-1``:

::

  delta  = sum_{i=0..t_max} Lambda_i S(2k+1-i)          (S(j) = 0 for j <= 0)
  Lambda = gamma Lambda + delta x B
  if delta != 0 and L <= k:  B = x Lambda (old), L = 2k+1-L, gamma = delta
  else:                      B = x^2 B

Start: ``Lambda = B = gamma = 1``, ``L = 0``. The even-step scaling of ``Lambda`` by
``gamma`` is dropped; it scales every later ``Lambda`` by a nonzero constant and does not move
the roots. ``B`` is kept to ``t_max`` coefficients: a term of ``x B`` above degree ``t_max``
only contributes when ``L`` ends above ``t``, which fails anyway.

Microarchitecture
-----------------

Folding: two cycles per iteration, chosen from the t = 72 latency budget (2 x 72 = 144
cycles of the 400) and the rule that no cycle chains two GF(2^m) multipliers.

* ``S_DISC``: multiplier bank A forms ``Lambda_i * W_i`` for the ``t_max + 1`` window
  entries and a ``t_max + 1``-term XOR gives ``delta`` into a register (one multiplier plus
  one XOR tree: the figure given for one 400 MHz cycle).
* ``S_UPD``: bank A now multiplies ``Lambda_i * gamma`` (operand multiplexer), bank B
  ``delta * B_(i-1)``; their sum is the new ``Lambda``. ``B``, ``L``, ``gamma`` and the
  syndrome window update in the same cycle.
* Multipliers per solver: ``2 (t_max + 1)`` (146 at datacenter, 18 at boot).
* Syndrome window: a shift register of ``3 t_max`` entries loaded with
  ``S(2 t_max), S(2 t_max - 1), ..., S(1), 0, ...``; it shifts by two entries per iteration
  and entries ``2 t_max - 1 + i`` are ``S(2k+1-i)``. The shift needs no multiplexer.
* ``S_FIN``: the reversal ``sigma[k] = Lambda[L-k]`` is the fixed reversal of
  ``Lambda`` shifted down by ``t_max - L`` coefficients (a logarithmic shifter); the
  result waits in the output register.

Each solver latches its own ``t`` and ``ctx`` at load, so ``t`` may change on every sector
while earlier sectors are still being solved.

Pool
----

* Zero-syndrome sectors bypass the pool: at dispatch of a DEC job the codec top sends a
  sector with ``zero = 1`` (or one found erased from its zero-bit count) straight to
  release through a path of its own into the correction unit, and only the others into
  the pool's syndrome register.
  Such a sector never waits behind a sector in a solver, in the pool's input register or
  in a Chien engine; the pool asserts that it never receives one. Nor does it wait at
  dispatch for a sector that waits for a solver, unless that sector is of its own channel
  (sector order) or holds its lane's syndrome output (doc/units/codec.rst, "Dispatch").
* Input: ``idn_stream_reg``, loaded into the lowest-numbered free solver (``free_o`` =
  idle). A sector waits in the register while all solvers are busy; only solvable sectors
  wait there.
* Output: round-robin ``idn_stream_arb`` over the solvers, then an ``idn_stream_reg``.
  Results leave in any order, matched by ``ctx``.

Latency and throughput (core cycles)
------------------------------------

========================================= ============================================
input accepted to ``loc_valid_o``         2 t + 5 (t = 72: 149; t = 40: 85)
solver occupancy per sector               2 t + 3 (t = 40: 83)
pool capacity, t = 40, four solvers       one sector per 20.75 cycles
========================================= ============================================

What was run
------------

* A throwaway bench (not committed) drove the pool and the Chien pool with syndromes of
  random error patterns computed with galois (field built with the configuration's
  primitive polynomial): boot 40 sectors (t = 4, 5, 8), datacenter 24 sectors
  (t = 4, 17, 40, 72; 0, 1, t/2, t and t+1 errors). Every correctable case gave the
  exact error positions and counts; every t+1 case was flagged failed (in the solver or by
  the Chien root count).
* ``verilator --lint-only -Wall``, slang and Yosys ``read_slang; proc; check`` through the
  codec top in both configurations.
* Not run: any formal proof, synthesis timing of this version.
* With the zero-syndrome release path and the dispatch by class in the codec top: the
  committed codec bench in both configurations and the top-level tests named in
  doc/units/codec.rst; no test yet measures that a clean sector overtakes sectors waiting
  for a solver (``decode_latency_clean_loaded_cycles`` is not measured).
