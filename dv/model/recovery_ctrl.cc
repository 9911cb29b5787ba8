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

void RecoveryCtrl::start_sequence(uint32_t cause, bool lock, bool hold) {
  state_ = State::kDrain;
  beat_ = 0;
  check_done_ = false;
  lock_seq_ = lock;
  cause_ = cause;
  lock_cause_ = lock;
  found_uncorr_ = false;
  hold_ = hold;
  was_held_ = hold;
}

bool RecoveryCtrl::hold_now() const {
  switch (state_) {
    case State::kDrain:
      return hold_;
    case State::kClear:
    case State::kRestore:
    case State::kHeld:
      return true;
    case State::kSwReload:
      return sw_clear_now_;
    default:
      return false;
  }
}

RecoveryCtrl::Outputs RecoveryCtrl::step(const Inputs& in) {
  Outputs out;
  out.state = state_;
  mode_ = in.mode;
  out.hold = hold_now();
  out.member_hold = member_hold_;
  // the majority of a triple whose first trigger left it running: quiesced until the check ends
  out.quiesce = state_ == State::kDrain && !hold_;
  // the trigger of this cycle, by priority: a replay fault, a mismatch of the mode, RESYNC, a lock
  uint32_t cause = kFaultNone;
  bool trigger = false;
  bool lock = false;
  bool standing = false;  // a triple whose majority stands: held only after its check
  if (in.replay_fault) {
    trigger = true;
    cause = kFaultReplay;
  } else if (in.mode == Mode::kDual && in.mismatch) {
    trigger = true;
    cause = kFaultDual;
  } else if (in.mode == Mode::kTriple && in.nomajority) {
    trigger = true;
    cause = kFaultTriple;
  } else if (in.mode == Mode::kTriple && in.mismatch &&
             (!in.defer_triple || (in.member_mismatch & 1u) != 0)) {
    // DEFER_TRIPLE defers an outvoted helper only: an outvoted main core (member 0) triggers
    trigger = true;
    cause = kFaultTriple;
    standing = true;
  } else if (in.mode == Mode::kTriple && in.resync && !in.replaying && state_ == State::kIdle) {
    // RESYNC is ignored unless the triple is idle and not replaying (Registers, RESYNC)
    trigger = true;
    standing = true;
  } else if (in.lock) {
    trigger = true;
    lock = true;
  }
  // a second mismatch is FaultRecoveryAgain, or FaultReplay when a replay fault alone triggers
  const bool replay_alone = in.replay_fault && !in.mismatch && !in.nomajority;
  if (in.replay_fault) out.events.push_back(kFaultReplay);
  sw_clear_now_ = false;
  switch (state_) {
    case State::kIdle: {
      if (!trigger) break;
      if (in.replaying && !lock) {
        // a second mismatch while the log replays: the sequence starts again, held at once
        if (!replay_alone) out.events.push_back(kFaultRecoveryAgain);
        // the restart limit: the fourth second mismatch is no restart, the group stays held
        if (restarts_ >= kMaxRestarts) {
          state_ = State::kHeld;
          break;
        }
        ++restarts_;
        // GROUP_CAUSE: the restart is the last sequence, started by the second mismatch's code;
        // one outvoted member (no replay fault) leaves the majority standing: quiesced, it goes
        // on replaying, and is held only after a clean check
        start_sequence(replay_alone ? kFaultReplay : kFaultRecoveryAgain, false,
                       !(standing && !in.replay_fault));
        break;
      }
      restarts_ = 0;
      start_sequence(cause, lock, !standing);
      break;
    }
    case State::kDrain: {
      out.busy = true;
      // an unheld triple: held from the cycle after a second member differs, or after a replay
      // fault of the quiesced majority (it has left its logged stream)
      if (!hold_ && (in.nomajority || in.replay_fault)) {
        hold_ = true;
        was_held_ = true;
      }
      if (!check_done_ && ++beat_ >= kCheckBeats) {
        check_done_ = true;
        if (pend_uncorr_ > 0) {
          uncorr_count_ = saturate_add(uncorr_count_, pend_uncorr_);
          found_uncorr_ = true;
          uncorr_flag_ = true;
          out.events.push_back(kFaultBackupUncorr);
        } else if (pend_corr_ > 0) {
          out.events.push_back(kFaultBackupCorr);
        }
        if (pend_corr_ > 0) corr_count_ = saturate_add(corr_count_, pend_corr_);
        pend_corr_ = 0;
        pend_uncorr_ = 0;
        // a triple whose majority stands is held from the cycle after a clean check
        if (!found_uncorr_ && !hold_) {
          hold_ = true;
          was_held_ = true;
        }
      }
      if (check_done_ && found_uncorr_) {
        if (lock_seq_) {
          out.sync_fail = true;
          state_ = State::kIdle;
          hold_ = false;
        } else if (in.mode == Mode::kTriple && !was_held_) {
          state_ = State::kSwWait;
          sw_saved_ = false;
        } else {
          state_ = State::kHeld;
        }
      } else if (check_done_ && in.outstanding == 0) {
        // the drain condition of every sequence, held or quiesced: the check done without an
        // uncorrectable word and nothing outstanding in this cycle; a quiesced triple is held
        // from the Clear cycle on (hold and clear rise together)
        state_ = State::kClear;
      }
      break;
    }
    case State::kClear:
      out.busy = true;
      out.clear = true;
      state_ = State::kRestore;
      beat_ = 0;
      break;
    case State::kRestore:
      out.busy = true;
      out.restore_beat = beat_;
      if (trigger && !lock && beat_ >= 3) {
        if (!replay_alone) out.events.push_back(kFaultRecoveryAgain);
        if (restarts_ >= kMaxRestarts) {
          state_ = State::kHeld;
        } else {
          ++restarts_;
          const bool keep_lock = lock_seq_;
          start_sequence(replay_alone ? kFaultReplay : kFaultRecoveryAgain, keep_lock, true);
          lock_cause_ = keep_lock;
        }
        break;
      }
      if (beat_ == kRestoreBeats - 1) {
        out.release = true;
        state_ = State::kIdle;
        hold_ = false;
        completed_ = (completed_ + 1) & 0xFFFFu;
        done_flag_ = true;
      } else {
        ++beat_;
      }
      break;
    case State::kSwWait:
      out.busy = true;
      out.sw_irq = true;
      // two differing members, or a replay fault of the majority still replaying after a
      // restart (FaultReplay, logged above): held from the next cycle
      if (in.nomajority || in.replay_fault) {
        if (in.nomajority) out.events.push_back(kFaultRecoveryAgain);
        state_ = State::kHeld;
        break;
      }
      if (in.sp_write_nonzero) sw_saved_ = true;
      if (sw_saved_ && in.asleep_idle && in.outstanding == 0) {
        // one cycle of hold and clear of every member, then the software reload runs
        state_ = State::kSwReload;
        sw_clear_now_ = true;
      }
      break;
    case State::kSwReload:
      out.busy = true;
      out.clear = out.hold;
      if (in.nomajority) {
        out.events.push_back(kFaultRecoveryAgain);
        state_ = State::kHeld;
        break;
      }
      if (in.sp_write_zero) {
        out.release = true;
        state_ = State::kIdle;
        completed_ = (completed_ + 1) & 0xFFFFu;
        done_flag_ = true;
      }
      break;
    case State::kHeld:
      out.busy = true;
      break;
  }
  // the member-hold flops: cleared by the clear of every member or out of triple mode; set for
  // a member that differs from the vote while no sequence holds the group, no lock runs and the
  // controller is not in SwReload (after the clear that starts it the formerly outvoted member
  // differs until the software reload has written its registers and CSRs, and it must run the
  // reload)
  if (in.mode != Mode::kTriple) {
    member_hold_ = 0;
  } else {
    if (out.clear) member_hold_ = 0;
    if (!out.hold && !in.lock && out.state != State::kSwReload) {
      member_hold_ |= in.member_mismatch & 0x7u;
    }
  }
  return out;
}

}  // namespace dl_model
