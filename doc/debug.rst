Debug module (``dl_debug``) specification
==========================================

``dl_debug`` is the cluster's debug module: a subset of the RISC-V External Debug Support,
version 0.13.2 (cited below as *the debug specification*), reached over the APB4 slave port. It
halts, resumes and single-steps the logical harts, reads and writes their registers through the
cores' debug ports while they are halted, and reads and writes memory through its own bus
master. This section is the contract for the RTL (``rtl/debug/``) and for its tests and model;
the core's side of the debug port is in the core document (*Debug*) and in the unit interfaces
(*Core*).

.. contents::
   :local:

Files
-----

=========================  =========================================================================
module                     function
=========================  =========================================================================
``dl_debug``               top: APB crossing, debug module registers, hart control, command engine
``dl_debug_apb``           APB4 completer on clk_fabric and its ``dl_cdc_handshake`` crossing
``dl_debug_regs``          debug module registers (dmcontrol, dmstatus, hartinfo, haltsum0,
                           abstractcs, command, data0, data1) and the per-hart status flags
``dl_debug_cmd``           abstract command engine: register access through a core debug port,
                           memory access through the bus master
``dl_debug_bus``           bus master: one word access at a time to the scratchpad, the register
                           bus or the fabric, by address region
``dl_debug_spm_merge``     merge of the bus master's scratchpad accesses ahead of slave lane 0
=========================  =========================================================================

Clocks and the APB side
-----------------------

The APB4 completer runs on ``clk_fabric``. Each access (``PSEL`` and ``PENABLE``) crosses to
``clk_core`` as one request through ``dl_cdc_handshake`` (address, write, write data, strobes) and
its answer (read data, error) crosses back the same way; ``PREADY`` stays low until the answer is
back, so every access has wait states (about six ``clk_fabric`` cycles plus the module's own
time). The module registers are in ``clk_core``.

* Address: ``PADDR[8:2]`` is the debug module register number of the debug specification
  (*Debug Module Registers*); ``PADDR[1:0]`` are ignored. ``PADDR[31:9] != 0`` is a hole: the
  access completes with ``PSLVERR`` and has no effect. Inside the window a register number that
  is not implemented reads 0 and ignores writes, as the debug specification requires.
* ``PSTRB``: a write with ``PSTRB != 4'b1111`` writes the whole register anyway (the debug
  module registers are 32-bit registers); ``PPROT`` is ignored.
* The module answers every access in the ``clk_core`` cycle in which it takes it, so the wait
  states of an access are those of the two crossings. A write to ``command`` completes once the
  command has started; the command then runs with ``abstractcs.busy`` = 1 and the debugger polls
  ``abstractcs`` (the debug specification's protocol). An access that arrives while a command
  runs is answered at once as well, following the debug specification's busy rules (below).
* A write to ``dmcontrol`` completes once the register is written; halt and resume progress is
  read in ``dmstatus``.

Registers
---------

Register numbers as in the debug specification. Fields not listed read 0 and ignore writes.

==========  ==============  ===================================================================
number      register        implemented fields
==========  ==============  ===================================================================
0x04        ``data0``       32 bits, read and write; argument and result of commands
0x05        ``data1``       32 bits, read and write; the address of memory-access commands
0x10        ``dmcontrol``   ``haltreq`` [31], ``resumereq`` [30] (write 1), ``ackhavereset``
                            [28] (write 1), ``hartsello`` [25:16] (``hartselhi`` reads 0,
                            ``hasel`` reads 0), ``ndmreset`` [1] (reads 0, writes ignored:
                            not implemented), ``dmactive`` [0]
0x11        ``dmstatus``    ``allhavereset`` [19], ``anyhavereset`` [18], ``allresumeack`` [17],
                            ``anyresumeack`` [16], ``allnonexistent`` [15],
                            ``anynonexistent`` [14], ``allunavail`` [13], ``anyunavail`` [12],
                            ``allrunning`` [11], ``anyrunning`` [10], ``allhalted`` [9],
                            ``anyhalted`` [8], ``authenticated`` [7] = 1, ``version`` [3:0] = 2
0x12        ``hartinfo``    0: no data registers in memory or CSR space, no dscratch for the
                            debugger (there is no program buffer)
0x16        ``abstractcs``  ``progbufsize`` [28:24] = 0, ``busy`` [12], ``cmderr`` [10:8]
                            (write 1 to clear), ``datacount`` [3:0] = 2
0x17        ``command``     write only (reads 0); a write starts a command (below)
0x18        (below)         ``abstractauto``: 0 (no automatic re-execution)
0x38        ``sbcs``        0 (no system bus access; memory goes through abstract commands)
0x40        ``haltsum0``    bit *h* = hart *h* halted, for the existing harts
==========  ==============  ===================================================================

``dmactive``: out of reset 0. While it is 0 every other register and the per-hart ``resumeack``
flags hold their reset values (a write to another register is ignored, ``haltreq`` and
``resumereq`` are off) and no request reaches a core; ``havereset`` is the harts' state and is
kept. A command in flight when ``dmactive`` is written 0 runs to its end (its bus access cannot
be abandoned) and its result is discarded.

Harts
-----

Hart *h* (``hartsel``) is logical core *h*, 0 .. NumCores-1. The selected hart is the one that
``dmstatus``' any/all fields describe (only one hart is selected: ``hasel`` is 0).

* ``hartsel >= NumCores``: nonexistent; every any/all field but the nonexistent ones reads 0.
* A helper of a group (a core that is not the main core of its group while the group is formed,
  ``core_helper[h]`` of the redundancy unit) is unavailable: ``anyunavail`` = ``allunavail`` = 1,
  halted, running, resumeack read 0; a halt or resume request to it has no effect and stays
  pending until it is independent again, like its interrupts (architecture, *Grouping and
  split-lock*); an abstract command to it fails with ``cmderr`` = 4 (halt/resume).
* Otherwise hart *h* is the core in slot *h*, which in a group is the group's main core and
  therefore the group: the redundancy unit fans the main slot's debug requests and debug port
  out to every member (they halt, resume and step together, and a register write reaches every
  member); a halt of one member halts its group.
* ``halted`` = the slot's ``debug_halted``; ``running`` = not halted and the hart exists, is
  available and is not held by the redundancy or recovery unit (a held group reads neither
  halted nor running).
* ``havereset`` (per hart): set by the cluster reset; cleared by ``ackhavereset`` = 1 for the
  selected hart.
* ``resumeack`` (per hart): cleared when ``resumereq`` = 1 is written for the hart, set when the
  hart has left debug mode after it.

Halt, resume, step
------------------

* ``haltreq`` is a level: while it is 1 for the selected hart, the module drives that slot's
  ``debug_halt_req``; the core enters debug mode at an instruction boundary (``dcsr.cause`` =
  haltreq) and ``halted`` rises. Changing ``hartsel`` moves the request with it (only the
  selected hart is requested, as the debug specification allows for a module without hart
  arrays).
* ``resumereq`` = 1 (with ``haltreq`` = 0 in the same write; with both set the write acts as a
  halt request, as the debug specification orders) starts a resume of the selected hart if it
  is halted: the module drives the slot's ``debug_resume_req`` until ``debug_halted`` falls,
  then sets ``resumeack``. To a running hart it only sets ``resumeack`` at once.
* Single step: the debugger sets ``dcsr.step`` by an abstract register write, then resumes; the
  core executes one instruction (or takes one trap) and re-enters debug mode with
  ``dcsr.cause`` = step (the core document, *Debug*).
* Triggers: two per core, programmed through ``tselect``, ``tdata1`` and ``tdata2`` by abstract
  register access; a trigger with action 1 enters debug mode (``dcsr.cause`` = trigger). In a
  group the write reaches every member, so the trigger acts for the group.

Abstract commands
-----------------

A write to ``command`` while ``cmderr`` != 0 does nothing (the debug specification). Otherwise
``busy`` rises and the command runs:

``cmdtype`` = 0, access register:

* ``aarsize`` != 2 (32 bits) -> ``cmderr`` = 2 (not supported); ``postexec`` = 1 -> 2 (no
  program buffer); ``aarpostincrement`` increments ``regno`` in the command after a transfer.
* ``transfer`` = 0: nothing is transferred (the command succeeds; only the checks apply).
* The hart must be halted and available, else ``cmderr`` = 4 (halt/resume).
* ``regno`` 0x0000 - 0x0FFF (CSRs) and 0x1000 - 0x101F (GPRs) go to the slot's debug register
  port (``dl_dbg_reg_req_t``: write, regno, wdata = ``data0``); a read's ``rdata`` goes to
  ``data0``. A response with ``err`` (no such register, or not halted) -> ``cmderr`` = 3
  (exception). Any other ``regno`` (floating-point and above 0x101F) -> 3 without an access.

``cmdtype`` = 2, access memory:

* ``aamsize`` 0, 1, 2 (8, 16, 32 bits); others -> 2. ``aamvirtual`` is ignored (addresses are
  physical). The address is ``data1``; a write takes ``data0``'s low bytes, a read returns the
  value zero-extended into ``data0``. ``aampostincrement`` adds the access size to ``data1``
  after a successful access.
* A misaligned address (not a multiple of the size) -> ``cmderr`` = 5 (bus), no access.
* The access does not need a halted hart; it runs while cores run.
* The address region (architecture, *Address map*) selects the path:

  ==================  =====================================================================
  region              path
  ==================  =====================================================================
  scratchpad          ``dl_debug_spm_merge`` ahead of slave lane 0 (``dl_spm_req_t``, byte
                      enables from size and address); the response's ``err`` -> 5
  peripherals         the register bus as requester ``RegSrcDebug`` (``dl_reg_req_t``, the
                      page from address bits [19:12]); a sub-word access uses byte enables;
                      an ``err`` response -> 5. The alias page addresses the debug requester,
                      which has no per-core registers: err
  fabric              the fabric master's debug word source (``dl_data_req_t``), which the
                      master turns into a single-beat AXI access; SLVERR or DECERR -> 5
  hole                ``cmderr`` = 5, no access
  ==================  =====================================================================

``cmdtype`` = 1 (quick access) and any other type -> ``cmderr`` = 2.

While ``busy`` is 1, a write to ``command``, ``abstractcs`` or ``data0`` / ``data1``, or a read
of ``data0`` / ``data1``, sets ``cmderr`` = 1 (busy) if it is 0 and has no other effect (a read
returns the register's current value); other registers are read and written normally.

A command captures ``hartsel`` when it starts; ``aarpostincrement`` is accepted and has no
visible effect (``command`` is write-only and there is no ``abstractauto``).

Scratchpad merge
----------------

``dl_debug_spm_merge`` sits between slave lane 0 of ``dl_fabric`` and its scratchpad port. It
forwards one of the two requests (round-robin between them when both are valid, so neither
starves), passes the scratchpad's grant to the chosen one, and routes the response, which comes
exactly one cycle after the grant, by a registered copy of the choice. The cancel of a lane
access passes through unchanged for the lane; the debug module never cancels. Cost on the
scratchpad's request-to-grant path: one 2:1 select on the request and an AND on the grant.
Both inputs start at flops: the bus master's request is decoded from its access register and
state, and the lane's comes from the slave port's lane stages (*Fabric slave port*, Ordering
and throughput: due out of the port by 500 ps), so the merge's
output into the arbiter is that one select (its choice is two gates on the two valids and the
round-robin flop).

Ports of ``dl_debug``
---------------------

==========================  ====  ============================================================
port                        dir   meaning
==========================  ====  ============================================================
``clk_fabric_i``,           in    APB clock and its synchronized reset
``rst_fabric_ni``
``apb_req_i``,              in,   APB4 completer (``dl_apb_req_t`` / ``dl_apb_resp_t``)
``apb_resp_o``              out
``clk_i``, ``rst_ni``       in    core clock and its synchronized reset
``core_helper_i``           in    [NumCores] the core is a helper of a formed group
``core_held_i``             in    [NumCores] the slot's logical core is held (redundancy,
                                  recovery)
``halt_req_o``,             out   [NumCores] per slot, to ``slot_in[s].debug_halt_req`` /
``resume_req_o``                  ``debug_resume_req``
``halted_i``                in    [NumCores] ``slot_out[s].debug_halted``
``dbg_reg_req_valid_o``,    out,  [NumCores] per slot, the debug register port (valid/ready,
``dbg_reg_req_o``,          out,  response one per request, in order)
``dbg_reg_req_ready_i``,    in,
``dbg_reg_rsp_valid_i``,    in,
``dbg_reg_rsp_i``           in
``spm_req_valid_o``, ...    out   bus master's scratchpad port into the merge (valid/gnt,
                                  response one cycle after the grant)
``reg_req_valid_o``, ...    out   bus master's register-bus requester port (valid/ready with
                                  ``reg_src_req_page``; response valid)
``fab_req_valid_o``, ...    out   bus master's fabric word source (valid/gnt, response valid)
==========================  ====  ============================================================

Latency and ordering
--------------------

* One command at a time; a command's accesses are one word access, in order.
* Register access: the request leaves the cycle after the command is started; the core answers
  in two cycles (the core document); ``busy`` falls the cycle after the response.
* Memory access: one cycle to decode, the access on its path, ``busy`` falls the cycle after the
  response.
* Halt: ``debug_halt_req`` in the cycle after the ``dmcontrol`` write reaches ``clk_core``.

Assertions (end of each module)
-------------------------------

* Every port's valid and payload are stable until ready or grant; at most one access of the bus
  master outstanding; one response per request.
* ``halt_req_o`` and ``resume_req_o`` never both 1 for a slot, never to a helper; at most one
  slot with a halt request at a time.
* The merge: grant one-hot between the lane and the debug module, a response only to the
  requester granted the cycle before.
* APB: ``PREADY`` only in the access phase; one crossing outstanding; the ``clk_core`` side
  takes no access while its answer is still waiting to cross.

What is not implemented
-----------------------

Program buffer, system bus access, ``abstractauto``, hart arrays (``hasel``), ``hartreset``,
``ndmreset``, ``setresethaltreq``, authentication, quick access, more than one debug module, and
the trigger features listed in the core document as outside the subset.
