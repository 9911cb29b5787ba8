// SpmArbiter: see spm_arbiter.h. The numbered steps are those of the document's algorithm.
#include "spm_arbiter.h"

#include <algorithm>

namespace dl_model {

SpmArbiter::SpmArbiter(int num_ports, int num_classes)
    : num_ports_(num_ports),
      num_classes_(num_classes),
      cptr_(SpmConfig::kMaxClasses, 0),
      credit_(SpmConfig::kMaxClasses, 0) {
  reset();
}

void SpmArbiter::reset() {
  uptr_ = 0;
  aptr_ = 0;
  kptr_ = 1;
  run_ = 0;
  busy_ = false;
  due_ = false;
  for (auto&& p : cptr_) p = 0;
  for (auto&& c : credit_) c = 0;
  decision_ = Decision::kNone;
  forced_ = false;
}

int SpmArbiter::round_robin(const std::vector<bool>& set, int ptr) const {
  for (int i = 0; i < num_ports_; ++i) {
    const int p = (ptr + i) % num_ports_;
    if (set[p]) return p;
  }
  return -1;
}

int SpmArbiter::arbitrate(const std::vector<Request>& req,
                          const uint8_t weight[SpmConfig::kMaxClasses], int urgent_limit) {
  const int grant = decide(req, weight);
  // 3. the level-2-due flag of the next cycle: the run counter's next value against this
  // cycle's limit, at every edge (busy and idle cycles included)
  due_ = run_ >= std::max(urgent_limit, 1);
  return grant;
}

int SpmArbiter::decide(const std::vector<Request>& req,
                       const uint8_t weight[SpmConfig::kMaxClasses]) {
  // 1. urgent and level-2 requesters
  std::vector<bool> urgent(num_ports_, false);
  std::vector<bool> level2(num_ports_, false);
  bool any_urgent = false;
  bool any_level2 = false;
  for (int p = 0; p < num_ports_; ++p) {
    if (!req[p].valid) continue;
    if (req[p].cls == SpmConfig::kUrgentClass) {
      urgent[p] = true;
      any_urgent = true;
    } else {
      level2[p] = true;
      any_level2 = true;
    }
  }
  forced_ = false;
  // 2. second cycle of a read-modify-write
  if (busy_) {
    busy_ = false;
    decision_ = Decision::kBusy;
    return -1;
  }
  // 3. urgent-grant limit, through the level-2-due flag registered at the last edge
  const bool force = any_level2 && due_;
  int grant = -1;
  if (any_urgent && !force) {
    // 4. level 1
    grant = round_robin(urgent, uptr_);
    uptr_ = next_port(grant);
    run_ = any_level2 ? std::min(run_ + 1, 255) : 0;
    decision_ = Decision::kUrgent;
  } else if (any_level2) {
    // 5. level 2
    forced_ = force && any_urgent;
    run_ = 0;
    std::vector<bool> aged(num_ports_, false);
    bool any_aged = false;
    for (int p = 0; p < num_ports_; ++p) {
      if (level2[p] && req[p].aged) {
        aged[p] = true;
        any_aged = true;
      }
    }
    if (any_aged) {
      // 5a. aging: credits and pointers of the weighted round robin stay
      grant = round_robin(aged, aptr_);
      aptr_ = next_port(grant);
      decision_ = Decision::kAged;
    } else {
      // 5b. weighted round robin over the classes present
      std::vector<bool> present(num_classes_, false);
      for (int p = 0; p < num_ports_; ++p) {
        if (level2[p]) present[req[p].cls] = true;
      }
      std::vector<bool> eligible(num_classes_, false);
      bool any_credit = false;
      for (int k = 1; k < num_classes_; ++k) {
        if (present[k] && credit_[k] > 0) {
          eligible[k] = true;
          any_credit = true;
        }
      }
      const bool reload = !any_credit;
      if (reload) {
        bool any_weighted = false;
        for (int k = 1; k < num_classes_; ++k) {
          eligible[k] = present[k] && weight[k] > 0;
          any_weighted = any_weighted || eligible[k];
        }
        if (!any_weighted) {
          for (int k = 1; k < num_classes_; ++k) eligible[k] = present[k];
        }
      }
      int cls = -1;
      for (int i = 0, k = kptr_; i < num_classes_ - 1; ++i, k = next_class(k)) {
        if (eligible[k]) {
          cls = k;
          break;
        }
      }
      std::vector<bool> of_class(num_ports_, false);
      for (int p = 0; p < num_ports_; ++p) of_class[p] = level2[p] && req[p].cls == cls;
      grant = round_robin(of_class, cptr_[cls]);
      cptr_[cls] = next_port(grant);
      kptr_ = next_class(cls);
      if (reload) {
        for (int j = 1; j < num_classes_; ++j) credit_[j] = weight[j];
        if (weight[cls] > 0) credit_[cls] = weight[cls] - 1;
      } else {
        credit_[cls] = credit_[cls] - 1;
      }
      decision_ = Decision::kWeighted;
    }
  } else {
    // 6. nothing requested
    decision_ = Decision::kNone;
    return -1;
  }
  // 7. a read-modify-write keeps the bank for the next cycle
  busy_ = req[grant].rmw;
  return grant;
}

}  // namespace dl_model
