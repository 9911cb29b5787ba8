Floating-point unit (``dl_fpu``)
--------------------------------

``dl_fpu`` executes the single-precision instructions of RISC-V Zfinx (RISC-V Unprivileged ISA
manual, chapters "F Standard Extension for Single-Precision Floating-Point" and "Zfinx
Extension") on operands that come from, and results that go to, the integer register file. It is
a unit of its own below ``dl_core``, with its own unit bench. This section is its specification;
the core's side (decode, pairing, hazards, write-port arbitration, fcsr, backup) is in
*Integration into the core* at its end.

Files: ``rtl/core/dl_fpu_pkg.sv`` (operation encoding, request and response structs, flag
positions, latencies), ``rtl/core/dl_fpu.sv`` (top: issue, result port, stall),
``dl_fpu_fma*`` (the fused multiply-add datapath), ``dl_fpu_misc`` (compare, min/max, sign
injection, classify, conversions), ``dl_fpu_divsqrt`` (iterative divide and square root).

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

Handshake rules: ``req_ready_o`` depends on the unit's state and on ``req_i.op`` only (the
iterative unit's busy state), never on ``req_valid_i``; once offered, ``rsp_valid_o`` and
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
  product and aligned addend and the leading-zero anticipation; stage 3 the normalization shift
  and the rounding increment; stage 4 the exception and special-value select into the result
  register. The RTL header of each stage module gives its split.
* FpuDiv and FpuSqrt: one at a time in ``dl_fpu_divsqrt``, radix 4 (two quotient bits per
  cycle) or better, beside the pipelines; ``req_ready_o`` is low for a divide or square root
  while one is in flight or its result waits, and stays high for pipelined operations. A divide
  or square root takes at most 20 cycles from acceptance to its result being offered
  (subnormal operands are normalized first, within that figure).
* Result port: when the pipeline's last stage and a finished divide or square root both hold a
  result, the divide or square root is offered first and the pipeline holds for that cycle. While
  ``rsp_valid_o`` is high and ``rsp_ready_i`` low the pipeline holds (every stage keeps its
  contents; ``req_ready_o`` is low for pipelined operations); the iterative unit finishes into its
  own result register and waits.
* Flags leave with their result and are not accumulated in the unit: the core ORs them into
  fflags when the instruction commits.

Assertions (at the end of ``dl_fpu``): request and result handshakes (an offered result is stable
until taken or flushed), no acceptance of a divide or square root while one is in flight, the
pipeline's occupancy never above its stages, one-hot result-source select.

Integration into the core
~~~~~~~~~~~~~~~~~~~~~~~~~

Not built yet (*Known issues*, features): the decoder, the configuration field that turns the
unit on (on at flow-offload; off at board-mgmt, where the instructions are illegal), pairing (at
most one FP operation per issue pair), the scoreboard of the registers an FP operation will
write, write-port arbitration with the integer pipes, fcsr (frm, fflags; misa.F stays 0 and
mstatus.FS stays 0 under Zfinx), and fcsr in the backup set, the split-lock save and the debug
module's abstract register access.
