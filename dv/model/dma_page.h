// DmaPage: the DMA engine's register target (page 0x6, DMA document, Registers) as the host
// sees it through the slave port, for the cluster model: INFO, the staging registers of the
// slave-port requester (the host's own), and per channel CH_CTRL, CH_PUSH, CH_CMD, CH_STATUS,
// CH_DONE_HEAD and CH_DONE_POP. The host-level model does not run descriptors: a push is
// refused (err) when the staging ROW_BYTES or ROWS is 0, and is otherwise predicted accepted,
// so a test that pushes checks CH_STATUS.CREDITS and ABORTING first. A channel is *quiet*
// until a push to it is accepted: CH_STATUS is then known (reset value and the sticky
// PUSH_REFUSED; ABORTING, set for a few cycles by an abort, is not compared) and CH_DONE_HEAD
// reads 0; afterwards both are not compared (the DMA model of the test checks them), and the
// channel's host interrupt source level is unknown while one of its enables is set. INFO's
// bursts-in-flight field is not compared: the cluster model's configuration does not carry
// it (the unit bench checks it).
#ifndef DL_MODEL_DMA_PAGE_H
#define DL_MODEL_DMA_PAGE_H

#include <cstdint>
#include <vector>

#include "cluster_config.h"
#include "register_page.h"

namespace dl_model {

class DmaPage : public RegisterPage {
 public:
  explicit DmaPage(const ClusterConfig& cfg);

  void reset() override;
  // The DMA's host interrupt source (DMA document, Host interrupt): known and 0 while every
  // channel is quiet or has both enables off.
  bool irq_known() const;

 protected:
  void predict(const Register& reg, RegPrediction& p) override;
  void on_write(Register& reg, uint32_t bits, uint32_t bytes) override;
  bool write_refused(const Register& reg, uint32_t bits, uint32_t bytes) override;

 private:
  int channel_of(uint32_t offset) const;  // channel of a channel-block offset, -1 others
  uint32_t staging(uint32_t offset) const;

  ClusterConfig cfg_;
  std::vector<bool> quiet_;
  std::vector<bool> push_refused_;
  std::vector<bool> irq_enabled_;  // CH_CTRL.IRQ_DONE_EN or IRQ_ERR_EN
};

}  // namespace dl_model

#endif
