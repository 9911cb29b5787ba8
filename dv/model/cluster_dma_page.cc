// DmaPage: see cluster_dma_page.h. Register map: DMA document, "Registers (page PageDma, 0x1020_6000)".
#include "cluster_dma_page.h"

namespace dl_model {

namespace {
constexpr uint32_t kInfo = 0x000;
constexpr uint32_t kRowBytes = 0x018;
constexpr uint32_t kRows = 0x01C;
constexpr uint32_t kChBase = 0x100;
constexpr uint32_t kChStride = 0x20;
constexpr uint32_t kCtrl = 0x00;
constexpr uint32_t kPush = 0x04;
constexpr uint32_t kCmd = 0x08;
constexpr uint32_t kStatus = 0x0C;
constexpr uint32_t kDoneHead = 0x10;
constexpr uint32_t kDonePop = 0x14;
constexpr uint32_t kCmdClearFlags = 0x4;
constexpr uint32_t kStatusRefused = 0x10;
constexpr uint32_t kDescDepth = 4;
constexpr uint32_t kDoneDepth = 8;
// CH_STATUS of an idle channel with empty FIFOs: CREDITS = min(8 credits, 4 free entries).
constexpr uint32_t kStatusIdle = kDescDepth << 16;
}  // namespace

DmaPage::DmaPage(const ClusterConfig& cfg)
    : RegisterPage("DMA", false),
      cfg_(cfg),
      refused_(cfg.dma_channels, false),
      unknown_(cfg.dma_channels, false) {
  const uint32_t all = 0xFFFFFFFFu;
  uint32_t beat_log2 = 0;
  while ((8u << beat_log2) < static_cast<uint32_t>(cfg.mst_data_bits)) ++beat_log2;
  // [7:4], the bursts in flight per channel, is not among the model's configuration fields.
  const uint32_t info = static_cast<uint32_t>(cfg.dma_channels) |
                        (static_cast<uint32_t>(cfg.dma_word_ports) << 8) | (kDescDepth << 12) |
                        (kDoneDepth << 16) | (beat_log2 << 20);
  add(kInfo, "INFO", Access::kRO, info, 0, all & ~0xF0u);
  add(0x010, "SRC", Access::kRW, 0, all, all);
  add(0x014, "DST", Access::kRW, 0, all, all);
  add(kRowBytes, "ROW_BYTES", Access::kRW, 0, 0x00FFFFFFu, all);
  add(kRows, "ROWS", Access::kRW, 0, 0x0000FFFFu, all);
  add(0x020, "SRC_STRIDE", Access::kRW, 0, all, all);
  add(0x024, "DST_STRIDE", Access::kRW, 0, all, all);
  for (int ch = 0; ch < cfg.dma_channels; ++ch) {
    const uint32_t base = kChBase + kChStride * static_cast<uint32_t>(ch);
    const std::string n = "[" + std::to_string(ch) + "]";
    add(base + kCtrl, "CH_CTRL" + n, Access::kRW, 0x1u, 0x303u, all);
    add(base + kPush, "CH_PUSH" + n, Access::kWO, 0, 0, all);
    add(base + kCmd, "CH_CMD" + n, Access::kWO, 0, 0, all);
    add(base + kStatus, "CH_STATUS" + n, Access::kRO, kStatusIdle, 0, all);
    add(base + kDoneHead, "CH_DONE_HEAD" + n, Access::kRO, 0, 0, all);
    add(base + kDonePop, "CH_DONE_POP" + n, Access::kWO, 0, 0, all);
  }
}

void DmaPage::reset() {
  RegisterPage::reset();
  for (int ch = 0; ch < cfg_.dma_channels; ++ch) {
    refused_[ch] = false;
    unknown_[ch] = false;
  }
}

int DmaPage::channel_of(uint32_t offset) const {
  const uint32_t off = offset & 0xFFCu;
  if (off < kChBase) return -1;
  const uint32_t ch = (off - kChBase) / kChStride;
  return ch < static_cast<uint32_t>(cfg_.dma_channels) ? static_cast<int>(ch) : -1;
}

uint32_t DmaPage::staging(uint32_t offset) const {
  for (const Register& r : registers()) {
    if (r.offset == offset) return r.value;
  }
  return 0;
}

bool DmaPage::push_refused() const {
  return staging(kRowBytes) == 0 || staging(kRows) == 0;
}

bool DmaPage::write_refused(const Register& reg, uint32_t bits, uint32_t bytes) {
  const int ch = channel_of(reg.offset);
  if (ch < 0 || (reg.offset & (kChStride - 1)) != kPush || (bytes & 0xFFu) == 0) return false;
  return push_refused();
}

void DmaPage::on_write(Register& reg, uint32_t bits, uint32_t bytes) {
  const int ch = channel_of(reg.offset);
  if (ch < 0 || (bytes & 0xFFu) == 0) return;
  const uint32_t in_block = reg.offset & (kChStride - 1);
  if (in_block == kPush) {
    if (push_refused()) {
      refused_[ch] = true;
    } else {
      unknown_[ch] = true;
    }
  } else if (in_block == kCmd && (bits & kCmdClearFlags)) {
    refused_[ch] = false;
  }
}

void DmaPage::predict(const Register& reg, RegPrediction& p) {
  const int ch = channel_of(reg.offset);
  if (ch < 0) return;
  const uint32_t in_block = reg.offset & (kChStride - 1);
  if (in_block != kStatus && in_block != kDoneHead) return;
  if (unknown_[ch]) {
    p.mask = 0;
    return;
  }
  if (in_block == kStatus) p.value = kStatusIdle | (refused_[ch] ? kStatusRefused : 0u);
}

}  // namespace dl_model
