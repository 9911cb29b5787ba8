# Top-level tests of lockstep groups at their boundaries: a triple held on purpose (two members
# differing in one cycle), sleep and wake of a group (barrier, WFI, blocking pop) with the
# redundancy unit's release input, interrupt routing and queue pops while a group forms and
# splits through split-lock. Included by dv/top/unit.mk, with its top_test and top_prog_set
# rules; the rec_work program set is tests_recovery.mk's.

# A triple held on purpose: two members upset differently in one cycle (FaultTripleOutvote with
# MULTI and MEMBERS, held at once), recovered by rollback; or, with an uncorrectable backup
# word, held until the host splits it.
$(eval $(call top_test,upset_two,0,+test=upset_two +seed=301 +rec_kind=triple \
  +rec_upsets=3,rec_work))
$(eval $(call top_test,upset_two_bm,1,+test=upset_two +seed=302 +rec_kind=triple \
  +rec_upsets=3,rec_work))
$(eval $(call top_test,upset_two_held,0,+test=upset_two +seed=303 +rec_kind=triple \
  +two_mode=held,rec_work))
$(eval $(call top_test,upset_two_held_bm,1,+test=upset_two +seed=304 +rec_kind=triple \
  +two_mode=held,rec_work))

# Sleep and wake in lockstep: top_ls_sleep.S on every core (barrier, WFI, blocking pop; Spike
# runs the reference build, which skips that part); one group beside independent cores
# (flow-offload: triple 0 or pair 0; board-mgmt: pair 0, whose triple would leave no other
# barrier participant); with +ls_upset a helper upset in each phase while the group sleeps,
# with +ls_debug a debug halt and step of the group asleep in its WFI.
$(foreach p,0 1,$(call top_prog_set,ls_sleep,$p,$(call top_all,top_ls_sleep.S,$p),, \
  -DTOP_SPIKE_REF))
$(eval $(call top_test,ls_sleep,0,+test=ls_sleep +seed=311 +rec_kind=triple +rec_groups=1 \
  +cycles=400000,ls_sleep))
$(eval $(call top_test,ls_sleep_pair,0,+test=ls_sleep +seed=312 +rec_kind=pair +rec_groups=1 \
  +cycles=400000,ls_sleep))
$(eval $(call top_test,ls_sleep_bm,1,+test=ls_sleep +seed=313 +rec_kind=pair +rec_groups=1 \
  +cycles=400000,ls_sleep))
$(eval $(call top_test,ls_sleep_upset,0,+test=ls_sleep +seed=314 +rec_kind=triple \
  +rec_groups=1 +ls_upset +cycles=400000,ls_sleep))
$(eval $(call top_test,ls_sleep_upset_bm,1,+test=ls_sleep +seed=315 +rec_kind=pair \
  +rec_groups=1 +ls_upset +cycles=400000,ls_sleep))
# a debug halt of the group asleep in its WFI, one step of every member, the resume
$(eval $(call top_test,ls_sleep_debug,0,+test=ls_sleep +seed=316 +rec_kind=triple \
  +rec_groups=1 +ls_debug +cycles=400000,ls_sleep))
$(eval $(call top_test,ls_sleep_debug_bm,1,+test=ls_sleep +seed=317 +rec_kind=pair \
  +rec_groups=1 +ls_debug +cycles=400000,ls_sleep))

# Interrupt routing and queue pops while a group forms and splits through split-lock:
# top_sl_unit.S linked with sw/boot.S and sw/split_lock.S (as top_sl_switch.S in
# tests_recovery.mk); Spike does not run it, its .exp is empty.
TOP_SLU_SRC := $(TOP_CASES)/top_sl_unit.S
$(foreach p,0 1,$(call top_sw_prog_set,slu_irq_triple,$p,-DSL_TRIPLE=1 -DSL_IRQ,$(TOP_SLU_SRC)))
$(foreach p,0 1,$(call top_sw_prog_set,slu_irq_pair,$p,-DSL_TRIPLE=0 -DSL_IRQ,$(TOP_SLU_SRC)))
$(foreach p,0 1,$(call top_sw_prog_set,slu_wq_triple,$p,-DSL_TRIPLE=1 -DSL_WQ,$(TOP_SLU_SRC)))
$(foreach p,0 1,$(call top_sw_prog_set,slu_wq_pair,$p,-DSL_TRIPLE=0 -DSL_WQ,$(TOP_SLU_SRC)))

$(eval $(call top_test,sl_irq_triple,0,+test=sl_unit +sl_unit=irq +no_spike +seed=321 \
  +sl_kind=triple,slu_irq_triple))
$(eval $(call top_test,sl_irq_pair,0,+test=sl_unit +sl_unit=irq +no_spike +seed=322 \
  +sl_kind=pair,slu_irq_pair))
$(eval $(call top_test,sl_irq_triple_bm,1,+test=sl_unit +sl_unit=irq +no_spike +seed=323 \
  +sl_kind=triple,slu_irq_triple))
$(eval $(call top_test,sl_irq_pair_bm,1,+test=sl_unit +sl_unit=irq +no_spike +seed=324 \
  +sl_kind=pair,slu_irq_pair))
$(eval $(call top_test,sl_wq_triple,0,+test=sl_unit +sl_unit=wq +no_spike +seed=325 \
  +sl_kind=triple,slu_wq_triple))
$(eval $(call top_test,sl_wq_pair,0,+test=sl_unit +sl_unit=wq +no_spike +seed=326 \
  +sl_kind=pair,slu_wq_pair))
$(eval $(call top_test,sl_wq_triple_bm,1,+test=sl_unit +sl_unit=wq +no_spike +seed=327 \
  +sl_kind=triple,slu_wq_triple))
$(eval $(call top_test,sl_wq_pair_bm,1,+test=sl_unit +sl_unit=wq +no_spike +seed=328 \
  +sl_kind=pair,slu_wq_pair))

# The exit of a running triple swept over its loop's memory instructions: top_exit_loop.S, core
# 0's build booted by every member of triple 0, formed before startup; one cluster reset per
# point, TRIPLE_MODE[0] = 0 written by the host so that its acceptance falls on every cycle of
# the loop's first three iterations (the window found by the first point and printed;
# +ex_span=16 takes the whole loop); per point the main core's program to its end against Spike,
# the loop's words, the helpers' clear and boot, the mode registers. Flow-offload, where a helper
# of triple 0 (core 2) is the main core of group slot 2. The fabric memory's latency is fixed.
$(call top_prog_set,exit_loop,0,$(call top_all,top_exit_loop.S,0))
$(eval $(call top_test,exit_sweep,0,+test=exit_sweep +seed=331 \
  +mem_lat_max=2 +mem_ready_pct=100 +mem_gap_pct=0 +mem_reorder=0 +mem_interleave_pct=0 \
  +cycles=4000000,exit_loop))

# The abort of a split-lock entry of triple 0 swept over the entry's last cycles:
# top_exit_abort.S with sw/boot.S and sw/split_lock.S, cores 0, 2 and 4 started; one cluster
# reset per point, TRIPLE_MODE[0] = 0 written by the host so that its acceptance falls on every
# cycle from 8 before the lock to 20 after the lock sequence's release (the window found by the
# first point and printed); per point every core's exit value (the helpers' kept registers
# through their save, clear and reload), the outcome against the lock seen, the mode registers,
# SPLIT_STATUS and the SP registers.
$(call top_sw_prog_set,exit_abort,0,,$(TOP_CASES)/top_exit_abort.S)
$(eval $(call top_test,abort_sweep,0,+test=abort_sweep +no_spike +seed=332 \
  +mem_lat_max=2 +mem_ready_pct=100 +mem_gap_pct=0 +mem_reorder=0 +mem_interleave_pct=0 \
  +cycles=4000000,exit_abort))
