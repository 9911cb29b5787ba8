# Top-level tests of the core's exceptions and of the slave port's error responses that the
# functional coverage asks for (doc/test_plan.rst, Top level and Coverage), included by
# dv/top/unit.mk with its top_test and top_prog_set rules.
#
# top_traps: every core runs top_traps.S: loads, stores, AMOs and LR/SC to address-map holes,
# AMO and LR/SC to a peripheral register and to the fabric, misaligned accesses in every
# region, PMP-denied scratchpad accesses and a machine CSR read in U mode, ecall from U,
# illegal instructions and ebreak in M, instruction fetches from a peripheral register, a hole
# and the scratchpad. Spike runs the reference build (TOP_SPIKE_REF), whose tb_xfetch_setup
# locks a PMP entry without execute over the scratchpad; SPM_NAPOT is that entry's pmpaddr
# (the whole scratchpad of the preset as one NAPOT region).
$(call top_prog_set,traps,0,$(call top_all,top_traps.S,0),-DSPM_NAPOT=0x04003fff,-DTOP_SPIKE_REF)
$(call top_prog_set,traps,1,$(call top_all,top_traps.S,1),-DSPM_NAPOT=0x040001ff,-DTOP_SPIKE_REF)
$(eval $(call top_test,traps,0,+test=traps +seed=301,traps))
$(eval $(call top_test,traps_bm,1,+test=traps +seed=302,traps))

# top_host_holes: FIXED and WRAP bursts, reads and writes, into every kind of hole of the slave
# window (past the scratchpad, past the peripheral range, a page number of 16 or more, a page
# without a target, the per-core alias page): DECERR, holes before burst-type errors; the same
# bursts into the scratchpad and a register page: SLVERR. While the cores run top_prog.S.
$(eval $(call top_test,host_holes,0,+test=host_holes +seed=303))
$(eval $(call top_test,host_holes_bm,1,+test=host_holes +seed=304))

# top_debug_cov: debug module cases the other debug tests leave out (resume requests to a
# nonexistent hart and to a helper, register commands with write = 1 that write nothing, both
# triggers with every match kind and off, haltreq with resumereq for a halted pair), then the
# group round of top_debug_group_pair; the debug program set of tests_debug.mk.
$(eval $(call top_test,debug_cov,0,+test=debug_cov +group=pair +seed=305,debug))
$(eval $(call top_test,debug_cov_bm,1,+test=debug_cov +group=pair +seed=306,debug))
