Software
========

``sw/`` holds what software needs to use the cluster: the register header, a small register
driver, the cores' start-up code, the split-lock save and reload routines and the software
re-synchronization of a triple. The register maps
come from *Registers*, *Redundancy unit* (section Registers), *Fabric master* (section
Registers) and *Interconnect* (section Registers); the address map from *Architecture*.

.. contents::
   :local:

Files
-----

=====================  ========================================================================
file                   contents
=====================  ========================================================================
``dl_cluster_regs.h``  address map in the core view and the slave-port view, page numbers and
                       page bases, register offsets, field masks and shifts, reset values, fault
                       codes; every register target that exists in the RTL: cluster control
                       (page 0x0), redundancy unit (0x1), fabric regulators and counters
                       (0x7), scratchpad counters (0x8). Usable from C and from assembly.
``dl_cluster.h``,      register driver over a 32-bit read and write that the caller supplies
``dl_cluster.c``       (below); freestanding, no library call, no division
``boot.S``             core start-up: split-lock reload check, trap vector with the helper
                       interrupt's entry, stack per hart, ``main``
``split_lock.S``       split-lock routines: the main core's entry into and exit from a group,
                       the helper's state save when its helper interrupt comes and its reload
                       after it leaves the group (below)
``resync.S``           software re-synchronization of a triple: the voted copy's state save at
                       the recovery unit's interrupt and the reload of every member after the
                       clear (below)
=====================  ========================================================================

Register header
---------------

Two views of every address:

* core view, ``DL_CORE_*``: the cores' 32-bit map (scratchpad 0x1000_0000, peripherals
  0x1020_0000, fabric 0x8000_0000 and up);
* slave-port view, ``DL_SLV_*``: byte offsets inside the 16 MiB window of the AXI slave port,
  the core view minus 0x1000_0000 (scratchpad 0x00_0000, peripherals 0x20_0000). The host adds
  the address at which its interconnect maps that window.

``DL_PAGE_ADDR(periph_base, page)`` gives a page base in either view. Field macros come in pairs,
``<NAME>_MASK`` (the field's bits in place) and ``<NAME>_SHIFT``; indexed registers and fields
are macros of the index (``DL_CTRL_BOOT_ADDR(i)``, ``DL_HMR_TRIPLE_MODE(k)``,
``DL_FAB_SRC_CTRL(i)``, ``DL_CTRL_CORE_CLASS_MASK(i)``); ``<NAME>_RESET`` is the documented reset
value. Every register target of the RTL has its map in the header (cluster control, redundancy
unit, recovery unit, event unit, interrupt controller, work queues with their pop blocks and the
slave port's push page, DMA, fabric regulators and counters, scratchpad counters, the alias
page). The file is written by hand from the documents; no generator produces it.

Register driver
---------------

``dl_cluster_init(dl, read32, write32, ctx, periph_base)`` binds the driver to the caller's
accessors and a view (``DL_CORE_PERIPH_BASE`` on a core, ``DL_SLV_PERIPH_BASE`` on the host),
checks the IDs of cluster control ("DLCC") and of the redundancy unit ("DLHM"), and reads the core
count, the queue count and the class count (cluster control CONFIG0) and the pair and triple
counts (redundancy unit CONFIG), which must agree. ``write32`` must return only after the write
has been answered (on the slave port: after its B response), so that a later read sees its
effect.

==================================  ===========================================================
function                            accesses, in order
==================================  ===========================================================
``dl_cluster_boot_core``            read FETCH_EN; refuses a core that already fetches; write
                                    BOOT_ADDR[i]; write FETCH_EN with bit i set. The address
                                    must be in the fabric region and 2-byte aligned.
``dl_cluster_set_core_class``       read and write CORE_CLASS (field of core i)
``dl_cluster_set_class_weight``     read and write CLASS_WEIGHT; classes 1 .. N-1 only (the
                                    urgent class has no weight), weights up to 255
``dl_cluster_set_arbiter``          read and write ARB_CTRL (urgent-grant limit, aging
                                    threshold)
``dl_cluster_form_pair``,           read FETCH_EN; forming with no member fetching: read the
``dl_cluster_form_triple``          main core's BOOT_ADDR and write it into every helper's
                                    BOOT_ADDR (a core's fetch address follows its boot address
                                    while it does not fetch, and the redundancy unit compares
                                    it: a helper with another boot address mismatches in the
                                    group's first cycle); forming with a member fetching: from
                                    the slave-port view refused (DL_ERR_STATE, no write), from
                                    the core view no boot address is written; write
                                    PAIR_MODE[k] or TRIPLE_MODE[k] with EN = 1; read it back
``dl_cluster_split_pair``,          read FETCH_EN; write the mode register with EN = 0; read it
``dl_cluster_split_triple``         back
``dl_cluster_fault_pop``            read FAULT_STATUS; when NOT_EMPTY: read FAULT_HEAD (VALID
                                    must be set), FAULT_STAMP, write FAULT_POP; returns 1, or 0
                                    when the log is empty
``dl_cluster_fault_overflow``       read FAULT_STATUS; when OVERFLOW: write 1 to clear it
``dl_cluster_fault_outputs``,       read FAULT_OUT; write 1s to clear fault outputs
``dl_cluster_fault_clear_outputs``
``dl_wq_config``                    read QCFG[q]; write it with EN, CLASS, WEIGHT and AFFINITY
                                    replaced (the interrupt enables kept)
``dl_wq_set_marks``                 write QMARK[q] (LOW, HIGH); read QCFG[q] and write it with
                                    HIGH_IE and LOW_IE replaced
``dl_wq_occupancy``                 read QSTATUS[q]; returns OCCUPANCY
``dl_wq_overflow``                  read WQ_OVERFLOW; when bit q is set: write it to clear it;
                                    returns 1, or 0
``dl_wq_push``                      slave-port view only: one 64-bit write (the caller's
                                    ``write64``, one beat with all strobes) to the push window
                                    of queue q (offset 0x21_0000 + 0x200 q); an error response
                                    gives DL_ERR_FULL (dropped: full or disabled)
``dl_wq_pop``,                      core view only, through the own pop block of the alias
``dl_wq_try_pop``,                  page (0x1020_F400, so a group pops as its main logical
``dl_wq_pop_queue``,                core): read POP, TRYPOP, QPOP[q] or QTRYPOP[q]; read
``dl_wq_try_pop_queue``             POP_STATUS; for a descriptor (a low word other than
                                    0xFFFF_FFFF, or RESULT = DESC) read POP_HI and return the
                                    descriptor and QUEUE; RETRY (a withdrawn blocking pop): the
                                    pop again; EMPTY: DL_ERR_EMPTY
==================================  ===========================================================

Argument errors (DL_ERR_ARG: a core, class, pair, triple or queue that the configuration does
not have, a weight or limit above 255, a watermark above 16 bits, an affinity bit of an absent
core, a push from the core view or a pop from the slave-port view) are found before any access.

Groups (*Redundancy unit*, Mode requests). The group functions follow the unit's cases:

* no member fetches (the host's configuration before startup, case 3, and case 8): the group
  forms or splits at once; the read-back must show EN as requested (DL_OK), REJECTED gives
  DL_ERR_REJECTED (an overlap with an active group of the other kind);
* forming a group whose members fetch is the split-lock entry (case 4), which the unit accepts
  from the group's main core only (case 5 rejects any other requester, with a
  ``FaultModeReject`` log entry). From the slave-port view the driver refuses it without a
  write (DL_ERR_STATE). From the core view it writes the request (so the main core's own
  driver enters its group; any other core's request comes back DL_ERR_REJECTED) and reads
  the register back: ACTIVE gives DL_OK, SL_STATE ENTRY or SYNC gives DL_PENDING (1: the entry
  runs; the caller, the main core, then sleeps in WFI with its other interrupts quiet until
  ACTIVE, as ``dl_split_enter`` does, and its helpers must run ``split_lock.S``'s save),
  SL_STATE IDLE without ACTIVE (aborted) gives DL_ERR_STATE. The helpers' boot addresses are
  left as they are: a helper boots from its own at the exit;
* splitting is accepted from any requester (cases 6, 7, 9, 10): the abort of an entry, an exit
  of a running group (pending while a recovery sequence runs; the helpers are cleared and boot
  from their own boot addresses, where ``boot.S`` reloads what ``split_lock.S`` saved, or
  starts afresh if nothing was saved), the split of a held group (every member cleared). The
  read-back must show EN = 0.

A core's fetch enable is sticky (*Unit interfaces*, Core), so a core that was started and
whose bit was cleared later still runs and passes the FETCH_EN check; the unit then rejects
an enable and the read-back gives DL_ERR_REJECTED. Every update is a read followed by a
whole-word write; the driver keeps no copy of a register and does not guard against a second
agent changing the same register in between.

Work queues (*Work-queue dispatcher*). The host configures the queues and pushes; the cores
pop. A blocking pop parks the core until a descriptor is there; it is answered with the retry
value when it is withdrawn (an enabled interrupt is pending at the core, or a recovery drains
the group), and ``dl_wq_pop`` issues it again, so a core whose enabled interrupt stays pending
with ``mstatus.MIE`` = 0 spins until the source clears (*Known issues*, the event unit's
withdraw). A directed pop of a disabled queue, or of one whose affinity lacks the core, is
answered with an access fault, a trap of the core: the caller pops only queues it has
configured for itself.

Start-up code (``boot.S``)
--------------------------

``_start`` (section ``.text.boot``, for the linker script to place at the boot address; a core
starts there at FETCH_EN and again after the redundancy unit clears it) first checks for a reload:
when ``dl_hmr_sp_reg_base`` (defined by ``split_lock.S``, weak here: without it the step is
skipped) is linked and the SP register of its hart ID, ``dl_hmr_sp_reg_base + 4 * mhartid``, is not
zero, it jumps to ``dl_split_helper_restore`` (below), or, when bit 0 of the value is set (a frame
of ``resync.S``; split-lock frames are word aligned and written untagged), to ``dl_resync_restore``
(weak: without ``resync.S`` such a value boots normally). This comes first, before anything the
reload overwrites; the check of bit 0 adds two instructions to the split-lock exit path. Otherwise
it sets ``gp`` from ``__global_pointer$``, ``mtvec`` to ``dl_trap_entry``, the stack pointer to the
top of the scratchpad minus ``DL_BOOT_STACK_BYTES`` (512 unless defined at build time) times
``mhartid``, the scratchpad size read from cluster control CONFIG0 (banks) and CONFIG1 (log2 words
per bank), and calls ``main(0, 0)``. When ``main`` returns, the hart parks in a ``wfi`` loop with
interrupts off. In a group every member has the main core's hart ID and so the main core's stack.
The code copies no ``.data`` and clears no ``.bss``: the image loader provides both, and no hart
waits for another. It writes no register before its first access: a group formed before startup
(the host's configuration, *Redundancy unit*, Mode requests, case 3) needs reset code at the boot
address that writes every register first, as the test start code does, since the register files are
undefined out of reset and the voters and checkers compare every field of an access, a load's
store-data field included, which carries the register that the load's rs2 field names. Code added
to ``boot.S`` moves ``split_lock.S``'s routines and with them the exit's cold fetches, so the
re-synchronization's dispatch adds one test and branch to the split-lock reload and nothing to the
trap entry's common path.

``dl_trap_entry`` saves the registers a C function may change and ``mepc`` and ``mstatus``. For
the split-lock helper interrupt (``mcause`` 0x8000_0010, platform bit ``DL_IRQ_PLAT_HELPER``)
it calls ``dl_split_helper_save`` (weak: when ``split_lock.S`` is linked) with ``a1`` = ``mepc``;
that call returns only through the reload, with ``a0`` = ``mepc``. The software
re-synchronization interrupt (``mcause`` 0x8000_0011, platform bit ``DL_IRQ_PLAT_RECOVERY_BIT``)
goes the same way to ``dl_resync_save`` (weak: when ``resync.S`` is linked), which returns only
through ``dl_resync_restore``; the trap entry compares ``mcause`` once with 0x8000_0010 (every
platform interrupt, unsigned) and tells the two apart out of line. Every other trap calls
``dl_trap_handler(mcause, mepc, mtval)``; the entry resumes at the PC it returns. The default
``dl_trap_handler`` (weak) parks the hart: returning would repeat the faulting instruction or a
level-sensitive interrupt.

Split-lock routines (``split_lock.S``)
--------------------------------------

They follow *Redundancy unit*, Split-lock (mission-critical section entry and exit, after the
reference paper's split-lock mechanism). The SP register of hart ``i`` is at
``DL_CORE_HMR_BASE + DL_HMR_SP(i)``; ``split_lock.S`` defines ``dl_hmr_sp_reg_base`` as SP[0].

* Entry, main core ``k``: ``int dl_split_enter(volatile uint32_t *mode_reg)`` with the address
  of PAIR_MODE[k] or TRIPLE_MODE[k] writes EN = 1 and reads the register back after the write's
  response: ACTIVE returns 0; SL_STATE IDLE without ACTIVE (rejected, or aborted) returns 1;
  otherwise it sleeps in WFI and reads again after each wake. The lock restores the main core's
  state (after that WFI) into every member, so every member resumes in the loop, reads ACTIVE
  and returns 0 as the group. The main core's other interrupts must stay quiet while it waits
  (the unit locks only with no interrupt pending at any member).
* Entry, helper: the helper interrupt's trap entry has saved ``ra``, ``t0`` .. ``t6``,
  ``a0`` .. ``a7``, ``mepc`` and ``mstatus``; ``dl_split_helper_save`` pushes a 96-byte frame
  (``ra`` into the trap entry, ``gp``, ``tp``, ``s0`` .. ``s11``, ``mepc``, ``mscratch``,
  ``mie``, ``mtvec``, ``mcounteren``, ``mcountinhibit``), fences, writes the
  frame's address to SP[hart ID] (which marks the helper saved), writes 0 to ``mie`` and sleeps
  in a WFI loop. It does not return: the lock replaces its state with the main core's, and an
  aborted entry clears it once it sleeps, after which it boots and reloads.
* Exit, the group: ``void dl_split_exit(volatile uint32_t *mode_reg)`` writes EN = 0; the main
  core goes on.
* Exit, helper: cleared by the unit, it boots; ``boot.S`` finds SP[hart ID] non-zero and jumps
  to ``dl_split_helper_restore(sp_reg, saved_sp)``, which reloads the CSRs (all five loads
  first, so that no CSR write waits for its load; ``mie`` last; ``mstatus.MIE`` is 0 after the
  clear) and the registers, writes 0 to the SP register after every load in program order and
  returns straight to the trap entry's epilogue with ``a0`` = the saved ``mepc``; the trap entry's
  epilogue reloads the caller-saved registers and ``mstatus`` and its ``mret`` resumes the
  helper's thread. Every register x1 .. x31 is written on the way, which makes the helper's
  backup set valid again.

Not saved: ``mcause`` and ``mtval`` (they report the last trap, here the helper interrupt, and
the next trap overwrites them); the counters (``mcycle``, ``minstret``, ``mhpmcounter*``) and the
``mhpmevent`` selectors, which come back with the group's values; the PMP registers unless the
file is built
with ``DL_SPLIT_SAVE_PMP`` (``pmpcfg0`` .. 3, ``pmpaddr0`` .. 15, 80 more bytes and about 100
more cycles on each path); a helper whose PMP configuration differs from its main core's needs
it. A clear that hits the reload before the zero store reboots into the same reload; one after
it (the last two instructions) loses the saved thread. Cycle estimates against the
mode-switch targets: *Redundancy unit*, Budget. The files assemble with
``-march=rv32imac_zba_zbb`` as well (``.option arch, +zicsr``).

Software re-synchronization (``resync.S``)
------------------------------------------

It follows *Rapid recovery unit*, Sequence controller (the uncorrectable word of a triple whose
majority was never held: ``RecSwWait``, ``RecSwReload``) and *Redundancy unit*, Software
re-synchronization of a triple, after the reference paper's software recovery: the voted copy
unloads its state to memory, every member is cleared, and all of them reload it.

* The interrupt: the recovery unit raises the group's platform interrupt
  ``DL_IRQ_PLAT_RECOVERY_BIT`` (level) while the majority runs on and the outvoted member is
  held alone. The application enables it (``mie`` bit 17 and ``mstatus.MIE``) while it runs in
  a triple, and keeps its stack in memory that the clear does not touch (the scratchpad).
* Save, on the group (the voted copy): ``boot.S``'s trap entry pushes its 80-byte frame
  (caller-saved registers, ``mepc``, ``mstatus``) and jumps to ``dl_resync_save``, which pushes a
  288-byte frame: ``ra`` into the trap entry, ``gp``, ``tp``, ``s0`` .. ``s11``, ``mepc``,
  ``mscratch``, ``mie``, ``mtvec``, ``mcounteren``, ``mcountinhibit``, ``mcause``, ``mtval``,
  ``mcycle`` and ``minstret`` (both halves), ``mhpmcounter3`` .. 10 (both halves),
  ``mhpmevent3`` .. 10, ``pmpcfg0`` .. 3 and ``pmpaddr0`` .. 15: every writable CSR of the
  backup set's machine state (the counters and PMP registers of the largest configuration;
  absent ones read 0 and ignore writes). It fences, writes the frame's address with bit 0 set to
  SP[hart ID] (in a triple the main core's ID: the group's logical ID), which ends the
  interrupt, writes 0 to ``mie`` and sleeps in a WFI loop.
* Clear: once the group sleeps with nothing outstanding, the recovery unit clears every member
  (one cycle, with the hold); they boot together from the main core's boot address.
* Reload, on every member at once: ``boot.S`` finds SP[hart ID] non-zero with bit 0 set and
  jumps to ``dl_resync_restore(sp_reg, tagged_sp)``: the PMP addresses and then their
  configurations, the event selectors and ``mcountinhibit``, each 64-bit counter (low word 0,
  high word, low word), the trap CSRs (``mie`` last), the registers, then ``mepc`` (the saved
  one) and ``mstatus`` (from the trap entry's frame, ``MIE`` = 0), the values the trap entry's
  epilogue writes again; it writes 0 to SP[hart ID] after every load and every state write in
  program order (that store ends the recovery: OUTVOTED cleared, the group event) and returns
  to the trap entry's epilogue with ``a0`` = the saved ``mepc``, whose ``mret`` resumes the
  interrupted thread. Every register x1 .. x31 and every CSR of the backup set's machine state
  is written before that store, so the members agree from the release on and the backup set,
  written from the voted report again, heals. The recovery unit masks the group's interrupts
  from the clear to that store (the clear keeps the CSRs, and the outvoted member's
  ``mstatus.MIE`` and ``mie`` are its own until the reload writes them).

``mcause`` and ``mtval`` come back as the frame holds them (the interrupt's own values, as any
trap leaves them); ``mcycle`` and ``minstret`` go on from the saved values plus the cycles and
instructions of the save and the reload. The clear leaves the register files as they were,
and the outvoted member's differs from the majority's: ``dl_resync_restore`` writes 0 to every
register but its two arguments before its first load, and every register that the boot path
reads before it (``t0``, ``t1``, ``t2``, ``a0``, ``a1``) is written first there, so that no
access of the reload carries a register value the members do not share (a load's request
carries its rs2 field's register as store data). The machine CSRs differ between the members
too until the reload writes them (the outvoted member never took the interrupt: its ``mepc``,
``mstatus``, trap CSRs and counters are its own), which the recovery unit expects in
``RecSwReload`` and does not act on (*Rapid recovery unit*, Sequence controller, Outvoted
member); so the zero store must follow every state write: ``mepc`` and ``mstatus``, which the
trap entry's epilogue writes only after it, are written before it too, or the member would be
outvoted again in the cycle after the release. Cost, from the instruction counts (about 60
stores and 45 CSR reads
for the save, 100 CSR writes and 95 loads for the reload): several hundred cycles, measured in
``top_rec_software`` (below).

Build check and what was run
----------------------------

``make test_sw_build`` (test ``sw_build`` in ``dv/sw/unit.mk``):

1. compiles every ``sw/*.c`` and ``sw/*.S`` with ``riscv64-unknown-elf-gcc
   -march=rv32imac_zicsr_zifencei_zba_zbb -mabi=ilp32 -Wall -Wextra -Werror -ffreestanding
   -nostdlib -O2``;
2. checks with ``nm`` that the driver, the split-lock and the re-synchronization objects
   reference no outside symbol (no C library, no libgcc) and that ``boot.S`` references only
   ``main`` and the split-lock reload (the re-synchronization routines are weak references);
3. links the objects into one image with the toolchain's default linker script (``main`` bound to
   ``_start`` for this check only);
4. builds the driver and ``dv/sw/driver_check.c`` for the host (``gcc -std=c99 -Wall -Wextra
   -Werror -pedantic``) and runs it. ``driver_check`` runs the driver against a register model
   written from the register documents (reset values, read-only registers, write-1-to-clear,
   mode requests with overlap rejection and the split-lock entry of started cores from their
   main core only, the fault log, the work queues: QCFG, QMARK, QSTATUS, WQ_OVERFLOW, the push
   page with its drop on a full or disabled queue, the pop blocks and the alias page with
   POP_HI, POP_STATUS and the retry and empty answers), in the flow-offload core view and the
   board-mgmt slave-port view, and compares each call's result, the model's state and the exact
   sequence of register accesses with expectations typed from the documents; it also compares
   about 110 header constants with the documents' values. An access to an offset without a
   register, a write to a read-only register of the redundancy unit, a blocking pop that would
   park the model or a directed pop that would fault, fails the test. The model's dispatch
   takes the eligible queue of the lowest class and index, a simplification (the driver does
   not depend on the choice, and the checks fill one eligible queue at a time).

Result (``make BUILD=build_sw test_sw_build``): passes, 267 checks. Deliberately broken copies of
the driver, built by hand outside the tree, each failed it: earlier six (a wrong TRIPLE_MODE
stride, the REJECTED check removed, a missing triple member, the FAULT_POP write removed, the
BOOT_ADDR write removed, a wrong CLASS_WEIGHT reset value), and four for the new routines (a pop
whose all-ones low word is taken as empty without POP_STATUS, the slave-view refusal of an
entry of started cores removed, a RETRY not re-issued, the boot addresses copied for started
cores).

The routines on the RTL:

* ``boot.S`` and ``split_lock.S``: the split-lock tests ``top_sl_*`` (``dv/top/tests_recovery.mk``)
  enter and leave a triple and a pair with every helper's thread registers kept (*Redundancy
  unit*, What was run and Budget).
* ``resync.S`` with ``boot.S``'s reload: ``top_rec_software`` and ``top_rec_software_bm``, and
  with ``+rsw_defer`` ``top_rec_software_defer`` and ``top_rec_software_defer_bm``
  (``dv/top/top_test_rec_software.svh``, program ``dv/tests/cases/top/top_rec_sw.S``; results
  below). The program links after ``boot.S``, ``split_lock.S`` and ``resync.S``; Spike runs the
  same image from ``main``, so every commit outside the start code and the routines is compared
  with Spike's fault-free run, and the memory image at the end with the one that run leaves (the
  frames that the save writes below the interrupted stack pointer, in the stack of
  ``boot.S`` at the scratchpad's top, are not in that image and are not compared).

The test (*Rapid recovery unit*, Sequence controller; the tracker of the recovery controller
model, ``top_recovery_track``, with its software inputs ``sw_inputs`` and ``sw_follow``): each
triple in triple mode; ``+rec_upsets=2`` times, while the group's main core runs the program's
loop, a one-cycle upset of a helper's backup report outvotes it, and two bits of a PC or
machine-state word of the frozen backup set are inverted in the drain, so that the check finds
an uncorrectable word. The recovery controller model follows the software path every cycle
(``RecSwWait`` with the outvoted member held alone, the SP write, the sleep, the one clear of
every member, ``RecSwReload``, the SP write of 0) and is compared with the cores' hold, clear and
restore ports; GROUP_STATE is read in the wait; the members' commits and gated clocks must be
equal from the clear on; at the end every commit outside the start code and the routines matches
Spike, the memory image matches Spike's run, every memory instruction left the main slot once,
and the fault log, the fault outputs and the recovery page match the models. With
``+rsw_defer`` each upset comes in a cycle where the group presents an access outside the
scratchpad, so that an access granted in the trigger cycle is deferred and re-issued on the
software path; the run fails without one.

Results (``make test_top_rec_software test_top_rec_software_defer test_top_rec_software_bm
test_top_rec_software_defer_bm``): the software path runs to its end twice in each run (at
flow-offload once in each triple), with the save, the clear and the reload in the cycles of the
recovery controller model; the groups then run on and every core's commits (4,480 at
flow-offload, 4,481 at board-mgmt) match Spike's fault-free run, the memory image and the
accesses' count match; in the ``_defer`` runs two accesses (uncached fabric stores) were
deferred in their trigger cycles and re-issued in ``RecSwWait``, performed once (and one in the
plain flow-offload run). From the upset: the software wait 7 cycles later; the group's
interrupt, trap entry, save and sleep to the clear 412 to 439 cycles; the boot, reload and
epilogue to the SP write of 0, 464 to 479 cycles (both presets, cold caches). Those runs failed
on one check per re-synchronization: the outvoted member was held alone again in the first
cycle after the clear. With the recovery unit's member hold no longer set in ``RecSwReload`` and
``mepc`` and ``mstatus`` written before the zero store (above), ``top_rec_software`` and
``top_rec_software_defer`` and their ``_bm`` forms pass against a recovery controller model
that follows the revised rule (a local build, *Known issues*, Failing tests): each member's
commits match Spike, the
memory image matches, TRIPLE_MODE reads 0x0000_0003 after each reload. The committed model
still holds the member in the reload, so the four tests stay in ``XFAIL`` until it follows.

The driver has run only against the register model of ``driver_check``, not against the RTL's
register targets.
