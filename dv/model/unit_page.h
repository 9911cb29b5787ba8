// UnitPage: a register target whose state changes every cycle on its own (event unit,
// interrupt controller, work queues), modelled at the target's register-bus port instead of
// per host burst. The top-level test bench's target monitor calls, in the order of the
// clk_core cycles: request() for every request the target accepts in cycle t (from any
// requester: cores through their own or the alias page, the slave port, the debug module),
// response() for every response it gives in t (compared with the model's answer; returns an
// error message or ""), then step(t) once, which executes what the unit executes in t and
// advances its state to t + 1. A blocking read (Blocking reads, park and withdraw) that the
// unit cannot answer parks; the unit answers it in the cycle its document gives, or (units
// whose order of answers among waiting cores is the unit's choice) when the response shows
// which waiting read it chose, and the model then checks that this read could be satisfied.
// The host's accesses to such a page are predicted here: the cluster model takes the error flag
// of every host lane from host_result() in order and compares no data at burst level.
#ifndef DL_MODEL_UNIT_PAGE_H
#define DL_MODEL_UNIT_PAGE_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "register_page.h"

namespace dl_model {

struct RegAccess {
  int src = 0;
  uint32_t offset = 0;  // byte offset in the page as the target receives it
  bool we = false;
  uint32_t be = 0xF;
  uint32_t wdata = 0;
  bool try_only = false;
  bool alias = false;  // reached through the per-core alias page
  uint64_t cycle = 0;  // acceptance cycle
};

class UnitPage : public RegisterPage {
 public:
  static constexpr uint32_t kRetryValue = 0xFFFFFFFFu;  // dl_pkg::RegRetryValue

  UnitPage(std::string title, int num_cores, int num_srcs);

  void reset() override;
  void request(const RegAccess& a, uint64_t cycle);
  std::string response(int src, uint32_t rdata, bool err, uint64_t cycle);
  // The cycle's withdraw levels (bit s), then the unit's execution and state update; "" or
  // the first error found (a parked read left waiting too long).
  std::string step(uint64_t cycle, uint32_t withdraw);
  uint32_t parked() const;
  bool host_result(bool& err);
  uint64_t cycle() const { return cycle_; }
  int num_cores() const { return num_cores_; }
  int num_srcs() const { return num_srcs_; }

 protected:
  struct Pending {
    bool valid = false;
    RegAccess acc;
    bool executed = false;
    bool parked = false;
    bool answered = false;
    RegPrediction pred;
    uint64_t answer_cycle = 0;
  };
  virtual void unit_step() = 0;
  // Units that let the response choose among waiting reads (work queues): a parked read of
  // src that has been answered with data; fills p and applies the side effect if the model
  // can satisfy it now.
  virtual bool satisfy_at_response(const RegAccess& a, RegPrediction& p) { return false; }
  // Accepted requests not yet executed, oldest first.
  std::deque<int> exec_q_;
  Pending& pend(int src) { return pending_[static_cast<size_t>(src)]; }
  const Pending& pend(int src) const { return pending_[static_cast<size_t>(src)]; }
  void answer(int src, const RegPrediction& p);
  void park(int src);
  bool withdraw(int src) const { return ((withdraw_ >> src) & 1u) != 0; }
  bool is_core(int src) const { return src < num_cores_; }
  // A read or write of a register of the table with the generic rules (err for a hole).
  RegPrediction table_access(uint32_t offset, const RegAccess& a);
  void report(const std::string& msg) {
    if (error_.empty()) error_ = msg;
  }

 private:
  int num_cores_;
  int num_srcs_;
  std::vector<Pending> pending_;
  std::deque<bool> host_results_;
  uint64_t cycle_ = 0;
  uint32_t withdraw_ = 0;
  std::string error_;
};

}  // namespace dl_model

#endif
