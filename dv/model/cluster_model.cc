// ClusterModel: see cluster_model.h. Slave-port behaviour: fabric slave document, "Burst
// decode", "Beats and lanes", "Scratchpad accesses" and "Register accesses".
#include "cluster_model.h"

namespace dl_model {

namespace {
constexpr uint32_t kWindowMask = 0xFFFFFFu;
constexpr uint32_t kPeriphLo = 0x200000u;
constexpr uint32_t kPeriphHi = 0x300000u;
constexpr int kAliasPage = 0xF;
constexpr int kBurstIncr = 1;
constexpr uint32_t kPushLo = 0x210000u;  // PageWqPush of the slave port
constexpr uint32_t kPushHi = 0x211000u;
constexpr int kPageWq = 0x5;
}  // namespace

ClusterModel::ClusterModel(const ClusterConfig& cfg)
    : cfg_(cfg),
      image_(cfg.spm_bytes()),
      ctrl_(new ClusterCtrlPage(cfg)),
      hmr_(new HmrPage(cfg)),
      recovery_(new RecoveryPage(cfg, &hmr_->groups())),
      fabric_(new FabricPage(cfg)),
      spm_counters_(new SpmCounterPage(cfg)),
      dma_(new DmaPage(cfg)) {
  RegisterPage* all[kNumPages] = {};
  all[0x0] = ctrl_.get();
  all[0x1] = hmr_.get();
  all[0x2] = recovery_.get();
  all[0x6] = dma_.get();
  all[0x7] = fabric_.get();
  all[0x8] = spm_counters_.get();
  for (int p = 0; p < kNumPages; ++p) pages_[p] = cfg.page_present(p) ? all[p] : nullptr;
}

void ClusterModel::add_unit(int p, UnitPage* unit) {
  owned_units_[p].reset(unit);
  if (!cfg_.page_present(p)) return;
  units_[p] = unit;
  pages_[p] = unit;
}

void ClusterModel::reset() {
  for (RegisterPage* p : pages_) {
    if (p != nullptr) p->reset();
  }
  push_results_.clear();
  cores_started_ = false;
  overlap_ = false;
  spm_counters_->set_exact(true);
  fabric_->set_exact(true);
}

void ClusterModel::set_overlap() {
  overlap_ = true;
  spm_counters_->set_exact(false);
}

bool ClusterModel::irq_host() const { return ctrl_->irq_level(); }

void ClusterModel::set_faults_unknown() {
  hmr_->set_faults_unknown();
  recovery_->set_faults_unknown();
  ctrl_->set_unknown_sources(3u);
}

void ClusterModel::apply_sources() {
  // source 0: the redundancy unit's host interrupt (cluster top-level document)
  // source 1: the rapid recovery unit's (its sequences are not followed once one ran unseen)
  const bool hmr = pages_[0x1] != nullptr && hmr_->irq_level();
  const bool rec = pages_[0x2] != nullptr && recovery_->irq_level();
  if (pages_[0x2] != nullptr && !recovery_->irq_known()) ctrl_->set_unknown_sources(2u);
  // source 3: the DMA's, 0 while the DMA page predicts it (DMA document, Host interrupt)
  if (pages_[0x6] != nullptr && !dma_->irq_known()) ctrl_->set_unknown_sources(1u << 3);
  ctrl_->set_sources((hmr ? 1u : 0u) | (rec ? 2u : 0u));
  apply_unit_sources();
}

void ClusterModel::apply_unit_sources() {
  // sources 2 (work queues) and 4 (event unit): unit interfaces, host interrupt sources
  uint32_t level = 0;
  if (units_[kPageWq] != nullptr && units_[kPageWq]->irq_level()) level |= 1u << 2;
  if (units_[0x3] != nullptr && units_[0x3]->irq_level()) level |= 1u << 4;
  ctrl_->set_sources(level);
}

int ClusterModel::begin(bool is_write, uint64_t addr, int len, int size, int burst, int qos) {
  is_write_ = is_write;
  addr_ = addr;
  len_ = len;
  size_ = size;
  qos_ = qos;
  write_resp_ = kOkay;
  is_reg_ = false;
  page_ = 0;
  is_push_ = false;
  result_missing_ = false;
  const uint32_t off = static_cast<uint32_t>(addr) & kWindowMask;
  if (off < cfg_.spm_bytes()) {
    error_ = kOkay;
  } else if (off >= kPushLo && off < kPushHi && units_[kPageWq] != nullptr) {
    // the push page: writes push, reads answer SLVERR (unit interfaces, work-queue push port)
    is_push_ = true;
    error_ = is_write ? kOkay : kSlvErr;
  } else if (off >= kPeriphLo && off < kPeriphHi) {
    page_ = static_cast<int>((off >> 12) & 0xFFu);
    is_reg_ = true;
    const bool hole = page_ >= kNumPages || page_ == kAliasPage || pages_[page_] == nullptr;
    error_ = hole ? kDecErr : kOkay;
  } else {
    error_ = kDecErr;
  }
  // Holes take precedence over burst-type errors.
  if (error_ == kOkay && (burst != kBurstIncr || size > 3)) error_ = kSlvErr;
  // An INCR burst whose last byte lies in another 4 KiB page than its first is answered SLVERR
  // on every beat (reads) or in B (writes) and performs nothing (fabric slave port, burst
  // decode).
  if (error_ == kOkay) {
    const uint64_t aligned = addr & ~((1ull << size) - 1ull);
    const uint64_t last = aligned + (static_cast<uint64_t>(len + 1) << size) - 1ull;
    if ((last >> 12) != (addr >> 12)) error_ = kSlvErr;
  }
  write_resp_ = error_;
  return error_;
}

uint64_t ClusterModel::beat_addr(int beat) const {
  const uint64_t n = 1ull << size_;
  uint64_t a = addr_;
  for (int i = 0; i < beat; ++i) {
    // the beat address increments in its low 12 bits only (a burst does not cross 4 KiB)
    a = (a & ~0xFFFull) | (((a & ~(n - 1)) + n) & 0xFFFull);
  }
  return a;
}

uint32_t ClusterModel::beat_mask(uint64_t a) const {
  const uint32_t lo = static_cast<uint32_t>(a & 7u);
  const uint32_t hi = lo | ((1u << size_) - 1u);
  uint32_t m = 0;
  for (uint32_t j = lo; j <= hi && j < 8; ++j) m |= 1u << j;
  return m;
}

void ClusterModel::after_register_write() {
  // a FETCH_EN bit, or a mode that changes whose FETCH_EN bit a core takes, starts cores
  if (pages_[0x1] != nullptr) hmr_->update_started(ctrl_->fetch_enable());
  if ((ctrl_->fetch_enable() & ((1u << cfg_.num_cores) - 1u)) != 0 && !cores_started_) {
    cores_started_ = true;
    spm_counters_->set_exact(false);
    fabric_->set_exact(false);
  }
}

void ClusterModel::write_beat(int beat, uint64_t data, uint32_t strb) {
  if (error_ != kOkay) return;
  const uint64_t a = beat_addr(beat);
  if (is_push_) {
    // a beat with all eight strobes is one push, answered by the queues; any other beat is
    // dropped and makes the burst SLVERR
    if ((beat_mask(a) & strb & 0xFFu) != 0xFFu) {
      write_resp_ = kSlvErr;
      return;
    }
    bool err = false;
    if (push_results_.empty()) {
      result_missing_ = true;
    } else {
      err = push_results_.front();
      push_results_.pop_front();
    }
    if (err) write_resp_ = kSlvErr;
    return;
  }
  const uint32_t mask = beat_mask(a) & strb & 0xFFu;
  const uint32_t base = static_cast<uint32_t>(a) & kWindowMask & ~7u;
  for (int l = 0; l < 2; ++l) {
    const uint32_t be = (mask >> (4 * l)) & 0xFu;
    if (be == 0) continue;
    const uint32_t word = static_cast<uint32_t>(data >> (32 * l));
    if (is_reg_ && units_[page_] != nullptr) {
      // applied and compared at the unit's port; only the error flag is taken here
      bool err = false;
      if (!units_[page_]->host_result(err)) result_missing_ = true;
      if (err) write_resp_ = kSlvErr;
    } else if (is_reg_) {
      const uint32_t offset = (base + 4u * static_cast<uint32_t>(l)) & 0xFFFu;
      if (pages_[page_]->write(offset, word, be)) write_resp_ = kSlvErr;
      apply_sources();
      after_register_write();
    } else {
      for (int b = 0; b < 4; ++b) {
        if ((be >> b) & 1u) {
          image_.write(base + 4u * static_cast<uint32_t>(l) + static_cast<uint32_t>(b),
                       static_cast<uint8_t>(word >> (8 * b)));
        }
      }
      spm_counters_->count_grant(ctrl_->lane_class(qos_));
    }
  }
}

int ClusterModel::read_beat(int beat) {
  for (int l = 0; l < 2; ++l) {
    lane_[l] = RegPrediction();
    lane_reg_[l] = false;
  }
  if (error_ != kOkay) {
    // error beats carry zero data
    for (int l = 0; l < 2; ++l) {
      lane_[l].mask = 0xFFFFFFFFu;
      lane_[l].name = "error beat";
    }
    return error_;
  }
  const uint64_t a = beat_addr(beat);
  const uint32_t mask = beat_mask(a);
  const uint32_t base = static_cast<uint32_t>(a) & kWindowMask & ~7u;
  int resp = kOkay;
  for (int l = 0; l < 2; ++l) {
    RegPrediction& p = lane_[l];
    const uint32_t be = (mask >> (4 * l)) & 0xFu;
    if (be == 0) {
      // a lane the beat does not need: zeros (scratchpad), undefined (register)
      p.mask = is_reg_ ? 0u : 0xFFFFFFFFu;
      p.name = "unused lane";
      continue;
    }
    if (is_reg_ && units_[page_] != nullptr) {
      bool err = false;
      if (!units_[page_]->host_result(err)) result_missing_ = true;
      p.err = err;
      p.mask = 0;
      p.name = units_[page_]->title() + " (compared at the unit's port)";
      if (err) resp = kSlvErr;
    } else if (is_reg_) {
      lane_offset_[l] = (base + 4u * static_cast<uint32_t>(l)) & 0xFFFu;
      lane_reg_[l] = true;
      apply_sources();
      p = pages_[page_]->read(lane_offset_[l]);
      if (p.err) resp = kSlvErr;
    } else {
      p.name = "scratchpad";
      for (int b = 0; b < 4; ++b) {
        const uint32_t byte_addr = base + 4u * static_cast<uint32_t>(l) + static_cast<uint32_t>(b);
        if (image_.known(byte_addr)) {
          p.value |= static_cast<uint32_t>(image_.read(byte_addr)) << (8 * b);
          p.mask |= 0xFFu << (8 * b);
        }
      }
      spm_counters_->count_grant(ctrl_->lane_class(qos_));
    }
  }
  if (resp != kOkay) {
    // the data of an erroring register beat are not defined
    for (int l = 0; l < 2; ++l) lane_[l].mask = 0;
  }
  return resp;
}

std::string ClusterModel::observe(int lane, uint32_t value) {
  if (!lane_reg_[lane] || lane_[lane].err) return "";
  return pages_[page_]->observe(lane_offset_[lane], value);
}

}  // namespace dl_model
