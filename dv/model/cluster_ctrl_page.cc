// ClusterCtrlPage: see cluster_ctrl_page.h. Register map: registers document, "Cluster control
// (page 0x0)".
#include "cluster_ctrl_page.h"

namespace dl_model {

namespace {

uint32_t low_bits(int n) { return n >= 32 ? 0xFFFFFFFFu : ((1u << n) - 1u); }

}  // namespace

ClusterCtrlPage::ClusterCtrlPage(const ClusterConfig& cfg)
    : RegisterPage("cluster control", false), cfg_(cfg) {
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t config0 = static_cast<uint32_t>(cfg.num_cores) |
                           (static_cast<uint32_t>(cfg.l1_mshrs) << 4) |
                           (static_cast<uint32_t>(cfg.l1_ways) << 8) |
                           (static_cast<uint32_t>(cfg.num_banks) << 12) |
                           (static_cast<uint32_t>(cfg.dma_channels) << 20) |
                           (static_cast<uint32_t>(cfg.num_queues) << 24) |
                           (static_cast<uint32_t>(cfg.num_classes) << 28);
  const uint32_t config1 = static_cast<uint32_t>(cfg.mst_data_bits / 8) |
                           (log2_of(cfg.l1_bytes) << 8) | (log2_of(cfg.l0_bytes) << 16) |
                           (log2_of(cfg.bank_words) << 24);
  const uint32_t cores = low_bits(cfg.num_cores);
  const uint32_t classes = low_bits(2 * cfg.num_cores);
  add(0x000, "ID", Access::kRO, 0x444C4343u, 0, all);
  add(0x004, "VERSION", Access::kRO, 0x00010000u, 0, all);
  add(0x008, "CONFIG0", Access::kRO, config0, 0, all);
  add(0x00C, "CONFIG1", Access::kRO, config1, 0, all);
  add(kFetchEn, "FETCH_EN", Access::kRW, 0, cores, cores);
  add(kL1Inval, "L1_INVAL", Access::kWO, 0, 0x1, all);
  add(0x018, "FABRIC_UPPER", Access::kRW, 0, 0x1FF, 0x1FF);
  add(0x01C, "ARB_CTRL", Access::kRW, 0x00004004u, 0xFFFF, 0xFFFF);
  add(0x020, "CLASS_WEIGHT", Access::kRW, 0x01010101u, all, all);
  add(0x024, "CORE_CLASS", Access::kRW, 0x55555555u & classes, classes, classes);
  add(kAxqosMap, "AXQOS_MAP", Access::kRW, 0x55555555u, all, all);
  // One bit per host interrupt source; every bit is compared, the bits above the sources
  // read 0 and no write sets them.
  const uint32_t irq = low_bits(cfg.irq_sources);
  add(kIrqStatus, "IRQ_STATUS", Access::kRW1C, 0, irq, all);
  add(kIrqEnable, "IRQ_ENABLE", Access::kRW, 0, irq, all);
  add(kIrqSet, "IRQ_SET", Access::kW1S, 0, irq, all);
  for (int i = 0; i < cfg.num_cores; ++i) {
    add(kBootAddr + 4u * static_cast<uint32_t>(i), "BOOT_ADDR[" + std::to_string(i) + "]",
        Access::kRW, 0x80000000u, all, all);
  }
}

void ClusterCtrlPage::reset() {
  RegisterPage::reset();
  unknown_sources_ = 0;
}

void ClusterCtrlPage::predict(const Register& reg, RegPrediction& p) {
  if (reg.offset == kIrqStatus) p.mask &= ~unknown_sources_;
}

bool ClusterCtrlPage::irq_level_known() const {
  for (const Register& r : registers()) {
    if (r.offset == kIrqEnable) return (r.value & unknown_sources_) == 0;
  }
  return true;
}

void ClusterCtrlPage::set_sources(uint32_t level) {
  Register* r = find(kIrqStatus);
  r->value |= level & r->writable;
}

void ClusterCtrlPage::on_write(Register& reg, uint32_t bits, uint32_t bytes) {
  if (reg.offset == kIrqSet) {
    find(kIrqStatus)->value |= bits & find(kIrqSet)->writable;
  } else if (reg.offset == kL1Inval && (bits & 1u)) {
    ++l1_invalidates_;
  }
}

bool ClusterCtrlPage::irq_level() const {
  uint32_t status = 0;
  uint32_t enable = 0;
  for (const Register& r : registers()) {
    if (r.offset == kIrqStatus) status = r.value;
    if (r.offset == kIrqEnable) enable = r.value;
  }
  return (status & enable) != 0;
}

uint32_t ClusterCtrlPage::fetch_enable() const {
  for (const Register& r : registers()) {
    if (r.offset == kFetchEn) return r.value;
  }
  return 0;
}

int ClusterCtrlPage::lane_class(int qos) {
  const uint32_t map = find(kAxqosMap)->value;
  const int cls = static_cast<int>((map >> (2 * (qos & 0xF))) & 0x3u);
  return cls >= cfg_.num_classes ? cfg_.num_classes - 1 : cls;
}

}  // namespace dl_model
