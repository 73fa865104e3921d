BCH codec
=========

Files: ``rtl/codec/idn_codec.sv`` (top), ``idn_codec_lane_ctrl.sv`` and
``idn_bch_encsyn.sv`` (lanes, own chapter), ``idn_kes_pool.sv`` / ``idn_kes_ibm.sv``
(doc/units/kes.rst), ``idn_chien_pool.sv`` / ``idn_chien.sv`` (doc/units/chien.rst),
``idn_corr.sv`` (doc/units/corr.rst), ``idn_gf_pkg.sv`` (field arithmetic). The
architecture follows "An MPCN-Based BCH Codec Architecture With Arbitrary Error Correcting
Capability" (Sections III to V); its chip figures are not targets here.

Field and code
--------------

============================ ================================ ==============================
                             datacenter                       boot
============================ ================================ ==============================
field                        GF(2^14)                         GF(2^13)
primitive polynomial         x^14 + x^10 + x^6 + x + 1        x^13 + x^4 + x^3 + x + 1
                             (0x4443)                         (0x201B)
t                            4 .. 72, per sector              4 .. 8, per sector
message bits                 8,320 (1,024 data, 12 metadata,  4,224 (512, 12, 4 bytes)
                             4 CRC bytes)
parity bits P(t)             14 t (t <= 64), 14 t - 7 above   13 t
lane width W, Chien P        64, 64                           16, 16
lanes, solvers, engines      4, 4, 4                          1, 1, 1
============================ ================================ ==============================

The generator polynomial of capability t is ``M1 M3 ... M(2t-1)`` (distinct minimal
polynomials; in GF(2^14) ``alpha^129`` lies in a subfield and ``M129`` has degree 7).

Codeword and padding
--------------------

A sector codeword is ``data | metadata | CRC | parity`` (doc/interfaces.rst), bit index
``i`` = coefficient of degree ``n-1-i``, ``n = msg_bits + P(t)``. The decoder consumes whole
lane words: it decodes ``r(x) x^z`` with ``z = W ceil(n/W) - n`` zero bits appended by the
lane controller, so ``N = n + z`` and the reversed error locator's roots ``alpha^j``,
``j = 0 .. N-1``, map to ``i = N-1-j``. A root at ``j < z`` is a failure. Datacenter t = 72:
n = 9,321, N = 9,344, z = 23; t = 40: n = 8,880, N = 8,896, z = 16.

Per-sector status
-----------------

``codec_rsp_t.status``: ENC and RAW jobs answer ``SEC_DONE``. DEC jobs answer, first match
wins: ``SEC_ERASED`` (job zero count at or below ``erased_thresh``; the slot is not
modified), ``SEC_UNCORR`` (solver length above t, Chien root count differs from the degree,
or a pad root), ``SEC_CRC_ERR`` (decoded but the CRC of the corrected data and metadata does
not match the corrected stored CRC), ``SEC_CLEAN`` (no errors, CRC good),
``SEC_CORRECTED``. ``corrected`` = bits flipped in the slot.

Top-level structure
-------------------

::

  dec jobs [C] --+                         +--> lane 0..L-1 (idn_codec_lane_ctrl) --buffer
  enc job -------+-> arb -> job reg -> dispatch (ctx, lane)   |syn     |chk    |enc done
                              | RAW                          v        |       v
                              v                  idn_kes_pool        |   ctx record
                          raw FIFO               idn_chien_pool      |       |
                              |                  idn_corr <----------+       |
                              +-------> response merge <---------------------+--> rsp

* Contexts: ``2^CODEC_CTX_BITS`` = 32, allocated lowest-free at dispatch of an ENC or DEC
  job, released when the response leaves the merge (every unit is done with it by then).
* Lane choice: a lane with an empty holding register and no sector in work, else one with
  at most one sector in work (the lane controller pipelines a second sector). The choice
  uses the codec's own counters, never the lane's ready.
* The codec instantiates ``idn_codec_lane_ctrl`` by the port list of doc/interfaces.rst and
  defines ``lane_chk_t`` locally with the layout of ``rtl/include/idn_typedef.svh`` (the
  codec's parameter list has no ``lane_chk_t``).

Latency and throughput budget (planned before the RTL)
------------------------------------------------------

The figures to reach (core cycles, measured from the last codeword word into the lane to
``codec_rsp``): t = 72 with 72 errors at most 400; a clean sector at most 24; t = 40 with 20
errors in every sector, one 1 KiB sector per 35..39 cycles sustained.

=============================== =========== =========== ===================================
stage                           t = 72      clean       notes
=============================== =========== =========== ===================================
lane: last word to syn_t        6           6           given by the lane design
syn merge, pool input register  1           1
bypass FIFO / solver            2 t + 3     1           2 cycles per iteration, no chained
                                = 147                   multipliers
pool output merge and register  1           1
Chien input register, staging   2           1 (bypass)
search                          146         0           N/P = 9,344 / 64
root register, FIFO, extractor  3 + tail    0           tail: roots of the last groups
Chien output register           1           1
correction C0..C2, op FIFO      4           4
buffer read and write           5           0           read latency 2 plus arbitration
response FIFO, merge, register  2           2
total                           318 + tail  17          budget 400 / 24
=============================== =========== =========== ===================================

Throughput at t = 40 (8,896 positions, 139 lane words per sector):

* lanes: 139 cycles per sector each, four lanes: one sector per ~35 cycles (the limit);
* solvers: 2 t + 3 = 83 cycles each, four: one per 20.75 cycles;
* Chien engines: 139 cycles each with the next locator staged, four: one per 34.75 cycles;
* Chien stream and correction: 21 entries per sector, one per cycle: 60% at 35 cycles;
* correction buffer port: two transfers per flipped buffer word, about 24 per sector for
  20 random errors: 70% of one port (the tightest shared resource after the lanes).

Achieved (throwaway benches, not committed)
-------------------------------------------

Measured in core cycles with the Verilator model of ``idn_codec`` (with the lane
controller and encoder/syndrome lane of their own chapters), a buffer model with a
3-cycle read latency on every port, galois-encoded codewords (field built with the
primitive polynomial above) with a CRC-32/BZIP2 field, errors injected at random bit
positions. "Last word" is the lane's last input word handshake; the end point is
``rsp_valid_o``.

=========================================== ================= ===========================
case                                        figure            measured
=========================================== ================= ===========================
datacenter t = 72, 72 errors, one sector    <= 400            314 .. 317 (4 sectors)
clean sector, datacenter and boot           <= 24             14
datacenter t = 40, 20 errors every sector,  one per 35 .. 39  35.66 cycles per sector
48 sectors back to back, no backpressure                      (all 48 corrected exactly)
=========================================== ================= ===========================

Correctness in the same runs: every sector with at most t errors was corrected to the
galois codeword byte for byte over the whole slot and reported CLEAN or CORRECTED with the
right count; every t+1 case was reported UNCORR or CRC_ERR (never CLEAN or CORRECTED);
an erased job (zero count below the threshold) was reported ERASED and a raw job DONE.
Sets run: datacenter 16 mixed sectors (t = 4, 17, 40, 72; 0, 3 in parity, t/2, t, t+1
errors) serially and overlapped with request backpressure, 4 sectors t = 72 / 72 errors,
48 sectors t = 40 / 20 errors; boot 12 and 40 mixed sectors, serially and overlapped.
The solver and Chien pools alone (galois syndromes): datacenter 24 and boot 40 locators,
exact positions.

Build cost (Verilator 5.052, ``-j 4``, shared machine): the datacenter codec with its lanes
builds in 137 s when the machine is quiet (elaboration 41 s, most of it the Chien mask
constants and the lane tables) and in about 330 s under load; boot in 29 s. Yosys
``read_slang; proc; check`` of the datacenter codec takes several minutes.

What was run and what was not
-----------------------------

Run: Verilator ``--lint-only -Wall`` (no warning and no waiver in the codec back half),
slang (no warning), Yosys ``read_slang; proc; check`` (0 problems) for the codec with its
lanes in both configurations, Verible format check of the back-half files; the throwaway
benches above, including boot runs from random initial state (``--x-initial unique``).
Not run: the committed testbench, synthesis and timing, formal proofs, gate-level
simulation. The datacenter Yosys elaboration of the codec took 523 s and 5.9 GB.

Synthesis and timing
--------------------

Each codec unit was synthesized alone in the datacenter configuration for ASAP7 and timed at
2.5 ns at the slow corner (``make synth-units``, post-synthesis, no wire delay): the lane
``idn_bch_encsyn`` +880.9 ps worst slack (register to register +1,572.6 ps, phase into the
LFSR state through the step matrix), the solver ``idn_kes_ibm`` +1,413.0 ps (iteration state
into the discrepancy), the Chien engine ``idn_chien`` +1,199.7 ps (search state into the
root register; +523.3 ps after placement). The boot versions of the three units route with
no violation and no negative slack (``make pnr``). doc/synthesis.rst has the paths and
cell counts.
