// IrqCtrlPage: see irq_ctrl_page.h. Behaviour: event-unit document, sections Register access
// pipeline, Interrupt controller (gateways, search, claim, complete) and Registers.
#include "irq_ctrl_page.h"

#include <string>

namespace dl_model {

namespace {
constexpr uint32_t kInfo = 0x000;
constexpr uint32_t kPendLo = 0x080;
constexpr uint32_t kPendHi = 0x084;
constexpr uint32_t kClaimedLo = 0x088;
constexpr uint32_t kClaimedHi = 0x08C;
constexpr uint32_t kPrio = 0x100;
constexpr uint32_t kTgtBase = 0x200;
constexpr uint32_t kTgtStride = 0x20;
constexpr uint32_t kEnLo = 0x00;
constexpr uint32_t kEnHi = 0x04;
constexpr uint32_t kThreshold = 0x08;
constexpr uint32_t kClaim = 0x0C;
constexpr uint32_t kTop = 0x10;
constexpr int kLines = 64;

uint32_t treg(int t, uint32_t r) { return kTgtBase + kTgtStride * static_cast<uint32_t>(t) + r; }
uint32_t encode(bool valid, int prio, int line) {
  return valid ? (0x80000000u | (static_cast<uint32_t>(prio) << 8) | static_cast<uint32_t>(line))
               : 0u;
}
}  // namespace

IrqCtrlPage::IrqCtrlPage(int num_cores, int num_srcs)
    : UnitPage("interrupt controller", num_cores, num_srcs) {
  const uint32_t all = 0xFFFFFFFFu;
  add(kInfo, "IC_INFO", Access::kRO,
      0x40u | (8u << 8) | (static_cast<uint32_t>(num_cores) << 12), 0, all);
  add(kPendLo, "IC_PENDING_LO", Access::kRO, 0, 0, all);
  add(kPendHi, "IC_PENDING_HI", Access::kRO, 0, 0, all);
  add(kClaimedLo, "IC_CLAIMED_LO", Access::kRO, 0, 0, all);
  add(kClaimedHi, "IC_CLAIMED_HI", Access::kRO, 0, 0, all);
  for (int l = 0; l < kLines; ++l) {
    add(kPrio + 4u * static_cast<uint32_t>(l), "IC_PRIORITY[" + std::to_string(l) + "]",
        Access::kRW, 0, 0x7u, all);
  }
  for (int t = 0; t < num_cores; ++t) {
    const std::string n = "[" + std::to_string(t) + "]";
    add(treg(t, kEnLo), "IC_ENABLE_LO" + n, Access::kRW, 0, all, all);
    add(treg(t, kEnHi), "IC_ENABLE_HI" + n, Access::kRW, 0, all, all);
    add(treg(t, kThreshold), "IC_THRESHOLD" + n, Access::kRW, 0, 0x7u, all);
    add(treg(t, kClaim), "IC_CLAIM" + n, Access::kRW, 0, 0, all);
    add(treg(t, kTop), "IC_TOP" + n, Access::kRO, 0, 0, all);
  }
  reset();
}

void IrqCtrlPage::reset() {
  UnitPage::reset();
  const size_t n = static_cast<size_t>(num_cores());
  lines_ = pending_ = claimed_ = 0;
  stage1_.assign(n, 0);
  top_.assign(n, 0);
  external_.assign(n, false);
  rsp_busy_ = false;
  rsp_src_ = -1;
  claims_ = 0;
}

uint32_t IrqCtrlPage::reg(uint32_t offset) const {
  const Register* r = const_cast<IrqCtrlPage*>(this)->find(offset);
  return r == nullptr ? 0u : r->value;
}

uint64_t IrqCtrlPage::enables(int t) const {
  return (static_cast<uint64_t>(reg(treg(t, kEnHi))) << 32) | reg(treg(t, kEnLo));
}
uint32_t IrqCtrlPage::threshold(int t) const { return reg(treg(t, kThreshold)) & 7u; }
int IrqCtrlPage::priority(int l) const {
  return static_cast<int>(reg(kPrio + 4u * static_cast<uint32_t>(l)) & 7u);
}

IrqCtrlPage::Search IrqCtrlPage::search(int t) const {
  Search s;
  const uint64_t en = enables(t);
  for (int l = 0; l < kLines; ++l) {
    if (!((pending_ >> l) & 1u) || !((en >> l) & 1u) || priority(l) == 0) continue;
    if (!s.valid || priority(l) > s.prio) {
      s.valid = true;
      s.prio = priority(l);
      s.line = l;
    }
  }
  return s;
}

void IrqCtrlPage::predict(const Register& reg_, RegPrediction& p) {
  const uint32_t o = reg_.offset;
  if (o == kPendLo) p.value = static_cast<uint32_t>(pending_);
  if (o == kPendHi) p.value = static_cast<uint32_t>(pending_ >> 32);
  if (o == kClaimedLo) p.value = static_cast<uint32_t>(claimed_);
  if (o == kClaimedHi) p.value = static_cast<uint32_t>(claimed_ >> 32);
  if (o >= kTgtBase && (o & 0x1Fu) == kTop) p.value = top_[(o - kTgtBase) / kTgtStride];
}

// Executes the request of src in this cycle; false when the access must wait.
bool IrqCtrlPage::execute(int src) {
  const RegAccess& a = pend(src).acc;
  uint32_t o = a.offset & 0xFFCu;
  RegPrediction p;
  if (a.alias) {
    const uint32_t w = a.offset & 0x3FCu;
    if (!is_core(src) || w > kTop) {
      p.err = true;
      p.name = title() + " alias offset without a register";
      answer(src, p);
      return true;
    }
    o = treg(src, w);
  }
  if (find(o) == nullptr) {
    p.err = true;
    p.name = title() + " offset without a register";
    answer(src, p);
    return true;
  }
  const bool is_claim = o >= kTgtBase && (o & 0x1Fu) == kClaim;
  if (is_claim) {
    const int t = static_cast<int>((o - kTgtBase) / kTgtStride);
    if (a.we) {
      if (a.be & 1u) {
        const int l = static_cast<int>(a.wdata & 0x3Fu);
        if (((claimed_ >> l) & 1u) && ((enables(t) >> l) & 1u)) complete_clear_ |= 1ull << l;
      }
      p.name = title() + " complete";
      answer(src, p);
      return true;
    }
    const uint32_t tp = top_[static_cast<size_t>(t)];
    const int l = static_cast<int>(tp & 0x3Fu);
    const bool ok = (tp >> 31) && ((pending_ >> l) & 1u) && ((enables(t) >> l) & 1u) &&
                    priority(l) != 0 && !((claim_clear_ >> l) & 1u);
    p.name = title() + " IC_CLAIM[" + std::to_string(t) + "]";
    p.value = ok ? (0x80000000u | static_cast<uint32_t>(l)) : 0u;
    p.mask = 0xFFFFFFFFu & RegisterPage::byte_mask(a.be);
    if (ok) {
      claim_clear_ |= 1ull << l;
      claim_set_ |= 1ull << l;
      ++claims_;
    }
    answer(src, p);
    return true;
  }
  answer(src, table_access(o, a));
  return true;
}

void IrqCtrlPage::unit_step() {
  const size_t n = static_cast<size_t>(num_cores());
  claim_clear_ = claim_set_ = complete_clear_ = 0;
  // the search of this cycle's registers (stage 1), TOP of the last stage 1 (stage 2)
  // (stage 2 compares the stage-1 winner of the last cycle with this cycle's threshold, so
  // that external in cycle n + 2 sees the registers of n and the threshold of n + 1)
  std::vector<uint32_t> s1(n);
  std::vector<bool> ext2(n);
  for (size_t t = 0; t < n; ++t) {
    const Search s = search(static_cast<int>(t));
    s1[t] = encode(s.valid, s.prio, s.line);
    const uint32_t w = stage1_[t];
    ext2[t] = ((w >> 31) != 0) && ((w >> 8) & 7u) > threshold(static_cast<int>(t));
  }
  // the response register frees in the cycle its response leaves (response() came first)
  for (int s = 0; s < num_srcs(); ++s) {
    if (s == rsp_src_ && !pend(s).valid) {
      rsp_busy_ = false;
      rsp_src_ = -1;
    }
  }
  if (!rsp_busy_ && !exec_q_.empty() && pend(exec_q_.front()).acc.cycle < cycle()) {
    const int src = exec_q_.front();
    exec_q_.pop_front();
    // writes of the table take effect now, after the search above read this cycle's values;
    // the claim reads them before its own write (one request per cycle)
    execute(src);
    rsp_busy_ = true;
    rsp_src_ = src;
  }
  // gateways at the end of the cycle
  const uint64_t set = lines_ & ~pending_ & ~claimed_;
  pending_ = (pending_ | set) & ~claim_clear_;
  claimed_ = (claimed_ | claim_set_) & ~complete_clear_;
  for (size_t t = 0; t < n; ++t) {
    top_[t] = stage1_[t];
    external_[t] = ext2[t];
    stage1_[t] = s1[t];
  }
}

}  // namespace dl_model
