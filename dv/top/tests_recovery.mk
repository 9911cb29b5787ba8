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
# Three upsets a run: each logs two events, and the fault log holds eight (and one waiting).
$(eval $(call top_test,rec_pair_backup,0,+test=recovery +seed=121 +rec_kind=pair \
  +rec_targets=bk1 +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_pair_backup_s2,0,+test=recovery +seed=125 +rec_kind=pair \
  +rec_targets=bk1 +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_triple_backup,0,+test=recovery +seed=122 +rec_kind=triple \
  +rec_targets=bk1 +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_triple_backup_s2,0,+test=recovery +seed=126 +rec_kind=triple \
  +rec_targets=bk1 +rec_upsets=3,rec_work))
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

# ---------------------------------------------------------------------------------------------
# Split-lock at run time (the split-lock state machines of dl_hmr with sw/boot.S and
# sw/split_lock.S). top_sl_switch.S links with the software's start code instead of the test
# start code, and Spike does not run it (the helper interrupt and the redundancy unit's
# registers are outside Spike's platform): its .exp is empty and the test compares no trace.
# Every test prints its mode-switch figures at both presets; a triple's are checked against
# the targets (450 / 200 cycles) at flow-offload only, where the requirements measure them.
# ---------------------------------------------------------------------------------------------
TOP_SL_SRC := $(TOP_CASES)/top_sl_switch.S
$(foreach p,0 1,$(call top_sw_prog_set,sl_triple,$p,-DSL_TRIPLE=1,$(TOP_SL_SRC)))
$(foreach p,0 1,$(call top_sw_prog_set,sl_pair,$p,-DSL_TRIPLE=0,$(TOP_SL_SRC)))
$(foreach p,0 1,$(call top_sw_prog_set,sl_barrier,$p,-DSL_TRIPLE=1 -DSL_BARRIER,$(TOP_SL_SRC)))

$(eval $(call top_test,sl_mode_switch_triple,0,+test=split_lock +no_spike +seed=181 \
  +sl_kind=triple,sl_triple))
$(eval $(call top_test,sl_mode_switch_pair,0,+test=split_lock +no_spike +seed=182 \
  +sl_kind=pair,sl_pair))
$(eval $(call top_test,sl_mode_switch_triple_bm,1,+test=split_lock +no_spike +seed=183 \
  +sl_kind=triple,sl_triple))
# Corner case: a mode switch while a helper sleeps at a barrier and the DMA writes its stack;
# its functional checks count at both presets.
$(eval $(call top_test,sl_barrier_dma,0,+test=split_lock +no_spike +seed=184 \
  +sl_kind=triple +sl_barrier,sl_barrier))
$(eval $(call top_test,sl_barrier_dma_bm,1,+test=split_lock +no_spike +seed=185 \
  +sl_kind=triple +sl_barrier,sl_barrier))

# The mode-switch measurement: independent to triple and back (and dual beside them), with the
# software state save, at flow-offload; prints the figures and fails above 450 / 200 cycles.
.PHONY: perf_top_mode_switch
perf_top_mode_switch: FORCE
	@mkdir -p $(TOP_BUILD)/run/mode_switch
	@rc=0; for t in sl_mode_switch_triple sl_mode_switch_pair; do \
	  $(MAKE) --no-print-directory test_top_$$t > $(TOP_BUILD)/run/mode_switch/$$t.log 2>&1 \
	    || rc=1; \
	  grep -E '^(FIGURE|PASS|FAIL)' $(TOP_BUILD)/run/mode_switch/$$t.log; done; exit $$rc

# One pair recovering beside independent cores, which must still match Spike.
$(eval $(call top_test,rec_pair_indep,0,+test=recovery +seed=191 +rec_kind=pair \
  +rec_groups=2 +rec_targets=$(REC_MIX) +rec_upsets=5,rec_work))

# Corner of the rapid recovery unit's fallback: an uncorrectable backup word in a triple whose
# majority still runs takes the software path to its end (sw/resync.S with sw/boot.S's reload).
# top_rec_sw.S links after sw/boot.S, sw/split_lock.S and sw/resync.S instead of the test start
# code; Spike runs the same image from main (-e main), so that the start code and the software
# routines, all below main, stay outside its trace.
TOP_RSW_DEPS := $(TOP_CASES)/top_rec_sw.S $(TOP_CASES)/top_prog.S sw/boot.S sw/split_lock.S \
                sw/resync.S sw/dl_cluster_regs.h $(TOP_DV)/sw/top_link.ld dv/core/sw/dl_test.h

# top_rsw_cc <preset>, <core>, <flags>, <output>
top_rsw_cc = $(TOP_CC) $(TOP_ARCH) -mno-relax -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments \
  -Isw -Idv/core/sw -I$(TOP_CASES) -DCORE_ID=$2 -DSPM_OWN=$(call top_spm_own,$1,$2) \
  -DSPM_SHARED=$(call top_shared,$1) -DFAB_RES=$(call top_fab_res,$1,$2) -DAMO_N=$(TOP_AMO_N) \
  $3 -T $(TOP_DV)/sw/top_link.ld -Wl,--defsym=FABRIC_ORIGIN=$(call top_fab,$1,$2) \
  -Wl,--defsym=SPM_ORIGIN=$(call top_spm_own,$1,$2) \
  -Wl,--defsym=SPM_LENGTH=$(call top_region,$1) sw/boot.S sw/split_lock.S sw/resync.S \
  $(TOP_CASES)/top_rec_sw.S -o $4

# top_rsw_rules <preset>, <core>
define top_rsw_rules
$(TOP_BUILD)/p$1/rec_sw/core$2.elf: $(TOP_RSW_DEPS)
	@mkdir -p $$(@D)
	$(call top_rsw_cc,$1,$2,,$$@)

$(TOP_BUILD)/p$1/rec_sw/core$2.ref.elf: $(TOP_BUILD)/p$1/rec_sw/core$2.elf
	$(call top_rsw_cc,$1,$2,-e main,$$@)
	@cmp -s <($(TOP_NM) $$<) <($(TOP_NM) $$@) || { rm -f $$@; \
	  echo "FAIL: $$@: symbols differ from $$<"; exit 1; }

$(TOP_BUILD)/p$1/rec_sw/core$2.img: $(TOP_BUILD)/p$1/rec_sw/core$2.elf dv/core/scripts/elf2hex.py
	$(TOP_PYTHON) dv/core/scripts/elf2hex.py $$< $(TOP_BUILD)/p$1/rec_sw/core$2
	@touch $$@

$(TOP_BUILD)/p$1/rec_sw/core$2.exp: $(TOP_BUILD)/p$1/rec_sw/core$2.ref.elf \
                                    dv/core/scripts/spike_run.py $(TOP_DTS_$1)
	$(TOP_PYTHON) dv/core/scripts/spike_run.py $$< $$@ --spike $(TOP_SPIKE) \
	  --cache $(TOP_BUILD)/spike$1 --dts $(TOP_DTS_$1) --pmpregions $(TOP_PMP_$1)
endef
$(foreach p,0 1,$(foreach c,$(TOP_CORES_$p),$(eval $(call top_rsw_rules,$p,$c))))

$(eval $(call top_test,rec_software,0,+test=rec_software +seed=201 +rec_kind=triple \
  +rec_upsets=2,rec_sw))
$(eval $(call top_test,rec_software_bm,1,+test=rec_software +seed=202 +rec_kind=triple \
  +rec_upsets=2,rec_sw))
$(eval $(call top_test,rec_software_defer,0,+test=rec_software +seed=203 +rec_kind=triple \
  +rec_upsets=2 +rsw_defer,rec_sw))
$(eval $(call top_test,rec_software_defer_bm,1,+test=rec_software +seed=204 +rec_kind=triple \
  +rec_upsets=2 +rsw_defer,rec_sw))

# A replay fault: at the release of a recovery whose log holds entries, the first re-executed
# access of every member gets one address bit inverted (the members agree, the log's compare
# differs): FaultReplay, the sequence again, the log replayed from its head.
$(eval $(call top_test,rec_replay_fault,0,+test=rec_replay +seed=201 +rec_kind=pair \
  +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_replay_fault_bm,1,+test=rec_replay +seed=202 +rec_kind=triple \
  +rec_upsets=3,rec_work))

# RESYNC of idle triples (a sequence like an outvote, cause 0), and POLICY.DEFER_TRIPLE = 1 (an
# outvoted member held alone while the triple runs on, then a second differing member or RESYNC).
$(eval $(call top_test,rec_resync,0,+test=rec_resync +seed=211 +rec_kind=triple \
  +rec_upsets=4,rec_work))
$(eval $(call top_test,rec_resync_bm,1,+test=rec_resync +seed=212 +rec_kind=triple \
  +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_defer,0,+test=rec_resync +seed=213 +rec_kind=triple +rec_defer=1 \
  +rec_upsets=4,rec_work))
$(eval $(call top_test,rec_defer_bm,1,+test=rec_resync +seed=214 +rec_kind=triple \
  +rec_defer=1 +rec_upsets=3,rec_work))

# Backup words: register words of the frozen set (corrected in place, restored as Spike has
# them), and words upset outside a sequence (kept until a report rewrites them, else read by the
# next check).
$(eval $(call top_test,rec_backup_rf,0,+test=rec_backup_words +seed=221 +rec_kind=pair \
  +rec_bk=rf +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_backup_rf_bm,1,+test=rec_backup_words +seed=222 +rec_kind=triple \
  +rec_bk=rf +rec_upsets=3,rec_work))
$(eval $(call top_test,rec_backup_idle,0,+test=rec_backup_words +seed=223 +rec_kind=triple \
  +rec_bk=idle +rec_upsets=4,rec_work))
$(eval $(call top_test,rec_backup_idle_bm,1,+test=rec_backup_words +seed=224 +rec_kind=pair \
  +rec_bk=idle +rec_upsets=4,rec_work))

# The split of a pair held after an uncorrectable backup word: one clear cycle of both members
# in the cycle after the accepted write, each then running its own program from its boot
# address (compared with Spike from its start).
$(eval $(call top_test,rec_held_split,0,+test=rec_held_split +seed=231 +rec_kind=pair \
  +rec_groups=1,rec_work))
$(eval $(call top_test,rec_held_split_bm,1,+test=rec_held_split +seed=232 \
  +rec_kind=pair,rec_work))

# Behaviours of the rapid recovery document's revision of the replay, the restart and the
# outvoted main core: a WFI in the re-executed stream before
# its last logged access (a replay fault from the sleep; top_rec_wfi.S: the workload and a WFI
# sled where a restored PC with bit 12 inverted lands), an uncorrectable backup word after a
# restart while the log replays with the majority standing (the software path), a split-lock
# exit of a triple under DEFER_TRIPLE = 1 with an outvoted member (a helper: cleared at the
# exit; the main core: re-synchronized at once).
$(foreach p,0 1,$(call top_prog_set,rec_wfi,$p,$(call top_all,top_rec_wfi.S,$p)))
$(eval $(call top_test,rec_wfi_replay,0,+test=rec_wfi_replay +seed=241 +rec_kind=pair \
  +rec_groups=1,rec_wfi))
$(eval $(call top_test,rec_wfi_replay_bm,1,+test=rec_wfi_replay +seed=242 \
  +rec_kind=pair,rec_wfi))
$(eval $(call top_test,rec_sw_restart,0,+test=rec_sw_restart +seed=243 +rec_kind=triple \
  +rec_upsets=2,rec_work))
$(eval $(call top_test,rec_sw_restart_bm,1,+test=rec_sw_restart +seed=244 +rec_kind=triple \
  +rec_upsets=1,rec_work))
$(eval $(call top_test,rec_defer_exit,0,+test=rec_defer_exit +no_spike +seed=245 \
  +sl_kind=triple +rec_outvote=1,sl_triple))
$(eval $(call top_test,rec_defer_exit_bm,1,+test=rec_defer_exit +no_spike +seed=246 \
  +sl_kind=triple +rec_outvote=2,sl_triple))
$(eval $(call top_test,rec_defer_exit_main,0,+test=rec_defer_exit +no_spike +seed=247 \
  +sl_kind=triple +rec_outvote=0,sl_triple))
$(eval $(call top_test,rec_defer_exit_main_bm,1,+test=rec_defer_exit +no_spike +seed=248 \
  +sl_kind=triple +rec_outvote=0,sl_triple))
