// RecoveryCtrl: the rapid recovery unit's sequence controller of one group slot (rapid recovery
// document, "Sequence controller", "Cycle budget"; architecture, Commit, backup and rollback),
// stepped once per cycle. The test bench gives, per cycle, what the controller sees: the
// group's mode, its mismatch and no-majority flags and the members that differ from the vote
// (from the test bench's own compare of the members' bundles), a RESYNC write, a lock request
// of the split-lock state machine, the accesses of the group still waiting for their response,
// the words of the backup set that the test bench upset (single or double bit, in valid words)
// and the software re-synchronization handshake; step() returns what the controller does in
// that cycle: its state, the hold of every member, the hold of an outvoted member alone, the
// quiesce of a triple's majority, the clear, the restore beat, the release, and the fault
// events it logs. Counts (the sequences completed, corrected and uncorrectable words,
// restarts, the cause of the last sequence) are those of the recovery page's registers.
//
// Timing (trigger in cycle t): Drain from t + 1 (hold from t + 1, check beats t + 1 .. t + 6),
// Clear in the cycle after the first cycle in which the check is done without an
// uncorrectable word and nothing is outstanding, Restore the 16 following cycles (beat 0
// carries x1, x2, the CSR state and the PC; beat 15 the release), Idle from the next cycle. A
// first trigger of a triple whose majority stands (one outvoted member with DEFER_TRIPLE = 0,
// or RESYNC) does not hold the group at once: the majority is quiesced (no new access
// forwarded) from t + 1 until the check ends, and the group is held from the cycle after a
// clean check (t + 7, which is also the Clear cycle when nothing is outstanding) or after a
// second member differs. An outvoted member is held alone (the member hold, a flop per
// member) from the cycle after a cycle in which the group is a triple, the member differs
// from the vote, the group is not held, no lock is requested and the controller is not in
// SwReload, until the end of a cycle with the clear of every member or a cycle out of triple
// mode. In SwReload one differing member is expected (the clear that starts it keeps the
// members' registers and CSRs until the software reload writes them) and starts nothing; two
// differing members go to Held. A trigger in restore beats 3 .. 15
// (or while the log replays after a release, which the test bench reports) restarts at Drain
// from the same frozen set, held at once, up to MaxRestarts times; the next goes to Held. An
// uncorrectable word found by the check sends a pair, or a triple whose majority was held, to
// Held, a triple whose majority was never held to SwWait (software re-synchronization: one
// cycle of hold and clear once SP[g] was written and the group sleeps with nothing
// outstanding, then SwReload until SP[g] is written 0); a lock aborts. Rapid recovery
// document, "Sequence controller", "When the hold starts", "Outvoted member".
// DEFER_TRIPLE defers an outvoted helper only: a main core (member 0) that differs from the
// vote triggers whatever the policy. A restart while the log replays whose trigger is one
// outvoted member (no replay fault, no second member) leaves the majority standing like a
// first trigger: quiesced until a clean check, the software path on an uncorrectable word; a
// replay fault (or a second member) during such a quiesced drain holds the group from the next
// cycle. RESYNC acts only in Idle, outside a replay. A replay fault in SwWait holds the group.
#ifndef DL_MODEL_RECOVERY_CTRL_H
#define DL_MODEL_RECOVERY_CTRL_H

#include <cstdint>
#include <vector>

namespace dl_model {

class RecoveryCtrl {
 public:
  enum class State : uint32_t {
    kIdle = 0,
    kDrain = 1,
    kClear = 2,
    kRestore = 3,
    kSwWait = 4,
    kSwReload = 5,
    kHeld = 6
  };
  enum class Mode : uint32_t { kIndependent = 0, kDual = 1, kTriple = 2 };

  static constexpr int kCheckBeats = 6;
  static constexpr int kRestoreBeats = 16;
  static constexpr int kMaxRestarts = 3;
  // dl_fault_e codes
  static constexpr uint32_t kFaultNone = 0;
  static constexpr uint32_t kFaultDual = 1;
  static constexpr uint32_t kFaultTriple = 2;
  static constexpr uint32_t kFaultBackupCorr = 3;
  static constexpr uint32_t kFaultBackupUncorr = 4;
  static constexpr uint32_t kFaultReplay = 5;
  static constexpr uint32_t kFaultRecoveryAgain = 6;

  struct Inputs {
    Mode mode = Mode::kIndependent;
    bool mismatch = false;     // group_mismatch: the members' outputs differ this cycle
    bool nomajority = false;   // triple: two members differ, or a second after the first
    uint32_t member_mismatch = 0;  // triple: bit m = member m differs from the vote
    bool replay_fault = false;
    bool replaying = false;    // the log still replays after a release
    bool resync = false;       // RESYNC bit written (takes effect this cycle)
    bool lock = false;         // sync_req of the split-lock state machine
    int outstanding = 0;       // accesses granted to the group without their response (a
                               // deferred access of a quiesced triple included)
    bool defer_triple = false; // POLICY.DEFER_TRIPLE
    bool sp_write_nonzero = false;  // the group wrote a non-zero value to SP[g]
    bool sp_write_zero = false;
    bool asleep_idle = false;  // every member sleeps (no wake) with its slot idle
  };

  struct Outputs {
    State state = State::kIdle;
    bool hold = false;
    uint32_t member_hold = 0;  // bit m: member m held alone (the outvoted member of a triple)
    bool quiesce = false;      // a triple's majority quiesced: no new access forwarded
    bool clear = false;
    int restore_beat = -1;   // 0 .. 15 in a restore cycle
    bool release = false;    // group_release in this cycle
    bool busy = false;
    bool sw_irq = false;
    bool sync_fail = false;
    std::vector<uint32_t> events;  // fault codes logged by the recovery unit in this cycle
  };

  RecoveryCtrl() = default;

  void reset();
  // Backup words upset since the last check: corrected words and uncorrectable ones.
  void upset_words(int corrected, int uncorrectable) {
    pend_corr_ += corrected;
    pend_uncorr_ += uncorrectable;
  }
  Outputs step(const Inputs& in);
  // The split of a group (EN = 0): a held controller is idle again; no member is held alone.
  void split() {
    if (state_ == State::kHeld) state_ = State::kIdle;
    member_hold_ = 0;
  }

  State state() const { return state_; }
  // The members' hold in the cycle about to be stepped (a function of the state only).
  bool hold_now() const;
  // The members held alone in the cycle about to be stepped (bit m = member m).
  uint32_t member_hold_now() const { return member_hold_; }
  uint32_t completed() const { return completed_; }  // GROUP_CAUSE[31:16]
  uint32_t cause() const { return cause_; }          // GROUP_CAUSE[3:0]
  bool lock_cause() const { return lock_cause_; }    // GROUP_CAUSE[4]
  int restarts() const { return restarts_; }         // GROUP_STATE[13:12]
  uint32_t corr_count() const { return corr_count_; }
  uint32_t uncorr_count() const { return uncorr_count_; }
  bool done_flag() const { return done_flag_; }      // STATUS DONE
  bool uncorr_flag() const { return uncorr_flag_; }  // STATUS UNCORR
  void clear_counts(bool corr, bool uncorr);
  void clear_status(bool done, bool uncorr);

 private:
  void start_sequence(uint32_t cause, bool lock, bool hold);

  State state_ = State::kIdle;
  int beat_ = 0;           // check beat in Drain, restore beat in Restore
  bool check_done_ = false;
  bool lock_seq_ = false;
  int restarts_ = 0;
  uint32_t cause_ = 0;
  bool lock_cause_ = false;
  uint32_t completed_ = 0;
  uint32_t corr_count_ = 0;
  uint32_t uncorr_count_ = 0;
  int pend_corr_ = 0;
  int pend_uncorr_ = 0;
  bool found_uncorr_ = false;
  bool hold_ = false;       // the members are held in Drain (else the majority is quiesced)
  bool was_held_ = false;   // the majority held at some point of this sequence
  uint32_t member_hold_ = 0;  // the member-hold flops of the group's members
  bool sw_saved_ = false;   // software recovery: SP[g] written non-zero
  bool sw_clear_now_ = false;  // the software reload's clear cycle (the step after SwWait)
  bool done_flag_ = false;
  bool uncorr_flag_ = false;
  Mode mode_ = Mode::kIndependent;
};

}  // namespace dl_model

#endif
