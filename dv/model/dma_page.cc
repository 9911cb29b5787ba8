// DmaPage: see dma_page.h. Register map: DMA document, "Registers".
#include "dma_page.h"

#include <string>

namespace dl_model {

namespace {
constexpr uint32_t kRowBytes = 0x018;
constexpr uint32_t kRows = 0x01C;
constexpr uint32_t kChBase = 0x100;
constexpr uint32_t kChStep = 0x20;
constexpr uint32_t kCtrl = 0x0;
constexpr uint32_t kPush = 0x4;
constexpr uint32_t kCmd = 0x8;
constexpr uint32_t kStatus = 0xC;
constexpr uint32_t kDoneHead = 0x10;
constexpr uint32_t kCmdClearFlags = 0x4;
constexpr uint32_t kStatusReset = 0x00040000u;  // CREDITS = min(8 credits, 4 free entries)
constexpr uint32_t kStatusPushRefused = 0x10u;
constexpr uint32_t kStatusAborting = 0x4u;
constexpr uint32_t kCtrlIrqEnables = 0x300u;
constexpr uint32_t kDescDepth = 4;
constexpr uint32_t kDoneDepth = 8;
}  // namespace

DmaPage::DmaPage(const ClusterConfig& cfg)
    : RegisterPage("dma", false),
      cfg_(cfg),
      quiet_(cfg.dma_channels, true),
      push_refused_(cfg.dma_channels, false),
      irq_enabled_(cfg.dma_channels, false) {
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t beat_bytes = static_cast<uint32_t>(cfg.mst_data_bits / 8);
  const uint32_t info = static_cast<uint32_t>(cfg.dma_channels) |
                        (static_cast<uint32_t>(cfg.dma_word_ports) << 8) | (kDescDepth << 12) |
                        (kDoneDepth << 16) | (log2_of(beat_bytes) << 20);
  add(0x000, "INFO", Access::kRO, info, 0, 0x00FFFF0Fu);
  add(0x010, "SRC", Access::kRW, 0, all, all);
  add(0x014, "DST", Access::kRW, 0, all, all);
  add(kRowBytes, "ROW_BYTES", Access::kRW, 0, 0x00FFFFFFu, 0x00FFFFFFu);
  add(kRows, "ROWS", Access::kRW, 0, 0xFFFFu, 0xFFFFu);
  add(0x020, "SRC_STRIDE", Access::kRW, 0, all, all);
  add(0x024, "DST_STRIDE", Access::kRW, 0, all, all);
  for (int ch = 0; ch < cfg.dma_channels; ++ch) {
    const uint32_t off = kChBase + kChStep * static_cast<uint32_t>(ch);
    const std::string n = "[" + std::to_string(ch) + "]";
    add(off + kCtrl, "CH_CTRL" + n, Access::kRW, 0x1, 0x303u, 0x303u);
    add(off + kPush, "CH_PUSH" + n, Access::kWO, 0, 0, all);
    add(off + kCmd, "CH_CMD" + n, Access::kWO, 0, 0, all);
    add(off + kStatus, "CH_STATUS" + n, Access::kRO, kStatusReset, 0, all & ~kStatusAborting);
    add(off + kDoneHead, "CH_DONE_HEAD" + n, Access::kRO, 0, 0, all);
    add(off + 0x14, "CH_DONE_POP" + n, Access::kWO, 0, 0, all);
  }
}

void DmaPage::reset() {
  RegisterPage::reset();
  for (size_t ch = 0; ch < quiet_.size(); ++ch) {
    quiet_[ch] = true;
    push_refused_[ch] = false;
    irq_enabled_[ch] = false;
  }
}

int DmaPage::channel_of(uint32_t offset) const {
  const uint32_t off = offset & 0xFFCu;
  const uint32_t end = kChBase + kChStep * static_cast<uint32_t>(cfg_.dma_channels);
  if (off < kChBase || off >= end) return -1;
  return static_cast<int>((off - kChBase) / kChStep);
}

uint32_t DmaPage::staging(uint32_t offset) const {
  for (const Register& r : registers()) {
    if (r.offset == offset) return r.value;
  }
  return 0;
}

// A refused push answers err (DMA document, Registers: "a refused push queues nothing, answers
// err = 1"); the only refusal the host-level model can see is an empty staging descriptor.
bool DmaPage::write_refused(const Register& reg, uint32_t bits, uint32_t bytes) {
  const int ch = channel_of(reg.offset);
  if (ch < 0 || (reg.offset & 0x1Cu) != kPush || (bytes & 0xFFu) == 0) return false;
  return staging(kRowBytes) == 0 || staging(kRows) == 0;
}

void DmaPage::on_write(Register& reg, uint32_t bits, uint32_t bytes) {
  const int ch = channel_of(reg.offset);
  if (ch < 0) return;
  const size_t c = static_cast<size_t>(ch);
  if ((reg.offset & 0x1Cu) == kPush && (bytes & 0xFFu)) {
    if (staging(kRowBytes) == 0 || staging(kRows) == 0) {
      push_refused_[c] = true;
    } else {
      quiet_[c] = false;
    }
  }
  if ((reg.offset & 0x1Cu) == kCmd && (bytes & 0xFFu) && (bits & kCmdClearFlags)) {
    push_refused_[c] = false;
  }
  if ((reg.offset & 0x1Cu) == kCtrl) irq_enabled_[c] = (reg.value & kCtrlIrqEnables) != 0;
}

void DmaPage::predict(const Register& reg, RegPrediction& p) {
  const int ch = channel_of(reg.offset);
  if (ch < 0) return;
  const size_t c = static_cast<size_t>(ch);
  const uint32_t field = reg.offset & 0x1Cu;
  if (field == kStatus) {
    p.value = kStatusReset | (push_refused_[c] ? kStatusPushRefused : 0u);
    if (!quiet_[c]) p.mask = 0;
  } else if (field == kDoneHead) {
    p.value = 0;
    if (!quiet_[c]) p.mask = 0;
  }
}

bool DmaPage::irq_known() const {
  for (size_t c = 0; c < quiet_.size(); ++c) {
    if (!quiet_[c] && irq_enabled_[c]) return false;
  }
  return true;
}

}  // namespace dl_model
