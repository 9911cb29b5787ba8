// DPI-C layer of the recovery controller model (RecoveryCtrl): one handle per cluster holding
// one controller per group slot, stepped once per cycle by the top-level test bench
// (dv/top/top_recovery_model.svh).
#include <cstddef>
#include <cstdint>
#include <vector>

#include "recovery_ctrl.h"
#include "svdpi.h"

using dl_model::RecoveryCtrl;

namespace {

struct RecoveryModel {
  std::vector<RecoveryCtrl> ctrl;
  std::vector<RecoveryCtrl::Outputs> last;
};

RecoveryModel* model_of(void* handle) { return static_cast<RecoveryModel*>(handle); }

}  // namespace

extern "C" {

void* dl_recovery_model_create(int group_slots) {
  RecoveryModel* m = new RecoveryModel;
  m->ctrl.resize(static_cast<size_t>(group_slots));
  m->last.resize(static_cast<size_t>(group_slots));
  return m;
}

void dl_recovery_model_destroy(void* handle) { delete model_of(handle); }

void dl_recovery_model_reset(void* handle) {
  for (RecoveryCtrl& c : model_of(handle)->ctrl) c.reset();
}

// One cycle of group slot g. flags: [0] mismatch, [1] nomajority, [2] replay fault, [3]
// replaying, [4] resync, [5] lock, [6] defer triple, [7] SP written non-zero, [8] SP written
// zero, [9] asleep and idle, [12:10] members that differ from the vote (triple). Returns the
// outputs: [2:0] state, [3] hold, [4] clear, [5] release, [6] busy, [7] software-recovery
// interrupt, [8] lock aborted, [13:9] restore beat + 1 (0: none), [14] majority quiesced,
// [17:15] members held alone.
int dl_recovery_model_step(void* handle, int g, int mode, int flags, int outstanding) {
  RecoveryCtrl::Inputs in;
  in.mode = static_cast<RecoveryCtrl::Mode>(mode);
  in.mismatch = (flags >> 0) & 1;
  in.nomajority = (flags >> 1) & 1;
  in.replay_fault = (flags >> 2) & 1;
  in.replaying = (flags >> 3) & 1;
  in.resync = (flags >> 4) & 1;
  in.lock = (flags >> 5) & 1;
  in.defer_triple = (flags >> 6) & 1;
  in.sp_write_nonzero = (flags >> 7) & 1;
  in.sp_write_zero = (flags >> 8) & 1;
  in.asleep_idle = (flags >> 9) & 1;
  in.member_mismatch = (static_cast<uint32_t>(flags) >> 10) & 7u;
  in.outstanding = outstanding;
  RecoveryModel* m = model_of(handle);
  const RecoveryCtrl::Outputs o = m->ctrl[g].step(in);
  m->last[g] = o;
  return static_cast<int>(static_cast<uint32_t>(o.state) | (o.hold ? 1u << 3 : 0u) |
                          (o.clear ? 1u << 4 : 0u) | (o.release ? 1u << 5 : 0u) |
                          (o.busy ? 1u << 6 : 0u) | (o.sw_irq ? 1u << 7 : 0u) |
                          (o.sync_fail ? 1u << 8 : 0u) |
                          (static_cast<uint32_t>(o.restore_beat + 1) << 9) |
                          (o.quiesce ? 1u << 14 : 0u) | ((o.member_hold & 7u) << 15));
}

// The fault codes the controller of g logged in its last step: count, then each.
int dl_recovery_model_events(void* handle, int g) {
  return static_cast<int>(model_of(handle)->last[g].events.size());
}

int dl_recovery_model_event(void* handle, int g, int i) {
  return static_cast<int>(model_of(handle)->last[g].events[static_cast<size_t>(i)]);
}

void dl_recovery_model_upset_words(void* handle, int g, int corrected, int uncorrectable) {
  model_of(handle)->ctrl[g].upset_words(corrected, uncorrectable);
}

void dl_recovery_model_split(void* handle, int g) { model_of(handle)->ctrl[g].split(); }

// The members' hold of group slot g in the cycle about to be stepped.
svBit dl_recovery_model_hold_now(void* handle, int g) {
  return model_of(handle)->ctrl[g].hold_now() ? 1 : 0;
}

// The members of group slot g held alone in the cycle about to be stepped (bit m = member m).
int dl_recovery_model_member_hold_now(void* handle, int g) {
  return static_cast<int>(model_of(handle)->ctrl[g].member_hold_now());
}

// GROUP_STATE[g] and GROUP_CAUSE[g] as the recovery page shows them (REPLAYING and the log
// entries, which the model does not keep, read 0 here), CORR_COUNT[g], UNCORR_COUNT[g], and
// STATUS bits of g ([0] DONE, [1] UNCORR).
int dl_recovery_model_group_state(void* handle, int g, svBit sw_irq) {
  const RecoveryCtrl& c = model_of(handle)->ctrl[g];
  return static_cast<int>(static_cast<uint32_t>(c.state()) |
                          (static_cast<uint32_t>(c.restarts() & 3) << 12) |
                          (sw_irq ? 1u << 16 : 0u));
}

int dl_recovery_model_group_cause(void* handle, int g) {
  const RecoveryCtrl& c = model_of(handle)->ctrl[g];
  return static_cast<int>((c.cause() & 0xFu) | (c.lock_cause() ? 0x10u : 0u) |
                          (c.completed() << 16));
}

int dl_recovery_model_corr_count(void* handle, int g) {
  return static_cast<int>(model_of(handle)->ctrl[g].corr_count());
}

int dl_recovery_model_uncorr_count(void* handle, int g) {
  return static_cast<int>(model_of(handle)->ctrl[g].uncorr_count());
}

int dl_recovery_model_status(void* handle, int g) {
  const RecoveryCtrl& c = model_of(handle)->ctrl[g];
  return (c.done_flag() ? 1 : 0) | (c.uncorr_flag() ? 2 : 0);
}

void dl_recovery_model_clear(void* handle, int g, svBit corr, svBit uncorr, svBit done,
                             svBit status_uncorr) {
  RecoveryCtrl& c = model_of(handle)->ctrl[g];
  c.clear_counts(corr, uncorr);
  c.clear_status(done, status_uncorr);
}

}  // extern "C"
