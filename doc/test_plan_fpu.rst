Floating-point unit test plan
=============================

This is the verification plan of the floating-point unit (``dl_fpu``, the single-precision
Zfinx unit specified in the core document's section *Floating-point unit*). The bench and its
reference are written from that section and from the RISC-V Unprivileged ISA manual (chapters
"F Standard Extension for Single-Precision Floating-Point" and "Zfinx Extension"), never from the
RTL; the RTL is reached through the ports of ``dl_fpu`` only. Expected values come from the
reference below.

.. contents::
   :local:

Reference
---------

``dv/fpu/fpu_ref.c`` (C, called over DPI; ``fpu_ref.h`` gives its interface) is an IEEE 754
binary32 implementation of every operation of the specification's operation table:

* Add, subtract, multiply, the four fused forms, divide and square root: the host computes the
  exact result in binary64 rounded toward zero with the inexact flag ORed into the last bit
  (round to odd, through ``fenv.h``; a binary32 product is exact in binary64), which keeps
  enough bits for one correct rounding to binary32 (53 >= 2 * 24 + 2). The reference then rounds
  that value itself in integer arithmetic in all five modes (RNE, RTZ, RDN, RUP, RMM), with
  overflow to infinity or the largest finite number by mode, tininess detected after rounding
  (UF only when tiny and inexact), the sign of an exact zero sum (+, or - in RDN) and subnormal
  results.
* The special cases are decided before any arithmetic: the canonical NaN 0x7FC00000 for every
  NaN result, NV for a signaling NaN operand, inf - inf, 0 * inf (also in the fused forms when
  the addend is a quiet NaN), 0 / 0, inf / inf and the square root of a negative number other
  than -0; DZ only for a finite nonzero dividend over zero; sqrt(-0) = -0.
* Sign injection (no flags, NaNs kept), minimumNumber / maximumNumber with -0 < +0 and NV on a
  signaling NaN, the compares (FpuEq quiet, FpuLt and FpuLe signaling), classify, the
  conversions to int32 / uint32 rounded by mode with the ISA manual's saturation table (NV and
  no NX when out of range or NaN, judged on the rounded value) and from int32 / uint32.

Two checks of the reference itself (the bench compares the RTL with the reference; these
compare the reference with independent implementations):

``fpu_ref_host``
  ``dv/fpu/fpu_ref_check.c`` against the host's binary32 arithmetic (``fesetround``,
  ``fetestexcept``) in the four modes C has: add, subtract, multiply, the four fused forms
  (``fmaf``), divide, square root, int32 and uint32 to float, float to int32 where in range
  (``cvtss2si``), and the values of the compares and of min/max (not both zeros), on 50,000
  biased random vectors per mode (3.3 million comparisons). A NaN result is compared as "a NaN"
  (the host has no canonical NaN). One documented difference is excluded: for 0 * inf + a quiet
  NaN the host raises no NV, which IEEE 754 leaves to the implementation; RISC-V requires it and
  the reference raises it.
``fpu_ref_spike``
  ``dv/fpu/fpu_spike_check.c`` generates an rv32 Zfinx program of 4,000 vectors over every
  operation and all five modes (RMM included, which C lacks; one vector in four a tie: x plus
  half an ulp, fused x * 1 plus half an ulp, an odd 25-bit integer, k + 0.5 to an integer), each
  an instruction with a static rounding mode between a clear and a read of fflags,
  cross-compiled with ``riscv64-unknown-elf-gcc -march=rv32imac_zfinx``, run on Spike with
  ``--isa=rv32imac_zfinx_zba_zbb -l --log-commits``; the result and fflags are read from the
  commit log's register writes and compared with the reference (value and flags bit-exact).
  Replacing RMM by RNE in the vector list makes 91 of them differ, so the ties are there.

Test bench
----------

``dv/fpu/``, class-based SystemVerilog, one class or test per file, package ``fpu_tb_pkg``:

==========================  ==================================================================
class                       role
==========================  ==================================================================
``fpu_cfg``                 test name, seed, length, gap, backpressure, flush and reset knobs
                            (plusargs)
``fpu_stim``                operand generators: the directed special values, exponent-near
                            operands, tiny products and quotients, cancelling addends, halfway
                            cases
``fpu_sequence`` and        request streams: ``fpu_seq_directed`` (specials crossed over
derived                     operations and modes, then ties), ``fpu_seq_random`` (biased random)
``fpu_driver``              the request port and ``flush_i``: gaps, a request held unchanged
                            until accepted, dropped by a flush; random ``req_i`` while idle
``fpu_rsp_driver``          ``rsp_ready_i``: runs of ready and of backpressure
``fpu_monitor``             samples every port once per cycle (``fpu_snapshot_t``)
``fpu_scoreboard``          a cycle model of the unit (below) with the reference's results
``fpu_coverage``            the covergroups (Cover points)
``fpu_env``                 builds the above, runs the cycle loop, resets
``fpu_test_*``              the tests
==========================  ==================================================================

Top ``tb_fpu`` (parameter ``Preset``; built at flow-offload, the preset that has the unit)
instantiates ``dl_fpu`` with ``dl_fpu_req_t`` and ``dl_fpu_rsp_t`` on ``fpu_if``, at clk_core
2.5 ns, with the unit's own assertions on. Every run starts from random initial state (the
project's VRUNFLAGS: random reset values, fixed seed) through a reset of four cycles.

Scoreboard
~~~~~~~~~~

The scoreboard models the specification's *Interface* and *Latency and throughput* cycle by
cycle: the three stage registers, the result register that ``rsp_o`` comes from, and the one
divide or square root in the iterative unit, each with the reference's result. The result
register is loaded when it is free (empty, or taken in that cycle): by a finished divide or
square root first, else by the last stage register; when both hold a result the pipeline holds
for that cycle (the *Result port* rule). The specification does not fix the cycle in which a
divide or square root finishes, so the model learns that its result was loaded from the next
cycle's result port: each cycle is checked one cycle later, with the next cycle's ports at
hand. Each cycle it checks:

* the result port against the result register: ``rsp_valid_o`` and the value, flags and tag of
  the reference's result, so that no result of a flushed operation appears, none appears twice
  and none changes before it is taken; an operation accepted at the end of cycle n is on
  ``rsp_o`` in cycle n + 4 when nothing holds;
* the pipeline holds (every stage keeps its contents) exactly while the result register is not
  free, or while a divide or square root result takes it with the last stage full;
  ``req_ready_o`` for a pipelined operation is high exactly when the pipeline moves (so one is
  accepted per cycle), whatever ``req_valid_i`` is (the driver puts random contents on ``req_i``
  while it offers nothing);
* ``req_ready_o`` for a divide or square root is low while one is in flight or waits in the
  iterative unit and high when none is (either in the cycle its result leaves the unit for the
  result register); its result is offered at most 20 cycles after acceptance, not counting the
  cycles in which the result register was not free (an offered result stays until taken, so
  backpressure delays a finished divide or square root);
* ``flush_i`` drops every operation in flight and the offered result, and ``req_ready_o`` is low
  with it, so that nothing is accepted (the
  bench counts a result-port handshake in a flush cycle as dropped, as the ``flush_i`` row
  says); the operations accepted afterwards complete;
* ``busy_o`` is high exactly when an operation is in flight or a result is offered; in reset
  nothing is offered and ``busy_o`` is low.

Tests
-----

Each test is ``make test_<name>``; the four bench tests share one build,
``build/fpu/p0/Vtb_fpu``.

===================  ===========================================================================
test                 what it checks
===================  ===========================================================================
fpu_directed         every operation with the directed special values (50 binary32 values:
                     zeros of both signs, subnormals, the smallest and largest normals,
                     infinities, quiet and signaling NaNs of both signs, overflow and underflow
                     thresholds, halfway cases; 20 integers for the conversions from integers),
                     binary operations every a with every b, the fused forms with four
                     addends per (a, b), operations that round in all five modes, then 2,000
                     halfway cases (ties) per mode, shuffled: about 220,000 operations at full
                     rate with no gaps, backpressure or flush. It also checks the figures: the
                     shortest pipelined latency is FpuPipeLatency = 4 and every pipelined
                     result but those delayed by a divide/sqrt result taking the result
                     register arrives at exactly 4; one pipelined operation accepted per cycle
                     offered; at least one divide or square root ran.
fpu_random           two seeds of 400,000 random operations each (weighted toward add, multiply
                     and the fused forms; 2 % divide/sqrt), operands biased toward exponent-near
                     pairs, cancelling addends, products and quotients near the underflow
                     threshold, float-to-integer operands near the integer range, one request in
                     twenty a halfway case; 10 % request gaps; runs of 1 to 6 cycles on
                     rsp_ready_i, one in five of them backpressure.
fpu_flush            60,000 random operations, 15 % divide/sqrt, with flush_i in about one cycle
                     in 40, gaps, backpressure, and a reset pulse under traffic every 5,000
                     cycles: flushed results never appear, later ones do; at least 1,000
                     operations flushed.
fpu_divsqrt          40,000 operations, half of them divide or square root, mixed with
                     pipelined ones that overtake them, with subnormal, tiny-quotient and special
                     operands, gaps and backpressure: results, the 20-cycle bound, req_ready_o's
                     rules and the result-port priority (at least 50 divide/sqrt results
                     loaded with the last stage full).
fpu_ref_host         the reference against the host (Reference)
fpu_ref_spike        the reference against Spike in five modes (Reference)
===================  ===========================================================================

Cover points
------------

``fpu_coverage``, sampled for every result taken, from the reference's view of the operation;
every bin is reachable and is in the run's coverage file (``make coverage`` reads them):

* ``cg_op_rm``: operation x rounding mode (110 bins of the cross);
* flags by operation and mode: ``cg_flag_fma`` (multiply, the four fused forms and divide x
  mode x NV, OF, UF, NX), ``cg_flag_add`` (add and subtract x mode x NV, OF, NX; an inexact
  tiny sum does not exist, so UF is not a bin), ``cg_flag_dz`` (divide by zero x mode),
  ``cg_flag_sqrt`` (x mode x NV, NX), ``cg_flag_to_int`` (float to int32 and uint32 x mode x
  NV, NX), ``cg_flag_to_fp`` (int32 and uint32 to float x mode with NX), ``cg_flag_cmp`` (min,
  max, the compares with NV);
* special classes: ``cg_class_a`` (every operation with a float operand a x the ten fclass
  classes of a), ``cg_class_b`` (the operations with a float b x class of b), ``cg_class_c``
  (the fused forms x class of c), ``cg_class_res`` (add, subtract, multiply, the fused forms and
  divide x the class of the result, every class but the signaling NaN).

Results
-------

Run on the merged tree of the bench and the unit's RTL, at flow-offload, with coverage
instrumentation (the default ``COVERAGE=1``), by ``make JOBS=2 test TESTS="fpu_directed
fpu_random fpu_flush fpu_divsqrt fpu_ref_host fpu_ref_spike"``: all six pass, 0 errors.

* Processor time of the whole suite, bench build included: 112 s (the bench build 82 s, the
  six tests 30 s), as that command's summary line counts it; the target is about 120 s.
* ``make test_fpu_directed``: 219,992 operations, every pipelined result of a cycle in which
  nothing held offered at FpuPipeLatency = 4 (200,491 results at 4, the others one cycle later
  behind a divide/sqrt result; shortest 4, longest 5); 210,092 pipelined operations accepted in
  213,024 cycles offering one, with 3,341 hold cycles, all of them for a divide/sqrt result
  (one per cycle otherwise); divide and square root 4 to 19 cycles from acceptance to offer
  (bound 20).
* ``make test_fpu_random``: 800,000 operations on two seeds, 0 errors; ``make
  test_fpu_flush``: 60,000 operations, 8,572 dropped by 3,410 flush cycles and 73 by 27
  resets, 0 errors; ``make test_fpu_divsqrt``: 19,850 divides and square roots, 77 of them
  loaded with the last stage full.
* ``make test_fpu_ref_host``: 3,302,085 comparisons with the host, 0 mismatches; ``make
  test_fpu_ref_spike``: 4,000 vectors (785 in RMM) bit-exact with Spike.
* Every bin of the covergroups above is hit by the four bench tests together (944 of 944, read
  from the runs' coverage files with ``verilator_coverage``); of the unit's own line and branch
  points, 245 of 264 are hit. Of the 19 missed, 16 are not reachable at run time and need
  exclusions with their reasons for ``make coverage``: the constant functions of
  ``dl_fpu_csa_tree`` (evaluated at elaboration only) and the ``default`` arm of
  ``dl_fpu_divsqrt``'s state case. The other three are the two clamping arms of
  ``clamp_shift`` in ``dl_fpu_fma_add``, which the directed products of subnormals should
  reach; whether Verilator counts a function called from a continuous assignment there is not
  settled, and the point is listed for the RTL author.

The bench was also run against planted faults in copies of the unit's first RTL version (never
in the product), each caught: tininess detected before rounding (test_fpu_directed and
test_fpu_random: UF set on a result that rounds to 2^-126), RMM rounding ties to even (both),
the pipeline not holding for a divide/sqrt result (test_fpu_directed, test_fpu_random and
test_fpu_divsqrt: req_ready_o, and the unit's own occupancy assertion), a flushed divide not
abandoned (test_fpu_flush: busy_o), FpuLe raising NV only for signaling NaNs
(test_fpu_directed, test_fpu_random).

Not run: ``make coverage`` over the whole project (only the FPU's own runs were read), the
bench at board-mgmt (the unit is off there).

Not covered
-----------

* Rounding modes 5 to 7: the core never issues them (they are illegal instructions there); the
  bench does not send them.
* The unit inside the core (decode, pairing, fcsr, write-port arbitration): not built yet
  (core document, *Integration into the core*).
* board-mgmt: the unit is off there (core document, *Integration into the core*); the bench is
  built at flow-offload only.
* The result of a handshake on the result port in a flush cycle: the bench does not count it as
  taken (the ``flush_i`` row drops an offered result); the specification does not say more.
