// HmrGroups: see hmr_groups.h.
#include "hmr_groups.h"

namespace dl_model {

HmrGroups::HmrGroups(const ClusterConfig& cfg)
    : cfg_(cfg), pairs_(cfg.pairs()), triples_(cfg.triples()) {}

void HmrGroups::reset() {
  for (Group& g : pairs_) g = Group();
  for (Group& g : triples_) g = Group();
  started_ = 0;
  fetch_en_ = 0;
  held_known_ = true;
  modes_known_ = true;
}

uint32_t HmrGroups::members(Kind kind, int k) const {
  const int n = cfg_.num_cores;
  if (kind == Kind::kPair) return (1u << k) | (1u << (k + n / 2));
  return (1u << k) | (1u << (k + n / 3)) | (1u << (k + 2 * (n / 3)));
}

const HmrGroups::Group& HmrGroups::group(Kind kind, int k) const { return groups(kind)[k]; }

int HmrGroups::count(Kind kind) const { return static_cast<int>(groups(kind).size()); }

uint32_t HmrGroups::active(Kind kind) const {
  uint32_t m = 0;
  for (int k = 0; k < count(kind); ++k) {
    if (groups(kind)[k].enabled) m |= members(kind, k);
  }
  return m;
}

int HmrGroups::main_of(int core) const {
  for (Kind kind : {Kind::kPair, Kind::kTriple}) {
    for (int k = 0; k < count(kind); ++k) {
      if (groups(kind)[k].enabled && ((members(kind, k) >> core) & 1u)) return k;
    }
  }
  return core;
}

void HmrGroups::update_started(uint32_t fetch_en) {
  fetch_en_ = fetch_en;
  for (int c = 0; c < cfg_.num_cores; ++c) {
    if ((fetch_en >> main_of(c)) & 1u) started_ |= 1u << c;
  }
}

void HmrGroups::release(int k) {
  if (k < count(Kind::kPair)) pairs_[k].held = false;
  if (k < count(Kind::kTriple)) triples_[k].held = false;
}

bool HmrGroups::request(Kind kind, int k, bool enable) {
  Group& g = groups(kind)[k];
  const Kind other = kind == Kind::kPair ? Kind::kTriple : Kind::kPair;
  const uint32_t mine = members(kind, k);
  const uint32_t helpers = mine & ~(1u << k);
  const bool started = (mine & started_) != 0;
  if (enable && !g.enabled) {
    // case 1: a core of the target is in an active group of the other kind; case 5: the
    // target has started and the requester is not its main core (the host never is)
    if ((mine & active(other)) != 0 || started) {
      g.rejected = true;
      return false;
    }
    // case 3: active from the next cycle
    g.enabled = true;
    ++resv_clears_;
  } else if (!enable && g.enabled) {
    if (!started) {
      // case 8 (not held), or case 9 (held: every member cleared; none has started, so the
      // started state is the same) or case 7 (a sequence runs: applied after its release)
    } else if (held_known_) {
      // case 10 (nothing sets HELD while it is known): the exit clears the helpers, the main
      // core goes on
      started_ &= ~helpers;
    } else {
      // case 9 (held: every member cleared), case 10 or case 7 (an exit applied after the
      // release): the helpers are cleared in each; the main core only in case 9, where it
      // starts again at once from its own FETCH_EN bit, so only a main core whose FETCH_EN
      // bit is 0 now has an outcome the model cannot know
      started_ &= ~helpers;
      if (((fetch_en_ >> k) & 1u) == 0) modes_known_ = false;
    }
    g.enabled = false;
    g.held = false;
    ++resv_clears_;
  }
  // cases 2 and 11 change nothing; every accepted request clears REJECTED and OUTVOTED
  g.rejected = false;
  g.outvoted = 0;
  update_started(fetch_en_);
  return true;
}

uint32_t HmrGroups::grouped() const { return active(Kind::kPair) | active(Kind::kTriple); }

uint32_t HmrGroups::helpers() const {
  uint32_t m = 0;
  for (Kind kind : {Kind::kPair, Kind::kTriple}) {
    for (int k = 0; k < count(kind); ++k) {
      if (groups(kind)[k].enabled) m |= members(kind, k) & ~(1u << k);
    }
  }
  return m;
}

uint32_t HmrGroups::held() const {
  uint32_t m = 0;
  for (Kind kind : {Kind::kPair, Kind::kTriple}) {
    for (int k = 0; k < count(kind); ++k) {
      if (groups(kind)[k].enabled && groups(kind)[k].held) m |= members(kind, k);
    }
  }
  return m;
}

}  // namespace dl_model
