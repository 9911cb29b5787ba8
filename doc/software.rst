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
``boot.S``             core start-up: trap vector, stack per hart, split-lock reload check,
                       ``main``
``split_lock.S``       helper state save before a group forms and reload after it splits; the
                       hardware it serves is not built yet (below)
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
functions follows *Redundancy unit* (section Mode registers and overlap rejection): until the
split-lock state machines exist, groups are formed and split only while their cores are not
fetching, for example after reset before FETCH_EN. The unit itself rejects (REJECTED, a
``FaultModeReject`` log entry, EN unchanged) every request that changes EN once a member has
started, that is once the member's fetch enable (the main core's FETCH_EN bit for a member of a
group) has been 1 since reset; the one exception is the split (EN = 0) of a held group
(``DL_HMR_PAIR_MODE_HELD_MASK``, ``DL_HMR_TRIPLE_MODE_HELD_MASK``), which is accepted and clears
the members, which then restart from their own boot addresses. A rewrite with EN = 1 is
accepted and keeps HELD. The driver's check reads FETCH_EN only and so refuses that clearing
split too, with DL_ERR_STATE and no mode write. A core's fetch enable is sticky (*Unit
interfaces*, Core), so a core that was started and whose bit was cleared later still runs and
passes the driver's check; the unit then rejects the request and the read-back gives
DL_ERR_REJECTED. Every update is a read followed by a whole-word write; the driver keeps no
copy of a register and does not guard against a second agent changing the same register in
between.

Start-up code (``boot.S``)
--------------------------

``_start`` (section ``.text.boot``, for the linker script to place at the boot address) sets
``gp`` from ``__global_pointer$`` and ``mtvec`` to ``dl_trap_entry``, checks for a split-lock
reload (below), sets the stack pointer to the top of the scratchpad minus
``DL_BOOT_STACK_BYTES`` (512 unless defined at build time) times ``mhartid``, the scratchpad size
read from cluster control CONFIG0 (banks) and CONFIG1 (log2 words per bank), and calls
``main(0, 0)``. When ``main`` returns, the hart parks in a ``wfi`` loop with interrupts off.
In a group every member has the main core's hart ID and so the main core's stack. The code
copies no ``.data`` and clears no ``.bss``: the image loader provides both, and no hart waits
for another.

``dl_trap_entry`` saves the registers a C function may change and ``mepc`` and ``mstatus``,
calls ``dl_trap_handler(mcause, mepc, mtval)`` and resumes at the PC it returns. The default
``dl_trap_handler`` (weak) parks the hart: returning would repeat the faulting instruction or a
level-sensitive interrupt.

Split-lock save and reload (``split_lock.S``)
---------------------------------------------

**The hardware these routines serve is not built yet**: the split-lock state machines, the
helper interrupt and the per-ID stack-pointer registers of the redundancy unit are missing from
the RTL (*Known issues*), and the SP registers' offsets are not specified. The routines follow
the architecture's Grouping and split-lock section and the reference paper's split-lock
mechanism:

* Entry. The helper interrupt's handler calls ``dl_split_helper_save(sp_reg, arrive)``. It pushes
  a 240-byte frame (``ra`` and ``x3`` .. ``x31``; ``mstatus``, ``mepc``, ``mcause``, ``mtval``,
  ``mscratch``, ``mie``, ``mtvec``, ``mcounteren``, ``mcountinhibit``, ``pmpcfg0`` .. 3 and
  ``pmpaddr0`` .. 15), fences, stores the frame's address into the SP register and calls
  ``arrive()``, which enters the barrier where the group locks. ``arrive()`` runs below the
  frame and cannot overwrite it. If ``arrive()`` returns, no group was formed: the SP register
  is cleared and the call returns 0.
* Exit. The helper is cleared and boots. ``boot.S`` reads the SP register of its hart ID at
  ``dl_hmr_sp_reg_base + 4 * mhartid``; ``dl_hmr_sp_reg_base`` is a weak symbol, 0 until the
  hardware exists, and then the step is skipped. A non-zero value enters
  ``dl_split_helper_restore``, which reloads the PMP (addresses before configurations), the CSRs
  (``mstatus`` last) and the registers, writes 0 to the SP register only after every load, and
  returns 1 from the original ``dl_split_helper_save`` call; the handler's ``mret`` resumes the
  helper's thread.

A clear that hits the reload before the zero store reboots into the same reload, as in the
reference paper; one that hits the last three instructions (after the zero store) loses the
saved thread. The counters (``mcycle``, ``minstret``, ``mhpmcounter*``) and the ``mhpmevent``
selectors are not saved.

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

Not run: ``boot.S`` has not executed anywhere; ``split_lock.S`` has not run on the RTL; the
driver has not run against the RTL register targets. The split-lock routines cannot run in the
cluster until the hardware above exists; their cycle count toward the independent-to-triple
switching target is not measured.
