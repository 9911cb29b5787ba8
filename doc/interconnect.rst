Interconnect
============

This document is the microarchitecture of the scratchpad and register interconnect: the data
router of each core slot (``dl_data_router``, with its scratchpad request gate
``dl_spm_range_gate``), the scratchpad (``dl_spm`` with its crossbar, the per-bank arbiter
``dl_spm_arb``, the port grant ``dl_spm_port_gnt``, the bank controller ``dl_spm_bank`` and the
counters ``dl_spm_counters``) and the register-bus crossbar (``dl_periph_xbar``). The unit boundaries are
those of *Unit interfaces*; this document adds the exact ports, timing, the arbitration algorithm
and the register map of the scratchpad counter page. It is written so that a cycle-level
reference model of the arbiter and the bank controllers can be built from it alone.

Files: ``rtl/interconnect/`` (list ``rtl/interconnect/interconnect.f``, which also reads the
common cells and the package; simulation and lint add the RAM macro models,
``rtl/common/tech_models.f``). Conventions: "cycle *t*" is the clock cycle that ends at rising
edge *t*; a request "granted in cycle *t*" has ``gnt`` high in cycle *t*. ``N`` is
``Cfg.NumClasses``, ``P = dl_spm_ports(Cfg)``, ``B = Cfg.NumBanks``, ``C = Cfg.NumCores``.

.. contents::
   :local:

Overview
--------

::

   core slot i --> dl_data_router --+--> scratchpad port i ------------+
                                    +--> register requester i ----+    |
                                    +--> fabric word source i     |    |
   DMA word ports ------------------------------------------------|--->+  dl_spm
   slave lanes 0, 1 (dl_fabric_slv) ------------------------------|--->+   crossbar P x B
   slave register path, debug module -----------------------------+        dl_spm_arb per bank
                                             dl_periph_xbar <-----+        dl_spm_bank per bank
                                              16 target pages              dl_spm_counters
                                              (page 0x8: dl_spm_counters)

Data router (``dl_data_router``)
--------------------------------

One per core slot. It steers each data request of the core by ``dl_pkg::dl_decode_region`` to
the scratchpad port, the register bus or the fabric word source, answers holes and illegal
accesses itself, and returns responses to the core in request order.

Parameters

=================  ===============================  ===============================================
name               default                          meaning
=================  ===============================  ===============================================
``Cfg``            ``DlCfgFlowOffload``             configuration
``SlotIdx``        0                                core slot index, driven as ``src`` on the
                                                    register bus (``< Cfg.NumCores``)
``data_req_t``     ``dl_pkg::dl_data_req_t``        core and fabric word-source request
``data_rsp_t``     ``dl_pkg::dl_data_rsp_t``        core and fabric word-source response
``spm_req_t``      ``dl_pkg::dl_spm_req_t``         scratchpad request
``spm_rsp_t``      ``dl_pkg::dl_spm_rsp_t``         scratchpad response
``reg_req_t``      ``dl_pkg::dl_reg_req_t``         register-bus request
``reg_rsp_t``      ``dl_pkg::dl_reg_rsp_t``         register-bus response
=================  ===============================  ===============================================

Ports

=========================  ====  ==============  ================================================
port                       dir   type            meaning
=========================  ====  ==============  ================================================
``clk_i``, ``rst_ni``      in    logic           clock, asynchronous reset (active low)
``core_req_valid_i``       in    logic           core data request (valid/gnt)
``core_req_i``             in    data_req_t
``core_gnt_o``             out   logic           combinational grant
``core_cancel_i``          in    logic           late cancel, grant cycle only
``core_rsp_valid_o``       out   logic           one response per granted request, in order
``core_rsp_o``             out   data_rsp_t
``qos_class_i``            in    ClassBits       the slot's QoS class (cluster control)
``spm_req_valid_o``        out   logic           scratchpad port (valid/gnt/cancel)
``spm_req_o``              out   spm_req_t       the core request plus ``qos_class_i``
``spm_gnt_i``              in    logic
``spm_cancel_o``           out   logic           ``= core_cancel_i``
``spm_rsp_valid_i``        in    logic           the cycle after the grant
``spm_rsp_i``              in    spm_rsp_t
``reg_req_valid_o``        out   logic           register requester port (valid/ready),
``reg_req_o``              out   reg_req_t       registered
``reg_req_page_o``         out   [7:0]           page index (address bits 19:12)
``reg_req_ready_i``        in    logic
``reg_rsp_valid_i``        in    logic           response (valid only), this requester's
``reg_rsp_i``              in    reg_rsp_t
``fab_req_valid_o``        out   logic           fabric word source (valid/gnt, no cancel),
``fab_req_o``              out   data_req_t      registered
``fab_gnt_i``              in    logic
``fab_rsp_valid_i``        in    logic
``fab_rsp_i``              in    data_rsp_t
=========================  ====  ==============  ================================================

The page index is a port of its own because ``dl_reg_req_t`` carries only the offset inside a
page (see *Notes on the shared definitions* below).

Behaviour

* Decode: ``region = dl_decode_region(Cfg, core_req_i.addr)`` (computed in the router as
  equalities of the address bits, see Timing). An access is *illegal* when the region is a
  hole, or when ``amo != AmoNone`` (AMO, LR, SC) and the region is not the scratchpad.
* State: ``Idle``, ``Issue`` (a registered register-bus or fabric access waits for its target),
  ``Wait`` (its response is outstanding). Outside ``Idle`` the router grants nothing.
* Scratchpad, in ``Idle``: ``spm_req_valid_o = core_req_valid_i`` and ``core_gnt_o =
  spm_gnt_i`` in the same cycle (no register, no added latency); ``spm_cancel_o =
  core_cancel_i``; ``spm_req_o.qos_class = qos_class_i``. The response
  (``spm_rsp_valid_i``, the cycle after the grant) passes to the core unchanged.
* Illegal access, in ``Idle``: granted at once; the response follows in the next cycle with
  ``err = 1`` and ``rdata = 0``, from a register. Nothing reaches a target. Such accesses may
  follow each other every cycle.
* Register bus or fabric, in ``Idle``: granted at once; the request and the cancel of the grant
  cycle are registered and the router enters ``Issue``. In ``Issue``, if the access was
  cancelled, the router answers it itself in that cycle (``err = 0``, ``rdata = 0``, content
  ignored by the core) and returns to ``Idle``. Otherwise it presents the registered request,
  holding it until ``reg_req_ready_i`` (register bus) or ``fab_gnt_i`` (fabric), then enters
  ``Wait``. In ``Wait`` the first ``reg_rsp_valid_i`` or ``fab_rsp_valid_i`` passes to the
  core in that cycle (register response ``rdata``/``err`` copied into ``data_rsp_t``) and the
  router returns to ``Idle``. A target's response is expected no earlier than the cycle after
  its request handshake.
* Register-bus request fields: ``offset = addr[11:0]``, ``we``, ``be``, ``wdata`` copied,
  ``src = SlotIdx``, ``try_only = 0``; ``reg_req_page_o = addr[19:12]``.
* Fabric request: the core request unchanged (the fabric forms the 40-bit address).
* Order: a scratchpad or illegal access is answered exactly one cycle after its grant, a
  register or fabric access at least two cycles after; since nothing is granted outside
  ``Idle``, responses reach the core in request order. At most one response is delivered per
  cycle (asserted).
* Timing (scratchpad grant loop: the request arrives by 540 ps, from ``dl_hmr`` or, on a main
  slot, through the recovery unit's replay log, and is due at the arbiter by 650; the grant
  arrives by 1350 and is due at the core slot by 1390, *Unit
  interfaces* and ``syn/constraints.sdc``). The scratchpad range and the peripheral range are
  powers of two aligned to their sizes (checked at elaboration), so each decode is an equality
  of the address bits above its range (15 bits for the scratchpad at flow-offload, 20 at
  board-mgmt, 12 for the peripherals); the fabric is address bit 31. The decodes are written
  out in the router and asserted to agree with ``dl_decode_region``. A scratchpad access is
  never illegal, so ``spm_req_valid_o`` is the AND of the request valid, a registered copy of
  ``Idle`` and the scratchpad equality alone, and the other decodes decide only the other
  accesses: ``illegal = NOT ((periph OR fabric) AND amo == AmoNone)`` outside the scratchpad.
  That AND is the module ``dl_spm_range_gate``, kept apart in synthesis (``keep_hierarchy``):
  the bit equalities in groups of three, each group's match a kept net, then one AND with the
  valid and ``Idle``. Mapped with the rest of the router, the mapper (which sees no port
  budget) builds the equality as a chain of wide OR cells shared with the other decodes
  (175 to 240 ps in the trials); alone and in groups it is three short levels. The registers
  of a register or fabric access (request, page bit, cancel) are loaded in every ``Idle``
  cycle and held outside ``Idle`` (the state leaves ``Idle`` only by that access's grant), so
  their enable is the ``Idle`` flop and neither the request valid nor a decode drives the
  enables of the whole request. The scratchpad grants only a presented request (asserted), so
  ``core_gnt_o = spm_gnt_i OR`` the local grant of an access outside the scratchpad: one OR
  after the arbiter. ``core_cancel_i`` reaches only ``spm_cancel_o`` and a flop. Measured by
  ``make synth-dl_data_router`` (slow corner, no wires): see *Implementation*, Results.

Scratchpad (``dl_spm``)
-----------------------

Parameters

==================  ===============================  ==========================================
name                default                          meaning
==================  ===============================  ==========================================
``Cfg``             ``DlCfgFlowOffload``             configuration
``spm_req_t``       ``dl_pkg::dl_spm_req_t``         requester port request
``spm_rsp_t``       ``dl_pkg::dl_spm_rsp_t``         requester port response
``reg_req_t``       ``dl_pkg::dl_reg_req_t``         counter page request
``reg_rsp_t``       ``dl_pkg::dl_reg_rsp_t``         counter page response
==================  ===============================  ==========================================

Derived: ``P = dl_spm_ports(Cfg)`` (12 flow-offload, 7 board-mgmt), ``BankBits =
log2(NumBanks)``, ``RowBits = log2(BankWords)``, ``SpmAddrBits = BankBits + RowBits + 2``.

Ports

=========================  ====  ==========================  ====================================
port                       dir   type                        meaning
=========================  ====  ==========================  ====================================
``clk_i``, ``rst_ni``      in    logic                       clock, reset
``req_valid_i``            in    [P-1:0]                     request valid per port
``req_i``                  in    spm_req_t [P-1:0]           request per port
``gnt_o``                  out   [P-1:0]                     combinational grant
``cancel_i``               in    [P-1:0]                     late cancel, grant cycle only
``rsp_valid_o``            out   [P-1:0]                     the cycle after the grant
``rsp_o``                  out   spm_rsp_t [P-1:0]
``resv_clear_i``           in    [C-1:0]                     clear core c's LR reservation
``class_weight_i``         in    [MaxClasses-1:0][7:0]       weight per class (index 0 unused)
``urgent_limit_i``         in    [7:0]                       urgent-grant limit L
``aging_threshold_i``      in    [7:0]                       aging threshold T, 0 = aging off
``reg_req_valid_i``        in    logic                       counter page (register target):
``reg_req_ready_o``        out   logic                       request valid/ready,
``reg_req_i``              in    reg_req_t                   response valid/ready
``reg_rsp_valid_o``        out   logic
``reg_rsp_ready_i``        in    logic
``reg_rsp_o``              out   reg_rsp_t
=========================  ====  ==========================  ====================================

Port order: core slots ``0 .. C-1``, DMA word ports ``C .. C+DmaWordPorts-1``, slave lanes 0
and 1 last. Only ports ``0 .. C-1`` are LR/SC-capable (core port *c* is logical core *c*).

Addressing
  Only ``addr[SpmAddrBits-1:0]`` is used (the requester has decoded the region; upper bits are
  ignored). Word index ``w = addr[SpmAddrBits-1:2]``; bank ``w[BankBits-1:0]`` (word address
  mod NumBanks); row ``w[SpmAddrBits-3:BankBits]``. One ``dl_ram_1p`` of ``BankWords x 32``
  per bank (2048x32 flow-offload, 256x32 board-mgmt).

Classes
  A request's class is ``qos_class``; a value ``>= N`` is treated as class ``N - 1``. Class 0
  (``dl_pkg::UrgentClass``) is urgent.

Timing
  Cycle *t* (grant cycle): requests come from registers of the requesters; bank select is wires
  of the address; the per-bank arbiter decides; ``gnt_o`` is the grant of the port's bank; the
  crossbar (a multiplexer by the index of the granted port) drives the RAM's address, write
  enable and data, which the RAM samples at edge *t*. Cycle *t + 1*: the RAM output is routed
  back by the registered grant (per port, the registered bank index) and ``rsp_valid_o`` is
  high.

  The request-to-grant path is on the scratchpad grant loop: a core's request enters the
  arbiter 650 ps after the clock edge and ``gnt_o`` must be settled by 1350 ps (the path
  budgets of *Implementation*, ``syn/constraints.sdc``). On it lie only: per port, the bank
  select predecoded in two halves (the low half of the bank bits into a one-hot group ANDed with
  the request valid, the high half into another; kept nets in synthesis), each bank's request
  one AND of a line of each group and, for each bank, the class ANDed with the same two lines
  (so that a port's class reaches only the arbiter of the bank it requests); per bank,
  the decode of the class (with the registered aged flag) into the port's category (urgent,
  aged, or weighted class *k*), one AND per category that forms the category's request
  vector, one masked first-one search per category, all in parallel (the round-robin pointers
  are thermometer masks in registers), the category gates (the "any request" flags of the
  other categories under the precomputed order, *Per-bank arbiter*) and one AND-OR of each
  search under its gate; per port, the OR of its grants over the banks. Everything else is
  computed ahead of the requests, from registers and the quasi-static configuration: the class
  precedence of the weighted round-robin (from credits, weights and class pointer), the aged
  flags (see *Per-bank arbiter*, ``aged[p]``), busy. The level-2-due flag is a register of
  each bank (the run counter's compare with ``urgent_limit_i`` at the edge before, *Per-bank
  arbiter*, step 3), so the limit acts one cycle after it is written and does not reach
  ``gnt_o``. No adder, no compare of request fields, no RAM and no
  cancel lies on the path.

  The cancel arrives last in the grant cycle (inside a pair it is the full check of the two
  cores' outputs). Per bank it meets the bank's one-hot grant in one AND-OR (not a multiplexer
  behind the grant's encoding) and gates only the RAM's write enable, the registered write
  event and the RMW write flag, and for the core ports the reservation flops; the row of the
  write event is loaded with every access of the bank, written or not (it is read only with
  the write event), so the cancel does not reach its enable.

  Synthesis: the mapper (abc, speed script) sees neither the port budgets nor the arrival of
  the requests, so it takes the request-to-grant path for a short one and recovers area on it
  against the scratchpad's longest paths, building wide ORs as chains of four- and five-input
  OR cells. Two parts are therefore kept as modules of their own (``keep_hierarchy``) and mapped
  alone, each against its own longest path: the per-bank arbiter ``dl_spm_arb`` and the port
  grant ``dl_spm_port_gnt`` (the OR over the banks, written as NOR, NAND and OR of groups of
  three). Inside the arbiter the next state is read back from ``gnt_o`` (the category of the
  granted port, the pointer mask past it), so that the grant lies on the arbiter's longest
  paths and is built for delay; the category is read from the class decode (the grant implies
  the request), so the request vectors carry no load of it. ``gnt_o`` drives the port alone;
  the scratchpad's own uses of the grant (response valid, wait counters, reservations,
  counters) take an OR of their own, the crossbar takes the granted port's index, and a bank's
  access valid comes from its requests (the arbiter grants exactly when the bank is not busy
  and has a request).

  Measured with ``make synth-dl_spm`` (flow-offload, ASAP7 slow corner, clk_core 2.5 ns,
  unplaced netlist; requests in at 650 ps, ``gnt_o`` required by 1350 ps, the other inputs at
  the 30 % budget of 750 ps; ``make BUILD=build-spmgnt synth-dl_spm`` on 2026-12-19):
  78,225 cells, 62,148 um2, 3,803 flip-flops, 16 bank macros; worst setup slack -151.3 ps,
  total -1,228.5 ps, 12 failing endpoints of 7,214, all ``gnt_o``: ``req_i`` (a bank bit of
  the address) -> ``gnt_o`` -151.3 ps (20 cells: the bank decode with its buffers, 187 ps to
  the arbiter; the category AND, the "any request" flag, the category gate and its buffers, the
  AND-OR of the searches, 513 ps; the OR over the banks, 151 ps), ``urgent_limit_i`` ->
  ``gnt_o`` -119.5 ps, ``req_valid_i`` -> ``gnt_o`` -68.4 ps. So the request-to-grant path
  takes about 850 ps against its 700 ps. Input to register +524.6 ps, register to output
  +108.5 ps, register to register +759.0 ps. The same target gave before this work -207.1 ps
  (``req_i`` -> ``gnt_o``, 18 cells; ``req_valid_i`` -198.1 ps; 74,197 cells), with the
  category gates and the OR over the banks inside the flattened scratchpad: the flat category
  gates alone gave -257.3 ps (``urgent_limit_i``; ``req_i`` -238.3 ps), the kept arbiter and
  port grant with the class at every arbiter -268.9 ps (an unbuffered class input with 144
  loads), with the class through the bank decode -179.5 ps (``urgent_limit_i``; ``req_i``
  -166.6 ps), and with the next state read back from the grant the figure above. Before the
  rework of the arbiter (one class table per set of present classes, round-robin instances,
  the crossbar on the one-hot grant) the target gave -343.4 ps. The miss is listed in *Known
  issues*.

  The figures above were measured again on 2026-12-19 on the unchanged RTL (``make
  SYN_THREADS=1 synth-dl_spm``, 15 minutes on the loaded machine: the same -151.3 ps, 78,225
  cells). Then, with the registered level-2-due flag, the predecoded bank select and the cancel
  through one AND-OR off the write-row registers (first attempt, ``make SYN_THREADS=1
  synth-dl_spm``, 59 minutes on the loaded machine): 76,347 cells, 61,993 um2, 3,819
  flip-flops; worst setup slack -222.8 ps, total -2,148.0 ps, 12 failing endpoints of 7,246,
  all ``gnt_o``: ``req_i`` (``addr[3]``, a bank bit) -> ``gnt_o`` through 20 cells (input
  buffer, inverter, the kept low-half predecode, a buffer, the AND of the bank's request, then
  in the arbiter OR4, BUFx3, OA222, AND4, AO32, NOR2, AO31, AND3, a buffer, AO32, OR2, a
  buffer, and the OR over the banks). The predecode left the decode as deep as before (abc had
  already built it in two halves), and the arbiter came out about 70 ps slower than in the run
  above: the mapper, which sees no port budget, rebuilt its gates differently. Input to register
  +473.1 ps, register to output +61.3 ps, register to register +756.3 ps. ``urgent_limit_i`` no
  longer reaches ``gnt_o`` (OpenSTA on that netlist: no path from it to an output; before, one
  at -119.5 ps); it reaches only the 16 level-2-due flops (+1,332.7 ps). The cancel: from
  ``cancel_i`` (at the 30 % budget) to registers and macros 320 endpoints before (worst the
  176 write-row flops, +1,292.3 ps; the write events +1,326.5 ps; the macros' write enables
  +1,333.3 ps), 144 after (worst the write events, +1,411.3 ps; write enables +1,442.0 ps):
  119 ps shorter. Second attempt, the same RTL with the arbiter's category of the granted port
  read from the class decode (so the request vectors carry no load of the next state) and the
  bank's access valid from its requests (so the grant carries none of it) (``make
  BUILD=build/s2 SYN_THREADS=1 synth-dl_spm``, 43 minutes): 76,844 cells, 61,999.8 um2, 3,819
  flip-flops; worst -193.4 ps, total -1,836.1 ps, 12 failing endpoints of 7,246, all
  ``gnt_o`` (``req_i``, a bank bit, -> ``gnt_o``, 20 cells: input buffer, inverter, predecode,
  buffer, the bank's AND, then in the arbiter BUFx3, INVx2, OR5, OAI21, OR5, OA211, AND5, AO31,
  BUFx6f, BUFx2, AND2, OR4, and the OR over the banks); input to register +476.4 ps, register
  to output +10.4 ps, register to register +678.8 ps. Both attempts are worse than the -151.3
  ps before them; the row in *Implementation*, Results, is the second (the RTL as it stands).

Access types (``dl_data_req_t`` fields)

===================================  ==========  =============================================
access                               bank cost   effect and response ``rdata``
===================================  ==========  =============================================
load (``we = 0``, ``AmoNone``)       1 cycle     the addressed word (all 32 bits)
store, ``be = 4'hF``, ``AmoNone``    1 cycle     word written at edge *t*; ``rdata`` = old word
store, other ``be``, ``AmoNone``     2 cycles    read-modify-write: bytes with ``be`` replaced;
                                                 ``rdata`` = old word
``AmoLr``                            1 cycle     load; core port: sets the reservation
``AmoSc``                            1 cycle     write of ``wdata`` if the reservation holds;
                                                 ``rdata`` = 0 (success) or 1 (failure)
``AmoSwap`` .. ``AmoMaxu``           2 cycles    read-modify-write (below); ``rdata`` = old word
===================================  ==========  =============================================

Every access, cancelled or not, has ``rsp_valid_o`` exactly in cycle *t + 1* and ``err = 0``.

Bank controller (``dl_spm_bank``)
  Read-modify-write (RMW): an access granted in cycle *t* that is a sub-word store or an AMO
  (``AmoSwap`` .. ``AmoMaxu``) reads the word at edge *t*; in cycle *t + 1* the controller
  computes the new word from the RAM output and writes it at edge *t + 1*. The bank is *busy*
  in cycle *t + 1*: its arbiter grants nothing (see the arbiter). The busy cycle follows every
  RMW grant, cancelled or not; the cancel only suppresses the write. New word:
  ``AmoSwap`` wdata; ``AmoAdd`` old + wdata; ``AmoXor``/``AmoAnd``/``AmoOr`` bitwise;
  ``AmoMin``/``AmoMax`` signed, ``AmoMinu``/``AmoMaxu`` unsigned choice of old and wdata; a
  sub-word store ``(old & ~mask(be)) | (wdata & mask(be))``. AMOs ignore ``be`` (word access).
  No forwarding is needed: the next access to the bank is granted in *t + 2* at the earliest,
  after the write.

Cancel
  ``cancel_i[p]`` in the grant cycle *t* of port *p* suppresses, for that access: the RAM write
  at edge *t* (store, SC), the RMW write at edge *t + 1*, the setting of a reservation (LR), the
  clearing of a reservation (SC, writes) and the counters are not affected. The response is
  returned as usual (its content is ignored).

LR/SC reservations (central)
  The reservations are kept centrally in ``dl_spm``, one per logical core *c*: ``resv_valid[c]``
  and ``resv_word[c]`` (word index, ``SpmAddrBits - 2`` bits). A *write event* is a RAM write
  actually performed: a store or SC write at edge *t*, an RMW write at edge *t + 1*. Rules, all
  taking effect at the edge named:

  1. LR granted in *t* from core port *c*, not cancelled: at edge *t* ``resv_valid[c] = 1``,
     ``resv_word[c] = w``. An LR from another port is a plain load.
  2. SC granted in *t* from core port *c* succeeds iff ``resv_valid[c]`` (effective value, rule
     5) and ``resv_word[c] == w``. On success the word is written at edge *t*; ``rdata`` in
     *t + 1* is 0, else 1 and nothing is written. Success or failure, a non-cancelled SC clears
     ``resv_valid[c]`` at edge *t*. An SC from a port that is not a core port fails.
  3. Every write event to word *w* (any port, any access type, SC included) clears every
     reservation with ``resv_word == w``.
  4. ``resv_clear_i[c]`` high in cycle *t* clears ``resv_valid[c]`` at edge *t* and makes it
     invalid for an SC in cycle *t*.
  5. Implementation: a write event at edge *e* is registered and clears matching reservations
     at edge *e + 1*; the *effective* reservation in cycle *e + 1* already excludes it, so an
     SC in *e + 1* sees the clear. This is observably identical to clearing at edge *e*.
  6. Priority at one edge for core *c*: ``resv_clear_i`` beats everything; otherwise a
     setting LR of *c* beats a clear from a write event registered earlier (that write came
     first); an SC of *c* clears. An LR and a write to the same word cannot be granted in one
     cycle (same bank).

  An AMO by core *c* to its own reserved word clears the reservation (rule 3).

Per-bank arbiter (``dl_spm_arb``)
---------------------------------

One instance per bank. The algorithm below is exact; a reference model that follows it is
cycle-accurate. Each round-robin search among ports is the search of ``dl_rr_arb`` (common
cells), written out per position in the arbiter so that the searches of all categories run in
parallel on the request vectors; the search of the class pointer ``kptr`` follows the same
rule and is precomputed from registers as a precedence among the classes (below).

Inputs in cycle *t* for bank *b*: ``req[p] = req_valid_i[p] && bank(p) == b``, ``cls[p]``,
``aged[p]``, ``busy`` (this bank is in the second cycle of an RMW), ``weight[c]`` (8 bits),
``L = urgent_limit_i``, ``T = aging_threshold_i``. Output: one-hot or zero ``gnt[p]`` and
whether the granted access is an RMW.

Ports of ``dl_spm_arb`` (parameter ``Cfg``; ``P`` requesters):

=====================  ====  =========================  ==========================================
port                   dir   type                       meaning
=====================  ====  =========================  ==========================================
``clk_i``, ``rst_ni``  in    logic
``req_i``              in    [P-1:0]                    port requests this bank
``class_i``            in    [P-1:0][ClassBits-1:0]     class, already limited to ``N - 1``
``rmw_i``              in    [P-1:0]                    the port's access is an RMW
``aged_i``             in    [P-1:0]                    ``aged[p]``, from the shared wait counters
``class_weight_i``     in    [MaxClasses-1:0][7:0]      weights
``urgent_limit_i``     in    [7:0]                      L
``gnt_o``              out   [P-1:0]                    one-hot or zero grant, combinational
``busy_o``             out   logic                      this cycle is an RMW write cycle
=====================  ====  =========================  ==========================================

State per bank, all reset:

==============  =============  ======  ========================================================
state           width          reset   meaning
==============  =============  ======  ========================================================
``uptr``        log2(P)        0       round-robin pointer among urgent requesters
``cptr[c]``     log2(P)        0       round-robin pointer among requesters of class c >= 1
``aptr``        log2(P)        0       round-robin pointer among aged requesters
``kptr``        ClassBits      1       class pointer of level 2 (values 1 .. N-1)
``credit[c]``   8              0       remaining credit of class c >= 1
``run``         8              0       consecutive urgent grants with a level-2 request waiting
``busy``        1              0       the bank is in the second cycle of an RMW
``due``         1              0       ``run >= max(L, 1)`` at the last edge (step 3)
==============  =============  ======  ========================================================

State per port, shared by all banks (a port requests one bank at a time): ``wait[p]`` (8 bits,
saturating at 255, reset 0): the number of consecutive cycles before the current one in which
port *p* requested (any bank) and was not granted. At every edge ``wait[p] = req_valid_i[p] &&
!gnt_o[p] ? min(wait[p] + 1, 255) : 0``.

``aged[p]`` is a register, set at each edge from the counter's next value and the threshold
of the cycle that ends there: ``aged[p] = (T != 0) && (wait[p] >= T)`` evaluated with the new
``wait[p]`` and the old ``T``; reset 0. So in cycle *t*, ``aged[p] = (T(t-1) != 0) && (wait[p]
>= T(t-1))`` with ``T(t-1)`` the value of ``aging_threshold_i`` in cycle *t - 1*. While ``T``
is unchanged this is the compare of the current count with the current ``T``; in the one cycle
after ``T`` changes, the aged flags still follow the old ``T``. ``T`` is a quasi-static
configuration register (cluster control); the one-cycle lag keeps the threshold compare off
the request-to-grant path. In the first cycle after reset every ``wait[p]`` is 0 and no port
is aged, whatever ``T``.

``rr(X, ptr)``: the first port in ``X`` in the order ``ptr, ptr+1, .., P-1, 0, .., ptr-1``; the
pointer then becomes that port + 1 (0 after P-1). A pointer changes only when its search gives
the bank's grant.

Cycle *t*, bank *b*:

1. ``U = {p : req[p] && cls[p] == 0}``, ``R2 = {p : req[p] && cls[p] != 0}``.
2. If ``busy``: no grant; ``busy = 0`` at the edge; no other bank state changes.
3. Else ``force = (R2 != {}) && due``, where ``due`` is a register of the bank set at each edge
   from the run counter's next value and the limit of the cycle that ends there: ``due = (run
   >= max(L, 1))`` evaluated with the new ``run`` and the old ``L``; reset 0. So in cycle *t*,
   ``due = run(t) >= max(L(t-1), 1)``: while ``L`` is unchanged this is the compare of the
   current run with the current limit; in the one cycle after ``L`` changes, ``due`` still
   follows the old limit (as ``aged[p]`` follows the old ``T``). The one-cycle lag keeps the
   limit compare off the request-to-grant path.
4. Level 1: if ``U != {}`` and not ``force``: grant ``g = rr(U, uptr)``; ``run = (R2 != {}) ?
   min(run + 1, 255) : 0``.
5. Level 2: else if ``R2 != {}``: ``run = 0`` and

   a. Aging: ``A = {p in R2 : aged[p]}``. If ``A != {}``: ``g = rr(A, aptr)``. Credits,
      ``kptr`` and ``cptr`` do not change.
   b. Otherwise weighted round-robin over classes. ``K = {cls[p] : p in R2}``, ``E = {k in K :
      credit[k] > 0}``. If ``E != {}``: ``S = E`` (no reload). Else reload: ``S = {k in K :
      weight[k] > 0}``, or ``S = K`` if that is empty. The class ``k`` is the first of ``S`` in
      the order ``kptr, kptr+1, .., N-1, 1, .., kptr-1``. ``g = rr({p in R2 : cls[p] == k},
      cptr[k])``. ``kptr = k + 1`` (1 after N-1). Credits: without reload ``credit[k] =
      credit[k] - 1``; with reload every ``credit[j] = weight[j]`` (j >= 1) and then
      ``credit[k] = weight[k] - 1`` if ``weight[k] > 0``.

6. If nothing is requested: no grant, state unchanged.
7. ``busy = 1`` at the edge if ``g`` exists and its access is an RMW (sub-word store or AMO).

A weight change takes effect at the next reload after the cycle in which ``dl_spm``'s
registered copy of the weights takes it. The arbiter never looks at ``cancel_i``:
the grant sequence does not depend on cancels.

How the arbiter computes it (the same decisions, arranged for the request-to-grant path):

* Each requester of the bank is in one category: urgent (``cls == 0``), aged (``cls != 0``
  and ``aged[p]``), or weighted class *k* (``cls == k``, not aged). Step 5b runs only when no
  aged requester is present, so leaving the aged ones out of the class sets changes none of its
  choices.
* Every pointer is kept as the thermometer mask of the positions at or after it; ``rr(X,
  ptr)`` is then: the first member of ``X`` at or after the pointer with no member of ``X``
  between the pointer and it, else the first member of ``X`` from position 0.
* Class precedence: a class's tier is 0 with ``credit > 0``, 1 with ``credit == 0`` and
  ``weight > 0``, 2 otherwise; class *j* goes before class *k* when its tier is lower, or the
  tiers are equal and *j* comes first in the order from ``kptr``. The class of step 5b is the
  present class that no present class goes before: with a present class of tier 0 that is the
  first of ``E``; otherwise, with one of tier 1, the first present one with a weight; otherwise
  the first present one. The precedence depends on registers and weights only.
* The level-2-due flag is ``run >= Leff`` (registers and ``L``). With it low the order is
  urgent, then aged, then the classes by precedence; with it high aged, the classes, then
  urgent. The grant is the first requester in that order, and the round-robin order inside a
  category.
* Category gates: a category's search gives the grant when the bank is not busy and no
  category before it in that order has a requester. Each gate is the complement of an OR of
  the other categories' "any request" flags, each under a condition from registers and the
  level-2-due flag: urgent is open unless level 2 is due and a level-2 requester exists; aged
  unless level 2 is not due and an urgent requester exists; weighted class *k* unless an aged
  requester exists, or level 2 is not due and an urgent requester exists, or a present class
  goes before *k*. ``gnt_o`` is the OR over the categories of each search under its gate: one
  AND and one OR after the searches.
* The state moves by the category that granted, read back from ``gnt_o`` (the category of the
  granted port): its pointer moves past the granted port, and for a weighted class the credits
  and ``kptr``; ``run`` and ``busy`` as in steps 4, 5 and 7. The decisions of the steps above,
  taken from the category flags alone, are asserted equal to the ones read back.

Guarantees (by construction)
  *Urgent latency.* An urgent request waits (cycles with the request high and no grant) at most
  ``2 (U - 1) + 2 ceil(U / Leff) + 1`` cycles, where *U* is the number of urgent requesters
  of the bank: each of the other urgent requesters is granted at most once before it (round
  robin), at most ``ceil(U / Leff)`` forced level-2 grants fall in the wait (each needs
  ``Leff`` urgent grants before it), each of those grants may be followed by one busy cycle, and
  one busy cycle may be pending when the request arrives. With one urgent requester (the
  requirement's measurement: every core and DMA port hammering one bank, one of them urgent)
  the bound is **3 cycles** for every L: a pending busy cycle, a forced level-2 grant and its
  busy cycle. Neither the number of non-urgent requesters, nor weights, nor aging enter the
  bound.

  *Weighted shares.* Under saturation (every level-2 class has a requester in every cycle) and
  with no aged requester, the grants of level 2 form rounds; in each round class *k* receives
  exactly ``weight[k]`` grants (interleaved by the class pointer), and a round ends with the
  reload. After *G* level-2 grants, class *k* has ``G * weight[k] / W`` grants to within
  ``weight[k]`` (one partial round), *W* the sum of the weights, so its share differs from
  ``weight[k] / W`` by at most ``W / G`` relative, so the 5 % target holds whenever ``W <= G /
  20``. Example: 10,000 cycles of the hammer case with one saturating urgent requester, L = 4
  and half of the accesses read-modify-writes give about 1,600 level-2 grants, so any weights
  with ``W <= 80`` meet it. Urgent grants and busy cycles take no credit and do not disturb the
  rounds. Aging overrides the weights: for the measurement, ``T`` must be 0 (off) or larger
  than the longest wait under the weights (about ``W / weight[k]`` times the number of class-k
  requesters of the bank, times ``(Leff + 1) / Leff`` with urgent traffic, times 2 with RMW
  traffic).

  *No starvation.* Level 2 gets a grant at least every ``Leff + 1`` grants. With aging on, a
  level-2 requester is aged after ``T`` cycles (``T`` unchanged meanwhile; a new ``T`` takes
effect one cycle after it is written) and then granted within ``|A|`` level-2 grants.
  With aging off, every class of weight > 0 gets ``weight`` grants per round; a class of weight
  0 is served only at reloads when no weighted class waits, and may starve (documented
  setting; cluster control resets T to 64).

Counters (``dl_spm_counters``)
------------------------------

Per class *c*: ``GRANTS[c]``, the grants given to requests of class *c* (any bank, any port),
and ``WAITS[c]``, the requester-cycles of class *c* waiting (a port with ``req_valid_i`` high,
class *c*, not granted, one per port and cycle, busy cycles included). Both are 32 bits and
saturate at ``0xFFFF_FFFF``: at most 12 events per cycle, a counter lasts at least 0.8 s at
400 MHz, and a 32-bit read is atomic, which a 64-bit counter read in two halves is not.

Pipeline: the per-class event counts of cycle *t* are registered at edge *t* and added at edge
*t + 1*. A read accepted in cycle *r* returns the events of cycles up to *r - 2*. After a CLEAR
written in cycle *c*, the counters hold the events of cycles *c* and later. While
``CTRL.FREEZE`` is 1, events are not counted.

Registers (page 0x8, ``PageSpm``)
---------------------------------

Module ``dl_spm_counters``, a register target: request valid/ready, response valid/ready, one
access at a time (``req_ready_o`` is high when no response is waiting), response the cycle
after acceptance with ``src`` echoed. Offsets without a register answer ``err`` (access fault
to a core, SLVERR to the slave port); writes to read-only registers are ignored. Byte enables
apply to writes of CTRL.

==============  =============  ======  ===========  ==========================================
offset          name           access  reset        fields
==============  =============  ======  ===========  ==========================================
0x000           CTRL           RW      0000_0000    [0] CLEAR: write 1 clears every counter,
                                                    reads 0; [1] FREEZE: 1 stops counting
0x004           INFO           RO      build        [7:0] ports P, [15:8] banks, [23:16]
                                                    classes N, [31:24] 0
0x010 + 8c      GRANTS[c]      RO      0            grants to class c, c < N
0x014 + 8c      WAITS[c]       RO      0            waiting requester-cycles of class c, c < N
==============  =============  ======  ===========  ==========================================

Flow-offload: classes 0..3 (0x010 .. 0x02F); board-mgmt: classes 0..1 (0x010 .. 0x01F).

Register bus (``dl_periph_xbar``)
---------------------------------

Parameters: ``Cfg``; ``reg_req_t``, ``reg_rsp_t``; ``PagePresent`` (16 bits, default
``16'h01FF``: pages 0x0 .. 0x8 have a target). ``S = dl_reg_srcs(Cfg)`` requesters: core slots
``0 .. C-1``, slave register path ``C``, reserved ``C+1``, debug module ``C+2``.

=========================  ====  ===========================  =================================
port                       dir   type                         meaning
=========================  ====  ===========================  =================================
``clk_i``, ``rst_ni``      in    logic
``src_req_valid_i``        in    [S-1:0]                      requester: request valid/ready
``src_req_i``              in    reg_req_t [S-1:0]
``src_req_page_i``         in    [S-1:0][7:0]                 page index (address bits 19:12)
``src_req_ready_o``        out   [S-1:0]
``src_rsp_valid_o``        out   [S-1:0]                      response valid, registered
``src_rsp_o``              out   reg_rsp_t [S-1:0]
``tgt_req_valid_o``        out   [15:0]                       target per page: request
``tgt_req_o``              out   reg_req_t [15:0]             valid/ready
``tgt_req_alias_o``        out   [15:0]                       the request came through page 0xF
``tgt_req_ready_i``        in    [15:0]
``tgt_rsp_valid_i``        in    [15:0]                       response valid/ready
``tgt_rsp_i``              in    reg_rsp_t [15:0]
``tgt_rsp_ready_o``        out   [15:0]                       always 1
=========================  ====  ===========================  =================================

Behaviour

* Target of a request: page ``g = src_req_page_i``. Page 0xF (``PageCoreAlias``) from a core
  slot (``src < C``) goes to the event unit (offset bits 11:10 = ``AliasEventOffset``), the
  interrupt controller (``AliasIrqOffset``) or the work queues (``AliasWqOffset``), with
  ``offset[11:10] = 0`` (the offset inside the sub-window) and ``tgt_req_alias_o`` high.
  A request to page ``g >= 16``, to a page with ``PagePresent[g] = 0``, to sub-window 0xC00 of
  the alias page or to the alias page from a requester that is not a core is a *decode error*.
* ``src`` of every forwarded request is overwritten with the requester index.
* Each requester has at most one access outstanding: ``src_req_ready_o[s]`` is low from its
  request handshake until its response is delivered. A decode error is accepted at once and
  answered with ``err = 1`` in the next cycle.
* Per target a ``dl_rr_arb`` with ``LockGrant = 1`` picks among the requesters that address it
  (the request stays stable until the target's ready, as the valid/ready rule requires);
  ``src_req_ready_o[s] = tgt_req_ready_i[g]`` for the granted requester. The request path is
  combinational (requester register, decode, arbiter, target).
* Responses: a target response with ``src = s`` is registered into requester *s*'s response
  register and delivered in the next cycle (``src_rsp_valid_o`` for one cycle). Because each
  requester has one access outstanding, two responses never meet at one requester, so the
  crossbar is always ready (``tgt_rsp_ready_o = 1``). Targets may answer requesters in any
  order; a blocking read holds only its own requester.
* Latency: request to target in the request cycle; response to requester one cycle after the
  target's response.

Notes on the shared definitions
-------------------------------

* ``dl_reg_req_t`` has only the offset inside a page, so the page index travels beside it
  (``reg_req_page_o`` of the router and the slave port, ``src_req_page_i`` of the crossbar).
* Through the alias page a target receives the sub-window offset, which may coincide with an
  offset of its own page; ``tgt_req_alias_o`` tells the two apart.

Verification status
-------------------

Smoke runs outside the repository (both presets, several seeds), not make targets:
``dl_spm`` under random traffic from every port (loads, full and sub-word stores, every AMO,
LR/SC, random cancels and reservation clears, random arbiter settings changed every 2,000
cycles) against a memory and reservation model and against a cycle-level model of the arbiter
written from the section above (every grant compared, 20,000 cycles); the counters read back
against the observed grants and waits; the hammer case (every core and DMA port on one bank,
one urgent core, half of the accesses read-modify-writes, weights 4/2/1, limit 4, aging off):
urgent wait at most 3 cycles, level-2 shares within 0.5 % of the weights over 10,000 cycles.
``dl_periph_xbar`` with every requester, out-of-order targets, holes and the alias page;
``dl_data_router`` with scratchpad, register, fabric, hole and AMO-outside accesses and cancels.
The unit test bench with the C++ reference model (dv/spm, *Scratchpad test plan*) came later and
covers reset under traffic; the formal proof of the arbiter is described in *Formal proofs*.

Assertions
----------

Each module ends with concurrent assertions (``ifndef SYNTHESIS``): router: one response per
cycle, register and fabric requests stable until accepted, no grant outside ``Idle``, its
decodes equal to ``dl_decode_region``; scratchpad:
grants one-hot per bank and only to requesters of that bank, at most one bank per port, no grant
to a busy bank, ``rsp_valid_o`` exactly one cycle after ``gnt_o``, a reservation is only set by
an LR of its core, ``gnt_o`` equal to the grant of the port's own bank and to the copy the
scratchpad uses itself; arbiter: grant one-hot and to a requester, none while busy, work
conserving, the grant equal to the one of the specification's category decisions, the decisions
read back from the grant equal to those, an urgent grant whenever urgent requests exist and ``force`` is
low, a level-2 grant when ``force`` is high, an aged requester first within level 2, busy
exactly after an RMW grant, at most one winning weighted class, the class precedence
antisymmetric; crossbar: target requests stable until
ready, one outstanding access per requester, at most one response per requester and cycle.
