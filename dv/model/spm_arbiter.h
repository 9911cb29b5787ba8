// SpmArbiter: the two-level arbiter of one scratchpad bank at cycle level, exactly the algorithm
// of the interconnect document ("Per-bank arbiter"): level 1 strict priority and round robin
// among urgent requesters, level 2 aging, then weighted round robin over classes with credits
// and a class pointer; the urgent-grant limit forces a level-2 grant through the level-2-due
// flag, a register set at each edge from the run counter's next value and that cycle's limit (so
// a new limit acts one cycle after it is applied); a read-modify-write grant makes the bank busy
// (no grant) in the next cycle. arbitrate() is one cycle: it returns the grant and applies the
// state update of the clock edge.
#ifndef DL_MODEL_SPM_ARBITER_H
#define DL_MODEL_SPM_ARBITER_H

#include <cstdint>
#include <vector>

#include "spm_config.h"

namespace dl_model {

class SpmArbiter {
 public:
  // What the bank sees of one port in a cycle.
  struct Request {
    bool valid = false;  // the port requests this bank
    int cls = 0;         // effective class (0 urgent)
    bool aged = false;   // the port's wait counter has reached the aging threshold
    bool rmw = false;    // the access is a read-modify-write
  };
  // How the grant of a cycle was decided (for statistics and messages).
  enum class Decision { kNone, kBusy, kUrgent, kAged, kWeighted };

  SpmArbiter(int num_ports, int num_classes);

  void reset();
  // One cycle: weight[c] per class (index 0 unused), urgent_limit L. Returns the granted port
  // or -1.
  int arbitrate(const std::vector<Request>& req, const uint8_t weight[SpmConfig::kMaxClasses],
                int urgent_limit);

  bool busy() const { return busy_; }
  Decision last_decision() const { return decision_; }
  bool last_forced() const { return forced_; }
  int run() const { return run_; }
  bool due() const { return due_; }
  int class_pointer() const { return kptr_; }
  int credit(int cls) const { return credit_[cls]; }

 private:
  // Steps 1 to 7 of one cycle without the update of the level-2-due flag.
  int decide(const std::vector<Request>& req, const uint8_t weight[SpmConfig::kMaxClasses]);
  // First port of the set in the order ptr, ptr+1, .., P-1, 0, .., ptr-1, or -1.
  int round_robin(const std::vector<bool>& set, int ptr) const;
  int next_port(int port) const { return port + 1 == num_ports_ ? 0 : port + 1; }
  int next_class(int cls) const { return cls + 1 == num_classes_ ? 1 : cls + 1; }

  int num_ports_;
  int num_classes_;
  int uptr_ = 0;
  std::vector<int> cptr_;
  int aptr_ = 0;
  int kptr_ = 1;
  std::vector<int> credit_;
  int run_ = 0;
  bool busy_ = false;
  bool due_ = false;  // run >= max(L, 1) at the last edge, with the limit of the cycle before
  Decision decision_ = Decision::kNone;
  bool forced_ = false;
};

}  // namespace dl_model

#endif
