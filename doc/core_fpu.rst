Floating-point unit (``dl_fpu``)
--------------------------------

``dl_fpu`` executes the single-precision instructions of RISC-V Zfinx (RISC-V Unprivileged ISA
manual, chapters "F Standard Extension for Single-Precision Floating-Point" and "Zfinx
Extension") on operands that come from, and results that go to, the integer register file. It is
a unit of its own below ``dl_core``, with its own unit bench. This section is its specification;
the core's side (decode, pairing, hazards, write-port arbitration, fcsr, backup) is in
*Integration into the core* at its end.

Files (list ``rtl/core/fpu.f``, after the package and common-cell lists, for ``dl_lzc``):
``rtl/core/dl_fpu_pkg.sv`` (operation encoding, request and response structs, flag
positions, latencies, the stage structs of the fused multiply-add datapath),
``rtl/core/dl_fpu.sv`` (top: issue, result port, stall), ``dl_fpu_fma`` with its stages
``dl_fpu_fma_align``, ``dl_fpu_fma_add`` and ``dl_fpu_fma_norm`` (the fused multiply-add
datapath), ``dl_fpu_misc`` (compare, min/max, sign injection, classify, conversions),
``dl_fpu_divsqrt`` (iterative divide and square root), ``dl_fpu_round`` (rounding and packing,
shared by the three) and ``dl_fpu_csa_tree`` (carry-save reduction). The unit is linted and
elaborated alone by ``make lint-dl_fpu_lint.<P>`` and ``make elab-dl_fpu_lint.<P>`` (it is in
``make lint`` and ``make elab`` as well, since the cluster does not instantiate it yet).

Operations
~~~~~~~~~~

=================================  ===========================================================
operation (``dl_fpu_op_e``)        result
=================================  ===========================================================
FpuAdd, FpuSub                     a + b, a - b
FpuMul                             a * b
FpuMadd, FpuMsub                   (a * b) + c, (a * b) - c, one rounding
FpuNmsub, FpuNmadd                 -(a * b) + c, -(a * b) - c, one rounding
FpuDiv, FpuSqrt                    a / b, sqrt(a)
FpuSgnj, FpuSgnjn, FpuSgnjx        magnitude of a, sign of b / not b / a xor b (no flags, NaN
                                   not canonicalized)
FpuMin, FpuMax                     IEEE 754-2019 minimumNumber / maximumNumber: a NaN operand
                                   gives the other operand, two NaNs give the canonical NaN,
                                   -0 < +0; NV for a signaling NaN operand
FpuEq, FpuLt, FpuLe                1 or 0; a NaN operand gives 0; FpuEq sets NV for a
                                   signaling NaN, FpuLt and FpuLe for any NaN
FpuClass                           the 10-bit fclass.s mask (bit 0 -inf ... bit 9 quiet NaN)
FpuCvtWS, FpuCvtWuS                float to int32 / uint32, rounded by rm; out of range and NaN
                                   saturate as the ISA manual's conversion table says (NaN and
                                   +large: 2^31-1 / 2^32-1; -large: -2^31 / 0) with NV, and no
                                   NX where NV is set
FpuCvtSW, FpuCvtSWu                int32 / uint32 to float, rounded by rm
=================================  ===========================================================

Number format and rules, for every operation: IEEE 754 binary32; subnormal inputs and outputs in
hardware (no flush to zero); every NaN result of an arithmetic operation, a min/max of two NaNs
and a conversion to float is the canonical NaN 0x7FC00000; NaN payloads are not propagated.
Rounding modes ``rm`` (the fcsr.frm encoding): 0 RNE (to nearest, ties to even), 1 RTZ, 2 RDN,
3 RUP, 4 RMM (to nearest, ties away from zero); the core resolves the dynamic mode before issue
and never issues 5 to 7 (they are illegal instructions in the core). Flags ``fflags`` = {NV, DZ,
OF, UF, NX} (bits 4 to 0, the fcsr order). Tininess is detected after rounding, as the ISA manual
requires: UF is set when the result is tiny after rounding and inexact. An exact tiny result
sets no flag. An overflow gives infinity or the largest finite number by the rounding mode, with
OF and NX. DZ only for a finite nonzero dividend over zero. The invalid cases set NV and give the
canonical NaN: a signaling NaN operand of an arithmetic operation, inf - inf in add, subtract
and the addition of a fused operation, 0 * inf in multiply and in the fused operations (also
when c is a quiet NaN), 0 / 0, inf / inf, the square root of a negative number other than -0.
The sign of an exact zero sum is + in every mode but RDN, where it is -; x - x likewise.
sqrt(-0) is -0.

Interface
~~~~~~~~~

``dl_fpu #(Cfg, req_t = dl_fpu_req_t, rsp_t = dl_fpu_rsp_t)``. ``req_t`` carries ``op``, ``rm``
(3 bits), the operands ``a``, ``b``, ``c`` (32 bits each; an operation ignores the ones it does not
name) and ``tag`` (8 bits, returned with the result, not interpreted: the core puts the
destination register there). ``rsp_t`` carries ``value`` (32 bits), ``flags`` (5 bits) and
``tag``.

======================  =======  ===============================================================
port                    dir      meaning
======================  =======  ===============================================================
clk_i, rst_ni           in       core clock, active-low asynchronous reset
req_valid_i             in       an operation is offered
req_i                   in       the operation (``req_t``)
req_ready_o             out      the operation is accepted at this edge when valid and ready
rsp_valid_o             out      a result is offered (from a register)
rsp_o                   out      the result (``rsp_t``, from registers)
rsp_ready_i             in       the result is taken at this edge when valid and ready
flush_i                 in       every operation in flight and an offered result are dropped
                                 at this edge; an operation offered in the same cycle is not
                                 accepted
busy_o                  out      an operation is in flight or a result is offered (for the
                                 core's fence and debug entry)
======================  =======  ===============================================================

Handshake rules: ``req_ready_o`` depends on the unit's state, on ``req_i.op`` (the
iterative unit's busy state), on ``rsp_ready_i`` (the hold below: a held pipeline takes no
pipelined operation) and on ``flush_i`` (low in a flush cycle) only, never on
``req_valid_i``; once offered, ``rsp_valid_o`` and
``rsp_o`` stay until taken or flushed. Results leave in order of completion, not of issue: a
divide or square root can be overtaken by later pipelined operations; the tag tells them apart.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

* Pipelined operations (every operation but FpuDiv and FpuSqrt): one accepted per cycle, the
  result offered ``FpuPipeLatency`` = 4 cycles later: an operation accepted at the end of cycle
  n is on ``rsp_o`` in cycle n + 4 (three stage registers and the result register). The
  compare, min/max, sign-injection, classify and conversion operations are computed in a pipe
  of their own of two stages and wait in two delay registers, so that
  every pipelined operation has the same latency and one result port serves them in order.
* The fused multiply-add datapath, shared by add, subtract, multiply and the four fused
  operations (add and subtract as a * 1.0 + b), is split so that no stage is longer than one
  clk_core cycle at 2.5 ns on the slow ASAP7 corner (a 16x16 multiply takes 1.5 ns there): stage
  1 the 24x24 significand product as partial products reduced to a carry-save pair, split by
  significand halves, and the addend's alignment shift; stage 2 the carry-propagate addition of
  product and aligned addend and the leading-zero count of the sum (counted from the adder's
  output in the same stage rather than anticipated beside the adder: exact, so no one-bit
  correction follows the shift; *Synthesis* below gives the stage's timing); stage 3 the
  normalization shift; stage 4 the rounding increment, the overflow select and the exception and
  special-value select into the result register (the increment is in stage 4 rather than after
  the shift in stage 3: the 77-bit shift, the one-bit correction and a 31-bit increment in
  series are longer than the cycle, and stage 4 had only a select). The RTL header of each stage module gives its split.
* FpuDiv and FpuSqrt: one at a time in ``dl_fpu_divsqrt``, radix 4 (two quotient bits per
  cycle) or better, beside the pipelines; ``req_ready_o`` is low for a divide or square root
  while one is in flight or its result waits in the iterative unit's own result register (from
  the cycle after that result moves into the result port's register, a result still offered
  there does not block the next divide), and stays high for pipelined operations (subject to
  the hold below). A divide
  or square root takes at most 20 cycles from acceptance to its result being offered
  (subnormal operands are normalized first, within that figure). As built: a divide accepted
  at the end of cycle n is offered in cycle n + 19, a square root in n + 18, a special result
  (NaN, infinity, zero, invalid, divide by zero) in n + 4, each when the result register is
  free; the next divide or square root is accepted from the cycle after the result is taken.
* Result port: when the pipeline's last stage (stage register 3) and a finished divide or
  square root both hold a result and the result register is free, the divide or square root is
  loaded into the result register first and the pipeline holds for that cycle. While
  ``rsp_valid_o`` is high and ``rsp_ready_i`` low the pipeline holds (every stage keeps its
  contents; ``req_ready_o`` is low for pipelined operations); the iterative unit finishes into its
  own result register and waits.
* Flags leave with their result and are not accumulated in the unit: the core ORs them into
  fflags when the instruction commits.

Assertions (at the end of ``dl_fpu``): request and result handshakes (an offered result is stable
until taken or flushed), no acceptance of a divide or square root while one is in flight, the
pipeline's occupancy never above its stages, one-hot result-source select.

Microarchitecture
~~~~~~~~~~~~~~~~~

Operation encoding: ``dl_fpu_op_e`` in ``dl_fpu_pkg`` numbers the operations in the order of
the table above, FpuAdd = 0 to FpuCvtSWu = 21; ``rm`` and the flags use the fcsr encodings
(``FpuRne`` to ``FpuRmm``, ``FlagNv`` = 4 to ``FlagNx`` = 0).

Pipeline control (``dl_fpu``): three stage valid bits and, per stage, whether it holds a
``dl_fpu_misc`` or a ``dl_fpu_fma`` operation; each datapath loads its stage registers only for
its own operations (enables, no reset), so that the other one's registers keep their contents.
The whole pipeline advances when the result register is free (empty, or taken in this cycle)
and a finished divide or square root does not claim it while the last stage is full; otherwise
every stage holds. The result register is loaded from the divide/square-root result register
first, else from the last stage.

Fused multiply-add datapath. The operation becomes (x * y) + z: add and subtract take y = 1.0
and z = b (negated for subtract), multiply takes z = 0 with the product's own sign (so that an
exact zero product keeps its sign in every mode), the negated forms flip the product's or the
addend's sign. The significands (24 bits, a leading 0 for subnormals, whose exponent counts as
1) meet in a 76-bit sum field with a carry bit above it: the product at bits 49 to 2, the addend
starting at bits 75 to 52 and shifted right by 27 - (addend exponent - product exponent),
clamped to 0 and 76, the bits shifted below the field ORed into a sticky bit. A zero product
takes the smallest exponent, so that the addend anchors the result. Stage 2 forms product +
addend, or product - addend without the carry-in when the sticky bit is set (the floor of the
exact difference), and addend - product beside it; the second is taken when the first shows the
addend larger (the sign flips; a shifted-out addend is always below the product, so the sticky
bit is clear then). Normalization (stage 3) is anchored at the product when the addend
exponent is at most the product's (at most two above it in a subtraction): the shift by the
leading-zero count of the low 51 bits, limited by the exponent so that a subnormal result
stops at exponent 0; otherwise at the addend, by undoing its alignment shift. A one-bit
correction puts the leading bit in place. An exact zero sum is -0 only in RDN with differing
signs, or when both terms are zeros of the same negative sign.

Rounding (``dl_fpu_round``, in the fused datapath's stage 4, the integer-to-float stage 2 and
the divide's round cycle): the significand with two round bits and a sticky bit, already
shifted into the subnormal range where the exponent requires it; the increment adds into the
packed exponent and fraction, so that a carry moves to the next binade. Tininess after rounding:
a result in the subnormal range is tiny unless its all-ones fraction, rounded once more with
the first round bit as its last kept bit (an unbounded exponent), reaches 2^-126.

Divide and square root (``dl_fpu_divsqrt``): restoring radix-4 recurrences with the three trial
subtractions side by side and the digit from their signs. Divide: remainder r0 = a, divisor
2b (both normalized significands), so r < 2b throughout; 14 digits give floor(a * 2^27 / b) in
[2^26, 2^28), a 24-bit significand with two round bits, and the final remainder's OR as sticky
bit. Square root: the radicand a or 2a (an odd unbiased exponent), followed by zeros, four bits
per digit, 13 digits of root in [2^25, 2^26). A normalize cycle normalizes the quotient by one
bit and shifts a subnormal quotient right by 1 - exponent (bits shifted out join the sticky
bit); a round cycle rounds (the two in one cycle are longer than the clock period).

Assertions: ``dl_fpu`` carries those listed above, the occupancy as a count of pipelined
operations accepted and not yet in the result register (it equals the number of stage valid
bits and never exceeds three), the hold (a held pipeline keeps its valid bits), no acceptance in
a flush cycle and a known operation whenever one is offered; ``dl_fpu_divsqrt`` checks its own
start while busy, its waiting result's stability, a take only of a waiting result and a
normalized divisor while it iterates.

Synthesis
~~~~~~~~~

Target: clk_core 400 MHz (2.5 ns) at the slow ASAP7 corner. Measured by ``make SYN_THREADS=1
synth-dl_fpu`` (flow synthesis of ``dl_fpu_lint`` at Preset 0, then OpenSTA with the project's
constraints: ideal clocks, no wires, input and output delays of 30 % of the period; ``dl_fpu``
is in ``SYN_UNITS``, so ``make synth`` runs it too), on the RTL of this section as committed
with it:

=====================================  ====================================================
figure                                 ``make SYN_THREADS=1 synth-dl_fpu``
=====================================  ====================================================
cells, area                            15,287 cells, 1,853.8 um2 (sequential 346.9 um2),
                                       951 flip-flops
worst setup slack                      +469.3 ps, 0 failing endpoints: the target is met
worst path                             input to register, 25 levels: ``req_i`` (an operand
                                       bit, arriving at 750 ps) through the addend alignment
                                       into the fused datapath's stage-1 register
register to register                   +1,154.6 ps, 24 levels (stage-1 register to stage-2
                                       register of the fused datapath: the carry-save level,
                                       the 77-bit adder, the select and the leading-zero count)
register to output / input to output   +1,414.2 ps (divide state to ``req_ready_o``) /
                                       +727.5 ps (``req_i.op`` to ``req_ready_o``)
=====================================  ====================================================

The 24x24 significand product is built from partial products and carry-save trees, not from a
``*`` operator; with 1.15 ns left on the worst register-to-register stage, a stage could carry
more logic, but the split is kept as specified. Not run: the board-mgmt preset (``make
synth-bm-dl_fpu``; the unit is off there once integrated) and layout.

What was run
~~~~~~~~~~~~

``make lint-dl_fpu_lint.0`` and ``make lint-dl_fpu_lint.1`` (Verilator -Wall and slang), ``make
elab-dl_fpu_lint.0`` and ``.1`` (Yosys: no latch, loop, undriven or multiply driven net),
``make lint-format``: clean. ``make SYN_THREADS=1 synth-dl_fpu``: timing met (*Synthesis*).
The unit bench (``dv/fpu/``, *Test plan*) is written from this specification, independently of
the RTL; its results are in the test plan, not here. Debugging runs against an exact
rational-arithmetic model outside the project are not a test of the project and are not counted
as verification.

Integration into the core
~~~~~~~~~~~~~~~~~~~~~~~~~

Not built yet (*Known issues*, features): the decoder, the configuration field that turns the
unit on (on at flow-offload; off at board-mgmt, where the instructions are illegal), pairing (at
most one FP operation per issue pair), the scoreboard of the registers an FP operation will
write, write-port arbitration with the integer pipes, fcsr (frm, fflags; misa.F stays 0 and
mstatus.FS stays 0 under Zfinx), and fcsr in the backup set, the split-lock save and the debug
module's abstract register access.
