Core (``dl_core``) microarchitecture
====================================

``dl_core`` is the six-stage, in-order, dual-issue RV32IMAC_Zicsr_Zifencei_Zba_Zbb core of the
cluster, with machine and user modes, PMP, the core side of RISC-V External Debug Support 0.13, a
state-backup and restore port for rapid recovery and a commit trace for the Spike comparison. Its
port list is fixed in the unit interfaces document (section Core). This document describes the
back end and the integration; the front end (IF, AL) and the leaf units have their own sections,
included at the end.

File list: ``rtl/core/core.f`` (flat; users give ``-f rtl/pkg/pkg.f -f rtl/common/common.f -f
rtl/core/core.f``; the ALU uses ``dl_lzc`` from the common cells). Lint wrapper:
``lint/dl_core_lint.sv``.

=====================  =========================================================================
file                   function
=====================  =========================================================================
dl_core                top: front end, stages, CSR file, debug, triggers, port wiring
dl_core_backend_pkg    pipeline-register contents (ID/EX, EX/MEM, MEM/WB), CSR access port,
                       load alignment function
dl_core_issue          ID/IS: two decoders, interlocks, pairing, register read with WB bypass,
                       PMP execute check, execute triggers, ALU control decode, ID/EX
                       register
dl_core_regfile        31 x 32-bit registers in flops, four read and two write ports
dl_core_ex             EX: forwarding, two ALUs, two branch units, address generation, data
                       PMP check, multiplier stage 1, divider, prediction check, EX
                       exceptions, EX/MEM
dl_core_lsu            MEM: data request, cancel (registered PMP result, trap), orphan
                       responses, MEM/WB register
dl_core_wb             WB: commit, load data, CSR instruction, traps, interrupts, debug entry,
                       next PC, redirect register, WFI sleep, restore redirect, commit trace
dl_core_csr            machine CSRs, counters, PMP CSRs, trap entry, mret, interrupt selection
dl_core_debug          debug mode, dcsr, dpc, dscratch0/1, single step (with stepie),
                       register access port
dl_core_trigger        two mcontrol triggers (tselect, tdata1..3, tinfo)
dl_core_late_sel       2:1 select by a late signal (the grant, the stall) in front of
                       registers; kept as its own module in synthesis
dl_core_late_gate      AND of a late enable (hold, clear) in front of the data request port;
                       kept as its own module in synthesis
=====================  =========================================================================

References: RISC-V Unprivileged ISA manual; RISC-V Privileged Specification (machine level,
sections "Machine-Level CSRs", "Physical Memory Protection"); RISC-V External Debug Support 0.13
(chapters "RISC-V Debug", "Core Debug Registers", "Trigger Module").

Pipeline
--------

==========  ====================================================================================
stage       work
==========  ====================================================================================
IF          next fetch block prediction, L0 request (front end)
AL          fetch buffer, RVC expansion, two instruction slots to decode (front end)
ID/IS       decode (two decoders), interlocks, pairing, register read (4 ports) with a bypass of
            this cycle's WB writes, PMP execute check and execute triggers on both PCs, ALU
            operation decoded into one-hot controls (``alu_decode``); loads the ID/EX register
EX          forwarding from MEM and WB of both slots, two ALUs (Zba/Zbb), two branch units,
            address generation per slot, load/store trigger match, misaligned and hole checks,
            data PMP check of the access (result into EX/MEM), ecall/ebreak/mret/dret checks,
            multiplier stage 1 (carry-save partial products), divider; the prediction check;
            loads the EX/MEM register; store data is put on its byte lanes
MEM         data request from the EX/MEM register, cancel in the grant cycle (registered PMP
            result or an older trap), multiplier stage 2 (final add); loads the MEM/WB register
WB          load data from the response (aligned, extended), register write (two ports), CSR
            instruction (read, modify, write), exceptions, interrupts, debug entry, commit trace;
            loads the backup-report register
==========  ====================================================================================

Pairing
-------

Slot 0 is the older instruction. ID issues slot 0 when it has no interlock, and slot 1 with it
when all of these hold:

* neither is ``single_issue`` (CSR, fence, fence.i, AMO, LR/SC, ecall, ebreak, mret, dret, wfi,
  illegal), neither has a fetch error, and slot 0 is no system or CSR instruction;
* not both use the load/store unit, not both are branches or jumps, not both are multiply or
  divide, and slot 1 is no divide (the divider takes slot 0 only);
* slot 1 does not read slot 0's rd (no RAW inside a pair; WAW is allowed, slot 1 wins);
* slot 1 has no interlock of its own, and no single step is active.

Supported pairs therefore include ALU+ALU, ALU+load/store, load/store+ALU, ALU+branch,
branch+ALU, mul+ALU, ALU+mul, load+branch and mul+branch.

Serializing instructions: CSR instructions, every system instruction (ecall, ebreak, mret, dret,
wfi, fence, fence.i) and every instruction with an exception known in ID let nothing younger issue
until they have left WB. CSR writes (privilege, PMP, mstatus.MPRV, mie, mtvec, triggers) are
therefore seen by every younger instruction without tracking, and a CSR read sees every older
commit. fence needs no other action: every access completes in order before a younger one is
visible (scratchpad accesses are performed when granted, in order; accesses outside the
scratchpad block until their response), so it orders all that fence can order; AMO aq/rl bits are
ignored for the same reason.

Forwarding network and interlocks
---------------------------------

EX operands come, youngest producer first, from the EX/MEM register (slot 1, slot 0), the MEM/WB
register (slot 1, slot 0) or the ID/EX register (the register file read in ID, which already has
this cycle's WB writes bypassed in). The selects come from the registered rd fields of MEM and WB
against the registered source fields in EX. While an instruction waits in EX (divider, MEM
stall), its operand registers are reloaded with the forwarded values every cycle, so a producer
that commits meanwhile is not lost.

Values and when they can be forwarded:

==================  ================================  ========================================
producer            value exists                      consumer may be in EX when the producer
                                                      is in
==================  ================================  ========================================
ALU, branch link,   end of EX                         MEM (next instruction: no interlock)
divider
multiplier          end of MEM (second stage)         WB: one-cycle interlock
lw, AMO, LR, SC     in WB, from the data response     WB for ALU and multiplier operands and
                                                      store data (one-cycle interlock); after WB
                                                      for everything else (two cycles)
lb, lbu, lh, lhu    in WB, after alignment            after WB (two cycles) for every consumer
CSR read            in WB                             after WB (serialized anyway)
==================  ================================  ========================================

Load-use distance, chosen from timing: the scratchpad grants in MEM, reads the bank at the end of
MEM and returns the word in WB; the response reaches the core's port 30 % into the cycle (the port
budget of the implementation document). A full forward of the response into every EX consumer would
put the response routing, the load alignment and then the branch compare with the redirect
generation, or the address adder with the region decode, PMP and trigger compare, behind the bank's
output in one cycle; that does not fit 2.5 ns. The core therefore forwards only the response word of
a word load (``lw``, AMO, LR, SC: these need no byte select or sign extension), unaligned, through a
last 2:1 select after the normal forwarding mux, and only into the two ALUs, the multiplier's first
stage and the store data. Behind the response there is then one select and the 32-bit add (1.1 ns)
or the multiplier's carry-save levels (no carry-propagate add in EX, see the multiplier). An earlier
version also forwarded byte and halfword loads through the alignment logic; synthesis showed the
response -> alignment -> multiplier and ALU paths failing by up to 133 ps (see the synthesis
results), so the alignment was taken off the forwarding path. Byte and halfword loads, and branches,
address generation, the divider and CSR operands, interlock one cycle more and read the value
through the register-file bypass in ID. So the load-use interlock is one cycle for word loads into
ALU, multiply and store-data consumers, and two cycles for every consumer of a byte or halfword load
and for address, branch, divide and CSR consumers. One cycle was needed for the performance target:
the compiled matrix-multiply inner loop (``lw; lw; addi; addi; mul; add; bne``) runs in six cycles
instead of seven (an experiment with a two-cycle distance for the multiplier's operands, not kept in
the repository, measured 0.993 IPC with ``make perf_core_ipc``).

Interlock rules in ID (per source register, x0 never interlocks): stall while a load, AMO, LR/SC,
CSR instruction or multiply that writes it is in EX; stall while a CSR instruction or a byte or
halfword load that writes it is in MEM; stall while a word load (lw, AMO, LR/SC) that writes it
is in MEM unless the consumer operand takes the forwarded load data (ALU or multiply operand,
store data of a plain store). An assertion in EX checks that load data is forwarded only from a
word load and only into those operands.

Stall and flush rules
---------------------

* WB stalls while it holds a granted access outside the scratchpad whose response has not come,
  and while ``hold_i`` is high. A scratchpad access answers in the cycle after its grant, so it
  never stalls WB.
* MEM stalls when WB stalls, or when its access must be sent and is not granted (or may not be
  sent yet, see the load/store unit).
* EX stalls when MEM stalls or the divider has not finished; ID issues nothing while EX stalls.
* The MEM stall, and every stall behind it, depends on ``data_gnt_i``, which comes late (see
  *Grant timing* below). ID therefore offers its issue to the front end without the stall, and
  every register that the stall controls is loaded through a last select by the stall (or the
  grant) between its next values for both outcomes.
* ID issues nothing while a redirect is on its way to the front end (its instructions are stale),
  in debug mode, during WFI sleep, after the stepped instruction, while a serializing instruction
  is in flight, or while held.
* Mispredict (EX, when EX advances): the EX/MEM register takes the branch; a slot-0 mispredict
  kills slot 1; the ID/EX register loads nothing in the same edge; the redirect and the
  predictor update (``bp_update_t``, also for a predicted-taken non-branch, reported not taken and
  not conditional) leave from registers in the next cycle. The front end restarts fetch one
  cycle later. ``issue_o`` to the front end never depends on a flush (the front end discards
  everything on the redirect anyway), which keeps the flush off the front end's timing.
* Flush (WB: exception, interrupt, debug entry, mret, fence.i): every younger instruction in EX,
  MEM and ID/EX is discarded, the MEM access granted in the same cycle is cancelled, and a
  registered redirect is sent (trap vector, dpc, mepc, or the instruction after fence.i). A WB
  redirect has priority over a pending EX redirect.

Load/store unit
---------------

* One access per pair. The request (address, byte enables, store data on its byte lanes, AMO
  type) is the EX/MEM register's access, sent when no orphan response is owed and no blocking
  access is in WB (a blocking access also only with nothing sent in WB). It leaves from a
  request register of its own: each cycle that register is loaded with the request of the
  next cycle's MEM and WB state (the next values of the EX/MEM, MEM/WB and orphan registers),
  computed for both outcomes of the grant, the grant selecting last. ``data_req_o`` is the
  register; ``data_req_valid_o`` is its valid through one AND with ``!hold_i && !clear_i``
  (``dl_core_late_gate``), so no request leaves in a held or cleared cycle. A hold or clear also
  empties the register for the next cycle; this never delays a request, because a hold ends
  only after a clear, which empties MEM. Neither ``data_gnt_i`` nor ``data_rsp_i`` reaches the
  request in its own cycle. Payloads are zero when the valid is low (lockstep-friendly), except
  in the first cycle of a hold or clear, where the valid drops at once and the payload one cycle
  later. Assertions check that the register equals the request of the current state in every
  cycle not preceded by a hold or clear (``a_req_register``), and is empty after one.
* Scratchpad accesses answer exactly one cycle after the grant and may follow each other back
  to back; a granted access moves to WB in the same edge.
* Accesses outside the scratchpad (fabric region, uncached; peripherals) are blocking: such an
  access is sent only when no access is outstanding, and no access is sent while it waits for
  its response. Their SLVERR/DECERR responses are therefore precise access faults.
* Holes are faulted locally: an address whose region (``dl_decode_region``) is a hole raises a
  load or store/AMO access fault in EX and is never sent. AMOs and LR/SC outside the scratchpad
  are sent as blocking accesses and the data router answers them with ``err``.
* Misaligned halfword and word accesses (all AMO/LR/SC are word accesses) raise load or
  store/AMO address-misaligned exceptions in EX and are never sent.
* ``data_cancel_o`` is raised in the grant cycle when the PMP denies the access (the instruction
  then traps in WB with an access fault after its response has come) or when an older
  instruction traps or the WB takes an interrupt or debug entry in that cycle. The PMP check is
  made in EX on the computed address and its result travels in the EX/MEM register
  (``pmp_deny``), so the cancel is the OR of a register and the flush. That is exact because
  nothing changes the PMP state or the data privilege between EX and the grant: CSR
  instructions and mret serialize (nothing younger issues until they have left WB), traps flush
  the access, and debug writes and restores happen with an empty pipeline. A cancelled
  access whose instruction is discarded leaves an orphan response: the unit drops the next
  response and sends nothing until it has come.
* AMO and LR/SC are data-port requests with ``dl_amo_e``, executed in the bank. The response
  gives the old value (AMO, LR) or the SC status (0 success), written to rd.
* An error response to a granted access raises a load access fault (loads, LR) or store/AMO
  access fault (stores, SC, AMOs) with ``mtval`` = the address.

Exceptions of one instruction, highest priority first: execute trigger (breakpoint, or debug
entry), instruction access fault (fetch error, PMP execute), illegal instruction (decoder; dret
anywhere, mret in U mode; CSR access checked in WB: unknown address, privilege, write to a
read-only CSR, user counter not enabled in ``mcounteren``), ecall, ebreak, load/store trigger,
address misaligned, access fault (hole in EX, PMP checked in EX and taken with the request's
cancel in MEM, error response in WB). ``mtval``:
the PC for instruction access faults and breakpoints, the instruction bits (16 bits for RVC) for
illegal instructions, the address for load/store exceptions, 0 for ecall.

Traps and interrupts
--------------------

Exceptions are taken in WB, in program order: slot 0 traps, or commits and then slot 1 traps or
commits. Interrupts and halt requests are taken at an instruction boundary in WB: before slot 0
when neither slot has a granted access, else before slot 1 after a committing access in slot 0,
else in the next cycle; with an empty WB they are taken at ``next_pc`` (the PC of the next
instruction to commit) and everything younger in the pipe is discarded. So no access that has
been performed is ever re-executed after an interrupt. The same rule holds for a halt request
and the entry after a single step. An instruction whose data access was granted (and not
cancelled by the PMP) therefore leaves WB only by its commit or by its own trap (an error
response): never by an interrupt or a debug entry taken in its place, and never by a flush,
since only WB flushes and a granted access in MEM is cancelled when WB flushes in its grant
cycle. The recovery unit's replay log relies on this (``mem_retire``, below); an assertion in
WB checks it for both slots, and an assertion in ``dl_core`` keeps the count of granted,
uncancelled accesses not yet reported with ``mem_retire`` from going below zero or past 3.

Interrupt priority: MEI (11) > MSI (3) > MTI (7) > platform interrupts 31, 30, ... 16 (higher
number first; the Privileged Specification leaves the platform order to the platform, and Spike
does not model it). An interrupt is taken when ``mip & mie`` is non-zero and the hart is in U
mode or ``mstatus.MIE`` is set, not in debug mode, and not while single-stepping unless
``dcsr.stepie`` is set. Vectored ``mtvec`` sends interrupts to base + 4 x cause, exceptions to base.

WFI commits and puts the core to sleep (``sleep_o``, registered): ID issues nothing until an
enabled interrupt is pending (``mip & mie``, whatever ``mstatus.MIE``) or a halt request comes;
``wake_o`` is that condition, combinational from the inputs and ``mie``. WFI is legal in U mode
(``mstatus.TW`` is not implemented).

CSRs
----

======================  =======  =======================================================  =========
CSR                     address  implementation                                           reset
======================  =======  =======================================================  =========
mstatus                 0x300    MIE, MPIE, MPP (M or U; 01/10 written become U), MPRV;   0
                                 other fields read 0
mstatush                0x310    reads 0                                                  0
misa                    0x301    0x4010_1105 (RV32 ACIMU), writes ignored
mie                     0x304    bits 3, 7, 11, 16..31                                    0
mtvec                   0x305    base and mode 0 or 1 (bit 1 reads 0)                     0
mcounteren              0x306    CY, IR, HPM3..HPM(2+NumHpmCounters)                      0
mcountinhibit           0x320    CY, IR, HPM3..                                           0
mhpmevent3..31          0x323..  5-bit event index (hpm_event_e) for implemented          0
                                 counters, others read 0
mscratch                0x340                                                             0
mepc                    0x341    bit 0 reads 0                                            0
mcause                  0x342    all bits writable                                        0
mtval                   0x343                                                             0
mip                     0x344    MSIP, MTIP, MEIP and 16..31 from ``irq_i``, read-only
pmpcfg0..3              0x3A0..  entries < PmpRegions; L locks; W without R reads 0;      0
                                 bits 6:5 read 0
pmpaddr0..15            0x3B0..  entries < PmpRegions; locked entry and the address       0
                                 below a locked TOR entry ignore writes
mcycle(h), minstret(h)  0xB00..  64-bit; a CSR write to either half wins over the      0
                                 whole counter's increment in that cycle
mhpmcounter3..31(h)     0xB03..  64-bit, NumHpmCounters implemented, others read 0        0
cycle, instret,         0xC00..  read-only aliases, U-mode access needs the mcounteren
hpmcounterN (h)                  bit; time/timeh are not implemented (illegal)
mvendorid, marchid,     0xF11..  0
mimpid, mconfigptr
mhartid                 0xF14    ``hart_id_i``
tselect                 0x7A0    0..1                                                     0
tdata1                  0x7A1    mcontrol (type 2): dmode, action, m, u, execute,         type 2
                                 store, load                                              only
tdata2                  0x7A2    match address                                            0
tdata3 / tinfo          0x7A3/4  0 / 0x4 (type 2)
dcsr                    0x7B0    debug mode only: xdebugver 4, ebreakm, ebreaku, stepie,  prv = M
                                 cause, step, prv; ebreaks, stopcount, stoptime, mprven,
                                 nmip read 0 (no S mode; counters run in debug mode; no
                                 timer in the core; no program buffer; no NMI)
dpc, dscratch0/1        0x7B1..  debug mode only                                          0
======================  =======  =======================================================  =========

Counters count while not held; ``minstret`` counts retired instructions (trapping instructions
do not retire). HPM events (``hpm_event_e``): 1 load-use interlock cycles, 2 cycles waiting
for a grant or a blocking response, 3 cycles decode has no instruction (outside mispredict
refill), 4 mispredict refill cycles, 5 divider cycles, 6 mispredicts, 7 retired loads, 8
retired stores; 0 and 9 .. 31 count nothing. CSRs that do not exist raise an
illegal-instruction exception.

Debug
-----

* Halt: ``debug_halt_req_i`` is taken like an interrupt at an instruction boundary (higher
  priority than interrupts); dpc = the PC of the next instruction, dcsr.cause = 3 (haltreq), or 2
  / 1 when the instruction at that boundary has a trigger or ebreak debug entry. dcsr.prv = the
  privilege. ``debug_halted_o`` is high in debug mode.
* ebreak enters debug mode (cause 1, dpc = the ebreak) when dcsr.ebreakm (M mode) or
  dcsr.ebreaku (U mode) is set, otherwise raises a breakpoint exception.
* In debug mode the core issues nothing (there is no program buffer); the front end is
  redirected to dpc and idles. The register access port reads and writes GPRs (regno 0x1000 +
  i, through register-file read port 0 and write port 0) and CSRs (regno = CSR address, through
  the same access port as CSR instructions). The request is registered before it reaches the
  register file and the CSR next state (so the backup port never sees the request port
  combinationally); the response comes two cycles after the request. ``err`` when not halted,
  for an unknown register or a write to a read-only CSR.
* Resume (``debug_resume_req_i`` while halted): the privilege becomes dcsr.prv and fetch restarts
  at dpc (dret semantics). With dcsr.step, exactly one instruction issues, or one trap is taken;
  when the pipeline is empty after it (the instruction committed, or trapped: then dpc is the
  trap handler), the core re-enters debug mode with cause 4. With dcsr.stepie 0 no interrupt is
  taken while stepping. With dcsr.stepie 1 a pending enabled interrupt is taken by the step
  before its instruction executes: the core halts at the first instruction of the handler
  (dpc = the vector, mepc = the instruction that was to be stepped), nothing retired.
* dcsr.ebreakm and dcsr.ebreaku choose per privilege whether ebreak enters debug mode; dcsr.prv
  is writable (M or U; 01 and 10 become U).
* Triggers: two mcontrol triggers with exact-address match on the PC (execute, both issue
  slots) and on the load/store address (EX); action 0 raises a breakpoint exception (mtval = the
  address), action 1 (only with dmode, writable in debug mode only) enters debug mode before the
  instruction executes. Triggers never fire in debug mode.
* Specified subset, not a missing feature: the debug subset of the requirements needs two
  triggers per core and no chaining. Trigger chaining is not supported (mcontrol.chain reads 0
  and ignores writes), ``tcontrol`` (0x7A5) does not exist (an access is an illegal
  instruction; no trigger action enters M mode, so its mte and mpte bits would have nothing to
  do), and ``dcsr.stopcount`` reads 0 (the counters keep counting in debug mode), as do
  ebreaks, stoptime, mprven and nmip. Also outside the subset: masks, match types other than
  equal, timing "after", hit bits.

PMP use
-------

Five ``dl_core_pmp`` instances: two per issue slot in ID (execute permission, current
privilege), one in EX for the data access on the address adder's output (read, write or both
for AMOs; the privilege is ``mstatus.MPP`` when ``mstatus.MPRV`` is set, else the current one),
its result registered in the EX/MEM register. The two ID checks of a slot take the halfword at
the PC and the instruction's last halfword at the address it was fetched from (``pc_second`` of
``fe_instr_t``, from the fetch buffer's block address registers, so no adder sits in front of
the check; pc + 2 for a 32-bit instruction). With 4-byte granules a 32-bit instruction at
pc[1] = 1 straddles two granules and both are checked; for every other instruction both checks
give the same answer. A fetch violation is an instruction access fault at that instruction
(``mepc`` = its PC) with ``mtval`` = the address of the faulting halfword: the PC when the first
halfword is denied (also when both are), pc + 2 when only the second is. The Privileged
Specification allows the address of the faulting portion; Spike reports the same, and
``core_pmp_straddle`` compares it. A fetch error response on the second halfword's block alone
reports pc + 2 in the same way. A data violation cancels the request in the grant cycle and
becomes a load or store/AMO access fault.

Commit, backup, restore, clear
------------------------------

* ``backup_o`` leaves the core from registers (unit interfaces, *Backup report timing*): the
  report of cycle t describes the commits of cycle t - 1. ``rf_we``, ``rf_waddr`` and
  ``rf_wdata``: the register writes of those commits (slot 0 older; address and data 0 when
  not written). ``csr``: the machine state after them, which is the CSR state register itself
  (no copy; the counters are the select between their value and sum registers by their
  registered pending increment, see the timing budget). ``next_pc``: the PC of the next
  instruction to commit after them (updated by commits, traps, mret, debug entry and resume,
  restore). ``mem_retire``: among those commits the instruction of the oldest granted,
  uncancelled data access left WB, by its commit or by its trap on an error response (there is
  one access per pair, so at most one such instruction a cycle; a PMP-cancelled access never
  sets it). No input and no commit decision reaches ``backup_o`` in the same cycle. In the
  cycle after a clear the report shows no register write, no ``mem_retire`` and ``next_pc`` =
  ``boot_addr_i`` (where fetch starts unless a restore writes a PC); a restored PC is
  reported from the cycle after its write. The report register has 109 flip-flops (the CSR
  state is not copied).
* ``hold_i``: no fetch or data request leaves, nothing commits, counters stop, every stage holds.
* ``clear_i``: the valid bits of every stage, the redirect, predictor-update and orphan-response
  registers, the divider and multiplier, WFI sleep, debug mode and the debug and trigger CSRs,
  and the whole front end (predictor tables included) return to their reset values. The register
  file and the machine CSR state stay (they are architectural and are restored). Debug CSRs and
  triggers are cleared so that the members of a group are identical after a restore; a debugger
  must set its triggers again after a recovery.
* Restore, while held after a clear: ``restore_i.rf_we`` writes up to two registers a cycle
  (restore has priority over the other register-file writers), ``csr_we`` loads the whole CSR
  state, ``pc_we`` sets ``next_pc`` and sends a registered redirect to that PC to the front end
  in the next cycle, while the core is still held (the front end takes redirects during a hold;
  nothing leaves). On release (``hold_i`` low) the first fetch request is therefore the
  restored PC's block, in the release cycle; a PC written in the last held cycle reaches the
  front end in the release cycle instead, which costs a killed fetch of ``boot_addr_i`` and
  two cycles but is still correct. ``sleep_o`` is 0 after a clear (the sleep flop is cleared);
  ``wake_o`` stays the pending-and-enabled condition of the (restored) ``mie``. The cluster
  opens a core's clock gate while its hold or clear is high, so a sleeping core sees both.
  ``hold_i`` stays high for at least one
  cycle after the last restore write with ``csr_we``: the counters' sum registers are
  recomputed from the restored values in that cycle (an assertion checks that no counter counts
  then).
* Outputs with a valid bit carry zero payloads when not valid (``data_req_o``: from the cycle
  after a hold or clear rises, see the load/store unit), so that the copies of a group
  compare equal even though datapath registers have no reset.

Commit trace
------------

``trace_o[1:0]``, slot 0 older: one entry per retired instruction and per instruction that takes
an exception (``trap``, ``cause`` = mcause, no register or memory write); an interrupt or debug
entry shows no entry. ``insn`` holds the fetched bits (16 for RVC), ``priv`` the privilege the
instruction ran in, ``rd_we`` for rd != x0, ``mem_we`` for stores, AMOs and successful SCs with
the computed byte address, the written value right-aligned (store data masked to its size; the
new value of an AMO, computed in WB from the old value in the response), and the byte enables.

Timing budget (2.5 ns, ASAP7 slow corner)
-----------------------------------------

=========  ==================================================================================
stage      critical work (estimates from the figures of the requirements: 32-bit add 1.1 ns,
           16x16 multiply 1.5 ns)
=========  ==================================================================================
ID/IS      AL register -> decoder -> interlock compare (5-bit against EX/MEM rd) -> pairing ->
           issue to the front end; in parallel register read (32:1) and WB bypass -> ID/EX
EX         forwarding select (registered rd compares) -> operand mux -> 32-bit add / compare
           -> target compare -> mispredict -> kill of slot 1 and the redirect register; AGU add
           -> region decode / trigger compare / data PMP -> exception and ``pmp_deny``; forward
           mux -> multiplier partial products and carry-save levels; WB response word (word
           loads only) -> last forward select -> ALU, multiplier, store data
MEM        EX/MEM register -> data request (from registers, hold as the last AND); grant ->
           last select of the stall-controlled registers (see *Grant timing*); registered
           ``pmp_deny`` or flush -> cancel; multiplier final add
WB         response valid/err -> commit/trap decision -> flush, redirect register, CSR update,
           register write, cancel of the younger access; CSR read mux -> read-modify-write
=========  ==================================================================================

The longest control paths were the grant -> MEM stall -> every stage enable and ``issue_o``
(now a last select, below), and the response error -> trap -> flush and cancel. The unit's ports have 70 % of the period from an
input to a register or from a register to an output and 40 % from an input to an output (the
port budgets of the implementation document); the design keeps those paths short as follows.

* ``backup_o`` comes from registers: the report register (register writes, ``mem_retire``,
  next PC, loaded from the commit decision) and the CSR state register, whose counter fields are a
  2:1 (minstret 3:1) select among registers by a registered pending bit. The commit decision, the
  load data and the interrupt lines end at those registers (input to register, 70 % of the period)
  instead of running to the port. Every 64-bit counter (mcycle, minstret, the HPM counters) keeps
  registered copies of its value plus 1 and plus 2 (minstret, which counts up to two a cycle: plus 1
  to plus 4) and the increment of the last cycle as a pending bit (minstret: a pending count of 0 to
  2). The value now (on ``backup_o``) is a select between the value register and a sum register by
  the pending bit; the registers load the value now and its sums, which are selects by the pending
  bit of the registered sums and one increment of the highest sum register. So no late enable
  (``hold_i``, an event, the retire count) reaches a carry chain, and the adders are between
  registers only. A CSR write loads the written value and its sums (adders behind the write data,
  register to register); a restore loads the value registers only, and the sums are recomputed from
  them in the next cycle, in which the core is still held (asserted: no counter counts in the cycle
  after a restore write, and the sum registers equal the values plus 1 .. 4 in every other cycle).
  The earlier form, which added in 32-bit halves from the registers and applied the enable after the
  sums, did not survive mapping: abc merged the enable back into a ripple carry chain (see the
  synthesis results).
* The load data forwarded into EX is the response word of a word load without alignment (see
  the load-use distance above): one 2:1 select behind the response.
* The multiplier has no carry-propagate adder in EX (carry-save rows into its EX/MEM register,
  the final add in MEM).
* The data PMP check is in EX on the address adder's output, registered in EX/MEM; the cancel
  output is the OR of that register and the flush, gated by the request valid.
* The debug register request is registered before it reaches the register file and the CSR
  next state.

Grant timing
~~~~~~~~~~~~

The data request goes out, through the redundancy unit and the data router, to the bank
arbiter of the scratchpad, and its grant comes back in the same cycle. The cluster's path budgets
(the implementation document, *path budgets of the scratchpad grant loop*) give the core: the
request (``data_req_valid_o``, ``data_req_o``) settled 300 ps after the clock edge; the grant
(``data_gnt_i``) arriving 1,500 ps after it, leaving 1,000 ps to the core's registers, setup
included. The hold and clear inputs are budgeted at 200 ps (a few gates after the redundancy
unit's registers). The core meets these as follows.

* Request: the request register (see the load/store unit) drives ``data_req_o`` directly and
  ``data_req_valid_o`` through one AND with ``!hold_i && !clear_i``, in a module kept apart in
  synthesis (``dl_core_late_gate``) so that the mapper cannot fold the late hold back into other
  logic. An earlier form computed the request from the EX/MEM and MEM/WB registers in its own
  cycle (about ten levels: 517 ps after the edge, -217 ps against the budget, ``make
  synth-dl_core``); the register's next value is now computed one cycle ahead, behind the EX
  stage's EX/MEM input.
* Grant: every register whose next value depends on the grant gets that value as a 2:1 select,
  as its last gate, between the next value computed for each outcome from registers only. The
  grant itself selects only: the MEM stall and the grant-wait event, each computed for "granted"
  and "not granted" (``stall_if_gnt``, ``stall_if_no_gnt`` in ``dl_core_lsu``), and the orphan
  flag. The MEM stall (late) then selects, through an OR with the divider wait for the EX stall,
  between the stalled and the running next values of:

  - the ID/EX register with its valid bits (``dl_core_issue``: issued instructions when EX
    advances, the forwarded operands refreshed when it holds);
  - the fetch buffer's read side in the front end (read pointer, count, filled flags, read
    position, fresh flag: ``dl_core_align`` computes them for the issue that ID offers and for
    no issue);
  - the EX/MEM and MEM/WB registers, the multiplier's stage register, the divider flags and the
    redirect and predictor-update registers, whose stall is already a plain enable or one AND in
    front of the register;
  - the single-step flag, the mispredict-refill flag and the performance-event register, one or
    two gates behind the taken issue and the redirect.

  ID's ``issue_o`` is the offer without the stall; the front end consumes it unless
  ``issue_stall_i`` (the EX stall) is high. The mispredict kill that ID applies to its valid bits
  (``ex_kill_o``) is likewise the mispredict without the stall. The selects that sit in front of
  deep next-state logic (the MEM stall, the ID/EX register, the fetch buffer's read side, the
  orphan flag) are instances of ``dl_core_late_sel``, kept apart in synthesis: the mapper does not
  see the grant's late arrival and would otherwise merge the select into the logic in front of
  it (it did: the earlier form put about 14 levels between the issue and the fetch buffer's
  count, 1,370 ps after the grant). The stall's fanout tree (about 2,000 register inputs) is
  built behind the select.
* Ordering: none of this changes what the core computes. Each selected register takes, in every
  cycle, the value the earlier form gave it: the two alternatives are the earlier next-state
  logic evaluated with the stall at 0 and at 1, and the stall is the same signal. One rewrite
  needs an argument: the MEM/WB register records an access as sent when it loads it, without
  looking at the grant, because it loads only when MEM does not stall, and MEM does not stall
  with an access in it unless that access is granted (asserted: ``a_loaded_access_granted``).
  The orphan flag is set by a grant of a flushed access exactly as before.

The ALU's operation-select path: the 5-bit ``alu_op_e`` is decoded in ID/IS into
``alu_ctrl_t`` (adder subtract and signed-compare bits, a one-hot pre-shift, shifter controls, a
one-hot result select) and registered in ID/EX, so EX has no operation decode in front of the
adder or the result; the result is a flat AND-OR of the unit outputs. Simple ALU operations keep
their latency (result at the end of EX, forwarded to the next instruction).

Synthesis results
~~~~~~~~~~~~~~~~~

``dl_core`` alone at flow-offload (``make synth-dl_core``; Yosys with abc at 2500 ps, OpenSTA at
the ASAP7 slow corner, unplaced, ideal clock; every input delayed and every output required at
30 % of the period, so input to output paths get 1.0 ns). abc maps for the period and does not
see the port budgets, so a path that it finds uncritical from register to register can come out
as a ripple structure that fails its port budget; the RTL must therefore keep the late inputs
and the port outputs structurally away from carry chains.

Two runs of ``make synth-dl_core``, both on the RTL at the time named:

* Before the changes described in this section (the counters in 32-bit halves with the enable
  applied last, the debug request registered, the ALU selects decoded in issue and the load
  alignment as AND-OR terms were already in): 91,797 cells, 11,470 um2, 9,059 flip-flops; worst
  slack -1,175.9 ps, 500 failing endpoints of 14,266. Failing: ``hold_i`` -> counter increment ->
  ``backup_o`` (370 endpoints, -1,175.9 ps; abc had merged the enable into a ripple carry chain of
  19 OR3 cells), ``hold_i`` -> CSR register (55, -463.9 ps), a counter register -> ``backup_o``
  (-542.0 ps), ``data_rsp_i`` -> load alignment -> multiplier stage 1 (15, -133.4 ps) and -> EX/MEM
  register through the ALU (60, -121.2 ps). The ``dbg_reg_req_i`` and PMP -> ``data_cancel_o`` paths
  no longer failed. Register to register: +170.0 ps.
* The RTL as it is now (counters with registered sums and a pending increment, word-only load
  forwarding, carry-save multiplier, data PMP in EX): 117,588 cells, 14,449 um2, 10,468
  flip-flops, no macros; worst slack -156.7 ps, 17 failing endpoints of 17,095, total negative
  slack -1,154.3 ps; the Yosys step took 16 min 50 s on this machine.

==========================  ========  ========================================================
kind                        worst     path
==========================  ========  ========================================================
input to output             -156.7    ``irq_i[10]`` -> ``backup_o[24]`` (25 levels)
input to register           +512.5    ``data_rsp_i[3]`` -> EX/MEM register (29 levels)
register to output          +224.3    debug-mode register -> ``backup_o[24]`` (29 levels)
register to register        +588.4    a counter sum register -> a counter sum register
==========================  ========  ========================================================

Every failing endpoint is ``backup_o[31:13]``, the ``next_pc`` field, from ``irq_i``: a pending
interrupt -> interrupt select and cause -> the vectored trap address ``mtvec`` base + 4 x cause
(an adder whose carry runs to bit 31: four MAJ cells, then an OR chain) -> ``next_pc`` ->
``backup_o``, an input to output path with 1,000 ps. Not fixed yet (known issue). The fix
planned: register the interrupt lines (``mip`` one cycle later; interrupts are asynchronous,
and the enables stay current), or keep ``mtvec`` base[31:7] + 1 in a register so that the
vectored address is a 5-bit add and a select. The load forwarding paths now have at least
+512.5 ps and the multiplier more; the counters leave no port path of their own. The area grew
by 26 % (cells by 28 %): the carry-save multiplier and the counters' sum registers (1,409 more
flip-flops) with their adders. The counter adders behind the write data and the recomputation
after a restore could share one adder per sum (both are register paths), which was not done.

* The RTL with the grant-loop rework (grant as the last select, request register, port copies
  of the fetch request), against the grant-loop budgets (request out by 300 ps, grant in at
  1,500 ps, hold and clear in at 200 ps): 126,354 cells, 15,285 um2, 10,704 flip-flops; worst
  slack +21.5 ps (``hold_i`` -> ``data_req_valid_o``, 2 levels), no failing endpoint of
  17,518. The grant reaches its worst register (an EX/MEM bit) at 2,067.8 ps, +424.5 ps;
  ``data_req_o`` settles at 124.8 ps, ``fetch_req_valid_o`` at 269 ps (``make synth-dl_core``;
  the grant and fetch figures from OpenSTA on the same netlist). ``make
  synth-dl_core_frontend``: +734.4 ps, no failing endpoint.

Not run: board-mgmt synthesis, placement and routing (the figures above have no wire delay;
a path with little margin is not yet safe).

Measured figures
----------------

Measured with zero-wait memories (the core test bench's ``+fast``), flow-offload:

* IPC of the 24x24x24 int32 matrix multiply kernel: 1.149 (101,013 instructions in 87,923
  cycles), against the requirements' 1.1 (``make perf_core_ipc``; ``make test_core_ipc_target``
  fails below 1.1).
* Mispredict penalty: 4.02 cycles per wrong ``jalr`` target, 4.47 cycles per taken branch
  predicted not taken (``make perf_core_mispredict``).
* Load-use distance: 1.00 interlock cycle between a word load and a dependent ALU, multiply or
  store-data consumer; 3.05 cycles per load in a chain of dependent loads (address consumers
  wait two cycles) (``make perf_core_loaduse``).

Not built
---------

* The BTB predicts one branch per 8-byte fetch block; a second taken branch in the same block is
  predicted only by the fall-through.
* ``mstatus.TW``, ``time``/``timeh`` (illegal), S mode.
* Trigger chaining, ``tcontrol`` and ``dcsr.stopcount``: outside the specified debug subset
  (see Debug), not missing.

Verification status
-------------------

The core is tested by the core verification environment (``dv/core``: Spike commit-trace
comparison of directed, C and random programs, self-checking interrupt, fault, debug and
restore tests). Besides the instruction-class programs, ``trig_priv`` compares the trigger
privilege bits (m, u), the execute, load and store match bits and the ebreak and c.ebreak
breakpoint exceptions in M and U mode with Spike, at both presets (``test_core_trig_priv``,
``test_core_bm_trig_priv``), and ``debug_step`` checks single stepping with a pending interrupt
with dcsr.stepie 0 and 1, the dcsr fields that read 0 and dscratch0/1
(``test_core_debug_step``). Results at the time of writing are listed in the known-issues
document.

.. include:: core_frontend.rst

.. include:: core_leaf_units.rst
.. include:: core_fpu.rst
