// ClusterConfig: the parts of the cluster configuration (dl_pkg::dl_cfg_t) that the cluster
// model needs, given by the test bench, with the group and source counts that the documents
// derive from them, and the set of register pages that have a target at the top level.
#ifndef DL_MODEL_CLUSTER_CONFIG_H
#define DL_MODEL_CLUSTER_CONFIG_H

#include <cstdint>

namespace dl_model {

struct ClusterConfig {
  int num_cores = 6;
  int num_banks = 16;
  int bank_words = 2048;
  int num_classes = 4;
  int dma_channels = 4;
  int dma_word_ports = 4;
  int num_queues = 8;
  int l1_mshrs = 4;
  int l1_ways = 4;
  int l1_bytes = 16384;
  int l0_bytes = 1024;
  int mst_data_bits = 128;
  int fault_log_depth = 8;          // dl_hmr FaultLogDepth (redundancy document default)
  // Cluster control's host interrupt sources at both presets: IRQ_STATUS bits 0 .. 4 (registers
  // document, cluster control); the other bits of IRQ_STATUS read 0.
  int irq_sources = 5;
  uint32_t pages_present = 0x01C7;  // bit p: page p has a register target
  uint32_t fault_mode_reject = 7;   // dl_pkg::FaultModeReject

  uint32_t spm_bytes() const { return static_cast<uint32_t>(num_banks * bank_words * 4); }
  int spm_ports() const { return num_cores + dma_word_ports + 2; }
  // Fabric master sources: refill, DMA channels, core slots, debug module.
  int fabric_sources() const { return 2 + dma_channels + num_cores; }
  int pairs() const { return num_cores / 2; }
  int triples() const { return num_cores / 3; }
  int group_slots() const { return num_cores / 2; }
  bool page_present(int page) const { return page < 16 && ((pages_present >> page) & 1u); }
};

// log2 of a power of two.
inline uint32_t log2_of(uint32_t value) {
  uint32_t r = 0;
  while ((1u << (r + 1)) <= value) ++r;
  return r;
}

}  // namespace dl_model

#endif
