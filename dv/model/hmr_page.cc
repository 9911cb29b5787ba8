// HmrPage: see hmr_page.h. Register map: redundancy document, "Registers (page PageHmr)".
#include "hmr_page.h"

namespace dl_model {

namespace {
constexpr uint32_t kGroupStatus = 0x008;
constexpr uint32_t kPairMode = 0x010;
constexpr uint32_t kTripleMode = 0x020;
constexpr uint32_t kFaultStatus = 0x040;
constexpr uint32_t kFaultHead = 0x044;
constexpr uint32_t kFaultStamp = 0x048;
constexpr uint32_t kFaultPop = 0x04C;
constexpr uint32_t kFaultOut = 0x050;
constexpr uint32_t kFaultCode = 0x054;
constexpr uint32_t kIrqEnable = 0x058;
constexpr uint32_t kSplitStatus = 0x060;
constexpr uint32_t kSp0 = 0x080;
constexpr uint32_t kPairBits = 0x00010101u;    // EN, REJECTED, HELD
constexpr uint32_t kTripleBits = 0x01070101u;  // EN, REJECTED, OUTVOTED, HELD
constexpr uint32_t kHeadBits = 0x8107070Fu;    // code, core, group slot, MULTI, VALID
constexpr uint32_t kHeadValid = 0x80000000u;

uint32_t low_bits(int n) { return n >= 32 ? 0xFFFFFFFFu : ((1u << n) - 1u); }
}  // namespace

HmrPage::HmrPage(const ClusterConfig& cfg)
    : RegisterPage("redundancy unit", false),
      cfg_(cfg),
      groups_(cfg),
      log_(cfg.group_slots() + 1, cfg.fault_log_depth) {
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t config = static_cast<uint32_t>(cfg.num_cores) |
                          (static_cast<uint32_t>(cfg.pairs()) << 4) |
                          (static_cast<uint32_t>(cfg.triples()) << 8) |
                          (static_cast<uint32_t>(cfg.fault_log_depth) << 16);
  add(0x000, "ID", Access::kRO, 0x444C484Du, 0, all);
  add(0x004, "CONFIG", Access::kRO, config, 0, 0x001F0FFFu);
  add(kGroupStatus, "GROUP_STATUS", Access::kRO, 0, 0, 0x00FFFFFFu);
  for (int k = 0; k < cfg.pairs(); ++k) {
    add(kPairMode + 4u * static_cast<uint32_t>(k), "PAIR_MODE[" + std::to_string(k) + "]",
        Access::kRW, 0, 0, kPairBits);
  }
  for (int k = 0; k < cfg.triples(); ++k) {
    add(kTripleMode + 4u * static_cast<uint32_t>(k), "TRIPLE_MODE[" + std::to_string(k) + "]",
        Access::kRW, 0, 0, kTripleBits);
  }
  add(kFaultStatus, "FAULT_STATUS", Access::kRW1C, 0, 0, 0x00001F03u);
  add(kFaultHead, "FAULT_HEAD", Access::kRO, 0, 0, kHeadBits);
  add(kFaultStamp, "FAULT_STAMP", Access::kRO, 0, 0, 0);
  add(kFaultPop, "FAULT_POP", Access::kWO, 0, 0, all);
  add(kFaultOut, "FAULT_OUT", Access::kRW1C, 0, 0, low_bits(cfg.group_slots()));
  add(kFaultCode, "FAULT_CODE", Access::kRO, 0, 0, low_bits(4 * cfg.group_slots()));
  add(kIrqEnable, "IRQ_ENABLE", Access::kRW, 0, 0x3, 0x3);
  add(kSplitStatus, "SPLIT_STATUS", Access::kRO, 0, 0, 0x00FFFFFFu);
  for (int i = 0; i < cfg.num_cores; ++i) {
    add(kSp0 + 4u * static_cast<uint32_t>(i), "SP[" + std::to_string(i) + "]", Access::kRW, 0,
        all, all);
  }
}

void HmrPage::reset() {
  RegisterPage::reset();
  groups_.reset();
  log_.reset();
  fault_out_ = 0;
  faults_unknown_ = false;
}

void HmrPage::on_write(Register& reg, uint32_t bits, uint32_t bytes) {
  const uint32_t off = reg.offset;
  const bool byte0 = (bytes & 0xFFu) != 0;
  if (off >= kPairMode && off < kPairMode + 4u * static_cast<uint32_t>(cfg_.pairs()) && byte0) {
    const int k = static_cast<int>((off - kPairMode) / 4u);
    if (!groups_.request(HmrGroups::Kind::kPair, k, bits & 1u)) {
      FaultLog::Entry e;
      e.code = cfg_.fault_mode_reject;
      e.core = static_cast<uint32_t>(k);
      e.slot = static_cast<uint32_t>(k);
      log_.event(cfg_.group_slots(), e);
    }
  } else if (off >= kTripleMode &&
             off < kTripleMode + 4u * static_cast<uint32_t>(cfg_.triples()) && byte0) {
    const int k = static_cast<int>((off - kTripleMode) / 4u);
    if (!groups_.request(HmrGroups::Kind::kTriple, k, bits & 1u)) {
      FaultLog::Entry e;
      e.code = cfg_.fault_mode_reject;
      e.core = static_cast<uint32_t>(k);
      e.slot = static_cast<uint32_t>(k);
      log_.event(cfg_.group_slots(), e);
    }
  } else if (off == kFaultStatus && (bits & 0x2u)) {
    log_.clear_overflow();
  } else if (off == kFaultPop && (bits & 1u)) {
    log_.pop();
  } else if (off == kFaultOut) {
    fault_out_ &= ~bits;
  }
}

void HmrPage::predict(const Register& reg, RegPrediction& p) {
  const uint32_t off = reg.offset;
  if (off == kGroupStatus) {
    p.value = groups_.grouped() | (groups_.helpers() << 8) | (groups_.held() << 16);
  } else if (off >= kPairMode && off < kPairMode + 4u * static_cast<uint32_t>(cfg_.pairs())) {
    const HmrGroups::Group& g = groups_.group(HmrGroups::Kind::kPair, (off - kPairMode) / 4u);
    p.value = (g.enabled ? 1u : 0u) | (g.rejected ? 0x100u : 0u) | (g.held ? 0x10000u : 0u);
  } else if (off >= kTripleMode &&
             off < kTripleMode + 4u * static_cast<uint32_t>(cfg_.triples())) {
    const HmrGroups::Group& g =
        groups_.group(HmrGroups::Kind::kTriple, (off - kTripleMode) / 4u);
    p.value = (g.enabled ? 1u : 0u) | (g.rejected ? 0x100u : 0u) | (g.outvoted << 16) |
              (g.held ? 0x1000000u : 0u);
  } else if (off == kFaultStatus) {
    p.value = (log_.empty() ? 0u : 1u) | (log_.overflow() ? 2u : 0u) |
              (static_cast<uint32_t>(log_.count()) << 8);
  } else if (off == kFaultHead) {
    if (log_.empty()) {
      p.value = 0;
      p.mask = kHeadValid;
    } else {
      const FaultLog::Entry& e = log_.head();
      p.value = (e.code & 0xFu) | ((e.core & 0x7u) << 8) | ((e.slot & 0x7u) << 16) |
                (e.multi ? 0x1000000u : 0u) | kHeadValid;
    }
  } else if (off == kFaultOut) {
    p.value = fault_out_;
  }
  if (!groups_.modes_known() &&
      (off == kGroupStatus || (off >= kPairMode && off < kTripleMode + 0x10u))) {
    p.mask = 0;
  }
  // the split-lock state and the SP registers follow the cores' software once a core started
  if ((off == kSplitStatus || (off >= kSp0 && off < kSp0 + 4u * static_cast<uint32_t>(
                                                          cfg_.num_cores))) &&
      groups_.started() != 0) {
    p.mask = 0;
  }
  if (!faults_unknown_) return;
  // lockstep faults happened: the log, the fault outputs and the held and outvoted state
  if (off == kFaultStatus || off == kFaultHead || off == kFaultOut || off == kFaultCode) {
    p.mask = 0;
  } else if (off == kGroupStatus) {
    p.mask &= 0x0000FFFFu;
  } else if (off >= kPairMode && off < kTripleMode + 0x10u) {
    p.mask &= 0x0000FFFFu;
  }
}

uint32_t HmrPage::irq_enable() const {
  for (const Register& r : registers()) {
    if (r.offset == kIrqEnable) return r.value;
  }
  return 0;
}

bool HmrPage::irq_level() const {
  const uint32_t en = irq_enable();
  return ((fault_out_ != 0) && (en & 1u)) || (!log_.empty() && (en & 2u));
}

}  // namespace dl_model
