// HmrGroups: the grouping rules of the redundancy unit (redundancy document, "Groups", "Leaving
// the held state", "Mode requests" and "Split-lock", Exit): pair k = (k, k + N/2), triple
// k = (k, k + N/3, k + 2N/3). Requests come from the host, which is never the target's main
// core, so no split-lock entry starts here: an enable is rejected when a core of the group
// belongs to an active group of the other kind (case 1) or when a member has started (case 5);
// otherwise it forms the group (case 3) or, for an active group, changes nothing (case 2). A
// disable of an active group is always accepted: before startup the group splits without a
// clear (case 8) or, held, with every member cleared (case 9); once started it is the
// split-lock exit (case 10: the helpers are cleared, the main core goes on), the split of a
// held group (case 9) or an exit applied after a running sequence's release (case 7). A
// disable of an inactive group changes nothing (case 11). A core has started once its fetch
// enable input after the fan-out (the FETCH_EN bit of its group's main core, or its own) has
// been 1 since reset or since its last clear. Per group the EN, REJECTED, HELD and (triple)
// OUTVOTED state; an accepted request clears REJECTED and OUTVOTED and keeps HELD, which only a
// split or a release leaves. Mismatches are not predicted, so nothing sets HELD while it is
// known; once it is unknown (set_held_unknown) a split whose started state depends on it (a
// started group whose main core's FETCH_EN bit is 0 now) makes every mode unknown.
#ifndef DL_MODEL_HMR_GROUPS_H
#define DL_MODEL_HMR_GROUPS_H

#include <cstdint>
#include <vector>

#include "cluster_config.h"

namespace dl_model {

class HmrGroups {
 public:
  enum class Kind { kPair, kTriple };

  struct Group {
    bool enabled = false;
    bool rejected = false;
    bool held = false;
    uint32_t outvoted = 0;  // triples: bit m = member m flagged
  };

  explicit HmrGroups(const ClusterConfig& cfg);

  void reset();
  // A mode request of the host; true if accepted. A rejected request sets REJECTED and keeps
  // the mode.
  bool request(Kind kind, int k, bool enable);
  // The FETCH_EN bits of cluster control now: every core whose fetch enable input (after the
  // fan-out) is 1 has started.
  void update_started(uint32_t fetch_en);
  // The recovery unit's release of group slot k (group_release_i): leaves the held state.
  void release(int k);
  // Lockstep faults happened: HELD is no longer known.
  void set_held_unknown() { held_known_ = false; }
  bool modes_known() const { return modes_known_; }
  uint32_t members(Kind kind, int k) const;  // bit i: core i
  const Group& group(Kind kind, int k) const;
  int count(Kind kind) const;
  uint32_t grouped() const;  // cores in an active group
  uint32_t helpers() const;  // members other than the main core
  uint32_t held() const;     // members of held pairs and held triples
  uint32_t started() const { return started_; }
  uint32_t resv_clears() const { return resv_clears_; }

 private:
  std::vector<Group>& groups(Kind kind) { return kind == Kind::kPair ? pairs_ : triples_; }
  const std::vector<Group>& groups(Kind kind) const {
    return kind == Kind::kPair ? pairs_ : triples_;
  }
  uint32_t active(Kind kind) const;
  int main_of(int core) const;  // main core of core's active group, or core

  ClusterConfig cfg_;
  std::vector<Group> pairs_;
  std::vector<Group> triples_;
  uint32_t started_ = 0;      // bit i: core i has started
  uint32_t fetch_en_ = 0;     // the last FETCH_EN bits seen
  bool held_known_ = true;
  bool modes_known_ = true;
  uint32_t resv_clears_ = 0;  // accepted requests that changed EN (reservation-clear pulses)
};

}  // namespace dl_model

#endif
