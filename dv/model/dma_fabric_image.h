// DmaFabricImage: the fabric memory behind the DMA's burst sources as the DMA model knows it,
// byte by byte, addressed by the 40-bit AXI address. A byte never written holds a fixed
// function of its address and the image seed, the same function as the test bench's AXI memory
// image (dv/agents/axi, dl_axi_mem_image), so the model knows the whole initial image without
// loading it. A byte whose last write may or may not have happened (a descriptor that ended
// with an error or aborted, a reset under traffic) is forgotten: unknown until written again.
#ifndef DL_MODEL_DMA_FABRIC_IMAGE_H
#define DL_MODEL_DMA_FABRIC_IMAGE_H

#include <cstdint>
#include <unordered_map>
#include <unordered_set>

namespace dl_model {

class DmaFabricImage {
 public:
  explicit DmaFabricImage(uint32_t seed) : seed_(seed) {}

  uint8_t fill(uint64_t addr) const;
  uint8_t read(uint64_t addr) const;
  bool known(uint64_t addr) const { return unknown_.count(addr) == 0; }
  void write(uint64_t addr, uint8_t value);
  void forget(uint64_t addr) { unknown_.insert(addr); }
  // Bytes written or forgotten since construction, for the end-of-test comparison.
  const std::unordered_map<uint64_t, uint8_t>& written() const { return written_; }
  const std::unordered_set<uint64_t>& forgotten() const { return unknown_; }

 private:
  uint32_t seed_;
  std::unordered_map<uint64_t, uint8_t> written_;
  std::unordered_set<uint64_t> unknown_;
};

}  // namespace dl_model

#endif
