// ClusterCtrlPage: the cluster-control register target (page 0x0) of the registers document:
// identification and configuration, fetch enable and boot addresses, QoS settings, the L1
// invalidate pulse and the host interrupt status, enable and set registers. The host interrupt
// sources are the five of the registers document (IRQ_STATUS bits 0 .. 4: redundancy unit,
// recovery unit, work queues, DMA, event unit; the cluster top-level document connects them);
// the other bits of IRQ_STATUS, IRQ_ENABLE and IRQ_SET hold nothing and read 0.
// set_sources() applies the sources' levels to the sticky IRQ_STATUS.
#ifndef DL_MODEL_CLUSTER_CTRL_PAGE_H
#define DL_MODEL_CLUSTER_CTRL_PAGE_H

#include <cstdint>
#include <string>

#include "cluster_config.h"
#include "register_page.h"

namespace dl_model {

class ClusterCtrlPage : public RegisterPage {
 public:
  static constexpr uint32_t kFetchEn = 0x010;
  static constexpr uint32_t kL1Inval = 0x014;
  static constexpr uint32_t kAxqosMap = 0x028;
  static constexpr uint32_t kIrqStatus = 0x030;
  static constexpr uint32_t kIrqEnable = 0x034;
  static constexpr uint32_t kIrqSet = 0x038;
  static constexpr uint32_t kBootAddr = 0x040;

  explicit ClusterCtrlPage(const ClusterConfig& cfg);

  void reset() override;
  bool irq_level() const override;
  // Levels of the host interrupt sources (bit i: source i): sticky into IRQ_STATUS.
  void set_sources(uint32_t level);
  // Sources whose level the model cannot know (their status bits are not compared).
  void set_unknown_sources(uint32_t mask) { unknown_sources_ |= mask; }
  bool irq_level_known() const;
  uint32_t fetch_enable() const;
  // Class of a slave-lane access with AxQOS qos (AXQOS_MAP), limited to the classes present.
  int lane_class(int qos);
  uint32_t l1_invalidates() const { return l1_invalidates_; }

 protected:
  void on_write(Register& reg, uint32_t bits, uint32_t bytes) override;
  void predict(const Register& reg, RegPrediction& p) override;

 private:
  ClusterConfig cfg_;
  uint32_t unknown_sources_ = 0;
  uint32_t l1_invalidates_ = 0;
};

}  // namespace dl_model

#endif
