Software
========

``sw/`` holds what software needs to use the cluster: the register header, a small register
driver, the cores' start-up code and the split-lock save and reload routines. The register maps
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
value. The work queues' registers (page 0x5, the pop block and the slave port's push page) are
in the header; the driver has no routines for them yet. Pages 0x2 to 0x4 and 0x6 (recovery,
event unit, interrupt controller, DMA) have their page numbers only: those units are not built
and their pages answer an error.

Register driver
---------------

``dl_cluster_init(dl, read32, write32, ctx, periph_base)`` binds the driver to the caller's
accessors and a view (``DL_CORE_PERIPH_BASE`` on a core, ``DL_SLV_PERIPH_BASE`` on the host),
checks the IDs of cluster control ("DLCC") and of the redundancy unit ("DLHM"), and reads the core
count and the class count (cluster control CONFIG0) and the pair and triple counts (redundancy
unit CONFIG), which must agree. ``write32`` must return only after the write has been answered (on
the slave port: after its B response), so that a later read sees its effect.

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
``dl_cluster_form_pair``,           read FETCH_EN: refuses (DL_ERR_STATE, no mode write) when a
``dl_cluster_form_triple``,         member core fetches; when forming: read the main core's
``dl_cluster_split_pair``,          BOOT_ADDR and write it into every helper's BOOT_ADDR (a
``dl_cluster_split_triple``         core's fetch address follows its boot address while it does
                                    not fetch, and the redundancy unit compares it: a helper
                                    with another boot address mismatches in the group's first
                                    cycle); write PAIR_MODE[k] or TRIPLE_MODE[k] with EN; read
                                    it back: REJECTED gives DL_ERR_REJECTED, an EN that does
                                    not follow the request DL_ERR_STATE
``dl_cluster_fault_pop``            read FAULT_STATUS; when NOT_EMPTY: read FAULT_HEAD (VALID
                                    must be set), FAULT_STAMP, write FAULT_POP; returns 1, or 0
                                    when the log is empty
``dl_cluster_fault_overflow``       read FAULT_STATUS; when OVERFLOW: write 1 to clear it
``dl_cluster_fault_outputs``,       read FAULT_OUT; write 1s to clear fault outputs
``dl_cluster_fault_clear_outputs``
==================================  ===========================================================

Argument errors (DL_ERR_ARG: a core, class, pair or triple that the configuration does not have,
a weight or limit above 255) are found before any access. The member check of the group
functions serves the host's configuration before startup (*Redundancy unit*, Mode requests,
cases 3 and 8): they form and split groups only while their cores are not fetching, for example
after reset before FETCH_EN, and refuse (DL_ERR_STATE, no mode write) once a member's FETCH_EN
bit is set. Groups of running cores are entered and left from the cores themselves with the
split-lock routines below: the unit accepts an enable of a started group only from its main
core (a host enable is rejected: REJECTED, a ``FaultModeReject`` log entry), and accepts a
disable from any requester as an exit (helpers cleared, the main core goes on) or, for a held
group (``DL_HMR_PAIR_MODE_HELD_MASK``, ``DL_HMR_TRIPLE_MODE_HELD_MASK``), as a split that clears
every member. A rewrite with EN = 1 is accepted and keeps HELD. The driver's check reads
FETCH_EN only and so refuses those disables too. A core's fetch enable is sticky (*Unit
interfaces*, Core), so a core that was started and whose bit was cleared later still runs and
passes the driver's check; the unit then rejects an enable and the read-back gives
DL_ERR_REJECTED. Every update is a read followed by a whole-word write; the driver keeps no
copy of a register and does not guard against a second agent changing the same register in
between.

Start-up code (``boot.S``)
--------------------------

``_start`` (section ``.text.boot``, for the linker script to place at the boot address; a core
starts there at FETCH_EN and again after the redundancy unit clears it) sets ``gp`` from
``__global_pointer$``, then checks for a split-lock reload: when ``dl_hmr_sp_reg_base`` (defined
by ``split_lock.S``, weak here: without it the step is skipped) is linked and the SP register of
its hart ID, ``dl_hmr_sp_reg_base + 4 * mhartid``, is not zero, it jumps to
``dl_split_helper_restore`` (below). This comes first, before anything the reload overwrites.
Otherwise it sets ``mtvec`` to ``dl_trap_entry``, the stack pointer to the top of the
scratchpad minus ``DL_BOOT_STACK_BYTES`` (512 unless defined at build time) times ``mhartid``,
the scratchpad size read from cluster control CONFIG0 (banks) and CONFIG1 (log2 words per
bank), and calls ``main(0, 0)``. When ``main`` returns, the hart parks in a ``wfi`` loop with
interrupts off. In a group every member has the main core's hart ID and so the main core's
stack. The code copies no ``.data`` and clears no ``.bss``: the image loader provides both, and
no hart waits for another.

``dl_trap_entry`` saves the registers a C function may change and ``mepc`` and ``mstatus``. For
the split-lock helper interrupt (``mcause`` 0x8000_0010, platform bit ``DL_IRQ_PLAT_HELPER``)
it calls ``dl_split_helper_save`` (weak: when ``split_lock.S`` is linked) with ``a1`` = ``mepc``;
that call returns only through the reload, with ``a0`` = ``mepc``. Every other trap calls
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

Build check and what was run
----------------------------

``make test_sw_build`` (test ``sw_build`` in ``dv/sw/unit.mk``):

1. compiles every ``sw/*.c`` and ``sw/*.S`` with ``riscv64-unknown-elf-gcc
   -march=rv32imac_zicsr_zifencei_zba_zbb -mabi=ilp32 -Wall -Wextra -Werror -ffreestanding
   -nostdlib -O2``;
2. checks with ``nm`` that the driver and the split-lock objects reference no outside symbol (no C
   library, no libgcc) and that ``boot.S`` references only ``main`` and the reload routine;
3. links the objects into one image with the toolchain's default linker script (``main`` bound to
   ``_start`` for this check only);
4. builds the driver and ``dv/sw/driver_check.c`` for the host (``gcc -std=c99 -Wall -Wextra
   -Werror -pedantic``) and runs it. ``driver_check`` runs the driver against a register model
   written from the register documents (reset values, read-only registers, write-1-to-clear,
   mode requests with overlap rejection, the fault log), in the flow-offload core view and the
   board-mgmt slave-port view, and compares each call's result, the model's state and the exact
   sequence of register accesses with expectations typed from the documents; it also compares
   about 80 header constants with the documents' values. An access to an offset without a
   register, or a write to a read-only register of the redundancy unit, fails the test.

Result (``make BUILD=build_sw test_sw_build``): passes, 175 checks. Six deliberately broken
copies of the driver and the header, built by hand outside the tree (a wrong TRIPLE_MODE
stride, the REJECTED check removed, a missing triple member, the FAULT_POP write removed, the
BOOT_ADDR write removed, a wrong CLASS_WEIGHT reset value), each failed it.

Run by hand once, not a make target: ``split_lock.S`` on Spike (the core tests' platform,
``--priv=mu``, ISA ``rv32imac_zicsr_zifencei_zba_zbb``), with a scratch program that sets every
register and the saved CSRs to distinct values, calls ``dl_split_helper_save`` with an
``arrive`` that overwrites every register and CSR and jumps to ``dl_split_helper_restore`` as a
boot would, and compares all of them after the return (and, in a second call, an ``arrive``
that returns). It passed; with the ``mepc`` reload or the zero store removed it failed. The
program is not in the repository.

The hand run on Spike above was of the previous version of ``split_lock.S`` (save with an
``arrive`` call). The present routines assemble with ``-march=rv32imac_zba_zbb`` and with the
test's ISA string, with and without ``DL_SPLIT_SAVE_PMP``, and ``sw_build`` links them. With
``boot.S`` they ran on the RTL only on a local merge of the redundancy unit's branch with the
recovery unit's and the verification branches: the verification branch's
``test_top_sl_mode_switch_triple``, ``_pair`` and ``_triple_bm`` entered and left a triple and
a pair with every helper's thread registers kept (*Redundancy unit*, What was run and Budget).

Not run in this branch: ``boot.S`` and ``split_lock.S`` on the RTL (the lock sequence needs the
recovery unit); the driver against the RTL register targets.
