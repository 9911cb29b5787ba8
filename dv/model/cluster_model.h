// ClusterModel: transaction-level model of the cluster as the host sees it through the AXI4
// slave port (fabric slave document): the burst decode (holes DECERR, FIXED, WRAP and
// over-wide bursts SLVERR), beats split into two 32-bit lanes, scratchpad lanes on the
// scratchpad image and register lanes on the register target of their page (cluster control,
// redundancy unit, fabric, scratchpad counters; pages without a target are holes). It predicts
// every response code and every read byte it can know, and the host interrupt level (cluster
// control's output; source 0 of its IRQ_STATUS is the redundancy unit's interrupt). Core
// stores enter the image from Spike's traces (the test bench calls spm_write()); while cores
// run, the bytes they store are forgotten by the test bench, and the counters become bounds.
// Use per burst: begin(); for a write write_beat() for every beat, then write_resp(); for a
// read read_beat() for every beat, then lane() and observe() per lane.
#ifndef DL_MODEL_CLUSTER_MODEL_H
#define DL_MODEL_CLUSTER_MODEL_H

#include <cstdint>
#include <deque>
#include <memory>
#include <string>

#include "cluster_config.h"
#include "cluster_ctrl_page.h"
#include "dma_page.h"
#include "fabric_page.h"
#include "hmr_page.h"
#include "recovery_page.h"
#include "reg_prediction.h"
#include "register_page.h"
#include "spm_counter_page.h"
#include "spm_image.h"
#include "unit_page.h"

namespace dl_model {

class ClusterModel {
 public:
  static constexpr int kOkay = 0;
  static constexpr int kSlvErr = 2;
  static constexpr int kDecErr = 3;
  static constexpr int kNumPages = 16;

  explicit ClusterModel(const ClusterConfig& cfg);

  // Cluster reset: every register target to its reset state; the scratchpad keeps its bytes.
  void reset();

  // One slave-port burst (AxADDR, AxLEN, AxSIZE, AxBURST, AxQOS); returns the burst's error
  // (kOkay when the burst performs accesses).
  int begin(bool is_write, uint64_t addr, int len, int size, int burst, int qos);
  void write_beat(int beat, uint64_t data, uint32_t strb);
  int write_resp() const { return write_resp_; }
  int read_beat(int beat);  // the beat's response; its lanes in lane()
  const RegPrediction& lane(int lane) const { return lane_[lane]; }
  // The value that lane of the last read beat returned; non-empty: an error message.
  std::string observe(int lane, uint32_t value);

  bool irq_host() const;
  bool irq_host_known() const { return ctrl_->irq_level_known(); }
  // A lockstep fault happened (a fault output was seen set): the fault state is not predicted.
  void set_faults_unknown();
  bool cores_started() const { return cores_started_; }
  // Helper cores of the groups formed now (0 without the redundancy unit's page).
  uint32_t helpers() const { return pages_[0x1] != nullptr ? hmr_->groups().helpers() : 0u; }
  void set_overlap();  // host bursts overlapped in time: scratchpad counters become bounds

  SpmImage& image() { return image_; }
  RegisterPage* page(int p) { return pages_[p]; }
  // The units modelled at their register port (event unit, interrupt controller, work
  // queues), null where the page has no target.
  UnitPage* unit_page(int p) { return (p >= 0 && p < kNumPages) ? units_[p] : nullptr; }
  // Error flag of every push the work queues answered (push port), in order; the next one
  // for a full-strobe beat of a push burst.
  void push_result(bool err) { push_results_.push_back(err); }
  // A push beat or a unit-page lane of the last burst had no answer from the port yet.
  bool result_missing() const { return result_missing_; }
  // Host interrupt sources of the units (work queues, event unit), once per cycle.
  void apply_unit_sources();
  // Installs a unit page (takes ownership) if the page has a target.
  void add_unit(int p, UnitPage* unit);
  const ClusterConfig& config() const { return cfg_; }

 private:
  uint64_t beat_addr(int beat) const;
  uint32_t beat_mask(uint64_t a) const;  // bytes of the 64-bit bus the beat covers
  void after_register_write();
  void apply_sources();  // host interrupt source levels into cluster control's IRQ_STATUS

  ClusterConfig cfg_;
  SpmImage image_;
  std::unique_ptr<ClusterCtrlPage> ctrl_;
  std::unique_ptr<HmrPage> hmr_;
  std::unique_ptr<RecoveryPage> recovery_;
  std::unique_ptr<FabricPage> fabric_;
  std::unique_ptr<SpmCounterPage> spm_counters_;
  std::unique_ptr<DmaPage> dma_;
  RegisterPage* pages_[kNumPages] = {};
  UnitPage* units_[kNumPages] = {};
  std::unique_ptr<UnitPage> owned_units_[kNumPages];
  std::deque<bool> push_results_;
  bool is_push_ = false;
  bool result_missing_ = false;
  bool cores_started_ = false;
  bool overlap_ = false;

  // the current burst
  bool is_write_ = false;
  uint64_t addr_ = 0;
  int len_ = 0;
  int size_ = 0;
  int qos_ = 0;
  int error_ = kOkay;
  bool is_reg_ = false;
  int page_ = 0;
  int write_resp_ = kOkay;
  // the last read beat's lanes
  RegPrediction lane_[2];
  bool lane_reg_[2] = {false, false};
  uint32_t lane_offset_[2] = {0, 0};
};

}  // namespace dl_model

#endif
