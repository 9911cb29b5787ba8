// RecoveryPage: the rapid recovery unit's register target (page 0x2) of the rapid recovery
// document, "Registers": ID, CONFIG, POLICY, IRQ_ENABLE, GROUP_STATE[g], GROUP_CAUSE[g],
// CORR_COUNT[g], UNCORR_COUNT[g] (any write clears), RESYNC (write-only), STATUS (write 1
// clears). The host-level model sees no core outputs: it expects no recovery sequence (the
// register tests run no lockstep fault), so every group slot reads idle with zero counts, until
// set_faults_unknown() (the test bench saw a fault output) or a RESYNC write hits an active
// triple (a sequence runs on its own): from then on GROUP_STATE, GROUP_CAUSE, the counts and the
// STATUS bits of that group slot are not compared, nor the unit's interrupt. As that document
// says, offsets without a register (and those of absent group slots) answer err and writes to
// read-only registers are ignored.
#ifndef DL_MODEL_RECOVERY_PAGE_H
#define DL_MODEL_RECOVERY_PAGE_H

#include <cstdint>

#include "cluster_config.h"
#include "hmr_groups.h"
#include "register_page.h"

namespace dl_model {

class RecoveryPage : public RegisterPage {
 public:
  // groups: the redundancy unit's mode state (an active triple takes RESYNC).
  RecoveryPage(const ClusterConfig& cfg, const HmrGroups* groups);

  void reset() override;
  bool irq_level() const override;
  // Whether the unit's host interrupt level is known.
  bool irq_known() const { return unknown_ == 0; }
  void set_faults_unknown() { unknown_ = (1u << cfg_.group_slots()) - 1u; }

 protected:
  void predict(const Register& reg, RegPrediction& p) override;
  void on_write(Register& reg, uint32_t bits, uint32_t bytes) override;

 private:
  ClusterConfig cfg_;
  const HmrGroups* groups_;
  uint32_t unknown_ = 0;  // bit g: group slot g ran a sequence the model does not follow
};

}  // namespace dl_model

#endif
