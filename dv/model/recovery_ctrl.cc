// RecoveryCtrl: see recovery_ctrl.h.
#include "recovery_ctrl.h"

namespace dl_model {

namespace {
constexpr uint32_t kCountMax = 0xFFFFu;

uint32_t saturate_add(uint32_t a, int b) {
  const uint32_t s = a + static_cast<uint32_t>(b);
  return s > kCountMax ? kCountMax : s;
}
}  // namespace

void RecoveryCtrl::reset() { *this = RecoveryCtrl(); }

void RecoveryCtrl::clear_counts(bool corr, bool uncorr) {
  if (corr) corr_count_ = 0;
  if (uncorr) uncorr_count_ = 0;
}

void RecoveryCtrl::clear_status(bool done, bool uncorr) {
  if (done) done_flag_ = false;
  if (uncorr) uncorr_flag_ = false;
}

void RecoveryCtrl::start_sequence(uint32_t cause, bool lock) {
  state_ = State::kDrain;
  beat_ = 0;
  check_done_ = false;
  drain_done_ = false;
  lock_seq_ = lock;
  cause_ = cause;
  lock_cause_ = lock;
  found_uncorr_ = false;
}

RecoveryCtrl::Outputs RecoveryCtrl::step(const Inputs& in) {
  Outputs out;
  out.state = state_;
  mode_ = in.mode;
  // the trigger of this cycle, by priority: a replay fault, a mismatch of the mode, RESYNC, a lock
  uint32_t cause = kFaultNone;
  bool trigger = false;
  bool lock = false;
  if (in.replay_fault) {
    trigger = true;
    cause = kFaultReplay;
  } else if (in.mode == Mode::kDual && in.mismatch) {
    trigger = true;
    cause = kFaultDual;
  } else if (in.mode == Mode::kTriple && (in.nomajority || (in.mismatch && !in.defer_triple))) {
    trigger = true;
    cause = kFaultTriple;
  } else if (in.mode == Mode::kTriple && in.resync) {
    trigger = true;
  } else if (in.lock) {
    trigger = true;
    lock = true;
  }
  if (in.replay_fault) out.events.push_back(kFaultReplay);
  switch (state_) {
    case State::kIdle: {
      if (!trigger) break;
      if (in.replaying && !lock) {
        // a second mismatch while the log replays: the sequence starts again
        out.events.push_back(kFaultRecoveryAgain);
        // the restart limit: the fourth second mismatch is no restart, the group stays held
        if (restarts_ >= kMaxRestarts) {
          state_ = State::kHeld;
          break;
        }
        ++restarts_;
        const uint32_t keep = cause_;
        start_sequence(keep, false);
        break;
      }
      restarts_ = 0;
      start_sequence(cause, lock);
      break;
    }
    case State::kDrain: {
      out.hold = true;
      out.busy = true;
      if (in.outstanding == 0) drain_done_ = true;
      if (!check_done_ && ++beat_ >= kCheckBeats) {
        check_done_ = true;
        if (pend_corr_ > 0) {
          corr_count_ = saturate_add(corr_count_, pend_corr_);
          out.events.push_back(kFaultBackupCorr);
        }
        if (pend_uncorr_ > 0) {
          uncorr_count_ = saturate_add(uncorr_count_, pend_uncorr_);
          found_uncorr_ = true;
          uncorr_flag_ = true;
          out.events.push_back(kFaultBackupUncorr);
        }
        pend_corr_ = 0;
        pend_uncorr_ = 0;
      }
      if (check_done_ && drain_done_) {
        if (found_uncorr_) {
          if (lock_seq_) {
            out.sync_fail = true;
            state_ = State::kIdle;
          } else if (in.mode == Mode::kTriple) {
            state_ = State::kSwWait;
            sw_cleared_ = false;
          } else {
            state_ = State::kHeld;
          }
        } else {
          state_ = State::kClear;
        }
      }
      break;
    }
    case State::kClear:
      out.hold = true;
      out.busy = true;
      out.clear = true;
      state_ = State::kRestore;
      beat_ = 0;
      break;
    case State::kRestore:
      out.hold = true;
      out.busy = true;
      out.restore_beat = beat_;
      if (trigger && !lock && beat_ >= 3) {
        out.events.push_back(kFaultRecoveryAgain);
        if (restarts_ >= kMaxRestarts) {
          state_ = State::kHeld;
        } else {
          ++restarts_;
          const uint32_t keep = cause_;
          const bool keep_lock = lock_seq_;
          start_sequence(keep, keep_lock);
          lock_cause_ = keep_lock;
        }
        break;
      }
      if (beat_ == kRestoreBeats - 1) {
        out.release = true;
        state_ = State::kIdle;
        completed_ = (completed_ + 1) & 0xFFFFu;
        done_flag_ = true;
      } else {
        ++beat_;
      }
      break;
    case State::kSwWait:
      out.busy = true;
      out.sw_irq = true;
      if (in.sp_write_nonzero) {
        state_ = State::kSwReload;
        sw_cleared_ = false;
      }
      break;
    case State::kSwReload:
      out.busy = true;
      if (!sw_cleared_ && in.asleep_idle) {
        out.clear = true;
        out.hold = true;
        sw_cleared_ = true;
      }
      if (in.sp_write_zero) {
        out.release = true;
        state_ = State::kIdle;
        completed_ = (completed_ + 1) & 0xFFFFu;
        done_flag_ = true;
      }
      break;
    case State::kHeld:
      out.hold = true;
      out.busy = true;
      break;
  }
  return out;
}

}  // namespace dl_model
