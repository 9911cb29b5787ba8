# ---------------------------------------------------------------------------------------------
# Debug module at the top level (dv/top/top_test_debug_*.svh): the APB agent on the debug port,
# the debug module's reference model (dv/model/dl_debug_model.svh) and the cores' commit
# traces against Spike. Every core runs top_debug.S (a long loop, then top_prog.S), so each
# test ends with the usual end-of-run checks: the debugger's halts, steps, register accesses
# (restored before resuming) and triggers leave every core's stream equal to Spike's.
#   debug_halt     halt and resume of every hart while the others run; dmstatus, haltsum0,
#                  resumeack, havereset, nonexistent harts; dpc, dcsr and GPRs while halted
#   debug_regs     abstract register access: GPRs and CSRs read, written, read back, restored;
#                  cmderr 2, 3 and 4; cmderr sticky and cleared; APB holes (PSLVERR); the
#                  registers that read 0; dmactive
#   debug_step     single steps (dcsr.step): one commit per step, dpc and dcsr.cause each time
#   debug_trigger  both triggers (tselect, tdata1, tdata2, action 1) halting at a PC
#   debug_mem      abstract memory access of 8, 16 and 32 bits with postincrement to the
#                  scratchpad, a peripheral register and fabric memory; cmderr 5 (hole,
#                  misaligned, error responses) and 1 (busy, during a slow fabric read)
#   debug_group    a pair or triple formed through the redundancy unit: a halt of the group
#                  halts every member, helpers read unavailable, commands to a helper fail
#   debug_reset    cluster reset during debug traffic, then the whole run again
#   debug_inactive the registers while dmactive is 0 (reset values, writes ignored)
#   debug_busy     each busy rule of abstract commands alone, dmactive cleared during a command
#   debug_run      run control across harts: every hart halted at once, hartsel moving the
#                  halt request, haltreq with resumereq, resume of a running hart
#   debug_contend  debug scratchpad accesses against host bursts on slave lane 0
#   debug_held     a hart whose pair stays held (an uncorrectable backup word found by its
#                  recovery): neither halted nor running, no halt, cmderr 4
#   debug_map      region edges of memory access, register holes and byte enables of a register
#   debug_ebreak   ebreak with dcsr.ebreakm entering debug mode, resumed past it
#   debug_watch    triggers on a store and a load address halting before the access
#   debug_steptrap a single step that takes a trap (ecall): dpc the handler, mcause, mepc
# ---------------------------------------------------------------------------------------------
TOP_DEBUG_LOOPS := -DDEBUG_LOOPS=2000
$(foreach p,0 1,$(call top_prog_set,debug,$p,$(call top_all,top_debug.S,$p),$(TOP_DEBUG_LOOPS)))

$(eval $(call top_test,debug_halt,0,+test=debug_halt +seed=81,debug))
$(eval $(call top_test,debug_halt_bm,1,+test=debug_halt +seed=82,debug))
$(eval $(call top_test,debug_regs,0,+test=debug_regs +seed=83,debug))
$(eval $(call top_test,debug_regs_bm,1,+test=debug_regs +seed=84,debug))
$(eval $(call top_test,debug_step,0,+test=debug_step +seed=85,debug))
$(eval $(call top_test,debug_step_bm,1,+test=debug_step +seed=86,debug))
$(eval $(call top_test,debug_trigger,0,+test=debug_trigger +seed=87,debug))
$(eval $(call top_test,debug_trigger_bm,1,+test=debug_trigger +seed=88,debug))
$(eval $(call top_test,debug_mem,0,+test=debug_mem +seed=89,debug))
$(eval $(call top_test,debug_mem_bm,1,+test=debug_mem +seed=90,debug))
$(eval $(call top_test,debug_group_pair,0,+test=debug_group +group=pair +seed=91,debug))
$(eval $(call top_test,debug_group_triple,0,+test=debug_group +group=triple +seed=92,debug))
$(eval $(call top_test,debug_group_pair_bm,1,+test=debug_group +group=pair +seed=93,debug))
$(eval $(call top_test,debug_group_triple_bm,1,+test=debug_group +group=triple +seed=94,debug))
$(eval $(call top_test,debug_reset,0,+test=debug_reset +seed=95,debug))
$(eval $(call top_test,debug_reset_bm,1,+test=debug_reset +seed=96,debug))
$(eval $(call top_test,debug_inactive,0,+test=debug_inactive +seed=97,debug))
$(eval $(call top_test,debug_inactive_bm,1,+test=debug_inactive +seed=98,debug))
$(eval $(call top_test,debug_busy,0,+test=debug_busy +seed=99,debug))
$(eval $(call top_test,debug_busy_bm,1,+test=debug_busy +seed=100,debug))
$(eval $(call top_test,debug_run,0,+test=debug_run +seed=101,debug))
$(eval $(call top_test,debug_run_bm,1,+test=debug_run +seed=102,debug))
$(eval $(call top_test,debug_contend,0,+test=debug_contend +seed=103,debug))
$(eval $(call top_test,debug_contend_bm,1,+test=debug_contend +seed=104,debug))
$(eval $(call top_test,debug_held,0,+test=debug_held +seed=105,debug))
$(eval $(call top_test,debug_held_bm,1,+test=debug_held +seed=106,debug))
$(eval $(call top_test,debug_map,0,+test=debug_map +seed=107,debug))
$(eval $(call top_test,debug_map_bm,1,+test=debug_map +seed=108,debug))
$(eval $(call top_test,debug_watch,0,+test=debug_watch +seed=111,debug))
$(eval $(call top_test,debug_watch_bm,1,+test=debug_watch +seed=112,debug))

# ebreak into debug mode: core 1's program has an ebreak (a nop in Spike's reference build).
$(foreach p,0 1,$(call top_prog_set,debug_ebreak,$p,$(call top_all,top_debug.S,$p), \
  $(TOP_DEBUG_LOOPS) -DDEBUG_EBREAK,-DTOP_SPIKE_REF))
$(eval $(call top_test,debug_ebreak,0,+test=debug_ebreak +seed=109,debug_ebreak))
$(eval $(call top_test,debug_ebreak_bm,1,+test=debug_ebreak +seed=110,debug_ebreak))
# a step that takes a trap: an ecall into the program's own handler on every core
$(foreach p,0 1,$(call top_prog_set,debug_trap,$p,$(call top_all,top_debug.S,$p), \
  $(TOP_DEBUG_LOOPS) -DDEBUG_TRAP))
$(eval $(call top_test,debug_steptrap,0,+test=debug_steptrap +seed=113,debug_trap))
$(eval $(call top_test,debug_steptrap_bm,1,+test=debug_steptrap +seed=114,debug_trap))


