// UnitPage: see unit_page.h. Blocking reads, park and withdraw: unit interfaces document.
#include "unit_page.h"

#include <cstdio>
#include <utility>

namespace dl_model {

namespace {
std::string hex(uint32_t v) {
  char b[16];
  std::snprintf(b, sizeof b, "%08x", v);
  return b;
}
}  // namespace

UnitPage::UnitPage(std::string title, int num_cores, int num_srcs)
    : RegisterPage(std::move(title), false),
      num_cores_(num_cores),
      num_srcs_(num_srcs),
      pending_(static_cast<size_t>(num_srcs)) {}

void UnitPage::reset() {
  RegisterPage::reset();
  for (Pending& p : pending_) p = Pending();
  host_results_.clear();
  exec_q_.clear();
  withdraw_ = 0;
  error_.clear();
}

RegPrediction UnitPage::table_access(uint32_t offset, const RegAccess& a) {
  if (a.we) {
    RegPrediction p;
    p.err = write(offset, a.wdata, a.be);
    p.value = 0;
    p.mask = 0;
    p.name = title() + " write";
    return p;
  }
  RegPrediction p = read(offset);
  p.mask &= byte_mask(a.be);
  return p;
}

void UnitPage::request(const RegAccess& a, uint64_t cycle) {
  if (a.src < 0 || a.src >= num_srcs_) {
    report(title() + ": request from requester " + std::to_string(a.src) + " out of range");
    return;
  }
  Pending& p = pend(a.src);
  if (p.valid) report(title() + " src " + std::to_string(a.src) + ": second request outstanding");
  p = Pending();
  p.valid = true;
  p.acc = a;
  p.acc.cycle = cycle;
  exec_q_.push_back(a.src);
}

void UnitPage::answer(int src, const RegPrediction& p) {
  Pending& q = pend(src);
  q.executed = true;
  q.parked = false;
  q.answered = true;
  q.pred = p;
  q.answer_cycle = cycle_;
}

void UnitPage::park(int src) {
  Pending& q = pend(src);
  q.executed = true;
  q.parked = true;
}

std::string UnitPage::response(int src, uint32_t rdata, bool err, uint64_t cycle) {
  if (src < 0 || src >= num_srcs_) return title() + ": response to requester out of range";
  Pending& p = pend(src);
  const std::string who = title() + " src " + std::to_string(src);
  if (!p.valid) return who + ": response without a request";
  if (!p.answered && p.parked) {
    RegPrediction got;
    if (!(rdata == kRetryValue && !err) && satisfy_at_response(p.acc, got)) {
      answer(src, got);
    }
  }
  if (!p.answered) {
    p.valid = false;
    return who + ": response " + hex(rdata) + " err " + std::to_string(err) +
           (p.parked ? " to a parked read the model has not answered"
                     : " before the model executed the request");
  }
  p.valid = false;
  if (src == num_cores_) host_results_.push_back(p.pred.err);
  if (err != p.pred.err) {
    return who + ": " + p.pred.name + " err " + std::to_string(err) + ", the model expects " +
           std::to_string(p.pred.err) + " (data " + hex(rdata) + ")";
  }
  if (!err && !p.pred.matches(rdata)) {
    if (p.pred.range) {
      return who + ": " + p.pred.name + " read " + hex(rdata) + ", the model expects " +
             hex(p.pred.lo) + " .. " + hex(p.pred.hi) + " (mask " + hex(p.pred.mask) + ")";
    }
    return who + ": " + p.pred.name + " read " + hex(rdata) + ", the model expects " +
           hex(p.pred.value & p.pred.mask) + " (mask " + hex(p.pred.mask) + ")";
  }
  (void)cycle;
  return "";
}

std::string UnitPage::step(uint64_t cycle, uint32_t withdraw) {
  cycle_ = cycle;
  withdraw_ = withdraw;
  unit_step();
  std::string msg;
  std::swap(msg, error_);
  return msg;
}

uint32_t UnitPage::parked() const {
  uint32_t m = 0;
  for (size_t s = 0; s < pending_.size(); ++s) {
    if (pending_[s].valid && pending_[s].parked && !pending_[s].answered) m |= 1u << s;
  }
  return m;
}

bool UnitPage::host_result(bool& err) {
  if (host_results_.empty()) return false;
  err = host_results_.front();
  host_results_.pop_front();
  return true;
}

}  // namespace dl_model
