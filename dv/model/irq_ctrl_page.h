// IrqCtrlPage: the interrupt controller (page PageIrqCtrl, 0x4, and the alias page's interrupt
// window), cycle by cycle as the event-unit document gives it: 64 level-sensitive lines with a
// gateway each (pending, claimed), eight priority levels, per-target enables and thresholds,
// the two-stage registered search of each target (TOP and the external interrupt two cycles
// after the registers they reflect), claim (validated against the registers of its execute
// cycle) and complete. One request register and one response register: a request executes in
// the cycle after its acceptance at the earliest, and not before the previous response has
// left the target.
#ifndef DL_MODEL_IRQ_CTRL_PAGE_H
#define DL_MODEL_IRQ_CTRL_PAGE_H

#include <cstdint>
#include <vector>

#include "unit_page.h"

namespace dl_model {

class IrqCtrlPage : public UnitPage {
 public:
  IrqCtrlPage(int num_cores, int num_srcs);

  void reset() override;
  // The synchronized line levels of the cycle that step() runs next.
  void set_lines(uint64_t lines) { lines_ = lines; }
  // Registered external interrupt of target t in the current cycle.
  bool external(int t) const { return external_[static_cast<size_t>(t)]; }
  uint32_t top(int t) const { return top_[static_cast<size_t>(t)]; }
  uint64_t pending() const { return pending_; }
  uint64_t claimed() const { return claimed_; }
  uint64_t claims() const { return claims_; }

 protected:
  void unit_step() override;
  void predict(const Register& reg, RegPrediction& p) override;

 private:
  struct Search {
    bool valid = false;
    int line = 0;
    int prio = 0;
  };
  Search search(int t) const;
  uint64_t enables(int t) const;
  uint32_t threshold(int t) const;
  int priority(int l) const;
  bool execute(int src);
  uint32_t reg(uint32_t offset) const;

  uint64_t lines_ = 0;
  uint64_t pending_ = 0;
  uint64_t claimed_ = 0;
  std::vector<uint32_t> stage1_;  // search result of the registers of the last cycle
  std::vector<uint32_t> top_;     // TOP register (of two cycles ago)
  std::vector<bool> external_;
  bool rsp_busy_ = false;
  int rsp_src_ = -1;
  uint64_t claims_ = 0;
  uint64_t claim_clear_ = 0;
  uint64_t claim_set_ = 0;
  uint64_t complete_clear_ = 0;
};

}  // namespace dl_model

#endif
