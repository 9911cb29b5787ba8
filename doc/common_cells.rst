Common cells
============

The common cells in ``rtl/common/`` are the small building blocks every unit uses: FIFOs, clock
crossings, synchronizers, the reset synchronizer, the clock gate, the RAM wrappers, an arbiter,
counters, the SECDED codec and the response register of a register-bus target. Each cell is one
module in a file of the same name. The file list is ``rtl/common/common.f``. It holds the common
cells only (with ``dl_ram_pkg``, the technology table of the RAM wrappers, first), so users also
read the package list ``rtl/pkg/pkg.f``. The simulation models of the ASAP7 memory macros are
listed separately in ``rtl/common/tech_models.f``. Simulation and lint read them. Synthesis for
ASAP7 does not: it uses the macros' black boxes, LEF and Liberty files.

General rules, true of every cell unless its section says otherwise:

- Clock ``clk_i`` (rising edge) and active-low asynchronous reset ``rst_ni``. Control state is
  reset. Storage and data registers are not reset and have enables, so their contents are
  undefined until written. Nothing relies on initial values.
- A valid/ready handshake transfers one item in every cycle where valid and ready are both high
  at the rising edge. Once a producer raises valid, it keeps valid high and the payload stable
  until ready. Where a cell is the consumer, this rule is asserted on its inputs. Where a cell is
  the producer, the cell keeps the rule itself, and that is asserted too. Ready may depend on
  nothing but registers (stated per cell) and may be high without valid.
- A payload is carried as ``parameter type data_t = logic``. Any packed type is allowed.
- Parameters are checked at elaboration: an illegal value stops elaboration with ``$fatal``.
- Assertions are concurrent SVA at the end of each module, inside ```ifndef SYNTHESIS``. They are
  disabled while the relevant reset is asserted (``disable iff (!rst_ni)``). A combinational
  cell whose assertion is about its users' state (``dl_onehot_to_bin``: the one-hot input is a
  grant or a hit vector, undefined before reset) takes a clock and a reset for the assertion
  alone and checks it at the clock edge once reset is released. A combinational cell whose
  assertion holds for every input value (``dl_secded_dec``: a single and a double error are
  never flagged together) uses a deferred immediate assertion (``assert final``): it cannot
  fire before reset, whatever the inputs. Verilator
  counts a reset used in ``disable iff`` as a synchronous use of an asynchronous reset
  (SYNCASYNCNET). Each reset port that this hits carries a ``lint_off`` comment with that
  reason.
- "Cycle *t*" means the clock cycle that ends at rising edge *t*. "Registered" means the output
  comes from a flop in the cell with no logic from inputs in between.

.. contents::
   :local:

dl_fifo_sync
------------

Function
  Synchronous first-in first-out buffer of ``Depth`` entries of ``data_t``, held in flops. Any
  depth of one or more is allowed, not only powers of two: the read and write pointers wrap
  by comparison with ``Depth - 1``, not by modulo. There is a synchronous flush. For buffers
  over about 4,096 bits, users build their own FIFO on ``dl_ram_1r1w``.

Parameters

  ===============  ====  =======  ==================================================
  name             type  default  meaning
  ===============  ====  =======  ==================================================
  ``data_t``       type  logic    payload type
  ``Depth``        int   4        entries, >= 1
  ``FallThrough``  bit   0        1: an item pushed while the FIFO is empty is
                                  presented at the pop side in the same cycle
  ===============  ====  =======  ==================================================

  Derived: ``UsageBits = $clog2(Depth + 1)``.

Ports

  ==================  ===  ============  ================================================
  name                dir  width         meaning
  ==================  ===  ============  ================================================
  ``clk_i``           in   1             clock
  ``rst_ni``          in   1             asynchronous reset, active low: empties the FIFO
  ``flush_i``         in   1             synchronous flush: empties the FIFO at this edge
  ``push_valid_i``    in   1             push side valid
  ``push_ready_o``    out  1             push side ready: the FIFO is not full
  ``push_data_i``     in   ``data_t``    push side payload
  ``pop_valid_o``     out  1             pop side valid: the FIFO holds an item (or, with
                                         FallThrough, an item falls through)
  ``pop_ready_i``     in   1             pop side ready
  ``pop_data_o``      out  ``data_t``    pop side payload: the oldest item
  ``usage_o``         out  UsageBits     number of items stored, 0 .. Depth
  ==================  ===  ============  ================================================

Behaviour and latency
  - ``push_ready_o = (usage_o != Depth)``. It is registered and does not depend on
    ``pop_ready_i``: a full FIFO takes no push even in a cycle where it is popped. A
    ``Depth = 1`` FIFO therefore moves at most one item every two cycles in its normal mode.
  - FallThrough = 0: an item pushed in cycle *t* can be popped in cycle *t + 1* at the earliest.
    ``pop_valid_o = (usage_o != 0)``, and ``pop_valid_o`` and ``pop_data_o`` are registered
    (``pop_data_o`` through the read multiplexer of the storage).
  - FallThrough = 1: while the FIFO is empty (``usage_o == 0``), ``pop_valid_o = push_valid_i``
    and ``pop_data_o = push_data_i`` in the same cycle. If ``pop_ready_i`` is high too, the item
    passes through and is not stored (``usage_o`` stays 0). If not, it is stored as usual. When
    the FIFO is not empty, it behaves as with FallThrough = 0. There is a combinational path
    from ``push_valid_i`` and ``push_data_i`` to ``pop_valid_o`` and ``pop_data_o``. There is
    never a path from ``pop_ready_i`` to ``push_ready_o``.
  - A push and a pop in the same cycle leave ``usage_o`` unchanged.
  - ``usage_o`` is registered: the number of items stored after the previous edge.
  - ``flush_i`` high at an edge sets ``usage_o`` to 0 and drops every stored item and any push
    in that cycle. ``flush_i`` does not affect the outputs in its own cycle. A pop handshake in the
    flush cycle still delivers ``pop_data_o`` to the consumer, including a fall-through item.

Assertions
  - no push when full (a push handshake never happens while ``usage_o == Depth``);
  - no pop when empty (a pop handshake only while ``usage_o != 0`` or through fall-through);
  - ``usage_o <= Depth`` (only where ``usage_o`` can encode larger values);
  - push side: ``push_valid_i && !push_ready_o`` implies ``push_valid_i`` and a stable
    ``push_data_i`` in the next cycle, unless ``flush_i`` is high;
  - pop side: ``pop_valid_o && !pop_ready_i`` implies ``pop_valid_o`` and a stable
    ``pop_data_o`` in the next cycle, unless ``flush_i`` is high. With FallThrough on an empty
    FIFO this holds only if the push side keeps the rule, and it does.

dl_fifo_async
-------------

Function
  Asynchronous (dual-clock) FIFO of ``2**DepthLog2`` entries. It uses gray-coded pointers, each
  bit synchronized with ``dl_sync``. The storage is in flops: the source domain writes it, and
  the destination domain reads it through a multiplexer. It has full throughput: one push per
  source cycle while not full, and one pop per destination cycle while not empty.

Parameters

  ===============  ====  =======  ========================================================
  name             type  default  meaning
  ===============  ====  =======  ========================================================
  ``data_t``       type  logic    payload type
  ``DepthLog2``    int   2        log2 of the number of entries, >= 1 (depth 2 or more)
  ``SyncStages``   int   2        synchronizer flops per pointer bit, 2 or 3
  ===============  ====  =======  ========================================================

Ports

  ================  ===  ==========  ========================================================
  name              dir  width       meaning
  ================  ===  ==========  ========================================================
  ``src_clk_i``     in   1           source (push) clock
  ``src_rst_ni``    in   1           source reset, active low, asynchronous
  ``src_valid_i``   in   1           push valid
  ``src_ready_o``   out  1           push ready: the FIFO is not full, as seen by the source
  ``src_data_i``    in   ``data_t``  push payload
  ``dst_clk_i``     in   1           destination (pop) clock
  ``dst_rst_ni``    in   1           destination reset, active low, asynchronous
  ``dst_valid_o``   out  1           pop valid: the FIFO is not empty, as seen by the
                                     destination
  ``dst_ready_i``   in   1           pop ready
  ``dst_data_o``    out  ``data_t``  pop payload, the oldest item
  ================  ===  ==========  ========================================================

Behaviour and latency
  - Pointers are ``DepthLog2 + 1`` bits: binary and gray copies in each domain, all registered.
    The write pointer (gray) crosses to the destination and the read pointer (gray) crosses to
    the source, each through ``SyncStages`` flops per bit.
  - ``src_ready_o`` and ``dst_valid_o`` are computed from registers only (no combinational
    path from any input). Empty: the read gray pointer equals the synchronized write gray
    pointer. Full: the write gray pointer equals the synchronized read gray pointer with its
    two top bits inverted.
  - Latency: an item pushed at source edge *t* is visible (``dst_valid_o`` high) after
    ``SyncStages`` destination edges following the write pointer update, with up to one more
    destination cycle of phase uncertainty. A slot freed by a pop reaches ``src_ready_o`` after
    ``SyncStages`` source edges likewise.
  - Throughput: with both sides unblocked, one item per cycle of the slower clock, provided the
    depth covers the round trip of a pointer through both synchronizers (about
    ``2 * (SyncStages + 1)`` cycles plus phase). A shallower FIFO still works correctly, but it
    stalls the source while freed slots travel back.
  - Reset: the two resets must be asserted together (they may deassert at different times, each
    synchronous to its own clock, as ``dl_rst_sync`` does). Resetting one side alone while the
    other holds items is not supported.
  - CDC constraints for layout: every path from one clock to the other, the pointer paths into
    the first synchronizer flop and the storage-to-``dst_data_o`` path, needs a maximum delay of
    the shorter of the two clock periods. A gray pointer is read correctly only while the skew
    between its bits is under one period of its source clock: a bit that changes at source edge
    *t* on a long path and the next bit that changes at *t* + one period on a short path could
    otherwise arrive together, and the destination would sample the code of a pointer two steps
    ahead (the read side would take an entry not yet written). Every pointer bit's path under
    one source period bounds that skew. The storage entry is written at least one source edge
    before its write pointer update leaves the source domain, so with the storage path under one
    destination period it is stable for ``SyncStages`` destination cycles before it is read.

Assertions
  no push when full (source domain); no pop when empty (destination domain); source valid and
  payload stable until ready; ``dst_valid_o`` and ``dst_data_o`` stable until ``dst_ready_i``;
  each gray pointer changes in at most one bit per cycle of its own clock.

dl_sync
-------

Function
  Multi-flop synchronizer for one bit: the technology wrapper for every synchronizer in the
  design. Multi-bit values are synchronized one bit per instance, and only where a change of
  at most one bit at a time (gray code) or a handshake makes that safe.

Parameters

  ==============  =====  =======  ==========================================================
  name            type   default  meaning
  ==============  =====  =======  ==========================================================
  ``Stages``      int    2        flops in series, >= 2
  ``ResetValue``  logic  0        value of every flop while ``rst_ni`` is low
  ==============  =====  =======  ==========================================================

Ports

  ==========  ===  =====  ==================================================================
  name        dir  width  meaning
  ==========  ===  =====  ==================================================================
  ``clk_i``   in   1      destination clock
  ``rst_ni``  in   1      asynchronous reset, active low: every flop to ``ResetValue``
  ``d_i``     in   1      asynchronous input
  ``q_o``     out  1      synchronized output, registered
  ==========  ===  =====  ==================================================================

Latency
  ``q_o`` follows ``d_i`` after ``Stages`` rising edges of ``clk_i`` (``Stages - 1`` to
  ``Stages`` cycles after an asynchronous change, depending on phase).

Assertions
  none beyond the parameter check. The cell's flops carry the name ``sync_q`` for CDC tools.

dl_rst_sync
-----------

Function
  Reset synchronizer. It asserts the output reset asynchronously with the input reset and
  deasserts it synchronously, ``Stages`` clock edges after the input reset is released.
  ``test_mode_i`` bypasses it: the output then equals the input reset.

Parameters

  ==========  ====  =======  ===============================================================
  name        type  default  meaning
  ==========  ====  =======  ===============================================================
  ``Stages``  int   2        flops in series, >= 2
  ==========  ====  =======  ===============================================================

Ports

  ===============  ===  =====  =============================================================
  name             dir  width  meaning
  ===============  ===  =====  =============================================================
  ``clk_i``        in   1      clock of the domain being reset
  ``rst_ni``       in   1      asynchronous input reset, active low
  ``test_mode_i``  in   1      1: ``rst_no = rst_ni`` (scan test)
  ``rst_no``       out  1      synchronized reset, active low
  ===============  ===  =====  =============================================================

Behaviour and latency
  ``rst_ni`` low forces ``rst_no`` low at once. After ``rst_ni`` rises, ``rst_no`` rises at the
  ``Stages``-th rising edge of ``clk_i``. The chain is a ``dl_sync`` with ``ResetValue = 0`` and
  ``d_i = 1``. The test-mode multiplexer is the only logic on the output.

Assertions
  With test mode off, if ``rst_ni`` is low at two consecutive rising edges of ``clk_i``, then
  ``rst_no`` is low at the second. The check starts at the second edge because flops have no
  defined value before the first edge in simulation with random initial state.

dl_clock_gate
-------------

Function
  Glitch-free clock gate: the wrapper for every clock gate in the design. The behaviour is that
  of an integrated clock-gating cell: a latch, transparent while ``clk_i`` is low, holds
  ``en_i | test_en_i``, and the output is ``clk_i`` AND the latched enable.

Parameters
  none.

Ports

  ===============  ===  =====  =============================================================
  name             dir  width  meaning
  ===============  ===  =====  =============================================================
  ``clk_i``        in   1      clock
  ``en_i``         in   1      functional enable, sampled while ``clk_i`` is low
  ``test_en_i``    in   1      forces the clock on (scan test)
  ``clk_o``        out  1      gated clock
  ===============  ===  =====  =============================================================

Behaviour and latency
  An enable that is high before a rising edge of ``clk_i`` (it meets setup to that edge, as a
  flop's input would) lets that whole high phase through. Changes of ``en_i`` while ``clk_i`` is
  high take effect from the next rising edge. ``clk_o`` never glitches.

Technology mapping
  - Default (simulation, lint, generic synthesis): a behavioural model. An ``always_latch``
    holds ``en_latched = en_i | test_en_i`` while ``clk_i`` is low, and ``clk_o = clk_i &
    en_latched``. **This latch is intentional.** It is the only latch in the design. The
    ``make elab`` latch check accepts latches inside module ``dl_clock_gate`` and no others.
  - With ```define DL_ASAP7`` the module instantiates the ASAP7 cell ``ICGx1_ASAP7_75t_R``
    instead, as instance ``u_icg``, with pins ``CLK`` (clock), ``ENA`` (enable), ``SE`` (scan
    enable, driven by ``test_en_i``) and ``GCLK`` (gated clock). These are the pin names of its
    Liberty model (asap7sc7p5t SEQ RVT library). The model is a ``latch_posedge_precontrol``
    integrated clock-gating cell: ``GCLK = CLK & IQ``, where the latch ``IQ`` holds
    ``ENA | SE``. ASAP7 synthesis defines ``DL_ASAP7`` and reads the standard-cell Liberty
    files, which provide the cell. Simulation and lint leave it undefined.

Assertions
  none. The cell has no clock domain of its own in which to check.

dl_ram_1p
---------

Function
  Single-port synchronous RAM of ``Words`` words of ``Width`` bits: the technology wrapper for
  every one-port array. Arrays of at most 4,096 bits (``Words * Width <= 4096``) are flops.
  Larger arrays are built from ASAP7 fakeram macros, tiled in depth and width, in the geometry
  chosen at elaboration (see the mapping below). There is no byte mask: the macros have none.
  A partial write is a read-modify-write in the user.

Parameters

  ===========  ====  =======  ==============================================================
  name         type  default  meaning
  ===========  ====  =======  ==============================================================
  ``Words``    int   256      words, >= 2
  ``Width``    int   32       bits per word, >= 1
  ===========  ====  =======  ==============================================================

  Derived: ``AddrBits = $clog2(Words)``.

Ports

  ===========  ===  ========  ==================================================================
  name         dir  width     meaning
  ===========  ===  ========  ==================================================================
  ``clk_i``    in   1         clock
  ``rst_ni``   in   1         asynchronous reset, active low: clears the output-hold control
                              of the macro implementation (contents are never reset); the
                              flop implementation uses it only in assertions
  ``req_i``    in   1         request (enable): a read, or a write if ``we_i``
  ``we_i``     in   1         write enable, qualified by ``req_i``
  ``addr_i``   in   AddrBits  word address, < ``Words``
  ``wdata_i``  in   Width     write data
  ``rdata_o``  out  Width     read data
  ===========  ===  ========  ==================================================================

Behaviour and latency
  - A request in cycle *t* (``req_i`` high at edge *t*) with ``we_i`` low reads word
    ``addr_i``. The data is on ``rdata_o`` in cycle *t + 1*, after edge *t*.
  - A request with ``we_i`` high writes ``wdata_i`` to word ``addr_i`` at edge *t*.
  - **Read-first**: a write request also updates ``rdata_o``. In cycle *t + 1* it shows the
    word's old contents from before the write.
  - ``rdata_o`` holds its value in every cycle without a request, until the next request. The
    wrapper has its own hold register, so it does not rely on the macro output holding.
  - ``rdata_o`` is undefined until the first request after reset, and a word is undefined until
    it is first written.
  - An address of ``Words`` or more is illegal (asserted). A read from such an address returns
    undefined data, and a write to it may change any word.

Technology mapping
  For arrays over 4,096 bits, each candidate macro of depth *D* and width *W* needs
  ``ceil(Words / D) * ceil(Width / W)`` instances (tiles). The wrapper picks the candidate with
  the **smallest placed footprint**: instances times (macro width + 4 um) times (macro height +
  4 um), which counts the flow's 2 um placement halo on each side. Ties go to the fewer wasted
  bits (instances * D * W - Words * Width). Fewest wasted bits alone is the wrong rule. For a
  2048x32 bank it picks eight 256x32 macros (no waste), and their halos and periphery take more
  area than one 2048x39 (4,549 um2 against 4,151 um2 with halos). Depth tiles are selected by
  the address bits above ``log2(D)``: every macro depth is a power of two, so there is no divide.
  The unused top bits of the last width tile are written with zeros and ignored. The read
  multiplexer uses the tile selection registered with the request.

  Candidates: ``fakeram7_128x64``, ``fakeram7_2048x39``, ``fakeram7_256x256``,
  ``fakeram7_256x32``, ``fakeram7_256x34``, ``fakeram7_64x21``, ``fakeram7_64x25``,
  ``fakeram7_64x256``, ``fakeram7_64x28``, ``fakeram_256x128``, ``fakeram_256x64``,
  ``fakeram_32x46``, ``fakeram_512x8``, ``fakeram_64x20``, ``fakeram_64x22``. Each has the pins
  ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and ``rd_out``, all active high. The
  wrapper drives ``ce_in = req_i`` (for the selected depth tile), ``we_in = we_i`` and ``clk =
  clk_i``.

  Mapping of the geometries the design uses, and of a few others for reference:

  ==========  ===============================  ==========  ===========  ========================
  geometry    macro                            tiles       wasted bits  use
                                               (d x w)
  ==========  ===============================  ==========  ===========  ========================
  2048x32     fakeram7_2048x39                 1 x 1       14,336       flow-offload bank
  256x32      fakeram7_256x32                  1 x 1       0            board-mgmt bank; board-mgmt
                                                                        L1 way (1 KiB, 32 bits)
  256x128     fakeram_256x128                  1 x 1       0            flow-offload L1 data way
  256x64      fakeram_256x64                   1 x 1       0            (64-bit 2 KiB array)
  128x64      fakeram7_128x64                  1 x 1       0            flow-offload L0; board-mgmt
                                                                        L1 way (1 KiB, 64 bits)
  2048x39     fakeram7_2048x39                 1 x 1       0            (reference)
  512x32      fakeram7_256x32                  2 x 1       0            (reference)
  1024x32     fakeram7_256x32                  4 x 1       0            (reference)
  4096x32     fakeram7_2048x39                 2 x 1       28,672       (reference)
  256x39      fakeram_256x64                   1 x 1       6,400        (reference)
  128x32      fakeram7_128x64                  1 x 1       4,096        (reference)
  ==========  ===============================  ==========  ===========  ========================

  The models in ``rtl/common/tech/<macro>.sv`` (list ``rtl/common/tech_models.f``) follow the
  platform's behaviour for these macros. On a rising ``clk`` with ``ce_in`` high, a write
  stores ``wd_in`` and ``rd_out`` takes the addressed word's old contents (read-first). With
  ``ce_in`` low, ``rd_out`` becomes unknown (``'x``), and the wrapper never uses it then.

Assertions
  ``req_i`` known (not X) in every cycle out of reset, and ``we_i`` and ``addr_i`` known with a
  request; ``addr_i < Words`` on every request (checked where ``Words`` is not a power of two).

dl_ram_1r1w
-----------

Function
  RAM with one write port and one read port on the same clock: the technology wrapper for every
  two-port array. Arrays of at most 4,096 bits are flops. Larger arrays are built from ASAP7
  fakeregfile macros, tiled in depth and width, chosen by the same footprint rule as
  ``dl_ram_1p``.

Parameters

  ===========  ====  =======  ==============================================================
  name         type  default  meaning
  ===========  ====  =======  ==============================================================
  ``Words``    int   64       words, >= 2
  ``Width``    int   64       bits per word, >= 1
  ===========  ====  =======  ==============================================================

  Derived: ``AddrBits = $clog2(Words)``.

Ports

  ==============  ===  ========  ===============================================================
  name            dir  width     meaning
  ==============  ===  ========  ===============================================================
  ``clk_i``       in   1         clock of both ports
  ``rst_ni``      in   1         asynchronous reset, active low (output-hold control of the
                                 macro implementation; assertions)
  ``wr_en_i``     in   1         write request
  ``wr_addr_i``   in   AddrBits  write address, < ``Words``
  ``wr_data_i``   in   Width     write data
  ``rd_en_i``     in   1         read request
  ``rd_addr_i``   in   AddrBits  read address, < ``Words``
  ``rd_data_o``   out  Width     read data
  ==============  ===  ========  ===============================================================

Behaviour and latency
  - A write request at edge *t* stores ``wr_data_i`` at ``wr_addr_i``.
  - A read request at edge *t* puts word ``rd_addr_i`` on ``rd_data_o`` in cycle *t + 1*.
    ``rd_data_o`` holds that value until the next read request. It is undefined until the first
    read request after reset.
  - **Read during write to the same address: bypass (new data).** If ``wr_en_i`` and
    ``rd_en_i`` are both high at edge *t* with ``wr_addr_i == rd_addr_i``, then ``rd_data_o``
    in cycle *t + 1* is ``wr_data_i`` of cycle *t*. The wrapper implements this itself: it
    registers the address match and the write data, and does not depend on the macro's
    collision behaviour.
  - Out-of-range addresses are illegal (asserted).

Technology mapping
  Candidates: ``fakeregfile_128x64``, ``fakeregfile_64x64`` and ``fakeregfile_32x46``. Pins:
  ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in`` (write port), ``rclk``,
  ``ren_in``, ``raddr_in`` and ``rdata_out`` (read port), all active high. Both clocks are
  ``clk_i`` and ``wmask_in`` is all ones.

  ==========  =====================  ==========  ===========
  geometry    macro                  tiles       wasted bits
                                     (d x w)
  ==========  =====================  ==========  ===========
  128x64      fakeregfile_128x64     1 x 1       0
  64x64       fakeregfile_64x64      1 x 1       0
  32x46       fakeregfile_32x46      1 x 1       0
  256x64      fakeregfile_128x64     2 x 1       0
  64x128      fakeregfile_64x64      1 x 2       0
  128x32      fakeregfile_128x64     1 x 1       4,096
  512x32      fakeregfile_128x64     4 x 1       16,384
  ==========  =====================  ==========  ===========

  Models: on a rising ``wclk`` with ``wen_in`` high, bits with ``wmask_in`` high take
  ``wdata_in``. On a rising ``rclk`` with ``ren_in`` high, ``rdata_out`` takes the word's
  contents before any write at the same edge. With ``ren_in`` low, ``rdata_out`` becomes
  unknown.

Assertions
  ``wr_en_i`` and ``rd_en_i`` known in every cycle out of reset, and each address known with
  its request; addresses ``< Words`` on every request (checked where ``Words`` is not a power of
  two).

dl_ram_pkg, dl_ram_1p_macro and dl_ram_1r1w_macro
-------------------------------------------------

These are the technology parts of the RAM wrappers. Only ``dl_ram_1p`` and ``dl_ram_1r1w``
instantiate them.

- ``dl_ram_pkg`` (package, no logic): ``FlopMaxBits = 4096``; the macro halo ``MacroHaloNm =
  2000``; the enums ``dl_ram_1p_macro_e`` (``Fakeram7_128x64`` ... ``Fakeram_64x22``, in the
  order of the candidate list above, values 0 to 14) and ``dl_ram_1r1w_macro_e``
  (``Fakeregfile_128x64 = 0``, ``Fakeregfile_64x64 = 1``, ``Fakeregfile_32x46 = 2``); the
  geometry functions ``ram_1p_geometry`` and ``ram_1r1w_geometry`` (depth, width, and the placed
  size in nm from each LEF); the tiling functions ``ram_depth_tiles`` and ``ram_width_tiles``;
  ``ram_footprint`` and ``ram_waste``; and the selection functions ``ram_1p_pick`` and
  ``ram_1r1w_pick``, evaluated at elaboration.
- ``dl_ram_1p_macro #(Macro, MacroDepth, MacroWidth)``: one instance of the selected fakeram
  macro, ports ``clk_i``, ``ce_i``, ``we_i``, ``addr_i``, ``wdata_i`` and ``rdata_o``.
  ``MacroDepth`` and ``MacroWidth`` must match the macro (elaboration check).
- ``dl_ram_1r1w_macro #(Macro, MacroDepth, MacroWidth)``: one instance of the selected
  fakeregfile macro, ports ``clk_i``, ``wr_en_i``, ``wr_addr_i``, ``wr_data_i``, ``rd_en_i``,
  ``rd_addr_i`` and ``rd_data_o``. Both macro clocks are ``clk_i`` and ``wmask_in`` is all ones.

Instance paths, for forcing or inspecting a tile in a test, are ``gen_macros.gen_depth[d]``
``.gen_width[w].u_tile.gen_<macro>.u_macro``. The flop implementations keep the array in
``gen_flops.mem_q``.

dl_rr_arb
---------

Function
  Round-robin arbiter among ``NumReq`` requesters. The grant is combinational from the requests.
  The priority pointer moves only when a grant is accepted (``valid_o && ready_i``). The search
  is one priority encoder over a double-width vector: the requests masked by a thermometer
  mask (positions at or after the pointer), then the unmasked requests. There is no loop over
  the requesters.

Parameters

  ==============  ====  =======  ===============================================================
  name            type  default  meaning
  ==============  ====  =======  ===============================================================
  ``NumReq``      int   4        requesters, >= 1
  ``LockGrant``   bit   0        1: a grant that is not accepted is held in the next cycle
  ==============  ====  =======  ===============================================================

  Derived: ``IdxBits = (NumReq > 1) ? $clog2(NumReq) : 1``.

Ports

  ==============  ===  ========  ================================================================
  name            dir  width     meaning
  ==============  ===  ========  ================================================================
  ``clk_i``       in   1         clock
  ``rst_ni``      in   1         asynchronous reset, active low: pointer to requester 0
  ``req_i``       in   NumReq    requests
  ``ready_i``     in   1         the granted request is accepted in this cycle
  ``gnt_o``       out  NumReq    grant, one-hot, or zero when there is no request
  ``gnt_idx_o``   out  IdxBits   index of the granted requester (0 when none)
  ``valid_o``     out  1         some requester is granted (``|gnt_o``)
  ==============  ===  ========  ================================================================

Behaviour and latency
  - The pointer *P* (reset 0) names the requester with the highest priority. The grant goes to
    the first requester with ``req_i`` high in the order *P*, *P+1*, ..., ``NumReq-1``, 0, ...,
    *P-1*.
  - When ``valid_o && ready_i`` at an edge, *P* becomes the granted index plus one, wrapping
    to 0 after ``NumReq - 1``. Without ``ready_i``, *P* stays.
  - ``LockGrant = 0``: the grant follows the requests combinationally in every cycle, and a
    new request may change it while ``ready_i`` is low.
  - ``LockGrant = 1``: when ``valid_o && !ready_i`` at an edge, the next cycle repeats the same
    grant, whatever the other requests. The requester must keep its request (asserted). If it
    drops the request anyway, the lock is released, and the arbiter grants normally in that
    cycle.
  - Combinational paths: ``req_i`` to ``gnt_o``, ``gnt_idx_o`` and ``valid_o``. There is no path
    from ``ready_i`` to any output.
  - Fairness: a requester that keeps its request is granted within ``NumReq`` accepted grants.

Assertions
  ``gnt_o`` one-hot or zero; ``gnt_o`` only to requesters; ``valid_o == (gnt_o != 0)``; with
  LockGrant, the locked requester keeps its request, and while it does, the grant is repeated
  until accepted.

dl_lzc
------

Function
  Leading or trailing zero counter, a binary tree of ``log2`` levels of 2:1 select nodes.
  Combinational.

Parameters

  ===========  ====  =======  ====================================================================
  name         type  default  meaning
  ===========  ====  =======  ====================================================================
  ``Width``    int   32       input bits, >= 1
  ``Mode``     bit   0        0: count trailing zeros (from bit 0 up); 1: count leading zeros
                              (from bit ``Width-1`` down)
  ===========  ====  =======  ====================================================================

  Derived: ``CntBits = (Width > 1) ? $clog2(Width) : 1``.

Ports

  ============  ===  ========  ========================================================
  name          dir  width     meaning
  ============  ===  ========  ========================================================
  ``in_i``      in   Width     input vector
  ``cnt_o``     out  CntBits   zeros before the first one in the counting direction,
                               0 .. Width-1; 0 when ``empty_o``
  ``empty_o``   out  1         ``in_i`` is all zeros
  ============  ===  ========  ========================================================

  With Mode 0, ``cnt_o`` is also the index of the lowest set bit. With Mode 1, the highest set
  bit is ``Width - 1 - cnt_o``.

Latency
  combinational, ``$clog2(Width)`` levels of 2:1 multiplexers.

Assertions
  none (combinational; exhaustively testable at small widths).

dl_secded_enc and dl_secded_dec
-------------------------------

Function
  (39,32) Hsiao single-error-correcting, double-error-detecting code. The encoder adds 7 check
  bits to a 32-bit word. The decoder corrects any single-bit error in the 39-bit codeword and
  detects any double-bit error. Both are combinational.

Codeword layout
  ``codeword = {check[6:0], data[31:0]}``: bits 31..0 are the data and bits 38..32 the check
  bits, with ``codeword[32 + i] = check[i]``.

H matrix
  Each data bit has a column of weight 3 in the 7-row parity-check matrix. The 32 columns are
  the weight-3 7-bit vectors in lexicographic order of their row triples (i, j, k), i < j < k,
  without (0,5,6), (1,5,6) and (2,3,4). That leaves rows of weight 14, 14, 14, 14, 14, 13 and
  13. Check bit *i* has the unit column e\ :sub:`i`. Row *i* of the data part gives the
  encoder equation ``check[i] = ^(data & RowMask[i])``:

  ========  ==================  ========================================================
  row i     ``RowMask[i]``      data bits
  ========  ==================  ========================================================
  0         ``32'h0000_3FFF``   0-13
  1         ``32'h007F_C01F``   0-4, 14-22
  2         ``32'h0F83_C1E1``   0, 5-8, 14-17, 23-27
  3         ``32'h719C_4E22``   1, 5, 9-11, 14, 18-20, 23, 24, 28-30
  4         ``32'hB664_B244``   2, 6, 9, 12, 13, 15, 18, 21, 22, 25, 26, 28, 29, 31
  5         ``32'hDAA9_1488``   3, 7, 10, 12, 16, 19, 21, 23, 25, 27, 28, 30, 31
  6         ``32'hED52_2910``   4, 8, 11, 13, 17, 20, 22, 24, 26, 27, 29, 30, 31
  ========  ==================  ========================================================

  Column of data bit *d*, as ``syndrome[6:0]``:

  ====  ==========  ====  ==========  ====  ==========  ====  ==========
  bit   column      bit   column      bit   column      bit   column
  ====  ==========  ====  ==========  ====  ==========  ====  ==========
  0     0000111     8     1000101     16    0100110     24    1001100
  1     0001011     9     0011001     17    1000110     25    0110100
  2     0010011     10    0101001     18    0011010     26    1010100
  3     0100011     11    1001001     19    0101010     27    1100100
  4     1000011     12    0110001     20    1001010     28    0111000
  5     0001101     13    1010001     21    0110010     29    1011000
  6     0010101     14    0001110     22    1010010     30    1101000
  7     0100101     15    0010110     23    0101100     31    1110000
  ====  ==========  ====  ==========  ====  ==========  ====  ==========

  Check bit *i* (codeword bit 32 + *i*) has the column with only bit *i* set.

dl_secded_enc ports

  ================  ===  =====  ===================================================
  name              dir  width  meaning
  ================  ===  =====  ===================================================
  ``data_i``        in   32     data word
  ``codeword_o``    out  39     ``{check, data_i}``
  ================  ===  =====  ===================================================

dl_secded_dec ports

  ==================  ===  =====  ===============================================================
  name                dir  width  meaning
  ==================  ===  =====  ===============================================================
  ``codeword_i``      in   39     received codeword
  ``data_o``          out  32     corrected data: ``codeword_i[31:0]`` with the erroneous data
                                  bit flipped when ``single_error_o`` names a data bit
  ``syndrome_o``      out  7      ``syndrome[i] = codeword_i[32+i] ^ ^(codeword_i[31:0] &
                                  RowMask[i])``
  ``single_error_o``  out  1      the syndrome equals one of the 39 columns of H: a single-bit
                                  error, corrected (a check-bit error leaves ``data_o`` equal to
                                  the received data)
  ``double_error_o``  out  1      the syndrome is nonzero and matches no column: an
                                  uncorrectable error (every double-bit error; also odd-weight
                                  syndromes that match no column, from three or more errors)
  ==================  ===  =====  ===============================================================

  Syndrome zero: no error, ``data_o = codeword_i[31:0]``, both flags low. At most one flag is
  ever high. Every double error has an even-weight nonzero syndrome, so it is never mistaken
  for a single error. Errors of three or more bits may be miscorrected (inherent to SECDED).

Latency
  combinational. The decoder is one level of XOR trees (at most 15 inputs), a 7-bit compare
  per bit, and an XOR.

Assertions
  decoder: ``single_error_o`` and ``double_error_o`` never both high.

dl_cdc_handshake
----------------

Function
  Clock-domain crossing of one ``data_t`` item at a time between two asynchronous clocks, with a
  four-phase request/acknowledge handshake. The source captures the item in a register, and
  that register is stable while the request is high. The request level crosses to the
  destination through ``dl_sync``, and the acknowledge level crosses back through ``dl_sync``.
  The destination captures the item into its own register before presenting it, so every
  destination output comes from a destination flop. This cell suits low-rate traffic (register
  accesses): one item per handshake round trip.

Parameters

  ===============  ====  =======  ==============================================================
  name             type  default  meaning
  ===============  ====  =======  ==============================================================
  ``data_t``       type  logic    payload type
  ``SyncStages``   int   2        synchronizer flops per direction, 2 or 3
  ===============  ====  =======  ==============================================================

Ports

  ================  ===  ==========  ==================================================
  name              dir  width       meaning
  ================  ===  ==========  ==================================================
  ``src_clk_i``     in   1           source clock
  ``src_rst_ni``    in   1           source reset, active low, asynchronous
  ``src_valid_i``   in   1           source valid
  ``src_ready_o``   out  1           source ready: no transfer in progress (registered)
  ``src_data_i``    in   ``data_t``  source payload
  ``dst_clk_i``     in   1           destination clock
  ``dst_rst_ni``    in   1           destination reset, active low, asynchronous
  ``dst_valid_o``   out  1           destination valid (registered)
  ``dst_ready_i``   in   1           destination ready
  ``dst_data_o``    out  ``data_t``  destination payload (registered)
  ================  ===  ==========  ==================================================

Behaviour and latency
  1. Source: ``src_ready_o`` is high when the request is low and the synchronized acknowledge
     is low. A source handshake captures ``src_data_i`` and raises the request.
  2. Destination: when the synchronized request is high, the acknowledge is low and no item is
     held, it captures the source register into ``dst_data_o`` and raises ``dst_valid_o`` at
     the next edge.
  3. A destination handshake (``dst_valid_o && dst_ready_i``) clears ``dst_valid_o`` and raises
     the acknowledge.
  4. Source: the synchronized acknowledge high clears the request.
  5. Destination: the synchronized request low clears the acknowledge.
  6. Source: the synchronized acknowledge low sets ``src_ready_o`` again.

  Latency from the source handshake to ``dst_valid_o``: ``SyncStages + 1`` destination edges
  (plus up to one of phase). Interval from one source handshake to the next ready: about
  ``2 * (SyncStages + 1)`` cycles of each clock, plus the time the destination waits for
  ``dst_ready_i``. Both resets must be asserted together, as for ``dl_fifo_async``.

Assertions
  source valid and payload stable until ready; the source register is stable while the request
  is high; ``dst_valid_o`` and ``dst_data_o`` stable until ``dst_ready_i``.

dl_spill_reg
------------

Function
  Spill (skid) register: a two-entry pipeline stage that cuts the combinational ready path and
  the valid/data path, at full throughput. ``Bypass = 1`` turns it into wires.

Parameters

  ============  ====  =======  ================================================================
  name          type  default  meaning
  ============  ====  =======  ================================================================
  ``data_t``    type  logic    payload type
  ``Bypass``    bit   0        1: ``valid_o = valid_i``, ``ready_o = ready_i``,
                               ``data_o = data_i``, no registers
  ============  ====  =======  ================================================================

Ports

  =============  ===  ==========  ===========================================================
  name           dir  width       meaning
  =============  ===  ==========  ===========================================================
  ``clk_i``      in   1           clock
  ``rst_ni``     in   1           asynchronous reset, active low: empties both entries
  ``valid_i``    in   1           input valid
  ``ready_o``    out  1           input ready, registered: at least one entry free
  ``data_i``     in   ``data_t``  input payload
  ``valid_o``    out  1           output valid, registered
  ``ready_i``    in   1           output ready
  ``data_o``     out  ``data_t``  output payload, registered (2:1 multiplexer of two
                                  registers)
  =============  ===  ==========  ===========================================================

Behaviour and latency
  Latency one cycle: an item accepted at edge *t* is on the output in cycle *t + 1*. The first
  entry (A) takes the input. While the second entry (B) is empty, A's item moves to the output
  or into B at the next edge, so the stage accepts one item per cycle with ``ready_i`` high.
  When the output stalls, the stage holds two items and then drops ``ready_o``. Order is kept.
  No combinational path from input to output in either direction.

Assertions
  input valid and payload stable until ready; output valid and payload stable until ready.

dl_onehot_to_bin
----------------

Function
  One-hot to binary encoder: the OR of the indices of the set bits. Combinational; the clock
  and reset serve the assertion only.

Parameters

  ===========  ====  =======  ==========================================================
  name         type  default  meaning
  ===========  ====  =======  ==========================================================
  ``Width``    int   4        one-hot bits, >= 1
  ===========  ====  =======  ==========================================================

  Derived: ``BinBits = (Width > 1) ? $clog2(Width) : 1``.

Ports

  ==============  ===  ========  =====================================================
  name            dir  width     meaning
  ==============  ===  ========  =====================================================
  ``clk_i``       in   1         clock of the assertion (the user's clock)
  ``rst_ni``      in   1         reset of the assertion (the user's reset), active low
  ``onehot_i``    in   Width     one-hot or all-zero input
  ``bin_o``       out  BinBits   index of the set bit; 0 when the input is zero
  ==============  ===  ========  =====================================================

Assertions
  ``$onehot0(onehot_i)`` at every rising edge of ``clk_i`` once ``rst_ni`` is released
  (concurrent, ``disable iff (!rst_ni)``): the input is the user's state (a grant, a hit or a
  join vector), undefined before reset. With more than one bit set, ``bin_o`` is the OR of their
  indices.

dl_credit_counter
-----------------

Function
  Credit counter for credit-based flow control. It starts with ``InitCredits``. ``take_i``
  consumes one credit and ``give_i`` returns one.

Parameters

  ================  ====  ============  ===================================================
  name              type  default       meaning
  ================  ====  ============  ===================================================
  ``MaxCredits``    int   4             maximum credits, >= 1
  ``InitCredits``   int   MaxCredits    credits after reset, 0 .. MaxCredits
  ================  ====  ============  ===================================================

  Derived: ``CntBits = $clog2(MaxCredits + 1)``.

Ports

  ================  ===  ========  ==============================================================
  name              dir  width     meaning
  ================  ===  ========  ==============================================================
  ``clk_i``         in   1         clock
  ``rst_ni``        in   1         asynchronous reset, active low: credits to ``InitCredits``
  ``take_i``        in   1         consume one credit; legal only while ``available_o``
  ``give_i``        in   1         return one credit
  ``credits_o``     out  CntBits   credits held, registered
  ``available_o``   out  1         ``credits_o != 0``
  ``full_o``        out  1         ``credits_o == MaxCredits`` (every credit returned)
  ================  ===  ========  ==============================================================

Behaviour and latency
  At each edge, ``credits_o`` becomes ``credits_o - take_i + give_i``. A take and a give in the
  same cycle leave it unchanged. A credit given in cycle *t* can be taken from cycle *t + 1* on
  (``available_o`` is registered), so there is no path from ``give_i`` to ``available_o``.

Assertions
  underflow: ``take_i`` while ``credits_o == 0``; overflow: ``give_i && !take_i`` while
  ``credits_o == MaxCredits``; ``credits_o <= MaxCredits``.

dl_reg_rsp
----------

Function
  The response stage of a register-bus target (unit interfaces, *Register bus*) that answers
  every request from its own registers one cycle after taking it: cluster control, the
  redundancy unit's and the recovery unit's register pages. The target decodes the request and
  gives the read data and whether the offset exists in the accepting cycle; the cell holds the
  response until it is taken. The scratchpad's counter page uses it with ``ReadyWhileTaken =
  0``.

Parameters

  ============  ====  ========================  ==============================================
  name          type  default                   meaning
  ============  ====  ========================  ==============================================
  ``rsp_t``     type  ``dl_pkg::dl_reg_rsp_t``  response type, with fields ``rdata`` (32
                                                bits), ``err`` and ``src``
  ``SrcBits``   int   ``dl_pkg::RegSrcBits``    width of ``src``, >= 1, equal to ``rsp_t``'s
  ``ReadyWh``   bit   1                         ``ReadyWhileTaken``: 1, a request is taken in
  ``ileTaken``                                  the cycle in which the waiting response is
                                                taken; 0, only while no response waits
                                                (``req_ready_o`` registered)
  ============  ====  ========================  ==============================================

Ports

  ================  ===  ========  ===========================================================
  name              dir  width     meaning
  ================  ===  ========  ===========================================================
  ``clk_i``         in   1         clock
  ``rst_ni``        in   1         asynchronous reset, active low: no response waiting
  ``req_valid_i``   in   1         request valid
  ``req_we_i``      in   1         the request is a write
  ``req_src_i``     in   SrcBits   the request's source, returned in the response
  ``req_ready_o``   out  1         no response waits, or (``ReadyWhileTaken``) the waiting
                                   one is taken now
  ``accept_o``      out  1         ``req_valid_i && req_ready_o``: the target's writes take
                                   effect in this cycle
  ``read_data_i``   in   32        the accepted request's read data
  ``read_ok_i``     in   1         the accepted request's offset exists
  ``rsp_valid_o``   out  1         response valid, registered
  ``rsp_ready_i``   in   1         response taken
  ``rsp_o``         out  rsp_t     response, registered: ``rdata`` (0 for a write), ``err =
                                   !read_ok_i``, ``src``
  ================  ===  ========  ===========================================================

Behaviour and latency
  A request taken at edge *t* has its response valid in cycle *t + 1*; it holds, unchanged, until
  ``rsp_ready_i``. One response is in flight; with ``rsp_ready_i`` high the target takes a
  request in every cycle (``ReadyWhileTaken = 1``) or every second cycle (0). Exception to the
  general rules with ``ReadyWhileTaken = 1``: ``req_ready_o`` depends on ``rsp_ready_i`` in the
  same cycle (one gate), so a waiting response taken in a cycle frees the stage for a request
  in the same cycle. A write to a read-only register is not an error:
  ``read_ok_i`` says only whether the offset exists.

Assertions
  the response holds, unchanged, until taken; no request is taken while a response waits that
  is not taken in the same cycle.
