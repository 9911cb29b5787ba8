// DmaModel: transaction-level reference model of the DMA engine (DMA document: Descriptor,
// Registers, Channel states and completion). It knows the two memories a descriptor can move
// bytes between (the fabric behind the burst sources, the scratchpad behind the DMA word
// ports), the error regions the test bench injects into each, and every channel's descriptors
// in push order. For each descriptor it predicts the completion entries the DMA may give it
// (status and REGION flag: exactly one, except where an abort or two errors race) and, when the
// DMA reports the entry, applies the descriptor to the memories: OK writes every destination
// byte with its source byte; an illegal row with no error response before it writes the rows
// before it in full and nothing of it or after it; any other end leaves the destination bytes
// of the descriptor unknown (the document leaves them unspecified). A test keeps the source
// bytes of every descriptor apart from every destination byte while they may be in flight, so
// the order between channels does not matter. Region decode is the core view's
// (dl_decode_region): fabric from FabricBase, AXI address {fabric upper bits, addr[30:0]};
// scratchpad from SpmBase; everything else (holes, peripherals) is illegal.
#ifndef DL_MODEL_DMA_MODEL_H
#define DL_MODEL_DMA_MODEL_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "dma_fabric_image.h"

namespace dl_model {

struct DmaDescriptor {
  uint32_t src = 0;         // core-view byte address of the first source byte
  uint32_t dst = 0;         // core-view byte address of the first destination byte
  uint32_t len = 0;         // bytes per row
  uint32_t rows = 1;        // 1 for a 1D transfer
  uint32_t src_stride = 0;  // bytes from row to row (2D)
  uint32_t dst_stride = 0;
};

class DmaModel {
 public:
  // Completion status codes of the DMA document (CH_DONE_HEAD.STATUS); 0 (NONE) is never an
  // entry.
  enum Status {
    kNone = 0,
    kOk = 1,
    kReadError = 2,
    kWriteError = 3,
    kAborted = 4,
    kNumStatus = 5
  };
  enum Space { kHole = 0, kSpm = 1, kFabric = 2 };

  DmaModel(int channels, uint32_t spm_bytes, uint32_t fabric_seed, uint32_t beat_bytes,
           uint32_t fabric_upper);

  // Initial scratchpad word (the port model's random contents).
  void spm_init(uint32_t word, uint32_t data);
  // Error regions: [lo, hi) of a space's addresses (the AXI address for the fabric, the
  // scratchpad byte offset for the scratchpad). A fabric region answers every beat whose
  // address lies in it (the agent's rule), so the model widens it to whole beats; the DMA
  // reads the scratchpad in whole beats (every word port of a read beat) and writes only the
  // words with a strobe, so a scratchpad region is widened to beats for reads and to words
  // for writes. A region added while descriptors are pending may or may not be seen by them
  // (they may have passed it): their expectations gain its errors and keep what they had.
  void add_error(int space, uint64_t lo, uint64_t hi, bool on_read, bool on_write);

  int push(int channel, const DmaDescriptor& d);  // returns the descriptor's number
  void abort(int channel);                       // every pending descriptor may end ABORTED
  // The DMA reported the oldest pending descriptor of the channel with this entry (status and
  // REGION flag). Returns an empty string when the model allows the entry, else the message.
  std::string complete(int channel, int status, bool region);
  // The last push of the channel was refused: it never happened.
  void drop_last(int channel) {
    if (!chan_[channel].empty()) chan_[channel].pop_back();
  }
  // Reset under traffic: every pending descriptor's destination becomes unknown.
  void reset();

  int pending(int channel) const { return static_cast<int>(chan_[channel].size()); }
  int expected_mask(int channel, int index) const;
  Space space_of(uint32_t addr) const;
  uint64_t fabric_addr(uint32_t addr) const;

  // Final images.
  bool fabric_byte(uint64_t axi_addr, uint8_t* value) const;
  bool spm_byte(uint32_t offset, uint8_t* value) const;
  uint64_t forgotten_fabric_bytes() const { return fabric_.forgotten().size(); }
  const DmaFabricImage& fabric() const { return fabric_; }
  int completed(int status) const {
    return (status > kNone && status < kNumStatus) ? counts_[status] : 0;
  }
  std::string describe(int channel, int index) const;

 private:
  // An entry as a bit of an expectation mask: bit 2 * status + region.
  static int entry_bit(int status, bool region) { return 1 << (2 * status + (region ? 1 : 0)); }

  struct Pending {
    int number;
    DmaDescriptor d;
    int mask;         // allowed entries (entry_bit)
    int abort_set;    // abort generation the descriptor belongs to, 0 for none
    int legal_rows;   // rows before the first illegal row (rows when all are legal)
    bool pure_region; // an illegal row and no error response possible before it
    bool cut;         // ended by an abort that already ended an earlier descriptor
  };
  struct Region {
    int space;
    uint64_t lo;
    uint64_t hi;
    bool on_read;
    bool on_write;
  };

  void predict(Pending* p) const;
  bool touches(int space, uint64_t lo, uint64_t hi, bool write) const;
  bool row_touches(uint32_t start, uint32_t len, bool write) const;
  bool row_legal(Space kind, uint32_t start, uint32_t len) const;
  uint8_t read_byte(uint32_t addr) const;
  void write_byte(uint32_t addr, uint8_t value);
  void forget_byte(uint32_t addr);
  bool known_byte(uint32_t addr) const;
  // Rows [0, ok_rows) written with their source bytes (unknown where the source byte is),
  // rows [ok_rows, forget_rows) unknown.
  void apply(const DmaDescriptor& d, uint32_t ok_rows, uint32_t forget_rows);

  int channels_;
  uint32_t spm_bytes_;
  uint32_t beat_bytes_;
  uint32_t fabric_upper_;
  DmaFabricImage fabric_;
  std::vector<uint8_t> spm_;
  std::vector<bool> spm_known_;
  std::vector<Region> regions_;
  std::vector<std::deque<Pending>> chan_;
  int next_number_ = 0;
  int abort_gen_ = 0;
  int counts_[kNumStatus] = {0, 0, 0, 0, 0};
};

}  // namespace dl_model

#endif
