# Top-level tests of rapid recovery and split-lock (dl_recovery, the split-lock state machines
# of dl_hmr) and of the software routines in sw/. Included by dv/top/unit.mk, with its top_test
# and top_prog_set rules.

rec_c := ,
REC_MIX := out$(rec_c)rf$(rec_c)pipe

# The recovery workload: top_rec_work.S on every core (a loop of loads, stores, an AMO, divides
# and uncached accesses, then top_prog.S's workload).
$(foreach p,0 1,$(call top_prog_set,rec_work,$p,$(call top_all,top_rec_work.S,$p)))

# Upsets by force on fixed seeds, one at a time, each recovered by rollback: pairs and triples,
# into a core's output bundle, its register file or its EX/MEM register.
$(eval $(call top_test,rec_pair_out,0,+test=recovery +seed=101 +rec_kind=pair \
  +rec_targets=out +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_pair_rf,0,+test=recovery +seed=102 +rec_kind=pair \
  +rec_targets=rf +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_pair_pipe,0,+test=recovery +seed=103 +rec_kind=pair \
  +rec_targets=pipe +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_triple_out,0,+test=recovery +seed=104 +rec_kind=triple \
  +rec_targets=out +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_triple_rf,0,+test=recovery +seed=105 +rec_kind=triple \
  +rec_targets=rf +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_triple_pipe,0,+test=recovery +seed=106 +rec_kind=triple \
  +rec_targets=pipe +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_pair_mix_bm,1,+test=recovery +seed=111 +rec_kind=pair \
  +rec_targets=$(REC_MIX) +rec_upsets=8,rec_work))
$(eval $(call top_test,rec_triple_mix_bm,1,+test=recovery +seed=112 +rec_kind=triple \
  +rec_targets=$(REC_MIX) +rec_upsets=8,rec_work))
