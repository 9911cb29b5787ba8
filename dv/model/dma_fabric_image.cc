// DmaFabricImage: see dma_fabric_image.h.
#include "dma_fabric_image.h"

namespace dl_model {

// The fill function of the AXI memory agent's image, in 32-bit unsigned arithmetic.
uint8_t DmaFabricImage::fill(uint64_t addr) const {
  uint32_t lo = static_cast<uint32_t>(addr);
  uint32_t hi = static_cast<uint32_t>(addr >> 32);
  uint32_t x = lo ^ (hi * 0x2545F491u) ^ (seed_ * 0x9E3779B9u);
  x = x * 0x85EBCA6Bu;
  x = x ^ (x >> 13);
  x = x * 0xC2B2AE35u;
  x = x ^ (x >> 16);
  return static_cast<uint8_t>(x);
}

uint8_t DmaFabricImage::read(uint64_t addr) const {
  auto it = written_.find(addr);
  return it == written_.end() ? fill(addr) : it->second;
}

void DmaFabricImage::write(uint64_t addr, uint8_t value) {
  written_[addr] = value;
  unknown_.erase(addr);
}

}  // namespace dl_model
