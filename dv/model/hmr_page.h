// HmrPage: the redundancy unit's register target (page 0x1) of the redundancy document: ID,
// CONFIG, GROUP_STATUS, PAIR_MODE[k], TRIPLE_MODE[k], the fault log (FAULT_STATUS, FAULT_HEAD,
// FAULT_STAMP, FAULT_POP), FAULT_OUT, FAULT_CODE, IRQ_ENABLE, SPLIT_STATUS and SP[i] (not
// compared once a core has started: the cores' split-lock software drives them). Mode writes go
// through HmrGroups (the mode-request cases for a requester that is not a core: overlap and
// started-group rejection of an enable, the split or split-lock exit of a disable, HELD kept
// by accepted requests); a rejected request logs FaultModeReject. Lockstep mismatches are not
// predicted (the host-level model sees no core outputs): until set_faults_unknown() (the test
// bench saw a fault output set) the model expects none, so HELD, OUTVOTED, FAULT_OUT and
// FAULT_CODE read 0; afterwards the fault-dependent fields and the unit's interrupt are not
// compared, and once a split's outcome depends on an unknown HELD (HmrGroups) the mode
// registers and GROUP_STATUS are not compared either. As that
// document says, offsets without a register answer err and writes to read-only registers are
// ignored.
// FAULT_STAMP is not compared.
#ifndef DL_MODEL_HMR_PAGE_H
#define DL_MODEL_HMR_PAGE_H

#include <cstdint>
#include <string>

#include "cluster_config.h"
#include "fault_log.h"
#include "hmr_groups.h"
#include "register_page.h"

namespace dl_model {

class HmrPage : public RegisterPage {
 public:
  explicit HmrPage(const ClusterConfig& cfg);

  void reset() override;
  bool irq_level() const override;
  void set_faults_unknown() {
    faults_unknown_ = true;
    groups_.set_held_unknown();
  }
  // Cluster control's FETCH_EN bits after a register write (the started cores).
  void update_started(uint32_t fetch_en) { groups_.update_started(fetch_en); }
  bool faults_unknown() const { return faults_unknown_; }
  const HmrGroups& groups() const { return groups_; }
  const FaultLog& log() const { return log_; }

 protected:
  void predict(const Register& reg, RegPrediction& p) override;
  void on_write(Register& reg, uint32_t bits, uint32_t bytes) override;

 private:
  uint32_t irq_enable() const;

  ClusterConfig cfg_;
  HmrGroups groups_;
  FaultLog log_;
  uint32_t fault_out_ = 0;  // never set by the host-level model (no mismatch is expected)
  bool faults_unknown_ = false;
};

}  // namespace dl_model

#endif
