// DmaPage: the DMA unit's register page (page 0x6) as the DMA document's Registers section gives
// it, for the host's view of the cluster: INFO, the staging registers (the host's own set; the
// model sees only the host's accesses), and per channel CH_CTRL, CH_PUSH, CH_CMD, CH_STATUS,
// CH_DONE_HEAD and CH_DONE_POP. The model does not transfer data: a push is predicted refused
// (err, PUSH_REFUSED set) when the staging ROW_BYTES or ROWS is 0; once a push may have been
// accepted, that channel's status and completion entries are no longer compared.
#ifndef DL_MODEL_CLUSTER_DMA_PAGE_H
#define DL_MODEL_CLUSTER_DMA_PAGE_H

#include <cstdint>
#include <vector>

#include "cluster_config.h"
#include "register_page.h"

namespace dl_model {

class DmaPage : public RegisterPage {
 public:
  explicit DmaPage(const ClusterConfig& cfg);

  void reset() override;

 protected:
  void predict(const Register& reg, RegPrediction& p) override;
  void on_write(Register& reg, uint32_t bits, uint32_t bytes) override;
  bool write_refused(const Register& reg, uint32_t bits, uint32_t bytes) override;

 private:
  // channel of a channel-block offset and the offset inside the block; -1 for other offsets
  int channel_of(uint32_t offset) const;
  uint32_t staging(uint32_t offset) const;
  bool push_refused() const;

  ClusterConfig cfg_;
  std::vector<bool> refused_;  // sticky PUSH_REFUSED per channel
  std::vector<bool> unknown_;  // a push may have been accepted: status not compared
};

}  // namespace dl_model

#endif
