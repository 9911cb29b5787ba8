// DPI-C layer of the DMA model: a handle (chandle) per DmaModel and one function per
// operation, with plain int, longint and bit arguments. The SystemVerilog side is
// dv/dma/dma_ref_model.svh.
#include <cstdint>
#include <string>
#include <vector>

#include "dma_model.h"
#include "svdpi.h"

using dl_model::DmaDescriptor;
using dl_model::DmaModel;

namespace {

struct DmaHandle {
  DmaModel model;
  std::string text;                // the last string returned
  std::vector<uint64_t> snapshot;  // fabric bytes the model wrote or forgot
  DmaHandle(int ch, uint32_t spm, uint32_t seed, uint32_t beat, uint32_t upper)
      : model(ch, spm, seed, beat, upper) {}
};

DmaHandle* handle_of(void* h) { return static_cast<DmaHandle*>(h); }

}  // namespace

extern "C" {

void* dl_dma_model_create(int channels, int spm_bytes, int fabric_seed, int beat_bytes,
                          int fabric_upper) {
  return new DmaHandle(channels, static_cast<uint32_t>(spm_bytes),
                       static_cast<uint32_t>(fabric_seed), static_cast<uint32_t>(beat_bytes),
                       static_cast<uint32_t>(fabric_upper));
}

void dl_dma_model_destroy(void* h) { delete handle_of(h); }

void dl_dma_model_spm_init(void* h, int word, int data) {
  handle_of(h)->model.spm_init(static_cast<uint32_t>(word), static_cast<uint32_t>(data));
}

void dl_dma_model_add_error(void* h, int space, long long lo, long long hi, svBit on_read,
                            svBit on_write) {
  handle_of(h)->model.add_error(space, static_cast<uint64_t>(lo), static_cast<uint64_t>(hi),
                                on_read != 0, on_write != 0);
}

int dl_dma_model_push(void* h, int channel, int src, int dst, int len, int rows, int src_stride,
                      int dst_stride) {
  DmaDescriptor d;
  d.src = static_cast<uint32_t>(src);
  d.dst = static_cast<uint32_t>(dst);
  d.len = static_cast<uint32_t>(len);
  d.rows = static_cast<uint32_t>(rows);
  d.src_stride = static_cast<uint32_t>(src_stride);
  d.dst_stride = static_cast<uint32_t>(dst_stride);
  return handle_of(h)->model.push(channel, d);
}

void dl_dma_model_abort(void* h, int channel) { handle_of(h)->model.abort(channel); }

const char* dl_dma_model_complete(void* h, int channel, int status, svBit region) {
  DmaHandle* m = handle_of(h);
  m->text = m->model.complete(channel, status, region != 0);
  return m->text.c_str();
}

void dl_dma_model_reset(void* h) { handle_of(h)->model.reset(); }

void dl_dma_model_drop_last(void* h, int channel) { handle_of(h)->model.drop_last(channel); }

int dl_dma_model_pending(void* h, int channel) { return handle_of(h)->model.pending(channel); }

int dl_dma_model_expected_mask(void* h, int channel, int index) {
  return handle_of(h)->model.expected_mask(channel, index);
}

int dl_dma_model_completed(void* h, int status) { return handle_of(h)->model.completed(status); }

const char* dl_dma_model_describe(void* h, int channel, int index) {
  DmaHandle* m = handle_of(h);
  m->text = m->model.describe(channel, index);
  return m->text.c_str();
}

svBit dl_dma_model_fabric_byte(void* h, long long axi_addr, int* value) {
  uint8_t v = 0;
  bool known = handle_of(h)->model.fabric_byte(static_cast<uint64_t>(axi_addr), &v);
  *value = v;
  return known ? 1 : 0;
}

svBit dl_dma_model_spm_byte(void* h, int offset, int* value) {
  uint8_t v = 0;
  bool known = handle_of(h)->model.spm_byte(static_cast<uint32_t>(offset), &v);
  *value = v;
  return known ? 1 : 0;
}

// Every fabric byte the model wrote or forgot, for the end-of-test walk: the count, then
// each address by index.
int dl_dma_model_fabric_snapshot(void* h) {
  DmaHandle* m = handle_of(h);
  m->snapshot.clear();
  for (const auto& kv : m->model.fabric().written()) m->snapshot.push_back(kv.first);
  for (uint64_t a : m->model.fabric().forgotten()) m->snapshot.push_back(a);
  return static_cast<int>(m->snapshot.size());
}

long long dl_dma_model_fabric_snapshot_addr(void* h, int index) {
  return static_cast<long long>(handle_of(h)->snapshot[static_cast<size_t>(index)]);
}

}  // extern "C"
