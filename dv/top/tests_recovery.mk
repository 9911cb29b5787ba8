# Top-level tests of rapid recovery and split-lock (dl_recovery, the split-lock state machines
# of dl_hmr) and of the software routines in sw/. Included by dv/top/unit.mk, with its top_test
# and top_prog_set rules. Every test selects its case by plusargs on the one test bench per
# Preset.

rec_c := ,
REC_MIX := out$(rec_c)rf$(rec_c)pipe

# The recovery workload: top_rec_work.S on every core (a loop of loads, stores, an AMO, divides
# and uncached accesses, then top_prog.S's workload); the LR/SC workload top_rec_lrsc.S.
$(foreach p,0 1,$(call top_prog_set,rec_work,$p,$(call top_all,top_rec_work.S,$p)))
$(foreach p,0 1,$(call top_prog_set,rec_lrsc,$p,$(call top_all,top_rec_lrsc.S,$p)))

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

# Backup-word upsets in the frozen set of a running recovery: single bits (corrected in place,
# counted, FaultBackupCorr), double bits (FaultBackupUncorr: a pair stays held, a triple is
# released for software re-synchronization).
$(eval $(call top_test,rec_pair_backup,0,+test=recovery +seed=121 +rec_kind=pair \
  +rec_targets=bk1 +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_triple_backup,0,+test=recovery +seed=122 +rec_kind=triple \
  +rec_targets=bk1 +rec_upsets=6,rec_work))
$(eval $(call top_test,rec_pair_backup2_bm,1,+test=recovery +seed=123 +rec_kind=pair \
  +rec_targets=bk2 +rec_upsets=1,rec_work))
$(eval $(call top_test,rec_triple_backup2_bm,1,+test=recovery +seed=124 +rec_kind=triple \
  +rec_targets=bk2 +rec_upsets=1,rec_work))

# Corner case: a second fault in the same group during recovery (a second mismatch in a
# restore beat restarts the sequence from the same frozen set); past the restart limit the
# group stays held.
$(eval $(call top_test,rec_second_fault,0,+test=recovery +seed=131 +rec_kind=pair \
  +rec_mode=second +rec_upsets=4,rec_work))
$(eval $(call top_test,rec_second_fault_triple_bm,1,+test=recovery +seed=132 \
  +rec_kind=triple +rec_mode=second +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_restart_limit_bm,1,+test=recovery +seed=133 +rec_kind=pair \
  +rec_mode=second +rec_again=4 +rec_upsets=1,rec_work))

# Corner case: an LR/SC reservation spans a recovery.
$(eval $(call top_test,rec_lrsc,0,+test=recovery +seed=141 +rec_kind=pair +rec_mode=lrsc \
  +rec_upsets=6,rec_lrsc))
$(eval $(call top_test,rec_lrsc_triple_bm,1,+test=recovery +seed=142 +rec_kind=triple \
  +rec_mode=lrsc +rec_upsets=5,rec_lrsc))

# Corner case: grouped fetches diverge on a shared L1 miss (a member's fetch address upset
# while the group's main slot misses in the L1 on a line that an independent core also
# misses on); the shared_miss program set of unit.mk.
$(eval $(call top_test,rec_fetch_diverge,0,+test=rec_fetch_diverge +seed=151 \
  +mem_lat_max=40 +mem_ready_pct=60,shared_miss))
$(eval $(call top_test,rec_fetch_diverge_bm,1,+test=rec_fetch_diverge +seed=152 \
  +mem_lat_max=40 +mem_ready_pct=60,shared_miss))

# The recovery-latency measurement: upsets with nothing outstanding in pairs and in triples;
# prints the figures (mismatch to the first resumed fetch) and fails above 30 cycles.
$(eval $(call top_test,rec_latency_pair,0,+test=recovery +seed=161 +rec_kind=pair \
  +rec_mode=latency +rec_upsets=8,rec_work))
$(eval $(call top_test,rec_latency_triple,0,+test=recovery +seed=162 +rec_kind=triple \
  +rec_mode=latency +rec_upsets=8,rec_work))

.PHONY: perf_top_recovery
perf_top_recovery: FORCE
	@mkdir -p $(TOP_BUILD)/run/rec_latency
	@rc=0; for t in rec_latency_pair rec_latency_triple; do \
	  $(MAKE) --no-print-directory test_top_$$t > $(TOP_BUILD)/run/rec_latency/$$t.log 2>&1 \
	    || rc=1; \
	  grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/rec_latency/$$t.log; done; exit $$rc

# Corner case: a fault arrives while a queue pop is outstanding (blocking pops parked in dl_wq,
# withdrawn by the drain, answered from the replay log, re-issued by software). Spike runs the
# reference build, whose pop routine of the same size loads the descriptors the host pushes.
$(foreach p,0 1,$(call top_prog_set,rec_wqpop,$p,$(call top_all,top_rec_wqpop.S,$p),, \
  -DTOP_SPIKE_REF))
$(eval $(call top_test,rec_wq_pop,0,+test=rec_wq_pop +seed=171 +rec_kind=pair \
  +rec_upsets=4,rec_wqpop))
$(eval $(call top_test,rec_wq_pop_triple_bm,1,+test=rec_wq_pop +seed=172 +rec_kind=triple \
  +rec_upsets=3,rec_wqpop))
XFAIL += top_rec_wq_pop top_rec_wq_pop_triple_bm
