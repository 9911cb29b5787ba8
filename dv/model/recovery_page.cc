// RecoveryPage: see recovery_page.h. Register map: rapid recovery document, "Registers (page
// PageRecovery)".
#include "recovery_page.h"

#include <string>

namespace dl_model {

namespace {
constexpr uint32_t kPolicy = 0x008;
constexpr uint32_t kIrqEnable = 0x00C;
constexpr uint32_t kGroupState = 0x010;
constexpr uint32_t kGroupCause = 0x020;
constexpr uint32_t kCorrCount = 0x030;
constexpr uint32_t kUncorrCount = 0x040;
constexpr uint32_t kResync = 0x050;
constexpr uint32_t kStatus = 0x054;
constexpr uint32_t kReplayEntries = 4;
constexpr uint32_t kBackupWords = 82;
constexpr uint32_t kCheckLanes = 16;
constexpr uint32_t kCheckBeats = 6;

bool in_array(uint32_t off, uint32_t base, int n) {
  return off >= base && off < base + 4u * static_cast<uint32_t>(n);
}
}  // namespace

RecoveryPage::RecoveryPage(const ClusterConfig& cfg, const HmrGroups* groups)
    : RegisterPage("rapid recovery unit", false), cfg_(cfg), groups_(groups) {
  const uint32_t slots = static_cast<uint32_t>(cfg.group_slots());
  const uint32_t config = slots | (kReplayEntries << 4) | (kBackupWords << 8) |
                          (kCheckLanes << 16) | (kCheckBeats << 24);
  add(0x000, "ID", Access::kRO, 0x444C5252u, 0, 0xFFFFFFFFu);
  add(0x004, "CONFIG", Access::kRO, config, 0, 0x0F1FFFFFu);
  add(kPolicy, "POLICY", Access::kRW, 0, 0x1, 0x1);
  add(kIrqEnable, "IRQ_ENABLE", Access::kRW, 0, 0x3, 0x3);
  for (int g = 0; g < cfg.group_slots(); ++g) {
    const uint32_t o = 4u * static_cast<uint32_t>(g);
    const std::string i = "[" + std::to_string(g) + "]";
    add(kGroupState + o, "GROUP_STATE" + i, Access::kRO, 0, 0, 0x00013717u);
    add(kGroupCause + o, "GROUP_CAUSE" + i, Access::kRO, 0, 0, 0xFFFF001Fu);
    add(kCorrCount + o, "CORR_COUNT" + i, Access::kRW, 0, 0, 0x0000FFFFu);
    add(kUncorrCount + o, "UNCORR_COUNT" + i, Access::kRW, 0, 0, 0x0000FFFFu);
  }
  add(kResync, "RESYNC", Access::kWO, 0, 0, 0);
  const uint32_t status_bits = ((1u << slots) - 1u) | (((1u << slots) - 1u) << 8);
  add(kStatus, "STATUS", Access::kRW1C, 0, status_bits, status_bits);
}

void RecoveryPage::reset() {
  RegisterPage::reset();
  unknown_ = 0;
}

void RecoveryPage::on_write(Register& reg, uint32_t bits, uint32_t bytes) {
  (void)bytes;
  const uint32_t off = reg.offset;
  if (in_array(off, kCorrCount, cfg_.group_slots()) ||
      in_array(off, kUncorrCount, cfg_.group_slots())) {
    reg.value = 0;  // any write clears the count
  } else if (off == kResync) {
    // a RESYNC bit of an active triple starts a sequence (ignored unless active and idle)
    for (int g = 0; g < cfg_.triples(); ++g) {
      if (((bits >> g) & 1u) && groups_ != nullptr &&
          groups_->group(HmrGroups::Kind::kTriple, g).enabled) {
        unknown_ |= 1u << g;
      }
    }
  }
}

void RecoveryPage::predict(const Register& reg, RegPrediction& p) {
  const uint32_t off = reg.offset;
  for (int g = 0; g < cfg_.group_slots(); ++g) {
    if (!((unknown_ >> g) & 1u)) continue;
    const uint32_t o = 4u * static_cast<uint32_t>(g);
    if (off == kGroupState + o || off == kGroupCause + o || off == kCorrCount + o ||
        off == kUncorrCount + o) {
      p.mask = 0;
    } else if (off == kStatus) {
      p.mask &= ~((1u << g) | (1u << (8 + g)));
    }
  }
}

bool RecoveryPage::irq_level() const {
  uint32_t en = 0;
  uint32_t status = 0;
  for (const Register& r : registers()) {
    if (r.offset == kIrqEnable) en = r.value;
    if (r.offset == kStatus) status = r.value;
  }
  const uint32_t slots = (1u << cfg_.group_slots()) - 1u;
  return ((en & 1u) && ((status >> 8) & slots)) || ((en & 2u) && (status & slots));
}

}  // namespace dl_model
